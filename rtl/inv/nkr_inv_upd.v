// ============================================================================
// nkr_inv_upd.v  Elimination update a - r*q in the internal float
// ============================================================================
// Operands in cycle 0, result combinational in cycle 4 for the caller to
// register. The leading operand sets the window, and the other one is
// shifted before the product so that no stage holds a shift ahead of its add.

module nkr_inv_upd #(
    parameter MANT_W = 24,
    parameter EXP_W  = 10
) (
    input                      clk,
    input                      en,
    input  signed [MANT_W-1:0] a_re,
    input  signed [MANT_W-1:0] a_im,
    input  signed [ EXP_W-1:0] a_exp,
    input  signed [MANT_W-1:0] r_re,
    input  signed [MANT_W-1:0] r_im,
    input  signed [ EXP_W-1:0] r_exp,
    input  signed [MANT_W-1:0] q_re,
    input  signed [MANT_W-1:0] q_im,
    input  signed [ EXP_W-1:0] q_exp,
    input                      diag,
    output signed [MANT_W-1:0] out_re,
    output signed [MANT_W-1:0] out_im,
    output signed [ EXP_W-1:0] out_exp,
    output                     out_zero
);

  localparam SUM_W = 2 * MANT_W + 2;
  localparam WIN_W = 3 * MANT_W;
  localparam EW = EXP_W + 3;
  localparam SH_W = $clog2(4 * MANT_W + 1) + 1;
  localparam signed [EW-1:0] LEAD_GAP = MANT_W - 1;
  localparam signed [EW-1:0] SHIFT_CAP = 2 * MANT_W;
  localparam [SH_W-1:0] WIN_SHIFT_MAX = WIN_W;

  // Zero with a sign, so that a conditional keeps its operands signed
  localparam signed [SUM_W-1:0] SUM_ZERO = 0;

  // --------------------------------------------------------------------------
  // Cycle 0, leading operand and operand shifts
  // --------------------------------------------------------------------------
  wire upd_a_nz = (a_re != 0) || (a_im != 0);
  wire upd_p_nz = ((r_re != 0) || (r_im != 0)) && ((q_re != 0) || (q_im != 0));
  wire signed [EW-1:0] upd_a_exp = {{(EW - EXP_W) {a_exp[EXP_W-1]}}, a_exp};
  wire signed [EW-1:0] upd_p_exp = {{(EW - EXP_W) {r_exp[EXP_W-1]}}, r_exp} +
      {{(EW - EXP_W) {q_exp[EXP_W-1]}}, q_exp};
  wire upd_prod_lead = upd_p_nz && (!upd_a_nz || (upd_p_exp + LEAD_GAP >= upd_a_exp));

  // a * 2^sa with sa = a_exp - p_exp or MANT_W - 1, floored and capped at -2W
  wire signed [EW-1:0] upd_sa_raw = upd_prod_lead ? (upd_a_exp - upd_p_exp) : LEAD_GAP;
  wire signed [EW-1:0] upd_sa = (upd_sa_raw < -SHIFT_CAP) ? -SHIFT_CAP : upd_sa_raw;
  wire signed [EW-1:0] upd_a_shift_full = SHIFT_CAP - upd_sa;
  wire [SH_W-1:0] upd_a_shift = (upd_a_shift_full > WIN_W) ? WIN_SHIFT_MAX :
      upd_a_shift_full[SH_W-1:0];
  wire signed [WIN_W-1:0] upd_a_re_win = {a_re, {(2 * MANT_W) {1'b0}}};
  wire signed [WIN_W-1:0] upd_a_im_win = {a_im, {(2 * MANT_W) {1'b0}}};
  // The shifted a always fits the low SUM_W bits of the window
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WIN_W-1:0] upd_a_re_sh = upd_a_re_win >>> upd_a_shift;
  wire signed [WIN_W-1:0] upd_a_im_sh = upd_a_im_win >>> upd_a_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  // q shifted right when a leads
  wire signed [EW-1:0] upd_d_raw = upd_a_exp - LEAD_GAP - upd_p_exp;
  // Capped at 2W, so the low SH_W bits hold the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [EW-1:0] upd_d = upd_prod_lead ? {EW{1'b0}} : ((upd_d_raw < 0) ? {EW{1'b0}} :
      ((upd_d_raw > SHIFT_CAP) ? SHIFT_CAP : upd_d_raw));
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [MANT_W-1:0] upd_q_re_sh = q_re >>> upd_d[SH_W-1:0];
  wire signed [MANT_W-1:0] upd_q_im_sh = q_im >>> upd_d[SH_W-1:0];
  wire signed [EW-1:0] upd_win_exp = upd_prod_lead ? upd_p_exp : (upd_a_exp - LEAD_GAP);

  reg signed [SUM_W-1:0] upd_a_re_c1;
  reg signed [SUM_W-1:0] upd_a_im_c1;
  reg signed [MANT_W-1:0] upd_q_re_c1;
  reg signed [MANT_W-1:0] upd_q_im_c1;
  reg signed [MANT_W-1:0] upd_r_re_c1;
  reg signed [MANT_W-1:0] upd_r_im_c1;
  reg signed [EW-1:0] upd_exp_c1;
  reg upd_diag_c1;

  always @(posedge clk) begin
    if (en) begin
      upd_a_re_c1 <= upd_a_re_sh[SUM_W-1:0];
      upd_a_im_c1 <= upd_a_im_sh[SUM_W-1:0];
      upd_q_re_c1 <= upd_q_re_sh;
      upd_q_im_c1 <= upd_q_im_sh;
      upd_r_re_c1 <= r_re;
      upd_r_im_c1 <= r_im;
      upd_exp_c1  <= upd_win_exp;
      upd_diag_c1 <= diag;
    end
  end

  // --------------------------------------------------------------------------
  // Cycle 1, products of q with each half of r
  // --------------------------------------------------------------------------
  // A 24x24 multiply does not fit one cycle, so r is split at HALF_W and the
  // partial products are added to a in cycle 2. The sum is exact, so the
  // result is that of the full products.
  localparam HALF_W = MANT_W / 2;
  localparam PART_W = MANT_W + HALF_W + 1;

  wire signed [MANT_W-HALF_W-1:0] upd_r_re_hi = upd_r_re_c1[MANT_W-1:HALF_W];
  wire signed [MANT_W-HALF_W-1:0] upd_r_im_hi = upd_r_im_c1[MANT_W-1:HALF_W];
  wire signed [         HALF_W:0] upd_r_re_lo = {1'b0, upd_r_re_c1[HALF_W-1:0]};
  wire signed [         HALF_W:0] upd_r_im_lo = {1'b0, upd_r_im_c1[HALF_W-1:0]};

  reg signed  [       PART_W-1:0] upd_rr_hi_c2;
  reg signed  [       PART_W-1:0] upd_rr_lo_c2;
  reg signed  [       PART_W-1:0] upd_ii_hi_c2;
  reg signed  [       PART_W-1:0] upd_ii_lo_c2;
  reg signed  [       PART_W-1:0] upd_ri_hi_c2;
  reg signed  [       PART_W-1:0] upd_ri_lo_c2;
  reg signed  [       PART_W-1:0] upd_ir_hi_c2;
  reg signed  [       PART_W-1:0] upd_ir_lo_c2;
  reg signed  [        SUM_W-1:0] upd_a_re_c2;
  reg signed  [        SUM_W-1:0] upd_a_im_c2;
  reg signed  [           EW-1:0] upd_exp_c2;
  reg                             upd_diag_c2;

  always @(posedge clk) begin
    if (en) begin
      upd_rr_hi_c2 <= upd_r_re_hi * upd_q_re_c1;
      upd_rr_lo_c2 <= upd_r_re_lo * upd_q_re_c1;
      upd_ii_hi_c2 <= upd_r_im_hi * upd_q_im_c1;
      upd_ii_lo_c2 <= upd_r_im_lo * upd_q_im_c1;
      upd_ri_hi_c2 <= upd_r_re_hi * upd_q_im_c1;
      upd_ri_lo_c2 <= upd_r_re_lo * upd_q_im_c1;
      upd_ir_hi_c2 <= upd_r_im_hi * upd_q_re_c1;
      upd_ir_lo_c2 <= upd_r_im_lo * upd_q_re_c1;
      upd_a_re_c2  <= upd_a_re_c1;
      upd_a_im_c2  <= upd_a_im_c1;
      upd_exp_c2   <= upd_exp_c1;
      upd_diag_c2  <= upd_diag_c1;
    end
  end

  // --------------------------------------------------------------------------
  // Cycle 2, a - r*q, five operands into one carry-propagate add
  // --------------------------------------------------------------------------
  reg signed [SUM_W-1:0] upd_s_re_c3;
  reg signed [SUM_W-1:0] upd_s_im_c3;
  reg signed [   EW-1:0] upd_exp_c3;

  function automatic signed [SUM_W-1:0] hi_ext;
    input signed [PART_W-1:0] value;
    begin
      hi_ext = {{(SUM_W - HALF_W - PART_W) {value[PART_W-1]}}, value, {HALF_W{1'b0}}};
    end
  endfunction

  function automatic signed [SUM_W-1:0] lo_ext;
    input signed [PART_W-1:0] value;
    begin
      lo_ext = {{(SUM_W - PART_W) {value[PART_W-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    if (en) begin
      upd_s_re_c3 <= upd_a_re_c2 - hi_ext(
          upd_rr_hi_c2
      ) - lo_ext(
          upd_rr_lo_c2
      ) + hi_ext(
          upd_ii_hi_c2
      ) + lo_ext(
          upd_ii_lo_c2
      );
      upd_s_im_c3 <= upd_diag_c2 ? SUM_ZERO : (upd_a_im_c2 - hi_ext(
          upd_ri_hi_c2
      ) - lo_ext(
          upd_ri_lo_c2
      ) - hi_ext(
          upd_ir_hi_c2
      ) - lo_ext(
          upd_ir_lo_c2
      ));
      upd_exp_c3 <= upd_exp_c2;
    end
  end

  // --------------------------------------------------------------------------
  // Cycles 3 and 4, normalize and round
  // --------------------------------------------------------------------------
  nkr_inv_norm #(
      .IN_W  (SUM_W),
      .MANT_W(MANT_W),
      .EIN_W (EW),
      .EXP_W (EXP_W)
  ) u_norm (
      .clk     (clk),
      .en      (en),
      .in_re   (upd_s_re_c3),
      .in_im   (upd_s_im_c3),
      .in_exp  (upd_exp_c3),
      .out_re  (out_re),
      .out_im  (out_im),
      .out_exp (out_exp),
      .out_zero(out_zero)
  );

endmodule
