# ============================================================================
# timing.tcl  Setup and hold report of the synthesized netlist
# ============================================================================
# Run through the flow's "run" target after synthesis.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset nets are not buffered before placement, so recovery and removal
# checks are left out and only data pins are timed.
sta::set_recovery_removal_checks_enabled 0

# ----------------------------------------------------------------------------
# Setup at the slow corner
# ----------------------------------------------------------------------------
report_checks -path_delay max -corner WC -fields {fanout slew cap}
report_checks -path_delay max -corner WC -group_path_count 20 -format end
report_worst_slack -max -digits 1
report_tns -digits 1

# ----------------------------------------------------------------------------
# Hold at the fast corner, ideal clocks
# ----------------------------------------------------------------------------
report_checks -path_delay min -corner BC -format end
report_worst_slack -min -digits 1

set cells [llength [get_cells *]]
puts "Cells in the netlist: $cells"
