// ============================================================================
// nkr_gram_cmac.v  One Gram entry, products to accumulator
// ============================================================================

// One module for all entries of a kind, so that synthesis maps it once.
// A diagonal entry is real and keeps only the real half.
module nkr_gram_cmac #(
    parameter DIAG = 0
) (
    input                   clk,
    input                   cmac_v_s1,
    input                   cmac_v_s2,
    input                   cmac_v_s3,
    input                   cmac_first_s3,
    input  [ NKR_EST_W-1:0] cmac_hi_re_s1,
    input  [ NKR_EST_W-1:0] cmac_hi_im_s1,
    input  [ NKR_EST_W-1:0] cmac_hj_re_s1,
    input  [ NKR_EST_W-1:0] cmac_hj_im_s1,
    output [NKR_GRAM_W-1:0] cmac_re_next,
    output [NKR_GRAM_W-1:0] cmac_im_next
);

  `include "nkr_defs.vh"

  localparam GRAM_PROD_W = 2 * NKR_EST_W;
  localparam GRAM_PSUM_W = GRAM_PROD_W + 1;

  wire signed [NKR_EST_W-1:0] gram_hi_re = cmac_hi_re_s1;
  wire signed [NKR_EST_W-1:0] gram_hi_im = cmac_hi_im_s1;
  wire signed [NKR_EST_W-1:0] gram_hj_re = cmac_hj_re_s1;
  wire signed [NKR_EST_W-1:0] gram_hj_im = cmac_hj_im_s1;

  // Real part
  reg signed [GRAM_PROD_W-1:0] gram_rr_s2;
  reg signed [GRAM_PROD_W-1:0] gram_ii_s2;
  reg signed [GRAM_PSUM_W-1:0] gram_re_s3;
  reg signed [NKR_GRAM_W-1:0] gram_re_q;
  wire signed [NKR_GRAM_W-1:0] gram_re_base = cmac_first_s3 ? {NKR_GRAM_W{1'b0}} : gram_re_q;
  wire signed [NKR_GRAM_W-1:0] gram_re_next = gram_re_base + $signed(
      {{(NKR_GRAM_W - GRAM_PSUM_W) {gram_re_s3[GRAM_PSUM_W-1]}}, gram_re_s3}
  );

  always @(posedge clk) begin
    if (cmac_v_s1) begin
      gram_rr_s2 <= gram_hi_re * gram_hj_re;
      gram_ii_s2 <= gram_hi_im * gram_hj_im;
    end
    if (cmac_v_s2) begin
      gram_re_s3 <= $signed({gram_rr_s2[GRAM_PROD_W-1], gram_rr_s2}) +
          $signed({gram_ii_s2[GRAM_PROD_W-1], gram_ii_s2});
    end
    if (cmac_v_s3) begin
      gram_re_q <= gram_re_next;
    end
  end

  assign cmac_re_next = gram_re_next;

  // Imaginary part
  generate
    if (DIAG != 0) begin : g_diag
      assign cmac_im_next = {NKR_GRAM_W{1'b0}};
    end else begin : g_off
      reg signed [GRAM_PROD_W-1:0] gram_ri_s2;
      reg signed [GRAM_PROD_W-1:0] gram_ir_s2;
      reg signed [GRAM_PSUM_W-1:0] gram_im_s3;
      reg signed [NKR_GRAM_W-1:0] gram_im_q;
      wire signed [NKR_GRAM_W-1:0] gram_im_base = cmac_first_s3 ? {NKR_GRAM_W{1'b0}} : gram_im_q;
      wire signed [NKR_GRAM_W-1:0] gram_im_next = gram_im_base + $signed(
          {{(NKR_GRAM_W - GRAM_PSUM_W) {gram_im_s3[GRAM_PSUM_W-1]}}, gram_im_s3}
      );

      always @(posedge clk) begin
        if (cmac_v_s1) begin
          gram_ri_s2 <= gram_hi_re * gram_hj_im;
          gram_ir_s2 <= gram_hi_im * gram_hj_re;
        end
        if (cmac_v_s2) begin
          gram_im_s3 <= $signed({gram_ri_s2[GRAM_PROD_W-1], gram_ri_s2}) -
              $signed({gram_ir_s2[GRAM_PROD_W-1], gram_ir_s2});
        end
        if (cmac_v_s3) begin
          gram_im_q <= gram_im_next;
        end
      end

      assign cmac_im_next = gram_im_next;
    end
  endgenerate

endmodule
