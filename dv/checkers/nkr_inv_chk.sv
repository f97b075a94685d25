// ============================================================================
// nkr_inv_chk.sv  Inverter handshake and pipeline assertions
// ============================================================================

module nkr_inv_chk #(
    parameter int NKR_LAYERS = 16
) (
    input clk,
    input rst_n,

    // Ports
    input         gram_inv_valid,
    input         inv_gram_ready,
    input         inv_wgen_valid,
    input         wgen_inv_ready,
    input [255:0] inv_wgen_data,
    input         inv_wgen_last,
    input [ 31:0] inv_err,

    // Internal queues
    input       en,
    input       ef_write,
    input       ef_wr_ready,
    input       rec_push,
    input       rec_wr_ready,
    input       job_push,
    input       job_wr_ready,
    input       of_push,
    input       of_wr_ready,
    input [3:0] stage_queue_max,
    input       emit_busy_mu
);

  // Inverse bundle: a tag beat, the field beats, then the rows of mu with
  // six words a beat, or a tag beat alone with INVALID set
  localparam int BODY_BEATS = (NKR_LAYERS + 2) / 3 + NKR_LAYERS * ((NKR_LAYERS + 5) / 6);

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

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (checks_off);

  // Beat count within the bundle on the inverse stream
  int out_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat <= 0;
    end else if (inv_wgen_valid && wgen_inv_ready) begin
      out_beat <= inv_wgen_last ? 0 : out_beat + 1;
    end
  end

  wire out_fire = inv_wgen_valid && wgen_inv_ready;
  wire out_invalid = inv_wgen_data[71];

  // --------------------------------------------------------------------------
  // Inverse stream
  // --------------------------------------------------------------------------
  // A beat on offer stays until taken
  a_out_hold :
  assert property (inv_wgen_valid && !wgen_inv_ready |=> inv_wgen_valid);
  a_out_data :
  assert property (inv_wgen_valid && !wgen_inv_ready |=> $stable(inv_wgen_data));
  a_out_last :
  assert property (inv_wgen_valid && !wgen_inv_ready |=> $stable(inv_wgen_last));
  a_out_known :
  assert property (!$isunknown(inv_wgen_valid));
  a_in_known :
  assert property (!$isunknown(inv_gram_ready));

  // Bundle shape: INVALID tags stand alone, others carry the whole body
  a_invalid_alone :
  assert property (out_fire && out_beat == 0 && out_invalid |-> inv_wgen_last);
  a_tag_body :
  assert property (out_fire && out_beat == 0 && !out_invalid |-> !inv_wgen_last);
  a_body_last :
  assert property (out_fire && out_beat > 0 |-> inv_wgen_last == (out_beat == BODY_BEATS));

  // Error pulses last one cycle
  a_err_pulse :
  assert property (inv_err[9] |=> !inv_err[9]);
  a_sing_pulse :
  assert property (inv_err[10] |=> !inv_err[10]);
  a_err_only :
  assert property ((inv_err & ~32'h0000_0600) == 32'd0);

  // --------------------------------------------------------------------------
  // Queues never take a write they have no room for
  // --------------------------------------------------------------------------
  a_elastic_room :
  assert property (ef_write |-> ef_wr_ready);
  a_record_room :
  assert property (rec_push |-> rec_wr_ready);
  a_job_room :
  assert property (job_push |-> job_wr_ready);
  a_out_room :
  assert property (of_push |-> of_wr_ready);
  a_stage_queue :
  assert property (stage_queue_max <= 4'd8);

  // --------------------------------------------------------------------------
  // Longest legal stall
  // --------------------------------------------------------------------------
  // Detection fills the array for a whole data burst at 64 and 128 antennas,
  // and wgen takes no inverse beat meanwhile when one-PRB bundles are still
  // queued (interface datasheet, section 6.8). wgen then finishes what it
  // holds, taken as two bundles of the largest build (172 cycles a bundle at
  // 128 antennas, make test-bundles_1prb_inside). A child port holds the
  // stream through a down-line outage until its partner reports the link
  // down, then for the replay timer, a round trip (tree port document,
  // section 12.5) and a replayed window. The holds can follow each other.
  `include "nkr_link_defs.vh"

  localparam int BURST_CYC = 13104;
  localparam int WGEN_HELD = 2;
  localparam int WGEN_BUNDLE_CYC = 172;
  localparam int ROUND_TRIP_CYC = 162;
  localparam int WINDOW_CYC = NKR_LINK_WINDOW_MAX * NKR_LINK_FRAME_MAX;
  localparam int WGEN_HOLD_CYC = BURST_CYC + WGEN_HELD * WGEN_BUNDLE_CYC + BODY_BEATS + 1;
  localparam int LINK_HOLD_CYC = NKR_LINK_DOWN_CYC + NKR_LINK_REPLAY_CYC + ROUND_TRIP_CYC +
      WINDOW_CYC;
  localparam int STALL_CYC = WGEN_HOLD_CYC + LINK_HOLD_CYC;

  // A test that cuts a line for longer than the link-down time writes the
  // cut length here while the cut can hold the stream. The bound grows by it
  // only then, and stays the derived one in every other test.
  /* verilator lint_off PROCASSINIT */
  int injected_outage_cyc = 0;
  /* verilator lint_on PROCASSINIT */
  int stall_bound;

  assign stall_bound = STALL_CYC + injected_outage_cyc;

  // Stall length
  int stall_run;
  /* verilator lint_off PROCASSINIT */
  int stall_max = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_run <= 0;
    end else if (en) begin
      stall_run <= 0;
    end else if (stall_run < stall_bound + 1) begin
      stall_run <= stall_run + 1;
    end
  end

  always @(posedge clk) begin
    if (!checks_off && stall_run > stall_max) stall_max <= stall_run;
  end

  // The stalled pipeline restarts
  a_stall_ends :
  assert property (stall_run <= stall_bound);

  final begin
    if ($test$plusargs("inv_stall_figure")) begin
      $display("FIGURES %m: longest inverse pipeline stall %0d cycles, bound %0d", stall_max,
               STALL_CYC);
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic last_fire_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fire_q <= 1'b0;
    end else begin
      last_fire_q <= out_fire && inv_wgen_last;
    end
  end

  c_invalid_tag :
  cover property (out_fire && out_beat == 0 && out_invalid);

  c_back_to_back :
  cover property (last_fire_q && out_fire && !out_invalid);

  c_out_held :
  cover property (inv_wgen_valid && !wgen_inv_ready && out_beat > 0);

  c_input_held :
  cover property (gram_inv_valid && !inv_gram_ready);

endmodule

bind nkr_inv nkr_inv_chk #(
    .NKR_LAYERS(NKR_LAYERS)
) u_nkr_inv_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .gram_inv_valid (gram_inv_valid),
    .inv_gram_ready (inv_gram_ready),
    .inv_wgen_valid (inv_wgen_valid),
    .wgen_inv_ready (wgen_inv_ready),
    .inv_wgen_data  (inv_wgen_data),
    .inv_wgen_last  (inv_wgen_last),
    .inv_err        (inv_err),
    .en             (en),
    .ef_write       (u_rows.ef_write),
    .ef_wr_ready    (u_rows.ef_wr_ready),
    .rec_push       (rec_in_valid),
    .rec_wr_ready   (rec_in_ready),
    .job_push       (job_valid),
    .job_wr_ready   (job_ready),
    .of_push        (u_emit.form_valid_q),
    .of_wr_ready    (u_emit.of_ready),
    .stage_queue_max(g_step[0].u_stage.oq_count_q),
    .emit_busy_mu   (1'b0)
);
