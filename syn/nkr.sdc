# ============================================================================
# nkr.sdc  Clocks and port delays for Nekkar-MIMO
# ============================================================================
# ASAP7 units: picoseconds and femtofarads.

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
# The flow takes the synthesis target from the first clk_period line.
set clk_period  2035.0
set pclk_period 10000.0

create_clock -name clk  -period $clk_period  [get_ports clk]
create_clock -name pclk -period $pclk_period [get_ports pclk]

# The APB bridge crosses through synchronizers only.
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------
set apb_pattern   {^(psel|penable|pwrite|paddr|pwdata|pstrb|pprot|prdata|pready|pslverr)(\[[0-9]+\])?$}
set reset_pattern {^(rst_n|presetn)$}

set core_inputs  {}
set core_outputs {}
set apb_inputs   {}
set apb_outputs  {}

foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {[regexp $reset_pattern $name]} {
    continue
  }
  if {[regexp $apb_pattern $name]} {
    lappend apb_inputs $port
  } else {
    lappend core_inputs $port
  }
}

foreach port [all_outputs] {
  if {[regexp $apb_pattern [get_full_name $port]]} {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Core ports connect to registers of the neighboring block or of the link
# SerDes. Inputs arrive 800 ps (max) and 100 ps (min) after the edge, and
# outputs must be valid 800 ps before the next edge (max) and held 50 ps
# after it (min).
set_input_delay  -clock clk -max 800.0 $core_inputs
set_input_delay  -clock clk -min 100.0 $core_inputs
set_output_delay -clock clk -max 800.0 $core_outputs
set_output_delay -clock clk -min -50.0 $core_outputs

# APB inputs arrive 4,000 ps (max) and 200 ps (min) after the edge, and
# outputs must be valid 4,000 ps before the next edge and held 100 ps after
# it.
if {[llength $apb_inputs] > 0} {
  set_input_delay  -clock pclk -max 4000.0 $apb_inputs
  set_input_delay  -clock pclk -min 200.0  $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -clock pclk -max 4000.0 $apb_outputs
  set_output_delay -clock pclk -min -100.0 $apb_outputs
}

# Resets are asserted asynchronously and released through the reset
# synchronizers, so the port-to-synchronizer paths are not timed. The delays
# are still given so that every port is constrained.
set_input_delay  -clock clk  -max 800.0  [get_ports rst_n]
set_input_delay  -clock clk  -min 100.0  [get_ports rst_n]
set_input_delay  -clock pclk -max 4000.0 [get_ports presetn]
set_input_delay  -clock pclk -min 200.0  [get_ports presetn]
set_false_path -from [get_ports {rst_n presetn}]

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
