// ============================================================================
// nkr_ing_fifo.v  Input FIFO of data REs towards mac
// ============================================================================

module nkr_ing_fifo #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273,
    parameter FIFO_RES     = 32
) (
    input clk,
    input rst_n,
    input fif_valid_s7,
    input [NKR_BEAT_W-1:0] fif_data_s7,
    input fif_first_s7,
    input fif_last_s7,
    input [SIDE_W-1:0] fif_side_s7,
    output reg fif_drop_s8,
    output fif_taken_s7,
    output ing_dat_valid,
    input mac_dat_ready,
    output [NKR_BEAT_W-1:0] ing_dat_data,
    output [NKR_BEAT_IDX_W-1:0] ing_dat_beat,
    output ing_dat_last,
    output [NKR_TAG_W-1:0] ing_dat_tag,
    output [NKR_BUNDLE_W-1:0] ing_dat_bundle,
    output [NKR_GEN_W-1:0] ing_dat_gen,
    output [NKR_FLAG_W-1:0] ing_dat_flags,
    output [NKR_SNAP_W-1:0] ing_dat_snap
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam SIDE_W = NKR_TAG_W + NKR_BUNDLE_W + NKR_GEN_W + NKR_FLAG_W + NKR_SNAP_W;
  localparam SIDE_ADDR_W = $clog2(FIFO_RES);
  localparam BEAT_DEPTH = FIFO_RES * NKR_BEATS;
  localparam BEAT_ADDR_W = $clog2(BEAT_DEPTH);
  localparam integer BEAT_ROOM_N = BEAT_DEPTH - NKR_BEATS;
  localparam [BEAT_ADDR_W:0] BEAT_ROOM = BEAT_ROOM_N[BEAT_ADDR_W:0];
  localparam [SIDE_ADDR_W:0] SIDE_FULL = FIFO_RES;
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_ONE = 1;
  localparam integer BEATS_M1 = NKR_BEATS - 1;
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_LAST = BEATS_M1[NKR_BEAT_IDX_W-1:0];

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  // An RE is taken whole or not at all. Room for all its beats is checked at
  // its first beat, and reads only add room until its last beat.
  wire [BEAT_ADDR_W:0] fif_beat_count;
  wire [SIDE_ADDR_W:0] fif_side_count;
  wire fif_beat_wr_ready;
  wire fif_side_wr_ready;
  reg fif_keep_q;

  wire fif_room = fif_beat_count <= BEAT_ROOM && fif_side_count != SIDE_FULL;
  wire fif_keep = fif_first_s7 ? fif_room : fif_keep_q;
  wire fif_beat_wr = fif_valid_s7 && fif_keep && fif_beat_wr_ready;
  wire fif_side_wr = fif_valid_s7 && fif_keep && fif_last_s7 && fif_side_wr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fif_keep_q  <= 1'b0;
      fif_drop_s8 <= 1'b0;
    end else begin
      if (fif_valid_s7 && fif_first_s7) begin
        fif_keep_q <= fif_room;
      end
      fif_drop_s8 <= fif_valid_s7 && fif_first_s7 && !fif_room;
    end
  end

  // --------------------------------------------------------------------------
  // Beat and sideband queues
  // --------------------------------------------------------------------------
  wire fif_beat_rd_valid;
  wire fif_side_rd_valid;
  wire [SIDE_W-1:0] fif_side_rd_data;
  reg [NKR_BEAT_IDX_W-1:0] fif_out_beat_q;
  wire fif_out_last = fif_out_beat_q == BEAT_LAST;
  wire fif_out_fire = ing_dat_valid && mac_dat_ready;

  nkr_fifo_ram #(
      .WIDTH (NKR_BEAT_W),
      .DEPTH (BEAT_DEPTH),
      .ADDR_W(BEAT_ADDR_W)
  ) u_beats (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fif_beat_wr),
      .wr_ready(fif_beat_wr_ready),
      .wr_data (fif_data_s7),
      .rd_valid(fif_beat_rd_valid),
      .rd_ready(fif_out_fire),
      .rd_data (ing_dat_data),
      .count   (fif_beat_count)
  );

  nkr_fifo #(
      .WIDTH (SIDE_W),
      .DEPTH (FIFO_RES),
      .ADDR_W(SIDE_ADDR_W)
  ) u_side (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fif_side_wr),
      .wr_ready(fif_side_wr_ready),
      .wr_data (fif_side_s7),
      .rd_valid(fif_side_rd_valid),
      .rd_ready(fif_out_fire && fif_out_last),
      .rd_data (fif_side_rd_data),
      .count   (fif_side_count)
  );

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  // The sideband is written with the last beat, so an RE is offered only
  // once it is complete.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fif_out_beat_q <= {NKR_BEAT_IDX_W{1'b0}};
    end else if (fif_out_fire) begin
      fif_out_beat_q <= fif_out_last ? {NKR_BEAT_IDX_W{1'b0}} : fif_out_beat_q + BEAT_ONE;
    end
  end

  assign fif_taken_s7 = fif_side_wr;
  assign ing_dat_valid = fif_beat_rd_valid && fif_side_rd_valid;
  assign ing_dat_beat = fif_out_beat_q;
  assign ing_dat_last = fif_out_last;
  assign {ing_dat_snap, ing_dat_flags, ing_dat_gen, ing_dat_bundle, ing_dat_tag} = fif_side_rd_data;

endmodule
