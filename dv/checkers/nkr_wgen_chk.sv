// ============================================================================
// nkr_wgen_chk.sv  Bound checker for weight generation and loads
// ============================================================================

module nkr_wgen_chk #(
    parameter int NKR_ANTENNAS = 64,
    parameter int NKR_LAYERS   = 16,
    parameter int NKR_PRBS     = 273,
    parameter int SLOT_W       = 8,
    parameter int QUAD_IDX_W   = 4,
    parameter int QUAD_W       = 2304
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  root,
    input logic                  inv_wgen_valid,
    input logic                  wgen_inv_ready,
    input logic [         255:0] inv_wgen_data,
    input logic                  inv_wgen_last,
    input logic                  wgen_find_valid,
    input logic                  wst_find_done,
    input logic                  wgen_rd_req,
    input logic [    SLOT_W-1:0] wgen_rd_slot,
    input logic [QUAD_IDX_W-1:0] wgen_rd_quad,
    input logic                  wst_wgen_rd_gnt,
    input logic                  wst_wgen_rd_valid,
    input logic                  wgen_wr_req,
    input logic [    SLOT_W-1:0] wgen_wr_slot,
    input logic [QUAD_IDX_W-1:0] wgen_wr_quad,
    input logic [    QUAD_W-1:0] wgen_wr_data,
    input logic                  wst_wgen_wr_gnt,
    input logic                  wgen_meta_valid,
    input logic [    SLOT_W-1:0] wgen_meta_slot,
    input logic                  wgen_meta_state_valid,
    input logic                  ld0_req,
    input logic                  wst_ld0_done,
    input logic [           1:0] wst_ld0_status,
    input logic                  ld0_rd_req,
    input logic [    SLOT_W-1:0] ld0_rd_slot,
    input logic [QUAD_IDX_W-1:0] ld0_rd_quad,
    input logic                  wst_ld0_rd_gnt,
    input logic                  wst_ld0_rd_valid,
    input logic                  ld0_retire,
    input logic                  ld1_req,
    input logic                  wst_ld1_done,
    input logic [           1:0] wst_ld1_status,
    input logic                  ld1_rd_req,
    input logic [    SLOT_W-1:0] ld1_rd_slot,
    input logic [QUAD_IDX_W-1:0] ld1_rd_quad,
    input logic                  wst_ld1_rd_gnt,
    input logic                  wst_ld1_rd_valid,
    input logic                  ld1_retire,
    input logic                  mac_wgen_dl_valid,
    input logic                  wgen_mac_dl_ready,
    input logic                  wgen_mac_dl_done,
    input logic [           1:0] wgen_mac_dl_status,
    input logic                  ul_quad_valid,
    input logic                  dl_quad_valid,
    input logic                  mac_wgen_ld_valid,
    input logic                  wgen_mac_ld_ready,
    input logic                  wgen_mac_ld_done,
    input logic                  wgen_mac_mu_valid,
    input logic [LANES*MU_CW-1:0] wgen_mac_mu_data,
    input logic                  wgen_mac_row_valid,
    input logic                  mac_wgen_row_ready,
    input logic                  mac_wgen_col_valid,
    // Internal flow control
    input logic                  quad_push,
    input logic                  quad_room,
    input logic                  wb_push,
    input logic                  wb_room,
    input logic                  frame_cut
);

  localparam int QUADS = NKR_ANTENNAS / 4;
  localparam int BODY_BEATS = (NKR_LAYERS + 2) / 3 + NKR_LAYERS * ((NKR_LAYERS + 5) / 6);
  localparam int MU_CW = 40;
  localparam int LANES = 16;
  localparam int BF_INVALID = 71;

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
  assert property (@(posedge clk) reset_seen && in_reset_q |-> !wgen_inv_ready && !wgen_find_valid
      && !wgen_rd_req && !wgen_wr_req && !wgen_meta_valid && !ld0_req && !ld0_rd_req
      && !ld0_retire && !wgen_mac_ld_ready && !wgen_mac_ld_done && !wgen_mac_mu_valid
      && !wgen_mac_row_valid);

  // --------------------------------------------------------------------------
  // Requests held until granted
  // --------------------------------------------------------------------------
  a_read_held :
  assert property (@(posedge clk) disable iff (checks_off)
      wgen_rd_req && !wst_wgen_rd_gnt |=> wgen_rd_req && $stable(
      wgen_rd_slot
  ) && $stable(
      wgen_rd_quad
  ));

  a_write_held :
  assert property (@(posedge clk) disable iff (checks_off)
      wgen_wr_req && !wst_wgen_wr_gnt |=> wgen_wr_req && $stable(
      wgen_wr_slot
  ) && $stable(
      wgen_wr_quad
  ) && $stable(
      wgen_wr_data
  ));

  a_load_read_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ld0_rd_req && !wst_ld0_rd_gnt |=> ld0_rd_req && $stable(
      ld0_rd_slot
  ) && $stable(
      ld0_rd_quad
  ));

  a_row_held :
  assert property (@(posedge clk) disable iff (checks_off)
      wgen_mac_row_valid && !mac_wgen_row_ready |=> wgen_mac_row_valid);

  a_mu_not_under_row :
  assert property (@(posedge clk) disable iff (checks_off)
      wgen_mac_row_valid && mac_wgen_row_ready |-> !wgen_mac_mu_valid);

  // Padding words of the stream never reach the array
  if (NKR_LAYERS < LANES) begin : g_mu_pad
    a_mu_pad_zero :
    assert property (@(posedge clk) disable iff (checks_off)
        wgen_mac_mu_valid |-> wgen_mac_mu_data[LANES*MU_CW-1:NKR_LAYERS*MU_CW] == '0);
  end

  // --------------------------------------------------------------------------
  // Weight store answers, as the interface fixes them
  // --------------------------------------------------------------------------
  a_find_answer :
  assert property (@(posedge clk) disable iff (checks_off) wgen_find_valid |-> ##2 wst_find_done);

  a_load_answer :
  assert property (@(posedge clk) disable iff (checks_off) ld0_req |-> ##2 wst_ld0_done);

  // --------------------------------------------------------------------------
  // Downlink loader
  // --------------------------------------------------------------------------
  a_dl_load_answer :
  assert property (@(posedge clk) disable iff (checks_off) ld1_req |-> ##2 wst_ld1_done);

  a_dl_load_read_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ld1_rd_req && !wst_ld1_rd_gnt |=> ld1_rd_req && $stable(
      ld1_rd_slot
  ) && $stable(
      ld1_rd_quad
  ));

  a_dl_load_read_data :
  assert property (@(posedge clk) disable iff (checks_off)
      ld1_rd_req && wst_ld1_rd_gnt |-> ##2 wst_ld1_rd_valid);

  a_one_quad_writer :
  assert property (@(posedge clk) disable iff (checks_off) !(ul_quad_valid && dl_quad_valid));

  a_dl_closed_in_reset :
  assert property (@(posedge clk) reset_seen && in_reset_q |-> !ld1_req && !ld1_rd_req &&
      !ld1_retire && !wgen_mac_dl_ready && !wgen_mac_dl_done);

  a_read_data :
  assert property (@(posedge clk) disable iff (checks_off)
      wgen_rd_req && wst_wgen_rd_gnt |-> ##2 wst_wgen_rd_valid);

  a_load_read_data :
  assert property (@(posedge clk) disable iff (checks_off)
      ld0_rd_req && wst_ld0_rd_gnt |-> ##2 wst_ld0_rd_valid);

  // --------------------------------------------------------------------------
  // Buffers never overflow
  // --------------------------------------------------------------------------
  a_quad_room :
  assert property (@(posedge clk) disable iff (checks_off) quad_push |-> quad_room);

  a_write_room :
  assert property (@(posedge clk) disable iff (checks_off) wb_push |-> wb_room);

  // --------------------------------------------------------------------------
  // Inverse framing, quads written in order, then the metadata
  // --------------------------------------------------------------------------
  int body_count;
  bit in_body;
  bit framing_ok;
  int written       [int];
  bit meta_ok;
  bit write_ok;
  int loads_open;
  int loads_ok_open;
  int dl_loads_open;
  int dl_loads_ok_open;
  bit load_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written.delete();
      body_count    <= 0;
      in_body       <= 1'b0;
      framing_ok    <= 1'b1;
      meta_ok       <= 1'b1;
      write_ok      <= 1'b1;
      loads_open    <= 0;
      loads_ok_open <= 0;
      dl_loads_open <= 0;
      dl_loads_ok_open <= 0;
      load_ok       <= 1'b1;
    end else begin
      framing_ok <= 1'b1;
      meta_ok    <= 1'b1;
      write_ok   <= 1'b1;
      load_ok    <= 1'b1;

      // A tag beat with INVALID is the whole bundle, any other has the body
      if (inv_wgen_valid && wgen_inv_ready) begin
        if (!in_body) begin
          framing_ok <= inv_wgen_last == inv_wgen_data[BF_INVALID];
          in_body    <= !inv_wgen_last;
          body_count <= 0;
        end else begin
          framing_ok <= inv_wgen_last == (body_count == BODY_BEATS - 1);
          body_count <= body_count + 1;
          if (inv_wgen_last) in_body <= 1'b0;
        end
      end

      if (wgen_wr_req && wst_wgen_wr_gnt) begin
        automatic int done = written.exists(int'(wgen_wr_slot)) ? written[int'(wgen_wr_slot)] : 0;
        write_ok <= int'(wgen_wr_quad) == done;
        // An associative array cannot take a nonblocking assignment
        /* verilator lint_off BLKSEQ */
        written[int'(wgen_wr_slot)] = done + 1;
        /* verilator lint_on BLKSEQ */
      end
      if (wgen_meta_valid) begin
        automatic
        int
        done = written.exists(
            int'(wgen_meta_slot)
        ) ? written[int'(wgen_meta_slot)] : 0;
        meta_ok <= done == (wgen_meta_state_valid ? QUADS : 0);
        written.delete(int'(wgen_meta_slot));
      end

      // Every load request ends in one done, and every OK load in one retire
      loads_open <= loads_open + int'(mac_wgen_ld_valid && wgen_mac_ld_ready) - int'(wgen_mac_ld_done);
      loads_ok_open <= loads_ok_open + int'(wst_ld0_done && wst_ld0_status == 2'd0) - int'(ld0_retire);
      dl_loads_open <= dl_loads_open + int'(mac_wgen_dl_valid && wgen_mac_dl_ready)
          - int'(wgen_mac_dl_done);
      dl_loads_ok_open <= dl_loads_ok_open + int'(wst_ld1_done && wst_ld1_status == 2'd0)
          - int'(ld1_retire);
      load_ok <= loads_open >= 0 && loads_open <= 1 && loads_ok_open >= 0 && loads_ok_open <= 1
          && dl_loads_open >= 0 && dl_loads_open <= 1 && dl_loads_ok_open >= 0
          && dl_loads_ok_open <= 1;
    end
  end

  // Off the root the inverse stream comes from the link, which can cut a
  // frame, so this input rule holds at the root only.
  a_inverse_framing :
  assert property (@(posedge clk) disable iff (checks_off || !root) framing_ok);

  a_write_order :
  assert property (@(posedge clk) disable iff (checks_off) write_ok);

  a_meta_after_writes :
  assert property (@(posedge clk) disable iff (checks_off) meta_ok);

  a_load_balance :
  assert property (@(posedge clk) disable iff (checks_off) load_ok);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic last_taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_taken_q <= 1'b0;
    end else begin
      last_taken_q <= inv_wgen_valid && wgen_inv_ready && inv_wgen_last;
    end
  end

  c_invalid_tag :
  cover property (@(posedge clk) disable iff (checks_off)
      inv_wgen_valid && wgen_inv_ready && !in_body && inv_wgen_last && inv_wgen_data[BF_INVALID]);

  c_frame_cut :
  cover property (@(posedge clk) disable iff (checks_off) frame_cut);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (checks_off)
      last_taken_q && inv_wgen_valid && wgen_inv_ready && !inv_wgen_data[BF_INVALID]);

endmodule

bind nkr_wgen nkr_wgen_chk #(
    .NKR_ANTENNAS(NKR_ANTENNAS),
    .NKR_LAYERS  (NKR_LAYERS),
    .NKR_PRBS    (NKR_PRBS),
    .SLOT_W      (NKR_WST_SLOT_W),
    .QUAD_IDX_W  (NKR_QUAD_IDX_W),
    .QUAD_W      (NKR_QUAD_W)
) u_wgen_chk (
    .clk                  (clk),
`ifdef NKR_TOP_BINDS
    // Upward reference to the chip that holds this instance
    .root                 (nkr_top.cfg_root),
`else
    .root                 (1'b1),
`endif
    .rst_n                (rst_n),
    .inv_wgen_valid       (inv_wgen_valid),
    .wgen_inv_ready       (wgen_inv_ready),
    .inv_wgen_data        (inv_wgen_data),
    .inv_wgen_last        (inv_wgen_last),
    .wgen_find_valid      (wgen_find_valid),
    .wst_find_done        (wst_find_done),
    .wgen_rd_req          (wgen_rd_req),
    .wgen_rd_slot         (wgen_rd_slot),
    .wgen_rd_quad         (wgen_rd_quad),
    .wst_wgen_rd_gnt      (wst_wgen_rd_gnt),
    .wst_wgen_rd_valid    (wst_wgen_rd_valid),
    .wgen_wr_req          (wgen_wr_req),
    .wgen_wr_slot         (wgen_wr_slot),
    .wgen_wr_quad         (wgen_wr_quad),
    .wgen_wr_data         (wgen_wr_data),
    .wst_wgen_wr_gnt      (wst_wgen_wr_gnt),
    .wgen_meta_valid      (wgen_meta_valid),
    .wgen_meta_slot       (wgen_meta_slot),
    .wgen_meta_state_valid(wgen_meta_state_valid),
    .ld0_req              (ld0_req),
    .wst_ld0_done         (wst_ld0_done),
    .wst_ld0_status       (wst_ld0_status),
    .ld0_rd_req           (ld0_rd_req),
    .ld0_rd_slot          (ld0_rd_slot),
    .ld0_rd_quad          (ld0_rd_quad),
    .wst_ld0_rd_gnt       (wst_ld0_rd_gnt),
    .wst_ld0_rd_valid     (wst_ld0_rd_valid),
    .ld0_retire           (ld0_retire),
    .ld1_req              (ld1_req),
    .wst_ld1_done         (wst_ld1_done),
    .wst_ld1_status       (wst_ld1_status),
    .ld1_rd_req           (ld1_rd_req),
    .ld1_rd_slot          (ld1_rd_slot),
    .ld1_rd_quad          (ld1_rd_quad),
    .wst_ld1_rd_gnt       (wst_ld1_rd_gnt),
    .wst_ld1_rd_valid     (wst_ld1_rd_valid),
    .ld1_retire           (ld1_retire),
    .mac_wgen_dl_valid    (mac_wgen_dl_valid),
    .wgen_mac_dl_ready    (wgen_mac_dl_ready),
    .wgen_mac_dl_done     (wgen_mac_dl_done),
    .wgen_mac_dl_status   (wgen_mac_dl_status),
    .ul_quad_valid        (wgen_ul_quad_valid),
    .dl_quad_valid        (wgen_dl_quad_valid),
    .mac_wgen_ld_valid    (mac_wgen_ld_valid),
    .wgen_mac_ld_ready    (wgen_mac_ld_ready),
    .wgen_mac_ld_done     (wgen_mac_ld_done),
    .wgen_mac_mu_valid    (wgen_mac_mu_valid),
    .wgen_mac_mu_data     (wgen_mac_mu_data),
    .wgen_mac_row_valid   (wgen_mac_row_valid),
    .mac_wgen_row_ready   (mac_wgen_row_ready),
    .mac_wgen_col_valid   (mac_wgen_col_valid),
    .quad_push            (wst_wgen_rd_valid),
    .quad_room            (u_row.wgen_qbuf_wr_ready),
    .wb_push              (u_wb.wgen_quad_push),
    .wb_room              (u_wb.wgen_wb_wr_ready),
    .frame_cut            (u_in.wgen_in_short || u_in.wgen_in_long)
);
