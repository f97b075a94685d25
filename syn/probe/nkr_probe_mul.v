// ============================================================================
// nkr_probe_mul.v  Registered signed multiply timing probe
// ============================================================================

module nkr_probe_mul #(
    parameter A_WIDTH = 18,
    parameter B_WIDTH = 18
) (
    input  wire                       clk,
    input  wire [        A_WIDTH-1:0] probe_a_in,
    input  wire [        B_WIDTH-1:0] probe_b_in,
    output wire [A_WIDTH+B_WIDTH-1:0] probe_product_out
);

  localparam PRODUCT_WIDTH = A_WIDTH + B_WIDTH;

  reg signed [      A_WIDTH-1:0] probe_a_s0;
  reg signed [      B_WIDTH-1:0] probe_b_s0;
  reg signed [PRODUCT_WIDTH-1:0] probe_product_s1;

  always @(posedge clk) begin
    probe_a_s0 <= probe_a_in;
    probe_b_s0 <= probe_b_in;
  end

  always @(posedge clk) begin
    probe_product_s1 <= probe_a_s0 * probe_b_s0;
  end

  assign probe_product_out = probe_product_s1;

endmodule
