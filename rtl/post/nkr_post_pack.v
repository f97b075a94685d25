// ============================================================================
// nkr_post_pack.v  Merged partials into detector frames to the parent
// ============================================================================

module nkr_post_pack #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,

    // REs as they enter the output buffer, while there is room for a frame
    output                            post_pack_room,
    input                             post_pack_add,
    input  [NKR_TAG_W+NKR_FLAG_W-1:0] post_pack_word,
    input  [                     6:0] post_pack_level,

    // Output buffer head
    input               post_pack_head_valid,
    input  [PART_W-1:0] post_pack_head_part,
    output              post_pack_pop,

    // Detector stream to the parent
    output                  post_up_valid,
    input                   lnk_up_det_ready,
    output [NKR_TREE_W-1:0] post_up_data,
    output                  post_up_last
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Detector frame layout
  // --------------------------------------------------------------------------
  localparam PART_W = NKR_PART_CW * NKR_LAYERS;
  localparam DET_RES = 5;
  localparam DET_WORD_W = 48;
  localparam DET_WORDS_W = DET_RES * DET_WORD_W;
  localparam RE_BEATS = (PART_W + NKR_TREE_W - 1) / NKR_TREE_W;
  localparam RE_PAD_W = RE_BEATS * NKR_TREE_W;
  localparam HDR_W = DET_WORDS_W + 3;

  // A frame closes at five REs, or once no RE has come for this many cycles
  // and every earlier frame has left, so the link carries full frames at line
  // rate and a burst's last REs still leave.
  localparam [3:0] FLUSH_IDLE = 4'd8;

  // --------------------------------------------------------------------------
  // Tag beat assembly
  // --------------------------------------------------------------------------
  reg [DET_WORDS_W-1:0] pack_words_q;
  reg [2:0] pack_count_q;
  reg [3:0] pack_idle_q;

  wire hdr_wr_ready;
  wire hdr_rd_valid;
  wire hdr_rd_ready;
  wire [HDR_W-1:0] hdr_rd_data;

  wire [4:0] hdr_count;

  wire [DET_WORD_W-1:0] pack_word = {1'b0, post_pack_word};
  wire pack_full = post_pack_add && pack_count_q == 3'd4;
  wire                  pack_flush = !post_pack_add && pack_count_q != 3'd0 &&
      pack_idle_q == FLUSH_IDLE && hdr_count == 5'd0 && post_pack_level == {4'd0, pack_count_q};
  wire hdr_push = pack_full || pack_flush;

  // The word of the RE that fills a frame goes straight into the pushed beat.
  reg [DET_WORDS_W-1:0] pack_words_d;
  always @(*) begin
    pack_words_d = pack_words_q;
    if (post_pack_add) begin
      case (pack_count_q)
        3'd0: pack_words_d[0*DET_WORD_W+:DET_WORD_W] = pack_word;
        3'd1: pack_words_d[1*DET_WORD_W+:DET_WORD_W] = pack_word;
        3'd2: pack_words_d[2*DET_WORD_W+:DET_WORD_W] = pack_word;
        3'd3: pack_words_d[3*DET_WORD_W+:DET_WORD_W] = pack_word;
        default: pack_words_d[4*DET_WORD_W+:DET_WORD_W] = pack_word;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_count_q <= 3'd0;
      pack_idle_q  <= 4'd0;
    end else begin
      if (hdr_push) begin
        pack_count_q <= 3'd0;
      end else if (post_pack_add) begin
        pack_count_q <= pack_count_q + 3'd1;
      end
      if (post_pack_add) begin
        pack_idle_q <= 4'd0;
      end else if (pack_idle_q != FLUSH_IDLE) begin
        pack_idle_q <= pack_idle_q + 4'd1;
      end
    end
  end

  // Unused words of a short frame are zero
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_words_q <= {DET_WORDS_W{1'b0}};
    end else if (hdr_push) begin
      pack_words_q <= {DET_WORDS_W{1'b0}};
    end else if (post_pack_add) begin
      pack_words_q <= pack_words_d;
    end
  end

  wire [2:0] hdr_push_count = pack_full ? 3'd5 : pack_count_q;

  // At most one short frame and twelve full ones fit the 64-RE buffer, so
  // the queue is never full while the buffer has room.
  nkr_fifo #(
      .WIDTH (HDR_W),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_hdr_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(hdr_push),
      .wr_ready(hdr_wr_ready),
      .wr_data ({hdr_push_count, pack_words_d}),
      .rd_valid(hdr_rd_valid),
      .rd_ready(hdr_rd_ready),
      .rd_data (hdr_rd_data),
      .count   (hdr_count)
  );

  // --------------------------------------------------------------------------
  // Frame output
  // --------------------------------------------------------------------------
  localparam integer BEAT_LAST_INT = RE_BEATS - 1;
  localparam [1:0] BEAT_LAST = BEAT_LAST_INT[1:0];

  reg        pack_body_q;
  reg  [2:0] pack_frame_res_q;
  reg  [2:0] pack_re_q;
  reg  [1:0] pack_beat_q;

  // A frame starts once its first RE is at the buffer head, and the rest
  // follow one a cycle at most, so no frame has a gap.
  wire       pack_tag_beat = !pack_body_q && hdr_rd_valid && post_pack_head_valid;
  wire       pack_body_beat = pack_body_q && post_pack_head_valid;
  wire       pack_re_end = pack_beat_q == BEAT_LAST;
  wire       pack_frame_end = pack_re_end && pack_re_q == pack_frame_res_q - 3'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_body_q      <= 1'b0;
      pack_frame_res_q <= 3'd0;
      pack_re_q        <= 3'd0;
      pack_beat_q      <= 2'd0;
    end else if (lnk_up_det_ready) begin
      if (pack_tag_beat) begin
        pack_body_q      <= 1'b1;
        pack_frame_res_q <= hdr_rd_data[HDR_W-1-:3];
        pack_re_q        <= 3'd0;
        pack_beat_q      <= 2'd0;
      end else if (pack_body_beat) begin
        if (pack_frame_end) begin
          pack_body_q <= 1'b0;
        end
        if (pack_re_end) begin
          pack_beat_q <= 2'd0;
          pack_re_q   <= pack_re_q + 3'd1;
        end else begin
          pack_beat_q <= pack_beat_q + 2'd1;
        end
      end
    end
  end

  // Beat b of an RE holds bits [256b+255:256b] of its partials
  wire [  RE_PAD_W-1:0] pack_re_bits;
  reg  [NKR_TREE_W-1:0] pack_beat_data;

  generate
    if (RE_PAD_W > PART_W) begin : g_pad
      assign pack_re_bits = {{(RE_PAD_W - PART_W) {1'b0}}, post_pack_head_part};
    end else begin : g_full
      assign pack_re_bits = post_pack_head_part;
    end
  endgenerate

  integer beat_index;

  always @(*) begin
    pack_beat_data = pack_re_bits[NKR_TREE_W-1:0];
    for (beat_index = 1; beat_index < RE_BEATS; beat_index = beat_index + 1) begin
      if (pack_beat_q == beat_index[1:0]) begin
        pack_beat_data = pack_re_bits[NKR_TREE_W*beat_index+:NKR_TREE_W];
      end
    end
  end

  localparam [NKR_TREE_W-HDR_W-1:0] HDR_PAD = {(NKR_TREE_W - HDR_W) {1'b0}};

  assign hdr_rd_ready   = pack_tag_beat && lnk_up_det_ready;
  assign post_pack_pop  = pack_body_beat && pack_re_end && lnk_up_det_ready;
  assign post_up_valid  = pack_tag_beat || pack_body_beat;
  assign post_up_data   = pack_body_q ? pack_beat_data : {HDR_PAD, hdr_rd_data};
  assign post_up_last   = pack_body_q && pack_frame_end;
  assign post_pack_room = hdr_wr_ready;

endmodule
