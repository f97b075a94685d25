// ============================================================================
// nkr_ing_chk.sv  Bound checker for nkr_ing
// ============================================================================

module nkr_ing_chk #(
    parameter int NKR_ANTENNAS = 64,
    parameter int NKR_LAYERS   = 16,
    parameter int NKR_PRBS     = 273
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ul_in_tvalid,
    input logic                          ul_in_tready,
    input logic                          ul_in_tlast,
    input logic [                  30:0] ul_in_tag,
    input logic                          ing_slot_start,
    input logic                          ing_pil_valid,
    input logic [                   3:0] ing_pil_beat,
    input logic                          ing_pil_last,
    input logic [                  30:0] ing_pil_tag,
    input logic                          ing_pil_bundle_first,
    input logic                          ing_pil_bundle_last,
    input logic                          ing_sym_start,
    input logic                          ing_dat_valid,
    input logic                          mac_dat_ready,
    input logic [                 511:0] ing_dat_data,
    input logic [                   3:0] ing_dat_beat,
    input logic                          ing_dat_last,
    input logic [                  30:0] ing_dat_tag,
    input logic [                  15:0] ing_dat_flags,
    input logic                          ing_pwr_valid,
    input logic [                  31:0] ing_err,
    input logic [                  15:0] ing_cnt
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam logic [31:0] ERR_USED = (32'd1 << NKR_ERR_FRAMING) | (32'd1 << NKR_ERR_IN_SAT) |
                                     (32'd1 << NKR_ERR_FIFO_OVF) | (32'd1 << NKR_ERR_NO_WEIGHTS);
  localparam logic [15:0] CNT_USED = (16'd1 << NKR_CNT_UL_RE_IN) | (16'd1 << NKR_CNT_FRAMING) |
                                     (16'd1 << NKR_CNT_FIFO_OVF);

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
  assert property (@(posedge clk) reset_seen && in_reset_q |-> !ul_in_tready && !ing_pil_valid &&
                   !ing_dat_valid && !ing_slot_start && ing_err == '0 && ing_cnt == '0);

  a_never_stalled :
  assert property (@(posedge clk) disable iff (checks_off) $past(
      rst_n
  ) && !$past(
      in_reset_q
  ) |-> ul_in_tready);

  // --------------------------------------------------------------------------
  // Input beats
  // --------------------------------------------------------------------------
  logic in_open_q;
  logic [30:0] in_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q <= 1'b0;
    end else if (ul_in_tvalid && ul_in_tready) begin
      in_open_q <= !ul_in_tlast;
      in_tag_q  <= ul_in_tag;
    end
  end

  // The design takes the tag of an RE from its first beat only, so a tag
  // that changes inside an RE is an input fault it cannot flag.
  a_in_tag_held :
  assert property (@(posedge clk) disable iff (checks_off) ul_in_tvalid && ul_in_tready &&
                   in_open_q |-> ul_in_tag == in_tag_q);

  // --------------------------------------------------------------------------
  // Pilot beats
  // --------------------------------------------------------------------------
  int pil_next_beat;
  logic [30:0] pil_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_next_beat <= 0;
    end else if (ing_pil_valid) begin
      pil_next_beat <= ing_pil_last ? 0 : pil_next_beat + 1;
      pil_tag_q     <= ing_pil_tag;
    end
  end

  a_pil_beat_order :
  assert property (@(posedge clk) disable iff (checks_off) ing_pil_valid |-> int'(
      ing_pil_beat
  ) == pil_next_beat);

  a_pil_last_beat :
  assert property (@(posedge clk) disable iff (checks_off) ing_pil_valid |-> ing_pil_last == (int'(
      ing_pil_beat
  ) == NKR_BEATS - 1));

  a_pil_tag_held :
  assert property (@(posedge clk) disable iff (checks_off) ing_pil_valid && pil_next_beat != 0
                   |-> ing_pil_tag == pil_tag_q);

  a_pil_markers_apart :
  assert property (@(posedge clk) disable iff (checks_off) ing_pil_valid |-> !(
      ing_pil_bundle_first && ing_pil_bundle_last));

  // --------------------------------------------------------------------------
  // Data REs
  // --------------------------------------------------------------------------
  a_dat_valid_held :
  assert property (@(posedge clk) disable iff (checks_off) ing_dat_valid && !mac_dat_ready |=>
                   ing_dat_valid);

  a_dat_held :
  assert property (@(posedge clk) disable iff (checks_off) ing_dat_valid && !mac_dat_ready |=>
                   $stable(
      ing_dat_data
  ) && $stable(
      ing_dat_tag
  ) && $stable(
      ing_dat_beat
  ) && $stable(
      ing_dat_flags
  ));

  a_dat_last_beat :
  assert property (@(posedge clk) disable iff (checks_off) ing_dat_valid |-> ing_dat_last == (int'(
      ing_dat_beat
  ) == NKR_BEATS - 1));

  a_dat_flags_known :
  assert property (@(posedge clk) disable iff (checks_off) ing_dat_valid |-> (ing_dat_flags & ~(
      (16'd1 << NKR_FL_NO_WEIGHTS) | (16'd1 << NKR_FL_FRAMING) | (16'd1 << NKR_FL_IN_SAT) |
      (16'd1 << NKR_FL_RANGE))) == 16'd0);

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  a_err_bits :
  assert property (@(posedge clk) disable iff (checks_off) (ing_err & ~ERR_USED) == '0);

  a_cnt_bits :
  assert property (@(posedge clk) disable iff (checks_off) (ing_cnt & ~CNT_USED) == '0);

  a_overflow_counted :
  assert property (@(posedge clk) disable iff (checks_off) ing_err[NKR_ERR_FIFO_OVF] ==
                   ing_cnt[NKR_CNT_FIFO_OVF]);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_slot_start :
  cover property (@(posedge clk) disable iff (checks_off) ing_slot_start);

  c_dat_stall :
  cover property (@(posedge clk) disable iff (checks_off) ing_dat_valid && !mac_dat_ready);

  c_overflow :
  cover property (@(posedge clk) disable iff (checks_off) ing_cnt[NKR_CNT_FIFO_OVF]);

  c_framing :
  cover property (@(posedge clk) disable iff (checks_off) ing_cnt[NKR_CNT_FRAMING]);

  c_power :
  cover property (@(posedge clk) disable iff (checks_off) ing_pwr_valid);

  c_symbol :
  cover property (@(posedge clk) disable iff (checks_off) ing_sym_start && ing_pil_valid);

  c_input_last :
  cover property (@(posedge clk) disable iff (checks_off) ul_in_tvalid && ul_in_tlast);

  c_pilot_slot_end :
  cover property (@(posedge clk) disable iff (checks_off)
      ing_pil_valid && ing_pil_last && ing_pil_tag[NKR_TAG_SYM_LSB+:4] == 4'd13);

endmodule

bind nkr_ing nkr_ing_chk #(
    .NKR_ANTENNAS(NKR_ANTENNAS),
    .NKR_LAYERS  (NKR_LAYERS),
    .NKR_PRBS    (NKR_PRBS)
) u_ing_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ul_in_tvalid        (ul_in_tvalid),
    .ul_in_tready        (ul_in_tready),
    .ul_in_tlast         (ul_in_tlast),
    .ul_in_tag           (ul_in_tuser[30:0]),
    .ing_slot_start      (ing_slot_start),
    .ing_pil_valid       (ing_pil_valid),
    .ing_pil_beat        (4'(ing_pil_beat)),
    .ing_pil_last        (ing_pil_last),
    .ing_pil_tag         (ing_pil_tag),
    .ing_pil_bundle_first(ing_pil_bundle_first),
    .ing_pil_bundle_last (ing_pil_bundle_last),
    .ing_sym_start       (ing_sym_start),
    .ing_dat_valid       (ing_dat_valid),
    .mac_dat_ready       (mac_dat_ready),
    .ing_dat_data        (ing_dat_data),
    .ing_dat_beat        (4'(ing_dat_beat)),
    .ing_dat_last        (ing_dat_last),
    .ing_dat_tag         (ing_dat_tag),
    .ing_dat_flags       (ing_dat_flags),
    .ing_pwr_valid       (ing_pwr_valid),
    .ing_err             (ing_err),
    .ing_cnt             (ing_cnt)
);
