// ============================================================================
// pnr_link_port.v  Layout top of one tree port of link
// ============================================================================

// The ports carry the names of the link ports that the parent port of link
// drives and takes, so that nkr.sdc gives each the budget it has in link.
module pnr_link_port (
    input          clk,
    input          rst_n,
    input          link_enable,
    // Line
    output         up_tx_valid,
    output         up_tx_ctrl,
    output [255:0] up_tx_data,
    input          up_rx_valid,
    input          up_rx_ctrl,
    input  [255:0] up_rx_data,
    // Upward streams
    input          gram_up_valid,
    input  [255:0] gram_up_data,
    input          gram_up_last,
    output         lnk_up_gram_ready,
    input          post_up_valid,
    input  [255:0] post_up_data,
    input          post_up_last,
    output         lnk_up_det_ready,
    // Downward streams
    output         lnk_up_inv_valid,
    output [255:0] lnk_up_inv_data,
    output         lnk_up_inv_last,
    input          wgen_up_inv_ready,
    output         lnk_up_dl_valid,
    output [255:0] lnk_up_dl_data,
    output         lnk_up_dl_last,
    input          dl_up_dl_ready,
    // Status
    output [  1:0] port_state,
    output         port_link_up,
    output         port_down,
    output         port_crc_error,
    output         port_replay,
    output         port_link_down,
    output         port_stale
);

  nkr_link_port u_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (link_enable),
      .tx_valid (up_tx_valid),
      .tx_ctrl  (up_tx_ctrl),
      .tx_data  (up_tx_data),
      .rx_valid (up_rx_valid),
      .rx_ctrl  (up_rx_ctrl),
      .rx_data  (up_rx_data),
      .in_valid ({post_up_valid, gram_up_valid}),
      .in_data  ({post_up_data, gram_up_data}),
      .in_last  ({post_up_last, gram_up_last}),
      .in_abort (2'b00),
      .in_ready ({lnk_up_det_ready, lnk_up_gram_ready}),
      .out_valid({lnk_up_dl_valid, lnk_up_inv_valid}),
      .out_data ({lnk_up_dl_data, lnk_up_inv_data}),
      .out_last ({lnk_up_dl_last, lnk_up_inv_last}),
      .out_ready({dl_up_dl_ready, wgen_up_inv_ready}),
      .state    (port_state),
      .link_up  (port_link_up),
      .down     (port_down),
      .crc_error(port_crc_error),
      .replay   (port_replay),
      .link_down(port_link_down),
      .stale    (port_stale)
  );

endmodule
