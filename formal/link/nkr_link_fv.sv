// ============================================================================
// nkr_link_fv.sv  Formal harness for the tree port credits and replay
// ============================================================================

module nkr_link_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        clear,
    input logic        unit_valid,
    input logic        unit_good,
    input logic        unit_frame,
    input logic [79:0] unit_header,
    input logic [ 1:0] rx_full,
    input logic [ 1:0] rx_release,
    input logic [ 1:0] stage_valid,
    input logic        tx_busy
);

  localparam logic [7:0] CREDITS = 8'd16;
  localparam logic [7:0] WINDOW = 8'd16;

  // ==========================================================================
  // Port control
  // ==========================================================================
  // The partner, the line and the buffers are free inputs, so every
  // property holds whatever the partner sends.
  logic [ 1:0] rx_commit;
  logic        rx_flush;
  logic        go;
  logic        go_frame;
  logic        go_replay;
  logic        go_vc;
  logic [ 7:0] go_seq;
  logic [47:0] go_common;
  logic [ 1:0] state;
  logic        link_up;
  logic        crc_error;
  logic        replay;
  logic        link_down;
  logic        stale;

  nkr_link_ctl u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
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
  // Start
  // ==========================================================================
  logic fv_started = 1'b0;

  always @(posedge clk) begin
    fv_started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge clk) fv_started || !rst_n);
  m_reset_once :
  assume property (@(posedge clk) !fv_started || rst_n);

  // ==========================================================================
  // Observed state
  // ==========================================================================
  wire [7:0] avail0 = u_dut.ctl_limit_q[0] - u_dut.ctl_used_q[0];
  wire [7:0] avail1 = u_dut.ctl_limit_q[1] - u_dut.ctl_used_q[1];
  wire [7:0] outstanding = u_dut.ctl_next_q - u_dut.ctl_base_q;
  wire [7:0] resend_ahead = u_dut.ctl_resend_q - u_dut.ctl_base_q;

  // Values of the cycle before, valid once a cycle without reset, clear or
  // flush has passed
  logic       fv_past_valid;
  logic [7:0] fv_past_base;
  logic [7:0] fv_past_outstanding;
  logic [7:0] fv_past_expect;
  logic [1:0] fv_past_commit;

  always @(posedge clk) begin
    fv_past_valid       <= rst_n && fv_started && !clear && !rx_flush;
    fv_past_base        <= u_dut.ctl_base_q;
    fv_past_outstanding <= outstanding;
    fv_past_expect      <= u_dut.ctl_expect_q;
    fv_past_commit      <= rx_commit;
  end

  wire       fv_run = fv_started && rst_n;
  wire [7:0] base_step = u_dut.ctl_base_q - fv_past_base;
  wire [7:0] expect_step = u_dut.ctl_expect_q - fv_past_expect;

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Credits seen by the transmitter never below zero or above the buffer
  a_credit0_bound :
  assert property (@(posedge clk) !fv_run || avail0 <= CREDITS);
  a_credit1_bound :
  assert property (@(posedge clk) !fv_run || avail1 <= CREDITS);

  // A frame is committed only into a channel with room
  a_commit_room :
  assert property (@(posedge clk) !fv_run || (rx_commit & rx_full) == 2'b00);

  // Replay pointers in order: base, resend, next, inside the window
  a_window_bound :
  assert property (@(posedge clk) !fv_run || outstanding <= WINDOW);
  a_resend_order :
  assert property (@(posedge clk) !fv_run || resend_ahead <= outstanding);

  // The acknowledged base only moves forward, and never past a sent frame
  a_ack_monotonic :
  assert property (@(posedge clk) !(fv_run && fv_past_valid) || base_step <= fv_past_outstanding);

  // The receiver takes the next sequence number only, and only with a commit
  a_expect_step :
  assert property (@(posedge clk) !(fv_run && fv_past_valid) || expect_step <= 8'd1);
  a_expect_commit :
  assert property (@(posedge clk) !(fv_run && fv_past_valid && expect_step == 8'd1) ||
      fv_past_commit != 2'b00);

  // A unit starts only on a free line
  a_go_when_free :
  assert property (@(posedge clk) !fv_run || !(go && tx_busy));

  // Nothing is sent by a cleared port
  a_clear_quiet :
  assert property (@(posedge clk) !fv_run || !(go && clear));

endmodule
