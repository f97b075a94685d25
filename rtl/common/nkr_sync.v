// ============================================================================
// nkr_sync.v  Multi-flop synchronizer
// ============================================================================

module nkr_sync #(
    parameter WIDTH  = 1,
    parameter STAGES = 2
) (
    input              clk,
    input              rst_n,
    input  [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  // Parameter check
  generate
    if (STAGES < 2) begin : g_bad_stages
      nkr_sync_needs_two_stages u_bad_stages ();
    end
  endgenerate

  // Flop chain
  reg [WIDTH*STAGES-1:0] sync_chain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_chain_q <= {WIDTH * STAGES{1'b0}};
    end else begin
      sync_chain_q <= {sync_chain_q[WIDTH*(STAGES-1)-1:0], d};
    end
  end

  assign q = sync_chain_q[WIDTH*STAGES-1-:WIDTH];

endmodule
