// ============================================================================
// nkr_wst_ctx.v  Generation contexts and their bundle records
// ============================================================================

module nkr_wst_ctx #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input create_valid,
    input [WST_CTX_W-1:0] create_ctx,
    input [NKR_GEN_W-1:0] create_gen,
    input [NKR_SNAP_W-1:0] create_snap,
    input supersede_valid,
    input record_valid,
    input [WST_CTX_W-1:0] record_ctx,
    input [NKR_BUNDLE_W-1:0] record_bundle,
    input record_failed,
    input [WST_GENS-1:0] release_ctx,
    output [WST_GENS-1:0] ctx_live,
    output [WST_GENS-1:0] ctx_superseded,
    output [WST_GENS*NKR_GEN_W-1:0] ctx_gen,
    output [WST_GENS*NKR_SNAP_W-1:0] ctx_snap,
    input [WST_SEEN_PORTS*WST_CTX_W-1:0] seen_ctx,
    input [WST_SEEN_PORTS*NKR_BUNDLE_W-1:0] seen_bundle,
    output [WST_SEEN_PORTS-1:0] seen_alloc,
    output [WST_SEEN_PORTS-1:0] seen_failed
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam WST_CTX_W = $clog2(NKR_WST_GENS);
  localparam WST_SEEN_PORTS = 3;
  localparam WST_GENS = NKR_WST_GENS;

  localparam integer WST_BUNDLE_END_I = NKR_BUNDLES;
  localparam [NKR_BUNDLE_W:0] WST_BUNDLE_END = WST_BUNDLE_END_I[NKR_BUNDLE_W:0];
  localparam [NKR_BUNDLES-1:0] WST_BIT0 = 1;

  genvar c;
  genvar p;

  // ==========================================================================
  // Contexts
  // ==========================================================================
  generate
    for (c = 0; c < WST_GENS; c = c + 1) begin : g_ctx
      localparam [WST_CTX_W-1:0] CTX_ID = c;

      reg wst_live_q;
      reg wst_superseded_q;
      reg [NKR_GEN_W-1:0] wst_gen_q;
      reg [NKR_SNAP_W-1:0] wst_snap_q;
      reg [NKR_BUNDLES-1:0] wst_alloc_q;
      reg [NKR_BUNDLES-1:0] wst_failed_q;

      wire wst_create = create_valid && create_ctx == CTX_ID;
      wire wst_record = record_valid && record_ctx == CTX_ID;
      wire [NKR_BUNDLES-1:0] wst_record_bit =
          {{(NKR_BUNDLES - 1) {1'b0}}, wst_record} << record_bundle;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wst_live_q       <= 1'b0;
          wst_superseded_q <= 1'b0;
          wst_gen_q        <= {NKR_GEN_W{1'b0}};
          wst_snap_q       <= {NKR_SNAP_W{1'b0}};
          wst_alloc_q      <= {NKR_BUNDLES{1'b0}};
          wst_failed_q     <= {NKR_BUNDLES{1'b0}};
        end else begin
          if (wst_create) begin
            wst_live_q <= 1'b1;
            wst_superseded_q <= 1'b0;
            wst_gen_q <= create_gen;
            wst_snap_q <= create_snap;
            // The allocation that creates the context is its first record
            wst_alloc_q <= (wst_record && !record_failed) ? wst_record_bit : {NKR_BUNDLES{1'b0}};
            wst_failed_q <= (wst_record && record_failed) ? wst_record_bit : {NKR_BUNDLES{1'b0}};
          end else begin
            if (release_ctx[c]) begin
              wst_live_q <= 1'b0;
            end
            if (supersede_valid && wst_live_q) begin
              wst_superseded_q <= 1'b1;
            end
            if (wst_record && !record_failed) begin
              wst_alloc_q <= wst_alloc_q | wst_record_bit;
            end
            if (wst_record && record_failed) begin
              wst_failed_q <= wst_failed_q | wst_record_bit;
            end
          end
        end
      end

      assign ctx_live[c]                        = wst_live_q;
      assign ctx_superseded[c]                  = wst_superseded_q;
      assign ctx_gen[c*NKR_GEN_W+:NKR_GEN_W]    = wst_gen_q;
      assign ctx_snap[c*NKR_SNAP_W+:NKR_SNAP_W] = wst_snap_q;
    end
  endgenerate

  // ==========================================================================
  // Bundle record reads
  // ==========================================================================
  // A bundle index past NKR_BUNDLES reads as never seen.
  generate
    for (p = 0; p < WST_SEEN_PORTS; p = p + 1) begin : g_seen
      wire [   WST_CTX_W-1:0] wst_ctx = seen_ctx[p*WST_CTX_W+:WST_CTX_W];
      wire [NKR_BUNDLE_W-1:0] wst_bundle = seen_bundle[p*NKR_BUNDLE_W+:NKR_BUNDLE_W];
      wire                    wst_in_range = {1'b0, wst_bundle} < WST_BUNDLE_END;
      wire [    WST_GENS-1:0] wst_alloc_bits;
      wire [    WST_GENS-1:0] wst_failed_bits;

      // Read by shifting, so that the index may be wider than the record
      for (c = 0; c < WST_GENS; c = c + 1) begin : g_ctx_read
        assign wst_alloc_bits[c]  = |((g_ctx[c].wst_alloc_q >> wst_bundle) & WST_BIT0);
        assign wst_failed_bits[c] = |((g_ctx[c].wst_failed_q >> wst_bundle) & WST_BIT0);
      end

      assign seen_alloc[p]  = wst_in_range && wst_alloc_bits[wst_ctx];
      assign seen_failed[p] = wst_in_range && wst_failed_bits[wst_ctx];
    end
  endgenerate

endmodule
