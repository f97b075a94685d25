# ============================================================================
# timing.tcl  Timing and size report of one synthesized unit
# ============================================================================

source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl

set hier_dir $::env(OBJECTS_DIR)/hier
set modules  {}
if {[file exists $hier_dir/modules.txt]} {
  set modules [split [string trim [read [set list_file [open $hier_dir/modules.txt r]]]]]
  close $list_file
}

# A unit with kept modules is linked from its own level of the netlist, and
# each kept module enters as the timing model and abstract that
# timing_module.tcl wrote for it. The flat netlist of mac or gram would take
# 12 GB and more in OpenROAD.
if {[llength $modules] > 0} {
  foreach module $modules {
    foreach corner $::env(CORNERS) {
      read_liberty -corner $corner $hier_dir/${module}_$corner.lib
    }
  }
  read_lef $::env(TECH_LEF)
  read_lef $::env(SC_LEF)
  foreach lef [concat [env_var_or_empty ADDITIONAL_LEFS] [lmap module $modules {
      string cat $hier_dir/$module.lef}]] {
    read_lef $lef
  }
  read_verilog $hier_dir/top.v
  link_design $::env(DESIGN_NAME)
} else {
  read_db $::env(RESULTS_DIR)/1_synth.odb
}

# The constraints are read from the repository rather than from the copy
# made at synthesis, so a changed port budget only needs this step again.
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl

# The reset nets are not buffered before placement, so recovery and removal
# checks are left out and only data pins are timed.
sta::set_recovery_removal_checks_enabled 0

set report_dir $::env(REPORTS_DIR)
set unit       $::env(DESIGN_NAME)
set layers     $::env(NKR_LAYERS)

# ----------------------------------------------------------------------------
# Size
# ----------------------------------------------------------------------------
set block     [ord::get_db_block]
set cells     0
set registers 0
set macros    0
set area      0.0
set dbu       [[ord::get_db_tech] getDbUnitsPerMicron]

# Row of each kept module: name, cells, registers, area, the setup and hold
# slack and failing end points of its own register paths, and macros
set module_rows {}
foreach module $modules {
  set row_file [open $hier_dir/$module.row r]
  dict set module_rows $module [string trim [read $row_file]]
  close $row_file
}
set copies {}

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name   [$master getName]
  if {[dict exists $module_rows $name]} {
    lassign [dict get $module_rows $name] - module_cells module_registers module_area \
      - - - - module_macros
    dict incr copies $name
    incr cells     $module_cells
    incr registers $module_registers
    incr macros    $module_macros
    set area [expr {$area + $module_area}]
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isSequential]} {
    incr registers
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# ----------------------------------------------------------------------------
# Setup at the slow corner
# ----------------------------------------------------------------------------
proc worst_slack {args} {
  set paths [find_timing_paths -path_delay max -corner WC {*}$args]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format "%.0f" [get_property [lindex $paths 0] slack]]
}

# The netlist drives every fanout from one gate until placement. The resizer
# sizes the drivers against slew and capacitance before the figures are
# taken, but it builds no buffer tree on an unplaced netlist, so a wide net
# can still show as one slow stage. The unsized worst slack is kept too.
set slack_raw [worst_slack]
set instances [llength [get_cells *]]
repair_design
set buffers [expr {[llength [get_cells *]] - $instances}]

# The clock and data pins of the kept modules count as register pins, because
# their models hold the module's first and last register stages.
set registers_clk  [all_registers -clock_pins]
set registers_data [all_registers -data_pins]
foreach module $modules {
  set slews {}
  foreach inst [get_cells -filter "ref_name == $module" *] {
    foreach pin [get_pins -of_objects $inst -filter "direction == input"] {
      set name [get_property $pin lib_pin_name]
      if {$name eq "clk"} {
        lappend registers_clk $pin
        continue
      }
      lappend registers_data $pin
      set slew_max [get_property $pin slew_max]
      set slew_min [get_property $pin slew_min]
      if {[dict exists $slews $name]} {
        lassign [dict get $slews $name] worst_max worst_min
        set slew_max [expr {max($slew_max, $worst_max)}]
        set slew_min [expr {min($slew_min, $worst_min)}]
      }
      dict set slews $name [list $slew_max $slew_min]
    }
  }

  # Slowest and fastest slew of each input over the copies
  set slew_file [open $hier_dir/$module.slew w]
  dict for {name slew} $slews {
    puts $slew_file [format "%s %.1f %.1f" $name {*}$slew]
  }
  close $slew_file
}

# The first pass only measures the slews at the module pins
if {[env_var_or_empty NKR_TIMING_PASS] eq "1"} {
  exit
}
set ports_in       [all_inputs -no_clocks]
set ports_out      [all_outputs]

set slack_all [worst_slack]
set slack_reg [worst_slack -from $registers_clk -to $registers_data]
set slack_in  [worst_slack -from $ports_in]
set slack_out [worst_slack -to $ports_out]

set failing [sta::endpoint_violation_count max]

# Worst paths
report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 0 > $report_dir/timing_paths.txt
report_checks -path_delay max -corner WC -from $registers_clk -to $registers_data \
  -group_path_count 10 -endpoint_path_count 1 -fields {fanout cap slew} -digits 0 \
  >> $report_dir/timing_paths.txt

# Failing end points
report_checks -path_delay max -corner WC -group_path_count 200 -endpoint_path_count 1 \
  -slack_max 0.0 -format end > $report_dir/timing_failing.txt

report_tns -digits 0

# Worst paths grouped by start and end register, one line a group
proc register_group {pin_name} {
  set name [regsub {/[^/]+$} $pin_name {}]
  regsub {\$_[A-Z0-9_]+_$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[]} name
  return $name
}

