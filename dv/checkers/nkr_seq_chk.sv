// ============================================================================
// nkr_seq_chk.sv  Assertions on the register unit and its bridge
// ============================================================================

module nkr_seq_chk (
    input        clk,
    input        rst_n,
    input        pclk,
    input        seq_prst_n,
    // APB
    input        psel,
    input        penable,
    input        pready,
    input        pslverr,
    input [31:0] prdata,
    // Bridge
    input        seq_req_p,
    input        seq_req_write_p,
    input [15:0] seq_req_addr_p,
    input [31:0] seq_req_wdata_p,
    input        seq_halt_p,
    input        seq_live_c,
    input        seq_up_c,
    input        seq_ack_c,
    input        seq_busy_c,
    input [31:0] seq_resp_rdata_c,
    input        seq_resp_err_c,
    // Internal handshake state
    input        seq_core_up_p,
    input        seq_core_ready,
    input        seq_apb_retry,
    input        seq_apb_hit,
    input        seq_apb_wait_done,
    input        seq_start,
    input        seq_halt_c,
    // Table ports
    input        seq_pil_req,
    input        seq_pil_we,
    input [11:0] seq_pil_addr,
    input [31:0] seq_pil_wdata,
    input        che_pil_ack,
    input        seq_cal_req,
    input        seq_cal_we,
    input [31:0] seq_cal_wdata,
    input        dl_cal_ack,
    // Configuration
    input        ing_slot_start,
    input [43:0] cfg_snap,
    input [ 3:0] cfg_gain_ref,
    input [15:0] cfg_noise_floor,
    input [15:0] cfg_zf_thresh,
    input [15:0] cfg_mmse_thresh,
    input [15:0] cfg_bundle_timeout,
    input [15:0] cfg_child_timeout,
    input [15:0] cfg_merge_timeout,
    input        irq,
    input [31:0] irq_status
);

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  // The checks of each domain wait for its first reset, because the state
  // before it is the random power-up state. The seen flags are checker state
  // with their own initial values, so they do not depend on the
  // initial-state randomization.
  /* verilator lint_off PROCASSINIT */
  bit core_reset_seen = 1'b0;
  bit apb_reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic core_reset_q;
  logic apb_reset_q;
  logic core_checks_off;
  logic apb_checks_off;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_reset_seen <= 1'b1;
      core_reset_q    <= 1'b1;
    end else begin
      core_reset_q <= 1'b0;
    end
  end

  always @(posedge pclk or negedge seq_prst_n) begin
    if (!seq_prst_n) begin
      apb_reset_seen <= 1'b1;
      apb_reset_q    <= 1'b1;
    end else begin
      apb_reset_q <= 1'b0;
    end
  end

  assign core_checks_off = !core_reset_seen || core_reset_q;
  assign apb_checks_off  = !apb_reset_seen || apb_reset_q;

  // --------------------------------------------------------------------------
  // APB, pclk domain
  // --------------------------------------------------------------------------
  a_ready_in_access :
  assert property (@(posedge pclk) disable iff (!apb_reset_seen) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge pclk) disable iff (!apb_reset_seen) pslverr |-> pready);

  a_no_ready_in_reset :
  assert property (@(posedge pclk) apb_reset_seen && apb_reset_q |-> !pready);

  a_error_reads_zero :
  assert property (@(posedge pclk) disable iff (!apb_reset_seen)
      pready && pslverr |-> prdata == 32'd0);

  // The request is held stable until it drops
  a_request_stable :
  assert property (@(posedge pclk) disable iff (apb_checks_off) seq_req_p ##1 seq_req_p |-> $stable(
      seq_req_addr_p
  ) && $stable(
      seq_req_wdata_p
  ) && $stable(
      seq_req_write_p
  ));

  // The request rises only towards a core seen up for several samples, and
  // never with the halt flag that tells the core the request is gone
  a_request_needs_core_up :
  assert property (@(posedge pclk) disable iff (apb_checks_off)
      !seq_req_p && !seq_core_ready |=> !seq_req_p);

  a_halt_without_request :
  assert property (@(posedge pclk) disable iff (apb_checks_off) seq_halt_p |-> !seq_req_p);

  // --------------------------------------------------------------------------
  // Core half, clk domain
  // --------------------------------------------------------------------------
  // A request counts as stale while it is still high from before the last
  // core reset released. The check spans both domains, so it waits for the
  // first reset of each.
  logic stale_request_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      stale_request_q <= seq_req_p;
    end else if (!seq_req_p) begin
      stale_request_q <= 1'b0;
    end
  end

  a_start_needs_up :
  assert property (@(posedge clk) disable iff (core_checks_off)
      seq_start |-> seq_up_c && seq_live_c && !seq_halt_c);

  a_start_fresh_request :
  assert property (@(posedge clk) disable iff (core_checks_off || !apb_reset_seen)
      seq_start |-> !stale_request_q);

  a_up_until_reset :
  assert property (@(posedge clk) disable iff (core_checks_off) seq_up_c |=> seq_up_c);

  a_ack_is_busy :
  assert property (@(posedge clk) disable iff (core_checks_off) seq_ack_c |-> seq_busy_c);

  a_response_stable :
  assert property (@(posedge clk) disable iff (core_checks_off) seq_ack_c ##1 seq_ack_c |-> $stable(
      seq_resp_rdata_c
  ) && $stable(
      seq_resp_err_c
  ));

  a_no_ack_in_reset :
  assert property (@(posedge clk) core_reset_seen && core_reset_q |-> !seq_ack_c && !seq_busy_c);

  // Table requests hold until acknowledged and drop right after
  a_pilot_hold :
  assert property (@(posedge clk) disable iff (core_checks_off)
      seq_pil_req && !che_pil_ack |=>
      seq_pil_req && $stable(
      seq_pil_addr
  ) && $stable(
      seq_pil_we
  ) && $stable(
      seq_pil_wdata
  ));

  a_pilot_release :
  assert property (@(posedge clk) disable iff (core_checks_off)
      seq_pil_req && che_pil_ack |=> !seq_pil_req);

  a_cal_hold :
  assert property (@(posedge clk) disable iff (core_checks_off)
      seq_cal_req && !dl_cal_ack |=> seq_cal_req && $stable(
      seq_cal_we
  ) && $stable(
      seq_cal_wdata
  ));

  a_cal_release :
  assert property (@(posedge clk) disable iff (core_checks_off)
      seq_cal_req && dl_cal_ack |=> !seq_cal_req);

  a_one_table :
  assert property (@(posedge clk) disable iff (core_checks_off) !(seq_pil_req && seq_cal_req));

  a_table_in_access :
  assert property (@(posedge clk) disable iff (core_checks_off)
      seq_pil_req || seq_cal_req |-> seq_busy_c);

  // The active set changes only in the cycle after a slot start
  wire [143:0] active_set = {
    cfg_snap,
    cfg_gain_ref,
    cfg_noise_floor,
    cfg_zf_thresh,
    cfg_mmse_thresh,
    cfg_bundle_timeout,
    cfg_child_timeout,
    cfg_merge_timeout
  };

  logic steady_q;
  logic irq_expect_q;
  logic [143:0] active_set_q;

  always @(posedge clk) begin
    steady_q     <= !ing_slot_start && !core_reset_q;
    irq_expect_q <= |irq_status;
    active_set_q <= active_set;
  end

  a_active_steady :
  assert property (@(posedge clk) disable iff (core_checks_off)
      steady_q |-> active_set == active_set_q);

  // The interrupt follows IRQ_STATUS one cycle later
  a_irq :
  assert property (@(posedge clk) disable iff (core_checks_off) irq == irq_expect_q);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_error_response :
  cover property (@(posedge pclk) pready && pslverr);
  c_request_retried :
  cover property (@(posedge pclk) disable iff (apb_checks_off) seq_apb_retry);
  c_reset_hit :
  cover property (@(posedge pclk) disable iff (apb_checks_off) seq_apb_hit);
  c_wait_served :
  cover property (@(posedge pclk) disable iff (apb_checks_off) seq_apb_wait_done);
  c_pilot_wait :
  cover property (@(posedge clk) disable iff (core_checks_off) seq_pil_req && !che_pil_ack);
  c_irq :
  cover property (@(posedge clk) disable iff (core_checks_off) irq);

