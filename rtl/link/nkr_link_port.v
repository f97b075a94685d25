// ============================================================================
// nkr_link_port.v  One tree port with two virtual channels
// ============================================================================

module nkr_link_port (
    input          clk,
    input          rst_n,
    input          enable,
    // Line
    output         tx_valid,
    output         tx_ctrl,
    output [255:0] tx_data,
    input          rx_valid,
    input          rx_ctrl,
    input  [255:0] rx_data,
    // Client streams into the port, VC0 in the low half
    input  [  1:0] in_valid,
    input  [511:0] in_data,
    input  [  1:0] in_last,
    input  [  1:0] in_abort,
    output [  1:0] in_ready,
    // Client streams out of the port
    output [  1:0] out_valid,
    output [511:0] out_data,
    output [  1:0] out_last,
    input  [  1:0] out_ready,
    // Status
    output [  1:0] state,
    output         link_up,
    output         down,
    output         crc_error,
    output         replay,
    output         link_down,
    output         stale
);

  `include "nkr_link_defs.vh"

  // Disabled ports are held cleared, as after a core reset
  wire         port_clear = !enable;

  // ==========================================================================
  // Transmit staging
  // ==========================================================================
  wire [  1:0] stage_valid;
  wire [  7:0] stage_len;
  wire [ 29:0] stage_last;
  wire [  1:0] stage_start;
  wire [ 63:0] stage_crc;
  wire [  1:0] stage_take;
  wire [  1:0] stage_read;
  wire [511:0] stage_data;

  genvar vc;
  generate
    for (vc = 0; vc < NKR_LINK_VCS; vc = vc + 1) begin : g_txq
      // Gram and inverse packets close their last frame at once, because
      // their tail is on the weight deadline. Detector packets fill frames.
      nkr_link_txq #(
          .CLOSE_AT_LAST(vc == NKR_LINK_VC_GRAM)
      ) u_txq (
          .clk        (clk),
          .rst_n      (rst_n),
          .clear      (port_clear),
          .in_valid   (in_valid[vc]),
          .in_data    (in_data[vc*NKR_LINK_DATA_W+:NKR_LINK_DATA_W]),
          .in_last    (in_last[vc]),
          .in_abort   (in_abort[vc]),
          .in_ready   (in_ready[vc]),
          .frame_valid(stage_valid[vc]),
          .frame_len  (stage_len[vc*NKR_LINK_LEN_W+:NKR_LINK_LEN_W]),
          .frame_last (stage_last[vc*NKR_LINK_LAST_W+:NKR_LINK_LAST_W]),
          .frame_start(stage_start[vc]),
          .frame_crc  (stage_crc[vc*NKR_LINK_CRC_W+:NKR_LINK_CRC_W]),
          .frame_take (stage_take[vc]),
          .beat_read  (stage_read[vc]),
          .beat_data  (stage_data[vc*NKR_LINK_DATA_W+:NKR_LINK_DATA_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Receive pipeline
  // ==========================================================================
  wire         wr_en;
  wire         wr_vc;
  wire [  3:0] wr_beat;
  wire [255:0] wr_data;
  wire         unit_valid;
  wire         unit_good;
  wire         unit_frame;
  wire [ 79:0] unit_header;

  nkr_link_rx u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (port_clear),
      .line_valid    (rx_valid),
      .line_ctrl     (rx_ctrl),
      .line_data     (rx_data),
      .wr_en_s4      (wr_en),
      .wr_vc_s4      (wr_vc),
      .wr_beat_s4    (wr_beat),
      .wr_data_s4    (wr_data),
      .unit_valid_s4 (unit_valid),
      .unit_good_s4  (unit_good),
      .unit_frame_s4 (unit_frame),
      .unit_header_s4(unit_header)
  );

  // ==========================================================================
  // Receive buffers
  // ==========================================================================
  wire [1:0] rx_full;
  wire [1:0] rx_release;
  wire [1:0] rx_commit;
  wire       rx_flush;
  wire [9:0] rx_occupancy;

  generate
    for (vc = 0; vc < NKR_LINK_VCS; vc = vc + 1) begin : g_rxq
      nkr_link_rxq u_rxq (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (port_clear),
          .flush       (rx_flush),
          .wr_en       (wr_en && wr_vc == vc),
          .wr_beat     (wr_beat),
          .wr_data     (wr_data),
          .commit      (rx_commit[vc]),
          .commit_len  (unit_header[NKR_LINK_LEN_LSB+:NKR_LINK_LEN_W]),
          .commit_last (unit_header[NKR_LINK_LAST_LSB+:NKR_LINK_LAST_W]),
          .commit_start(unit_header[NKR_LINK_START_BIT]),
          .occupancy   (rx_occupancy[vc*5+:5]),
          .full        (rx_full[vc]),
          .release_slot(rx_release[vc]),
          .out_valid   (out_valid[vc]),
          .out_data    (out_data[vc*NKR_LINK_DATA_W+:NKR_LINK_DATA_W]),
          .out_last    (out_last[vc]),
          .out_ready   (out_ready[vc])
      );
    end
  endgenerate

  wire        unused_occupancy = ^rx_occupancy;

  // ==========================================================================
  // Control
  // ==========================================================================
  wire        go;
  wire        go_frame;
  wire        go_replay;
  wire        go_vc;
  wire [ 7:0] go_seq;
  wire [47:0] go_common;
  wire        tx_busy;

  nkr_link_ctl u_ctl (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (port_clear),
      .unit_valid (unit_valid),
      .unit_good  (unit_good),
      .unit_frame (unit_frame),
      .unit_header(unit_header),
      .rx_full    (rx_full),
      .rx_release (rx_release),
      .rx_commit  (rx_commit),
      .rx_flush   (rx_flush),
      .stage_valid(stage_valid),
      .tx_busy    (tx_busy),
      .go         (go),
      .go_frame   (go_frame),
      .go_replay  (go_replay),
      .go_vc      (go_vc),
      .go_seq     (go_seq),
      .go_common  (go_common),
      .state      (state),
      .link_up    (link_up),
      .crc_error  (crc_error),
      .replay     (replay),
      .link_down  (link_down),
      .stale      (stale)
  );

  // ==========================================================================
  // Partner lost
  // ==========================================================================
  // A live partner sends a unit at least every NKR_LINK_STATUS_CYC cycles,
  // so eight periods without a good unit mean that it is gone or in reset.
  localparam integer SILENT_CYC = 8 * NKR_LINK_STATUS_CYC;
  localparam integer SILENT_W = $clog2(SILENT_CYC + 1);
  localparam [SILENT_W-1:0] SILENT_END = SILENT_CYC[SILENT_W-1:0];
  localparam [SILENT_W-1:0] SILENT_ONE = 1;

  reg [SILENT_W-1:0] port_silent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_silent_q <= {SILENT_W{1'b0}};
    end else if (port_clear || (unit_valid && unit_good)) begin
      port_silent_q <= {SILENT_W{1'b0}};
    end else if (port_silent_q != SILENT_END) begin
      port_silent_q <= port_silent_q + SILENT_ONE;
    end
  end

  assign down = !link_up || port_silent_q == SILENT_END;

  // ==========================================================================
  // Transmit
  // ==========================================================================
  nkr_link_tx u_tx (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (port_clear),
      .go         (go),
      .go_frame   (go_frame),
      .go_replay  (go_replay),
      .go_vc      (go_vc),
      .go_seq     (go_seq),
      .go_common  (go_common),
      .busy       (tx_busy),
      .stage_len  (stage_len),
      .stage_last (stage_last),
      .stage_start(stage_start),
      .stage_crc  (stage_crc),
      .stage_take (stage_take),
      .stage_read (stage_read),
      .stage_data (stage_data),
      .line_valid (tx_valid),
      .line_ctrl  (tx_ctrl),
      .line_data  (tx_data)
  );

endmodule
