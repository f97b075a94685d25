# ============================================================================
# pnr_corners.tcl  Slack at each corner and unrouted nets of a layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# The finish stage extracts the routed design. Without its parameters the
# slack would come from estimates, so a missing file stops the report.
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef

set report [open $::env(REPORTS_DIR)/6_corners.txt w]

# ----------------------------------------------------------------------------
# Slack by corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # One path a path group, so the worst is the least of them
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      error "no timed $check path at corner $corner"
    }
    set slack [get_property [lindex $paths 0] slack]
    foreach path $paths {
      set slack [expr {min($slack, [get_property $path slack])}]
    }
    puts $report [format "%-6s %-3s %10.1f" $check $corner $slack]
  }
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire was left unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "%-10s %6d" unrouted $unrouted]

close $report
