// ============================================================================
// nkr_gate_binds.sv  Stand-ins for bound monitors on the netlist
// ============================================================================

// The harness reads the weight-ready monitor bound into nkr_top, which needs
// the RTL hierarchy. On the netlist it is replaced by one that never reports.
module nkr_gate_wready_idle;
  logic         ready_valid = 1'b0;
  logic [  7:0] ready_bundle = 8'd0;
  longint       ready_at = -1;
  longint       ready_from = -1;
endmodule

bind nkr_top nkr_gate_wready_idle u_wready_mon ();
