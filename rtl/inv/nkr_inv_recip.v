// ============================================================================
// nkr_inv_recip.v  Float reciprocal, seed table and one Newton step
// ============================================================================
// Input in cycle 0, result combinational in cycle 3 for the caller to
// register. The input is a positive normalized real float.

module nkr_inv_recip #(
    parameter MANT_W = 24,
    parameter EXP_W  = 10,
    parameter SPLIT  = 0
) (
    input                      clk,
    input                      en,
    input         [MANT_W-1:0] in_mant,
    input  signed [ EXP_W-1:0] in_exp,
    output signed [MANT_W-1:0] out_mant,
    output signed [ EXP_W-1:0] out_exp
);

  localparam X_W = MANT_W - 2;  // mantissa without sign and guard bit
  localparam V_W = MANT_W + 10;  // x * seed
  localparam Y_W = MANT_W + 23;  // seed * (2 - x * seed), signed container
  localparam EIN_W = EXP_W + 3;
  localparam signed [EIN_W-1:0] EXP_BIAS = -(2 * MANT_W + 18);

  // --------------------------------------------------------------------------
  // Cycle 0, guard-bit case and seed address
  // --------------------------------------------------------------------------
  wire recip_top = in_mant[MANT_W-2];
  wire [X_W-1:0] recip_x = recip_top ? {1'b1, {(X_W - 1) {1'b0}}} : in_mant[X_W-1:0];
  wire signed [EIN_W-1:0] recip_exp = $signed(
      {{(EIN_W - EXP_W) {in_exp[EXP_W-1]}}, in_exp}
  ) + $signed(
      {{(EIN_W - 1) {1'b0}}, recip_top}
  );
  wire [7:0] recip_index = recip_x[X_W-2-:8];
  wire [11:0] recip_seed;
  reg [X_W-1:0] recip_x_c1;

  // The table register has no enable, so in a stalled cycle it reads the
  // held operand again and its seed stays in step with recip_x_c1
  wire [7:0] recip_rom_index = en ? recip_index : recip_x_c1[X_W-2-:8];

  nkr_recip_rom #(
      .INDEX_W(8),
      .SEED_W (12)
  ) u_rom (
      .clk  (clk),
      .index(recip_rom_index),
      .seed (recip_seed)
  );

  reg signed [EIN_W-1:0] recip_exp_c1;

  always @(posedge clk) begin
    if (en) begin
      recip_x_c1   <= recip_x;
      recip_exp_c1 <= recip_exp;
    end
  end

  // --------------------------------------------------------------------------
  // Cycle 1, x * seed
  // --------------------------------------------------------------------------
  reg [V_W-1:0] recip_v_c2;
  reg [11:0] recip_seed_c2;
  reg signed [EIN_W-1:0] recip_exp_c2;

  always @(posedge clk) begin
    if (en) begin
      recip_v_c2    <= {12'd0, recip_x_c1} * {{(V_W - 12) {1'b0}}, recip_seed};
      recip_seed_c2 <= recip_seed;
      recip_exp_c2  <= recip_exp_c1;
    end
  end

  // --------------------------------------------------------------------------
  // Cycle 2, seed * (2^V_W - v)
  // --------------------------------------------------------------------------
  // The complement is sized on its own, before the product widens it
  wire [V_W-1:0] recip_v_not = ~recip_v_c2;
  wire [Y_W-2:0] recip_y;
  reg signed [EIN_W-1:0] recip_exp_c3;

  always @(posedge clk) begin
    if (en) begin
      recip_exp_c3 <= EXP_BIAS - recip_exp_c2;
    end
  end

  generate
    if (SPLIT) begin : g_split
      // Two partial products at half of the seed, summed with the +1 of the
      // negation in cycle 3, where the whole multiply-add missed setup in
      // one cycle. The sum is taken modulo 2^(Y_W-1) as in the single form.
      localparam SEED_H = 6;
      localparam PP_W = V_W + SEED_H;

      wire [PP_W-1:0] recip_v_not_w = {{SEED_H{1'b0}}, recip_v_not};
      wire [PP_W-1:0] recip_seed_lo = {{V_W{1'b0}}, recip_seed_c2[SEED_H-1:0]};
      wire [PP_W-1:0] recip_seed_hi = {{V_W{1'b0}}, recip_seed_c2[11:SEED_H]};
      reg [PP_W-1:0] recip_pp_lo_c3;
      reg [PP_W-1:0] recip_pp_hi_c3;
      reg [11:0] recip_seed_c3;

      always @(posedge clk) begin
        if (en) begin
          recip_pp_lo_c3 <= recip_seed_lo * recip_v_not_w;
          recip_pp_hi_c3 <= recip_seed_hi * recip_v_not_w;
          recip_seed_c3  <= recip_seed_c2;
        end
      end

      assign recip_y = {recip_pp_hi_c3, {SEED_H{1'b0}}}
          + {{(Y_W - 1 - PP_W) {1'b0}}, recip_pp_lo_c3} + {{(Y_W - 13) {1'b0}}, recip_seed_c3};
    end else begin : g_single
      // The +1 of the negation is folded into the sum
      wire [Y_W-2:0] recip_y_prod = {{(V_W - 12) {1'b0}}, recip_seed_c2} * recip_v_not;
      reg  [Y_W-2:0] recip_y_c3;

      always @(posedge clk) begin
        if (en) begin
          recip_y_c3 <= recip_y_prod + {{(Y_W - 13) {1'b0}}, recip_seed_c2};
        end
      end

      assign recip_y = recip_y_c3;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Cycle 3, normalize
  // --------------------------------------------------------------------------
  wire signed [Y_W-1:0] recip_y_s = {1'b0, recip_y};
  wire signed [MANT_W-1:0] recip_im_unused;
  wire recip_zero_unused;

  nkr_inv_renorm #(
      .IN_W    (Y_W),
      .MANT_W  (MANT_W),
      .LEAD_MIN(0),
      .EIN_W   (EIN_W),
      .EXP_W   (EXP_W)
  ) u_renorm (
      .in_re   (recip_y_s),
      .in_im   ({Y_W{1'b0}}),
      .in_exp  (recip_exp_c3),
      .out_re  (out_mant),
      .out_im  (recip_im_unused),
      .out_exp (out_exp),
      .out_zero(recip_zero_unused)
  );

endmodule
