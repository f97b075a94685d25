// ============================================================================
// nkr_probe_relax.v  Adder stage beside an over-long stage, timing probe
// ============================================================================

// ABC maps each module without a required time, so area recovery may slow
// every path down to the longest one it sees. The accumulator here has no
// logic in common with the two chained multiplies. With SPLIT set, the
// multiplies are registered between them.
module nkr_probe_relax #(
    parameter WIDTH = 44,
    parameter SPLIT = 0
) (
    input  wire             clk,
    input  wire             probe_first_in,
    input  wire [WIDTH-1:0] probe_addend_in,
    input  wire [     15:0] probe_a_in,
    input  wire [     15:0] probe_b_in,
    input  wire [     15:0] probe_c_in,
    output wire [WIDTH-1:0] probe_sum_out,
    output wire [     47:0] probe_chain_out
);

  // --------------------------------------------------------------------------
  // Accumulator
  // --------------------------------------------------------------------------
  reg             probe_first_s0;
  reg [WIDTH-1:0] probe_addend_s0;
  reg [WIDTH-1:0] probe_sum_s1;

  always @(posedge clk) begin
    probe_first_s0  <= probe_first_in;
    probe_addend_s0 <= probe_addend_in;
  end

  always @(posedge clk) begin
    if (probe_first_s0) begin
      probe_sum_s1 <= probe_addend_s0;
    end else begin
      probe_sum_s1 <= probe_sum_s1 + probe_addend_s0;
    end
  end

  assign probe_sum_out = probe_sum_s1;

  // --------------------------------------------------------------------------
  // Two chained multiplies
  // --------------------------------------------------------------------------
  reg signed [15:0] probe_a_s0;
  reg signed [15:0] probe_b_s0;
  reg signed [15:0] probe_c_s0;
  reg signed [47:0] probe_chain_q;

  always @(posedge clk) begin
    probe_a_s0 <= probe_a_in;
    probe_b_s0 <= probe_b_in;
    probe_c_s0 <= probe_c_in;
  end

  generate
    if (SPLIT == 0) begin : g_fused
      always @(posedge clk) begin
        probe_chain_q <= probe_a_s0 * probe_b_s0 * probe_c_s0;
      end
    end else begin : g_split
      reg signed [31:0] probe_ab_s1;
      reg signed [15:0] probe_c_s1;

      always @(posedge clk) begin
        probe_ab_s1   <= probe_a_s0 * probe_b_s0;
        probe_c_s1    <= probe_c_s0;
        probe_chain_q <= probe_ab_s1 * probe_c_s1;
      end
    end
  endgenerate

  assign probe_chain_out = probe_chain_q;

endmodule
