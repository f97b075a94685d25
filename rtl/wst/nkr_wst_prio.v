// ============================================================================
// nkr_wst_prio.v  Lowest-index priority encoder as a tree
// ============================================================================

module nkr_wst_prio #(
    parameter WIDTH   = 144,
    parameter INDEX_W = 8
) (
    input [WIDTH-1:0] request,
    output found,
    output [INDEX_W-1:0] index
);

  localparam PAD = 1 << INDEX_W;

  // Parameter check
  generate
    if (INDEX_W < 1 || WIDTH > PAD) begin : g_bad_width
      nkr_wst_prio_index_too_narrow u_bad_width ();
    end
  endgenerate

  wire [PAD-1:0] prio_request;

  generate
    if (PAD > WIDTH) begin : g_pad
      assign prio_request = {{(PAD - WIDTH) {1'b0}}, request};
    end else begin : g_no_pad
      assign prio_request = request;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Pairwise tree
  // --------------------------------------------------------------------------
  // Level k has PAD >> k nodes, each with a found bit and a k-bit index of
  // the lowest request below it.
  genvar level;
  genvar node;

  generate
    for (level = 1; level <= INDEX_W; level = level + 1) begin : g_level
      localparam NODES = PAD >> level;
      wire [      NODES-1:0] prio_found;
      wire [NODES*level-1:0] prio_index;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 1) begin : g_leaf
          assign prio_found[node] = prio_request[2*node] || prio_request[2*node+1];
          assign prio_index[node] = !prio_request[2*node];
        end else begin : g_inner
          wire prio_low_found = g_level[level-1].prio_found[2*node];
          wire prio_high_found = g_level[level-1].prio_found[2*node+1];
          wire [level-2:0] prio_low_index = g_level[level-1].prio_index[2*node*(level-1)+:level-1];
          wire [level-2:0] prio_high_index =
              g_level[level-1].prio_index[(2*node+1)*(level-1)+:level-1];

          assign prio_found[node] = prio_low_found || prio_high_found;
          assign prio_index[node*level+:level] = prio_low_found ? {1'b0, prio_low_index} :
              {1'b1, prio_high_index};
        end
      end
    end
  endgenerate

  assign found = g_level[INDEX_W].prio_found[0];
  assign index = g_level[INDEX_W].prio_index[INDEX_W-1:0];

endmodule
