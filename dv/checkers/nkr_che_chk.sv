// ============================================================================
// nkr_che_chk.sv  Bound checker for nkr_che
// ============================================================================

module nkr_che_chk #(
    parameter int NKR_ANTENNAS = 64,
    parameter int NKR_LAYERS   = 16,
    parameter int NKR_PRBS     = 273
) (
    input logic         clk,
    input logic         rst_n,
    input logic         ing_pil_valid,
    input logic [511:0] ing_pil_data,
    input logic [  3:0] ing_pil_beat,
    input logic         ing_pil_last,
    input logic [ 30:0] ing_pil_tag,
    input logic         ing_pil_bundle_first,
    input logic         ing_pil_bundle_last,
    input logic [ 43:0] ing_pil_snap,
    input logic         ing_sym_start,
    input logic         seq_pil_req,
    input logic         che_pil_ack,
    input logic         che_alloc_valid,
    input logic         wst_alloc_done,
    input logic         che_wr_valid,
    input logic [  7:0] che_wr_quad,
    input logic         che_done_valid,
    input logic [ 15:0] che_done_flags,
    input logic [ 31:0] che_err,
    input logic [ 15:0] che_cnt,
    // Internal state
    input logic [  2:0] ring_used,
    input logic [  1:0] buf_busy,
    input logic         fin_read,
    input logic         fin_buf,
    input logic         acc_read,
    input logic         acc_buf
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam logic [31:0] ERR_USED = (32'd1 << NKR_ERR_FRAMING) | (32'd1 << NKR_ERR_NO_SLOT) |
                                     (32'd1 << NKR_ERR_EST_SAT) | (32'd1 << NKR_ERR_PILOT_UNSET);
  localparam logic [15:0] CNT_USED = 16'd1 << NKR_CNT_EST_SAT;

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

  a_reset_closed :
  assert property (@(posedge clk) reset_seen && in_reset_q |-> !che_pil_ack && !che_alloc_valid &&
                   !che_wr_valid && !che_done_valid && che_err == '0 && che_cnt == '0);

  // --------------------------------------------------------------------------
  // Table port
  // --------------------------------------------------------------------------
  a_ack_requested :
  assert property (@(posedge clk) disable iff (checks_off) che_pil_ack |-> $past(seq_pil_req));

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (checks_off) che_pil_ack |=> !che_pil_ack);

  // --------------------------------------------------------------------------
  // Weight store
  // --------------------------------------------------------------------------
  // Every allocation gets one che_done, and dones leave in allocation order,
  // so the allocations without a done never exceed the four contexts.
  int open_allocs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_allocs <= 0;
    end else begin
      open_allocs <= open_allocs + int'(che_alloc_valid) - int'(che_done_valid);
    end
  end

  a_done_allocated :
  assert property (@(posedge clk) disable iff (checks_off) che_done_valid |-> open_allocs > 0);

  a_allocs_bounded :
  assert property (@(posedge clk) disable iff (checks_off) open_allocs <= 4);

  a_answer_timing :
  assert property (@(posedge clk) disable iff (checks_off) wst_alloc_done |-> $past(
      che_alloc_valid, 2
  ));

  a_quad_range :
  assert property (@(posedge clk) disable iff (checks_off) che_wr_valid |-> int'(che_wr_quad) <
                   NKR_QUADS);

  a_no_slot_invalid :
  assert property (@(posedge clk) disable iff (checks_off) che_done_valid &&
                   che_done_flags[NKR_BF_NO_SLOT] |-> che_done_flags[NKR_BF_INVALID]);

  // The weight store dates the bundle timeout from che_done, so a valid
  // bundle's che_done must follow its last pilot beat by the fixed latency.
  logic [NKR_CHE_DONE_LAT-1:0] bundle_end_history;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bundle_end_history <= '0;
    end else begin
      bundle_end_history <= {
        bundle_end_history[NKR_CHE_DONE_LAT-2:0],
        ing_pil_valid && ing_pil_last && ing_pil_bundle_last
      };
    end
  end

  a_done_latency :
  assert property (@(posedge clk) disable iff (checks_off) che_done_valid &&
                   !che_done_flags[NKR_BF_INVALID] |-> bundle_end_history[NKR_CHE_DONE_LAT-1]);

  a_err_bits :
  assert property (@(posedge clk) disable iff (checks_off) (che_err & ~ERR_USED) == '0);

  a_cnt_bits :
  assert property (@(posedge clk) disable iff (checks_off) (che_cnt & ~CNT_USED) == '0);

  // --------------------------------------------------------------------------
  // Contexts and buffers
  // --------------------------------------------------------------------------
  a_ring_bounded :
  assert property (@(posedge clk) disable iff (checks_off) ring_used <= 3'd4);

  a_read_owned_buffer :
  assert property (@(posedge clk) disable iff (checks_off) fin_read |-> buf_busy[fin_buf]);

  a_buffer_one_user :
  assert property (@(posedge clk) disable iff (checks_off) fin_read && acc_read |->
                   fin_buf != acc_buf);

  // A bundle is dropped, with FRAMING, only when every context or both
  // accumulators were held, and it asks for no slot
  a_drop_when_full :
  assert property (@(posedge clk) disable iff (checks_off) che_err[NKR_ERR_FRAMING] |->
                   $past(ring_used == 3'd4 || buf_busy == 2'b11) && !che_alloc_valid);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_both_buffers :
  cover property (@(posedge clk) disable iff (checks_off) buf_busy == 2'b11);

  c_read_while_accumulating :
  cover property (@(posedge clk) disable iff (checks_off) fin_read && acc_read);

  c_truncated :
  cover property (@(posedge clk) disable iff (checks_off) che_done_valid &&
                  che_done_flags[NKR_BF_INVALID] && !che_done_flags[NKR_BF_NO_SLOT]);

  c_pilot_unset :
  cover property (@(posedge clk) disable iff (checks_off) che_err[NKR_ERR_PILOT_UNSET]);

  c_est_sat :
  cover property (@(posedge clk) disable iff (checks_off) che_done_valid &&
                  che_done_flags[NKR_BF_EST_SAT]);

  c_access_in_traffic :
  cover property (@(posedge clk) disable iff (checks_off) che_pil_ack && ing_pil_valid);

  c_symbol_start :
  cover property (@(posedge clk) disable iff (checks_off) ing_sym_start && !ing_pil_valid);

  // Bundle shape and silent antennas
  logic [NKR_ANTENNAS-1:0] re_zero_q;
  logic [NKR_ANTENNAS-1:0] re_zero;
  logic [NKR_ANTENNAS-1:0] bundle_zero_q;
  logic [NKR_ANTENNAS-1:0] bundle_zero;
  logic                    re_first_q;
  logic                    re_first;
  int                      bundle_res_q;
  int                      first_prb_q;
  int                      pilot_prb;
  int                      bundle_prbs;

  always_comb begin
    re_zero = re_zero_q;
    for (int lane = 0; lane < 16; lane++) begin
      if (16 * int'(ing_pil_beat) + lane < NKR_ANTENNAS)
        re_zero[16*int'(ing_pil_beat)+lane] = ing_pil_data[32*lane+:32] == 32'd0;
    end
    re_first    = re_first_q || ing_pil_bundle_first;
    bundle_zero = (re_first ? '1 : bundle_zero_q) & re_zero;
    pilot_prb   = int'(ing_pil_tag[30:19]) / 12;
    bundle_prbs = pilot_prb - (re_first ? pilot_prb : first_prb_q) + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_zero_q     <= '0;
      bundle_zero_q <= '0;
      re_first_q    <= 1'b0;
      bundle_res_q  <= 0;
      first_prb_q   <= 0;
    end else if (ing_pil_valid) begin
      re_zero_q  <= re_zero;
      re_first_q <= re_first && !ing_pil_last;
      if (ing_pil_last) begin
        bundle_zero_q <= bundle_zero;
        bundle_res_q  <= re_first ? 1 : bundle_res_q + 1;
        if (re_first) first_prb_q <= pilot_prb;
      end
    end
  end

  // The final bundle ends on the last PRB of the carrier with other than P PRBs
  c_odd_edge_bundle :
  cover property (@(posedge clk) disable iff (checks_off)
      ing_pil_valid && ing_pil_last && ing_pil_bundle_last && pilot_prb == NKR_PRBS - 1
      && bundle_prbs != int'(ing_pil_snap[NKR_SNAP_P_LSB+:3]));

  c_zero_antenna :
  cover property (@(posedge clk) disable iff (checks_off)
      ing_pil_valid && ing_pil_last && ing_pil_bundle_last && bundle_res_q >= 11
      && bundle_zero != '0);

endmodule

bind nkr_che nkr_che_chk #(
    .NKR_ANTENNAS(NKR_ANTENNAS),
    .NKR_LAYERS  (NKR_LAYERS),
    .NKR_PRBS    (NKR_PRBS)
) u_che_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ing_pil_valid       (ing_pil_valid),
    .ing_pil_data        (ing_pil_data),
    .ing_pil_beat        (4'(ing_pil_beat)),
    .ing_pil_last        (ing_pil_last),
    .ing_pil_tag         (ing_pil_tag),
    .ing_pil_bundle_first(ing_pil_bundle_first),
    .ing_pil_bundle_last (ing_pil_bundle_last),
    .ing_pil_snap        (ing_pil_snap),
    .ing_sym_start       (ing_sym_start),
    .seq_pil_req         (seq_pil_req),
    .che_pil_ack         (che_pil_ack),
    .che_alloc_valid     (che_alloc_valid),
    .wst_alloc_done      (wst_alloc_done),
    .che_wr_valid        (che_wr_valid),
    .che_wr_quad         (8'(che_wr_quad)),
    .che_done_valid      (che_done_valid),
    .che_done_flags      (che_done_flags),
    .che_err             (che_err),
    .che_cnt             (che_cnt),
    .ring_used           (u_ctrl.ring_used),
    .buf_busy            (u_ctrl.buf_busy_q),
    .fin_read            (u_ctrl.fin_read_f0),
    .fin_buf             (u_ctrl.fin_buf_f0),
    .acc_read            (u_acc.acc_read_s4),
    .acc_buf             (u_acc.acc_buf_s4)
);
