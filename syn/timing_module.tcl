# ============================================================================
# timing_module.tcl  Timing model of one kept module of a unit
# ============================================================================

source $::env(SCRIPTS_DIR)/util.tcl

set hier_dir $::env(OBJECTS_DIR)/hier
set module   [env_var_or_empty NKR_TIMING_MODULE]

# ----------------------------------------------------------------------------
# Split
# ----------------------------------------------------------------------------
# Without a module, the netlist of synthesis is split into the unit's own
# level and one file for each kept module, which is renamed after its base
# and a count so that the Liberty and LEF views take a plain cell name.
if {$module eq ""} {
  file mkdir $hier_dir
  set shared   [env_var_or_empty NKR_SHARED_MODULES]
  if {[llength $shared] == 0} {
    close [open $hier_dir/modules.txt w]
    exit
  }
  set netlist  [open $::env(RESULTS_DIR)/1_2_yosys.v r]
  set text     [read $netlist]
  close $netlist

  set names {}
  foreach {match name} [regexp -all -inline -line {^module \\?(\S+) ?\(} $text] {
    foreach base $shared {
      if {[string match "${base}\$*" $name]} {
        dict set names $name "${base}_[dict size $names]"
      }
    }
  }

  set renames {}
  dict for {name plain} $names {
    lappend renames "\\$name " "$plain "
  }
  set text [string map $renames $text]

  set top_file  [open $hier_dir/top.v w]
  set list_file [open $hier_dir/modules.txt w]
  set out       $top_file
  set attributes {}
  foreach line [split $text "\n"] {
    # Attributes go with the line that follows them
    if {[string match "(\\**" $line]} {
      lappend attributes $line
      continue
    }
    if {[regexp {^module (\S+) \(} $line -> name] && \
          [lsearch -exact [dict values $names] $name] >= 0} {
      set out [open $hier_dir/$name.v w]
      puts $list_file $name
    }
    foreach attribute $attributes {
      puts $out $attribute
    }
    set attributes {}
    puts $out $line
    if {$line eq "endmodule" && $out ne $top_file} {
      close $out
      set out $top_file
    }
  }
  close $top_file
  close $list_file
  exit
}

# ----------------------------------------------------------------------------
# Module alone
# ----------------------------------------------------------------------------
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef [env_var_or_empty ADDITIONAL_LEFS] {
  read_lef $lef
}
read_verilog $hier_dir/$module.v
link_design $module

# Once the unit has been timed with the models, the module is timed again
# with each input at the slowest and fastest slew found at that pin over its
# copies, in place of the driving cell of nkr.sdc. The models are scalar in
# the input slew, and those of gram_cmac were 55 to 80 ps optimistic where an
# unbuffered wide net drives the module.
if {[file exists $hier_dir/$module.slew]} {
  rename set_driving_cell nkr_set_driving_cell
  proc set_driving_cell {args} {}
  read_sdc $::env(SDC_FILE)
  rename set_driving_cell {}
  rename nkr_set_driving_cell set_driving_cell

  set slew_file [open $hier_dir/$module.slew r]
  foreach line [split [string trim [read $slew_file]] "\n"] {
    lassign $line name slew_max slew_min
    set port [get_ports -quiet [list $name]]
    set_input_transition -max $slew_max $port
    set_input_transition -min $slew_min $port
  }
  close $slew_file
} else {
  read_sdc $::env(SDC_FILE)
}
source $::env(PLATFORM_DIR)/setRC.tcl
sta::set_recovery_removal_checks_enabled 0

repair_design

set block [ord::get_db_block]
set dbu   [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set registers 0
set macros 0
set area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isSequential]} {
    incr registers
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

proc worst {delay corner args} {
  set paths [find_timing_paths -path_delay $delay -corner $corner {*}$args]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format "%.0f" [get_property [lindex $paths 0] slack]]
}

# Paths inside the module only. Its ports are timed in the unit through the
# model below. A module without registers, a carry-save tree of mac, has
# none.
set from [all_registers -clock_pins]
set to   [all_registers -data_pins]
set setup    none
set hold     none
set failing  0
set hold_bad 0
if {[llength $from] > 0 && [llength $to] > 0} {
  set setup    [worst max WC -from $from -to $to]
  set hold     [worst min BC -from $from -to $to]
  set failing  [llength [find_timing_paths -path_delay max -corner WC -from $from -to $to \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0.0]]
  set hold_bad [llength [find_timing_paths -path_delay min -corner BC -from $from -to $to \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0.0]]
  report_checks -path_delay max -corner WC -from $from -to $to -group_path_count 5 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 0 > $hier_dir/$module.paths.txt
  report_checks -path_delay min -corner BC -from $from -to $to -group_path_count 5 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 0 > $hier_dir/$module.hold.txt
} else {
  close [open $hier_dir/$module.paths.txt w]
  close [open $hier_dir/$module.hold.txt w]
}

set row [format "%s %d %d %.1f %s %s %d %d %d" $module $cells $registers $area $setup $hold \
  $failing $hold_bad $macros]
puts "MODULE $row"
set row_file [open $hier_dir/$module.row w]
puts $row_file $row
close $row_file

# ----------------------------------------------------------------------------
# Models
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  write_timing_model -scene $corner -library_name ${module}_$corner -cell_name $module \
    $hier_dir/${module}_$corner.lib
}

# An abstract of the module's area, so that the unit can be linked
set side [expr {sqrt($area)}]
set lef  [open $hier_dir/$module.lef w]
puts $lef "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;\n"
puts $lef "MACRO $module\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;"
puts $lef [format "  SIZE %.3f BY %.3f ;" $side $side]
foreach term [$block getBTerms] {
  set direction [string toupper [$term getIoType]]
  puts $lef "  PIN [$term getName]\n    DIRECTION $direction ;\n    USE SIGNAL ;"
  puts $lef "    PORT\n      LAYER M4 ;\n        RECT 0 0 0.024 0.024 ;\n    END\n  END [$term getName]"
}
puts $lef "END $module\n\nEND LIBRARY"
close $lef
