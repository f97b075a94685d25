// ============================================================================
// nkr_inv_norm.v  Float normalization with round half up
// ============================================================================

module nkr_inv_norm #(
    parameter IN_W   = 50,
    parameter MANT_W = 24,
    parameter EIN_W  = 12,
    parameter EXP_W  = 10
) (
    input                      clk,
    input                      en,
    input  signed [  IN_W-1:0] in_re,
    input  signed [  IN_W-1:0] in_im,
    input  signed [ EIN_W-1:0] in_exp,
    output signed [MANT_W-1:0] out_re,
    output signed [MANT_W-1:0] out_im,
    output signed [ EXP_W-1:0] out_exp,
    output                     out_zero
);

  localparam CNT_W = $clog2(IN_W) + 1;
  localparam EW = EIN_W + 2;
  localparam signed [EW-1:0] EXP_TOP = (1 <<< (EXP_W - 1)) - 1;
  localparam signed [EW-1:0] EXP_BOT = -EXP_TOP;
  localparam signed [EXP_W-1:0] EXP_ZERO = -(1 <<< (EXP_W - 1));
  localparam integer SHIFT_BASE_I = IN_W - MANT_W + 1;
  localparam signed [EW-1:0] SHIFT_BASE = SHIFT_BASE_I[EW-1:0];

  // Parameter check
  generate
    if (IN_W < MANT_W + 1) begin : g_bad_width
      nkr_inv_norm_input_too_narrow u_bad_width ();
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 1, redundant sign bits and shift
  // --------------------------------------------------------------------------
  wire [ IN_W-2:0] norm_re_fold = in_re[IN_W-2:0] ^ {(IN_W - 1) {in_re[IN_W-1]}};
  wire [ IN_W-2:0] norm_im_fold = in_im[IN_W-2:0] ^ {(IN_W - 1) {in_im[IN_W-1]}};
  wire [CNT_W-1:0] norm_re_lead;
  wire [CNT_W-1:0] norm_im_lead;

  // The all-sign case is covered by the zero test below
  /* verilator lint_off UNUSEDSIGNAL */
  wire             norm_re_flat;
  wire             norm_im_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  nkr_lzc #(
      .WIDTH  (IN_W - 1),
      .COUNT_W(CNT_W)
  ) u_lzc_re (
      .value(norm_re_fold),
      .count(norm_re_lead),
      .zero (norm_re_flat)
  );

  nkr_lzc #(
      .WIDTH  (IN_W - 1),
      .COUNT_W(CNT_W)
  ) u_lzc_im (
      .value(norm_im_fold),
      .count(norm_im_lead),
      .zero (norm_im_flat)
  );

  wire        [ CNT_W-1:0] norm_lead = (norm_re_lead < norm_im_lead) ? norm_re_lead : norm_im_lead;
  wire                     norm_zero = !(|in_re) && !(|in_im);
  // Only the top MANT_W bits of the shifted value are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [  IN_W-1:0] norm_re_shift = in_re << norm_lead;
  wire        [  IN_W-1:0] norm_im_shift = in_im << norm_lead;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [    EW-1:0] norm_exp_ext = {{2{in_exp[EIN_W-1]}}, in_exp};
  wire signed [    EW-1:0] norm_lead_ext = $signed({{(EW - CNT_W) {1'b0}}, norm_lead});
  wire signed [    EW-1:0] norm_exp_s1 = norm_exp_ext + SHIFT_BASE - norm_lead_ext;

  reg signed  [MANT_W-1:0] norm_re_s1;
  reg signed  [MANT_W-1:0] norm_im_s1;
  reg signed  [    EW-1:0] norm_exp_s1_q;
  reg                      norm_zero_s1;

  always @(posedge clk) begin
    if (en) begin
      norm_re_s1    <= norm_re_shift[IN_W-1-:MANT_W];
      norm_im_s1    <= norm_im_shift[IN_W-1-:MANT_W];
      norm_exp_s1_q <= norm_exp_s1;
      norm_zero_s1  <= norm_zero;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2, rounding, combinational to the caller's register
  // --------------------------------------------------------------------------
  // The rounding bit drops out of the incremented value
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MANT_W:0] norm_re_inc = {norm_re_s1[MANT_W-1], norm_re_s1} + {{MANT_W{1'b0}}, 1'b1};
  wire signed [MANT_W:0] norm_im_inc = {norm_im_s1[MANT_W-1], norm_im_s1} + {{MANT_W{1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   norm_under = norm_exp_s1_q < EXP_BOT;
  wire                   norm_over = norm_exp_s1_q > EXP_TOP;
  wire                   norm_null = norm_zero_s1 || norm_under;

  assign out_re = norm_null ? {MANT_W{1'b0}} : norm_re_inc[MANT_W:1];
  assign out_im = norm_null ? {MANT_W{1'b0}} : norm_im_inc[MANT_W:1];
  assign out_exp  = norm_null ? EXP_ZERO : (norm_over ? EXP_TOP[EXP_W-1:0] :
      norm_exp_s1_q[EXP_W-1:0]);
  assign out_zero = norm_null;

endmodule
