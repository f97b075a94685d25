// ============================================================================
// nkr_wst_ctl.v  Slot allocation, lookups, readers, pins and timeouts
// ============================================================================

module nkr_wst_ctl #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input [15:0] cfg_bundle_timeout,
    input che_alloc_valid,
    input [NKR_GEN_W-1:0] che_alloc_gen,
    input [NKR_BUNDLE_W-1:0] che_alloc_bundle,
    input [NKR_SNAP_W-1:0] che_alloc_snap,
    output wst_alloc_done,
    output wst_alloc_ok,
    output [WST_SLOT_W-1:0] wst_alloc_slot,
    input che_done_valid,
    input [WST_SLOT_W-1:0] che_done_slot,
    input [NKR_BF_W-1:0] che_done_flags,
    input gram_taken_valid,
    input [WST_SLOT_W-1:0] gram_taken_slot,
    input wgen_find_valid,
    input [NKR_GEN_W-1:0] wgen_find_gen,
    input [NKR_BUNDLE_W-1:0] wgen_find_bundle,
    output wst_find_done,
    output wst_find_ok,
    output [WST_SLOT_W-1:0] wst_find_slot,
    input wgen_meta_valid,
    input [WST_SLOT_W-1:0] wgen_meta_slot,
    input wgen_meta_state_valid,
    output meta_wr_en,
    output [WST_SLOT_W-1:0] meta_wr_slot,
    input ld0_req,
    input [NKR_GEN_W-1:0] ld0_gen,
    input [NKR_BUNDLE_W-1:0] ld0_bundle,
    input ld0_retire,
    output ld0_meta_rd_en,
    output [WST_SLOT_W-1:0] ld0_meta_rd_slot,
    output wst_ld0_done,
    output [NKR_LD_W-1:0] wst_ld0_status,
    output [WST_SLOT_W-1:0] wst_ld0_slot,
    input ld1_req,
    input [NKR_GEN_W-1:0] ld1_gen,
    input [NKR_BUNDLE_W-1:0] ld1_bundle,
    input ld1_retire,
    output ld1_meta_rd_en,
    output [WST_SLOT_W-1:0] ld1_meta_rd_slot,
    output wst_ld1_done,
    output [NKR_LD_W-1:0] wst_ld1_status,
    output [WST_SLOT_W-1:0] wst_ld1_slot,
    input dl_pin_bind_valid,
    input dl_pin_bind_ctx,
    input [NKR_GEN_W-1:0] dl_pin_bind_gen,
    output wst_pin_bind_done,
    output wst_pin_bind_ok,
    output [NKR_SNAP_W-1:0] wst_pin_bind_snap,
    input dl_pin_unpin_valid,
    input dl_pin_unpin_ctx,
    input [NKR_BUNDLE_W-1:0] dl_pin_unpin_bundle,
    input dl_pin_release_valid,
    input dl_pin_release_ctx,
    input ing_hold_add,
    input [NKR_GEN_W-1:0] ing_hold_gen,
    input mac_hold_sub,
    input [NKR_GEN_W-1:0] mac_hold_gen,
    output [NKR_ERR_W-1:0] wst_err,
    output [NKR_CNT_W-1:0] wst_cnt
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam WST_CTX_W = $clog2(NKR_WST_GENS);
  localparam WST_GENS = NKR_WST_GENS;
  localparam WST_SLOTS = NKR_WST_SLOTS;
  localparam WST_SLOT_W = NKR_WST_SLOT_W;
  localparam WST_PINS = 2;
  localparam WST_STAMP_W = 17;
  localparam WST_BAD_W = 4;

  localparam [WST_SLOTS-1:0] WST_SLOT_ONE = 1;
  localparam [WST_SLOTS-1:0] WST_SLOTS_NONE = {WST_SLOTS{1'b0}};
  localparam integer WST_BUNDLE_END_I = NKR_BUNDLES;
  localparam [NKR_BUNDLE_W:0] WST_BUNDLE_END = WST_BUNDLE_END_I[NKR_BUNDLE_W:0];

  genvar s;
  genvar c;

  // ==========================================================================
  // Request registers
  // ==========================================================================
  reg                     wst_alloc_v_s1;
  reg  [   NKR_GEN_W-1:0] wst_alloc_gen_s1;
  reg  [NKR_BUNDLE_W-1:0] wst_alloc_bundle_s1;
  reg  [  NKR_SNAP_W-1:0] wst_alloc_snap_s1;
  reg                     wst_done_v_s1;
  reg  [  WST_SLOT_W-1:0] wst_done_slot_s1;
  reg                     wst_done_invalid_s1;
  reg                     wst_taken_v_s1;
  reg  [  WST_SLOT_W-1:0] wst_taken_slot_s1;
  reg                     wst_find_v_s1;
  reg  [   NKR_GEN_W-1:0] wst_find_gen_s1;
  reg                     wst_meta_v_s1;
  reg  [  WST_SLOT_W-1:0] wst_meta_slot_s1;
  reg                     wst_meta_state_s1;
  reg                     wst_ld0_v_s1;
  reg  [   NKR_GEN_W-1:0] wst_ld0_gen_s1;
  reg  [NKR_BUNDLE_W-1:0] wst_ld0_bundle_s1;
  reg                     wst_ld0_retire_s1;
  reg                     wst_ld1_v_s1;
  reg  [   NKR_GEN_W-1:0] wst_ld1_gen_s1;
  reg  [NKR_BUNDLE_W-1:0] wst_ld1_bundle_s1;
  reg                     wst_ld1_retire_s1;
  reg                     wst_bind_v_s1;
  reg                     wst_bind_ctx_s1;
  reg  [   NKR_GEN_W-1:0] wst_bind_gen_s1;
  reg                     wst_unpin_v_s1;
  reg                     wst_unpin_ctx_s1;
  reg                     wst_release_v_s1;
  reg                     wst_release_ctx_s1;
  reg                     wst_hold_add_s1;
  reg  [   NKR_GEN_W-1:0] wst_hold_add_gen_s1;
  reg                     wst_hold_sub_s1;
  reg  [   NKR_GEN_W-1:0] wst_hold_sub_gen_s1;

  // A che_done of a bundle that got no slot names no slot
  wire                    wst_done_named = che_done_valid && !che_done_flags[NKR_BF_NO_SLOT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_alloc_v_s1      <= 1'b0;
      wst_alloc_gen_s1    <= {NKR_GEN_W{1'b0}};
      wst_alloc_bundle_s1 <= {NKR_BUNDLE_W{1'b0}};
      wst_alloc_snap_s1   <= {NKR_SNAP_W{1'b0}};
      wst_done_v_s1       <= 1'b0;
      wst_done_slot_s1    <= {WST_SLOT_W{1'b0}};
      wst_done_invalid_s1 <= 1'b0;
      wst_taken_v_s1      <= 1'b0;
      wst_taken_slot_s1   <= {WST_SLOT_W{1'b0}};
      wst_find_v_s1       <= 1'b0;
      wst_find_gen_s1     <= {NKR_GEN_W{1'b0}};
      wst_meta_v_s1       <= 1'b0;
      wst_meta_slot_s1    <= {WST_SLOT_W{1'b0}};
      wst_meta_state_s1   <= 1'b0;
      wst_ld0_v_s1        <= 1'b0;
      wst_ld0_gen_s1      <= {NKR_GEN_W{1'b0}};
      wst_ld0_bundle_s1   <= {NKR_BUNDLE_W{1'b0}};
      wst_ld0_retire_s1   <= 1'b0;
      wst_ld1_v_s1        <= 1'b0;
      wst_ld1_gen_s1      <= {NKR_GEN_W{1'b0}};
      wst_ld1_bundle_s1   <= {NKR_BUNDLE_W{1'b0}};
      wst_ld1_retire_s1   <= 1'b0;
      wst_bind_v_s1       <= 1'b0;
      wst_bind_ctx_s1     <= 1'b0;
      wst_bind_gen_s1     <= {NKR_GEN_W{1'b0}};
      wst_unpin_v_s1      <= 1'b0;
      wst_unpin_ctx_s1    <= 1'b0;
      wst_release_v_s1    <= 1'b0;
      wst_release_ctx_s1  <= 1'b0;
      wst_hold_add_s1     <= 1'b0;
      wst_hold_add_gen_s1 <= {NKR_GEN_W{1'b0}};
      wst_hold_sub_s1     <= 1'b0;
      wst_hold_sub_gen_s1 <= {NKR_GEN_W{1'b0}};
    end else begin
      wst_alloc_v_s1      <= che_alloc_valid;
      wst_alloc_gen_s1    <= che_alloc_gen;
      wst_alloc_bundle_s1 <= che_alloc_bundle;
      wst_alloc_snap_s1   <= che_alloc_snap;
      wst_done_v_s1       <= wst_done_named;
      wst_done_slot_s1    <= che_done_slot;
      wst_done_invalid_s1 <= che_done_flags[NKR_BF_INVALID];
      wst_taken_v_s1      <= gram_taken_valid;
      wst_taken_slot_s1   <= gram_taken_slot;
      wst_find_v_s1       <= wgen_find_valid;
      wst_find_gen_s1     <= wgen_find_gen;
      wst_meta_v_s1       <= wgen_meta_valid;
      wst_meta_slot_s1    <= wgen_meta_slot;
      wst_meta_state_s1   <= wgen_meta_state_valid;
      wst_ld0_v_s1        <= ld0_req;
      wst_ld0_gen_s1      <= ld0_gen;
      wst_ld0_bundle_s1   <= ld0_bundle;
      wst_ld0_retire_s1   <= ld0_retire;
      wst_ld1_v_s1        <= ld1_req;
      wst_ld1_gen_s1      <= ld1_gen;
      wst_ld1_bundle_s1   <= ld1_bundle;
      wst_ld1_retire_s1   <= ld1_retire;
      wst_bind_v_s1       <= dl_pin_bind_valid;
      wst_bind_ctx_s1     <= dl_pin_bind_ctx;
      wst_bind_gen_s1     <= dl_pin_bind_gen;
      wst_unpin_v_s1      <= dl_pin_unpin_valid;
      wst_unpin_ctx_s1    <= dl_pin_unpin_ctx;
      wst_release_v_s1    <= dl_pin_release_valid;
      wst_release_ctx_s1  <= dl_pin_release_ctx;
      wst_hold_add_s1     <= ing_hold_add;
      wst_hold_add_gen_s1 <= ing_hold_gen;
      wst_hold_sub_s1     <= mac_hold_sub;
      wst_hold_sub_gen_s1 <= mac_hold_gen;
    end
  end

  // Cycle counter for bundle and context stamps
  reg [WST_STAMP_W-1:0] wst_now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_now_q <= {WST_STAMP_W{1'b0}};
    end else begin
      wst_now_q <= wst_now_q + {{(WST_STAMP_W - 1) {1'b0}}, 1'b1};
    end
  end

  // The bundle timeout runs from the last beat of the bundle's last pilot
  // RE at ul_in. The slot takes its stamp NKR_PIL_DONE_LAT cycles after that
  // beat, so its stamp counter trails wst_now_q by as much.
  localparam integer WST_PILOT_LAG_I = NKR_PIL_DONE_LAT;
  localparam [WST_STAMP_W-1:0] WST_PILOT_LAG = WST_PILOT_LAG_I[WST_STAMP_W-1:0];

  reg [WST_STAMP_W-1:0] wst_pilot_now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_pilot_now_q <= {WST_STAMP_W{1'b0}} - WST_PILOT_LAG;
    end else begin
      wst_pilot_now_q <= wst_pilot_now_q + {{(WST_STAMP_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ==========================================================================
  // Slot table
  // ==========================================================================
  wire [             WST_SLOTS-1:0] wst_slot_in_use;
  wire [             WST_SLOTS-1:0] wst_slot_mapped;
  wire [             WST_SLOTS-1:0] wst_slot_freeable;
  wire [             WST_SLOTS-1:0] wst_slot_estimating;
  wire [             WST_SLOTS-1:0] wst_slot_pending;
  wire [             WST_SLOTS-1:0] wst_slot_timeable;
  wire [             WST_SLOTS-1:0] wst_slot_wait_d;
  wire [             WST_SLOTS-1:0] wst_slot_valid;
  wire [             WST_SLOTS-1:0] wst_slot_invalid;
  wire [   WST_SLOTS*WST_CTX_W-1:0] wst_slot_ctx;
  wire [WST_SLOTS*NKR_BUNDLE_W-1:0] wst_slot_bundle;
  wire [ WST_SLOTS*WST_STAMP_W-1:0] wst_slot_stamp;

  // Per-slot events, each one-hot or zero
  wire [             WST_SLOTS-1:0] wst_alloc_hit;
  wire [             WST_SLOTS-1:0] wst_done_hit;
  wire [             WST_SLOTS-1:0] wst_taken_hit;
  wire [             WST_SLOTS-1:0] wst_find_hit;
  wire [             WST_SLOTS-1:0] wst_meta_hit;
  wire [             WST_SLOTS-1:0] wst_timeout_hit;
  wire [             WST_SLOTS-1:0] wst_ld0_register;
  wire [             WST_SLOTS-1:0] wst_ld1_register;
  wire [             WST_SLOTS-1:0] wst_ld0_retire_hit;
  wire [             WST_SLOTS-1:0] wst_ld1_retire_hit;
  wire [             WST_SLOTS-1:0] wst_pin0_set;
  wire [             WST_SLOTS-1:0] wst_pin1_set;
  wire [             WST_SLOTS-1:0] wst_pin0_clr;
  wire [             WST_SLOTS-1:0] wst_pin1_clr;

  wire [             WST_CTX_W-1:0] wst_alloc_ctx;
  wire [              WST_PINS-1:0] wst_alloc_pin;
  wire [              WST_GENS-1:0] wst_ctx_live;
  wire [              WST_GENS-1:0] wst_ctx_superseded;
  wire [              WST_GENS-1:0] wst_ctx_held;
  wire [    WST_GENS*NKR_GEN_W-1:0] wst_ctx_gen;
  wire [   WST_GENS*NKR_SNAP_W-1:0] wst_ctx_snap;

  generate
    for (s = 0; s < WST_SLOTS; s = s + 1) begin : g_slot
      nkr_wst_slot #(
          .NKR_ANTENNAS(NKR_ANTENNAS),
          .NKR_LAYERS  (NKR_LAYERS),
          .NKR_PRBS    (NKR_PRBS)
      ) u_slot (
          .clk            (clk),
          .rst_n          (rst_n),
          .now            (wst_pilot_now_q),
          .alloc_hit      (wst_alloc_hit[s]),
          .alloc_ctx      (wst_alloc_ctx),
          .alloc_bundle   (wst_alloc_bundle_s1),
          .alloc_pin      (wst_alloc_pin),
          .done_hit       (wst_done_hit[s]),
          .done_invalid   (wst_done_invalid_s1),
          .taken_hit      (wst_taken_hit[s]),
          .find_hit       (wst_find_hit[s]),
          .meta_hit       (wst_meta_hit[s]),
          .meta_valid     (wst_meta_state_s1),
          .timeout_hit    (wst_timeout_hit[s]),
          .reader_add     ({wst_ld1_register[s], wst_ld0_register[s]}),
          .reader_sub     ({wst_ld1_retire_hit[s], wst_ld0_retire_hit[s]}),
          .pin_set        ({wst_pin1_set[s], wst_pin0_set[s]}),
          .pin_clr        ({wst_pin1_clr[s], wst_pin0_clr[s]}),
          .ctx_superseded (wst_ctx_superseded),
          .ctx_held       (wst_ctx_held),
          .slot_in_use    (wst_slot_in_use[s]),
          .slot_mapped    (wst_slot_mapped[s]),
          .slot_freeable  (wst_slot_freeable[s]),
          .slot_estimating(wst_slot_estimating[s]),
          .slot_pending   (wst_slot_pending[s]),
          .slot_timeable  (wst_slot_timeable[s]),
          .slot_wait_d    (wst_slot_wait_d[s]),
          .slot_valid     (wst_slot_valid[s]),
          .slot_invalid   (wst_slot_invalid[s]),
          .slot_ctx       (wst_slot_ctx[s*WST_CTX_W+:WST_CTX_W]),
          .slot_bundle    (wst_slot_bundle[s*NKR_BUNDLE_W+:NKR_BUNDLE_W]),
          .slot_stamp     (wst_slot_stamp[s*WST_STAMP_W+:WST_STAMP_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Generation match
  // ==========================================================================
  // Each lookup port compares its generation with every live context.
  wire [WST_GENS-1:0] wst_find_ctx_hit;
  wire [WST_GENS-1:0] wst_ld0_ctx_hit;
  wire [WST_GENS-1:0] wst_ld1_ctx_hit;
  wire [WST_GENS-1:0] wst_bind_ctx_hit;
  wire [WST_GENS-1:0] wst_ctx_has_slots;
  wire [WST_GENS-1:0] wst_ctx_pinned;
  wire [WST_GENS-1:0] wst_ctx_release;
  wire [WST_GENS-1:0] wst_hold_add_hit;
  wire [WST_GENS-1:0] wst_hold_sub_hit;

  // Context fields as arrays for indexed reads
  wire [NKR_GEN_W-1:0] wst_ctx_gen_arr[0:WST_GENS-1];

  generate
    for (c = 0; c < WST_GENS; c = c + 1) begin : g_gen
      localparam [WST_CTX_W-1:0] CTX_ID = c;
      wire [NKR_GEN_W-1:0] wst_gen = wst_ctx_gen[c*NKR_GEN_W+:NKR_GEN_W];

      assign wst_ctx_gen_arr[c] = wst_gen;
      wire [WST_SLOTS-1:0] wst_in_ctx;

      assign wst_find_ctx_hit[c] = wst_ctx_live[c] && wst_gen == wst_find_gen_s1;
      assign wst_ld0_ctx_hit[c] = wst_ctx_live[c] && wst_gen == wst_ld0_gen_s1;
      assign wst_ld1_ctx_hit[c] = wst_ctx_live[c] && wst_gen == wst_ld1_gen_s1;
      assign wst_bind_ctx_hit[c] = wst_ctx_live[c] && !wst_ctx_release[c] &&
          wst_gen == wst_bind_gen_s1;
      assign wst_hold_add_hit[c] = wst_hold_add_s1 && wst_ctx_live[c] &&
          wst_gen == wst_hold_add_gen_s1;
      assign wst_hold_sub_hit[c] = wst_hold_sub_s1 && wst_ctx_live[c] &&
          wst_gen == wst_hold_sub_gen_s1;

      for (s = 0; s < WST_SLOTS; s = s + 1) begin : g_in_ctx
        assign wst_in_ctx[s] = wst_slot_ctx[s*WST_CTX_W+:WST_CTX_W] == CTX_ID;
      end

      // A superseded context is released once it holds no slot, no pin and
      // no uplink hold
      assign wst_ctx_has_slots[c] = |(wst_slot_in_use & wst_in_ctx);
      assign wst_ctx_release[c] = wst_ctx_live[c] && wst_ctx_superseded[c] &&
          !wst_ctx_has_slots[c] && !wst_ctx_pinned[c] && !wst_ctx_held[c];
    end
  endgenerate

  // One-hot context to index
  function [WST_CTX_W-1:0] ctx_index;
    input [WST_GENS-1:0] hit;
    integer g;
    begin
      ctx_index = {WST_CTX_W{1'b0}};
      for (g = 0; g < WST_GENS; g = g + 1) begin
        if (hit[g]) begin
          ctx_index = ctx_index | g[WST_CTX_W-1:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Allocation
  // ==========================================================================
  // A new generation starts when che allocates with a generation other than
  // the newest. It supersedes every live context and takes a free one.
  reg                   wst_newest_valid_q;
  reg  [ WST_CTX_W-1:0] wst_newest_q;
  wire                  wst_ctx_free_found;
  wire [ WST_CTX_W-1:0] wst_ctx_free;
  wire                  wst_slot_free_found;
  wire [WST_SLOT_W-1:0] wst_slot_free;
  wire [           2:0] wst_seen_alloc;
  wire [           2:0] wst_seen_failed;

  nkr_wst_prio #(
      .WIDTH  (WST_GENS),
      .INDEX_W(WST_CTX_W)
  ) u_ctx_prio (
      .request(~wst_ctx_live),
      .found  (wst_ctx_free_found),
      .index  (wst_ctx_free)
  );

  nkr_wst_prio #(
      .WIDTH  (WST_SLOTS),
      .INDEX_W(WST_SLOT_W)
  ) u_slot_prio (
      .request(~wst_slot_in_use),
      .found  (wst_slot_free_found),
      .index  (wst_slot_free)
  );

  wire wst_newest_hit = wst_newest_valid_q && wst_ctx_gen_arr[wst_newest_q] == wst_alloc_gen_s1;
  wire wst_alloc_new = wst_alloc_v_s1 && !wst_newest_hit;
  wire wst_alloc_ctx_ok = wst_newest_hit || wst_ctx_free_found;
  wire wst_alloc_in_range = {1'b0, wst_alloc_bundle_s1} < WST_BUNDLE_END;
  wire wst_alloc_dup = wst_newest_hit && (wst_seen_alloc[0] || wst_seen_failed[0]);
  wire wst_alloc_ok_s1 = wst_alloc_v_s1 && wst_alloc_ctx_ok && wst_alloc_in_range &&
      !wst_alloc_dup && wst_slot_free_found;
  wire wst_alloc_fail = wst_alloc_v_s1 && !wst_alloc_ok_s1;

  assign wst_alloc_ctx = wst_newest_hit ? wst_newest_q : wst_ctx_free;
  assign wst_alloc_hit = wst_alloc_ok_s1 ? (WST_SLOT_ONE << wst_slot_free) : WST_SLOTS_NONE;

  // --------------------------------------------------------------------------
  // Bundle tag compares, one cycle ahead
  // --------------------------------------------------------------------------
  // Each lookup compares the slot tags with its bundle as the request
  // arrives and registers the result with the request. A slot allocated in
  // that cycle is compared with its new bundle, so the result equals the
  // compare against the tags that the lookup cycle holds.
  reg [WST_SLOTS-1:0] wst_find_eq_s1;
  reg [WST_SLOTS-1:0] wst_ld0_eq_s1;
  reg [WST_SLOTS-1:0] wst_ld1_eq_s1;
  reg [WST_SLOTS-1:0] wst_unpin_eq_s1;
  wire [WST_SLOTS-1:0] wst_find_eq_s0;
  wire [WST_SLOTS-1:0] wst_ld0_eq_s0;
  wire [WST_SLOTS-1:0] wst_ld1_eq_s0;
  wire [WST_SLOTS-1:0] wst_unpin_eq_s0;

  wire wst_alloc_find_eq = wst_alloc_bundle_s1 == wgen_find_bundle;
  wire wst_alloc_ld0_eq = wst_alloc_bundle_s1 == ld0_bundle;
  wire wst_alloc_ld1_eq = wst_alloc_bundle_s1 == ld1_bundle;
  wire wst_alloc_unpin_eq = wst_alloc_bundle_s1 == dl_pin_unpin_bundle;

  generate
    for (s = 0; s < WST_SLOTS; s = s + 1) begin : g_tag_eq
      wire [NKR_BUNDLE_W-1:0] wst_tag = wst_slot_bundle[s*NKR_BUNDLE_W+:NKR_BUNDLE_W];
      assign wst_find_eq_s0[s] = wst_alloc_hit[s] ? wst_alloc_find_eq : wst_tag == wgen_find_bundle;
      assign wst_ld0_eq_s0[s] = wst_alloc_hit[s] ? wst_alloc_ld0_eq : wst_tag == ld0_bundle;
      assign wst_ld1_eq_s0[s] = wst_alloc_hit[s] ? wst_alloc_ld1_eq : wst_tag == ld1_bundle;
      assign wst_unpin_eq_s0[s] = wst_alloc_hit[s] ? wst_alloc_unpin_eq :
          wst_tag == dl_pin_unpin_bundle;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_find_eq_s1  <= WST_SLOTS_NONE;
      wst_ld0_eq_s1   <= WST_SLOTS_NONE;
      wst_ld1_eq_s1   <= WST_SLOTS_NONE;
      wst_unpin_eq_s1 <= WST_SLOTS_NONE;
    end else begin
      wst_find_eq_s1  <= wst_find_eq_s0;
      wst_ld0_eq_s1   <= wst_ld0_eq_s0;
      wst_ld1_eq_s1   <= wst_ld1_eq_s0;
      wst_unpin_eq_s1 <= wst_unpin_eq_s0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_newest_valid_q <= 1'b0;
      wst_newest_q       <= {WST_CTX_W{1'b0}};
    end else if (wst_alloc_new) begin
      wst_newest_valid_q <= wst_ctx_free_found;
      wst_newest_q       <= wst_ctx_free;
    end
  end

  // Generation contexts and bundle records; record port 0 serves allocation
  nkr_wst_ctx #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .create_valid(wst_alloc_new && wst_ctx_free_found),
      .create_ctx(wst_ctx_free),
      .create_gen(wst_alloc_gen_s1),
      .create_snap(wst_alloc_snap_s1),
      .supersede_valid(wst_alloc_new),
      .record_valid(wst_alloc_v_s1 && wst_alloc_ctx_ok && wst_alloc_in_range && !wst_alloc_dup),
      .record_ctx(wst_alloc_ctx),
      .record_bundle(wst_alloc_bundle_s1),
      .record_failed(!wst_slot_free_found),
      .release_ctx(wst_ctx_release),
      .ctx_live(wst_ctx_live),
      .ctx_superseded(wst_ctx_superseded),
      .ctx_gen(wst_ctx_gen),
      .ctx_snap(wst_ctx_snap),
      .seen_ctx({ctx_index(wst_ld1_ctx_hit), ctx_index(wst_ld0_ctx_hit), wst_newest_q}),
      .seen_bundle({wst_ld1_bundle_s1, wst_ld0_bundle_s1, wst_alloc_bundle_s1}),
      .seen_alloc(wst_seen_alloc),
      .seen_failed(wst_seen_failed)
  );

  // ==========================================================================
  // Bundle progress
  // ==========================================================================
  wire [WST_SLOTS-1:0] wst_done_sel = WST_SLOT_ONE << wst_done_slot_s1;
  wire [WST_SLOTS-1:0] wst_taken_sel = WST_SLOT_ONE << wst_taken_slot_s1;
  wire [WST_SLOTS-1:0] wst_meta_sel = WST_SLOT_ONE << wst_meta_slot_s1;

  assign wst_done_hit  = wst_done_v_s1 ? wst_done_sel : WST_SLOTS_NONE;
  assign wst_taken_hit = wst_taken_v_s1 ? wst_taken_sel : WST_SLOTS_NONE;
  assign wst_meta_hit  = wst_meta_v_s1 ? wst_meta_sel : WST_SLOTS_NONE;

  wire wst_done_applied = |(wst_done_hit & wst_slot_estimating);
  wire wst_meta_applied = |(wst_meta_hit & wst_slot_pending);
  wire wst_meta_to_valid = wst_meta_applied && wst_meta_state_s1 &&
      |(wst_meta_hit & wst_slot_wait_d);

  assign meta_wr_en   = wst_meta_applied;
  assign meta_wr_slot = wst_meta_slot_s1;

  // wgen find, answered two cycles after the request
  wire                  wst_find_cam_hit;
  wire [ WST_SLOTS-1:0] wst_find_match;
  wire [WST_SLOT_W-1:0] wst_find_cam_slot;

  nkr_wst_cam #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_find_cam (
      .ctx_hit    (wst_find_ctx_hit),
      .bundle_eq  (wst_find_eq_s1),
      .slot_mapped(wst_slot_mapped),
      .slot_ctx   (wst_slot_ctx),
      .match      (wst_find_match),
      .hit        (wst_find_cam_hit),
      .slot       (wst_find_cam_slot)
  );

  wire wst_find_ok_s1 = wst_find_v_s1 && |(wst_find_match & wst_slot_pending);

  assign wst_find_hit = wst_find_ok_s1 ? wst_find_match : WST_SLOTS_NONE;

  reg                  wst_find_done_s2;
  reg                  wst_find_ok_s2;
  reg [WST_SLOT_W-1:0] wst_find_slot_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_find_done_s2 <= 1'b0;
      wst_find_ok_s2   <= 1'b0;
      wst_find_slot_s2 <= {WST_SLOT_W{1'b0}};
    end else begin
      wst_find_done_s2 <= wst_find_v_s1;
      wst_find_ok_s2   <= wst_find_ok_s1;
      if (wst_find_v_s1) begin
        wst_find_slot_s2 <= wst_find_cam_slot;
      end
    end
  end

  // ==========================================================================
  // Bundle timeout scan
  // ==========================================================================
  nkr_wst_scan #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_scan (
      .clk               (clk),
      .rst_n             (rst_n),
      .now               (wst_now_q),
      .cfg_bundle_timeout(cfg_bundle_timeout),
      .slot_stamp        (wst_slot_stamp),
      .slot_timeable     (wst_slot_timeable),
      .slot_freeable     (wst_slot_freeable),
      .meta_valid        (wst_meta_v_s1),
      .meta_slot         (wst_meta_slot_s1),
      .timeout_hit       (wst_timeout_hit)
  );

  wire                  wst_timeout_applied = |wst_timeout_hit;

  // ==========================================================================
  // Load ports
  // ==========================================================================
  wire                  wst_ld0_cam_hit;
  wire [ WST_SLOTS-1:0] wst_ld0_match;
  wire [WST_SLOT_W-1:0] wst_ld0_cam_slot;
  wire                  wst_ld1_cam_hit;
  wire [ WST_SLOTS-1:0] wst_ld1_match;
  wire [WST_SLOT_W-1:0] wst_ld1_cam_slot;
  wire                  wst_ld0_mismatch;
  wire                  wst_ld1_mismatch;

  nkr_wst_cam #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_ld0_cam (
      .ctx_hit    (wst_ld0_ctx_hit),
      .bundle_eq  (wst_ld0_eq_s1),
      .slot_mapped(wst_slot_mapped),
      .slot_ctx   (wst_slot_ctx),
      .match      (wst_ld0_match),
      .hit        (wst_ld0_cam_hit),
      .slot       (wst_ld0_cam_slot)
  );

  nkr_wst_load #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_ld0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_s1        (wst_ld0_v_s1),
      .retire_s1     (wst_ld0_retire_s1),
      .ctx_found_s1  (|wst_ld0_ctx_hit),
      .seen_alloc_s1 (wst_seen_alloc[1]),
      .seen_failed_s1(wst_seen_failed[1]),
      .cam_hit_s1    (wst_ld0_cam_hit),
      .cam_match_s1  (wst_ld0_match),
      .cam_slot_s1   (wst_ld0_cam_slot),
      .slot_valid    (wst_slot_valid),
      .slot_invalid  (wst_slot_invalid),
      .register_hit  (wst_ld0_register),
      .retire_hit    (wst_ld0_retire_hit),
      .mismatch_s1   (wst_ld0_mismatch),
      .load_done_s2  (wst_ld0_done),
      .load_status_s2(wst_ld0_status),
      .load_slot_s2  (wst_ld0_slot)
  );

  nkr_wst_cam #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_ld1_cam (
      .ctx_hit    (wst_ld1_ctx_hit),
      .bundle_eq  (wst_ld1_eq_s1),
      .slot_mapped(wst_slot_mapped),
      .slot_ctx   (wst_slot_ctx),
      .match      (wst_ld1_match),
      .hit        (wst_ld1_cam_hit),
      .slot       (wst_ld1_cam_slot)
  );

  nkr_wst_load #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_ld1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_s1        (wst_ld1_v_s1),
      .retire_s1     (wst_ld1_retire_s1),
      .ctx_found_s1  (|wst_ld1_ctx_hit),
      .seen_alloc_s1 (wst_seen_alloc[2]),
      .seen_failed_s1(wst_seen_failed[2]),
      .cam_hit_s1    (wst_ld1_cam_hit),
      .cam_match_s1  (wst_ld1_match),
      .cam_slot_s1   (wst_ld1_cam_slot),
      .slot_valid    (wst_slot_valid),
      .slot_invalid  (wst_slot_invalid),
      .register_hit  (wst_ld1_register),
      .retire_hit    (wst_ld1_retire_hit),
      .mismatch_s1   (wst_ld1_mismatch),
      .load_done_s2  (wst_ld1_done),
      .load_status_s2(wst_ld1_status),
      .load_slot_s2  (wst_ld1_slot)
  );

  assign ld0_meta_rd_en   = wst_ld0_v_s1;
  assign ld0_meta_rd_slot = wst_ld0_cam_slot;
  assign ld1_meta_rd_en   = wst_ld1_v_s1;
  assign ld1_meta_rd_slot = wst_ld1_cam_slot;

  // ==========================================================================
  // Downlink pins
  // ==========================================================================
  wire                  wst_bind_done_s2;
  wire                  wst_bind_ok_s2;
  wire [NKR_SNAP_W-1:0] wst_bind_snap_s2;

  nkr_wst_pin #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_pin (
      .clk           (clk),
      .rst_n         (rst_n),
      .bind_v_s1     (wst_bind_v_s1),
      .bind_sel_s1   (wst_bind_ctx_s1),
      .bind_ctx_hit  (wst_bind_ctx_hit),
      .unpin_v_s1    (wst_unpin_v_s1),
      .unpin_sel_s1  (wst_unpin_ctx_s1),
      .unpin_eq_s1   (wst_unpin_eq_s1),
      .release_v_s1  (wst_release_v_s1),
      .release_sel_s1(wst_release_ctx_s1),
      .alloc_ctx     (wst_alloc_ctx),
      .slot_mapped   (wst_slot_mapped),
      .slot_ctx      (wst_slot_ctx),
      .ctx_snap      (wst_ctx_snap),
      .pin0_set      (wst_pin0_set),
      .pin1_set      (wst_pin1_set),
      .pin0_clr      (wst_pin0_clr),
      .pin1_clr      (wst_pin1_clr),
      .alloc_pin     (wst_alloc_pin),
      .ctx_pinned    (wst_ctx_pinned),
      .bind_done_s2  (wst_bind_done_s2),
      .bind_ok_s2    (wst_bind_ok_s2),
      .bind_snap_s2  (wst_bind_snap_s2)
  );

  // ==========================================================================
  // Uplink holds
  // ==========================================================================
  wire [WST_GENS-1:0] wst_create_hit =
      {{(WST_GENS - 1) {1'b0}}, wst_alloc_new && wst_ctx_free_found} << wst_ctx_free;

  nkr_wst_hold #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_hold (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_bundle_timeout(cfg_bundle_timeout),
      .create_hit        (wst_create_hit),
      .supersede_valid   (wst_alloc_new),
      .ctx_live          (wst_ctx_live),
      .ctx_superseded    (wst_ctx_superseded),
      .add_hit           (wst_hold_add_hit),
      .sub_hit           (wst_hold_sub_hit),
      .ctx_held          (wst_ctx_held)
  );

  // ==========================================================================
  // Responses, errors and counters
  // ==========================================================================
  reg wst_alloc_done_s2;
  reg wst_alloc_ok_s2;
  reg [WST_SLOT_W-1:0] wst_alloc_slot_s2;
  reg [NKR_ERR_W-1:0] wst_err_q;
  reg [NKR_CNT_W-1:0] wst_cnt_q;
  reg [WST_BAD_W-1:0] wst_bad_backlog_q;

  // Up to four bundles can turn bad in one cycle, so they wait in a
  // backlog and leave as one counter pulse a cycle.
  wire [ WST_BAD_W-1:0] wst_bad_events =
      {{(WST_BAD_W - 1) {1'b0}}, wst_alloc_fail} +
      {{(WST_BAD_W - 1) {1'b0}}, wst_done_applied && wst_done_invalid_s1} +
      {{(WST_BAD_W - 1) {1'b0}}, wst_meta_applied && !wst_meta_to_valid} +
      {{(WST_BAD_W - 1) {1'b0}}, wst_timeout_applied};
  wire wst_bad_pulse = wst_bad_backlog_q != {WST_BAD_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_alloc_done_s2 <= 1'b0;
      wst_alloc_ok_s2   <= 1'b0;
      wst_alloc_slot_s2 <= {WST_SLOT_W{1'b0}};
      wst_err_q         <= {NKR_ERR_W{1'b0}};
      wst_cnt_q         <= {NKR_CNT_W{1'b0}};
      wst_bad_backlog_q <= {WST_BAD_W{1'b0}};
    end else begin
      wst_alloc_done_s2 <= wst_alloc_v_s1;
      wst_alloc_ok_s2   <= wst_alloc_ok_s1;
      if (wst_alloc_v_s1) begin
        wst_alloc_slot_s2 <= wst_slot_free;
      end

      wst_err_q <= {NKR_ERR_W{1'b0}};
      wst_err_q[NKR_ERR_NO_SLOT] <= wst_alloc_fail;
      wst_err_q[NKR_ERR_BUNDLE_TO] <= wst_timeout_applied;
      wst_err_q[NKR_ERR_GEN_MISM] <= wst_ld0_mismatch || wst_ld1_mismatch;

      wst_cnt_q <= {NKR_CNT_W{1'b0}};
      wst_cnt_q[NKR_CNT_BUNDLE_OK] <= wst_meta_to_valid;
      wst_cnt_q[NKR_CNT_BUNDLE_BAD] <= wst_bad_pulse;
      wst_bad_backlog_q             <= wst_bad_backlog_q + wst_bad_events -
          {{(WST_BAD_W - 1) {1'b0}}, wst_bad_pulse};
    end
  end

  // Only the INVALID and NO_SLOT flags concern the store, and the find
  // lookup uses the match vector alone
  wire [NKR_BF_W-1:0] unused_done_flags;
  wire                unused_find_hit;

  assign unused_done_flags = che_done_flags;
  assign unused_find_hit   = wst_find_cam_hit;

  assign wst_alloc_done    = wst_alloc_done_s2;
  assign wst_alloc_ok      = wst_alloc_ok_s2;
  assign wst_alloc_slot    = wst_alloc_slot_s2;
  assign wst_find_done     = wst_find_done_s2;
  assign wst_find_ok       = wst_find_ok_s2;
  assign wst_find_slot     = wst_find_slot_s2;
  assign wst_pin_bind_done = wst_bind_done_s2;
  assign wst_pin_bind_ok   = wst_bind_ok_s2;
  assign wst_pin_bind_snap = wst_bind_snap_s2;
  assign wst_err           = wst_err_q;
  assign wst_cnt           = wst_cnt_q;

endmodule
