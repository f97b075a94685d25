// ============================================================================
// tb_sweep_a32_l8.sv  Sweep build of 32 antennas and 8 layers
// ============================================================================

module tb_sweep_a32_l8;

  parameter int NKR_ANTENNAS = 64;
  parameter int NKR_LAYERS = 16;
  parameter int NKR_PRBS = 273;

  `include "nkr_tb_sweep.svh"

endmodule
