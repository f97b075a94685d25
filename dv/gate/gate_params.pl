#!/usr/bin/env perl
# ============================================================================
# gate_params.pl  Unit parameters of the top-level netlist
# ============================================================================
# Usage: gate_params.pl "GATE_UNITS" "RTL_UNITS" < netlist > netlist
#
# Yosys writes every parameter of a blackbox instance, local ones included,
# which a simulator refuses to set. A unit taken as a netlist has its build
# fixed and takes none, and a unit kept as RTL takes the build parameters.
use strict;
use warnings;

my ($gates, $rtl) = @ARGV;
my $gate_re = join "|", map { "nkr_$_" } split " ", $gates;
my $rtl_re  = join "|", map { "nkr_$_" } split " ", $rtl;

local $/;
my $netlist = <STDIN>;

$netlist =~ s/\b($gate_re) #\(.*?\n\s*\)( u_)/$1$2/gs if $gate_re;

if ($rtl_re) {
  $netlist =~ s{\b($rtl_re) #\((.*?)(\n\s*\) u_)}{
    my ($unit, $params, $tail) = ($1, $2, $3);
    "$unit #(" . join(",", grep { /\.NKR_(ANTENNAS|LAYERS|PRBS)\(/ } split /,/, $params) . $tail
  }gse;
}

print $netlist;
