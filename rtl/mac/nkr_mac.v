// ============================================================================
// nkr_mac.v  Shared CMAC array for detection, weights and precoding
// ============================================================================

module nkr_mac #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input ing_dat_valid,
    output mac_dat_ready,
    input [NKR_BEAT_W-1:0] ing_dat_data,
    input [NKR_BEAT_IDX_W-1:0] ing_dat_beat,
    input ing_dat_last,
    input [NKR_TAG_W-1:0] ing_dat_tag,
    input [NKR_BUNDLE_W-1:0] ing_dat_bundle,
    input [NKR_GEN_W-1:0] ing_dat_gen,
    input [NKR_FLAG_W-1:0] ing_dat_flags,
    input [NKR_SNAP_W-1:0] ing_dat_snap,
    output mac_re_valid,
    output [NKR_PART_CW*NKR_LAYERS-1:0] mac_re_part,
    output [NKR_TAG_W-1:0] mac_re_tag,
    output [NKR_GEN_W-1:0] mac_re_gen,
    output [NKR_BUNDLE_W-1:0] mac_re_bundle,
    output [NKR_FLAG_W-1:0] mac_re_flags,
    output [NKR_SNAP_W-1:0] mac_re_snap,
    output [NKR_META_W-1:0] mac_re_meta,
    output mac_wgen_ld_valid,
    input wgen_mac_ld_ready,
    output [NKR_GEN_W-1:0] mac_wgen_ld_gen,
    output [NKR_BUNDLE_W-1:0] mac_wgen_ld_bundle,
    output mac_wgen_ld_set,
    input wgen_mac_quad_valid,
    input wgen_mac_quad_set,
    input [NKR_QUAD_IDX_W-1:0] wgen_mac_quad_idx,
    input [NKR_QUAD_W-1:0] wgen_mac_quad_data,
    input wgen_mac_meta_valid,
    input wgen_mac_meta_set,
    input [NKR_META_W-1:0] wgen_mac_meta_data,
    input wgen_mac_ld_done,
    input wgen_mac_ld_set,
    input [NKR_LD_W-1:0] wgen_mac_ld_status,
    input wgen_mac_mu_valid,
    input [MAC_ROW_IDX_W-1:0] wgen_mac_mu_row,
    input [MAC_MU_W-1:0] wgen_mac_mu_data,
    input [MAC_SHIFT_W-1:0] wgen_mac_mu_gsh,
    input wgen_mac_row_valid,
    output mac_wgen_row_ready,
    input [MAC_OPS_W-1:0] wgen_mac_row_data,
    output mac_wgen_col_valid,
    output [NKR_ROW_W-1:0] mac_wgen_col_data,
    output [NKR_LAYERS-1:0] mac_wgen_col_sat,
    input dl_mac_ld_valid,
    output mac_dl_ld_ready,
    input [NKR_GEN_W-1:0] dl_mac_ld_gen,
    input [NKR_BUNDLE_W-1:0] dl_mac_ld_bundle,
    output mac_dl_ld_set,
    output mac_wgen_dl_valid,
    input wgen_mac_dl_ready,
    output [NKR_GEN_W-1:0] mac_wgen_dl_gen,
    output [NKR_BUNDLE_W-1:0] mac_wgen_dl_bundle,
    output mac_wgen_dl_set,
    input wgen_mac_dl_done,
    input wgen_mac_dl_set,
    input [NKR_LD_W-1:0] wgen_mac_dl_status,
    output mac_dl_ld_done,
    output [NKR_LD_W-1:0] mac_dl_ld_status,
    output mac_dl_lost,
    output mac_dl_lost_set,
    input dl_mac_free,
    input dl_mac_free_set,
    input dl_mac_valid,
    output mac_dl_ready,
    input [NKR_BEAT_IDX_W-1:0] dl_mac_beat,
    input dl_mac_set,
    input dl_mac_zero,
    input [MAC_OPS_W-1:0] dl_mac_sym,
    input [MAC_USER_W-1:0] dl_mac_user,
    output mac_dl_valid,
    output [NKR_BEAT_IDX_W-1:0] mac_dl_beat,
    output [MAC_USER_W-1:0] mac_dl_user,
    output [2*MAC_SUM_W*NKR_LANES-1:0] mac_dl_sum
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam MAC_ROW_IDX_W = (NKR_LAYERS > 1) ? $clog2(NKR_LAYERS) : 1;
  localparam MAC_SHIFT_W = NKR_IR_GSH_W;
  localparam MAC_SUM_W = 2 * NKR_EST_W + 5;
  localparam MAC_LSUM_W = NKR_MU_W + NKR_EST_W + 5;
  localparam MAC_OPS_W = NKR_LANES * NKR_WORD_W;
  localparam MAC_MU_W = NKR_LANES * NKR_MU_CW;
  localparam MAC_USER_W = NKR_DL_OUT_USER_W;
  localparam MAC_RUN_W = 2;
  localparam MAC_INFO_W = NKR_SNAP_W + NKR_TAG_W + NKR_GEN_W + NKR_BUNDLE_W + NKR_FLAG_W;
  localparam CMACS = NKR_LAYERS * NKR_LANES;

  // Control word of stages s1 to s6
  localparam CTL_W = NKR_BEAT_IDX_W + 5 + MAC_RUN_W + NKR_LD_W + MAC_INFO_W + MAC_USER_W;
  localparam STAGES = 6;

  // --------------------------------------------------------------------------
  // Front end and stage s0
  // --------------------------------------------------------------------------
  wire                      mac_det_s0;
  wire                      mac_gen_s0;
  wire                      mac_dl_s0;
  wire [NKR_BEAT_IDX_W-1:0] mac_beat_s0;
  wire                      mac_set_s0;
  wire                      mac_zero_s0;
  wire                      mac_first_s0;
  wire                      mac_last_s0;
  wire                      mac_start_s0;
  wire [     MAC_RUN_W-1:0] mac_run_s0;
  wire [      NKR_LD_W-1:0] mac_status_s0;
  wire [    MAC_INFO_W-1:0] mac_info_s0;
  wire [    MAC_USER_W-1:0] mac_user_s0;
  wire [     MAC_OPS_W-1:0] mac_op_s0;
  wire                      mac_release_valid;
  wire [     MAC_RUN_W-1:0] mac_release_run;

  nkr_mac_front #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_front (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_dat_valid     (ing_dat_valid),
      .mac_dat_ready     (mac_dat_ready),
      .ing_dat_data      (ing_dat_data),
      .ing_dat_beat      (ing_dat_beat),
      .ing_dat_last      (ing_dat_last),
      .ing_dat_tag       (ing_dat_tag),
      .ing_dat_bundle    (ing_dat_bundle),
      .ing_dat_gen       (ing_dat_gen),
      .ing_dat_flags     (ing_dat_flags),
      .ing_dat_snap      (ing_dat_snap),
      .mac_wgen_ld_valid (mac_wgen_ld_valid),
      .wgen_mac_ld_ready (wgen_mac_ld_ready),
      .mac_wgen_ld_gen   (mac_wgen_ld_gen),
      .mac_wgen_ld_bundle(mac_wgen_ld_bundle),
      .mac_wgen_ld_set   (mac_wgen_ld_set),
      .wgen_mac_ld_done  (wgen_mac_ld_done),
      .wgen_mac_ld_set   (wgen_mac_ld_set),
      .wgen_mac_ld_status(wgen_mac_ld_status),
      .wgen_mac_row_valid(wgen_mac_row_valid),
      .mac_wgen_row_ready(mac_wgen_row_ready),
      .wgen_mac_row_data (wgen_mac_row_data),
      .dl_mac_ld_valid   (dl_mac_ld_valid),
      .mac_dl_ld_ready   (mac_dl_ld_ready),
      .dl_mac_ld_gen     (dl_mac_ld_gen),
      .dl_mac_ld_bundle  (dl_mac_ld_bundle),
      .mac_dl_ld_set     (mac_dl_ld_set),
      .mac_wgen_dl_valid (mac_wgen_dl_valid),
      .wgen_mac_dl_ready (wgen_mac_dl_ready),
      .mac_wgen_dl_gen   (mac_wgen_dl_gen),
      .mac_wgen_dl_bundle(mac_wgen_dl_bundle),
      .mac_wgen_dl_set   (mac_wgen_dl_set),
      .wgen_mac_dl_done  (wgen_mac_dl_done),
      .wgen_mac_dl_set   (wgen_mac_dl_set),
      .wgen_mac_dl_status(wgen_mac_dl_status),
      .mac_dl_ld_done    (mac_dl_ld_done),
      .mac_dl_ld_status  (mac_dl_ld_status),
      .mac_dl_lost       (mac_dl_lost),
      .mac_dl_lost_set   (mac_dl_lost_set),
      .dl_mac_free       (dl_mac_free),
      .dl_mac_free_set   (dl_mac_free_set),
      .dl_mac_valid      (dl_mac_valid),
      .mac_dl_ready      (mac_dl_ready),
      .dl_mac_beat       (dl_mac_beat),
      .dl_mac_set        (dl_mac_set),
      .dl_mac_zero       (dl_mac_zero),
      .dl_mac_sym        (dl_mac_sym),
      .dl_mac_user       (dl_mac_user),
      .mac_release_valid (mac_release_valid),
      .mac_release_run   (mac_release_run),
      .mac_det_s0        (mac_det_s0),
      .mac_gen_s0        (mac_gen_s0),
      .mac_dl_s0         (mac_dl_s0),
      .mac_beat_s0       (mac_beat_s0),
      .mac_set_s0        (mac_set_s0),
      .mac_zero_s0       (mac_zero_s0),
      .mac_first_s0      (mac_first_s0),
      .mac_last_s0       (mac_last_s0),
      .mac_start_s0      (mac_start_s0),
      .mac_run_s0        (mac_run_s0),
      .mac_status_s0     (mac_status_s0),
      .mac_info_s0       (mac_info_s0),
      .mac_user_s0       (mac_user_s0),
      .mac_op_s0         (mac_op_s0)
  );

  // --------------------------------------------------------------------------
  // Weight registers
  // --------------------------------------------------------------------------
  wire [       CMACS*NKR_MU_CW-1:0] mac_wsel_s0;
  wire [NKR_LAYERS*MAC_SHIFT_W-1:0] mac_shift_s0;
  wire [            NKR_META_W-1:0] mac_meta_s6;
  wire                              mac_set_s6;

  nkr_mac_wreg #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_wreg (
      .clk                (clk),
      .wgen_mac_quad_valid(wgen_mac_quad_valid),
      .wgen_mac_quad_set  (wgen_mac_quad_set),
      .wgen_mac_quad_idx  (wgen_mac_quad_idx),
      .wgen_mac_quad_data (wgen_mac_quad_data),
      .wgen_mac_meta_valid(wgen_mac_meta_valid),
      .wgen_mac_meta_set  (wgen_mac_meta_set),
      .wgen_mac_meta_data (wgen_mac_meta_data),
      .wgen_mac_mu_valid  (wgen_mac_mu_valid),
      .wgen_mac_mu_row    (wgen_mac_mu_row),
      .wgen_mac_mu_data   (wgen_mac_mu_data),
      .wgen_mac_mu_gsh    (wgen_mac_mu_gsh),
      .mac_gen_s0         (mac_gen_s0),
      .mac_set_s0         (mac_set_s0),
      .mac_beat_s0        (mac_beat_s0),
      .mac_wsel_s0        (mac_wsel_s0),
      .mac_shift_s0       (mac_shift_s0),
      .mac_set_s6         (mac_set_s6),
      .mac_meta_s6        (mac_meta_s6)
  );

  // --------------------------------------------------------------------------
  // Control pipeline s1 to s6
  // --------------------------------------------------------------------------
  reg [STAGES:1] mac_det_q;
  reg [STAGES:1] mac_gen_q;
  reg [STAGES:1] mac_dl_q;
  reg [CTL_W-1:0] mac_ctl_q[1:STAGES];
  wire [CTL_W-1:0] mac_ctl_s0 = {
    mac_beat_s0,
    mac_set_s0,
    mac_zero_s0,
    mac_first_s0,
    mac_last_s0,
    mac_start_s0,
    mac_run_s0,
    mac_status_s0,
    mac_info_s0,
    mac_user_s0
  };
  wire mac_v_s0 = mac_det_s0 || mac_gen_s0 || mac_dl_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_det_q <= {STAGES{1'b0}};
      mac_gen_q <= {STAGES{1'b0}};
      mac_dl_q  <= {STAGES{1'b0}};
    end else begin
      mac_det_q <= {mac_det_q[STAGES-1:1], mac_det_s0};
      mac_gen_q <= {mac_gen_q[STAGES-1:1], mac_gen_s0};
      mac_dl_q  <= {mac_dl_q[STAGES-1:1], mac_dl_s0};
    end
  end

  integer ctl_stage;
  always @(posedge clk) begin
    if (mac_v_s0) begin
      mac_ctl_q[1] <= mac_ctl_s0;
    end
    for (ctl_stage = 2; ctl_stage <= STAGES; ctl_stage = ctl_stage + 1) begin
      if (mac_det_q[ctl_stage-1] || mac_gen_q[ctl_stage-1] || mac_dl_q[ctl_stage-1]) begin
        mac_ctl_q[ctl_stage] <= mac_ctl_q[ctl_stage-1];
      end
    end
  end

  // Shifts travel with the beat, so mu and a released set can change behind it
  reg [NKR_LAYERS*MAC_SHIFT_W-1:0] mac_shift_q[1:4];

  integer shift_stage;
  always @(posedge clk) begin
    if (mac_det_s0 || mac_gen_s0) begin
      mac_shift_q[1] <= mac_shift_s0;
    end
    for (shift_stage = 2; shift_stage <= 4; shift_stage = shift_stage + 1) begin
      if (mac_det_q[shift_stage-1] || mac_gen_q[shift_stage-1]) begin
        mac_shift_q[shift_stage] <= mac_shift_q[shift_stage-1];
      end
    end
  end

  // Fields of a stage
  localparam CTL_USER_LSB = 0;
  localparam CTL_INFO_LSB = CTL_USER_LSB + MAC_USER_W;
  localparam CTL_STATUS_LSB = CTL_INFO_LSB + MAC_INFO_W;
  localparam CTL_RUN_LSB = CTL_STATUS_LSB + NKR_LD_W;
  localparam CTL_START_LSB = CTL_RUN_LSB + MAC_RUN_W;
  localparam CTL_LAST_LSB = CTL_START_LSB + 1;
  localparam CTL_FIRST_LSB = CTL_LAST_LSB + 1;
  localparam CTL_ZERO_LSB = CTL_FIRST_LSB + 1;
  localparam CTL_SET_LSB = CTL_ZERO_LSB + 1;
  localparam CTL_BEAT_LSB = CTL_SET_LSB + 1;

  wire [CTL_W-1:0] mac_ctl_s5 = mac_ctl_q[5];
  wire [CTL_W-1:0] mac_ctl_s6 = mac_ctl_q[6];

  // --------------------------------------------------------------------------
  // Array
  // --------------------------------------------------------------------------
  wire [NKR_LAYERS*MAC_LSUM_W-1:0] mac_layer_re_s4;
  wire [NKR_LAYERS*MAC_LSUM_W-1:0] mac_layer_im_s4;
  wire [NKR_LANES*MAC_SUM_W-1:0] mac_lane_re_s4;
  wire [NKR_LANES*MAC_SUM_W-1:0] mac_lane_im_s4;

  nkr_mac_array #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_array (
      .clk            (clk),
      .mac_v_s0       (mac_v_s0),
      .mac_dl_s0      (mac_dl_s0),
      .mac_zero_s0    (mac_zero_s0),
      .mac_wsel_s0    (mac_wsel_s0),
      .mac_op_s0      (mac_op_s0),
      .mac_v_s1       (mac_det_q[1] || mac_gen_q[1] || mac_dl_q[1]),
      .mac_layer_s2   (mac_det_q[2] || mac_gen_q[2]),
      .mac_dl_s2      (mac_dl_q[2]),
      .mac_layer_s3   (mac_det_q[3] || mac_gen_q[3]),
      .mac_dl_s3      (mac_dl_q[3]),
      .mac_layer_re_s4(mac_layer_re_s4),
      .mac_layer_im_s4(mac_layer_im_s4),
      .mac_lane_re_s4 (mac_lane_re_s4),
      .mac_lane_im_s4 (mac_lane_im_s4)
  );

  // --------------------------------------------------------------------------
  // Layer shifts and results
  // --------------------------------------------------------------------------
  wire [NKR_LAYERS*NKR_PART_W-1:0] mac_acc_re_s6;
  wire [NKR_LAYERS*NKR_PART_W-1:0] mac_acc_im_s6;
  wire [ NKR_LAYERS*NKR_EST_W-1:0] mac_wgt_re_s6;
  wire [ NKR_LAYERS*NKR_EST_W-1:0] mac_wgt_im_s6;
  wire [           NKR_LAYERS-1:0] mac_sat_s6;

  nkr_mac_round #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_round (
      .clk          (clk),
      .mac_layer_s4 (mac_det_q[4] || mac_gen_q[4]),
      .mac_sum_re_s4(mac_layer_re_s4),
      .mac_sum_im_s4(mac_layer_im_s4),
      .mac_shift_s4 (mac_shift_q[4]),
      .mac_det_s5   (mac_det_q[5]),
      .mac_gen_s5   (mac_gen_q[5]),
      .mac_first_s5 (mac_ctl_s5[CTL_FIRST_LSB]),
      .mac_acc_re_s6(mac_acc_re_s6),
      .mac_acc_im_s6(mac_acc_im_s6),
      .mac_wgt_re_s6(mac_wgt_re_s6),
      .mac_wgt_im_s6(mac_wgt_im_s6),
      .mac_sat_s6   (mac_sat_s6)
  );

  // --------------------------------------------------------------------------
  // Detection result
  // --------------------------------------------------------------------------
  wire [MAC_INFO_W-1:0] mac_info_s6 = mac_ctl_s6[CTL_INFO_LSB+:MAC_INFO_W];
  wire [  NKR_LD_W-1:0] mac_status_s6 = mac_ctl_s6[CTL_STATUS_LSB+:NKR_LD_W];
  wire                  mac_zero_s6 = mac_ctl_s6[CTL_ZERO_LSB];
  wire [NKR_FLAG_W-1:0] mac_info_flags_s6 = mac_info_s6[NKR_FLAG_W-1:0];
  wire [  NKR_BF_W-1:0] mac_bundle_flags_s6 = mac_meta_s6[NKR_MT_FLAGS_LSB+:NKR_BF_W];
  reg  [NKR_FLAG_W-1:0] mac_load_flags_s6;

  assign mac_set_s6 = mac_ctl_s6[CTL_SET_LSB];

  // Load outcome and the bundle's conditions as RE flags
  always @(*) begin
    mac_load_flags_s6 = {NKR_FLAG_W{1'b0}};
    mac_load_flags_s6[NKR_FL_INVALID] = mac_status_s6 == NKR_LD_INVALID;
    mac_load_flags_s6[NKR_FL_GEN_MISM] = mac_status_s6 == NKR_LD_MISMATCH;
    if (!mac_zero_s6) begin
      mac_load_flags_s6[NKR_FL_EST_SAT]    = mac_bundle_flags_s6[NKR_BF_EST_SAT];
      mac_load_flags_s6[NKR_FL_ILL_COND]   = mac_bundle_flags_s6[NKR_BF_ILL_COND];
      mac_load_flags_s6[NKR_FL_NEAR_SING]  = mac_bundle_flags_s6[NKR_BF_NEAR_SING];
      mac_load_flags_s6[NKR_FL_WEIGHT_SAT] = mac_bundle_flags_s6[NKR_BF_WEIGHT_SAT];
    end
  end

  genvar layer;
  generate
    for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_part
      assign mac_re_part[layer*NKR_PART_CW+:NKR_PART_CW] = {
        mac_acc_im_s6[layer*NKR_PART_W+:NKR_PART_W], mac_acc_re_s6[layer*NKR_PART_W+:NKR_PART_W]
      };
      assign mac_wgen_col_data[layer*NKR_WORD_W+:NKR_WORD_W] = {
        mac_wgt_im_s6[layer*NKR_EST_W+:NKR_EST_W], mac_wgt_re_s6[layer*NKR_EST_W+:NKR_EST_W]
      };
    end
  endgenerate

  assign mac_re_valid = mac_det_q[6] && mac_ctl_s6[CTL_LAST_LSB];
  assign mac_re_snap = mac_info_s6[MAC_INFO_W-1-:NKR_SNAP_W];
  assign mac_re_tag = mac_info_s6[MAC_INFO_W-NKR_SNAP_W-1-:NKR_TAG_W];
  assign mac_re_gen = mac_info_s6[NKR_GEN_W+NKR_BUNDLE_W+NKR_FLAG_W-1-:NKR_GEN_W];
  assign mac_re_bundle = mac_info_s6[NKR_BUNDLE_W+NKR_FLAG_W-1-:NKR_BUNDLE_W];
  assign mac_re_flags = mac_info_flags_s6 | mac_load_flags_s6;
  assign mac_re_meta = mac_zero_s6 ? {NKR_META_W{1'b0}} : mac_meta_s6;

  assign mac_release_valid = mac_det_q[6] && mac_ctl_s6[CTL_FIRST_LSB] && mac_ctl_s6[CTL_START_LSB];
  assign mac_release_run = mac_ctl_s6[CTL_RUN_LSB+:MAC_RUN_W];

  // --------------------------------------------------------------------------
  // Weight columns and precoding sums
  // --------------------------------------------------------------------------
  assign mac_wgen_col_valid = mac_gen_q[6];
  assign mac_wgen_col_sat = mac_sat_s6;

  genvar lane;
  generate
    for (lane = 0; lane < NKR_LANES; lane = lane + 1) begin : g_lane
      assign mac_dl_sum[lane*2*MAC_SUM_W+:2*MAC_SUM_W] = {
        mac_lane_im_s4[lane*MAC_SUM_W+:MAC_SUM_W], mac_lane_re_s4[lane*MAC_SUM_W+:MAC_SUM_W]
      };
    end
  endgenerate

  assign mac_dl_valid = mac_dl_q[4];
  assign mac_dl_beat  = mac_ctl_q[4][CTL_BEAT_LSB+:NKR_BEAT_IDX_W];
  assign mac_dl_user  = mac_ctl_q[4][CTL_USER_LSB+:MAC_USER_W];

endmodule
