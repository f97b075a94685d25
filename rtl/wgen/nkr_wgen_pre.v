// ============================================================================
// nkr_wgen_pre.v  Conjugate, column shift and saturation of one estimate
// ============================================================================

module nkr_wgen_pre (
    input  [  NKR_WORD_W-1:0] pre_h,
    input  [NKR_IR_CSH_W-1:0] pre_shift,
    output [  NKR_WORD_W-1:0] pre_u
);

  `include "nkr_defs.vh"

  localparam WIDE_W = NKR_EST_W + (1 << NKR_IR_CSH_W) - 1;

  localparam [NKR_EST_W-1:0] SAT_POS = NKR_EST_MAX;
  localparam [NKR_EST_W-1:0] SAT_NEG = {1'b1, {(NKR_EST_W - 2) {1'b0}}, 1'b1};

  // Both parts are shifted and clamped symmetrically, then the imaginary
  // part is negated, which equals clamping the conjugate.
  wire [NKR_EST_W-1:0] pre_re;
  wire [NKR_EST_W-1:0] pre_im;

  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire [NKR_EST_W-1:0] pre_x = pre_h[part*NKR_EST_W+:NKR_EST_W];
      wire [WIDE_W-1:0] pre_x_wide = {{(WIDE_W - NKR_EST_W) {pre_x[NKR_EST_W-1]}}, pre_x};
      wire [WIDE_W-1:0] pre_wide = pre_x_wide << pre_shift;
      wire [WIDE_W-NKR_EST_W:0] pre_upper = pre_wide[WIDE_W-1:NKR_EST_W-1];
      wire pre_neg = pre_x[NKR_EST_W-1];
      wire pre_fits = &pre_upper || ~|pre_upper;
      wire pre_at_min = pre_neg && ~|pre_wide[NKR_EST_W-2:0];
      wire pre_clip = !pre_fits || pre_at_min;
      wire [NKR_EST_W-1:0] pre_limit = pre_neg ? SAT_NEG : SAT_POS;
      wire [NKR_EST_W-1:0] pre_value = pre_clip ? pre_limit : pre_wide[NKR_EST_W-1:0];

      if (part == 0) begin : g_re
        assign pre_re = pre_value;
      end else begin : g_im
        assign pre_im = pre_value;
      end
    end
  endgenerate

  assign pre_u = {-pre_im, pre_re};

endmodule
