// ============================================================================
// nkr_wst_cam.v  Bundle-to-slot lookup over the slot tags
// ============================================================================

module nkr_wst_cam #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input [NKR_WST_GENS-1:0] ctx_hit,
    input [NKR_WST_SLOTS-1:0] bundle_eq,
    input [NKR_WST_SLOTS-1:0] slot_mapped,
    input [NKR_WST_SLOTS*WST_CTX_W-1:0] slot_ctx,
    output [NKR_WST_SLOTS-1:0] match,
    output hit,
    output [NKR_WST_SLOT_W-1:0] slot
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam WST_CTX_W = $clog2(NKR_WST_GENS);

  // --------------------------------------------------------------------------
  // Tag compare
  // --------------------------------------------------------------------------
  // Every mapped slot holds the context and bundle it was allocated for, so
  // the maps of all live generations are read with one compare per slot. At
  // most one slot matches, because a bundle is allocated once a context. The
  // bundle compare comes registered from the cycle before.
  genvar s;
  genvar b;

  generate
    for (s = 0; s < NKR_WST_SLOTS; s = s + 1) begin : g_slot
      assign match[s] = slot_mapped[s] && ctx_hit[slot_ctx[s*WST_CTX_W+:WST_CTX_W]] && bundle_eq[s];
    end
  endgenerate

  // One-hot to index
  generate
    for (b = 0; b < NKR_WST_SLOT_W; b = b + 1) begin : g_bit
      wire [NKR_WST_SLOTS-1:0] cam_bit_mask;

      for (s = 0; s < NKR_WST_SLOTS; s = s + 1) begin : g_mask
        assign cam_bit_mask[s] = ((s >> b) & 1) == 1;
      end

      assign slot[b] = |(match & cam_bit_mask);
    end
  endgenerate

  assign hit = |match;

endmodule
