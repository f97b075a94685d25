// ============================================================================
// nkr_probe_add.v  Registered accumulator adder timing probe
// ============================================================================

module nkr_probe_add #(
    parameter WIDTH = 44
) (
    input  wire             clk,
    input  wire             probe_first_in,
    input  wire [WIDTH-1:0] probe_addend_in,
    output wire [WIDTH-1:0] probe_sum_out
);

  reg             probe_first_s0;
  reg [WIDTH-1:0] probe_addend_s0;
  reg [WIDTH-1:0] probe_sum_s1;

  always @(posedge clk) begin
    probe_first_s0  <= probe_first_in;
    probe_addend_s0 <= probe_addend_in;
  end

  // Accumulate modulo 2^WIDTH
  always @(posedge clk) begin
    if (probe_first_s0) begin
      probe_sum_s1 <= probe_addend_s0;
    end else begin
      probe_sum_s1 <= probe_sum_s1 + probe_addend_s0;
    end
  end

  assign probe_sum_out = probe_sum_s1;

endmodule
