// ============================================================================
// pnr_link_tx.v  Layout top of the transmit side of one tree port
// ============================================================================

// The line outputs carry the names of the upward port of link, so that
// nkr.sdc gives them the chip budgets. The other ports keep the names of
// nkr_link_tx and get the register budgets of unit ports.
module pnr_link_tx (
    input          clk,
    input          rst_n,
    input          clear,
    // Unit start
    input          go,
    input          go_frame,
    input          go_replay,
    input          go_vc,
    input  [  7:0] go_seq,
    input  [ 47:0] go_common,
    output         busy,
    // Staged frames
    input  [  7:0] stage_len,
    input  [ 29:0] stage_last,
    input  [  1:0] stage_start,
    input  [ 63:0] stage_crc,
    output [  1:0] stage_take,
    output [  1:0] stage_read,
    input  [511:0] stage_data,
    // Line
    output         up_tx_valid,
    output         up_tx_ctrl,
    output [255:0] up_tx_data
);

  nkr_link_tx u_tx (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .go         (go),
      .go_frame   (go_frame),
      .go_replay  (go_replay),
      .go_vc      (go_vc),
      .go_seq     (go_seq),
      .go_common  (go_common),
      .busy       (busy),
      .stage_len  (stage_len),
      .stage_last (stage_last),
      .stage_start(stage_start),
      .stage_crc  (stage_crc),
      .stage_take (stage_take),
      .stage_read (stage_read),
      .stage_data (stage_data),
      .line_valid (up_tx_valid),
      .line_ctrl  (up_tx_ctrl),
      .line_data  (up_tx_data)
  );

endmodule
