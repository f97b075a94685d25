# ============================================================================
# pnr_cts.tcl  Unit-port delays against the built clock tree
# ============================================================================
# Sourced by the clock tree stage before clock tree synthesis (PRE_CTS_TCL).
# The unit-port delays must follow the tree before the hold repair of that
# stage, which the flow runs inside repair_timing_helper, so the helper is
# wrapped here. The stage writes the new delays into 4_cts.sdc, from which
# every later stage and the corner report read them.

# The hook is sourced inside a procedure of the flow, so its settings are
# made global.
set ::nkr_sdc_file [file join [file dirname [file normalize [info script]]] nkr.sdc]

rename ::repair_timing_helper ::nkr_flow_repair_timing_helper

proc ::repair_timing_helper {args} {
  if {![info exists ::nkr_unit_reference]} {
    nkr_reference_unit_ports
  }
  ::nkr_flow_repair_timing_helper {*}$args
}

# ----------------------------------------------------------------------------
# Reference register
# ----------------------------------------------------------------------------
# The register clock pin of median insertion delay stands for the register
# at the far end of each unit port. Its arrival is taken at each corner and
# for early and late paths, so the skew of the tree is all that separates a
# port from the register it meets.
proc nkr_reference_unit_ports {} {
  set arrivals {}
  foreach pin [all_registers -clock_pins -clock [get_clocks clk]] {
    set arrival [get_property $pin arrival_max_rise]
    if {[string is double -strict $arrival]} {
      lappend arrivals [list $arrival [get_full_name $pin] $pin]
    }
  }
  set count [llength $arrivals]
  if {$count == 0} {
    error "no register clock pin of clk for the unit-port delays"
  }
  set arrivals [lsort -real -index 0 $arrivals]
  lassign [lindex $arrivals [expr {$count / 2}]] latency name pin

  puts [format "Unit-port delays against %s, %.1f ps late, of %d register clock pins from %.1f to %.1f ps" \
    $name $latency $count [lindex $arrivals 0 0] [lindex $arrivals end 0]]
  set ::nkr_unit_reference $pin
  uplevel #0 [list source $::nkr_sdc_file]
  report_clock_latency -clock [get_clocks clk]
}
