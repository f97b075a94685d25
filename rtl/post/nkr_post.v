// ============================================================================
// nkr_post.v  Tree merge, bias removal and uplink output
// ============================================================================

module nkr_post #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,

    // Configuration
    input        cfg_root,
    input        cfg_parent_en,
    input [ 1:0] cfg_child_en,
    input [15:0] cfg_merge_timeout,

    // Detection results from mac, one a data RE
    input                  mac_re_valid,
    input [    PART_W-1:0] mac_re_part,
    input [ NKR_TAG_W-1:0] mac_re_tag,
    input [NKR_FLAG_W-1:0] mac_re_flags,
    /* verilator lint_off UNUSEDSIGNAL */
    // Weight shifts, DL normalization, bundle flags and the cover fields of the
    // snapshot are not needed after detection
    input [NKR_META_W-1:0] mac_re_meta,
    input [NKR_SNAP_W-1:0] mac_re_snap,
    /* verilator lint_on UNUSEDSIGNAL */

    // Children's detector streams
    input                   lnk_c0_det_valid,
    output                  post_c0_det_ready,
    input  [NKR_TREE_W-1:0] lnk_c0_det_data,
    input                   lnk_c0_det_last,
    input                   lnk_c1_det_valid,
    output                  post_c1_det_ready,
    input  [NKR_TREE_W-1:0] lnk_c1_det_data,
    input                   lnk_c1_det_last,

    // Detector stream to the parent
    output                  post_up_valid,
    input                   lnk_up_det_ready,
    output [NKR_TREE_W-1:0] post_up_data,
    output                  post_up_last,

    // Uplink output, root
    output                         ul_out_tvalid,
    input                          ul_out_tready,
    output [       NKR_BEAT_W-1:0] ul_out_tdata,
    output [NKR_UL_OUT_USER_W-1:0] ul_out_tuser,
    output                         ul_out_tlast,

    output [NKR_ERR_W-1:0] post_err,
    output [NKR_CNT_W-1:0] post_cnt
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // The role is registered, so that it reaches no output in the same cycle
  reg post_root_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_root_q <= 1'b0;
    end else begin
      post_root_q <= cfg_root;
    end
  end

  // --------------------------------------------------------------------------
  // Widths and record layouts
  // --------------------------------------------------------------------------
  localparam PART_W = NKR_PART_CW * NKR_LAYERS;
  localparam SIDE_W = NKR_K_W + 2 * NKR_PRB_W + (NKR_SCALE_W + NKR_UF16_W) * NKR_LAYERS +
      NKR_UF16_W;
  localparam STAMP_W = 16;
  localparam REF_W = 5;
  localparam CREC_W = PART_W + NKR_TAG_W + NKR_FLAG_W;
  localparam LREC_W = CREC_W + REF_W + STAMP_W;
  localparam ROOT_W = NKR_BEAT_W + NKR_UL_OUT_USER_W + 1;
  localparam OUT_W = (ROOT_W > CREC_W) ? ROOT_W : CREC_W;

  localparam ALIGN_DEPTH = 256;
  localparam ALIGN_ADDR_W = 8;
  localparam CHILD_DEPTH = 16;
  localparam CHILD_ADDR_W = 4;
  localparam OUT_DEPTH = 64;
  localparam OUT_ADDR_W = 6;

  // A bundle spans at least 12 REs, so the 256 REs of the alignment buffer
  // and the merge stages hold at most 23 bundles. The remaining entries cover
  // the extra runs at symbol and PRB range edges.
  localparam SIDE_DEPTH = 32;
  localparam [REF_W-1:0] SIDE_ONE = 1;
  localparam integer SIDE_FORCE_I = SIDE_DEPTH - 4;
  localparam [REF_W-1:0] SIDE_FORCE = SIDE_FORCE_I[REF_W-1:0];

  // The merge treats the head as timed out this close to a full buffer, so
  // the buffer drains as fast as mac fills it.
  localparam [ALIGN_ADDR_W:0] ALIGN_FORCE = ALIGN_DEPTH - 8;

  // REs counted by UL_RE_FLAG
  localparam [NKR_FLAG_W-1:0] COUNT_FLAGS = (16'd1 << NKR_FL_NO_WEIGHTS) |
      (16'd1 << NKR_FL_INVALID) | (16'd1 << NKR_FL_GEN_MISM) | (16'd1 << NKR_FL_FRAMING) |
      (16'd1 << NKR_FL_MERGE_TO) | (16'd1 << NKR_FL_RANGE);

  // --------------------------------------------------------------------------
  // Cycle count for the merge timeout
  // --------------------------------------------------------------------------
  reg [STAMP_W-1:0] post_now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_now_q <= {STAMP_W{1'b0}};
    end else begin
      post_now_q <= post_now_q + {{(STAMP_W - 1) {1'b0}}, 1'b1};
    end
  end

  // --------------------------------------------------------------------------
  // Input stage
  // --------------------------------------------------------------------------
  wire [SIDE_W-1:0] in_side;
  wire [NKR_SCALE_W*NKR_LAYERS-1:0] in_bias;
  wire [NKR_UF16_W*NKR_LAYERS-1:0] in_sinr;

  genvar layer;
  generate
    for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_meta
      assign in_bias[NKR_SCALE_W*layer+:NKR_SCALE_W] =
          mac_re_meta[NKR_MT_LAYER_W*layer+NKR_MT_BIAS_LSB+:NKR_SCALE_W];
      assign in_sinr[NKR_UF16_W*layer+:NKR_UF16_W] =
          mac_re_meta[NKR_MT_LAYER_W*layer+NKR_MT_SINR_LSB+:NKR_UF16_W];
    end
  endgenerate

  assign in_side = {
    mac_re_meta[NKR_MT_NOISE_LSB+:NKR_UF16_W],
    in_sinr,
    in_bias,
    mac_re_snap[NKR_SNAP_COUNT_LSB+:NKR_PRB_W],
    mac_re_snap[NKR_SNAP_FIRST_LSB+:NKR_PRB_W],
    mac_re_snap[NKR_SNAP_K_LSB+:NKR_K_W]
  };

  reg               in_valid_q;
  reg [ CREC_W-1:0] in_rec_q;
  reg [STAMP_W-1:0] in_stamp_q;
  reg [ SIDE_W-1:0] in_side_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= mac_re_valid;
    end
  end

  always @(posedge clk) begin
    if (mac_re_valid) begin
      in_rec_q   <= {mac_re_flags, mac_re_tag, mac_re_part};
      in_stamp_q <= post_now_q;
      in_side_q  <= in_side;
    end
  end

  // --------------------------------------------------------------------------
  // Side table
  // --------------------------------------------------------------------------
  // Every run of REs with equal side fields gets one entry, and the
  // alignment buffer keeps only its index. Entries are freed in order as the
  // merge reads them, from the oldest one still referenced.
  wire              mrg_ref_valid;
  wire [ REF_W-1:0] mrg_ref;

  reg               side_last_valid_q;
  reg  [SIDE_W-1:0] side_last_q;
  reg  [ REF_W-1:0] side_last_ref_q;
  reg  [ REF_W-1:0] side_next_q;

  wire              align_wr_ready;
  wire              side_new = !side_last_valid_q || in_side_q != side_last_q;
  wire              side_room = side_next_q != mrg_ref;
  wire              side_ok = !side_new || side_room;
  wire              side_write = in_valid_q && side_new && side_room && align_wr_ready;
  wire [ REF_W-1:0] side_used = side_next_q - mrg_ref;
  wire [ REF_W-1:0] in_ref = side_new ? side_next_q : side_last_ref_q;

  // The merge treats its head as late once the table runs low
  wire              side_full = !side_room || side_used >= SIDE_FORCE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_last_valid_q <= 1'b0;
      side_last_ref_q   <= {REF_W{1'b0}};
      side_next_q       <= SIDE_ONE;
    end else if (side_write) begin
      side_last_valid_q <= 1'b1;
      side_last_ref_q   <= side_next_q;
      side_next_q       <= side_next_q + SIDE_ONE;
    end
  end

  always @(posedge clk) begin
    if (side_write) begin
      side_last_q <= in_side_q;
    end
  end

  wire [SIDE_W-1:0] mrg_side;

  nkr_ram_1r1w #(
      .WIDTH (SIDE_W),
      .DEPTH (SIDE_DEPTH),
      .ADDR_W(REF_W)
  ) u_side (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (side_write),
      .wr_addr(side_next_q),
      .wr_data(in_side_q),
      .rd_en  (mrg_ref_valid),
      .rd_addr(mrg_ref),
      .rd_data(mrg_side)
  );

  // --------------------------------------------------------------------------
  // Alignment buffer
  // --------------------------------------------------------------------------
  wire                  align_rd_valid;
  wire                  align_rd_ready;
  wire [    LREC_W-1:0] align_rd_data;
  wire [ALIGN_ADDR_W:0] align_count;

  nkr_fifo_ram #(
      .WIDTH (LREC_W),
      .DEPTH (ALIGN_DEPTH),
      .ADDR_W(ALIGN_ADDR_W)
  ) u_align (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(in_valid_q && side_ok),
      .wr_ready(align_wr_ready),
      .wr_data ({in_stamp_q, in_ref, in_rec_q}),
      .rd_valid(align_rd_valid),
      .rd_ready(align_rd_ready),
      .rd_data (align_rd_data),
      .count   (align_count)
  );

  wire              align_drop = in_valid_q && !(align_wr_ready && side_ok);

  // The merge pops a two-entry register FIFO, and the alignment RAM refills
  // it from registered state. This keeps the merge decision off the read
  // enables of the RAM macros.
  wire              loc_valid;
  wire              loc_ready;
  wire [LREC_W-1:0] loc_data;
  wire [       1:0] loc_count;

  nkr_fifo #(
      .WIDTH (LREC_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_align_head (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(align_rd_valid),
      .wr_ready(align_rd_ready),
      .wr_data (align_rd_data),
      .rd_valid(loc_valid),
      .rd_ready(loc_ready),
      .rd_data (loc_data),
      .count   (loc_count)
  );

  wire [ALIGN_ADDR_W:0] align_level = align_count + {{(ALIGN_ADDR_W - 1) {1'b0}}, loc_count};

  // --------------------------------------------------------------------------
  // Children
  // --------------------------------------------------------------------------
  wire                  c0_rec_valid;
  wire                  c0_rec_ready;
  wire [    CREC_W-1:0] c0_rec_data;
  wire                  c1_rec_valid;
  wire                  c1_rec_ready;
  wire [    CREC_W-1:0] c1_rec_data;

  nkr_post_unpack #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_unpack0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .lnk_det_valid  (lnk_c0_det_valid),
      .post_det_ready (post_c0_det_ready),
      .lnk_det_data   (lnk_c0_det_data),
      .lnk_det_last   (lnk_c0_det_last),
      .post_crec_valid(c0_rec_valid),
      .post_crec_ready(c0_rec_ready),
      .post_crec_data (c0_rec_data)
  );

  nkr_post_unpack #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_unpack1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .lnk_det_valid  (lnk_c1_det_valid),
      .post_det_ready (post_c1_det_ready),
      .lnk_det_data   (lnk_c1_det_data),
      .lnk_det_last   (lnk_c1_det_last),
      .post_crec_valid(c1_rec_valid),
      .post_crec_ready(c1_rec_ready),
      .post_crec_data (c1_rec_data)
  );

  wire                  c0_head_valid;
  wire                  c0_head_ready;
  wire [    CREC_W-1:0] c0_head_data;
  wire                  c1_head_valid;
  wire                  c1_head_ready;
  wire [    CREC_W-1:0] c1_head_data;

  wire [CHILD_ADDR_W:0] c0_count;
  wire [CHILD_ADDR_W:0] c1_count;

  nkr_fifo_ram #(
      .WIDTH (CREC_W),
      .DEPTH (CHILD_DEPTH),
      .ADDR_W(CHILD_ADDR_W)
  ) u_child0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(c0_rec_valid),
      .wr_ready(c0_rec_ready),
      .wr_data (c0_rec_data),
      .rd_valid(c0_head_valid),
      .rd_ready(c0_head_ready),
      .rd_data (c0_head_data),
      .count   (c0_count)
  );

  nkr_fifo_ram #(
      .WIDTH (CREC_W),
      .DEPTH (CHILD_DEPTH),
      .ADDR_W(CHILD_ADDR_W)
  ) u_child1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(c1_rec_valid),
      .wr_ready(c1_rec_ready),
      .wr_data (c1_rec_data),
      .rd_valid(c1_head_valid),
      .rd_ready(c1_head_ready),
      .rd_data (c1_head_data),
      .count   (c1_count)
  );

  // --------------------------------------------------------------------------
  // Merge
  // --------------------------------------------------------------------------
  wire                  mrg_valid;
  wire [    PART_W-1:0] mrg_part;
  wire [ NKR_TAG_W-1:0] mrg_tag;
  wire [NKR_FLAG_W-1:0] mrg_flags;
  wire                  mrg_stale_err;
  wire                  mrg_stale_both;
  wire                  mrg_merge_to_err;

  nkr_post_merge #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS),
      .REF_W       (REF_W)
  ) u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_child_en      (cfg_child_en),
      .cfg_merge_timeout (cfg_merge_timeout),
      .post_now          (post_now_q),
      .post_loc_valid    (loc_valid),
      .post_loc_ready    (loc_ready),
      .post_loc_data     (loc_data),
      .post_loc_full     (align_level >= ALIGN_FORCE || side_full),
      .post_c0_queued    (c0_count != {(CHILD_ADDR_W + 1) {1'b0}}),
      .post_c0_valid     (c0_head_valid),
      .post_c0_ready     (c0_head_ready),
      .post_c0_data      (c0_head_data),
      .post_c1_queued    (c1_count != {(CHILD_ADDR_W + 1) {1'b0}}),
      .post_c1_valid     (c1_head_valid),
      .post_c1_ready     (c1_head_ready),
      .post_c1_data      (c1_head_data),
      .post_mrg_valid    (mrg_valid),
      .post_mrg_part     (mrg_part),
      .post_mrg_tag      (mrg_tag),
      .post_mrg_flags    (mrg_flags),
      .post_mrg_ref_valid(mrg_ref_valid),
      .post_mrg_ref      (mrg_ref),
      .post_stale_err    (mrg_stale_err),
      .post_stale_both   (mrg_stale_both),
      .post_merge_to_err (mrg_merge_to_err)
  );

  // --------------------------------------------------------------------------
  // Root: bias removal and block exponent
  // --------------------------------------------------------------------------
  wire                         scl_valid;
  wire [       NKR_BEAT_W-1:0] scl_data;
  wire [NKR_UL_OUT_USER_W-1:0] scl_user;
  wire                         scl_last;

  nkr_post_scale #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_scale (
      .clk           (clk),
      .rst_n         (rst_n),
      .post_mrg_valid(mrg_valid && post_root_q),
      .post_mrg_part (mrg_part),
      .post_mrg_tag  (mrg_tag),
      .post_mrg_flags(mrg_flags),
      .post_mrg_side (mrg_side),
      .post_out_valid(scl_valid),
      .post_out_data (scl_data),
      .post_out_user (scl_user),
      .post_out_last (scl_last)
  );

  // --------------------------------------------------------------------------
  // Output buffer
  // --------------------------------------------------------------------------
  wire                pack_room;

  // The root keeps AXI-S beats {last, user, data}, a chip off the root the
  // merged record {flags, tag, partials}. The role must change only while
  // the uplink is idle.
  wire                up_push = mrg_valid && !post_root_q && cfg_parent_en;
  wire                out_push = post_root_q ? scl_valid : up_push;
  wire [   OUT_W-1:0] out_root_rec = {{(OUT_W - ROOT_W) {1'b0}}, scl_last, scl_user, scl_data};
  wire [   OUT_W-1:0] out_up_rec = {{(OUT_W - CREC_W) {1'b0}}, mrg_flags, mrg_tag, mrg_part};

  wire                out_wr_ready;
  wire                out_rd_valid;
  wire                out_rd_ready;
  wire [   OUT_W-1:0] out_rd_data;

  wire [OUT_ADDR_W:0] out_count;

  nkr_fifo_ram #(
      .WIDTH (OUT_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(out_push && (post_root_q || pack_room)),
      .wr_ready(out_wr_ready),
      .wr_data (post_root_q ? out_root_rec : out_up_rec),
      .rd_valid(out_rd_valid),
      .rd_ready(out_rd_ready),
      .rd_data (out_rd_data),
      .count   (out_count)
  );

  wire out_drop = out_push && !(out_wr_ready && (post_root_q || pack_room));

  // --------------------------------------------------------------------------
  // Parent stream
  // --------------------------------------------------------------------------
  wire pack_pop;

  nkr_post_pack #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_pack (
      .clk                 (clk),
      .rst_n               (rst_n),
      .post_pack_room      (pack_room),
      .post_pack_add       (up_push && out_wr_ready && pack_room),
      .post_pack_level     (out_count),
      .post_pack_word      ({mrg_flags, mrg_tag}),
      .post_pack_head_valid(out_rd_valid && !post_root_q),
      .post_pack_head_part (out_rd_data[PART_W-1:0]),
      .post_pack_pop       (pack_pop),
      .post_up_valid       (post_up_valid),
      .lnk_up_det_ready    (lnk_up_det_ready),
      .post_up_data        (post_up_data),
      .post_up_last        (post_up_last)
  );

  // --------------------------------------------------------------------------
  // Uplink output
  // --------------------------------------------------------------------------
  assign ul_out_tvalid = post_root_q && out_rd_valid;
  assign ul_out_tdata  = out_rd_data[NKR_BEAT_W-1:0];
  assign ul_out_tuser  = out_rd_data[NKR_BEAT_W+:NKR_UL_OUT_USER_W];
  // TLAST comes from RAM data that has no reset, so it is held low with
  // TVALID to keep the output known from reset on
  assign ul_out_tlast  = ul_out_tvalid && out_rd_data[NKR_BEAT_W+NKR_UL_OUT_USER_W];
  assign out_rd_ready  = post_root_q ? ul_out_tready : pack_pop;

  // --------------------------------------------------------------------------
  // Errors and counters
  // --------------------------------------------------------------------------
  // Both buffers can drop in one cycle; the second drop is counted a cycle
  // later from a small backlog.
  wire [NKR_FLAG_W-1:0] out_root_flags = out_rd_data[NKR_BEAT_W+NKR_UOUT_FLAG_LSB+:NKR_FLAG_W];
  wire [NKR_FLAG_W-1:0] out_up_flags = out_rd_data[PART_W+NKR_TAG_W+:NKR_FLAG_W];
  wire out_leave = post_root_q ? (out_rd_valid && ul_out_tready) : pack_pop;
  wire out_flagged = |((post_root_q ? out_root_flags : out_up_flags) & COUNT_FLAGS);

  reg [2:0] post_drop_backlog_q;
  reg [NKR_ERR_W-1:0] post_err_q;
  reg [NKR_CNT_W-1:0] post_cnt_q;

  wire [3:0] post_drops = {3'd0, align_drop} + {3'd0, out_drop} + {1'b0, post_drop_backlog_q};
  wire post_drop_count = post_drops != 4'd0;
  wire [3:0] post_drops_left = post_drops - 4'd1;

  // Both children can drop a stale entry in one cycle, and the counter
  // takes one a cycle. The backlog covers both child queues full of stale
  // entries.
  localparam [5:0] STALE_BACKLOG_MAX = 6'd63;

  reg [5:0] post_stale_backlog_q;

  wire post_stale_count = mrg_stale_err || post_stale_backlog_q != 6'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_drop_backlog_q  <= 3'd0;
      post_stale_backlog_q <= 6'd0;
      post_err_q           <= {NKR_ERR_W{1'b0}};
      post_cnt_q           <= {NKR_CNT_W{1'b0}};
    end else begin
      post_drop_backlog_q <= !post_drop_count ? 3'd0 :
          post_drops_left[3] ? 3'd7 : post_drops_left[2:0];
      if (mrg_stale_both && post_stale_backlog_q != STALE_BACKLOG_MAX) begin
        post_stale_backlog_q <= post_stale_backlog_q + 6'd1;
      end else if (!mrg_stale_err && post_stale_backlog_q != 6'd0) begin
        post_stale_backlog_q <= post_stale_backlog_q - 6'd1;
      end
      post_err_q <= {NKR_ERR_W{1'b0}};
      post_err_q[NKR_ERR_STALE] <= mrg_stale_err;
      post_err_q[NKR_ERR_MERGE_TO] <= mrg_merge_to_err;
      post_err_q[NKR_ERR_UL_OVF] <= align_drop || out_drop;
      post_cnt_q <= {NKR_CNT_W{1'b0}};
      post_cnt_q[NKR_CNT_UL_OVF] <= post_drop_count;
      post_cnt_q[NKR_CNT_STALE] <= post_stale_count;
      post_cnt_q[NKR_CNT_UL_RE_OUT] <= out_leave;
      post_cnt_q[NKR_CNT_UL_RE_FLAG] <= out_leave && out_flagged;
    end
  end

  assign post_err = post_err_q;
  assign post_cnt = post_cnt_q;

endmodule
