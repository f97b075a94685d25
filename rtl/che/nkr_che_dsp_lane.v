// ============================================================================
// nkr_che_dsp_lane.v  Despread of one lane, z = sat19(rnd(conj(p) * y, 12))
// ============================================================================

// One module for all lanes, so that synthesis maps it once
module nkr_che_dsp_lane (
    input                         clk,
    input      [ NKR_PILOT_W-1:0] lane_pilot_i_s1,
    input      [ NKR_PILOT_W-1:0] lane_pilot_q_s1,
    input      [NKR_SAMPLE_W-1:0] lane_y_i_s1,
    input      [NKR_SAMPLE_W-1:0] lane_y_q_s1,
    output reg [     NKR_Z_W-1:0] lane_z_re_s4,
    output reg [     NKR_Z_W-1:0] lane_z_im_s4
);

  `include "nkr_defs.vh"

  localparam PRODUCT_W = 2 * NKR_SAMPLE_W;
  localparam SUM_W = PRODUCT_W + 2;
  localparam ROUNDED_W = SUM_W - 12;
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 << 11;
  localparam signed [ROUNDED_W-1:0] Z_MAX = (1 << (NKR_Z_W - 1)) - 1;
  localparam signed [ROUNDED_W-1:0] Z_MIN = -((1 << (NKR_Z_W - 1)) - 1);

  wire signed [ NKR_PILOT_W-1:0] dsp_pilot_i_s1 = lane_pilot_i_s1;
  wire signed [ NKR_PILOT_W-1:0] dsp_pilot_q_s1 = lane_pilot_q_s1;
  wire signed [NKR_SAMPLE_W-1:0] dsp_y_i_s1 = lane_y_i_s1;
  wire signed [NKR_SAMPLE_W-1:0] dsp_y_q_s1 = lane_y_q_s1;

  // s2: products
  reg signed  [   PRODUCT_W-1:0] dsp_ii_s2;
  reg signed  [   PRODUCT_W-1:0] dsp_qq_s2;
  reg signed  [   PRODUCT_W-1:0] dsp_iq_s2;
  reg signed  [   PRODUCT_W-1:0] dsp_qi_s2;

  always @(posedge clk) begin
    dsp_ii_s2 <= dsp_pilot_i_s1 * dsp_y_i_s1;
    dsp_qq_s2 <= dsp_pilot_q_s1 * dsp_y_q_s1;
    dsp_iq_s2 <= dsp_pilot_i_s1 * dsp_y_q_s1;
    dsp_qi_s2 <= dsp_pilot_q_s1 * dsp_y_i_s1;
  end

  // s3: real and imaginary parts rounded
  wire signed [SUM_W-1:0] dsp_ii_wide_s2 = {{2{dsp_ii_s2[PRODUCT_W-1]}}, dsp_ii_s2};
  wire signed [SUM_W-1:0] dsp_qq_wide_s2 = {{2{dsp_qq_s2[PRODUCT_W-1]}}, dsp_qq_s2};
  wire signed [SUM_W-1:0] dsp_iq_wide_s2 = {{2{dsp_iq_s2[PRODUCT_W-1]}}, dsp_iq_s2};
  wire signed [SUM_W-1:0] dsp_qi_wide_s2 = {{2{dsp_qi_s2[PRODUCT_W-1]}}, dsp_qi_s2};
  // The 12 rounded bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] dsp_re_s2 = dsp_ii_wide_s2 + dsp_qq_wide_s2 + ROUND_HALF;
  wire signed [SUM_W-1:0] dsp_im_s2 = dsp_iq_wide_s2 - dsp_qi_wide_s2 + ROUND_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [ROUNDED_W-1:0] dsp_re_s3;
  reg signed [ROUNDED_W-1:0] dsp_im_s3;

  always @(posedge clk) begin
    dsp_re_s3 <= dsp_re_s2[SUM_W-1:12];
    dsp_im_s3 <= dsp_im_s2[SUM_W-1:12];
  end

  // s4: saturation
  always @(posedge clk) begin
    lane_z_re_s4 <= (dsp_re_s3 > Z_MAX) ? Z_MAX[NKR_Z_W-1:0] :
                    (dsp_re_s3 < Z_MIN) ? Z_MIN[NKR_Z_W-1:0] : dsp_re_s3[NKR_Z_W-1:0];
    lane_z_im_s4 <= (dsp_im_s3 > Z_MAX) ? Z_MAX[NKR_Z_W-1:0] :
                    (dsp_im_s3 < Z_MIN) ? Z_MIN[NKR_Z_W-1:0] : dsp_im_s3[NKR_Z_W-1:0];
  end

endmodule