endmodule

bind nkr_seq nkr_seq_chk u_seq_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pclk              (pclk),
    .seq_prst_n        (u_apb.seq_prst_n),
    .psel              (psel),
    .penable           (penable),
    .pready            (pready),
    .pslverr           (pslverr),
    .prdata            (prdata),
    .seq_req_p         (seq_req_p),
    .seq_req_write_p   (seq_req_write_p),
    .seq_req_addr_p    (seq_req_addr_p),
    .seq_req_wdata_p   (seq_req_wdata_p),
    .seq_halt_p        (seq_halt_p),
    .seq_live_c        (seq_live_c),
    .seq_up_c          (seq_up_c),
    .seq_ack_c         (seq_ack_c),
    .seq_busy_c        (seq_busy_c),
    .seq_resp_rdata_c  (seq_resp_rdata_c),
    .seq_resp_err_c    (seq_resp_err_c),
    .seq_core_up_p     (u_apb.seq_core_up_p),
    .seq_core_ready    (u_apb.seq_core_ready),
    .seq_apb_retry     (u_apb.seq_state_q == u_apb.ST_REQ && !u_apb.seq_core_up_p && !u_apb.seq_hit),
    .seq_apb_hit       (u_apb.seq_state_q == u_apb.ST_WAIT_CORE && u_apb.seq_hit),
    .seq_apb_wait_done (u_apb.seq_state_q == u_apb.ST_WAIT_CORE && u_apb.seq_core_ready && !u_apb.seq_hit),
    .seq_start         (u_host.seq_start),
    .seq_halt_c        (u_host.seq_halt_c),
    .seq_pil_req       (seq_pil_req),
    .seq_pil_we        (seq_pil_we),
    .seq_pil_addr      (seq_pil_addr),
    .seq_pil_wdata     (seq_pil_wdata),
    .che_pil_ack       (che_pil_ack),
    .seq_cal_req       (seq_cal_req),
    .seq_cal_we        (seq_cal_we),
    .seq_cal_wdata     (seq_cal_wdata),
    .dl_cal_ack        (dl_cal_ack),
    .ing_slot_start    (ing_slot_start),
    .cfg_snap          (cfg_snap),
    .cfg_gain_ref      (cfg_gain_ref),
    .cfg_noise_floor   (cfg_noise_floor),
    .cfg_zf_thresh     (cfg_zf_thresh),
    .cfg_mmse_thresh   (cfg_mmse_thresh),
    .cfg_bundle_timeout(cfg_bundle_timeout),
    .cfg_child_timeout (cfg_child_timeout),
    .cfg_merge_timeout (cfg_merge_timeout),
    .irq               (irq),
    .irq_status        (u_stat.seq_irq_status)
);
