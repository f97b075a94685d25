// ============================================================================
// nkr_dl_lane.v  Calibration, rounding and clamp of one antenna lane
// ============================================================================

// One module for all lanes, so that synthesis maps it once
module nkr_dl_lane (
    input                      clk,
    input                      lane_v_c0,
    input                      lane_v_c1,
    input                      lane_v_c2,
    input  [        S_W*2-1:0] lane_sum_c0,
    input  [        2*C_W-1:0] lane_coef_c0,
    output [NKR_CSAMPLE_W-1:0] lane_data_c3,
    output                     lane_sat_c3
);

  `include "nkr_defs.vh"

  localparam S_W = 2 * NKR_EST_W + 5;
  localparam C_W = NKR_SAMPLE_W;
  localparam PROD_W = S_W + C_W;
  localparam Z_W = PROD_W + 1;
  localparam OUT_SHIFT = 30;
  localparam R_W = Z_W - OUT_SHIFT;

  localparam [Z_W-1:0] ROUND_HALF = {{(Z_W - OUT_SHIFT) {1'b0}}, 1'b1, {(OUT_SHIFT - 1) {1'b0}}};
  localparam [NKR_SAMPLE_W-1:0] OUT_POS = NKR_SAMPLE_MAX;
  localparam [NKR_SAMPLE_W-1:0] OUT_NEG = {1'b1, {(NKR_SAMPLE_W - 2) {1'b0}}, 1'b1};

  // c1 operands, c2 products, c3 complex sum with rounding
  reg signed  [   S_W-1:0] dl_c1_sre_q;
  reg signed  [   S_W-1:0] dl_c1_sim_q;
  reg signed  [   C_W-1:0] dl_c1_cre_q;
  reg signed  [   C_W-1:0] dl_c1_cim_q;
  reg signed  [PROD_W-1:0] dl_c2_rr_q;
  reg signed  [PROD_W-1:0] dl_c2_ii_q;
  reg signed  [PROD_W-1:0] dl_c2_ri_q;
  reg signed  [PROD_W-1:0] dl_c2_ir_q;
  reg signed  [   R_W-1:0] dl_c3_re_q;
  reg signed  [   R_W-1:0] dl_c3_im_q;

  // The low bits only carry the rounding into the kept part
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [   Z_W-1:0] dl_c2_re = dl_c2_rr_q - dl_c2_ii_q + $signed(ROUND_HALF);
  wire signed [   Z_W-1:0] dl_c2_im = dl_c2_ri_q + dl_c2_ir_q + $signed(ROUND_HALF);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (lane_v_c0) begin
      dl_c1_sre_q <= lane_sum_c0[S_W-1:0];
      dl_c1_sim_q <= lane_sum_c0[2*S_W-1:S_W];
      dl_c1_cre_q <= lane_coef_c0[C_W-1:0];
      dl_c1_cim_q <= lane_coef_c0[2*C_W-1:C_W];
    end
    if (lane_v_c1) begin
      dl_c2_rr_q <= dl_c1_cre_q * dl_c1_sre_q;
      dl_c2_ii_q <= dl_c1_cim_q * dl_c1_sim_q;
      dl_c2_ri_q <= dl_c1_cre_q * dl_c1_sim_q;
      dl_c2_ir_q <= dl_c1_cim_q * dl_c1_sre_q;
    end
    if (lane_v_c2) begin
      dl_c3_re_q <= dl_c2_re[Z_W-1:OUT_SHIFT];
      dl_c3_im_q <= dl_c2_im[Z_W-1:OUT_SHIFT];
    end
  end

  // Clamp
  wire signed [R_W-1:0] dl_re_r = dl_c3_re_q;
  wire signed [R_W-1:0] dl_im_r = dl_c3_im_q;
  wire signed [R_W-1:0] dl_pos = {{(R_W - NKR_SAMPLE_W) {1'b0}}, OUT_POS};
  wire dl_re_hi = dl_re_r > dl_pos;
  wire dl_re_lo = dl_re_r < -dl_pos;
  wire dl_im_hi = dl_im_r > dl_pos;
  wire dl_im_lo = dl_im_r < -dl_pos;

  wire [NKR_SAMPLE_W-1:0] dl_re_o = dl_re_hi ? OUT_POS : (dl_re_lo ? OUT_NEG
      : dl_re_r[NKR_SAMPLE_W-1:0]);
  wire [NKR_SAMPLE_W-1:0] dl_im_o = dl_im_hi ? OUT_POS : (dl_im_lo ? OUT_NEG
      : dl_im_r[NKR_SAMPLE_W-1:0]);

  assign lane_data_c3 = {dl_im_o, dl_re_o};
  assign lane_sat_c3  = dl_re_hi || dl_re_lo || dl_im_hi || dl_im_lo;

endmodule
