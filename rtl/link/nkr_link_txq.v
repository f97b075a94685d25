// ============================================================================
// nkr_link_txq.v  Transmit staging of one virtual channel
// ============================================================================

module nkr_link_txq #(
    parameter CLOSE_AT_LAST = 0
) (
    input          clk,
    input          rst_n,
    input          clear,
    // Client stream
    input          in_valid,
    input  [255:0] in_data,
    input          in_last,
    input          in_abort,
    output         in_ready,
    // Closed frames
    output         frame_valid,
    output [  3:0] frame_len,
    output [ 14:0] frame_last,
    output         frame_start,
    output [ 31:0] frame_crc,
    input          frame_take,
    // Payload read, data one cycle later
    input          beat_read,
    output [255:0] beat_data
);

  `include "nkr_link_defs.vh"

  localparam integer STAGE_AW = $clog2(NKR_LINK_STAGE_BEATS);
  localparam integer DESC_W = NKR_LINK_LEN_W + NKR_LINK_LAST_W + 1 + NKR_LINK_CRC_W;
  localparam integer DESC_AW = $clog2(NKR_LINK_STAGE_FRAMES);
  localparam integer OPEN_FULL_INT = NKR_LINK_PAYLOAD_MAX - 1;
  localparam integer FLUSH_IDLE_INT = NKR_LINK_FLUSH_CYC - 1;
  localparam [STAGE_AW:0] STAGE_FULL = NKR_LINK_STAGE_BEATS[STAGE_AW:0];
  localparam [3:0] OPEN_FULL = OPEN_FULL_INT[3:0];
  localparam [3:0] FLUSH_IDLE = FLUSH_IDLE_INT[3:0];
  localparam [DESC_AW:0] DESC_FULL = NKR_LINK_STAGE_FRAMES[DESC_AW:0];

  // Parameter check
  // The idle close takes the frame CRC from its register, which holds the
  // last beat's CRC only three cycles after that beat, and the idle count is
  // four bits wide.
  generate
    if (NKR_LINK_FLUSH_CYC < 3 || NKR_LINK_FLUSH_CYC > 16) begin : g_bad_flush
      nkr_link_txq_flush_cyc_not_3_to_16 u_bad_flush ();
    end
  endgenerate

  // ==========================================================================
  // Admission
  // ==========================================================================
  reg [STAGE_AW:0] txq_wr_ptr_q;
  reg [STAGE_AW:0] txq_rd_ptr_q;
  reg [3:0] txq_open_count_q;
  reg txq_open_q;
  reg txq_live_q;
  reg txq_abort_q;
  reg txq_close_s1;
  reg txq_close_s2;
  wire [DESC_AW:0] txq_desc_count;

  wire [STAGE_AW:0] txq_staged = txq_wr_ptr_q - txq_rd_ptr_q;
  wire [ DESC_AW:0] txq_desc_held = txq_desc_count + {{DESC_AW{1'b0}}, txq_close_s1} +
      {{DESC_AW{1'b0}}, txq_close_s2};

  // A new frame needs a descriptor entry of its own
  wire txq_room = txq_staged != STAGE_FULL && (txq_open_q || txq_desc_held != DESC_FULL);

  // After an abandoned packet the next packet waits for the idle close, so
  // that it starts a frame of its own with the start flag set
  assign in_ready = txq_live_q && txq_room && !(txq_abort_q && txq_open_q);

  // A frame closes at 15 beats, and on a channel that closes at packet ends
  // also at the last beat of a packet
  wire txq_accept = in_valid && in_ready;
  wire txq_close_beat = txq_accept && ((txq_open_q && txq_open_count_q == OPEN_FULL) ||
      (CLOSE_AT_LAST != 0 && in_last));

  // ==========================================================================
  // Open frame
  // ==========================================================================
  reg [NKR_LINK_LAST_W-1:0] txq_open_last_q;
  reg txq_open_start_q;
  reg txq_packet_start_q;
  reg [3:0] txq_idle_q;
  wire txq_close_idle;

  wire txq_first = txq_accept && !txq_open_q;
  wire [NKR_LINK_LAST_W-1:0] txq_beat_bit = {{(NKR_LINK_LAST_W - 1) {1'b0}}, 1'b1} <<
      (txq_open_q ? txq_open_count_q : 4'd0);
  wire [NKR_LINK_LAST_W-1:0] txq_last_d = (txq_open_q ? txq_open_last_q : {NKR_LINK_LAST_W{1'b0}}) |
      (in_last ? txq_beat_bit : {NKR_LINK_LAST_W{1'b0}});
  wire txq_start_d = txq_open_q ? txq_open_start_q : txq_packet_start_q;
  wire [3:0] txq_len_d = txq_open_q ? txq_open_count_q : 4'd0;

  assign txq_close_idle = txq_open_q && !txq_accept && txq_idle_q == FLUSH_IDLE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_live_q         <= 1'b0;
      txq_wr_ptr_q       <= {(STAGE_AW + 1) {1'b0}};
      txq_rd_ptr_q       <= {(STAGE_AW + 1) {1'b0}};
      txq_open_q         <= 1'b0;
      txq_open_count_q   <= 4'd0;
      txq_open_last_q    <= {NKR_LINK_LAST_W{1'b0}};
      txq_open_start_q   <= 1'b0;
      txq_packet_start_q <= 1'b1;
      txq_idle_q         <= 4'd0;
      txq_abort_q        <= 1'b0;
    end else if (clear) begin
      txq_live_q         <= 1'b0;
      txq_wr_ptr_q       <= {(STAGE_AW + 1) {1'b0}};
      txq_rd_ptr_q       <= {(STAGE_AW + 1) {1'b0}};
      txq_open_q         <= 1'b0;
      txq_open_count_q   <= 4'd0;
      txq_open_last_q    <= {NKR_LINK_LAST_W{1'b0}};
      txq_open_start_q   <= 1'b0;
      txq_packet_start_q <= 1'b1;
      txq_idle_q         <= 4'd0;
      txq_abort_q        <= 1'b0;
    end else begin
      txq_live_q <= 1'b1;

      if (in_abort) begin
        txq_packet_start_q <= 1'b1;
        txq_abort_q        <= 1'b1;
      end else if (!txq_open_q) begin
        txq_abort_q <= 1'b0;
      end

      if (txq_accept) begin
        txq_wr_ptr_q       <= txq_wr_ptr_q + 1'b1;
        txq_packet_start_q <= in_last;
        txq_open_last_q    <= txq_last_d;
        txq_open_start_q   <= txq_start_d;
        txq_open_q         <= !txq_close_beat;
        txq_open_count_q   <= txq_close_beat ? 4'd0 : txq_len_d + 4'd1;
      end else if (txq_close_idle) begin
        txq_open_q       <= 1'b0;
        txq_open_count_q <= 4'd0;
      end

      if (beat_read) begin
        txq_rd_ptr_q <= txq_rd_ptr_q + 1'b1;
      end

      if (txq_accept || !txq_open_q) begin
        txq_idle_q <= 4'd0;
      end else if (txq_idle_q != FLUSH_IDLE) begin
        txq_idle_q <= txq_idle_q + 4'd1;
      end
    end
  end

  // ==========================================================================
  // Staging buffer
  // ==========================================================================
  nkr_ram_1r1w #(
      .WIDTH (NKR_LINK_DATA_W),
      .DEPTH (NKR_LINK_STAGE_BEATS),
      .ADDR_W(STAGE_AW)
  ) u_stage_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (txq_accept),
      .wr_addr(txq_wr_ptr_q[STAGE_AW-1:0]),
      .wr_data(in_data),
      .rd_en  (beat_read),
      .rd_addr(txq_rd_ptr_q[STAGE_AW-1:0]),
      .rd_data(beat_data)
  );

  // ==========================================================================
  // Payload CRC
  // ==========================================================================
  wire [ NKR_LINK_CRC_W-1:0] txq_contribution_s2;
  reg                        txq_valid_s1;
  reg                        txq_valid_s2;
  reg                        txq_first_s1;
  reg                        txq_first_s2;
  reg  [ NKR_LINK_LEN_W-1:0] txq_len_s1;
  reg  [ NKR_LINK_LEN_W-1:0] txq_len_s2;
  reg  [NKR_LINK_LAST_W-1:0] txq_last_s1;
  reg  [NKR_LINK_LAST_W-1:0] txq_last_s2;
  reg                        txq_start_s1;
  reg                        txq_start_s2;
  reg  [ NKR_LINK_CRC_W-1:0] txq_crc_q;
  wire [ NKR_LINK_CRC_W-1:0] txq_crc_next;

  nkr_link_crc_tree u_crc_tree (
      .clk            (clk),
      .data           (in_data),
      .contribution_s2(txq_contribution_s2)
  );

  nkr_link_crc_step u_crc_step (
      .crc_in      (txq_first_s2 ? NKR_LINK_CRC_INIT : txq_crc_q),
      .contribution(txq_contribution_s2),
      .crc_out     (txq_crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_valid_s1 <= 1'b0;
      txq_valid_s2 <= 1'b0;
      txq_close_s1 <= 1'b0;
      txq_close_s2 <= 1'b0;
      txq_first_s1 <= 1'b0;
      txq_first_s2 <= 1'b0;
      txq_crc_q    <= NKR_LINK_CRC_INIT;
    end else if (clear) begin
      txq_valid_s1 <= 1'b0;
      txq_valid_s2 <= 1'b0;
      txq_close_s1 <= 1'b0;
      txq_close_s2 <= 1'b0;
      txq_first_s1 <= 1'b0;
      txq_first_s2 <= 1'b0;
      txq_crc_q    <= NKR_LINK_CRC_INIT;
    end else begin
      txq_valid_s1 <= txq_accept;
      txq_valid_s2 <= txq_valid_s1;
      txq_close_s1 <= txq_close_beat;
      txq_close_s2 <= txq_close_s1;
      txq_first_s1 <= txq_first;
      txq_first_s2 <= txq_first_s1;
      if (txq_valid_s2) begin
        txq_crc_q <= txq_crc_next;
      end
    end
  end

  always @(posedge clk) begin
    txq_len_s1   <= txq_len_d;
    txq_len_s2   <= txq_len_s1;
    txq_last_s1  <= txq_last_d;
    txq_last_s2  <= txq_last_s1;
    txq_start_s1 <= txq_start_d;
    txq_start_s2 <= txq_start_s1;
  end

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================
  // A full frame is pushed when its CRC leaves the pipeline. A frame closed
  // by the idle timer has had its CRC settled for several cycles.
  wire txq_push = txq_close_s2 || txq_close_idle;
  wire [DESC_W-1:0] txq_push_desc = txq_close_s2 ?
      {txq_len_s2, txq_last_s2, txq_start_s2, txq_crc_next} :
      {txq_open_count_q - 4'd1, txq_open_last_q, txq_open_start_q, txq_crc_q};
  reg [DESC_W-1:0] txq_desc_mem[0:NKR_LINK_STAGE_FRAMES-1];
  reg [DESC_AW:0] txq_desc_wr_ptr_q;
  reg [DESC_AW:0] txq_desc_rd_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txq_desc_wr_ptr_q <= {(DESC_AW + 1) {1'b0}};
      txq_desc_rd_ptr_q <= {(DESC_AW + 1) {1'b0}};
    end else if (clear) begin
      txq_desc_wr_ptr_q <= {(DESC_AW + 1) {1'b0}};
      txq_desc_rd_ptr_q <= {(DESC_AW + 1) {1'b0}};
    end else begin
      if (txq_push) begin
        txq_desc_wr_ptr_q <= txq_desc_wr_ptr_q + 1'b1;
      end
      if (frame_take) begin
        txq_desc_rd_ptr_q <= txq_desc_rd_ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (txq_push) begin
      txq_desc_mem[txq_desc_wr_ptr_q[DESC_AW-1:0]] <= txq_push_desc;
    end
  end

  wire [DESC_W-1:0] txq_head_desc = txq_desc_mem[txq_desc_rd_ptr_q[DESC_AW-1:0]];

  assign txq_desc_count = txq_desc_wr_ptr_q - txq_desc_rd_ptr_q;
  assign frame_valid    = txq_desc_count != {(DESC_AW + 1) {1'b0}};
  assign frame_len      = txq_head_desc[DESC_W-1-:NKR_LINK_LEN_W];
  assign frame_last     = txq_head_desc[NKR_LINK_CRC_W+1+:NKR_LINK_LAST_W];
  assign frame_start    = txq_head_desc[NKR_LINK_CRC_W];
  assign frame_crc      = txq_head_desc[NKR_LINK_CRC_W-1:0];

endmodule
