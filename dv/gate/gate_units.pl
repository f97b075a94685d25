#!/usr/bin/env perl
# ============================================================================
# gate_units.pl  Units of the netlist back to RTL
# ============================================================================
# Usage: gate_units.pl [--split DIR] "RTL_UNITS" "NAME=VALUE ..." < netlist
#
# Every module that synthesis kept is named after the path of its first
# instance (nkr_mac_cmac$nkr_top.u_mac.u_array...), so the modules of a unit
# are found by that path. A unit kept as RTL loses its modules, and its
# instance in nkr_top takes the RTL module with the given parameters.
#
# With --split every module goes to a file of its own in DIR, named with
# the characters that are not word characters replaced by '_', so that
# Verilator finds it in a library directory and reads only what a
# hierarchical block uses. Otherwise the netlist goes to standard output.
use strict;
use warnings;

my $split = "";
if (@ARGV && $ARGV[0] eq "--split") {
  shift @ARGV;
  $split = shift @ARGV;
}
my ($rtl, $params) = @ARGV;
my %rtl_unit  = map { $_ => 1 } split " ", $rtl;
my $overrides = join ", ", map { my ($name, $value) = split /=/; ".$name($value)" } split " ", $params;

sub plain_name {
  my ($name) = @_;
  $name =~ s/\W/_/g;
  return $name;
}

my $skip = 0;
my $file;
my $out = \*STDOUT;
while (my $line = <STDIN>) {

  # Modules of units kept as RTL
  if ($line =~ /^module \\nkr_\w+\$nkr_top\.u_(\w+)[. ]/) {
    $skip = $rtl_unit{$1} ? 1 : 0;
  }
  if ($skip) {
    $skip = 0 if $line =~ /^endmodule/;
    next;
  }

  # Their instances in nkr_top
  if ($line =~ /^  \\nkr_(\w+)\$nkr_top\.u_\1  u_\1 \($/ && $rtl_unit{$1}) {
    my $unit = $1;
    $line = $overrides ? "  nkr_$unit #($overrides) u_$unit (\n" : "  nkr_$unit u_$unit (\n";
  }

  if ($split) {
    $line =~ s/\\(nkr_\w+\$nkr_top\S*)\s/plain_name($1) . " "/ge;
    if ($line =~ /^module (\w+)/) {
      open($file, ">", "$split/$1.v") or die "cannot write $split/$1.v: $!";
      $out = $file;
    }
  }
  print {$out} $line;
  if ($split && $line =~ /^endmodule/) {
    close($file);
    $out = \*STDOUT;
  }
}
