// ============================================================================
// nkr_che_est_comp.v  One estimate component, h = sat18(rnd(S * RECIP))
// ============================================================================

// One module for all components, so that synthesis maps it once
module nkr_che_est_comp (
    input                      clk,
    input      [    SUM_W-1:0] comp_sum_f2,
    input      [  RECIP_W-1:0] comp_recip_f2,
    input      [   FULL_W-1:0] comp_round_e1,
    input      [          2:0] comp_scale_e2,
    output reg [NKR_EST_W-1:0] comp_h_e4,
    output reg                 comp_clamp_e4
);

  `include "nkr_defs.vh"

  localparam SUM_W = 26;
  localparam RECIP_W = NKR_RECIP_N_W + 1;
  localparam RECIP_LO_W = 12;
  localparam RECIP_HI_W = RECIP_W - RECIP_LO_W;
  localparam SUM_LO_W = 13;
  localparam SUM_HI_W = SUM_W - SUM_LO_W;
  localparam HH_PROD_W = SUM_HI_W + RECIP_HI_W + 1;
  localparam HL_PROD_W = SUM_HI_W + RECIP_LO_W + 1;
  localparam LH_PROD_W = SUM_LO_W + RECIP_HI_W + 2;
  localparam LL_PROD_W = SUM_LO_W + RECIP_LO_W + 2;
  localparam FULL_W = SUM_W + RECIP_W + 1;
  localparam SHIFTED_W = FULL_W - 19;
  localparam signed [SHIFTED_W-1:0] EST_MAX = NKR_EST_MAX;
  localparam signed [SHIFTED_W-1:0] EST_MIN = -NKR_EST_MAX;

  // S and RECIP are each split in two, so that every multiply is at most
  // 14 x 14 bits and the four products are summed in the next stage.
  wire signed [ SUM_HI_W-1:0] est_sum_hi_f2 = comp_sum_f2[SUM_W-1:SUM_LO_W];
  wire signed [   SUM_LO_W:0] est_sum_lo_f2 = {1'b0, comp_sum_f2[SUM_LO_W-1:0]};
  wire signed [ RECIP_HI_W:0] est_recip_hi_f2 = {1'b0, comp_recip_f2[RECIP_W-1:RECIP_LO_W]};
  wire signed [ RECIP_LO_W:0] est_recip_lo_f2 = {1'b0, comp_recip_f2[RECIP_LO_W-1:0]};

  // e1: partial products
  reg signed  [HH_PROD_W-1:0] est_hh_e1;
  reg signed  [HL_PROD_W-1:0] est_hl_e1;
  reg signed  [LH_PROD_W-1:0] est_lh_e1;
  reg signed  [LL_PROD_W-1:0] est_ll_e1;

  always @(posedge clk) begin
    est_hh_e1 <= est_sum_hi_f2 * est_recip_hi_f2;
    est_hl_e1 <= est_sum_hi_f2 * est_recip_lo_f2;
    est_lh_e1 <= est_sum_lo_f2 * est_recip_hi_f2;
    est_ll_e1 <= est_sum_lo_f2 * est_recip_lo_f2;
  end

  // e2: full product with the rounding half
  wire signed [FULL_W-1:0] est_hh_wide_e1 = {est_hh_e1, {(SUM_LO_W + RECIP_LO_W) {1'b0}}};
  wire signed [FULL_W-1:0] est_hl_wide_e1 = {
    {(FULL_W - HL_PROD_W - SUM_LO_W) {est_hl_e1[HL_PROD_W-1]}}, est_hl_e1, {SUM_LO_W{1'b0}}
  };
  wire signed [FULL_W-1:0] est_lh_wide_e1 = {
    {(FULL_W - LH_PROD_W - RECIP_LO_W) {est_lh_e1[LH_PROD_W-1]}}, est_lh_e1, {RECIP_LO_W{1'b0}}
  };
  wire signed [FULL_W-1:0] est_ll_wide_e1 = {
    {(FULL_W - LL_PROD_W) {est_ll_e1[LL_PROD_W-1]}}, est_ll_e1
  };
  reg signed [FULL_W-1:0] est_full_e2;

  always @(posedge clk) begin
    est_full_e2 <= est_hh_wide_e1 + est_hl_wide_e1 + est_lh_wide_e1 + est_ll_wide_e1 +
        $signed(comp_round_e1);
  end

  // e3: shift by s. The low 18 bits are always shifted out, because F is
  // at most 7.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [FULL_W-1:0] est_shifted_e2 = est_full_e2 >>> (5'd26 - {2'b00, comp_scale_e2});
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [SHIFTED_W-1:0] est_value_e3;

  always @(posedge clk) begin
    est_value_e3 <= est_shifted_e2[SHIFTED_W-1:0];
  end

  // e4: saturation
  always @(posedge clk) begin
    comp_h_e4     <= (est_value_e3 > EST_MAX) ? EST_MAX[NKR_EST_W-1:0] :
                     (est_value_e3 < EST_MIN) ? EST_MIN[NKR_EST_W-1:0] :
                     est_value_e3[NKR_EST_W-1:0];
    comp_clamp_e4 <= est_value_e3 > EST_MAX || est_value_e3 < EST_MIN;
  end

endmodule
