// ============================================================================
// tb_sweep_a16_l4.sv  Sweep build of 16 antennas and 4 layers
// ============================================================================

module tb_sweep_a16_l4;

  parameter int NKR_ANTENNAS = 64;
  parameter int NKR_LAYERS = 16;
  parameter int NKR_PRBS = 273;

  `include "nkr_tb_sweep.svh"

endmodule
