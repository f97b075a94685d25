// ============================================================================
// nkr_mac_chk.sv  Bound checker for the CMAC array
// ============================================================================

module nkr_mac_chk #(
    parameter int NKR_ANTENNAS = 64,
    parameter int NKR_LAYERS   = 16,
    parameter int NKR_PRBS     = 273
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       ing_dat_valid,
    input logic                                                       mac_dat_ready,
    input logic [((NKR_ANTENNAS>16)?$clog2(NKR_ANTENNAS/16) : 1)-1:0] ing_dat_beat,
    input logic                                                       ing_dat_last,
    input logic [                                               30:0] ing_dat_tag,
    input logic [                                               15:0] ing_dat_flags,
    input logic                                                       mac_re_valid,
    input logic [                                  48*NKR_LAYERS-1:0] mac_re_part,
    input logic [                                               30:0] mac_re_tag,
    input logic [                                               15:0] mac_re_flags,
    input logic [                               70*NKR_LAYERS+32-1:0] mac_re_meta,
    input logic                                                       mac_wgen_ld_valid,
    input logic                                                       wgen_mac_ld_ready,
    input logic [                                               18:0] mac_wgen_ld_gen,
    input logic [                                                7:0] mac_wgen_ld_bundle,
    input logic                                                       mac_wgen_ld_set,
    input logic                                                       wgen_mac_quad_valid,
    input logic                                                       wgen_mac_quad_set,
    input logic                                                       wgen_mac_meta_valid,
    input logic                                                       wgen_mac_meta_set,
    input logic                                                       wgen_mac_ld_done,
    input logic                                                       wgen_mac_ld_set,
    input logic                                                       wgen_mac_mu_valid,
    input logic                                                       wgen_mac_row_valid,
    input logic                                                       mac_wgen_row_ready,
    input logic                                                       mac_wgen_col_valid,
    input logic                                                       dl_mac_valid,
    input logic                                                       mac_dl_ready,
    input logic                                                       mac_dl_valid,
    input logic                                                       dl_mac_ld_valid,
    input logic                                                       mac_dl_ld_ready,
    input logic                                                       mac_wgen_dl_valid,
    input logic                                                       wgen_mac_dl_ready,
    input logic                                                       mac_wgen_dl_set,
    input logic                                                       wgen_mac_dl_done,
    input logic                                                       wgen_mac_dl_set,
    input logic                                                       mac_dl_lost,
    input logic                                                       mac_dl_lost_set,
    input logic                                                       dl_mac_set,
    input logic                                                       dl_mac_zero,
    // Internal state of the front end
    input logic [                                                1:0] set0_state,
    input logic [                                                1:0] set1_state,
    input logic [                                                1:0] set0_owner,
    input logic [                                                1:0] set1_owner,
    input logic                                                       det_s0,
    input logic                                                       zero_s0,
    input logic                                                       set_s0,
    input logic [                                                1:0] run_s0,
    input logic [                                                1:0] dl_own,
    input logic [                                                1:0] dl_drop,
    input logic                                                       dl_s0,
    input logic                                                       dl_go,
    input logic                                                       dl_head_valid,
    input logic                                                       dl_head_set,
    input logic                                                       dl_head_zero
);

  localparam int NB = NKR_ANTENNAS / 16;
  localparam logic [1:0] SET_FREE = 2'd0;
  localparam logic [1:0] SET_LOADING = 2'd1;
  localparam logic [1:0] SET_READY = 2'd2;
  localparam logic [15:0] ZERO_FLAGS = 16'h080F;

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
  assert property (@(posedge clk) reset_seen && in_reset_q |-> !mac_dat_ready && !mac_wgen_row_ready
      && !mac_dl_ready && !mac_re_valid && !mac_wgen_col_valid && !mac_dl_valid
      && !mac_wgen_ld_valid);

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_load_request_held :
  assert property (@(posedge clk) disable iff (checks_off)
      mac_wgen_ld_valid && !wgen_mac_ld_ready |=> mac_wgen_ld_valid
      && $stable(
      mac_wgen_ld_gen
  ) && $stable(
      mac_wgen_ld_bundle
  ) && $stable(
      mac_wgen_ld_set
  ));

  // A load is only asked for into a set that no RE uses. A downlink set is
  // dropped first.
  a_load_into_free_set :
  assert property (@(posedge clk) disable iff (checks_off)
      mac_wgen_ld_valid |-> (mac_wgen_ld_set ? set1_state : set0_state) == SET_FREE
      && !dl_own[mac_wgen_ld_set]);

  a_done_for_loading_set :
  assert property (@(posedge clk) disable iff (checks_off)
      wgen_mac_ld_done |-> (wgen_mac_ld_set ? set1_state : set0_state) == SET_LOADING
      && !dl_own[wgen_mac_ld_set]);

  // --------------------------------------------------------------------------
  // Downlink sets
  // --------------------------------------------------------------------------
  a_dl_one_load :
  assert property (@(posedge clk) disable iff (checks_off)
      !(dl_own == 2'b11 && set0_state == SET_LOADING && set1_state == SET_LOADING));

  a_dl_load_behind_uplink :
  assert property (@(posedge clk) disable iff (checks_off)
      dl_mac_ld_valid && mac_dl_ld_ready |-> !mac_wgen_ld_valid && dl_own != 2'b11);

  // The load goes to wgen from a register one cycle after the take, and the
  // request waits there without change
  a_dl_request_after_take :
  assert property (@(posedge clk) disable iff (checks_off)
      dl_mac_ld_valid && mac_dl_ld_ready |=> mac_wgen_dl_valid);

  a_dl_request_held :
  assert property (@(posedge clk) disable iff (checks_off)
      mac_wgen_dl_valid && !wgen_mac_dl_ready |=> mac_wgen_dl_valid
      && $stable(
      mac_wgen_dl_set
  ));

  a_dl_request_single :
  assert property (@(posedge clk) disable iff (checks_off) mac_wgen_dl_valid |-> !mac_dl_ld_ready);

  a_dl_done_for_own_set :
  assert property (@(posedge clk) disable iff (checks_off)
      wgen_mac_dl_done |-> dl_own[wgen_mac_dl_set]
      && (wgen_mac_dl_set ? set1_state : set0_state) == SET_LOADING);

  // dl hears of a lost set while mac still holds it, and the set is kept
  // through the cycle of the notice
  a_dl_lost_before_drop :
  assert property (@(posedge clk) disable iff (checks_off)
      mac_dl_lost |-> dl_own[mac_dl_lost_set] && dl_drop[mac_dl_lost_set]
      && (mac_dl_lost_set ? set1_state : set0_state) == SET_READY);

  a_dl_no_beat_after_lost :
  assert property (@(posedge clk) disable iff (checks_off)
      mac_dl_lost |=> !(dl_mac_valid && mac_dl_ready && !dl_mac_zero
      && dl_mac_set == $past(
      mac_dl_lost_set
  )));

  // A waiting beat never waits for its set, only for the array
  a_dl_waiting_beat_owns_set :
  assert property (@(posedge clk) disable iff (checks_off)
      dl_head_valid && !dl_head_zero |-> dl_own[dl_head_set]
      && (dl_head_set ? set1_state : set0_state) == SET_READY);

  a_dl_issue_owns_set :
  assert property (@(posedge clk) disable iff (checks_off)
      dl_go && !dl_head_zero |-> dl_own[dl_head_set]
      && (dl_head_set ? set1_state : set0_state) == SET_READY);

  a_dl_beat_owns_set :
  assert property (@(posedge clk) disable iff (checks_off)
      dl_mac_valid && mac_dl_ready && !dl_mac_zero |-> dl_own[dl_mac_set]
      && (dl_mac_set ? set1_state : set0_state) == SET_READY);

  a_dl_no_write_under_beat :
  assert property (@(posedge clk) disable iff (checks_off)
      dl_s0 && !zero_s0 && wgen_mac_quad_valid |-> wgen_mac_quad_set != set_s0);

  // mu must not change under a row that is already accepted
  a_mu_not_under_row :
  assert property (@(posedge clk) disable iff (checks_off)
      wgen_mac_row_valid && mac_wgen_row_ready |-> !wgen_mac_mu_valid);

  // --------------------------------------------------------------------------
  // Weights of an RE's own run only
  // --------------------------------------------------------------------------
  a_beat_owns_set :
  assert property (@(posedge clk) disable iff (checks_off)
      det_s0 && !zero_s0 |-> (set_s0 ? set1_state : set0_state) == SET_READY
      && (set_s0 ? set1_owner : set0_owner) == run_s0);

  a_no_write_under_beat :
  assert property (@(posedge clk) disable iff (checks_off)
      det_s0 && !zero_s0 && wgen_mac_quad_valid |-> wgen_mac_quad_set != set_s0);

  a_no_meta_under_beat :
  assert property (@(posedge clk) disable iff (checks_off)
      det_s0 && !zero_s0 && wgen_mac_meta_valid |-> wgen_mac_meta_set != set_s0);

  a_zero_result :
  assert property (@(posedge clk) disable iff (checks_off)
      mac_re_valid && (mac_re_flags & ZERO_FLAGS) != 16'd0 |-> mac_re_part == '0
      && mac_re_meta == '0);

  // --------------------------------------------------------------------------
  // Input framing and one result per RE, in order
  // --------------------------------------------------------------------------
  int          beat_count;
  logic [30:0] tag_q      [$];
  logic [30:0] tag_head;
  int          tag_size;
  int          row_count;
  int          dl_count;
  bit          framing_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q.delete();
      beat_count <= 0;
      row_count  <= 0;
      dl_count   <= 0;
      framing_ok <= 1'b1;
      tag_size   <= 0;
      tag_head   <= '0;
    end else begin
      framing_ok <= 1'b1;
      if (ing_dat_valid && mac_dat_ready) begin
        framing_ok <= int'(ing_dat_beat) == beat_count && ing_dat_last == (beat_count == NB - 1);
        beat_count <= ing_dat_last ? 0 : beat_count + 1;
        if (ing_dat_last) tag_q.push_back(ing_dat_tag);
      end
      if (mac_re_valid && tag_q.size() != 0) void'(tag_q.pop_front());
      row_count <= row_count + int'(wgen_mac_row_valid && mac_wgen_row_ready) - int'(mac_wgen_col_valid);
      dl_count <= dl_count + int'(dl_mac_valid && mac_dl_ready) - int'(mac_dl_valid);
      tag_size <= tag_q.size();
      tag_head <= (tag_q.size() != 0) ? tag_q[0] : '0;
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (checks_off) framing_ok);

  a_result_has_re :
  assert property (@(posedge clk) disable iff (checks_off) mac_re_valid |-> tag_size != 0);

  a_result_in_order :
  assert property (@(posedge clk) disable iff (checks_off)
      mac_re_valid && tag_size != 0 |-> mac_re_tag == tag_head);

  a_column_per_row :
  assert property (@(posedge clk) disable iff (checks_off) row_count >= 0);

  a_precode_per_beat :
  assert property (@(posedge clk) disable iff (checks_off) dl_count >= 0);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic ul_load_busy;
  logic dl_load_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_load_busy <= 1'b0;
      dl_load_busy <= 1'b0;
    end else begin
      if (mac_wgen_ld_valid && wgen_mac_ld_ready) ul_load_busy <= 1'b1;
      else if (wgen_mac_ld_done) ul_load_busy <= 1'b0;
      if (mac_wgen_dl_valid && wgen_mac_dl_ready) dl_load_busy <= 1'b1;
      else if (wgen_mac_dl_done) dl_load_busy <= 1'b0;
    end
  end

  // A downlink beat with its set loaded waits while an estimate row is taken
  c_wgen_over_dl :
  cover property (@(posedge clk) disable iff (checks_off)
      wgen_mac_row_valid && mac_wgen_row_ready && dl_head_valid && !dl_head_zero
      && dl_own[dl_head_set] && (dl_head_set ? set1_state : set0_state) == SET_READY);

  // Both beat registers full, so mac_dl_ready is low
  c_dl_beats_full :
  cover property (@(posedge clk) disable iff (checks_off) dl_mac_valid && !mac_dl_ready);

  // mac_dat_ready is low only while the look-ahead buffer is full
  c_load_buffer_full :
  cover property (@(posedge clk) disable iff (checks_off)
      mac_wgen_ld_valid && ing_dat_valid && !mac_dat_ready);

  c_both_loads :
  cover property (@(posedge clk) disable iff (checks_off)
      (mac_wgen_ld_valid || ul_load_busy) && (mac_wgen_dl_valid || dl_load_busy));

  c_dl_set_lost :
  cover property (@(posedge clk) disable iff (checks_off) mac_dl_lost);

endmodule

bind nkr_mac nkr_mac_chk #(
    .NKR_ANTENNAS(NKR_ANTENNAS),
    .NKR_LAYERS  (NKR_LAYERS),
    .NKR_PRBS    (NKR_PRBS)
) u_mac_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ing_dat_valid      (ing_dat_valid),
    .mac_dat_ready      (mac_dat_ready),
    .ing_dat_beat       (ing_dat_beat),
    .ing_dat_last       (ing_dat_last),
    .ing_dat_tag        (ing_dat_tag),
    .ing_dat_flags      (ing_dat_flags),
    .mac_re_valid       (mac_re_valid),
    .mac_re_part        (mac_re_part),
    .mac_re_tag         (mac_re_tag),
    .mac_re_flags       (mac_re_flags),
    .mac_re_meta        (mac_re_meta),
    .mac_wgen_ld_valid  (mac_wgen_ld_valid),
    .wgen_mac_ld_ready  (wgen_mac_ld_ready),
    .mac_wgen_ld_gen    (mac_wgen_ld_gen),
    .mac_wgen_ld_bundle (mac_wgen_ld_bundle),
    .mac_wgen_ld_set    (mac_wgen_ld_set),
    .wgen_mac_quad_valid(wgen_mac_quad_valid),
    .wgen_mac_quad_set  (wgen_mac_quad_set),
    .wgen_mac_meta_valid(wgen_mac_meta_valid),
    .wgen_mac_meta_set  (wgen_mac_meta_set),
    .wgen_mac_ld_done   (wgen_mac_ld_done),
    .wgen_mac_ld_set    (wgen_mac_ld_set),
    .wgen_mac_mu_valid  (wgen_mac_mu_valid),
    .wgen_mac_row_valid (wgen_mac_row_valid),
    .mac_wgen_row_ready (mac_wgen_row_ready),
    .mac_wgen_col_valid (mac_wgen_col_valid),
    .dl_mac_valid       (dl_mac_valid),
    .mac_dl_ready       (mac_dl_ready),
    .mac_dl_valid       (mac_dl_valid),
    .dl_mac_ld_valid    (dl_mac_ld_valid),
    .mac_dl_ld_ready    (mac_dl_ld_ready),
    .mac_wgen_dl_valid  (mac_wgen_dl_valid),
    .wgen_mac_dl_ready  (wgen_mac_dl_ready),
    .mac_wgen_dl_set    (mac_wgen_dl_set),
    .wgen_mac_dl_done   (wgen_mac_dl_done),
    .wgen_mac_dl_set    (wgen_mac_dl_set),
    .mac_dl_lost        (mac_dl_lost),
    .mac_dl_lost_set    (mac_dl_lost_set),
    .dl_mac_set         (dl_mac_set),
    .dl_mac_zero        (dl_mac_zero),
    .set0_state         (u_front.mac_state_q[0]),
    .set1_state         (u_front.mac_state_q[1]),
    .set0_owner         (u_front.mac_owner_q[0]),
    .set1_owner         (u_front.mac_owner_q[1]),
    .det_s0             (u_front.mac_det_s0),
    .zero_s0            (u_front.mac_zero_s0),
    .set_s0             (u_front.mac_set_s0),
    .run_s0             (u_front.mac_run_s0),
    .dl_own             (u_front.mac_dl_own_q),
    .dl_drop            (u_front.mac_dl_drop_q),
    .dl_s0              (u_front.mac_dl_s0),
    .dl_go              (u_front.mac_dl_go),
    .dl_head_valid      (u_front.mac_dlb_head_valid),
    .dl_head_set        (u_front.mac_dlb_set),
    .dl_head_zero       (u_front.mac_dlb_zero)
);
