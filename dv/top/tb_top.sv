// ============================================================================
// tb_top.sv  Top-level testbench, one test per run
// ============================================================================

module tb_top #(
    parameter int NKR_ANTENNAS = 64,
    parameter int NKR_LAYERS   = 16,
    parameter int NKR_PRBS     = 273,
    parameter int CHIPS        = 1
);

  import nkr_tb_pkg::*;

  nkr_tb_harness #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS),
      .CHIPS       (CHIPS)
  ) u_harness ();

  // Environment of chip 0, created by the test
  nkr_env env;

  `include "nkr_tests.svh"

  // ==========================================================================
  // Dispatch on +test
  // ==========================================================================
  initial begin
    string name;
    #0.001;
    if (!$value$plusargs("test=%s", name)) begin
      $display("FAIL tb_top: no +test=<name> given");
      $finish;
    end
    nkr_run_test(name);
    $finish;
  end

endmodule
