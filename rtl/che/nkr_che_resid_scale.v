// ============================================================================
// nkr_che_resid_scale.v  One residual term, rnd(|S|^2 * RECIP, 24)
// ============================================================================

// One module for all terms, so that synthesis maps it once
module nkr_che_resid_scale (
    input                        clk,
    input      [   ENERGY_W-1:0] scale_energy_r3,
    input      [    RECIP_W-1:0] scale_recip_r3,
    output reg [NKR_RESID_W-1:0] scale_term_r6
);

  `include "nkr_defs.vh"

  localparam SUM_W = 26;
  localparam RECIP_W = NKR_RECIP_N_W + 1;
  localparam RECIP_LO_W = 12;
  localparam RECIP_HI_W = RECIP_W - RECIP_LO_W;
  localparam ENERGY_W = 2 * SUM_W;
  localparam X_QUARTER_W = ENERGY_W / 4;
  localparam QPROD_W = X_QUARTER_W + RECIP_HI_W;
  localparam TERM_FULL_W = NKR_RESID_W + 24;
  localparam [TERM_FULL_W-1:0] ROUND_HALF = 1 << 23;

  // r4: partial products of |S|^2 * RECIP, |S|^2 in quarters
  wire [RECIP_W-RECIP_LO_W-1:0] rsd_r_hi_r3 = scale_recip_r3[RECIP_W-1:RECIP_LO_W];
  wire [RECIP_LO_W-1:0] rsd_r_lo_r3 = scale_recip_r3[RECIP_LO_W-1:0];
  reg [4*QPROD_W-1:0] rsd_ph_r4;
  reg [4*QPROD_W-1:0] rsd_pl_r4;
  integer quarter;

  always @(posedge clk) begin
    for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
      rsd_ph_r4[quarter*QPROD_W+:QPROD_W] <= {{(QPROD_W - X_QUARTER_W) {1'b0}},
          scale_energy_r3[quarter*X_QUARTER_W+:X_QUARTER_W]} *
          {{(QPROD_W - RECIP_HI_W) {1'b0}}, rsd_r_hi_r3};
      rsd_pl_r4[quarter*QPROD_W+:QPROD_W] <= {{(QPROD_W - X_QUARTER_W) {1'b0}},
          scale_energy_r3[quarter*X_QUARTER_W+:X_QUARTER_W]} *
          {{(QPROD_W - RECIP_LO_W) {1'b0}}, rsd_r_lo_r3};
    end
  end

  // r5: two sums of four products, the upper one with the rounding half
  wire [QPROD_W-1:0] rsd_ph3_r4 = rsd_ph_r4[3*QPROD_W+:QPROD_W];
  wire [QPROD_W-1:0] rsd_pl3_r4 = rsd_pl_r4[3*QPROD_W+:QPROD_W];
  wire [QPROD_W-1:0] rsd_ph2_r4 = rsd_ph_r4[2*QPROD_W+:QPROD_W];
  wire [QPROD_W-1:0] rsd_pl2_r4 = rsd_pl_r4[2*QPROD_W+:QPROD_W];
  wire [QPROD_W-1:0] rsd_ph1_r4 = rsd_ph_r4[QPROD_W+:QPROD_W];
  wire [QPROD_W-1:0] rsd_pl1_r4 = rsd_pl_r4[QPROD_W+:QPROD_W];
  wire [QPROD_W-1:0] rsd_ph0_r4 = rsd_ph_r4[0+:QPROD_W];
  wire [QPROD_W-1:0] rsd_pl0_r4 = rsd_pl_r4[0+:QPROD_W];
  wire [TERM_FULL_W-1:0] rsd_upper_r4 =
      {{(TERM_FULL_W - QPROD_W - 3 * X_QUARTER_W - RECIP_LO_W) {1'b0}}, rsd_ph3_r4,
       {(3 * X_QUARTER_W + RECIP_LO_W) {1'b0}}} +
      {{(TERM_FULL_W - QPROD_W - 3 * X_QUARTER_W) {1'b0}}, rsd_pl3_r4,
       {(3 * X_QUARTER_W) {1'b0}}} +
      {{(TERM_FULL_W - QPROD_W - 2 * X_QUARTER_W - RECIP_LO_W) {1'b0}}, rsd_ph2_r4,
       {(2 * X_QUARTER_W + RECIP_LO_W) {1'b0}}} +
      {{(TERM_FULL_W - QPROD_W - 2 * X_QUARTER_W) {1'b0}}, rsd_pl2_r4,
       {(2 * X_QUARTER_W) {1'b0}}} + ROUND_HALF;
  wire [TERM_FULL_W-1:0] rsd_lower_r4 =
      {{(TERM_FULL_W - QPROD_W - X_QUARTER_W - RECIP_LO_W) {1'b0}}, rsd_ph1_r4,
       {(X_QUARTER_W + RECIP_LO_W) {1'b0}}} +
      {{(TERM_FULL_W - QPROD_W - X_QUARTER_W) {1'b0}}, rsd_pl1_r4, {X_QUARTER_W{1'b0}}} +
      {{(TERM_FULL_W - QPROD_W - RECIP_LO_W) {1'b0}}, rsd_ph0_r4, {RECIP_LO_W{1'b0}}} +
      {{(TERM_FULL_W - QPROD_W) {1'b0}}, rsd_pl0_r4};
  reg [TERM_FULL_W-1:0] rsd_upper_r5;
  reg [TERM_FULL_W-1:0] rsd_lower_r5;

  always @(posedge clk) begin
    rsd_upper_r5 <= rsd_upper_r4;
    rsd_lower_r5 <= rsd_lower_r4;
  end

  // r6: rounded term, the rounded bits below 24 are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TERM_FULL_W-1:0] rsd_full_r5 = rsd_upper_r5 + rsd_lower_r5;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    scale_term_r6 <= rsd_full_r5[TERM_FULL_W-1:24];
  end

endmodule
