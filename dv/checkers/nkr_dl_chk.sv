// ============================================================================
// nkr_dl_chk.sv  Bound checker for the downlink unit
// ============================================================================

module nkr_dl_chk #(
    parameter int NKR_ANTENNAS = 64,
    parameter int NKR_LAYERS   = 16,
    parameter int NKR_PRBS     = 273
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cfg_root,
    input logic                    dl_in_tvalid,
    input logic                    dl_in_tready,
    input logic                    dl_in_tlast,
    input logic                    dl_out_tvalid,
    input logic                    dl_out_tready,
    input logic [           511:0] dl_out_tdata,
    input logic [            47:0] dl_out_tuser,
    input logic                    dl_out_tlast,
    input logic                    lnk_up_dl_valid,
    input logic                    lnk_up_dl_last,
    input logic                    dl_up_dl_ready,
    input logic                    dl_dn_valid,
    input logic                    lnk_dn_dl_ready,
    input logic [           255:0] dl_dn_data,
    input logic                    dl_dn_last,
    input logic                    ing_pil_valid,
    input logic                    ing_pil_last,
    input logic [            43:0] ing_pil_snap,
    input logic                    dl_pin_bind_valid,
    input logic                    wst_pin_bind_done,
    input logic                    wst_pin_bind_ok,
    input logic [            43:0] wst_pin_bind_snap,
    input logic                    dl_pin_unpin_valid,
    input logic                    dl_pin_release_valid,
    input logic                    dl_mac_ld_valid,
    input logic                    dl_mac_valid,
    input logic                    mac_dl_ready,
    input logic                    dl_mac_zero,
    input logic                    mac_dl_valid,
    input int                      mac_dl_beat,
    input int                      next_beat,
    input logic                    seq_cal_req,
    input logic                    dl_cal_ack,
    input logic [NKR_ANTENNAS-1:0] dl_sat_inc,
    // Internal state
    input logic                    issue_weights,
    input logic                    load_busy,
    input int                      credit,
    input logic                    out_wr_valid,
    input logic                    out_wr_ready,
    input logic [             1:0] ctx_busy,
    input logic                    ctx_next
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam int OUT_DEPTH = 16;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // The checks wait for the first reset, because the state before it is the
  // random power-up state. reset_seen is checker state with its own initial
  // value, so it does not depend on the initial-state randomization.
  /* verilator lint_off PROCASSINIT */
  bit   reset_seen = 1'b0;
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

  a_reset_closed :
  assert property (@(posedge clk) reset_seen && in_reset_q |-> !dl_in_tready && !dl_up_dl_ready
      && !dl_out_tvalid && !dl_dn_valid && !dl_mac_valid && !dl_mac_ld_valid
      && !dl_pin_bind_valid);

  // --------------------------------------------------------------------------
  // Stream handshakes
  // --------------------------------------------------------------------------
  a_out_held :
  assert property (@(posedge clk) disable iff (checks_off)
      dl_out_tvalid && !dl_out_tready |=> dl_out_tvalid && $stable(
      dl_out_tdata
  ) && $stable(
      dl_out_tuser
  ) && $stable(
      dl_out_tlast
  ));

  a_dn_held :
  assert property (@(posedge clk) disable iff (checks_off)
      dl_dn_valid && !lnk_dn_dl_ready |=> dl_dn_valid && $stable(
      dl_dn_data
  ) && $stable(
      dl_dn_last
  ));

  a_input_at_root :
  assert property (@(posedge clk) disable iff (checks_off) !cfg_root |-> !dl_in_tready);

  a_frames_off_root :
  assert property (@(posedge clk) disable iff (checks_off) cfg_root |-> !dl_up_dl_ready);

  a_cal_one_ack :
  assert property (@(posedge clk) disable iff (checks_off) dl_cal_ack |-> seq_cal_req);

  // --------------------------------------------------------------------------
  // Output FIFO and credits
  // --------------------------------------------------------------------------
  a_out_fifo_room :
  assert property (@(posedge clk) disable iff (checks_off) out_wr_valid |-> out_wr_ready);

  a_credit_range :
  assert property (@(posedge clk) disable iff (checks_off) credit >= 0 && credit <= OUT_DEPTH);

  // --------------------------------------------------------------------------
  // Runs and pins
  // --------------------------------------------------------------------------
  a_beat_with_weights :
  assert property (@(posedge clk) disable iff (checks_off)
      dl_mac_valid && !dl_mac_zero |-> issue_weights);

  a_one_load :
  assert property (@(posedge clk) disable iff (checks_off) dl_mac_ld_valid |-> !load_busy);

  a_pin_ports_apart :
  assert property (@(posedge clk) disable iff (checks_off)
      !(dl_pin_unpin_valid && dl_pin_release_valid));

  logic ctx_free_q;

  always @(posedge clk) ctx_free_q <= !(ctx_next ? ctx_busy[1] : ctx_busy[0]);

  a_bind_free_context :
  assert property (@(posedge clk) disable iff (checks_off) dl_pin_bind_valid |-> ctx_free_q);

  a_one_bind :
  assert property (@(posedge clk) disable iff (checks_off)
      dl_pin_bind_valid |=> !dl_pin_bind_valid);

  // --------------------------------------------------------------------------
  // Beats in, beats out
  // --------------------------------------------------------------------------
  int in_flight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight <= 0;
    else in_flight <= in_flight + int'(dl_mac_valid && mac_dl_ready) - int'(mac_dl_valid);
  end

  // Two beat registers in mac and five pipeline stages
  a_no_beat_lost :
  assert property (@(posedge clk) disable iff (checks_off) in_flight >= 0 && in_flight <= 7);

  // The lane coefficients are chosen a cycle ahead for the next beat in turn
  a_beats_in_turn :
  assert property (@(posedge clk) disable iff (checks_off) mac_dl_valid |-> mac_dl_beat == next_beat);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic       symbol_open;
  logic       bound_seen;
  logic [4:0] bound_k;
  int         frame_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_open <= 1'b0;
      bound_seen  <= 1'b0;
      bound_k     <= '0;
      frame_beat  <= 0;
    end else begin
      if (dl_in_tvalid && dl_in_tready) symbol_open <= !dl_in_tlast;
      if (wst_pin_bind_done && wst_pin_bind_ok) begin
        bound_seen <= 1'b1;
        bound_k    <= wst_pin_bind_snap[NKR_SNAP_K_LSB+:5];
      end
      if (lnk_up_dl_valid && dl_up_dl_ready) frame_beat <= lnk_up_dl_last ? 0 : frame_beat + 1;
    end
  end

  // A pilot of another K completes while a bound symbol still takes REs
  c_layer_change :
  cover property (@(posedge clk) disable iff (checks_off)
      symbol_open && bound_seen && ing_pil_valid && ing_pil_last
      && ing_pil_snap[NKR_SNAP_K_LSB+:5] != bound_k);

  c_antenna_sat :
  cover property (@(posedge clk) disable iff (checks_off) dl_sat_inc != '0);

  c_short_frame :
  cover property (@(posedge clk) disable iff (checks_off)
      lnk_up_dl_valid && dl_up_dl_ready && lnk_up_dl_last && frame_beat < 2);

endmodule

bind nkr_dl nkr_dl_chk #(
    .NKR_ANTENNAS(NKR_ANTENNAS),
    .NKR_LAYERS  (NKR_LAYERS),
    .NKR_PRBS    (NKR_PRBS)
) u_dl_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg_root            (u_in.dl_root_q),
    .dl_in_tvalid        (dl_in_tvalid),
    .dl_in_tready        (dl_in_tready),
    .dl_in_tlast         (dl_in_tlast),
    .dl_out_tvalid       (dl_out_tvalid),
    .dl_out_tready       (dl_out_tready),
    .dl_out_tdata        (dl_out_tdata),
    .dl_out_tuser        (dl_out_tuser),
    .dl_out_tlast        (dl_out_tlast),
    .lnk_up_dl_valid     (lnk_up_dl_valid),
    .lnk_up_dl_last      (lnk_up_dl_last),
    .dl_up_dl_ready      (dl_up_dl_ready),
    .dl_dn_valid         (dl_dn_valid),
    .lnk_dn_dl_ready     (lnk_dn_dl_ready),
    .dl_dn_data          (dl_dn_data),
    .dl_dn_last          (dl_dn_last),
    .ing_pil_valid       (ing_pil_valid),
    .ing_pil_last        (ing_pil_last),
    .ing_pil_snap        (ing_pil_snap),
    .dl_pin_bind_valid   (dl_pin_bind_valid),
    .wst_pin_bind_done   (wst_pin_bind_done),
    .wst_pin_bind_ok     (wst_pin_bind_ok),
    .wst_pin_bind_snap   (wst_pin_bind_snap),
    .dl_pin_unpin_valid  (dl_pin_unpin_valid),
    .dl_pin_release_valid(dl_pin_release_valid),
    .dl_mac_ld_valid     (dl_mac_ld_valid),
    .dl_mac_valid        (dl_mac_valid),
    .mac_dl_ready        (mac_dl_ready),
    .dl_mac_zero         (dl_mac_zero),
    .mac_dl_valid        (mac_dl_valid),
    .mac_dl_beat         (int'(mac_dl_beat)),
    .next_beat           (int'(u_out.dl_next_beat_q)),
    .seq_cal_req         (seq_cal_req),
    .dl_cal_ack          (dl_cal_ack),
    .dl_sat_inc          (dl_sat_inc),
    .issue_weights       (u_run.dl_is_weights),
    .load_busy           (u_run.dl_ld_busy_q),
    .credit              (int'(u_run.dl_credit_q)),
    .out_wr_valid        (u_out.dl_c3_v_q),
    .out_wr_ready        (u_out.dl_fifo_wr_ready),
    .ctx_busy            (u_in.dl_ctx_busy_q),
    .ctx_next            (u_in.dl_ctx_next_q)
);
