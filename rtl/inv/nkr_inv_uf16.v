// ============================================================================
// nkr_inv_uf16.v  Positive value to UF16, round half up
// ============================================================================
// Value in cycle 0, code combinational in cycle 1 for the caller to register.

module nkr_inv_uf16 #(
    parameter IN_W  = 48,
    parameter EIN_W = 12,
    parameter BIAS  = 15
) (
    input                     clk,
    input         [ IN_W-1:0] in_val,
    input  signed [EIN_W-1:0] in_exp,
    output        [     15:0] out_code
);

  localparam CNT_W = $clog2(IN_W) + 1;
  localparam EW = EIN_W + 2;
  localparam CW = EW + 13;
  localparam integer IN_W_I = IN_W;
  localparam signed [EW-1:0] IN_BITS = IN_W_I[EW-1:0];
  localparam integer BIAS_I = BIAS;
  localparam signed [EW-1:0] BIAS_E = BIAS_I[EW-1:0];

  wire [CNT_W-1:0] uf_lead;
  wire             uf_zero;

  nkr_lzc #(
      .WIDTH  (IN_W),
      .COUNT_W(CNT_W)
  ) u_lzc (
      .value(in_val),
      .count(uf_lead),
      .zero (uf_zero)
  );

  // Exponent field and the right shift that keeps one bit for the rounding
  wire signed [EW-1:0] uf_exp = {{2{in_exp[EIN_W-1]}}, in_exp};
  wire signed [EW-1:0] uf_bits = IN_BITS - $signed({{(EW - CNT_W) {1'b0}}, uf_lead});
  wire signed [EW-1:0] uf_ex = uf_exp + uf_bits - 1 + BIAS_E;
  wire signed [EW-1:0] uf_shift = (uf_ex >= 1) ? (uf_bits - 13) : -(uf_exp + 11 + BIAS_E);

  // Fourteen bits remain after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IN_W-1:0] uf_half = (uf_shift < 0) ? (in_val << (-uf_shift)) : (in_val >> uf_shift);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [13:0] uf_half_c1;
  reg signed [EW-1:0] uf_ex_c1;
  reg uf_zero_c1;
  reg uf_wide_c1;

  always @(posedge clk) begin
    uf_half_c1 <= uf_half[13:0];
    uf_ex_c1   <= uf_ex;
    uf_zero_c1 <= uf_zero;
    uf_wide_c1 <= (uf_shift < 0) ? 1'b0 : ((uf_half >> 14) != {IN_W{1'b0}});
  end

  // The rounding can carry into bit 13
  /* verilator lint_off UNUSEDSIGNAL */
  wire [14:0] uf_inc = {1'b0, uf_half_c1} + 15'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [13:0] uf_m = uf_inc[14:1];
  wire signed [CW-1:0] uf_ex_ext = {{(CW - EW) {uf_ex_c1[EW-1]}}, uf_ex_c1};
  wire signed [CW-1:0] uf_m_ext = $signed({{(CW - 14) {1'b0}}, uf_m});
  wire signed [CW-1:0] uf_code_full = (uf_ex_c1 >= 1) ? ((uf_ex_ext <<< 11) + uf_m_ext -
      2048) : uf_m_ext;
  wire uf_over = (uf_ex_c1 > 31) || uf_wide_c1 || (uf_code_full > 65535);

  assign out_code = uf_zero_c1 ? 16'd0 : (uf_over ? 16'hFFFF : uf_code_full[15:0]);

endmodule
