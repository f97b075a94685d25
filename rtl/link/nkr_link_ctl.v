// ============================================================================
// nkr_link_ctl.v  Tree port session, sequence and credit control
// ============================================================================

module nkr_link_ctl (
    input             clk,
    input             rst_n,
    input             clear,
    // Received units
    input             unit_valid,
    input             unit_good,
    input             unit_frame,
    input      [79:0] unit_header,
    // Receive buffers
    input      [ 1:0] rx_full,
    input      [ 1:0] rx_release,
    output     [ 1:0] rx_commit,
    output            rx_flush,
    // Staged frames
    input      [ 1:0] stage_valid,
    // Transmit
    input             tx_busy,
    output            go,
    output            go_frame,
    output            go_replay,
    output            go_vc,
    output     [ 7:0] go_seq,
    output     [47:0] go_common,
    // Status
    output     [ 1:0] state,
    output            link_up,
    output reg        crc_error,
    output reg        replay,
    output reg        link_down,
    output reg        stale
);

  `include "nkr_link_defs.vh"

  localparam [NKR_LINK_SEQ_W-1:0] SEQ_ONE = 1;
  localparam integer QUIET_END_INT = NKR_LINK_QUIET_CYC - 1;
  localparam integer REPEAT_END_INT = NKR_LINK_HELLO_CYC - 1;
  localparam integer STATUS_END_INT = NKR_LINK_STATUS_CYC - 1;
  localparam integer REPLAY_END_INT = NKR_LINK_REPLAY_CYC - 1;
  localparam integer DOWN_END_INT = NKR_LINK_DOWN_CYC - 1;
  localparam [NKR_LINK_SEQ_W-1:0] WINDOW = NKR_LINK_WINDOW_MAX[NKR_LINK_SEQ_W-1:0];
  localparam [NKR_LINK_SEQ_W-1:0] SEQ_HALF = NKR_LINK_SEQ_HALF[NKR_LINK_SEQ_W-1:0];
  localparam [NKR_LINK_CRED_W-1:0] CREDITS = NKR_LINK_CREDITS[NKR_LINK_CRED_W-1:0];
  localparam [NKR_LINK_CRED_W-1:0] CREDITS_MORE = CREDITS + 1'b1;
  localparam [NKR_LINK_TIMER_W-1:0] QUIET_END = QUIET_END_INT[NKR_LINK_TIMER_W-1:0];
  localparam [NKR_LINK_TIMER_W-1:0] REPEAT_END = REPEAT_END_INT[NKR_LINK_TIMER_W-1:0];
  localparam [NKR_LINK_TIMER_W-1:0] STATUS_END = STATUS_END_INT[NKR_LINK_TIMER_W-1:0];
  localparam [NKR_LINK_TIMER_W-1:0] REPLAY_END = REPLAY_END_INT[NKR_LINK_TIMER_W-1:0];
  localparam [NKR_LINK_TIMER_W-1:0] DOWN_END = DOWN_END_INT[NKR_LINK_TIMER_W-1:0];
  localparam [NKR_LINK_TIMER_W-1:0] TIMER_ONE = 1;

  // ==========================================================================
  // State
  // ==========================================================================
  reg  [                 1:0] ctl_state_q;
  reg  [NKR_LINK_EPOCH_W-1:0] ctl_epoch_q;
  reg                         ctl_partner_valid_q;
  reg  [NKR_LINK_EPOCH_W-1:0] ctl_partner_q;
  reg  [  NKR_LINK_SEQ_W-1:0] ctl_next_q;
  reg  [  NKR_LINK_SEQ_W-1:0] ctl_base_q;
  reg  [  NKR_LINK_SEQ_W-1:0] ctl_resend_q;
  reg  [ NKR_LINK_CRED_W-1:0] ctl_used_q                                    [0:1];
  reg  [ NKR_LINK_CRED_W-1:0] ctl_limit_q                                   [0:1];
  reg  [  NKR_LINK_SEQ_W-1:0] ctl_expect_q;
  reg  [ NKR_LINK_CRED_W-1:0] ctl_freed_q                                   [0:1];
  reg                         ctl_nack_pend_q;
  reg                         ctl_owe_nack_q;
  reg                         ctl_owe_init_ack_q;
  reg                         ctl_news_q;
  reg                         ctl_init_due_q;
  reg                         ctl_hello_due_q;
  reg                         ctl_status_due_q;
  reg  [NKR_LINK_TIMER_W-1:0] ctl_phase_timer_q;
  reg  [NKR_LINK_TIMER_W-1:0] ctl_status_timer_q;
  reg  [NKR_LINK_TIMER_W-1:0] ctl_replay_timer_q;
  reg  [NKR_LINK_TIMER_W-1:0] ctl_down_timer_q;

  wire                        ctl_quiet = ctl_state_q == NKR_LINK_S_QUIET;
  wire                        ctl_listen = ctl_state_q == NKR_LINK_S_LISTEN;
  wire                        ctl_sync = ctl_state_q == NKR_LINK_S_SYNC;
  wire                        ctl_up = ctl_state_q == NKR_LINK_S_UP;
  wire                        ctl_active = ctl_sync || ctl_up;

  assign state   = ctl_state_q;
  assign link_up = ctl_up;

  // ==========================================================================
  // Received unit fields
  // ==========================================================================
  wire [NKR_LINK_TYPE_W-1:0] unit_type = unit_header[NKR_LINK_TYPE_LSB+:NKR_LINK_TYPE_W];
  wire unit_src_valid = unit_header[NKR_LINK_SRC_V_BIT];
  wire unit_dst_valid = unit_header[NKR_LINK_DST_V_BIT];
  wire [NKR_LINK_EPOCH_W-1:0] unit_src = unit_header[NKR_LINK_SRC_LSB+:NKR_LINK_EPOCH_W];
  wire [NKR_LINK_EPOCH_W-1:0] unit_dst = unit_header[NKR_LINK_DST_LSB+:NKR_LINK_EPOCH_W];
  wire [NKR_LINK_SEQ_W-1:0] unit_ack = unit_header[NKR_LINK_ACK_LSB+:NKR_LINK_SEQ_W];
  wire [NKR_LINK_CRED_W-1:0] unit_limit0 = unit_header[NKR_LINK_LIMIT0_LSB+:NKR_LINK_CRED_W];
  wire [NKR_LINK_CRED_W-1:0] unit_limit1 = unit_header[NKR_LINK_LIMIT1_LSB+:NKR_LINK_CRED_W];
  wire [NKR_LINK_SEQ_W-1:0] unit_seq = unit_header[NKR_LINK_SEQ_LSB+:NKR_LINK_SEQ_W];
  wire unit_vc = unit_header[NKR_LINK_VC_BIT];

  wire unused_header = ^{unit_header[7:6], unit_header[79:57]};

  // ==========================================================================
  // Unit decision
  // ==========================================================================
  wire take = unit_valid && ctl_active;
  wire take_good = take && unit_good;
  wire is_hello = unit_type == NKR_LINK_T_HELLO;
  wire is_init = unit_type == NKR_LINK_T_INIT && unit_src_valid;
  wire is_nack = unit_type == NKR_LINK_T_NACK;
  wire new_session = take_good && is_init && (!ctl_partner_valid_q || unit_src != ctl_partner_q);

  // Session registers as they stand after a flush in this cycle
  wire [NKR_LINK_EPOCH_W-1:0] partner_now = new_session ? unit_src : ctl_partner_q;
  wire partner_valid_now = new_session || ctl_partner_valid_q;
  wire [NKR_LINK_SEQ_W-1:0] next_now = new_session ? {NKR_LINK_SEQ_W{1'b0}} : ctl_next_q;
  wire [NKR_LINK_SEQ_W-1:0] base_now = new_session ? {NKR_LINK_SEQ_W{1'b0}} : ctl_base_q;
  wire [NKR_LINK_SEQ_W-1:0] expect_now = new_session ? {NKR_LINK_SEQ_W{1'b0}} : ctl_expect_q;
  wire [NKR_LINK_CRED_W-1:0] used0_now = new_session ? {NKR_LINK_CRED_W{1'b0}} : ctl_used_q[0];
  wire [NKR_LINK_CRED_W-1:0] used1_now = new_session ? {NKR_LINK_CRED_W{1'b0}} : ctl_used_q[1];

  wire in_session = take_good && !is_hello && partner_valid_now && unit_src_valid &&
      unit_src == partner_now && unit_dst_valid && unit_dst == ctl_epoch_q;


  wire fields_good;
  wire session_unit = in_session && fields_good;
  wire field_error = in_session && !fields_good;

  wire [NKR_LINK_SEQ_W-1:0] seq_ahead = unit_seq - expect_now;
  wire frame_unit = session_unit && unit_frame;
  wire frame_next = frame_unit && seq_ahead == {NKR_LINK_SEQ_W{1'b0}};
  wire frame_overflow = frame_next && rx_full[unit_vc];
  wire accept = frame_next && !rx_full[unit_vc];
  wire frame_gap = frame_unit && seq_ahead != {NKR_LINK_SEQ_W{1'b0}} && seq_ahead < SEQ_HALF;
  wire frame_duplicate = frame_unit && seq_ahead >= SEQ_HALF;
  wire bad_frame = take && !unit_good && unit_frame;
  wire want_nack = (frame_gap || (bad_frame && ctl_partner_valid_q)) && !ctl_nack_pend_q;

  assign rx_commit = {accept && unit_vc, accept && !unit_vc};
  assign rx_flush  = new_session;

  // ==========================================================================
  // Transmit choice
  // ==========================================================================
  wire [NKR_LINK_SEQ_W-1:0] outstanding = ctl_next_q - ctl_base_q;
  wire [NKR_LINK_CRED_W-1:0] avail0 = ctl_limit_q[0] - ctl_used_q[0];
  wire [NKR_LINK_CRED_W-1:0] avail1 = ctl_limit_q[1] - ctl_used_q[1];
  wire window_open = outstanding < WINDOW;
  wire free = !tx_busy && !clear;

  wire send_nack = free && ctl_owe_nack_q && ctl_partner_valid_q;
  wire send_init_ack = free && !send_nack && ctl_owe_init_ack_q;
  wire send_init = free && !send_nack && !send_init_ack && ctl_sync && ctl_init_due_q;
  wire control_first = send_nack || send_init_ack || send_init;
  wire send_news = free && !control_first && ctl_news_q && ctl_partner_valid_q && ctl_active;
  wire send_replay = free && !control_first && !send_news && ctl_up && ctl_resend_q != ctl_next_q;
  wire frame_turn = free && !control_first && !send_news && !send_replay && ctl_up && window_open;
  wire send_new0 = frame_turn && stage_valid[0] && avail0 != {NKR_LINK_CRED_W{1'b0}};
  wire send_new1 = frame_turn && !send_new0 && stage_valid[1] && avail1 != {NKR_LINK_CRED_W{1'b0}};
  wire frame_sent = send_replay || send_new0 || send_new1;
  wire send_hello = free && ctl_listen && ctl_hello_due_q;
  wire send_status = free && !control_first && !send_news && !frame_sent && ctl_status_due_q &&
      ctl_partner_valid_q && ctl_active;

  // Acknowledgement and credit limits must lie inside their windows. A frame
  // started in this cycle already counts against the new limit, so a limit
  // that moved backwards can never leave the credit count negative.
  wire [NKR_LINK_SEQ_W-1:0] ack_ahead = unit_ack - base_now;
  wire [NKR_LINK_SEQ_W-1:0] outstanding_now = next_now - base_now;
  wire [NKR_LINK_CRED_W-1:0] limit0_room = unit_limit0 - used0_now;
  wire [NKR_LINK_CRED_W-1:0] limit1_room = unit_limit1 - used1_now;
  wire send0_counted = send_new0 && !new_session;
  wire send1_counted = send_new1 && !new_session;
  wire limit0_good = send0_counted ?
      limit0_room != {NKR_LINK_CRED_W{1'b0}} && limit0_room <= CREDITS_MORE :
      limit0_room <= CREDITS;
  wire limit1_good = send1_counted ?
      limit1_room != {NKR_LINK_CRED_W{1'b0}} && limit1_room <= CREDITS_MORE :
      limit1_room <= CREDITS;

  assign fields_good = ack_ahead <= outstanding_now && limit0_good && limit1_good;

  wire [NKR_LINK_TYPE_W-1:0] send_type = send_nack ? NKR_LINK_T_NACK :
      send_init_ack ? NKR_LINK_T_INIT_ACK : send_init ? NKR_LINK_T_INIT :
      frame_sent ? NKR_LINK_T_FRAME : send_hello ? NKR_LINK_T_HELLO : NKR_LINK_T_STATUS;

  wire carries_fields = ctl_partner_valid_q && !send_hello;
  wire [NKR_LINK_CRED_W-1:0] limit0_out = ctl_freed_q[0] + CREDITS;
  wire [NKR_LINK_CRED_W-1:0] limit1_out = ctl_freed_q[1] + CREDITS;

  assign go = control_first || send_news || frame_sent || send_hello || send_status;
  assign go_frame = frame_sent;
  assign go_replay = send_replay;
  assign go_vc = send_new1;
  assign go_seq = send_replay ? ctl_resend_q : ctl_next_q;
  assign go_common = {
    carries_fields ? limit1_out : {NKR_LINK_CRED_W{1'b0}},
    carries_fields ? limit0_out : {NKR_LINK_CRED_W{1'b0}},
    carries_fields ? ctl_expect_q : {NKR_LINK_SEQ_W{1'b0}},
    carries_fields ? ctl_partner_q : {NKR_LINK_EPOCH_W{1'b0}},
    ctl_active && !send_hello ? ctl_epoch_q : {NKR_LINK_EPOCH_W{1'b0}},
    2'b00,
    carries_fields,
    ctl_active && !send_hello,
    send_type
  };

  // ==========================================================================
  // Sequence pointers
  // ==========================================================================
  wire new_frame = send_new0 || send_new1;
  wire replay_timeout = ctl_up && outstanding != {NKR_LINK_SEQ_W{1'b0}} &&
      ctl_replay_timer_q == REPLAY_END;
  wire nack_taken = session_unit && is_nack;
  wire go_back = nack_taken || replay_timeout;

  wire [NKR_LINK_SEQ_W-1:0] base_next = session_unit ? unit_ack : ctl_base_q;
  wire [NKR_LINK_SEQ_W-1:0] frame_step = {{(NKR_LINK_SEQ_W - 1) {1'b0}}, frame_sent};
  wire [NKR_LINK_SEQ_W-1:0] resend_step = ctl_resend_q + frame_step;
  wire [NKR_LINK_SEQ_W-1:0] resend_ahead = ctl_resend_q - ctl_base_q + frame_step;

  // A flush in the same cycle overrides the pointers, so the acknowledgement
  // is measured from the old base here
  wire [NKR_LINK_SEQ_W-1:0] acked_ahead = session_unit ? ack_ahead : {NKR_LINK_SEQ_W{1'b0}};
  wire [NKR_LINK_SEQ_W-1:0] resend_next = go_back ? base_next :
      resend_ahead < acked_ahead ? base_next : resend_step;
  wire base_moved = base_next != ctl_base_q;
  wire base_resent = send_replay && ctl_resend_q == ctl_base_q;

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_state_q         <= NKR_LINK_S_QUIET;
      ctl_epoch_q         <= {NKR_LINK_EPOCH_W{1'b0}};
      ctl_partner_valid_q <= 1'b0;
      ctl_partner_q       <= {NKR_LINK_EPOCH_W{1'b0}};
      ctl_next_q          <= {NKR_LINK_SEQ_W{1'b0}};
      ctl_base_q          <= {NKR_LINK_SEQ_W{1'b0}};
      ctl_resend_q        <= {NKR_LINK_SEQ_W{1'b0}};
      ctl_used_q[0]       <= {NKR_LINK_CRED_W{1'b0}};
      ctl_used_q[1]       <= {NKR_LINK_CRED_W{1'b0}};
      ctl_limit_q[0]      <= CREDITS;
      ctl_limit_q[1]      <= CREDITS;
      ctl_expect_q        <= {NKR_LINK_SEQ_W{1'b0}};
      ctl_freed_q[0]      <= {NKR_LINK_CRED_W{1'b0}};
      ctl_freed_q[1]      <= {NKR_LINK_CRED_W{1'b0}};
      ctl_nack_pend_q     <= 1'b0;
      ctl_owe_nack_q      <= 1'b0;
      ctl_owe_init_ack_q  <= 1'b0;
      ctl_news_q          <= 1'b0;
      ctl_init_due_q      <= 1'b0;
      ctl_hello_due_q     <= 1'b0;
      ctl_status_due_q    <= 1'b0;
      ctl_phase_timer_q   <= {NKR_LINK_TIMER_W{1'b0}};
      ctl_status_timer_q  <= {NKR_LINK_TIMER_W{1'b0}};
      ctl_replay_timer_q  <= {NKR_LINK_TIMER_W{1'b0}};
      ctl_down_timer_q    <= {NKR_LINK_TIMER_W{1'b0}};
      crc_error           <= 1'b0;
      replay              <= 1'b0;
      link_down           <= 1'b0;
      stale               <= 1'b0;
    end else if (clear) begin
      ctl_state_q         <= NKR_LINK_S_QUIET;
      ctl_epoch_q         <= {NKR_LINK_EPOCH_W{1'b0}};
      ctl_partner_valid_q <= 1'b0;
      ctl_partner_q       <= {NKR_LINK_EPOCH_W{1'b0}};
      ctl_next_q          <= {NKR_LINK_SEQ_W{1'b0}};
      ctl_base_q          <= {NKR_LINK_SEQ_W{1'b0}};
      ctl_resend_q        <= {NKR_LINK_SEQ_W{1'b0}};
      ctl_used_q[0]       <= {NKR_LINK_CRED_W{1'b0}};
      ctl_used_q[1]       <= {NKR_LINK_CRED_W{1'b0}};
      ctl_limit_q[0]      <= CREDITS;
      ctl_limit_q[1]      <= CREDITS;
      ctl_expect_q        <= {NKR_LINK_SEQ_W{1'b0}};
      ctl_freed_q[0]      <= {NKR_LINK_CRED_W{1'b0}};
      ctl_freed_q[1]      <= {NKR_LINK_CRED_W{1'b0}};
      ctl_nack_pend_q     <= 1'b0;
      ctl_owe_nack_q      <= 1'b0;
      ctl_owe_init_ack_q  <= 1'b0;
      ctl_news_q          <= 1'b0;
      ctl_init_due_q      <= 1'b0;
      ctl_hello_due_q     <= 1'b0;
      ctl_status_due_q    <= 1'b0;
      ctl_phase_timer_q   <= {NKR_LINK_TIMER_W{1'b0}};
      ctl_status_timer_q  <= {NKR_LINK_TIMER_W{1'b0}};
      ctl_replay_timer_q  <= {NKR_LINK_TIMER_W{1'b0}};
      ctl_down_timer_q    <= {NKR_LINK_TIMER_W{1'b0}};
      crc_error           <= 1'b0;
      replay              <= 1'b0;
      link_down           <= 1'b0;
      stale               <= 1'b0;
    end else begin
      crc_error <= take && (!unit_good || field_error || frame_overflow);
      stale     <= take_good && unit_frame && !in_session;
      replay    <= go_back && ctl_up;

      // Phase and repeat timers
      case (ctl_state_q)
        NKR_LINK_S_QUIET: begin
          ctl_phase_timer_q <= ctl_phase_timer_q + TIMER_ONE;
          if (ctl_phase_timer_q == QUIET_END) begin
            ctl_state_q       <= NKR_LINK_S_LISTEN;
            ctl_phase_timer_q <= {NKR_LINK_TIMER_W{1'b0}};
            ctl_hello_due_q   <= 1'b1;
          end
        end
        NKR_LINK_S_LISTEN: begin
          if (ctl_phase_timer_q == REPEAT_END) begin
            ctl_phase_timer_q <= {NKR_LINK_TIMER_W{1'b0}};
            ctl_hello_due_q   <= 1'b1;
          end else begin
            ctl_phase_timer_q <= ctl_phase_timer_q + TIMER_ONE;
          end
          if (send_hello) begin
            ctl_hello_due_q <= 1'b0;
          end

          // The echo of the partner gives the new epoch
          if (unit_valid && unit_good) begin
            ctl_state_q       <= NKR_LINK_S_SYNC;
            ctl_epoch_q       <= unit_dst_valid ? unit_dst + 1'b1 : {NKR_LINK_EPOCH_W{1'b0}};
            ctl_phase_timer_q <= {NKR_LINK_TIMER_W{1'b0}};
            ctl_init_due_q    <= 1'b1;
            ctl_hello_due_q   <= 1'b0;
          end
        end
        default: begin
          if (ctl_phase_timer_q == REPEAT_END) begin
            ctl_phase_timer_q <= {NKR_LINK_TIMER_W{1'b0}};
            if (ctl_sync) begin
              ctl_init_due_q <= 1'b1;
            end
          end else begin
            ctl_phase_timer_q <= ctl_phase_timer_q + TIMER_ONE;
          end
          if (send_init) begin
            ctl_init_due_q    <= 1'b0;
            ctl_phase_timer_q <= {NKR_LINK_TIMER_W{1'b0}};
          end
        end
      endcase

      // Status timer
      if (go) begin
        ctl_status_timer_q <= {NKR_LINK_TIMER_W{1'b0}};
        ctl_status_due_q   <= 1'b0;
      end else if (ctl_status_timer_q == STATUS_END) begin
        ctl_status_due_q <= 1'b1;
      end else begin
        ctl_status_timer_q <= ctl_status_timer_q + TIMER_ONE;
      end

      // Link down timer
      if (ctl_quiet || (unit_valid && unit_good)) begin
        ctl_down_timer_q <= {NKR_LINK_TIMER_W{1'b0}};
        link_down        <= 1'b0;
      end else if (ctl_down_timer_q == DOWN_END) begin
        ctl_down_timer_q <= {NKR_LINK_TIMER_W{1'b0}};
        link_down        <= 1'b1;
      end else begin
        ctl_down_timer_q <= ctl_down_timer_q + TIMER_ONE;
        link_down        <= 1'b0;
      end

      // Outgoing units
      if (send_nack) begin
        ctl_owe_nack_q <= 1'b0;
      end
      if (send_init_ack) begin
        ctl_owe_init_ack_q <= 1'b0;
      end
      if (go && carries_fields) begin
        ctl_news_q <= 1'b0;
      end
      if (new_frame) begin
        ctl_next_q <= ctl_next_q + SEQ_ONE;
      end
      if (send_new0) begin
        ctl_used_q[0] <= ctl_used_q[0] + 1'b1;
      end
      if (send_new1) begin
        ctl_used_q[1] <= ctl_used_q[1] + 1'b1;
      end
      ctl_resend_q <= resend_next;

      // Replay timer
      if (outstanding == {NKR_LINK_SEQ_W{1'b0}} || base_moved || base_resent || go_back) begin
        ctl_replay_timer_q <= {NKR_LINK_TIMER_W{1'b0}};
      end else begin
        ctl_replay_timer_q <= ctl_replay_timer_q + TIMER_ONE;
      end

      // Released receive slots
      if (rx_release[0]) begin
        ctl_freed_q[0] <= ctl_freed_q[0] + 1'b1;
      end
      if (rx_release[1]) begin
        ctl_freed_q[1] <= ctl_freed_q[1] + 1'b1;
      end
      if (|rx_release) begin
        ctl_news_q <= 1'b1;
      end

      // Received units
      if (take && take_good && is_hello) begin
        if (ctl_partner_valid_q) begin
          ctl_news_q <= 1'b1;
        end else begin
          ctl_init_due_q <= 1'b1;
        end
      end

      if (take_good && is_init) begin
        ctl_owe_init_ack_q <= 1'b1;
      end

      if (want_nack) begin
        ctl_nack_pend_q <= 1'b1;
        ctl_owe_nack_q  <= 1'b1;
      end

      if (session_unit) begin
        ctl_state_q    <= NKR_LINK_S_UP;
        ctl_base_q     <= unit_ack;
        ctl_limit_q[0] <= unit_limit0;
        ctl_limit_q[1] <= unit_limit1;
      end

      if (accept) begin
        ctl_expect_q    <= ctl_expect_q + SEQ_ONE;
        ctl_nack_pend_q <= 1'b0;
        ctl_owe_nack_q  <= 1'b0;
        ctl_news_q      <= 1'b1;
      end

      if (frame_duplicate) begin
        ctl_news_q <= 1'b1;
      end

      // A new partner epoch flushes the session once
      if (new_session) begin
        ctl_partner_valid_q <= 1'b1;
        ctl_partner_q       <= unit_src;
        ctl_state_q         <= session_unit ? NKR_LINK_S_UP : NKR_LINK_S_SYNC;
        ctl_init_due_q      <= 1'b1;
        ctl_next_q          <= {NKR_LINK_SEQ_W{1'b0}};
        ctl_base_q          <= {NKR_LINK_SEQ_W{1'b0}};
        ctl_resend_q        <= {NKR_LINK_SEQ_W{1'b0}};
        ctl_used_q[0]       <= {NKR_LINK_CRED_W{1'b0}};
        ctl_used_q[1]       <= {NKR_LINK_CRED_W{1'b0}};
        ctl_limit_q[0]      <= session_unit ? unit_limit0 : CREDITS;
        ctl_limit_q[1]      <= session_unit ? unit_limit1 : CREDITS;
        ctl_expect_q        <= {NKR_LINK_SEQ_W{1'b0}};
        ctl_freed_q[0]      <= {NKR_LINK_CRED_W{1'b0}};
        ctl_freed_q[1]      <= {NKR_LINK_CRED_W{1'b0}};
        ctl_nack_pend_q     <= 1'b0;
        ctl_owe_nack_q      <= 1'b0;
        ctl_replay_timer_q  <= {NKR_LINK_TIMER_W{1'b0}};
        if (ctl_up) begin
          link_down <= 1'b1;
        end
      end
    end
  end

endmodule
