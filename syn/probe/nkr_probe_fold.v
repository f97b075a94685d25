// ============================================================================
// nkr_probe_fold.v  Accumulate-difference adder stage timing probe
// ============================================================================

module nkr_probe_fold #(
    parameter WIDTH = 44
) (
    input  wire             clk,
    input  wire             probe_first_in,
    input  wire [WIDTH-1:0] probe_plus_in,
    input  wire [WIDTH-1:0] probe_minus_in,
    output wire [WIDTH-1:0] probe_sum_out
);

  reg             probe_first_s0;
  reg [WIDTH-1:0] probe_plus_s0;
  reg [WIDTH-1:0] probe_minus_s0;
  reg [WIDTH-1:0] probe_sum_s1;

  always @(posedge clk) begin
    probe_first_s0 <= probe_first_in;
    probe_plus_s0  <= probe_plus_in;
    probe_minus_s0 <= probe_minus_in;
  end

  // One 3:2 row, then the carry-propagate add. The subtraction is the
  // inverted operand plus a carry in at the free carry LSB.
  wire [WIDTH-1:0] probe_base_s0;
  wire [WIDTH-1:0] probe_inverted_s0;
  wire [WIDTH-1:0] probe_save_s0;
  wire [WIDTH-1:0] probe_carry_s0;

  assign probe_base_s0 = probe_first_s0 ? {WIDTH{1'b0}} : probe_sum_s1;
  assign probe_inverted_s0 = ~probe_minus_s0;
  assign probe_save_s0 = probe_base_s0 ^ probe_plus_s0 ^ probe_inverted_s0;
  assign probe_carry_s0 = {
    (probe_base_s0[WIDTH-2:0] & probe_plus_s0[WIDTH-2:0])
        | (probe_base_s0[WIDTH-2:0] & probe_inverted_s0[WIDTH-2:0])
        | (probe_plus_s0[WIDTH-2:0] & probe_inverted_s0[WIDTH-2:0]),
    1'b1
  };

  always @(posedge clk) begin
    probe_sum_s1 <= probe_save_s0 + probe_carry_s0;
  end

  assign probe_sum_out = probe_sum_s1;

endmodule
