// ============================================================================
// pnr_link_rx.v  Layout top of the receive pipeline of one tree port
// ============================================================================

// The line inputs carry the names of the upward port of link, so that
// nkr.sdc gives them the chip budgets. The other ports keep the names of
// nkr_link_rx and get the register budgets of unit ports.
module pnr_link_rx (
    input          clk,
    input          rst_n,
    input          clear,
    // Line
    input          up_rx_valid,
    input          up_rx_ctrl,
    input  [255:0] up_rx_data,
    // Payload writes into the receive buffers
    output         wr_en_s4,
    output         wr_vc_s4,
    output [  3:0] wr_beat_s4,
    output [255:0] wr_data_s4,
    // Units, one a cycle at most
    output         unit_valid_s4,
    output         unit_good_s4,
    output         unit_frame_s4,
    output [ 79:0] unit_header_s4
);

  nkr_link_rx u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .line_valid    (up_rx_valid),
      .line_ctrl     (up_rx_ctrl),
      .line_data     (up_rx_data),
      .wr_en_s4      (wr_en_s4),
      .wr_vc_s4      (wr_vc_s4),
      .wr_beat_s4    (wr_beat_s4),
      .wr_data_s4    (wr_data_s4),
      .unit_valid_s4 (unit_valid_s4),
      .unit_good_s4  (unit_good_s4),
      .unit_frame_s4 (unit_frame_s4),
      .unit_header_s4(unit_header_s4)
  );

endmodule
