// ============================================================================
// nkr_link.v  Tree port unit, parent and two children
// ============================================================================

module nkr_link (
    input          clk,
    input          rst_n,
    // Role
    input          cfg_root,
    input          cfg_parent_en,
    input  [  1:0] cfg_child_en,
    // Port to the parent
    output         up_tx_valid,
    output         up_tx_ctrl,
    output [255:0] up_tx_data,
    input          up_rx_valid,
    input          up_rx_ctrl,
    input  [255:0] up_rx_data,
    // Port to child 0
    output         dn0_tx_valid,
    output         dn0_tx_ctrl,
    output [255:0] dn0_tx_data,
    input          dn0_rx_valid,
    input          dn0_rx_ctrl,
    input  [255:0] dn0_rx_data,
    // Port to child 1
    output         dn1_tx_valid,
    output         dn1_tx_ctrl,
    output [255:0] dn1_tx_data,
    input          dn1_rx_valid,
    input          dn1_rx_ctrl,
    input  [255:0] dn1_rx_data,
    // Upward Gram and detector streams to the parent
    input          gram_up_valid,
    input  [255:0] gram_up_data,
    input          gram_up_last,
    output         lnk_up_gram_ready,
    input          post_up_valid,
    input  [255:0] post_up_data,
    input          post_up_last,
    output         lnk_up_det_ready,
    // Inverse and downlink layer streams from the parent
    output         lnk_up_inv_valid,
    output [255:0] lnk_up_inv_data,
    output         lnk_up_inv_last,
    input          wgen_up_inv_ready,
    output         lnk_up_dl_valid,
    output [255:0] lnk_up_dl_data,
    output         lnk_up_dl_last,
    input          dl_up_dl_ready,
    // Gram and detector streams from the children
    output         lnk_c0_gram_valid,
    output [255:0] lnk_c0_gram_data,
    output         lnk_c0_gram_last,
    input          gram_c0_ready,
    output         lnk_c0_det_valid,
    output [255:0] lnk_c0_det_data,
    output         lnk_c0_det_last,
    input          post_c0_det_ready,
    output         lnk_c1_gram_valid,
    output [255:0] lnk_c1_gram_data,
    output         lnk_c1_gram_last,
    input          gram_c1_ready,
    output         lnk_c1_det_valid,
    output [255:0] lnk_c1_det_data,
    output         lnk_c1_det_last,
    input          post_c1_det_ready,
    // Inverse and downlink layer streams to both children
    input          inv_dn_valid,
    input  [255:0] inv_dn_data,
    input          inv_dn_last,
    output         lnk_dn_inv_ready,
    input          dl_dn_valid,
    input  [255:0] dl_dn_data,
    input          dl_dn_last,
    output         lnk_dn_dl_ready,
    // Status
    output [  3:0] lnk_link_up,
    output [  5:0] lnk_state,
    output [  2:0] lnk_stale_epoch,
    output [ 31:0] lnk_err,
    output [ 15:0] lnk_cnt
);

  `include "nkr_defs.vh"
  `include "nkr_link_defs.vh"

  localparam integer PORTS = 3;

  // ==========================================================================
  // Roles
  // ==========================================================================
  reg [PORTS-1:0] link_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_enable_q <= {PORTS{1'b0}};
    end else begin
      link_enable_q <= {cfg_child_en[1], cfg_child_en[0], cfg_parent_en && !cfg_root};
    end
  end

  // ==========================================================================
  // Downward broadcast
  // ==========================================================================
  // An inverse or downlink beat goes to every enabled child in the same
  // cycle, so it waits for the slowest child. A child port whose partner is
  // down is skipped, so a lost child never holds the stream. The choice is
  // made at the first beat of a packet, and a packet already under way is
  // cut only when the port cannot take its next beat.
  wire [1:0] dn0_in_ready;
  wire [1:0] dn1_in_ready;
  wire [PORTS-1:0] port_down;
  reg [1:0] dn_open_q;
  reg [1:0] dn0_skip_q;
  reg [1:0] dn1_skip_q;

  wire [1:0] dn_in_valid = {dl_dn_valid, inv_dn_valid};
  wire [1:0] dn_in_last = {dl_dn_last, inv_dn_last};
  wire [1:0] dn0_skip = dn0_skip_q | ({2{port_down[1]}} & (~dn_open_q | ~dn0_in_ready));
  wire [1:0] dn1_skip = dn1_skip_q | ({2{port_down[2]}} & (~dn_open_q | ~dn1_in_ready));

  wire [1:0] dn_ready = (dn0_in_ready | dn0_skip | {2{!link_enable_q[1]}}) &
      (dn1_in_ready | dn1_skip | {2{!link_enable_q[2]}}) & {2{|link_enable_q[2:1]}};
  wire [1:0] dn_take = dn_in_valid & dn_ready;
  wire [1:0] dn0_valid = dn_take & {2{link_enable_q[1]}} & ~dn0_skip;
  wire [1:0] dn1_valid = dn_take & {2{link_enable_q[2]}} & ~dn1_skip;

  // A packet cut after some of its beats went into a port is abandoned
  // there, so the port starts the next packet cleanly
  wire [1:0] dn0_abort = dn_take & dn_open_q & ~dn0_skip_q & dn0_skip;
  wire [1:0] dn1_abort = dn_take & dn_open_q & ~dn1_skip_q & dn1_skip;

  // Dropped packets are reported once, a cycle after their last beat. The
  // report is registered, because the broadcast inputs come through the
  // top-level fork and lnk_err goes out through the error gather.
  wire dn_drop = |(dn_take & dn_in_last &
      ((dn0_skip & {2{link_enable_q[1]}}) | (dn1_skip & {2{link_enable_q[2]}})));
  reg dn_drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_open_q  <= 2'b00;
      dn0_skip_q <= 2'b00;
      dn1_skip_q <= 2'b00;
      dn_drop_q  <= 1'b0;
    end else begin
      dn_drop_q  <= dn_drop;
      dn_open_q  <= (dn_open_q & ~dn_take) | (dn_take & ~dn_in_last);
      dn0_skip_q <= (dn0_skip_q & ~dn_take) | (dn_take & ~dn_in_last & dn0_skip);
      dn1_skip_q <= (dn1_skip_q & ~dn_take) | (dn_take & ~dn_in_last & dn1_skip);
    end
  end

  assign lnk_dn_inv_ready = dn_ready[0];
  assign lnk_dn_dl_ready  = dn_ready[1];

  // ==========================================================================
  // Ports
  // ==========================================================================
  wire [PORTS-1:0] port_link_up;
  wire [PORTS-1:0] port_crc_error;
  wire [PORTS-1:0] port_replay;
  wire [PORTS-1:0] port_link_down;
  wire [PORTS-1:0] port_stale;
  wire [      1:0] up_in_ready;
  wire [      1:0] up_out_valid;
  wire [    511:0] up_out_data;
  wire [      1:0] up_out_last;
  wire [      1:0] dn0_out_valid;
  wire [    511:0] dn0_out_data;
  wire [      1:0] dn0_out_last;
  wire [      1:0] dn1_out_valid;
  wire [    511:0] dn1_out_data;
  wire [      1:0] dn1_out_last;

  nkr_link_port u_up (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (link_enable_q[0]),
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
      .in_ready (up_in_ready),
      .out_valid(up_out_valid),
      .out_data (up_out_data),
      .out_last (up_out_last),
      .out_ready({dl_up_dl_ready, wgen_up_inv_ready}),
      .state    (lnk_state[1:0]),
      .link_up  (port_link_up[0]),
      .down     (port_down[0]),
      .crc_error(port_crc_error[0]),
      .replay   (port_replay[0]),
      .link_down(port_link_down[0]),
      .stale    (port_stale[0])
  );

  nkr_link_port u_dn0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (link_enable_q[1]),
      .tx_valid (dn0_tx_valid),
      .tx_ctrl  (dn0_tx_ctrl),
      .tx_data  (dn0_tx_data),
      .rx_valid (dn0_rx_valid),
      .rx_ctrl  (dn0_rx_ctrl),
      .rx_data  (dn0_rx_data),
      .in_valid (dn0_valid),
      .in_data  ({dl_dn_data, inv_dn_data}),
      .in_last  ({dl_dn_last, inv_dn_last}),
      .in_abort (dn0_abort),
      .in_ready (dn0_in_ready),
      .out_valid(dn0_out_valid),
      .out_data (dn0_out_data),
      .out_last (dn0_out_last),
      .out_ready({post_c0_det_ready, gram_c0_ready}),
      .state    (lnk_state[3:2]),
      .link_up  (port_link_up[1]),
      .down     (port_down[1]),
      .crc_error(port_crc_error[1]),
      .replay   (port_replay[1]),
      .link_down(port_link_down[1]),
      .stale    (port_stale[1])
  );

  nkr_link_port u_dn1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (link_enable_q[2]),
      .tx_valid (dn1_tx_valid),
      .tx_ctrl  (dn1_tx_ctrl),
      .tx_data  (dn1_tx_data),
      .rx_valid (dn1_rx_valid),
      .rx_ctrl  (dn1_rx_ctrl),
      .rx_data  (dn1_rx_data),
      .in_valid (dn1_valid),
      .in_data  ({dl_dn_data, inv_dn_data}),
      .in_last  ({dl_dn_last, inv_dn_last}),
      .in_abort (dn1_abort),
      .in_ready (dn1_in_ready),
      .out_valid(dn1_out_valid),
      .out_data (dn1_out_data),
      .out_last (dn1_out_last),
      .out_ready({post_c1_det_ready, gram_c1_ready}),
      .state    (lnk_state[5:4]),
      .link_up  (port_link_up[2]),
      .down     (port_down[2]),
      .crc_error(port_crc_error[2]),
      .replay   (port_replay[2]),
      .link_down(port_link_down[2]),
      .stale    (port_stale[2])
  );

  // ==========================================================================
  // Client outputs
  // ==========================================================================
  assign lnk_up_gram_ready = up_in_ready[0];
  assign lnk_up_det_ready  = up_in_ready[1];

  assign lnk_up_inv_valid  = up_out_valid[0];
  assign lnk_up_inv_data   = up_out_data[255:0];
  assign lnk_up_inv_last   = up_out_last[0];
  assign lnk_up_dl_valid   = up_out_valid[1];
  assign lnk_up_dl_data    = up_out_data[511:256];
  assign lnk_up_dl_last    = up_out_last[1];

  assign lnk_c0_gram_valid = dn0_out_valid[0];
  assign lnk_c0_gram_data  = dn0_out_data[255:0];
  assign lnk_c0_gram_last  = dn0_out_last[0];
  assign lnk_c0_det_valid  = dn0_out_valid[1];
  assign lnk_c0_det_data   = dn0_out_data[511:256];
  assign lnk_c0_det_last   = dn0_out_last[1];

  assign lnk_c1_gram_valid = dn1_out_valid[0];
  assign lnk_c1_gram_data  = dn1_out_data[255:0];
  assign lnk_c1_gram_last  = dn1_out_last[0];
  assign lnk_c1_det_valid  = dn1_out_valid[1];
  assign lnk_c1_det_data   = dn1_out_data[511:256];
  assign lnk_c1_det_last   = dn1_out_last[1];

  // ==========================================================================
  // Status
  // ==========================================================================
  assign lnk_link_up       = {1'b0, port_link_up};
  assign lnk_stale_epoch   = port_stale;

  wire unused_up_down = port_down[0];

  reg [NKR_ERR_W-1:0] link_err;
  reg [NKR_CNT_W-1:0] link_cnt;

  always @(*) begin
    link_err                    = {NKR_ERR_W{1'b0}};
    link_err[NKR_ERR_LINK_CRC]  = |port_crc_error;
    link_err[NKR_ERR_REPLAY]    = |port_replay;
    link_err[NKR_ERR_LINK_DOWN] = |port_link_down || dn_drop_q;
    link_cnt                    = {NKR_CNT_W{1'b0}};
    link_cnt[NKR_CNT_CRC]       = |port_crc_error;
    link_cnt[NKR_CNT_REPLAY]    = |port_replay;
  end

  assign lnk_err = link_err;
  assign lnk_cnt = link_cnt;

endmodule
