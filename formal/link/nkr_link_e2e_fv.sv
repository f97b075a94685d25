// ============================================================================
// nkr_link_e2e_fv.sv  Formal harness for tree port frame delivery
// ============================================================================

module nkr_link_e2e_fv (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] enable,
    input logic [1:0] a_in_valid,
    input logic [1:0] a_in_last,
    input logic [1:0] a_out_ready,
    input logic [1:0] b_in_valid,
    input logic [1:0] b_in_last,
    input logic [1:0] b_out_ready,
    input logic       drop_ab,
    input logic       flip_ab,
    input logic       drop_ba,
    input logic       flip_ba,
    input logic       pick_vc,
    input logic       pick_first,
    input logic       pick_second
);

  // ==========================================================================
  // Start and tracked beats
  // ==========================================================================
  // One reset at the start. Two beats of one channel of port A are marked
  // in data bits 0 and 1, the first and second tracked beat. Every other
  // payload bit is zero, so the payload is abstracted away.
  logic fv_started = 1'b0;
  logic fv_vc;
  logic fv_first_chosen;
  logic fv_second_chosen;

  always @(posedge clk) begin
    fv_started <= 1'b1;
    if (!fv_started) fv_vc <= pick_vc;
  end

  m_reset_first :
  assume property (@(posedge clk) fv_started || !rst_n);
  m_reset_once :
  assume property (@(posedge clk) !fv_started || rst_n);

  // The first session comes up without faults, clears or traffic, so that
  // the depth of the proof is spent in the session
  logic fv_up_seen;

  m_clean_start :
  assume property (@(posedge clk) fv_up_seen || enable == 2'b11 && !drop_ab && !flip_ab &&
      !drop_ba && !flip_ba && a_in_valid == 2'b00 && b_in_valid == 2'b00);

  logic [  1:0] a_in_ready;
  wire          fv_handed = a_in_valid[fv_vc] && a_in_ready[fv_vc];
  wire          fv_first_in = fv_handed && !fv_first_chosen && pick_first;
  wire          fv_second_in = fv_handed && fv_first_chosen && !fv_second_chosen && pick_second;
  wire  [255:0] fv_beat = {254'd0, fv_second_in, fv_first_in};
  wire  [511:0] a_in_data = fv_vc ? {fv_beat, 256'd0} : {256'd0, fv_beat};

  // ==========================================================================
  // Line faults
  // ==========================================================================
  // The lines lose any beat and flip bit 0 of at most one beat a unit. A
  // flipped payload bit stays within the bits the RAM stand-in keeps.
  logic a_tx_valid;
  logic a_tx_ctrl;
  logic b_tx_valid;
  logic b_tx_ctrl;
  logic fv_flipped_ab;
  logic fv_flipped_ba;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_flipped_ab <= 1'b0;
      fv_flipped_ba <= 1'b0;
    end else begin
      if (a_tx_valid) fv_flipped_ab <= flip_ab || (fv_flipped_ab && !a_tx_ctrl);
      if (b_tx_valid) fv_flipped_ba <= flip_ba || (fv_flipped_ba && !b_tx_ctrl);
    end
  end

  m_flip_ab :
  assume property (@(posedge clk) !(flip_ab && fv_flipped_ab && a_tx_valid && !a_tx_ctrl));
  m_flip_ba :
  assume property (@(posedge clk) !(flip_ba && fv_flipped_ba && b_tx_valid && !b_tx_ctrl));

  // ==========================================================================
  // Ports and lines
  // ==========================================================================
  logic [255:0] a_tx_data;
  logic [255:0] b_tx_data;
  logic [  1:0] a_out_valid;
  logic [511:0] a_out_data;
  logic [  1:0] b_in_ready;
  logic [  1:0] b_out_valid;
  logic [511:0] b_out_data;
  logic [  1:0] a_state;
  logic [  1:0] b_state;
  logic         a_link_up;
  logic         b_link_up;

  /* verilator lint_off PINCONNECTEMPTY */
  nkr_link_port u_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable[0]),
      .tx_valid (a_tx_valid),
      .tx_ctrl  (a_tx_ctrl),
      .tx_data  (a_tx_data),
      .rx_valid (b_tx_valid && !drop_ba),
      .rx_ctrl  (b_tx_ctrl),
      .rx_data  (b_tx_data ^ {255'd0, flip_ba}),
      .in_valid (a_in_valid),
      .in_data  (a_in_data),
      .in_last  (a_in_last),
      .in_abort (2'b00),
      .in_ready (a_in_ready),
      .out_valid(a_out_valid),
      .out_data (a_out_data),
      .out_last (),
      .out_ready(a_out_ready),
      .state    (a_state),
      .link_up  (a_link_up),
      .down     (),
      .crc_error(),
      .replay   (),
      .link_down(),
      .stale    ()
  );

  nkr_link_port u_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable[1]),
      .tx_valid (b_tx_valid),
      .tx_ctrl  (b_tx_ctrl),
      .tx_data  (b_tx_data),
      .rx_valid (a_tx_valid && !drop_ab),
      .rx_ctrl  (a_tx_ctrl),
      .rx_data  (a_tx_data ^ {255'd0, flip_ab}),
      .in_valid (b_in_valid),
      .in_data  (512'd0),
      .in_last  (b_in_last),
      .in_abort (2'b00),
      .in_ready (b_in_ready),
      .out_valid(b_out_valid),
      .out_data (b_out_data),
      .out_last (),
      .out_ready(b_out_ready),
      .state    (b_state),
      .link_up  (b_link_up),
      .down     (),
      .crc_error(),
      .replay   (),
      .link_down(),
      .stale    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Observed events
  // ==========================================================================
  wire        fv_run = fv_started && rst_n;
  wire [  1:0] b_pop = b_out_valid & b_out_ready;
  wire [  1:0] a_pop = a_out_valid & a_out_ready;
  wire [255:0] b_out_beat = fv_vc ? b_out_data[511:256] : b_out_data[255:0];
  wire [255:0] b_other_beat = fv_vc ? b_out_data[255:0] : b_out_data[511:256];
  wire [  1:0] fv_delivered = b_pop[fv_vc] ? b_out_beat[1:0] : 2'b00;
  wire [  1:0] fv_sent = a_tx_valid && !a_tx_ctrl ? a_tx_data[1:0] : 2'b00;

  // Reads from the receive buffer of port B into its output queue
  wire         b_read0 = u_b.g_rxq[0].u_rxq.rxq_pending_q;
  wire         b_read1 = u_b.g_rxq[1].u_rxq.rxq_pending_q;
  wire  [ 1:0] b_read_bits0 = u_b.g_rxq[0].u_rxq.out_ram_data[1:0];
  wire  [ 1:0] b_read_bits1 = u_b.g_rxq[1].u_rxq.out_ram_data[1:0];
  wire  [ 1:0] fv_read = fv_vc ? (b_read1 ? b_read_bits1 : 2'b00) :
      (b_read0 ? b_read_bits0 : 2'b00);

  // Session breaks: a flush or a clear of either port
  wire         a_flush = u_a.u_ctl.rx_flush;
  wire         b_flush = u_b.u_ctl.rx_flush;
  wire         fv_break = !enable[0] || !enable[1] || a_flush || b_flush;

  // ==========================================================================
  // Tracked beat history
  // ==========================================================================
  logic [1:0] fv_was_sent;
  logic [1:0] fv_was_read;
  logic [1:0] fv_was_delivered;
  logic [1:0] fv_dropped;
  logic       fv_packet_open;
  logic       fv_packet_old;
  logic       fv_first_fresh;
  logic       fv_first_break;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_first_chosen  <= 1'b0;
      fv_second_chosen <= 1'b0;
      fv_was_sent      <= 2'b00;
      fv_was_read      <= 2'b00;
      fv_was_delivered <= 2'b00;
      fv_dropped       <= 2'b00;
      fv_packet_open   <= 1'b0;
      fv_packet_old    <= 1'b0;
      fv_first_fresh   <= 1'b0;
      fv_first_break   <= 1'b0;
      fv_up_seen       <= 1'b0;
    end else begin
      if (a_link_up && b_link_up) fv_up_seen <= 1'b1;
      if (fv_first_in) fv_first_chosen <= 1'b1;
      if (fv_second_in) fv_second_chosen <= 1'b1;
      fv_was_sent      <= fv_was_sent | fv_sent;
      fv_was_read      <= fv_was_read | fv_read;
      fv_was_delivered <= fv_was_delivered | fv_delivered;

      // A flush of B drops a sent beat not yet read into its output queue,
      // and a clear of B drops one not yet delivered.
      for (int i = 0; i < 2; i++) begin
        if (fv_was_sent[i] && !fv_was_read[i] && !fv_read[i] && b_flush) fv_dropped[i] <= 1'b1;
        if (fv_was_sent[i] && !fv_was_delivered[i] && !fv_delivered[i] && !enable[1]) begin
          fv_dropped[i] <= 1'b1;
        end
      end

      // Packets of the tracked channel begun before the last break
      if (fv_handed) fv_packet_open <= !a_in_last[fv_vc];
      if (fv_break && (fv_packet_open || fv_handed && !a_in_last[fv_vc])) begin
        fv_packet_old <= 1'b1;
      end else if (fv_handed && a_in_last[fv_vc]) begin
        fv_packet_old <= 1'b0;
      end

      if (fv_first_in) begin
        fv_first_fresh <= !fv_packet_old;
        fv_first_break <= fv_break;
      end else if (fv_break) begin
        fv_first_break <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A tracked beat is delivered at most once, and only on its own channel
  // at port B
  a_once :
  assert property (@(posedge clk) !fv_run || (fv_delivered & fv_was_delivered) == 2'b00);
  a_own_channel :
  assert property (@(posedge clk) !fv_run || !(b_pop[!fv_vc] && b_other_beat[1:0] != 2'b00));
  a_no_echo :
  assert property (@(posedge clk) !fv_run ||
      !(a_pop[0] && a_out_data[1:0] != 2'b00 || a_pop[1] && a_out_data[257:256] != 2'b00));

  // Nothing is read or delivered that was not handed to the link and sent
  a_read_sent :
  assert property (@(posedge clk) !fv_run || (fv_read & ~fv_was_sent) == 2'b00);
  a_sent_handed :
  assert property (@(posedge clk) !fv_run ||
      (fv_sent & ~{fv_second_chosen, fv_first_chosen}) == 2'b00);

  // A beat dropped by a flush or clear of the receiver is never delivered
  a_dropped_read :
  assert property (@(posedge clk) !fv_run || (fv_read & fv_dropped) == 2'b00);
  a_dropped_delivered :
  assert property (@(posedge clk) !fv_run || (fv_delivered & fv_dropped) == 2'b00);

  // In order without loss within a session: the second beat is delivered
  // only after the first, unless a break came after the first was handed or
  // its packet began before a break
  a_in_order :
  assert property (@(posedge clk) !(fv_run && fv_delivered[1] && fv_first_fresh &&
      !fv_first_break && !fv_break) || fv_was_delivered[0]);

  // A flush leaves no frame of the old session to read, and no frame is
  // accepted in the cycle of a flush (both ports, as in the bound checker)
  wire [4:0] a_occupancy0 = u_a.rx_occupancy[4:0];
  wire [4:0] a_occupancy1 = u_a.rx_occupancy[9:5];
  wire [4:0] b_occupancy0 = u_b.rx_occupancy[4:0];
  wire [4:0] b_occupancy1 = u_b.rx_occupancy[9:5];
  logic      fv_a_flush_q;
  logic      fv_b_flush_q;

  always @(posedge clk) begin
    fv_a_flush_q <= fv_run && a_flush;
    fv_b_flush_q <= fv_run && b_flush;
  end

  a_flush_empties_a :
  assert property (@(posedge clk) !(fv_run && fv_a_flush_q) ||
      a_occupancy0 == 5'd0 && a_occupancy1 == 5'd0);
  a_flush_empties_b :
  assert property (@(posedge clk) !(fv_run && fv_b_flush_q) ||
      b_occupancy0 == 5'd0 && b_occupancy1 == 5'd0);
  a_commit_not_flush_a :
  assert property (@(posedge clk) !(fv_run && a_flush && u_a.rx_commit != 2'b00));
  a_commit_not_flush_b :
  assert property (@(posedge clk) !(fv_run && b_flush && u_b.rx_commit != 2'b00));

  // ==========================================================================
  // Reach
  // ==========================================================================
  c_first_delivered :
  cover property (@(posedge clk) fv_run && fv_delivered[0]);
  c_second_delivered :
  cover property (@(posedge clk) fv_run && fv_delivered[1] && fv_was_delivered[0]);

endmodule