set groups {}
foreach path [find_timing_paths -path_delay max -corner WC -group_path_count 2000 \
                -endpoint_path_count 1] {
  set points [get_property $path points]
  set start  [register_group [get_full_name [get_property [lindex $points 0] pin]]]
  set end    [register_group [get_full_name [get_property [lindex $points end] pin]]]
  set key    "$start -> $end"
  if {![dict exists $groups $key]} {
    set depth [expr {([llength $points] - 2) / 2}]
    dict set groups $key [list [get_property $path slack] 0 $depth]
  }
  dict set groups $key [lreplace [dict get $groups $key] 1 1 \
    [expr {[lindex [dict get $groups $key] 1] + 1}]]
}

set group_file [open $report_dir/timing_groups.txt w]
puts $group_file [format "%8s %6s %6s  %s" slack_ps ends cells "start -> end"]
dict for {key value} $groups {
  puts $group_file [format "%8.0f %6d %6d  %s" [lindex $value 0] [lindex $value 1] \
    [lindex $value 2] $key]
}
close $group_file

# ----------------------------------------------------------------------------
# Hold at the fast corner, ideal clocks
# ----------------------------------------------------------------------------
proc worst_hold {args} {
  set paths [find_timing_paths -path_delay min -corner BC {*}$args]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [format "%.0f" [get_property [lindex $paths 0] slack]]
}

set slack_hold     [worst_hold]
set slack_hold_reg [worst_hold -from $registers_clk -to $registers_data]
set hold_failing   [sta::endpoint_violation_count min]

report_checks -path_delay min -corner BC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 0 > $report_dir/timing_hold.txt

# ----------------------------------------------------------------------------
# Kept modules
# ----------------------------------------------------------------------------
# The register paths inside a kept module were timed with the module alone,
# and each copy adds its failing end points.
proc slack_min {first second} {
  if {$first eq "none"} {
    return $second
  }
  if {$second eq "none"} {
    return $first
  }
  return [expr {min($first, $second)}]
}

set module_file [open $report_dir/synth_modules.txt w]
puts $module_file [format "%-24s %6s %8s %8s %10s %8s %8s %7s %8s" module copies cells \
  registers area_um2 setup_ps hold_ps failing hold_bad]
dict for {module row} $module_rows {
  lassign $row - module_cells module_registers module_area module_setup module_hold \
    module_failing module_hold_bad
  set count [expr {[dict exists $copies $module] ? [dict get $copies $module] : 0}]
  puts $module_file [format "%-24s %6d %8d %8d %10.1f %8s %8s %7d %8d" $module $count \
    $module_cells $module_registers $module_area $module_setup $module_hold $module_failing \
    $module_hold_bad]
  set slack_raw      [slack_min $slack_raw $module_setup]
  set slack_all      [slack_min $slack_all $module_setup]
  set slack_reg      [slack_min $slack_reg $module_setup]
  set slack_hold     [slack_min $slack_hold $module_hold]
  set slack_hold_reg [slack_min $slack_hold_reg $module_hold]
  incr failing      [expr {$count * $module_failing}]
  incr hold_failing [expr {$count * $module_hold_bad}]
  foreach {kind report} {paths timing_paths hold timing_hold} {
    exec cat $hier_dir/$module.$kind.txt >> $report_dir/$report.txt
  }
}
close $module_file

# ----------------------------------------------------------------------------
# Weight-store grant loop segments
# ----------------------------------------------------------------------------
# Each segment is its budget in nkr.sdc less the worst slack through it.
# A loop port of the unit with no timed path is an error.
foreach name {clk_period loop_launch loop_grant loop_requests loop_grants} {
  if {![info exists $name]} {
    error "nkr.sdc did not set $name"
  }
}

set loop_file [open $report_dir/loop_segments.txt w]
puts $loop_file [format "%-8s %-18s %9s %9s %9s" segment port budget_ps used_ps slack_ps]
set loop_capture_budget [expr {$clk_period - $loop_launch - $loop_grant}]

proc loop_row {file segment port budget args} {
  set paths [find_timing_paths -path_delay max -corner WC {*}$args]
  if {[llength $paths] == 0} {
    error "loop segment $segment at $port: no timed path"
  }
  set slack [get_property [lindex $paths 0] slack]
  set row [format "%-8s %-18s %9.0f %9.0f %9.0f" $segment $port $budget \
    [expr {$budget - $slack}] $slack]
  puts "LOOP $row"
  puts $file $row
}

foreach name [concat $loop_requests $loop_grants] {
  set port [get_ports -quiet $name]
  if {[llength $port] == 0} {
    continue
  }
  set direction [get_property [lindex $port 0] direction]
  if {[lsearch -exact $loop_requests $name] >= 0} {
    if {$direction eq "output"} {
      loop_row $loop_file launch $name $loop_launch -from $registers_clk -to $port
    } else {
      loop_row $loop_file grant $name $loop_grant -from $port -to [get_ports -quiet $loop_grants]
    }
  } elseif {$direction eq "input"} {
    loop_row $loop_file capture $name $loop_capture_budget -from $port -to $registers_data
  }
}
close $loop_file

# ----------------------------------------------------------------------------
# Summary row
# ----------------------------------------------------------------------------
set row [format "%-6s %6d %9d %8d %6d %12.1f %8s %8s %8s %8s %8s %8s %7d %8s %8s %7d" \
  [string map {nkr_ ""} $unit] $layers $cells $registers $macros $area $slack_raw \
  $slack_all $slack_reg $slack_in $slack_out $slack_hold $failing $slack_hold_reg \
  $hold_failing $buffers]
puts "SYNTH $row"

set row_file [open $report_dir/synth_row.txt w]
puts $row_file $row
close $row_file
