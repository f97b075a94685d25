// ============================================================================
// nkr_inv_scale.v  Positive value to the 24-bit scale format
// ============================================================================
// Value in cycle 0, {exp, mant} combinational in cycle 1 for the caller to
// register. Value mant * 2^-exp, mant normalized to 18 bits.

module nkr_inv_scale #(
    parameter IN_W  = 60,
    parameter EIN_W = 12
) (
    input                     clk,
    input         [ IN_W-1:0] in_val,
    input  signed [EIN_W-1:0] in_exp,
    output        [     23:0] out_code
);

  localparam CNT_W = $clog2(IN_W) + 1;
  localparam EW = EIN_W + 2;
  localparam integer IN_W_I = IN_W;
  localparam signed [EW-1:0] IN_BITS = IN_W_I[EW-1:0];

  wire [CNT_W-1:0] sc_lead;
  wire             sc_zero;

  nkr_lzc #(
      .WIDTH  (IN_W),
      .COUNT_W(CNT_W)
  ) u_lzc (
      .value(in_val),
      .count(sc_lead),
      .zero (sc_zero)
  );

  wire signed [EW-1:0] sc_exp_in = {{2{in_exp[EIN_W-1]}}, in_exp};
  wire signed [EW-1:0] sc_bits = IN_BITS - $signed({{(EW - CNT_W) {1'b0}}, sc_lead});
  wire [IN_W+18:0] sc_ext = {in_val, 19'd0};

  // Nineteen bits remain after the shift, one of them for the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IN_W+18:0] sc_half = sc_ext >> sc_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [18:0] sc_half_c1;
  reg signed [EW-1:0] sc_exp_c1;
  reg sc_zero_c1;

  always @(posedge clk) begin
    sc_half_c1 <= sc_half[18:0];
    sc_exp_c1  <= -(sc_exp_in + sc_bits - 18);
    sc_zero_c1 <= sc_zero;
  end

  // The rounding can carry into bit 18
  /* verilator lint_off UNUSEDSIGNAL */
  wire [19:0] sc_inc = {1'b0, sc_half_c1} + 20'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire sc_carry = sc_inc[19];
  wire [17:0] sc_mant = sc_carry ? 18'h20000 : sc_inc[18:1];
  wire signed [EW-1:0] sc_exp = sc_exp_c1 - $signed({{(EW - 1) {1'b0}}, sc_carry});

  assign out_code = sc_zero_c1 ? 24'd0 : ((sc_exp < 0) ? {6'd0, 18'h3FFFF} : ((sc_exp > 63) ?
      24'd0 : {sc_exp[5:0], sc_mant}));

endmodule
