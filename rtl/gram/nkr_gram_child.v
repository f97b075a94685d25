// ============================================================================
// nkr_gram_child.v  Intake of one child's Gram beat stream
// ============================================================================

module nkr_gram_child #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input                     clk,
    input                     rst_n,
    input                     lnk_valid,
    input  [  NKR_TREE_W-1:0] lnk_data,
    input                     lnk_last,
    output                    gram_ready,
    output                    tag_valid,
    output [   NKR_GEN_W-1:0] tag_gen,
    output [NKR_BUNDLE_W-1:0] tag_bundle,
    output [  NKR_SNAP_W-1:0] tag_snap,
    output [    NKR_BF_W-1:0] tag_flags,
    output [ NKR_RESID_W-1:0] tag_resid,
    output [   NKR_DOF_W-1:0] tag_dof,
    input                     tag_accept,
    input                     tag_drop,
    input  [  GRAM_ENT_W-1:0] tag_entry,
    output                    body_valid,
    output [  GRAM_ENT_W-1:0] body_entry,
    output [ GRAM_BEAT_W-1:0] body_beat,
    output [ GRAM_BODY_W-1:0] body_data,
    output                    body_end,
    output                    body_bad
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam GRAM_ENT_W = 2;
  localparam GRAM_BODY_W = NKR_GB_PER_BEAT * NKR_GRAM_W;
  localparam GRAM_BEAT_W = (NKR_GB_BEATS > 1) ? $clog2(NKR_GB_BEATS) : 1;
  localparam GRAM_LNK_W = NKR_TREE_W + 1;

  localparam integer GRAM_BEAT_LAST_I = NKR_GB_BEATS - 1;
  localparam [GRAM_BEAT_W-1:0] GRAM_BEAT_LAST = GRAM_BEAT_LAST_I[GRAM_BEAT_W-1:0];
  localparam [GRAM_BEAT_W-1:0] GRAM_BEAT_ONE = 1;

  // ==========================================================================
  // Input register
  // ==========================================================================
  wire                  gram_head_valid;
  wire                  gram_head_ready;
  wire [GRAM_LNK_W-1:0] gram_head;

  wire [           1:0] unused_fifo_count;

  nkr_fifo #(
      .WIDTH (GRAM_LNK_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_in (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(lnk_valid),
      .wr_ready(gram_ready),
      .wr_data ({lnk_last, lnk_data}),
      .rd_valid(gram_head_valid),
      .rd_ready(gram_head_ready),
      .rd_data (gram_head),
      .count   (unused_fifo_count)
  );

  wire gram_head_last = gram_head[NKR_TREE_W];

  // ==========================================================================
  // Frame state
  // ==========================================================================
  // A frame is a tag beat and NKR_GB_BEATS body beats, the last marked. A
  // frame of another length is consumed and reported bad.
  reg gram_body_q;
  reg gram_write_q;
  reg [GRAM_ENT_W-1:0] gram_entry_q;
  reg [GRAM_BEAT_W-1:0] gram_beat_q;
  reg gram_long_q;

  wire gram_tag_head = gram_head_valid && !gram_body_q;
  wire gram_tag_only = gram_tag_head && gram_head_last;
  wire gram_tag_take = gram_tag_head && !gram_head_last && (tag_accept || tag_drop);
  wire gram_body_take = gram_head_valid && gram_body_q;
  wire gram_body_full = gram_beat_q == GRAM_BEAT_LAST;
  wire gram_frame_end = gram_body_take && gram_head_last;
  wire gram_frame_good = !gram_long_q && gram_body_full;

  assign gram_head_ready = gram_tag_only || gram_tag_take || gram_body_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_body_q  <= 1'b0;
      gram_write_q <= 1'b0;
      gram_entry_q <= {GRAM_ENT_W{1'b0}};
      gram_beat_q  <= {GRAM_BEAT_W{1'b0}};
      gram_long_q  <= 1'b0;
    end else if (gram_tag_take) begin
      gram_body_q  <= 1'b1;
      gram_write_q <= tag_accept;
      gram_entry_q <= tag_entry;
      gram_beat_q  <= {GRAM_BEAT_W{1'b0}};
      gram_long_q  <= 1'b0;
    end else if (gram_frame_end) begin
      gram_body_q <= 1'b0;
    end else if (gram_body_take) begin
      if (gram_body_full) begin
        gram_long_q <= 1'b1;
      end else begin
        gram_beat_q <= gram_beat_q + GRAM_BEAT_ONE;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign tag_valid  = gram_tag_head && !gram_head_last;
  assign tag_gen    = gram_head[NKR_BT_GEN_LSB+:NKR_GEN_W];
  assign tag_bundle = gram_head[NKR_BT_BUNDLE_LSB+:NKR_BUNDLE_W];
  assign tag_snap   = gram_head[NKR_BT_SNAP_LSB+:NKR_SNAP_W];
  assign tag_flags  = gram_head[NKR_BT_FLAGS_LSB+:NKR_BF_W];
  assign tag_resid  = gram_head[NKR_BT_RESID_LSB+:NKR_RESID_W];
  assign tag_dof    = gram_head[NKR_BT_DOF_LSB+:NKR_DOF_W];

  assign body_valid = gram_body_take && gram_write_q && !gram_long_q;
  assign body_entry = gram_entry_q;
  assign body_beat  = gram_beat_q;
  assign body_data  = gram_head[GRAM_BODY_W-1:0];
  assign body_end   = gram_frame_end && gram_write_q && gram_frame_good;
  assign body_bad   = gram_frame_end && gram_write_q && !gram_frame_good;

endmodule
