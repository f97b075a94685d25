# ============================================================================
# probe.sdc  Clock and port delays for the arithmetic timing probes
# ============================================================================
# ASAP7 time unit is the picosecond.

set clk_period 2035.0

create_clock -name clk -period $clk_period [get_ports clk]

# Every probe port is registered inside, so the port budgets only keep the
# port paths out of the register-to-register figures.
set_input_delay  -clock clk -max 400.0 [all_inputs -no_clocks]
set_input_delay  -clock clk -min 20.0  [all_inputs -no_clocks]
set_output_delay -clock clk -max 400.0 [all_outputs]
set_output_delay -clock clk -min 20.0  [all_outputs]
