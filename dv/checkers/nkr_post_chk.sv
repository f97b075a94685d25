// ============================================================================
// nkr_post_chk.sv  Assertions on the merge and output unit
// ============================================================================

module nkr_post_chk #(
    parameter NKR_LAYERS = 16
) (
    input         clk,
    input         rst_n,
    input         cfg_root,
    input         cfg_parent_en,
    input [  1:0] cfg_child_en,
    // Ports
    input         ul_out_tvalid,
    input         ul_out_tready,
    input [511:0] ul_out_tdata,
    input [323:0] ul_out_tuser,
    input         ul_out_tlast,
    input         post_up_valid,
    input         lnk_up_det_ready,
    input [255:0] post_up_data,
    input         post_up_last,
    input         post_c0_det_ready,
    input         post_c1_det_ready,
    input [ 31:0] post_err,
    input [ 15:0] post_cnt,
    // Buffers
    input         in_valid_q,
    input         align_wr_ready,
    input         c0_rec_valid,
    input         c0_rec_ready,
    input         c1_rec_valid,
    input         c1_rec_ready,
    input         lnk_c0_det_valid,
    input         lnk_c1_det_valid,
    input         hdr_push,
    input         hdr_wr_ready,
    input [  4:0] hdr_count,
    input         side_ok,
    input         side_write,
    input [  4:0] side_next,
    input         side_read,
    input [  4:0] side_read_ref,
    // Merge decision
    input         align_rd_valid,
    input         align_rd_ready,
    input         c0_head_valid,
    input         c0_head_ready,
    input         c1_head_valid,
    input         c1_head_ready,
    input         c0_match,
    input         c0_stale,
    input         c1_match,
    input         c1_stale,
    input         mrg_valid,
    input [ 15:0] mrg_flags
);

  localparam [31:0] POST_ERRORS = (32'd1 << 7) | (32'd1 << 8) | (32'd1 << 16);
  localparam [15:0] POST_COUNTERS = (16'd1 << 1) | (16'd1 << 2) | (16'd1 << 7) | (16'd1 << 8);

  default clocking cb @(posedge clk);
  endclocking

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

  default disable iff (checks_off);

  a_no_output_in_reset :
  assert property (disable iff (1'b0)
      reset_seen && in_reset_q |-> !ul_out_tvalid && !post_up_valid);

  a_no_input_in_reset :
  assert property (disable iff (1'b0)
      reset_seen && in_reset_q |-> !post_c0_det_ready && !post_c1_det_ready);

  // --------------------------------------------------------------------------
  // Output handshakes
  // --------------------------------------------------------------------------
  a_ul_hold :
  assert property (ul_out_tvalid && !ul_out_tready && $stable(
      cfg_root
  ) ##1 $stable(
      cfg_root
  ) |-> ul_out_tvalid && $stable(
      ul_out_tdata
  ) && $stable(
      ul_out_tuser
  ) && $stable(
      ul_out_tlast
  ));

  a_up_hold :
  assert property (post_up_valid && !lnk_up_det_ready ##1 $stable(
      cfg_root
  ) |-> post_up_valid && $stable(
      post_up_data
  ) && $stable(
      post_up_last
  ));

  a_role_outputs :
  assert property (!(ul_out_tvalid && post_up_valid));

  a_ul_only_at_root :
  assert property (ul_out_tvalid |-> cfg_root);

  // --------------------------------------------------------------------------
  // Buffers
  // --------------------------------------------------------------------------
  // The forced merge keeps room for every RE from mac.
  a_align_never_drops :
  assert property (in_valid_q |-> align_wr_ready);

  // Bundles of at least 12 REs never fill the side table.
  a_side_room :
  assert property (in_valid_q |-> side_ok);

  a_side_read_not_written :
  assert property (!(side_write && side_read && side_next == side_read_ref));

  // A child RE that finds its queue full holds the link beat.
  a_child0_no_loss :
  assert property (c0_rec_valid && !c0_rec_ready |-> !post_c0_det_ready);

  a_child1_no_loss :
  assert property (c1_rec_valid && !c1_rec_ready |-> !post_c1_det_ready);

  // At most one short frame and twelve full ones wait.
  a_header_room :
  assert property (hdr_push |-> hdr_wr_ready);

  a_header_level :
  assert property (hdr_count <= 5'd13);

  // --------------------------------------------------------------------------
  // Merge
  // --------------------------------------------------------------------------
  a_match_not_stale0 :
  assert property (!(c0_match && c0_stale));

  a_match_not_stale1 :
  assert property (!(c1_match && c1_stale));

  a_take_needs_head :
  assert property (align_rd_ready |-> align_rd_valid);

  // An enabled child's head leaves only with its RE or as a stale entry
  a_child0_pop :
  assert property (
      cfg_child_en[0] && c0_head_valid && c0_head_ready |->
      (align_rd_ready && c0_match) || (align_rd_valid && c0_stale));

  a_child1_pop :
  assert property (
      cfg_child_en[1] && c1_head_valid && c1_head_ready |->
      (align_rd_ready && c1_match) || (align_rd_valid && c1_stale));

  // A timed-out RE is never passed on with its partials
  a_merge_to_flag :
  assert property (post_err[8] |-> $past(mrg_valid, 1) && $past(mrg_flags[7], 1));

  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------
  a_error_bits :
  assert property ((post_err & ~POST_ERRORS) == 32'd0);

  a_counter_bits :
  assert property ((post_cnt & ~POST_COUNTERS) == 16'd0);

  a_overflow_counted :
  assert property (post_err[16] |-> post_cnt[8]);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_merge_timeout :
  cover property (post_err[8]);
  c_stale :
  cover property (post_err[7]);
  c_overflow :
  cover property (post_err[16]);
  c_up_frame :
  cover property (post_up_valid && lnk_up_det_ready && post_up_last);
  c_child_backpressure :
  cover property (lnk_c0_det_valid && !post_c0_det_ready);

endmodule

bind nkr_post nkr_post_chk #(
    .NKR_LAYERS(NKR_LAYERS)
) u_post_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_root         (cfg_root),
    .cfg_parent_en    (cfg_parent_en),
    .cfg_child_en     (cfg_child_en),
    .ul_out_tvalid    (ul_out_tvalid),
    .ul_out_tready    (ul_out_tready),
    .ul_out_tdata     (ul_out_tdata),
    .ul_out_tuser     (ul_out_tuser),
    .ul_out_tlast     (ul_out_tlast),
    .post_up_valid    (post_up_valid),
    .lnk_up_det_ready (lnk_up_det_ready),
    .post_up_data     (post_up_data),
    .post_up_last     (post_up_last),
    .post_c0_det_ready(post_c0_det_ready),
    .post_c1_det_ready(post_c1_det_ready),
    .post_err         (post_err),
    .post_cnt         (post_cnt),
    .in_valid_q       (in_valid_q),
    .align_wr_ready   (align_wr_ready),
    .c0_rec_valid     (c0_rec_valid),
    .c0_rec_ready     (c0_rec_ready),
    .c1_rec_valid     (c1_rec_valid),
    .c1_rec_ready     (c1_rec_ready),
    .lnk_c0_det_valid (lnk_c0_det_valid),
    .lnk_c1_det_valid (lnk_c1_det_valid),
    .hdr_push         (u_pack.hdr_push),
    .hdr_wr_ready     (u_pack.hdr_wr_ready),
    .hdr_count        (u_pack.hdr_count),
    .side_ok          (side_ok),
    .side_write       (side_write),
    .side_next        (side_next_q),
    .side_read        (mrg_ref_valid),
    .side_read_ref    (mrg_ref),
    .align_rd_valid   (loc_valid),
    .align_rd_ready   (loc_ready),
    .c0_head_valid    (c0_head_valid),
    .c0_head_ready    (c0_head_ready),
    .c1_head_valid    (c1_head_valid),
    .c1_head_ready    (c1_head_ready),
    .c0_match         (u_merge.c0_match),
    .c0_stale         (u_merge.c0_stale),
    .c1_match         (u_merge.c1_match),
    .c1_stale         (u_merge.c1_stale),
    .mrg_valid        (u_merge.mrg_valid_s1),
    .mrg_flags        (u_merge.mrg_flags_s1)
);
