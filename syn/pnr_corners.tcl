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
# A unit with the APB clock has a path group for each clock. Every clock
# must have a timed path at every corner, or its slack would be missing
# from the worst figure without notice.
set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_name $clock]
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # One path a path group, so the worst is the least of them
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      error "no timed $check path at corner $corner"
    }
    set slack [get_property [lindex $paths 0] slack]
    array unset clock_slack
    foreach path $paths {
      set slack [expr {min($slack, [get_property $path slack])}]
      set clock [get_property $path endpoint_clock]
      if {$clock ne ""} {
        set name [get_name $clock]
        set value [get_property $path slack]
        if {![info exists clock_slack($name)] || $value < $clock_slack($name)} {
          set clock_slack($name) $value
        }
      }
    }
    puts $report [format "%-6s %-3s %10.1f" $check $corner $slack]
    foreach name $clocks {
      if {![info exists clock_slack($name)]} {
        error "no timed $check path of clock $name at corner $corner"
      }
      puts $report [format "%-6s %-3s %10.1f %s" $check $corner $clock_slack($name) $name]
    }
  }
}

# ----------------------------------------------------------------------------
# Reset release
# ----------------------------------------------------------------------------
# In a unit, rst_n comes from the core reset synchronizer and must meet
# recovery and removal at every reset pin it reaches. A module without it
# says so, because the row script needs the line either way.
if {[llength [get_ports -quiet rst_n]] == 0} {
  puts $report "reset  none"
} else {
  foreach corner $::env(CORNERS) {
    foreach {check delay} {recovery max removal min} {
      set paths [find_timing_paths -from [get_ports rst_n] -path_delay $delay -corner $corner]
      if {[llength $paths] == 0} {
        error "no timed $check path from rst_n at corner $corner"
      }
      puts $report [format "reset  %-8s %-3s %10.1f" $check $corner \
        [get_property [lindex $paths 0] slack]]
    }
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
