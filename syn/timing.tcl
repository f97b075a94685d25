# ============================================================================
# timing.tcl  Timing and size report of one synthesized unit
# ============================================================================

source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl

# The constraints are read from the repository rather than from the copy
# made at synthesis, so a changed port budget only needs this step again.
read_db $::env(RESULTS_DIR)/1_synth.odb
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
repair_design
set buffers [expr {[llength [get_cells *]] - $cells}]

set registers_clk  [all_registers -clock_pins]
set registers_data [all_registers -data_pins]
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
