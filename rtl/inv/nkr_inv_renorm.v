// ============================================================================
// nkr_inv_renorm.v  Short-range float normalization with round half up
// ============================================================================
// Combinational. The caller guarantees that a nonzero input has between
// LEAD_MIN and LEAD_MIN + 3 redundant sign bits, which holds for a product of
// two normalized mantissas and for the Newton reciprocal.

module nkr_inv_renorm #(
    parameter IN_W     = 48,
    parameter MANT_W   = 24,
    parameter LEAD_MIN = 2,
    parameter EIN_W    = 12,
    parameter EXP_W    = 10
) (
    input  signed [  IN_W-1:0] in_re,
    input  signed [  IN_W-1:0] in_im,
    input  signed [ EIN_W-1:0] in_exp,
    output signed [MANT_W-1:0] out_re,
    output signed [MANT_W-1:0] out_im,
    output signed [ EXP_W-1:0] out_exp,
    output                     out_zero
);

  localparam EW = EIN_W + 2;
  localparam signed [EW-1:0] EXP_TOP = (1 <<< (EXP_W - 1)) - 1;
  localparam signed [EW-1:0] EXP_BOT = -EXP_TOP;
  localparam signed [EXP_W-1:0] EXP_ZERO = -(1 <<< (EXP_W - 1));
  localparam integer SHIFT_BASE_I = IN_W - MANT_W + 1 - LEAD_MIN;
  localparam signed [EW-1:0] SHIFT_BASE = SHIFT_BASE_I[EW-1:0];

  // Redundant sign bits beyond the guaranteed ones, 0 to 3
  function automatic [1:0] extra_lead;
    input [IN_W-1:0] value;
    reg sign;
    begin
      sign = value[IN_W-1];
      if (value[IN_W-2-LEAD_MIN] != sign) extra_lead = 2'd0;
      else if (value[IN_W-3-LEAD_MIN] != sign) extra_lead = 2'd1;
      else if (value[IN_W-4-LEAD_MIN] != sign) extra_lead = 2'd2;
      else extra_lead = 2'd3;
    end
  endfunction

  wire [1:0] renorm_re_extra = extra_lead(in_re);
  wire [1:0] renorm_im_extra = extra_lead(in_im);
  wire [1:0] renorm_extra = (renorm_re_extra < renorm_im_extra) ? renorm_re_extra : renorm_im_extra;
  wire renorm_zero = !(|in_re) && !(|in_im);

  // Only the top MANT_W bits of the shifted value are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IN_W-1:0] renorm_re_shift = (in_re << LEAD_MIN) << renorm_extra;
  wire [IN_W-1:0] renorm_im_shift = (in_im << LEAD_MIN) << renorm_extra;
  /* verilator lint_on UNUSEDSIGNAL */
  // The rounding bit drops out of the incremented value
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MANT_W:0] renorm_re_inc = {renorm_re_shift[IN_W-1], renorm_re_shift[IN_W-1-:MANT_W]}
      + {{MANT_W{1'b0}}, 1'b1};
  wire signed [MANT_W:0] renorm_im_inc = {renorm_im_shift[IN_W-1], renorm_im_shift[IN_W-1-:MANT_W]}
      + {{MANT_W{1'b0}}, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [EW-1:0] renorm_exp_ext = {{2{in_exp[EIN_W-1]}}, in_exp};
  wire signed [EW-1:0] renorm_extra_ext = $signed({{(EW - 2) {1'b0}}, renorm_extra});
  wire signed [EW-1:0] renorm_exp = renorm_exp_ext + SHIFT_BASE - renorm_extra_ext;

  wire renorm_null = renorm_zero || (renorm_exp < EXP_BOT);

  assign out_re = renorm_null ? {MANT_W{1'b0}} : renorm_re_inc[MANT_W:1];
  assign out_im = renorm_null ? {MANT_W{1'b0}} : renorm_im_inc[MANT_W:1];
  assign out_exp  = renorm_null ? EXP_ZERO : ((renorm_exp > EXP_TOP) ? EXP_TOP[EXP_W-1:0] :
      renorm_exp[EXP_W-1:0]);
  assign out_zero = renorm_null;

endmodule
