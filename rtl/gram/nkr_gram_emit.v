// ============================================================================
// nkr_gram_emit.v  Merge buffer storage and Gram stream output
// ============================================================================

module nkr_gram_emit #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input                             clk,
    input                             rst_n,
    input                             drain_valid,
    input  [          GRAM_ENT_W-1:0] drain_entry,
    input  [         GRAM_BEAT_W-1:0] drain_beat,
    input  [         GRAM_BODY_W-1:0] drain_data,
    input                             drain_last,
    input                             c0_wr_en,
    input  [          GRAM_ENT_W-1:0] c0_wr_entry,
    input  [         GRAM_BEAT_W-1:0] c0_wr_beat,
    input  [         GRAM_BODY_W-1:0] c0_wr_data,
    input                             c1_wr_en,
    input  [          GRAM_ENT_W-1:0] c1_wr_entry,
    input  [         GRAM_BEAT_W-1:0] c1_wr_beat,
    input  [         GRAM_BODY_W-1:0] c1_wr_data,
    input                             emit_start,
    input                             emit_cut,
    input  [                     1:0] emit_child_done,
    input  [          GRAM_ENT_W-1:0] emit_entry,
    input  [            GRAM_SRC-1:0] emit_include,
    input                             emit_local_done,
    input  [           NKR_GEN_W-1:0] emit_gen,
    input  [        NKR_BUNDLE_W-1:0] emit_bundle,
    input  [          NKR_SNAP_W-1:0] emit_snap,
    input  [            NKR_BF_W-1:0] emit_flags,
    input  [GRAM_SRC*NKR_RESID_W-1:0] emit_resid,
    input  [  GRAM_SRC*NKR_DOF_W-1:0] emit_dof,
    output                            emit_busy,
    output                            emit_done,
    output                            out_valid,
    input                             out_ready,
    output [          NKR_TREE_W-1:0] out_data,
    output                            out_last
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam GRAM_ENT_W = 2;
  localparam GRAM_ENTRIES = 4;
  localparam GRAM_SRC = 3;
  localparam GRAM_BODY_W = NKR_GB_PER_BEAT * NKR_GRAM_W;
  localparam GRAM_BEAT_W = (NKR_GB_BEATS > 1) ? $clog2(NKR_GB_BEATS) : 1;
  localparam GRAM_RAM_AW = GRAM_ENT_W + GRAM_BEAT_W;
  localparam GRAM_RAM_DEPTH = 1 << GRAM_RAM_AW;
  localparam GRAM_OUT_W = NKR_TREE_W + 1;
  localparam GRAM_OUT_DEPTH = 4;
  localparam GRAM_OUT_AW = 2;

  localparam integer GRAM_BEAT_LAST_I = NKR_GB_BEATS - 1;
  localparam [GRAM_BEAT_W-1:0] GRAM_BEAT_LAST = GRAM_BEAT_LAST_I[GRAM_BEAT_W-1:0];
  localparam [GRAM_BEAT_W-1:0] GRAM_BEAT_ONE = 1;
  localparam integer GRAM_HOLD_I = NKR_GB_BEATS - 2;
  localparam [GRAM_BEAT_W-1:0] GRAM_HOLD = GRAM_HOLD_I[GRAM_BEAT_W-1:0];
  localparam [GRAM_BEAT_W:0] GRAM_FILL_ONE = 1;
  localparam [GRAM_OUT_AW:0] GRAM_OUT_FULL = GRAM_OUT_DEPTH;

  // ==========================================================================
  // Storage, one RAM per source
  // ==========================================================================
  wire                   gram_rd_en;
  wire [GRAM_RAM_AW-1:0] gram_rd_addr;
  wire [GRAM_BODY_W-1:0] gram_local_q;
  wire [GRAM_BODY_W-1:0] gram_c0_q;
  wire [GRAM_BODY_W-1:0] gram_c1_q;

  nkr_ram_1r1w #(
      .WIDTH (GRAM_BODY_W),
      .DEPTH (GRAM_RAM_DEPTH),
      .ADDR_W(GRAM_RAM_AW)
  ) u_local (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (drain_valid),
      .wr_addr({drain_entry, drain_beat}),
      .wr_data(drain_data),
      .rd_en  (gram_rd_en),
      .rd_addr(gram_rd_addr),
      .rd_data(gram_local_q)
  );

  nkr_ram_1r1w #(
      .WIDTH (GRAM_BODY_W),
      .DEPTH (GRAM_RAM_DEPTH),
      .ADDR_W(GRAM_RAM_AW)
  ) u_child0 (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (c0_wr_en),
      .wr_addr({c0_wr_entry, c0_wr_beat}),
      .wr_data(c0_wr_data),
      .rd_en  (gram_rd_en),
      .rd_addr(gram_rd_addr),
      .rd_data(gram_c0_q)
  );

  nkr_ram_1r1w #(
      .WIDTH (GRAM_BODY_W),
      .DEPTH (GRAM_RAM_DEPTH),
      .ADDR_W(GRAM_RAM_AW)
  ) u_child1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (c1_wr_en),
      .wr_addr({c1_wr_entry, c1_wr_beat}),
      .wr_data(c1_wr_data),
      .rd_en  (gram_rd_en),
      .rd_addr(gram_rd_addr),
      .rd_data(gram_c1_q)
  );

  // ==========================================================================
  // Child fill
  // ==========================================================================
  // Beats written for each entry by each child, so that a child frame can
  // be streamed out behind its writes. An entry's counts clear when its
  // frame has been issued.
  reg [GRAM_BEAT_W:0] gram_c0_fill_q[0:GRAM_ENTRIES-1];
  reg [GRAM_BEAT_W:0] gram_c1_fill_q[0:GRAM_ENTRIES-1];
  wire gram_issue_end;
  reg [GRAM_ENT_W-1:0] gram_entry_q;
  integer f;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (f = 0; f < GRAM_ENTRIES; f = f + 1) begin
        gram_c0_fill_q[f] <= {(GRAM_BEAT_W + 1) {1'b0}};
        gram_c1_fill_q[f] <= {(GRAM_BEAT_W + 1) {1'b0}};
      end
    end else begin
      for (f = 0; f < GRAM_ENTRIES; f = f + 1) begin
        if (gram_issue_end && gram_entry_q == f[GRAM_ENT_W-1:0]) begin
          gram_c0_fill_q[f] <= {(GRAM_BEAT_W + 1) {1'b0}};
          gram_c1_fill_q[f] <= {(GRAM_BEAT_W + 1) {1'b0}};
        end else begin
          if (c0_wr_en && c0_wr_entry == f[GRAM_ENT_W-1:0]) begin
            gram_c0_fill_q[f] <= {1'b0, c0_wr_beat} + GRAM_FILL_ONE;
          end
          if (c1_wr_en && c1_wr_entry == f[GRAM_ENT_W-1:0]) begin
            gram_c1_fill_q[f] <= {1'b0, c1_wr_beat} + GRAM_FILL_ONE;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Beat issue
  // ==========================================================================
  // The tag beat, then one body beat a cycle while the output FIFO has room
  // for it and the beat in flight. A local sum that is still draining is
  // read only behind its drain, and a streamed child only behind its
  // writes. The last two body beats wait until every included child's frame
  // has ended good, so that a cut always leaves a short frame.
  reg gram_busy_q;
  reg gram_tag_q;
  reg [GRAM_BEAT_W-1:0] gram_beat_q;
  reg [GRAM_SRC-1:0] gram_include_q;
  reg gram_local_done_q;
  reg [NKR_GEN_W-1:0] gram_gen_q;
  reg [NKR_BUNDLE_W-1:0] gram_bundle_q;
  reg [NKR_SNAP_W-1:0] gram_snap_q;
  reg [NKR_BF_W-1:0] gram_flags_q;
  reg [GRAM_SRC*NKR_RESID_W-1:0] gram_resid_q;
  reg [GRAM_SRC*NKR_DOF_W-1:0] gram_dof_q;
  reg gram_v_s1;
  reg gram_tag_s1;
  reg gram_last_s1;
  reg [GRAM_SRC-1:0] gram_include_s1;
  reg gram_v_s2;
  reg gram_tag_s2;
  reg gram_last_s2;
  wire [GRAM_OUT_AW:0] gram_out_count;

  // Beats are issued against the FIFO count, so the write is never refused
  wire unused_out_wr_ready;

  wire gram_room = {1'b0, gram_out_count} + {{(GRAM_OUT_AW + 1) {1'b0}}, gram_v_s1} +
      {{(GRAM_OUT_AW + 1) {1'b0}}, gram_v_s2} < {1'b0, GRAM_OUT_FULL};
  wire gram_local_ready = !gram_include_q[0] || gram_local_done_q ||
      (drain_valid && drain_entry == gram_entry_q && gram_beat_q < drain_beat);
  wire gram_near_end = gram_beat_q >= GRAM_HOLD;
  wire gram_c0_ready = !gram_include_q[1] ||
      (gram_near_end ? emit_child_done[0] : gram_c0_fill_q[gram_entry_q] > {1'b0, gram_beat_q});
  wire gram_c1_ready = !gram_include_q[2] ||
      (gram_near_end ? emit_child_done[1] : gram_c1_fill_q[gram_entry_q] > {1'b0, gram_beat_q});
  wire gram_issue_tag = gram_busy_q && gram_tag_q && gram_room;
  wire gram_issue_cut = gram_busy_q && !gram_tag_q && gram_room && emit_cut;
  wire gram_issue_body = gram_busy_q && !gram_tag_q && gram_room && !emit_cut &&
      gram_local_ready && gram_c0_ready && gram_c1_ready;
  wire gram_issue_last = gram_issue_body && gram_beat_q == GRAM_BEAT_LAST;

  assign gram_issue_end = gram_issue_last || gram_issue_cut;

  assign gram_rd_en = gram_issue_body;
  assign gram_rd_addr = {gram_entry_q, gram_beat_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_busy_q       <= 1'b0;
      gram_tag_q        <= 1'b0;
      gram_beat_q       <= {GRAM_BEAT_W{1'b0}};
      gram_entry_q      <= {GRAM_ENT_W{1'b0}};
      gram_include_q    <= {GRAM_SRC{1'b0}};
      gram_local_done_q <= 1'b0;
      gram_gen_q        <= {NKR_GEN_W{1'b0}};
      gram_bundle_q     <= {NKR_BUNDLE_W{1'b0}};
      gram_snap_q       <= {NKR_SNAP_W{1'b0}};
      gram_flags_q      <= {NKR_BF_W{1'b0}};
      gram_resid_q      <= {(GRAM_SRC * NKR_RESID_W) {1'b0}};
      gram_dof_q        <= {(GRAM_SRC * NKR_DOF_W) {1'b0}};
      gram_v_s1         <= 1'b0;
      gram_tag_s1       <= 1'b0;
      gram_last_s1      <= 1'b0;
      gram_include_s1   <= {GRAM_SRC{1'b0}};
      gram_v_s2         <= 1'b0;
      gram_tag_s2       <= 1'b0;
      gram_last_s2      <= 1'b0;
    end else begin
      if (emit_start) begin
        gram_busy_q <= 1'b1;
        gram_tag_q <= 1'b1;
        gram_beat_q <= {GRAM_BEAT_W{1'b0}};
        gram_entry_q <= emit_entry;
        gram_include_q <= emit_include;
        gram_local_done_q <= emit_local_done ||
            (drain_valid && drain_last && drain_entry == emit_entry);
        gram_gen_q <= emit_gen;
        gram_bundle_q <= emit_bundle;
        gram_snap_q <= emit_snap;
        gram_flags_q <= emit_flags;
        gram_resid_q <= emit_resid;
        gram_dof_q <= emit_dof;
      end else begin
        if (gram_issue_tag) begin
          gram_tag_q <= 1'b0;
        end
        if (gram_issue_body) begin
          gram_beat_q <= gram_beat_q + GRAM_BEAT_ONE;
        end
        if (gram_issue_end) begin
          gram_busy_q <= 1'b0;
        end
        if (drain_valid && drain_last && drain_entry == gram_entry_q) begin
          gram_local_done_q <= 1'b1;
        end
      end

      gram_v_s1    <= gram_issue_tag || gram_issue_body || gram_issue_cut;
      gram_tag_s1  <= gram_issue_tag;
      gram_last_s1 <= gram_issue_end;
      if (gram_issue_tag || gram_issue_body || gram_issue_cut) begin
        gram_include_s1 <= gram_issue_cut ? {GRAM_SRC{1'b0}} : gram_include_q;
      end
      gram_v_s2    <= gram_v_s1;
      gram_tag_s2  <= gram_tag_s1;
      gram_last_s2 <= gram_last_s1;
    end
  end

  // ==========================================================================
  // Beat assembly
  // ==========================================================================
  // The read words of the included sources are registered, then added
  // modulo 2^44, three operands in one carry-save and one carry-propagate
  // add.
  reg  [GRAM_BODY_W-1:0] gram_local_s2;
  reg  [GRAM_BODY_W-1:0] gram_c0_s2;
  reg  [GRAM_BODY_W-1:0] gram_c1_s2;
  wire [GRAM_BODY_W-1:0] gram_body_sum;

  always @(posedge clk) begin
    if (gram_v_s1) begin
      gram_local_s2 <= gram_include_s1[0] ? gram_local_q : {GRAM_BODY_W{1'b0}};
      gram_c0_s2    <= gram_include_s1[1] ? gram_c0_q : {GRAM_BODY_W{1'b0}};
      gram_c1_s2    <= gram_include_s1[2] ? gram_c1_q : {GRAM_BODY_W{1'b0}};
    end
  end

  genvar k;
  generate
    for (k = 0; k < NKR_GB_PER_BEAT; k = k + 1) begin : g_scalar
      assign gram_body_sum[k*NKR_GRAM_W+:NKR_GRAM_W] = gram_local_s2[k*NKR_GRAM_W+:NKR_GRAM_W] +
          gram_c0_s2[k*NKR_GRAM_W+:NKR_GRAM_W] + gram_c1_s2[k*NKR_GRAM_W+:NKR_GRAM_W];
    end
  endgenerate

  wire [NKR_RESID_W-1:0] gram_resid_sum = gram_resid_q[0+:NKR_RESID_W] +
      gram_resid_q[NKR_RESID_W+:NKR_RESID_W] + gram_resid_q[2*NKR_RESID_W+:NKR_RESID_W];
  wire [NKR_DOF_W-1:0] gram_dof_sum = gram_dof_q[0+:NKR_DOF_W] + gram_dof_q[NKR_DOF_W+:NKR_DOF_W] +
      gram_dof_q[2*NKR_DOF_W+:NKR_DOF_W];

  reg [NKR_TREE_W-1:0] gram_beat;

  always @(*) begin
    gram_beat = {NKR_TREE_W{1'b0}};
    if (gram_tag_s2) begin
      gram_beat[NKR_BT_GEN_LSB+:NKR_GEN_W]       = gram_gen_q;
      gram_beat[NKR_BT_BUNDLE_LSB+:NKR_BUNDLE_W] = gram_bundle_q;
      gram_beat[NKR_BT_SNAP_LSB+:NKR_SNAP_W]     = gram_snap_q;
      gram_beat[NKR_BT_FLAGS_LSB+:NKR_BF_W]      = gram_flags_q;
      gram_beat[NKR_BT_RESID_LSB+:NKR_RESID_W]   = gram_resid_sum;
      gram_beat[NKR_BT_DOF_LSB+:NKR_DOF_W]       = gram_dof_sum;
    end else begin
      gram_beat[GRAM_BODY_W-1:0] = gram_body_sum;
    end
  end

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  wire [GRAM_OUT_W-1:0] gram_out_word;

  nkr_fifo #(
      .WIDTH (GRAM_OUT_W),
      .DEPTH (GRAM_OUT_DEPTH),
      .ADDR_W(GRAM_OUT_AW)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(gram_v_s2),
      .wr_ready(unused_out_wr_ready),
      .wr_data ({gram_last_s2, gram_beat}),
      .rd_valid(out_valid),
      .rd_ready(out_ready),
      .rd_data (gram_out_word),
      .count   (gram_out_count)
  );

  assign out_data  = gram_out_word[NKR_TREE_W-1:0];
  assign out_last  = gram_out_word[NKR_TREE_W];
  assign emit_busy = gram_busy_q;
  assign emit_done = gram_issue_end;

endmodule
