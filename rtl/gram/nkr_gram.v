// ============================================================================
// nkr_gram.v  Gram unit
// ============================================================================

module nkr_gram #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input                       clk,
    input                       rst_n,
    input                       cfg_root,
    input  [               1:0] cfg_child_en,
    input  [              15:0] cfg_child_timeout,
    input                       che_done_valid,
    input  [NKR_WST_SLOT_W-1:0] che_done_slot,
    input  [     NKR_GEN_W-1:0] che_done_gen,
    input  [  NKR_BUNDLE_W-1:0] che_done_bundle,
    input  [    NKR_SNAP_W-1:0] che_done_snap,
    input  [   NKR_RESID_W-1:0] che_done_resid,
    input  [     NKR_DOF_W-1:0] che_done_dof,
    input  [      NKR_BF_W-1:0] che_done_flags,
    output                      gram_rd_req,
    output [NKR_WST_SLOT_W-1:0] gram_rd_slot,
    output [NKR_QUAD_IDX_W-1:0] gram_rd_quad,
    input                       wst_gram_rd_gnt,
    input                       wst_gram_rd_valid,
    input  [    NKR_QUAD_W-1:0] wst_rd_data,
    output                      gram_taken_valid,
    output [NKR_WST_SLOT_W-1:0] gram_taken_slot,
    input                       lnk_c0_gram_valid,
    input  [    NKR_TREE_W-1:0] lnk_c0_gram_data,
    input                       lnk_c0_gram_last,
    output                      gram_c0_ready,
    input                       lnk_c1_gram_valid,
    input  [    NKR_TREE_W-1:0] lnk_c1_gram_data,
    input                       lnk_c1_gram_last,
    output                      gram_c1_ready,
    output                      gram_inv_valid,
    output [    NKR_TREE_W-1:0] gram_inv_data,
    output                      gram_inv_last,
    input                       inv_gram_ready,
    output                      gram_up_valid,
    output [    NKR_TREE_W-1:0] gram_up_data,
    output                      gram_up_last,
    input                       lnk_up_gram_ready,
    output [     NKR_ERR_W-1:0] gram_err,
    output [     NKR_CNT_W-1:0] gram_cnt
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // The role is registered, so that it reaches no output in the same cycle
  reg gram_root_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_root_q <= 1'b0;
    end else begin
      gram_root_q <= cfg_root;
    end
  end

  localparam GRAM_ENT_W = 2;
  localparam GRAM_SRC = 3;
  localparam GRAM_BODY_W = NKR_GB_PER_BEAT * NKR_GRAM_W;
  localparam GRAM_BEAT_W = (NKR_GB_BEATS > 1) ? $clog2(NKR_GB_BEATS) : 1;
  localparam GRAM_LEFT_W = GRAM_BEAT_W + 1;

  // Queue of estimated bundles {slot, gen, bundle, snap, resid, dof, flags,
  // child timeout deadline}.
  // Every queued bundle holds a store slot or is invalid, so NKR_WST_SLOTS
  // rounded up to a power of two covers the backlog.
  localparam GRAM_AGE_W = NKR_WST_SLOT_W + 17;
  localparam GRAM_Q_W = NKR_WST_SLOT_W + NKR_GEN_W + NKR_BUNDLE_W + NKR_SNAP_W + NKR_RESID_W +
      NKR_DOF_W + NKR_BF_W + GRAM_AGE_W;
  localparam GRAM_Q_AW = NKR_WST_SLOT_W;
  localparam GRAM_Q_DEPTH = 1 << GRAM_Q_AW;

  // ==========================================================================
  // Bundle queue
  // ==========================================================================
  // che_done has no backpressure. A bundle that finds the queue full is
  // lost and reported as a FIFO overflow.
  wire                  gram_q_wr_ready;
  wire                  gram_q_valid;
  wire                  gram_q_pop;
  wire [  GRAM_Q_W-1:0] gram_q_data;
  wire                  gram_q_push = che_done_valid && gram_q_wr_ready;
  wire [GRAM_AGE_W-1:0] gram_q_deadline_in;

  wire [   GRAM_Q_AW:0] unused_q_count;

  nkr_fifo_ram #(
      .WIDTH (GRAM_Q_W),
      .DEPTH (GRAM_Q_DEPTH),
      .ADDR_W(GRAM_Q_AW)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(che_done_valid),
      .wr_ready(gram_q_wr_ready),
      .wr_data({
        che_done_slot,
        che_done_gen,
        che_done_bundle,
        che_done_snap,
        che_done_resid,
        che_done_dof,
        che_done_flags,
        gram_q_deadline_in
      }),
      .rd_valid(gram_q_valid),
      .rd_ready(gram_q_pop),
      .rd_data(gram_q_data),
      .count(unused_q_count)
  );

  wire [NKR_WST_SLOT_W-1:0] gram_q_slot;
  wire [     NKR_GEN_W-1:0] gram_q_gen;
  wire [  NKR_BUNDLE_W-1:0] gram_q_bundle;
  wire [    NKR_SNAP_W-1:0] gram_q_snap;
  wire [   NKR_RESID_W-1:0] gram_q_resid;
  wire [     NKR_DOF_W-1:0] gram_q_dof;
  wire [      NKR_BF_W-1:0] gram_q_flags;
  wire [    GRAM_AGE_W-1:0] gram_q_deadline;

  assign {gram_q_slot, gram_q_gen, gram_q_bundle, gram_q_snap, gram_q_resid, gram_q_dof,
          gram_q_flags, gram_q_deadline} = gram_q_data;

  // Bundles che closed invalid, or that got no slot, are not read
  wire gram_q_read = !gram_q_flags[NKR_BF_INVALID] && !gram_q_flags[NKR_BF_NO_SLOT];

  // ==========================================================================
  // Reads and accumulation
  // ==========================================================================
  wire gram_local_req;
  wire gram_read_idle;
  wire [NKR_GEN_W-1:0] gram_local_gen;
  wire [NKR_BUNDLE_W-1:0] gram_local_bundle;
  wire gram_local_gnt;
  wire [GRAM_ENT_W-1:0] gram_local_entry;
  wire gram_local_drop;
  wire gram_shadow_load;
  wire [GRAM_LEFT_W-1:0] gram_shadow_left;
  wire gram_row_valid;
  wire [NKR_ROW_W-1:0] gram_row_data;
  wire gram_row_first;
  wire gram_row_last;
  wire [GRAM_ENT_W-1:0] gram_row_entry;

  nkr_gram_read #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .queue_valid      (gram_q_valid),
      .queue_slot       (gram_q_slot),
      .queue_gen        (gram_q_gen),
      .queue_bundle     (gram_q_bundle),
      .queue_read       (gram_q_read),
      .queue_pop        (gram_q_pop),
      .read_idle        (gram_read_idle),
      .local_req        (gram_local_req),
      .local_gen        (gram_local_gen),
      .local_bundle     (gram_local_bundle),
      .local_gnt        (gram_local_gnt),
      .local_entry      (gram_local_entry),
      .local_drop       (gram_local_drop),
      .gram_rd_req      (gram_rd_req),
      .gram_rd_slot     (gram_rd_slot),
      .gram_rd_quad     (gram_rd_quad),
      .wst_gram_rd_gnt  (wst_gram_rd_gnt),
      .wst_gram_rd_valid(wst_gram_rd_valid),
      .wst_rd_data      (wst_rd_data),
      .gram_taken_valid (gram_taken_valid),
      .gram_taken_slot  (gram_taken_slot),
      .shadow_load      (gram_shadow_load),
      .shadow_left      (gram_shadow_left),
      .row_valid        (gram_row_valid),
      .row_data         (gram_row_data),
      .row_first        (gram_row_first),
      .row_last         (gram_row_last),
      .row_entry        (gram_row_entry)
  );

  wire                   gram_drain_valid;
  wire [ GRAM_ENT_W-1:0] gram_drain_entry;
  wire [GRAM_BEAT_W-1:0] gram_drain_beat;
  wire [GRAM_BODY_W-1:0] gram_drain_data;
  wire                   gram_drain_last;

  nkr_gram_mac #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_mac (
      .clk        (clk),
      .rst_n      (rst_n),
      .row_valid  (gram_row_valid),
      .row_data   (gram_row_data),
      .row_first  (gram_row_first),
      .row_last   (gram_row_last),
      .row_entry  (gram_row_entry),
      .shadow_load(gram_shadow_load),
      .shadow_left(gram_shadow_left),
      .drain_valid(gram_drain_valid),
      .drain_entry(gram_drain_entry),
      .drain_beat (gram_drain_beat),
      .drain_data (gram_drain_data),
      .drain_last (gram_drain_last)
  );

  // ==========================================================================
  // Children
  // ==========================================================================
  wire                    gram_c0_tag_valid;
  wire [   NKR_GEN_W-1:0] gram_c0_tag_gen;
  wire [NKR_BUNDLE_W-1:0] gram_c0_tag_bundle;
  wire [  NKR_SNAP_W-1:0] gram_c0_tag_snap;
  wire [    NKR_BF_W-1:0] gram_c0_tag_flags;
  wire [ NKR_RESID_W-1:0] gram_c0_tag_resid;
  wire [   NKR_DOF_W-1:0] gram_c0_tag_dof;
  wire                    gram_c0_tag_accept;
  wire                    gram_c0_tag_drop;
  wire [  GRAM_ENT_W-1:0] gram_c0_tag_entry;
  wire                    gram_c0_body_valid;
  wire [  GRAM_ENT_W-1:0] gram_c0_body_entry;
  wire [ GRAM_BEAT_W-1:0] gram_c0_body_beat;
  wire [ GRAM_BODY_W-1:0] gram_c0_body_data;
  wire                    gram_c0_body_write;
  wire                    gram_c0_body_end;
  wire                    gram_c0_body_bad;
  wire                    gram_c1_tag_valid;
  wire [   NKR_GEN_W-1:0] gram_c1_tag_gen;
  wire [NKR_BUNDLE_W-1:0] gram_c1_tag_bundle;
  wire [  NKR_SNAP_W-1:0] gram_c1_tag_snap;
  wire [    NKR_BF_W-1:0] gram_c1_tag_flags;
  wire [ NKR_RESID_W-1:0] gram_c1_tag_resid;
  wire [   NKR_DOF_W-1:0] gram_c1_tag_dof;
  wire                    gram_c1_tag_accept;
  wire                    gram_c1_tag_drop;
  wire [  GRAM_ENT_W-1:0] gram_c1_tag_entry;
  wire                    gram_c1_body_valid;
  wire [  GRAM_ENT_W-1:0] gram_c1_body_entry;
  wire [ GRAM_BEAT_W-1:0] gram_c1_body_beat;
  wire [ GRAM_BODY_W-1:0] gram_c1_body_data;
  wire                    gram_c1_body_write;
  wire                    gram_c1_body_end;
  wire                    gram_c1_body_bad;

  nkr_gram_child #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_child0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .lnk_valid (lnk_c0_gram_valid),
      .lnk_data  (lnk_c0_gram_data),
      .lnk_last  (lnk_c0_gram_last),
      .gram_ready(gram_c0_ready),
      .tag_valid (gram_c0_tag_valid),
      .tag_gen   (gram_c0_tag_gen),
      .tag_bundle(gram_c0_tag_bundle),
      .tag_snap  (gram_c0_tag_snap),
      .tag_flags (gram_c0_tag_flags),
      .tag_resid (gram_c0_tag_resid),
      .tag_dof   (gram_c0_tag_dof),
      .tag_accept(gram_c0_tag_accept),
      .tag_drop  (gram_c0_tag_drop),
      .tag_entry (gram_c0_tag_entry),
      .body_valid(gram_c0_body_valid),
      .body_entry(gram_c0_body_entry),
      .body_beat (gram_c0_body_beat),
      .body_data (gram_c0_body_data),
      .body_end  (gram_c0_body_end),
      .body_bad  (gram_c0_body_bad)
  );

  nkr_gram_child #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_child1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .lnk_valid (lnk_c1_gram_valid),
      .lnk_data  (lnk_c1_gram_data),
      .lnk_last  (lnk_c1_gram_last),
      .gram_ready(gram_c1_ready),
      .tag_valid (gram_c1_tag_valid),
      .tag_gen   (gram_c1_tag_gen),
      .tag_bundle(gram_c1_tag_bundle),
      .tag_snap  (gram_c1_tag_snap),
      .tag_flags (gram_c1_tag_flags),
      .tag_resid (gram_c1_tag_resid),
      .tag_dof   (gram_c1_tag_dof),
      .tag_accept(gram_c1_tag_accept),
      .tag_drop  (gram_c1_tag_drop),
      .tag_entry (gram_c1_tag_entry),
      .body_valid(gram_c1_body_valid),
      .body_entry(gram_c1_body_entry),
      .body_beat (gram_c1_body_beat),
      .body_data (gram_c1_body_data),
      .body_end  (gram_c1_body_end),
      .body_bad  (gram_c1_body_bad)
  );

  // ==========================================================================
  // Merge
  // ==========================================================================
  wire                            gram_emit_busy;
  wire                            gram_emit_done;
  wire                            gram_emit_cut;
  wire [                     1:0] gram_emit_child_done;
  wire                            gram_emit_start;
  wire [          GRAM_ENT_W-1:0] gram_emit_entry;
  wire [            GRAM_SRC-1:0] gram_emit_include;
  wire                            gram_emit_local_done;
  wire [           NKR_GEN_W-1:0] gram_emit_gen;
  wire [        NKR_BUNDLE_W-1:0] gram_emit_bundle;
  wire [          NKR_SNAP_W-1:0] gram_emit_snap;
  wire [            NKR_BF_W-1:0] gram_emit_flags;
  wire [GRAM_SRC*NKR_RESID_W-1:0] gram_emit_resid;
  wire [  GRAM_SRC*NKR_DOF_W-1:0] gram_emit_dof;
  wire [           NKR_ERR_W-1:0] gram_merge_err;
  wire [           NKR_CNT_W-1:0] gram_merge_cnt;

  nkr_gram_merge #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_merge (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_child_en     (cfg_child_en),
      .cfg_child_timeout(cfg_child_timeout),
      .che_done_valid   (che_done_valid),
      .che_done_gen     (che_done_gen),
      .local_queued     (gram_q_valid),
      .read_idle        (gram_read_idle),
      .queue_push       (gram_q_push),
      .queue_deadline   (gram_q_deadline_in),
      .local_request    (gram_local_req),
      .local_gen        (gram_local_gen),
      .local_bundle     (gram_local_bundle),
      .local_snap       (gram_q_snap),
      .local_flags      (gram_q_flags),
      .local_resid      (gram_q_resid),
      .local_dof        (gram_q_dof),
      .local_deadline   (gram_q_deadline),
      .local_gnt        (gram_local_gnt),
      .local_entry      (gram_local_entry),
      .local_drop       (gram_local_drop),
      .drain_valid      (gram_drain_valid),
      .drain_entry      (gram_drain_entry),
      .drain_last       (gram_drain_last),
      .c0_tag_valid     (gram_c0_tag_valid),
      .c0_tag_gen       (gram_c0_tag_gen),
      .c0_tag_bundle    (gram_c0_tag_bundle),
      .c0_tag_snap      (gram_c0_tag_snap),
      .c0_tag_flags     (gram_c0_tag_flags),
      .c0_tag_resid     (gram_c0_tag_resid),
      .c0_tag_dof       (gram_c0_tag_dof),
      .c0_tag_accept    (gram_c0_tag_accept),
      .c0_tag_drop      (gram_c0_tag_drop),
      .c0_tag_entry     (gram_c0_tag_entry),
      .c0_body_valid    (gram_c0_body_valid),
      .c0_body_entry    (gram_c0_body_entry),
      .c0_body_write    (gram_c0_body_write),
      .c0_body_end      (gram_c0_body_end),
      .c0_body_bad      (gram_c0_body_bad),
      .c1_tag_valid     (gram_c1_tag_valid),
      .c1_tag_gen       (gram_c1_tag_gen),
      .c1_tag_bundle    (gram_c1_tag_bundle),
      .c1_tag_snap      (gram_c1_tag_snap),
      .c1_tag_flags     (gram_c1_tag_flags),
      .c1_tag_resid     (gram_c1_tag_resid),
      .c1_tag_dof       (gram_c1_tag_dof),
      .c1_tag_accept    (gram_c1_tag_accept),
      .c1_tag_drop      (gram_c1_tag_drop),
      .c1_tag_entry     (gram_c1_tag_entry),
      .c1_body_valid    (gram_c1_body_valid),
      .c1_body_entry    (gram_c1_body_entry),
      .c1_body_write    (gram_c1_body_write),
      .c1_body_end      (gram_c1_body_end),
      .c1_body_bad      (gram_c1_body_bad),
      .emit_busy        (gram_emit_busy),
      .emit_done        (gram_emit_done),
      .emit_cut         (gram_emit_cut),
      .emit_child_done  (gram_emit_child_done),
      .emit_start       (gram_emit_start),
      .emit_entry       (gram_emit_entry),
      .emit_include     (gram_emit_include),
      .emit_local_done  (gram_emit_local_done),
      .emit_gen         (gram_emit_gen),
      .emit_bundle      (gram_emit_bundle),
      .emit_snap        (gram_emit_snap),
      .emit_flags       (gram_emit_flags),
      .emit_resid       (gram_emit_resid),
      .emit_dof         (gram_emit_dof),
      .merge_err        (gram_merge_err),
      .merge_cnt        (gram_merge_cnt)
  );

  // ==========================================================================
  // Output
  // ==========================================================================
  wire                  gram_out_valid;
  wire                  gram_out_ready = gram_root_q ? inv_gram_ready : lnk_up_gram_ready;
  wire [NKR_TREE_W-1:0] gram_out_data;
  wire                  gram_out_last;

  nkr_gram_emit #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_emit (
      .clk            (clk),
      .rst_n          (rst_n),
      .drain_valid    (gram_drain_valid),
      .drain_entry    (gram_drain_entry),
      .drain_beat     (gram_drain_beat),
      .drain_data     (gram_drain_data),
      .drain_last     (gram_drain_last),
      .c0_wr_en       (gram_c0_body_write),
      .c0_wr_entry    (gram_c0_body_entry),
      .c0_wr_beat     (gram_c0_body_beat),
      .c0_wr_data     (gram_c0_body_data),
      .c1_wr_en       (gram_c1_body_write),
      .c1_wr_entry    (gram_c1_body_entry),
      .c1_wr_beat     (gram_c1_body_beat),
      .c1_wr_data     (gram_c1_body_data),
      .emit_start     (gram_emit_start),
      .emit_cut       (gram_emit_cut),
      .emit_child_done(gram_emit_child_done),
      .emit_entry     (gram_emit_entry),
      .emit_include   (gram_emit_include),
      .emit_local_done(gram_emit_local_done),
      .emit_gen       (gram_emit_gen),
      .emit_bundle    (gram_emit_bundle),
      .emit_snap      (gram_emit_snap),
      .emit_flags     (gram_emit_flags),
      .emit_resid     (gram_emit_resid),
      .emit_dof       (gram_emit_dof),
      .emit_busy      (gram_emit_busy),
      .emit_done      (gram_emit_done),
      .out_valid      (gram_out_valid),
      .out_ready      (gram_out_ready),
      .out_data       (gram_out_data),
      .out_last       (gram_out_last)
  );

  assign gram_inv_valid = gram_out_valid && gram_root_q;
  assign gram_inv_data  = gram_out_data;
  assign gram_inv_last  = gram_out_last;
  assign gram_up_valid  = gram_out_valid && !gram_root_q;
  assign gram_up_data   = gram_out_data;
  assign gram_up_last   = gram_out_last;

  // ==========================================================================
  // Errors and counters
  // ==========================================================================
  reg gram_overflow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_overflow_q <= 1'b0;
    end else begin
      gram_overflow_q <= che_done_valid && !gram_q_wr_ready;
    end
  end

  assign gram_err = gram_merge_err | ({{(NKR_ERR_W - 1) {1'b0}}, gram_overflow_q} << NKR_ERR_FIFO_OVF);
  assign gram_cnt = gram_merge_cnt;

endmodule
