// ============================================================================
// nkr_link_chk.sv  Bound checker for one tree port
// ============================================================================

module nkr_link_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       enable,
    input logic [1:0] state,
    input logic [1:0] in_ready,
    input logic [1:0] out_valid,
    input logic       tx_valid,
    input logic [7:0] next_seq,
    input logic [7:0] base_seq,
    input logic [7:0] resend_seq,
    input logic [7:0] expect_seq,
    input logic [7:0] used0,
    input logic [7:0] used1,
    input logic [7:0] limit0,
    input logic [7:0] limit1,
    input logic [4:0] occupancy0,
    input logic [4:0] occupancy1,
    input logic [1:0] commit,
    input logic [1:0] full,
    input logic       flush,
    input logic       go,
    input logic       tx_busy,
    input logic       rx_valid,
    input logic       rx_ctrl,
    input logic       rx_write,
    input logic       replay,
    input logic       slot_start
);

  localparam int CREDITS = 16;
  localparam int WINDOW = 16;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // The checks wait for the first reset, because the state before it is the
  // random power-up state. reset_seen is checker state with its own initial
  // value, so it does not depend on the initial-state randomization.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic in_reset_q;
  logic checks_off;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  assign checks_off = !reset_seen || in_reset_q;

  default clocking @(posedge clk);
  endclocking

  default disable iff (checks_off);

  // Nothing is taken, offered or sent in reset
  a_reset_closed :
  assert property (disable iff (1'b0) reset_seen && in_reset_q |->
                   in_ready == 2'b00 && out_valid == 2'b00 && !tx_valid && state == 2'd0);

  a_disabled_closed :
  assert property (!enable |=> in_ready == 2'b00 && !go);

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  logic [7:0] avail0;
  logic [7:0] avail1;
  logic [7:0] outstanding;
  logic [7:0] resend_ahead;

  assign avail0       = limit0 - used0;
  assign avail1       = limit1 - used1;
  assign outstanding  = next_seq - base_seq;
  assign resend_ahead = resend_seq - base_seq;

  a_credit0_bound :
  assert property (int'(avail0) <= CREDITS);

  a_credit1_bound :
  assert property (int'(avail1) <= CREDITS);

  a_rx_occupancy0 :
  assert property (int'(occupancy0) <= CREDITS);

  a_rx_occupancy1 :
  assert property (int'(occupancy1) <= CREDITS);

  a_commit_room :
  assert property ((commit & full) == 2'b00);

  // --------------------------------------------------------------------------
  // Replay pointers
  // --------------------------------------------------------------------------
  a_window_bound :
  assert property (int'(outstanding) <= WINDOW);

  a_resend_order :
  assert property (resend_ahead <= outstanding);

  // --------------------------------------------------------------------------
  // Acknowledgement
  // --------------------------------------------------------------------------
  logic [7:0] base_step;
  logic [7:0] expect_step;

  assign base_step   = base_seq - $past(base_seq);
  assign expect_step = expect_seq - $past(expect_seq);

  a_ack_monotonic :
  assert property (!$past(flush) && enable && $past(enable) |-> base_step <= $past(outstanding));

  a_expect_step :
  assert property (!$past(flush) && enable && $past(enable) |-> expect_step <= 8'd1);

  a_expect_commit :
  assert property (!$past(flush) && enable && $past(enable) && expect_step == 8'd1 |->
                   $past(commit) != 2'b00);

  a_go_when_free :
  assert property (go |-> !tx_busy);

  // --------------------------------------------------------------------------
  // Sessions
  // --------------------------------------------------------------------------
  // A flush leaves no frame of the old session to read, and no frame is
  // accepted in the cycle of a flush
  a_flush_empties :
  assert property (flush |=> occupancy0 == 5'd0 && occupancy1 == 5'd0);

  a_commit_not_flush :
  assert property (commit != 2'b00 |-> !flush);

  // --------------------------------------------------------------------------
  // Receive buffer writes
  // --------------------------------------------------------------------------
  // A buffer write is the payload beat that arrived on the line five clocks
  // earlier. The history is reset with the port and the check also runs in
  // reset, because the buffer RAM has no reset and keeps whatever is written.
  logic [4:0] payload_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_seen_q <= '0;
    end else begin
      payload_seen_q <= {payload_seen_q[3:0], rx_valid && !rx_ctrl};
    end
  end

  a_write_from_line :
  assert property (disable iff (!reset_seen) rx_write |-> payload_seen_q[4]);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_credit_empty :
  cover property (state == 2'd3 && avail1 == 8'd0);

  c_window_full :
  cover property (int'(outstanding) == WINDOW);

  c_replay :
  cover property (resend_ahead < outstanding);

  c_flush_up :
  cover property (flush && state == 2'd3);

  // Frames sent before the last slot start and not yet acknowledged
  logic       before_open_q;
  logic [7:0] boundary_q;
  logic [7:0] before_left;

  assign before_left = boundary_q - base_seq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_open_q <= 1'b0;
      boundary_q    <= '0;
    end else if (slot_start && outstanding != 8'd0) begin
      before_open_q <= 1'b1;
      boundary_q    <= next_seq;
    end else if (before_left == 8'd0 || int'(before_left) > WINDOW) begin
      before_open_q <= 1'b0;
    end
  end

  c_replay_across_slot :
  cover property (before_open_q && replay);

endmodule

bind nkr_link_port nkr_link_chk u_link_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (enable),
    .state     (state),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .tx_valid  (tx_valid),
    .next_seq  (u_ctl.ctl_next_q),
    .base_seq  (u_ctl.ctl_base_q),
    .resend_seq(u_ctl.ctl_resend_q),
    .expect_seq(u_ctl.ctl_expect_q),
    .used0     (u_ctl.ctl_used_q[0]),
    .used1     (u_ctl.ctl_used_q[1]),
    .limit0    (u_ctl.ctl_limit_q[0]),
    .limit1    (u_ctl.ctl_limit_q[1]),
    .occupancy0(rx_occupancy[4:0]),
    .occupancy1(rx_occupancy[9:5]),
    .commit    (rx_commit),
    .full      (rx_full),
    .flush     (rx_flush),
    .go        (go),
    .tx_busy   (tx_busy),
    .rx_valid  (rx_valid),
    .rx_ctrl   (rx_ctrl),
    .rx_write  (wr_en),
    .replay    (replay),
`ifdef NKR_TOP_BINDS
    // Upward reference to the chip that holds this port
    .slot_start(nkr_top.ing_slot_start)
`else
    .slot_start(1'b0)
`endif
);

