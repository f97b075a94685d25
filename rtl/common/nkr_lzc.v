// ============================================================================
// nkr_lzc.v  Leading zero count, binary tree
// ============================================================================

module nkr_lzc #(
    parameter WIDTH   = 32,
    parameter COUNT_W = 6
) (
    input  [  WIDTH-1:0] value,
    output [COUNT_W-1:0] count,
    output               zero
);

  localparam LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam PAD_W = 1 << LEVELS;

  // Parameter check
  generate
    if ((1 << COUNT_W) <= WIDTH) begin : g_bad_count_w
      nkr_lzc_count_w_too_small u_bad_count_w ();
    end
  endgenerate

  // Zeros below the LSB leave every nonzero count unchanged
  wire [PAD_W-1:0] lzc_value_pad;

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign lzc_value_pad = {value, {(PAD_W - WIDTH) {1'b0}}};
    end else begin : g_no_pad
      assign lzc_value_pad = value;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Tree
  // --------------------------------------------------------------------------
  // Node n of level l covers 2^l bits and gives an all-zero flag and the
  // l-bit count of its leading zeros, which is all ones when it is zero.
  genvar level;
  genvar node;

  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam NODES = PAD_W >> level;
      wire [      NODES-1:0] lzc_zero;
      wire [NODES*level-1:0] lzc_count;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 1) begin : g_leaf
          assign lzc_zero[node]  = !lzc_value_pad[2*node+1] && !lzc_value_pad[2*node];
          assign lzc_count[node] = !lzc_value_pad[2*node+1];
        end else begin : g_merge
          localparam CHILD_W = level - 1;
          localparam HIGH_LSB = (2 * node + 1) * CHILD_W;
          localparam LOW_LSB = 2 * node * CHILD_W;

          wire lzc_high_zero = g_level[level-1].lzc_zero[2*node+1];
          wire lzc_low_zero = g_level[level-1].lzc_zero[2*node];
          wire [CHILD_W-1:0] lzc_high_count = g_level[level-1].lzc_count[HIGH_LSB+:CHILD_W];
          wire [CHILD_W-1:0] lzc_low_count = g_level[level-1].lzc_count[LOW_LSB+:CHILD_W];

          assign lzc_zero[node] = lzc_high_zero && lzc_low_zero;
          assign lzc_count[node*level+:level] = lzc_high_zero ? {1'b1, lzc_low_count} :
              {1'b0, lzc_high_count};
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  localparam [COUNT_W-1:0] LZC_ALL = WIDTH[COUNT_W-1:0];

  wire               lzc_root_zero = g_level[LEVELS].lzc_zero[0];
  wire [ LEVELS-1:0] lzc_root_count = g_level[LEVELS].lzc_count[LEVELS-1:0];
  wire [COUNT_W-1:0] lzc_root_count_ext;

  generate
    if (COUNT_W > LEVELS) begin : g_extend
      assign lzc_root_count_ext = {{(COUNT_W - LEVELS) {1'b0}}, lzc_root_count};
    end else begin : g_fit
      assign lzc_root_count_ext = lzc_root_count;
    end
  endgenerate

  assign count = lzc_root_zero ? LZC_ALL : lzc_root_count_ext;
  assign zero  = lzc_root_zero;

endmodule
