// ============================================================================
// nkr_mac_cmac.v  Four products of one complex MAC
// ============================================================================

// One module for all CMACs of the array, so that synthesis maps it once
module nkr_mac_cmac (
    input                              clk,
    input                              cmac_v_s1,
    input             [ NKR_MU_CW-1:0] cmac_w_s1,
    input             [NKR_WORD_W-1:0] cmac_d_s1,
    output reg signed [    PROD_W-1:0] cmac_rr_s2,
    output reg signed [    PROD_W-1:0] cmac_ii_s2,
    output reg signed [    PROD_W-1:0] cmac_ri_s2,
    output reg signed [    PROD_W-1:0] cmac_ir_s2
);

  `include "nkr_defs.vh"

  localparam W_W = NKR_MU_W;
  localparam OP_W = NKR_EST_W;
  localparam PROD_W = W_W + OP_W;

  wire signed [ W_W-1:0] cmac_w_re_s1 = cmac_w_s1[W_W-1:0];
  wire signed [ W_W-1:0] cmac_w_im_s1 = cmac_w_s1[NKR_MU_CW-1:W_W];
  wire signed [OP_W-1:0] cmac_d_re_s1 = cmac_d_s1[OP_W-1:0];
  wire signed [OP_W-1:0] cmac_d_im_s1 = cmac_d_s1[NKR_WORD_W-1:OP_W];

  always @(posedge clk) begin
    if (cmac_v_s1) begin
      cmac_rr_s2 <= cmac_w_re_s1 * cmac_d_re_s1;
      cmac_ii_s2 <= cmac_w_im_s1 * cmac_d_im_s1;
      cmac_ri_s2 <= cmac_w_re_s1 * cmac_d_im_s1;
      cmac_ir_s2 <= cmac_w_im_s1 * cmac_d_re_s1;
    end
  end

endmodule
