// ============================================================================
// nkr_link_rxq.v  Receive buffer of one virtual channel
// ============================================================================

module nkr_link_rxq (
    input              clk,
    input              rst_n,
    input              clear,
    input              flush,
    // Payload writes into the next free slot
    input              wr_en,
    input      [  3:0] wr_beat,
    input      [255:0] wr_data,
    // Accepted frames
    input              commit,
    input      [  3:0] commit_len,
    input      [ 14:0] commit_last,
    input              commit_start,
    output     [  4:0] occupancy,
    output             full,
    output reg         release_slot,
    // Client stream
    output             out_valid,
    output     [255:0] out_data,
    output             out_last,
    input              out_ready
);

  `include "nkr_link_defs.vh"

  localparam integer SLOT_AW = $clog2(NKR_LINK_CREDITS);
  localparam integer BEAT_AW = $clog2(NKR_LINK_SLOT_BEATS);
  localparam integer RAM_AW = SLOT_AW + BEAT_AW;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_AW = 2;
  localparam [SLOT_AW:0] SLOTS_FULL = NKR_LINK_CREDITS[SLOT_AW:0];
  localparam [OUT_AW+1:0] OUT_SPACE = OUT_DEPTH[OUT_AW+1:0];

  // ==========================================================================
  // Slot ring
  // ==========================================================================
  reg [SLOT_AW:0] rxq_wr_slot_q;
  reg [SLOT_AW:0] rxq_rd_slot_q;

  assign occupancy = rxq_wr_slot_q - rxq_rd_slot_q;
  assign full      = occupancy == SLOTS_FULL;

  reg [NKR_LINK_LEN_W-1:0] rxq_len_q[0:NKR_LINK_CREDITS-1];
  reg [NKR_LINK_LAST_W-1:0] rxq_last_q[0:NKR_LINK_CREDITS-1];
  reg [NKR_LINK_CREDITS-1:0] rxq_start_q;

  always @(posedge clk) begin
    if (commit) begin
      rxq_len_q[rxq_wr_slot_q[SLOT_AW-1:0]]  <= commit_len;
      rxq_last_q[rxq_wr_slot_q[SLOT_AW-1:0]] <= commit_last;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxq_start_q <= {NKR_LINK_CREDITS{1'b0}};
    end else if (commit) begin
      rxq_start_q[rxq_wr_slot_q[SLOT_AW-1:0]] <= commit_start;
    end
  end

  // ==========================================================================
  // Read side
  // ==========================================================================
  reg [BEAT_AW-1:0] rxq_rd_beat_q;
  reg rxq_sync_q;
  reg rxq_pending_q;
  reg rxq_pending_last_q;
  reg [OUT_AW:0] rxq_out_count_q;
  wire [NKR_LINK_DATA_W-1:0] out_ram_data;
  wire rxq_read;

  wire [SLOT_AW-1:0] rxq_head = rxq_rd_slot_q[SLOT_AW-1:0];
  wire [NKR_LINK_LEN_W-1:0] rxq_head_len = rxq_len_q[rxq_head];
  wire [NKR_LINK_LAST_W-1:0] rxq_head_last = rxq_last_q[rxq_head];
  wire rxq_beat_last = rxq_head_last[rxq_rd_beat_q];
  wire rxq_slot_end = rxq_rd_beat_q == rxq_head_len;
  wire [OUT_AW+1:0] rxq_queued = {1'b0, rxq_out_count_q} + {{(OUT_AW + 1) {1'b0}}, rxq_pending_q};
  wire rxq_space = rxq_queued < OUT_SPACE;
  wire rxq_step = occupancy != {(SLOT_AW + 1) {1'b0}} && rxq_space && !flush;

  // Beats before the first packet start of a session are dropped, because
  // the packet they belong to began in an earlier session.
  wire rxq_resync = !rxq_sync_q && rxq_rd_beat_q == {BEAT_AW{1'b0}} && rxq_start_q[rxq_head];
  wire rxq_deliver = rxq_sync_q || rxq_resync;

  assign rxq_read = rxq_step && rxq_deliver;

  nkr_ram_1r1w #(
      .WIDTH (NKR_LINK_DATA_W),
      .DEPTH (NKR_LINK_RX_BEATS),
      .ADDR_W(RAM_AW)
  ) u_rx_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en && !full),
      .wr_addr({rxq_wr_slot_q[SLOT_AW-1:0], wr_beat}),
      .wr_data(wr_data),
      .rd_en  (rxq_read),
      .rd_addr({rxq_rd_slot_q[SLOT_AW-1:0], rxq_rd_beat_q}),
      .rd_data(out_ram_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxq_wr_slot_q <= {(SLOT_AW + 1) {1'b0}};
      rxq_rd_slot_q <= {(SLOT_AW + 1) {1'b0}};
      rxq_rd_beat_q <= {BEAT_AW{1'b0}};
      rxq_sync_q    <= 1'b0;
      release_slot  <= 1'b0;
    end else if (clear || flush) begin
      rxq_wr_slot_q <= {(SLOT_AW + 1) {1'b0}};
      rxq_rd_slot_q <= {(SLOT_AW + 1) {1'b0}};
      rxq_rd_beat_q <= {BEAT_AW{1'b0}};
      rxq_sync_q    <= 1'b0;
      release_slot  <= 1'b0;
    end else begin
      if (commit) begin
        rxq_wr_slot_q <= rxq_wr_slot_q + 1'b1;
      end
      release_slot <= rxq_step && rxq_slot_end;
      if (rxq_step) begin
        if (rxq_slot_end) begin
          rxq_rd_slot_q <= rxq_rd_slot_q + 1'b1;
          rxq_rd_beat_q <= {BEAT_AW{1'b0}};
        end else begin
          rxq_rd_beat_q <= rxq_rd_beat_q + 1'b1;
        end
        if (rxq_deliver || rxq_beat_last) begin
          rxq_sync_q <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
  // Beats already read stay queued across a flush, because the client may
  // be holding one of them.
  reg [NKR_LINK_DATA_W:0] rxq_out_mem[0:OUT_DEPTH-1];
  reg [OUT_AW-1:0] rxq_out_wr_q;
  reg [OUT_AW-1:0] rxq_out_rd_q;

  wire rxq_out_pop = out_valid && out_ready;

  // The newest beat of an open packet is held back until its successor has
  // been read, so that the packet can still be ended on it. A flush, or a
  // packet start while a packet is open (the sender abandoned it), sets last
  // on the beat in flight from the RAM, or else on the held beat.
  wire [OUT_AW-1:0] rxq_tail = rxq_out_wr_q - 1'b1;
  wire                     rxq_tail_open = rxq_out_count_q != {(OUT_AW + 1) {1'b0}} &&
      !rxq_out_mem[rxq_tail][NKR_LINK_DATA_W];
  wire rxq_hold = rxq_tail_open && !rxq_pending_q;
  wire rxq_start_read = rxq_read && rxq_rd_beat_q == {BEAT_AW{1'b0}} && rxq_start_q[rxq_head];
  wire rxq_cut = flush || rxq_start_read;
  wire rxq_cut_pending = rxq_cut && rxq_pending_q;
  wire rxq_cut_tail = rxq_cut && rxq_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxq_pending_q      <= 1'b0;
      rxq_pending_last_q <= 1'b0;
      rxq_out_count_q    <= {(OUT_AW + 1) {1'b0}};
      rxq_out_wr_q       <= {OUT_AW{1'b0}};
      rxq_out_rd_q       <= {OUT_AW{1'b0}};
    end else if (clear) begin
      rxq_pending_q      <= 1'b0;
      rxq_pending_last_q <= 1'b0;
      rxq_out_count_q    <= {(OUT_AW + 1) {1'b0}};
      rxq_out_wr_q       <= {OUT_AW{1'b0}};
      rxq_out_rd_q       <= {OUT_AW{1'b0}};
    end else begin
      rxq_pending_q      <= rxq_read;
      rxq_pending_last_q <= rxq_beat_last;
      if (rxq_pending_q) begin
        rxq_out_wr_q <= rxq_out_wr_q + 1'b1;
      end
      if (rxq_out_pop) begin
        rxq_out_rd_q <= rxq_out_rd_q + 1'b1;
      end
      rxq_out_count_q <= rxq_out_count_q + {{OUT_AW{1'b0}}, rxq_pending_q} -
          {{OUT_AW{1'b0}}, rxq_out_pop};
    end
  end

  always @(posedge clk) begin
    if (rxq_pending_q) begin
      rxq_out_mem[rxq_out_wr_q] <= {rxq_pending_last_q || rxq_cut_pending, out_ram_data};
    end
    if (rxq_cut_tail) begin
      rxq_out_mem[rxq_tail][NKR_LINK_DATA_W] <= 1'b1;
    end
  end

  assign out_valid = rxq_out_count_q > {{OUT_AW{1'b0}}, rxq_hold};
  assign out_data  = rxq_out_mem[rxq_out_rd_q][NKR_LINK_DATA_W-1:0];
  assign out_last  = rxq_out_mem[rxq_out_rd_q][NKR_LINK_DATA_W];

endmodule
