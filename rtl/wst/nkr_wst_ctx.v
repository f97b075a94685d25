// ============================================================================
// nkr_wst_ctx.v  Generation contexts and their bundle records
// ============================================================================

module nkr_wst_ctx #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    clk,
    rst_n,
    now,
    cfg_bundle_timeout,
    create_valid,
    create_ctx,
    create_gen,
    create_snap,
    supersede_valid,
    touch_valid,
    touch_ctx,
    record_valid,
    record_ctx,
    record_bundle,
    record_failed,
    release_ctx,
    ctx_live,
    ctx_superseded,
    ctx_stale,
    ctx_gen,
    ctx_snap,
    seen_ctx,
    seen_bundle,
    seen_alloc,
    seen_failed
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam WST_CTX_W = $clog2(NKR_WST_GENS);
  localparam WST_STAMP_W = 17;
  localparam WST_SEEN_PORTS = 3;
  localparam WST_GENS = NKR_WST_GENS;

  input clk;
  input rst_n;
  input [WST_STAMP_W-1:0] now;
  input [15:0] cfg_bundle_timeout;
  input create_valid;
  input [WST_CTX_W-1:0] create_ctx;
  input [NKR_GEN_W-1:0] create_gen;
  input [NKR_SNAP_W-1:0] create_snap;
  input supersede_valid;
  input touch_valid;
  input [WST_CTX_W-1:0] touch_ctx;
  input record_valid;
  input [WST_CTX_W-1:0] record_ctx;
  input [NKR_BUNDLE_W-1:0] record_bundle;
  input record_failed;
  input [WST_GENS-1:0] release_ctx;
  output [WST_GENS-1:0] ctx_live;
  output [WST_GENS-1:0] ctx_superseded;
  output [WST_GENS-1:0] ctx_stale;
  output [WST_GENS*NKR_GEN_W-1:0] ctx_gen;
  output [WST_GENS*NKR_SNAP_W-1:0] ctx_snap;
  input [WST_SEEN_PORTS*WST_CTX_W-1:0] seen_ctx;
  input [WST_SEEN_PORTS*NKR_BUNDLE_W-1:0] seen_bundle;
  output [WST_SEEN_PORTS-1:0] seen_alloc;
  output [WST_SEEN_PORTS-1:0] seen_failed;

  localparam [WST_STAMP_W-1:0] WST_STAMP_ZERO = {WST_STAMP_W{1'b0}};
  localparam integer WST_BUNDLE_END_I = NKR_BUNDLES;
  localparam [NKR_BUNDLE_W:0] WST_BUNDLE_END = WST_BUNDLE_END_I[NKR_BUNDLE_W:0];
  localparam [NKR_BUNDLES-1:0] WST_BIT0 = 1;

  wire [WST_STAMP_W-1:0] wst_timeout = {1'b0, cfg_bundle_timeout};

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
      reg wst_stale_q;
      reg [NKR_GEN_W-1:0] wst_gen_q;
      reg [NKR_SNAP_W-1:0] wst_snap_q;
      reg [WST_STAMP_W-1:0] wst_stamp_q;
      reg [WST_STAMP_W-1:0] wst_elapsed_s1;
      reg wst_touched_s1;
      reg [NKR_BUNDLES-1:0] wst_alloc_q;
      reg [NKR_BUNDLES-1:0] wst_failed_q;

      wire wst_create = create_valid && create_ctx == CTX_ID;
      wire wst_touch = touch_valid && touch_ctx == CTX_ID;
      wire wst_record = record_valid && record_ctx == CTX_ID;
      wire [NKR_BUNDLES-1:0] wst_record_bit =
          {{(NKR_BUNDLES - 1) {1'b0}}, wst_record} << record_bundle;

      // A context goes stale when no bundle was allocated to it for a bundle
      // timeout. The elapsed time is registered before the compare, and a
      // touch in either cycle discards the result.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wst_live_q       <= 1'b0;
          wst_superseded_q <= 1'b0;
          wst_stale_q      <= 1'b0;
          wst_gen_q        <= {NKR_GEN_W{1'b0}};
          wst_snap_q       <= {NKR_SNAP_W{1'b0}};
          wst_stamp_q      <= WST_STAMP_ZERO;
          wst_elapsed_s1   <= WST_STAMP_ZERO;
          wst_touched_s1   <= 1'b0;
          wst_alloc_q      <= {NKR_BUNDLES{1'b0}};
          wst_failed_q     <= {NKR_BUNDLES{1'b0}};
        end else begin
          wst_elapsed_s1 <= now - wst_stamp_q;
          wst_touched_s1 <= wst_create || wst_touch;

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

          if (wst_create || wst_touch) begin
            wst_stamp_q <= now;
            wst_stale_q <= 1'b0;
          end else if (wst_live_q && !wst_touched_s1 && wst_elapsed_s1 >= wst_timeout) begin
            wst_stale_q <= 1'b1;
          end
        end
      end

      assign ctx_live[c]                        = wst_live_q;
      assign ctx_superseded[c]                  = wst_superseded_q;
      assign ctx_stale[c]                       = wst_stale_q;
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
