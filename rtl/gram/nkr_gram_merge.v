// ============================================================================
// nkr_gram_merge.v  Merge buffer entries, matching and child timeout
// ============================================================================

module nkr_gram_merge #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input                             clk,
    input                             rst_n,
    input  [                     1:0] cfg_child_en,
    input  [                    15:0] cfg_child_timeout,
    input                             che_done_valid,
    input  [           NKR_GEN_W-1:0] che_done_gen,
    input                             queue_push,
    output [          GRAM_AGE_W-1:0] queue_deadline,
    input                             local_queued,
    input                             read_idle,
    input                             local_request,
    input  [           NKR_GEN_W-1:0] local_gen,
    input  [        NKR_BUNDLE_W-1:0] local_bundle,
    input  [          NKR_SNAP_W-1:0] local_snap,
    input  [            NKR_BF_W-1:0] local_flags,
    input  [         NKR_RESID_W-1:0] local_resid,
    input  [           NKR_DOF_W-1:0] local_dof,
    input  [          GRAM_AGE_W-1:0] local_deadline,
    output                            local_gnt,
    output [          GRAM_ENT_W-1:0] local_entry,
    output                            local_drop,
    input                             drain_valid,
    input  [          GRAM_ENT_W-1:0] drain_entry,
    input                             drain_last,
    input                             c0_tag_valid,
    input  [           NKR_GEN_W-1:0] c0_tag_gen,
    input  [        NKR_BUNDLE_W-1:0] c0_tag_bundle,
    input  [          NKR_SNAP_W-1:0] c0_tag_snap,
    input  [            NKR_BF_W-1:0] c0_tag_flags,
    input  [         NKR_RESID_W-1:0] c0_tag_resid,
    input  [           NKR_DOF_W-1:0] c0_tag_dof,
    output                            c0_tag_accept,
    output                            c0_tag_drop,
    output [          GRAM_ENT_W-1:0] c0_tag_entry,
    input                             c0_body_valid,
    input  [          GRAM_ENT_W-1:0] c0_body_entry,
    output                            c0_body_write,
    input                             c0_body_end,
    input                             c0_body_bad,
    input                             c1_tag_valid,
    input  [           NKR_GEN_W-1:0] c1_tag_gen,
    input  [        NKR_BUNDLE_W-1:0] c1_tag_bundle,
    input  [          NKR_SNAP_W-1:0] c1_tag_snap,
    input  [            NKR_BF_W-1:0] c1_tag_flags,
    input  [         NKR_RESID_W-1:0] c1_tag_resid,
    input  [           NKR_DOF_W-1:0] c1_tag_dof,
    output                            c1_tag_accept,
    output                            c1_tag_drop,
    output [          GRAM_ENT_W-1:0] c1_tag_entry,
    input                             c1_body_valid,
    input  [          GRAM_ENT_W-1:0] c1_body_entry,
    output                            c1_body_write,
    input                             c1_body_end,
    input                             c1_body_bad,
    input                             emit_busy,
    input                             emit_done,
    output                            emit_cut,
    output [                     1:0] emit_child_done,
    output                            emit_start,
    output [          GRAM_ENT_W-1:0] emit_entry,
    output [            GRAM_SRC-1:0] emit_include,
    output                            emit_local_done,
    output [           NKR_GEN_W-1:0] emit_gen,
    output [        NKR_BUNDLE_W-1:0] emit_bundle,
    output [          NKR_SNAP_W-1:0] emit_snap,
    output [            NKR_BF_W-1:0] emit_flags,
    output [GRAM_SRC*NKR_RESID_W-1:0] emit_resid,
    output [  GRAM_SRC*NKR_DOF_W-1:0] emit_dof,
    output [           NKR_ERR_W-1:0] merge_err,
    output [           NKR_CNT_W-1:0] merge_cnt
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam GRAM_ENTRIES = 4;
  localparam GRAM_ENT_W = 2;
  localparam GRAM_SRC = 3;
  localparam GRAM_STALE_W = 3;
  localparam GRAM_AGE_W = NKR_WST_SLOT_W + 17;

  // Source states. The local source is reserved when its bundle starts
  // reading, draining while its sums enter the buffer, then done. A child
  // is receiving from its tag beat to its last beat, then done, or dropped
  // when its frame was bad or came too late for the entry.
  localparam [1:0] GRAM_NONE = 2'd0;
  localparam [1:0] GRAM_RESERVED = 2'd1;
  localparam [1:0] GRAM_RECEIVING = 2'd1;
  localparam [1:0] GRAM_DRAINING = 2'd2;
  localparam [1:0] GRAM_DROPPED = 2'd2;
  localparam [1:0] GRAM_DONE = 2'd3;

  localparam [15:0] GRAM_TIMER_ONE = 16'd1;
  localparam [GRAM_AGE_W-1:0] GRAM_AGE_ONE = 1;

  // The head after a stale drop waits a cycle for its child timeout figure
  reg  gram_l_dropped_q;
  wire local_req = local_request && !gram_l_dropped_q;

  // ==========================================================================
  // Bundle order
  // ==========================================================================
  // The frame number wraps, so it is compared by the sign of the modulo
  // difference, then slot, symbol and bundle as one number.
  function gram_older;
    input [NKR_GEN_W-1:0] gen_a;
    input [NKR_BUNDLE_W-1:0] bundle_a;
    input [NKR_GEN_W-1:0] gen_b;
    input [NKR_BUNDLE_W-1:0] bundle_b;
    reg [NKR_SFN_W-1:0] sfn_diff;
    begin
      sfn_diff = gen_a[NKR_GEN_W-1:NKR_TAG_SFN_LSB] - gen_b[NKR_GEN_W-1:NKR_TAG_SFN_LSB];
      if (sfn_diff != {NKR_SFN_W{1'b0}}) begin
        gram_older = sfn_diff[NKR_SFN_W-1];
      end else begin
        gram_older = {gen_a[NKR_TAG_SFN_LSB-1:0], bundle_a} < {gen_b[NKR_TAG_SFN_LSB-1:0], bundle_b};
      end
    end
  endfunction

  // ==========================================================================
  // Entry table
  // ==========================================================================
  reg     [ GRAM_ENTRIES-1:0] gram_open_q;
  reg     [ GRAM_ENTRIES-1:0] gram_closing_q;
  reg     [    NKR_GEN_W-1:0] gram_gen_q                                [         0:GRAM_ENTRIES-1];
  reg     [ NKR_BUNDLE_W-1:0] gram_bundle_q                             [         0:GRAM_ENTRIES-1];
  reg     [   NKR_SNAP_W-1:0] gram_snap_q                               [         0:GRAM_ENTRIES-1];
  reg     [             15:0] gram_timer_q                              [         0:GRAM_ENTRIES-1];
  reg     [              1:0] gram_lstate_q                             [         0:GRAM_ENTRIES-1];
  reg     [              1:0] gram_c0state_q                            [         0:GRAM_ENTRIES-1];
  reg     [              1:0] gram_c1state_q                            [         0:GRAM_ENTRIES-1];
  // Per source and entry, source s of entry e at s * GRAM_ENTRIES + e
  reg     [     NKR_BF_W-1:0] gram_flags_q                              [0:GRAM_SRC*GRAM_ENTRIES-1];
  reg     [  NKR_RESID_W-1:0] gram_resid_q                              [0:GRAM_SRC*GRAM_ENTRIES-1];
  reg     [    NKR_DOF_W-1:0] gram_dof_q                                [0:GRAM_SRC*GRAM_ENTRIES-1];
  reg     [NKR_SNAP_ID_W-1:0] gram_cfg_q                                [0:GRAM_SRC*GRAM_ENTRIES-1];
  reg                         gram_last_valid_q;
  reg     [    NKR_GEN_W-1:0] gram_last_gen_q;
  reg     [ NKR_BUNDLE_W-1:0] gram_last_bundle_q;

  // ==========================================================================
  // Emission choice
  // ==========================================================================
  // Only the oldest open entry may leave, so the output stays in bundle
  // order. It leaves once the local sum and the tag of every enabled child
  // are in, and streams the children's beats as they arrive, or it leaves
  // when its timer ran out with only the children that are complete. A
  // reserved local sum is always waited for, because its rows are already
  // being read.
  wire    [ GRAM_ENTRIES-1:0] gram_cand = gram_open_q & ~gram_closing_q;
  reg     [ GRAM_ENTRIES-1:0] gram_head;
  reg     [   GRAM_ENT_W-1:0] gram_head_idx;
  integer                     a;
  integer                     b;

  always @(*) begin
    gram_head     = gram_cand;
    gram_head_idx = {GRAM_ENT_W{1'b0}};
    for (a = 0; a < GRAM_ENTRIES; a = a + 1) begin
      for (b = 0; b < GRAM_ENTRIES; b = b + 1) begin
        if (a != b && gram_cand[b] && !gram_older(
                gram_gen_q[a], gram_bundle_q[a], gram_gen_q[b], gram_bundle_q[b]
            )) begin
          gram_head[a] = 1'b0;
        end
      end
    end
    for (a = 0; a < GRAM_ENTRIES; a = a + 1) begin
      if (gram_head[a]) begin
        gram_head_idx = gram_head_idx | a[GRAM_ENT_W-1:0];
      end
    end
  end

  // Source entries of the head in the per-source arrays
  wire [3:0] gram_h_src0 = {2'd0, gram_head_idx};
  wire [3:0] gram_h_src1 = {2'd1, gram_head_idx};
  wire [3:0] gram_h_src2 = {2'd2, gram_head_idx};
  wire [1:0] gram_h_local = gram_lstate_q[gram_head_idx];
  wire [1:0] gram_h_c0 = gram_c0state_q[gram_head_idx];
  wire [1:0] gram_h_c1 = gram_c1state_q[gram_head_idx];
  wire gram_h_local_in = gram_h_local == GRAM_DRAINING || gram_h_local == GRAM_DONE;
  wire gram_h_c0_tag = gram_h_c0 == GRAM_RECEIVING || gram_h_c0 == GRAM_DONE;
  wire gram_h_c1_tag = gram_h_c1 == GRAM_RECEIVING || gram_h_c1 == GRAM_DONE;
  wire gram_h_stream = gram_h_local_in && (!cfg_child_en[0] || gram_h_c0_tag) &&
      (!cfg_child_en[1] || gram_h_c1_tag);
  wire gram_h_c0_in = gram_h_stream ? gram_h_c0_tag : gram_h_c0 == GRAM_DONE;
  wire gram_h_c1_in = gram_h_stream ? gram_h_c1_tag : gram_h_c1 == GRAM_DONE;
  wire gram_h_expired = gram_timer_q[gram_head_idx] == 16'd0;
  reg gram_emit_start_q;
  wire gram_start = |gram_head && !emit_busy && !gram_emit_start_q &&
      (gram_h_stream || (gram_h_expired && gram_h_local != GRAM_RESERVED));
  wire [GRAM_ENTRIES-1:0] gram_start_vec = gram_start ? gram_head : {GRAM_ENTRIES{1'b0}};

  // A child whose configuration differs from the entry's is left out
  wire [NKR_SNAP_ID_W-1:0] gram_h_cfg = gram_snap_q[gram_head_idx][NKR_SNAP_ID_LSB+:NKR_SNAP_ID_W];
  wire gram_c0_mism = cfg_child_en[0] && gram_h_c0_in && gram_cfg_q[gram_h_src1] != gram_h_cfg;
  wire gram_c1_mism = cfg_child_en[1] && gram_h_c1_in && gram_cfg_q[gram_h_src2] != gram_h_cfg;
  wire gram_inc_local = gram_h_local_in;
  wire gram_inc_c0 = cfg_child_en[0] && gram_h_c0_in && !gram_c0_mism;
  wire gram_inc_c1 = cfg_child_en[1] && gram_h_c1_in && !gram_c1_mism;
  wire gram_child_missing = (cfg_child_en[0] && !gram_h_c0_in) ||
      (cfg_child_en[1] && !gram_h_c1_in);
  wire gram_incomplete = !gram_inc_local || (cfg_child_en[0] && !gram_inc_c0) ||
      (cfg_child_en[1] && !gram_inc_c1);

  reg [NKR_BF_W-1:0] gram_out_flags;

  always @(*) begin
    gram_out_flags = {NKR_BF_W{1'b0}};
    if (gram_inc_local) begin
      gram_out_flags = gram_out_flags | gram_flags_q[gram_h_src0];
    end
    if (gram_inc_c0) begin
      gram_out_flags = gram_out_flags | gram_flags_q[gram_h_src1];
    end
    if (gram_inc_c1) begin
      gram_out_flags = gram_out_flags | gram_flags_q[gram_h_src2];
    end
    gram_out_flags[NKR_BF_INCOMPLETE] = gram_out_flags[NKR_BF_INCOMPLETE] || gram_incomplete;
    gram_out_flags[NKR_BF_CFG_MISM] = gram_out_flags[NKR_BF_CFG_MISM] || gram_c0_mism ||
        gram_c1_mism;
  end

  // ==========================================================================
  // First generation since reset
  // ==========================================================================
  // Until che has finished a bundle since the reset, every child tag is
  // dropped as stale when it arrives. A child takes its input no earlier
  // than its parent, so no frame of this chip's own first generation can
  // come before that bundle, and what comes is from before the reset. Then,
  // until the first bundle is sent, a tag of an older generation than that
  // bundle's is stale. It comes from a pilot that this chip missed, so no
  // local sum would ever join it and its entry would hold the in-order
  // output until its timer ran out. After the first bundle is sent the last
  // one sent decides, so a wrap of the frame number cannot reach the kept
  // generation.
  reg                 gram_first_valid_q;
  reg [NKR_GEN_W-1:0] gram_first_gen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_first_valid_q <= 1'b0;
      gram_first_gen_q   <= {NKR_GEN_W{1'b0}};
    end else if (che_done_valid && !gram_first_valid_q) begin
      gram_first_valid_q <= 1'b1;
      gram_first_gen_q   <= che_done_gen;
    end
  end

  // ==========================================================================
  // Arrivals
  // ==========================================================================
  // An arrival joins the open entry of its bundle. Otherwise it is stale
  // when its bundle is not newer than the last one sent, and else it opens
  // a free entry, one opening a cycle with the local sum first. An entry
  // that closes stops taking arrivals.
  wire [GRAM_ENTRIES-1:0] gram_joinable = gram_cand & ~gram_start_vec;
  reg [GRAM_ENTRIES-1:0] gram_l_match;
  reg [GRAM_ENTRIES-1:0] gram_c0_match;
  reg [GRAM_ENTRIES-1:0] gram_c1_match;
  reg [GRAM_ENT_W-1:0] gram_l_idx;
  reg [GRAM_ENT_W-1:0] gram_c0_idx;
  reg [GRAM_ENT_W-1:0] gram_c1_idx;
  reg [GRAM_ENT_W-1:0] gram_free_idx;
  integer e;
  integer k;
  integer n;

  always @(*) begin
    gram_l_idx    = {GRAM_ENT_W{1'b0}};
    gram_c0_idx   = {GRAM_ENT_W{1'b0}};
    gram_c1_idx   = {GRAM_ENT_W{1'b0}};
    gram_free_idx = {GRAM_ENT_W{1'b0}};
    for (e = 0; e < GRAM_ENTRIES; e = e + 1) begin
      gram_l_match[e] = gram_joinable[e] && gram_gen_q[e] == local_gen &&
          gram_bundle_q[e] == local_bundle;
      gram_c0_match[e] = gram_joinable[e] && gram_gen_q[e] == c0_tag_gen &&
          gram_bundle_q[e] == c0_tag_bundle;
      gram_c1_match[e] = gram_joinable[e] && gram_gen_q[e] == c1_tag_gen &&
          gram_bundle_q[e] == c1_tag_bundle;
      if (gram_l_match[e]) begin
        gram_l_idx = gram_l_idx | e[GRAM_ENT_W-1:0];
      end
      if (gram_c0_match[e]) begin
        gram_c0_idx = gram_c0_idx | e[GRAM_ENT_W-1:0];
      end
      if (gram_c1_match[e]) begin
        gram_c1_idx = gram_c1_idx | e[GRAM_ENT_W-1:0];
      end
    end
    for (e = GRAM_ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!gram_open_q[e]) begin
        gram_free_idx = e[GRAM_ENT_W-1:0];
      end
    end
  end

  wire gram_free = !(&gram_open_q);

  wire gram_l_hit = |gram_l_match;
  wire gram_c0_hit = |gram_c0_match;
  wire gram_c1_hit = |gram_c1_match;
  wire gram_l_stale = gram_last_valid_q && !gram_older(
      gram_last_gen_q, gram_last_bundle_q, local_gen, local_bundle
  );
  wire gram_c0_stale = gram_last_valid_q && !gram_older(
      gram_last_gen_q, gram_last_bundle_q, c0_tag_gen, c0_tag_bundle
  );
  wire gram_c1_stale = gram_last_valid_q && !gram_older(
      gram_last_gen_q, gram_last_bundle_q, c1_tag_gen, c1_tag_bundle
  );
  wire gram_c0_before = !gram_last_valid_q && (!gram_first_valid_q || gram_older(
      c0_tag_gen, {NKR_BUNDLE_W{1'b0}}, gram_first_gen_q, {NKR_BUNDLE_W{1'b0}}
  ));
  wire gram_c1_before = !gram_last_valid_q && (!gram_first_valid_q || gram_older(
      c1_tag_gen, {NKR_BUNDLE_W{1'b0}}, gram_first_gen_q, {NKR_BUNDLE_W{1'b0}}
  ));

  // Local
  wire gram_l_join = local_req && gram_l_hit && gram_lstate_q[gram_l_idx] == GRAM_NONE;
  wire gram_l_dup = local_req && gram_l_hit && gram_lstate_q[gram_l_idx] != GRAM_NONE;
  wire gram_l_late = local_req && !gram_l_hit && gram_l_stale;
  wire gram_l_open = local_req && !gram_l_hit && !gram_l_stale && gram_free;

  // Children, frames of a disabled child are consumed unread
  wire gram_c0_req = c0_tag_valid && cfg_child_en[0];
  wire gram_c0_old = gram_c0_stale || gram_c0_before;
  wire gram_c0_join = gram_c0_req && gram_c0_hit && gram_c0state_q[gram_c0_idx] == GRAM_NONE;
  wire gram_c0_dup = gram_c0_req && gram_c0_hit && gram_c0state_q[gram_c0_idx] != GRAM_NONE;
  wire gram_c0_late = gram_c0_req && !gram_c0_hit && gram_c0_old;
  wire gram_c0_open = gram_c0_req && !gram_c0_hit && !gram_c0_old && gram_free && !gram_l_open;
  wire gram_c1_req = c1_tag_valid && cfg_child_en[1];
  wire gram_c1_old = gram_c1_stale || gram_c1_before;
  wire gram_c1_join = gram_c1_req && gram_c1_hit && gram_c1state_q[gram_c1_idx] == GRAM_NONE;
  wire gram_c1_dup = gram_c1_req && gram_c1_hit && gram_c1state_q[gram_c1_idx] != GRAM_NONE;
  wire gram_c1_late = gram_c1_req && !gram_c1_hit && gram_c1_old;
  wire gram_c1_open = gram_c1_req && !gram_c1_hit && !gram_c1_old && gram_free &&
      !gram_l_open && !gram_c0_open;

  wire [GRAM_ENT_W-1:0] gram_l_entry = gram_l_hit ? gram_l_idx : gram_free_idx;
  wire [GRAM_ENT_W-1:0] gram_c0_entry = gram_c0_hit ? gram_c0_idx : gram_free_idx;
  wire [GRAM_ENT_W-1:0] gram_c1_entry = gram_c1_hit ? gram_c1_idx : gram_free_idx;

  wire gram_l_take = gram_l_join || gram_l_open;
  wire gram_c0_take = gram_c0_join || gram_c0_open;
  wire gram_c1_take = gram_c1_join || gram_c1_open;
  wire gram_l_stale_drop = gram_l_dup || gram_l_late;
  wire gram_c0_stale_drop = gram_c0_dup || gram_c0_late;
  wire gram_c1_stale_drop = gram_c1_dup || gram_c1_late;

  // Body beats are written only while their child is still receiving
  assign c0_body_write = c0_body_valid && gram_c0state_q[c0_body_entry] == GRAM_RECEIVING;
  assign c1_body_write = c1_body_valid && gram_c1state_q[c1_body_entry] == GRAM_RECEIVING;

  // ==========================================================================
  // Child timeout figures
  // ==========================================================================
  // A bundle has CFG_CTO cycles from its first arrival, less its time behind
  // the pipeline. Entries are held for the bundle's sources only while every
  // entry is taken and the oldest one waits for a source that is not on its
  // way, a local sum being on its way while it is read or still queued. Any
  // other wait for an entry is for the output. The waits are registered and
  // act a cycle late.
  wire [GRAM_ENTRIES-1:0] gram_l_behind;

  genvar g;
  generate
    for (g = 0; g < GRAM_ENTRIES; g = g + 1) begin : g_behind
      assign gram_l_behind[g] = local_queued && !gram_older(
          gram_gen_q[g], gram_bundle_q[g], local_gen, local_bundle
      );
    end
  endgenerate

  wire gram_h_l_coming = gram_h_local == GRAM_RESERVED ||
      (gram_h_local == GRAM_NONE && |(gram_head & gram_l_behind));
  wire gram_h_waits = |gram_head && !gram_h_stream && !gram_h_expired && !gram_h_l_coming;
  wire gram_l_wait = local_req && !gram_l_hit && !gram_l_stale && !gram_free && gram_h_waits;
  wire gram_c0_wait = gram_c0_req && !gram_c0_hit && !gram_c0_old && !gram_free && gram_h_waits;
  wire gram_c1_wait = gram_c1_req && !gram_c1_hit && !gram_c1_old && !gram_free && gram_h_waits;

  reg gram_c0_wait_q;
  reg gram_c1_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_c0_wait_q <= 1'b0;
      gram_c1_wait_q <= 1'b0;
    end else begin
      gram_c0_wait_q <= gram_c0_wait;
      gram_c1_wait_q <= gram_c1_wait;
    end
  end

  // Local bundles. A bundle's time starts when the reader would have started
  // it had no entry been held for sources, which is its arrival or the
  // moment that reader became free, whichever is later. The queue clock runs
  // except while the head waits for the output, and the floor is CFG_CTO
  // less the age of that free moment. The floor stands still while the
  // reader reads or waits for the output, runs down while it could start a
  // bundle, and is set to each bundle's figure as it starts.
  //
  // Each bundle is queued with the clock at which its time runs out. The
  // clock stops once the youngest queued bundle is 2^16 - 1 cycles old, when
  // every queued bundle's own term is zero anyway. No queued bundle is then
  // older than GRAM_Q_DEPTH * 2^16, half the range of the clock, so the sign
  // of the difference is exact across the wrap and a long wait gives zero,
  // never a long timer.
  wire gram_l_excused = local_req && !gram_l_hit && !gram_l_stale && !gram_free && !gram_h_waits;
  wire gram_l_idle = gram_l_wait || (!local_queued && read_idle);

  reg gram_tick_q;
  reg gram_idle_q;
  reg [GRAM_AGE_W-1:0] gram_clock_q;
  reg [GRAM_AGE_W-1:0] gram_clock_next_q;
  reg [15:0] gram_tail_q;
  wire gram_step = gram_tick_q && !(&gram_tail_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_tick_q       <= 1'b0;
      gram_idle_q       <= 1'b0;
      gram_clock_q      <= {GRAM_AGE_W{1'b0}};
      gram_clock_next_q <= GRAM_AGE_ONE;
      gram_tail_q       <= 16'd0;
    end else begin
      gram_tick_q <= !gram_l_excused;
      gram_idle_q <= gram_l_idle;
      if (gram_step) begin
        gram_clock_q      <= gram_clock_next_q;
        gram_clock_next_q <= gram_clock_next_q + GRAM_AGE_ONE;
      end
      if (queue_push) begin
        gram_tail_q <= 16'd0;
      end else if (gram_step) begin
        gram_tail_q <= gram_tail_q + GRAM_TIMER_ONE;
      end
    end
  end

  assign queue_deadline = gram_clock_q + {{(GRAM_AGE_W - 16) {1'b0}}, cfg_child_timeout};

  // The head's own term is taken a cycle ahead. A head that has just left
  // the queue RAM is at most three cycles old and counts as new.
  wire [GRAM_AGE_W-1:0] gram_l_left = local_deadline -
      (gram_step ? gram_clock_next_q : gram_clock_q);
  wire gram_l_pop = gram_l_take || (local_req && gram_l_stale_drop);

  reg gram_l_term_valid_q;
  reg [15:0] gram_l_term_q;
  reg [15:0] gram_l_floor_q;

  wire [15:0] gram_l_term = gram_l_term_valid_q ? gram_l_term_q : cfg_child_timeout;
  wire [15:0] gram_l_fig = (gram_l_term > gram_l_floor_q) ? gram_l_term : gram_l_floor_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_l_term_valid_q <= 1'b0;
      gram_l_term_q       <= 16'd0;
      gram_l_dropped_q    <= 1'b0;
      gram_l_floor_q      <= 16'd0;
    end else begin
      gram_l_term_valid_q <= local_queued && !gram_l_pop;
      gram_l_term_q       <= gram_l_left[GRAM_AGE_W-1] ? 16'd0 : gram_l_left[15:0];
      gram_l_dropped_q    <= local_req && gram_l_stale_drop;
      if (gram_l_take) begin
        gram_l_floor_q <= gram_l_fig;
      end else if (gram_idle_q && gram_l_floor_q != 16'd0) begin
        gram_l_floor_q <= gram_l_floor_q - GRAM_TIMER_ONE;
      end
    end
  end

  // Children, the tag waiting at each port, whose time runs while entries
  // are held for sources
  reg [15:0] gram_c0_fig_q;
  reg [15:0] gram_c1_fig_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_c0_fig_q <= 16'd0;
      gram_c1_fig_q <= 16'd0;
    end else begin
      if (!c0_tag_valid || gram_c0_take || c0_tag_drop) begin
        gram_c0_fig_q <= cfg_child_timeout;
      end else if (gram_c0_wait_q && gram_c0_fig_q != 16'd0) begin
        gram_c0_fig_q <= gram_c0_fig_q - GRAM_TIMER_ONE;
      end
      if (!c1_tag_valid || gram_c1_take || c1_tag_drop) begin
        gram_c1_fig_q <= cfg_child_timeout;
      end else if (gram_c1_wait_q && gram_c1_fig_q != 16'd0) begin
        gram_c1_fig_q <= gram_c1_fig_q - GRAM_TIMER_ONE;
      end
    end
  end

  // An entry opens with the figure of its first source, and a later source
  // lowers the timer to its own figure. The local sum does so a cycle after
  // its join, because its figure takes a compare.
  wire [15:0] gram_open_fig = gram_l_open ? gram_l_fig :
      (gram_c0_open ? gram_c0_fig_q : gram_c1_fig_q);

  reg gram_lj_valid_q;
  reg [GRAM_ENT_W-1:0] gram_lj_entry_q;
  reg [15:0] gram_lj_fig_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_lj_valid_q <= 1'b0;
      gram_lj_entry_q <= {GRAM_ENT_W{1'b0}};
      gram_lj_fig_q   <= 16'd0;
    end else begin
      gram_lj_valid_q <= gram_l_join;
      gram_lj_entry_q <= gram_l_idx;
      gram_lj_fig_q   <= gram_l_fig;
    end
  end

  wire                    gram_c0_le_c1 = gram_c0_fig_q <= gram_c1_fig_q;
  wire                    gram_c0_le_lj = gram_c0_fig_q <= gram_lj_fig_q;
  wire                    gram_c1_le_lj = gram_c1_fig_q <= gram_lj_fig_q;
  reg  [GRAM_ENTRIES-1:0] gram_c0_low;
  reg  [GRAM_ENTRIES-1:0] gram_c1_low;
  reg  [GRAM_ENTRIES-1:0] gram_lj_low;
  reg  [GRAM_ENTRIES-1:0] gram_c0_lower;
  reg  [GRAM_ENTRIES-1:0] gram_c1_lower;
  reg  [GRAM_ENTRIES-1:0] gram_lj_lower;

  always @(*) begin
    for (k = 0; k < GRAM_ENTRIES; k = k + 1) begin
      gram_c0_low[k] = gram_c0_join && gram_c0_idx == k[GRAM_ENT_W-1:0] &&
          gram_c0_fig_q < gram_timer_q[k];
      gram_c1_low[k] = gram_c1_join && gram_c1_idx == k[GRAM_ENT_W-1:0] &&
          gram_c1_fig_q < gram_timer_q[k];
      gram_lj_low[k] = gram_lj_valid_q && gram_lj_entry_q == k[GRAM_ENT_W-1:0] &&
          gram_lj_fig_q < gram_timer_q[k];
      gram_c0_lower[k] = gram_c0_low[k] && (!gram_c1_low[k] || gram_c0_le_c1) &&
          (!gram_lj_low[k] || gram_c0_le_lj);
      gram_c1_lower[k] = gram_c1_low[k] && !gram_c0_lower[k] && (!gram_lj_low[k] || gram_c1_le_lj);
      gram_lj_lower[k] = gram_lj_low[k] && !gram_c0_lower[k] && !gram_c1_lower[k];
    end
  end

  // ==========================================================================
  // Table update
  // ==========================================================================
  localparam [GRAM_ENT_W-1:0] GRAM_E0 = 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_open_q        <= {GRAM_ENTRIES{1'b0}};
      gram_closing_q     <= {GRAM_ENTRIES{1'b0}};
      gram_last_valid_q  <= 1'b0;
      gram_last_gen_q    <= {NKR_GEN_W{1'b0}};
      gram_last_bundle_q <= {NKR_BUNDLE_W{1'b0}};
      for (n = 0; n < GRAM_ENTRIES; n = n + 1) begin
        gram_gen_q[n]     <= {NKR_GEN_W{1'b0}};
        gram_bundle_q[n]  <= {NKR_BUNDLE_W{1'b0}};
        gram_snap_q[n]    <= {NKR_SNAP_W{1'b0}};
        gram_timer_q[n]   <= 16'd0;
        gram_lstate_q[n]  <= GRAM_NONE;
        gram_c0state_q[n] <= GRAM_NONE;
        gram_c1state_q[n] <= GRAM_NONE;
      end
      for (n = 0; n < GRAM_SRC * GRAM_ENTRIES; n = n + 1) begin
        gram_flags_q[n] <= {NKR_BF_W{1'b0}};
        gram_resid_q[n] <= {NKR_RESID_W{1'b0}};
        gram_dof_q[n]   <= {NKR_DOF_W{1'b0}};
        gram_cfg_q[n]   <= {NKR_SNAP_ID_W{1'b0}};
      end
    end else begin
      for (n = 0; n < GRAM_ENTRIES; n = n + 1) begin
        // Timers run until the entry is freed, so a child that stalls in
        // the middle of a streamed frame is cut off as well
        if (gram_open_q[n] && gram_timer_q[n] != 16'd0) begin
          gram_timer_q[n] <= gram_timer_q[n] - GRAM_TIMER_ONE;
        end
        if (gram_c0_lower[n]) begin
          gram_timer_q[n] <= gram_c0_fig_q;
        end else if (gram_c1_lower[n]) begin
          gram_timer_q[n] <= gram_c1_fig_q;
        end else if (gram_lj_lower[n]) begin
          gram_timer_q[n] <= gram_lj_fig_q;
        end

        // Emission start; at a timeout start children still receiving are
        // cut off
        if (gram_start_vec[n]) begin
          gram_closing_q[n] <= 1'b1;
        end
        if (gram_start_vec[n] && !gram_h_stream) begin
          if (gram_c0state_q[n] == GRAM_RECEIVING) begin
            gram_c0state_q[n] <= GRAM_DROPPED;
          end
          if (gram_c1state_q[n] == GRAM_RECEIVING) begin
            gram_c1state_q[n] <= GRAM_DROPPED;
          end
        end

        // Local progress
        if (drain_valid && drain_entry == n[GRAM_ENT_W-1:0]) begin
          gram_lstate_q[n] <= drain_last ? GRAM_DONE : GRAM_DRAINING;
        end

        // Child frame ends
        if (c0_body_end && c0_body_entry == n[GRAM_ENT_W-1:0] && gram_c0state_q[n] == GRAM_RECEIVING &&
            !(gram_start_vec[n] && !gram_h_stream)) begin
          gram_c0state_q[n] <= GRAM_DONE;
        end
        if (c0_body_bad && c0_body_entry == n[GRAM_ENT_W-1:0] && gram_c0state_q[n] == GRAM_RECEIVING) begin
          gram_c0state_q[n] <= GRAM_DROPPED;
        end
        if (c1_body_end && c1_body_entry == n[GRAM_ENT_W-1:0] && gram_c1state_q[n] == GRAM_RECEIVING &&
            !(gram_start_vec[n] && !gram_h_stream)) begin
          gram_c1state_q[n] <= GRAM_DONE;
        end
        if (c1_body_bad && c1_body_entry == n[GRAM_ENT_W-1:0] && gram_c1state_q[n] == GRAM_RECEIVING) begin
          gram_c1state_q[n] <= GRAM_DROPPED;
        end

        // Freed once its last beat is read
        if (emit_done && emit_entry == n[GRAM_ENT_W-1:0]) begin
          gram_open_q[n]    <= 1'b0;
          gram_closing_q[n] <= 1'b0;
          gram_lstate_q[n]  <= GRAM_NONE;
          gram_c0state_q[n] <= GRAM_NONE;
          gram_c1state_q[n] <= GRAM_NONE;
        end

        // Opening, by at most one source
        if ((gram_l_open || gram_c0_open || gram_c1_open) && gram_free_idx == n[GRAM_ENT_W-1:0]) begin
          gram_open_q[n]    <= 1'b1;
          gram_closing_q[n] <= 1'b0;
          gram_timer_q[n]   <= gram_open_fig;
          gram_lstate_q[n]  <= GRAM_NONE;
          gram_c0state_q[n] <= GRAM_NONE;
          gram_c1state_q[n] <= GRAM_NONE;
          if (gram_l_open) begin
            gram_gen_q[n]    <= local_gen;
            gram_bundle_q[n] <= local_bundle;
          end else if (gram_c0_open) begin
            gram_gen_q[n]    <= c0_tag_gen;
            gram_bundle_q[n] <= c0_tag_bundle;
            gram_snap_q[n]   <= c0_tag_snap;
          end else begin
            gram_gen_q[n]    <= c1_tag_gen;
            gram_bundle_q[n] <= c1_tag_bundle;
            gram_snap_q[n]   <= c1_tag_snap;
          end
        end

        // Joins; the local snapshot is the entry's reference
        if (gram_l_take && gram_l_entry == n[GRAM_ENT_W-1:0]) begin
          gram_lstate_q[n] <= GRAM_RESERVED;
          gram_snap_q[n]   <= local_snap;
          gram_flags_q[n]  <= local_flags;
          gram_resid_q[n]  <= local_resid;
          gram_dof_q[n]    <= local_dof;
        end
        if (gram_c0_take && gram_c0_entry == n[GRAM_ENT_W-1:0]) begin
          gram_c0state_q[n]            <= GRAM_RECEIVING;
          gram_flags_q[GRAM_ENTRIES+n] <= c0_tag_flags;
          gram_resid_q[GRAM_ENTRIES+n] <= c0_tag_resid;
          gram_dof_q[GRAM_ENTRIES+n]   <= c0_tag_dof;
          gram_cfg_q[GRAM_ENTRIES+n]   <= c0_tag_snap[NKR_SNAP_ID_LSB+:NKR_SNAP_ID_W];
        end
        if (gram_c1_take && gram_c1_entry == n[GRAM_ENT_W-1:0]) begin
          gram_c1state_q[n]              <= GRAM_RECEIVING;
          gram_flags_q[2*GRAM_ENTRIES+n] <= c1_tag_flags;
          gram_resid_q[2*GRAM_ENTRIES+n] <= c1_tag_resid;
          gram_dof_q[2*GRAM_ENTRIES+n]   <= c1_tag_dof;
          gram_cfg_q[2*GRAM_ENTRIES+n]   <= c1_tag_snap[NKR_SNAP_ID_LSB+:NKR_SNAP_ID_W];
        end
      end

      if (gram_start) begin
        gram_last_valid_q  <= 1'b1;
        gram_last_gen_q    <= gram_gen_q[gram_head_idx];
        gram_last_bundle_q <= gram_bundle_q[gram_head_idx];
      end
    end
  end

  // ==========================================================================
  // Emission start
  // ==========================================================================
  reg [          GRAM_ENT_W-1:0] gram_emit_entry_q;
  reg [            GRAM_SRC-1:0] gram_emit_include_q;
  reg                            gram_emit_local_done_q;
  reg [           NKR_GEN_W-1:0] gram_emit_gen_q;
  reg [        NKR_BUNDLE_W-1:0] gram_emit_bundle_q;
  reg [          NKR_SNAP_W-1:0] gram_emit_snap_q;
  reg [            NKR_BF_W-1:0] gram_emit_flags_q;
  reg [GRAM_SRC*NKR_RESID_W-1:0] gram_emit_resid_q;
  reg [  GRAM_SRC*NKR_DOF_W-1:0] gram_emit_dof_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_emit_start_q      <= 1'b0;
      gram_emit_entry_q      <= GRAM_E0;
      gram_emit_include_q    <= {GRAM_SRC{1'b0}};
      gram_emit_local_done_q <= 1'b0;
      gram_emit_gen_q        <= {NKR_GEN_W{1'b0}};
      gram_emit_bundle_q     <= {NKR_BUNDLE_W{1'b0}};
      gram_emit_snap_q       <= {NKR_SNAP_W{1'b0}};
      gram_emit_flags_q      <= {NKR_BF_W{1'b0}};
      gram_emit_resid_q      <= {(GRAM_SRC * NKR_RESID_W) {1'b0}};
      gram_emit_dof_q        <= {(GRAM_SRC * NKR_DOF_W) {1'b0}};
    end else begin
      gram_emit_start_q <= gram_start;
      if (gram_start) begin
        gram_emit_entry_q <= gram_head_idx;
        gram_emit_include_q <= {gram_inc_c1, gram_inc_c0, gram_inc_local};
        gram_emit_local_done_q <= gram_h_local == GRAM_DONE ||
            (drain_valid && drain_last && drain_entry == gram_head_idx);
        gram_emit_gen_q <= gram_gen_q[gram_head_idx];
        gram_emit_bundle_q <= gram_bundle_q[gram_head_idx];
        gram_emit_snap_q <= gram_snap_q[gram_head_idx];
        gram_emit_flags_q <= gram_out_flags;
        gram_emit_resid_q <= {
          gram_inc_c1 ? gram_resid_q[gram_h_src2] : {NKR_RESID_W{1'b0}},
          gram_inc_c0 ? gram_resid_q[gram_h_src1] : {NKR_RESID_W{1'b0}},
          gram_inc_local ? gram_resid_q[gram_h_src0] : {NKR_RESID_W{1'b0}}
        };
        gram_emit_dof_q <= {
          gram_inc_c1 ? gram_dof_q[gram_h_src2] : {NKR_DOF_W{1'b0}},
          gram_inc_c0 ? gram_dof_q[gram_h_src1] : {NKR_DOF_W{1'b0}},
          gram_inc_local ? gram_dof_q[gram_h_src0] : {NKR_DOF_W{1'b0}}
        };
      end
    end
  end

  // ==========================================================================
  // Streamed children
  // ==========================================================================
  // An included child that ends its frame bad, or is still receiving when
  // the entry's timer runs out, cuts the frame being emitted. The emitter
  // then ends it short, so the receiver drops it as a bad frame.
  wire [1:0] gram_e_c0 = gram_c0state_q[gram_emit_entry_q];
  wire [1:0] gram_e_c1 = gram_c1state_q[gram_emit_entry_q];
  wire gram_e_expired = gram_timer_q[gram_emit_entry_q] == 16'd0;
  wire gram_e_c0_lost = gram_e_c0 == GRAM_DROPPED || (gram_e_c0 == GRAM_RECEIVING && gram_e_expired);
  wire gram_e_c1_lost = gram_e_c1 == GRAM_DROPPED || (gram_e_c1 == GRAM_RECEIVING && gram_e_expired);

  assign emit_cut = gram_closing_q[gram_emit_entry_q] &&
      ((gram_emit_include_q[1] && gram_e_c0_lost) || (gram_emit_include_q[2] && gram_e_c1_lost));
  assign emit_child_done = {gram_e_c1 == GRAM_DONE, gram_e_c0 == GRAM_DONE};

  // ==========================================================================
  // Errors and counters
  // ==========================================================================
  // Up to three stale frames in one cycle; they leave as one counter pulse
  // a cycle from a small backlog.
  reg [NKR_ERR_W-1:0] gram_err_q;
  reg [NKR_CNT_W-1:0] gram_cnt_q;
  reg [GRAM_STALE_W-1:0] gram_stale_backlog_q;
  wire [GRAM_STALE_W-1:0] gram_stale_events =
      {{(GRAM_STALE_W - 1) {1'b0}}, local_req && gram_l_stale_drop} +
      {{(GRAM_STALE_W - 1) {1'b0}}, gram_c0_stale_drop} +
      {{(GRAM_STALE_W - 1) {1'b0}}, gram_c1_stale_drop};
  wire gram_stale_pulse = gram_stale_backlog_q != {GRAM_STALE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_err_q           <= {NKR_ERR_W{1'b0}};
      gram_cnt_q           <= {NKR_CNT_W{1'b0}};
      gram_stale_backlog_q <= {GRAM_STALE_W{1'b0}};
    end else begin
      gram_err_q <= {NKR_ERR_W{1'b0}};
      gram_err_q[NKR_ERR_STALE] <= gram_stale_events != {GRAM_STALE_W{1'b0}};
      gram_err_q[NKR_ERR_CHILD_TO] <= (gram_start && gram_child_missing) || (emit_done && emit_cut);
      gram_err_q[NKR_ERR_CFG_MISM] <= gram_start && (gram_c0_mism || gram_c1_mism);
      gram_cnt_q <= {NKR_CNT_W{1'b0}};
      gram_cnt_q[NKR_CNT_STALE] <= gram_stale_pulse;
      gram_stale_backlog_q         <= gram_stale_backlog_q + gram_stale_events -
          {{(GRAM_STALE_W - 1) {1'b0}}, gram_stale_pulse};
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign local_gnt       = gram_l_take;
  assign local_entry     = gram_l_entry;
  assign local_drop      = gram_l_stale_drop;
  assign c0_tag_accept   = gram_c0_take;
  assign c0_tag_drop     = c0_tag_valid && (!cfg_child_en[0] || gram_c0_stale_drop);
  assign c0_tag_entry    = gram_c0_entry;
  assign c1_tag_accept   = gram_c1_take;
  assign c1_tag_drop     = c1_tag_valid && (!cfg_child_en[1] || gram_c1_stale_drop);
  assign c1_tag_entry    = gram_c1_entry;
  assign emit_start      = gram_emit_start_q;
  assign emit_entry      = gram_emit_entry_q;
  assign emit_include    = gram_emit_include_q;
  assign emit_local_done = gram_emit_local_done_q;
  assign emit_gen        = gram_emit_gen_q;
  assign emit_bundle     = gram_emit_bundle_q;
  assign emit_snap       = gram_emit_snap_q;
  assign emit_flags      = gram_emit_flags_q;
  assign emit_resid      = gram_emit_resid_q;
  assign emit_dof        = gram_emit_dof_q;
  assign merge_err       = gram_err_q;
  assign merge_cnt       = gram_cnt_q;

endmodule
