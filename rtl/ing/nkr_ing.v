// ============================================================================
// nkr_ing.v  Uplink intake, framing, alignment and input FIFO
// ============================================================================

module nkr_ing #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273,
    parameter FIFO_RES     = 32
) (
    input clk,
    input rst_n,
    // UL AXI-S input
    input ul_in_tvalid,
    output ul_in_tready,
    input [NKR_BEAT_W-1:0] ul_in_tdata,
    input [NKR_UL_IN_USER_W-1:0] ul_in_tuser,
    input ul_in_tlast,
    // Configuration and schedule
    input [NKR_SNAP_W-1:0] cfg_snap,
    input [NKR_GAIN_W-1:0] cfg_gain_ref,
    input [NKR_SLOTS*NKR_SYMBOLS*NKR_CLASS_W-1:0] seq_sched_table,
    output ing_slot_start,
    output [NKR_SFN_W-1:0] ing_slot_sfn,
    output [NKR_SLOT_W-1:0] ing_slot_slot,
    // Pilot beats to che
    output reg ing_pil_valid,
    output reg [NKR_BEAT_W-1:0] ing_pil_data,
    output reg [NKR_BEAT_IDX_W-1:0] ing_pil_beat,
    output reg ing_pil_last,
    output reg [NKR_TAG_W-1:0] ing_pil_tag,
    output reg [NKR_BUNDLE_W-1:0] ing_pil_bundle,
    output reg ing_pil_bundle_first,
    output reg ing_pil_bundle_last,
    output reg [NKR_SNAP_W-1:0] ing_pil_snap,
    output reg [NKR_FLAG_W-1:0] ing_pil_flags,
    output reg ing_sym_start,
    // Data REs to mac
    output ing_dat_valid,
    input mac_dat_ready,
    output [NKR_BEAT_W-1:0] ing_dat_data,
    output [NKR_BEAT_IDX_W-1:0] ing_dat_beat,
    output ing_dat_last,
    output [NKR_TAG_W-1:0] ing_dat_tag,
    output [NKR_BUNDLE_W-1:0] ing_dat_bundle,
    output [NKR_GEN_W-1:0] ing_dat_gen,
    output [NKR_FLAG_W-1:0] ing_dat_flags,
    output [NKR_SNAP_W-1:0] ing_dat_snap,
    output reg ing_hold_add,
    output reg [NKR_GEN_W-1:0] ing_hold_gen,
    // Status
    output reg [NKR_ANTENNAS-1:0] ing_sat_inc,
    output ing_pwr_valid,
    output [NKR_GEN_W-1:0] ing_pwr_tag,
    output [47:0] ing_pwr_sum,
    output [31:0] ing_pwr_count,
    output reg [NKR_ERR_W-1:0] ing_err,
    output reg [NKR_CNT_W-1:0] ing_cnt
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam GAINS_W = NKR_LANES * NKR_GAIN_W;
  localparam SIDE_W = NKR_TAG_W + NKR_BUNDLE_W + NKR_GEN_W + NKR_FLAG_W + NKR_SNAP_W;
  localparam META_STAGES = 4;

  // ==========================================================================
  // Framing, s1 and s2
  // ==========================================================================
  wire frm_valid_s2;
  wire [NKR_BEAT_W-1:0] frm_data_s2;
  wire [GAINS_W-1:0] frm_gain_s2;
  wire [NKR_TAG_W-1:0] frm_tag_s2;
  wire [NKR_BEAT_IDX_W-1:0] frm_beat_s2;
  wire frm_first_s2;
  wire frm_last_s2;
  wire frm_bad_s2;
  wire frm_sym_start_s2;
  wire [NKR_CLASS_W-1:0] frm_class_s2;
  wire [NKR_GEN_W-1:0] frm_gen_s2;
  wire frm_no_weights_s2;
  wire frm_lost_s2;

  nkr_ing_frame #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_frame (
      .clk              (clk),
      .rst_n            (rst_n),
      .ul_in_tvalid     (ul_in_tvalid),
      .ul_in_tready     (ul_in_tready),
      .ul_in_tdata      (ul_in_tdata),
      .ul_in_tuser      (ul_in_tuser),
      .ul_in_tlast      (ul_in_tlast),
      .seq_sched_table  (seq_sched_table),
      .ing_slot_start   (ing_slot_start),
      .ing_slot_sfn     (ing_slot_sfn),
      .ing_slot_slot    (ing_slot_slot),
      .frm_valid_s2     (frm_valid_s2),
      .frm_data_s2      (frm_data_s2),
      .frm_gain_s2      (frm_gain_s2),
      .frm_tag_s2       (frm_tag_s2),
      .frm_beat_s2      (frm_beat_s2),
      .frm_first_s2     (frm_first_s2),
      .frm_last_s2      (frm_last_s2),
      .frm_bad_s2       (frm_bad_s2),
      .frm_sym_start_s2 (frm_sym_start_s2),
      .frm_class_s2     (frm_class_s2),
      .frm_gen_s2       (frm_gen_s2),
      .frm_no_weights_s2(frm_no_weights_s2),
      .frm_lost_s2      (frm_lost_s2)
  );

  // ==========================================================================
  // Beat sideband, s3 to s6
  // ==========================================================================
  reg [META_STAGES-1:0] ing_valid_q;
  reg [META_STAGES-1:0] ing_start_q;
  reg [META_STAGES-1:0] ing_lost_q;
  reg [NKR_TAG_W-1:0] ing_tag_q[0:META_STAGES-1];
  reg [NKR_BEAT_IDX_W-1:0] ing_beat_q[0:META_STAGES-1];
  reg [META_STAGES-1:0] ing_first_q;
  reg [META_STAGES-1:0] ing_last_q;
  reg [META_STAGES-1:0] ing_bad_q;
  reg [NKR_CLASS_W-1:0] ing_class_q[0:META_STAGES-1];
  reg [NKR_GEN_W-1:0] ing_gen_q[0:META_STAGES-1];
  reg [META_STAGES-1:0] ing_no_weights_q;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_q <= {META_STAGES{1'b0}};
      ing_start_q <= {META_STAGES{1'b0}};
      ing_lost_q  <= {META_STAGES{1'b0}};
    end else begin
      ing_valid_q <= {ing_valid_q[META_STAGES-2:0], frm_valid_s2};
      ing_start_q <= {ing_start_q[META_STAGES-2:0], frm_sym_start_s2};
      ing_lost_q  <= {ing_lost_q[META_STAGES-2:0], frm_lost_s2};
    end
  end

  always @(posedge clk) begin
    ing_tag_q[0]     <= frm_tag_s2;
    ing_beat_q[0]    <= frm_beat_s2;
    ing_class_q[0]   <= frm_class_s2;
    ing_gen_q[0]     <= frm_gen_s2;
    ing_first_q      <= {ing_first_q[META_STAGES-2:0], frm_first_s2};
    ing_last_q       <= {ing_last_q[META_STAGES-2:0], frm_last_s2};
    ing_bad_q        <= {ing_bad_q[META_STAGES-2:0], frm_bad_s2};
    ing_no_weights_q <= {ing_no_weights_q[META_STAGES-2:0], frm_no_weights_s2};
    for (stage = 1; stage < META_STAGES; stage = stage + 1) begin
      ing_tag_q[stage]   <= ing_tag_q[stage-1];
      ing_beat_q[stage]  <= ing_beat_q[stage-1];
      ing_class_q[stage] <= ing_class_q[stage-1];
      ing_gen_q[stage]   <= ing_gen_q[stage-1];
    end
  end

  wire ing_valid_s6 = ing_valid_q[META_STAGES-1];
  wire ing_start_s6 = ing_start_q[META_STAGES-1];
  wire ing_lost_s6 = ing_lost_q[META_STAGES-1];
  wire [NKR_TAG_W-1:0] ing_tag_s6 = ing_tag_q[META_STAGES-1];
  wire [NKR_BEAT_IDX_W-1:0] ing_beat_s6 = ing_beat_q[META_STAGES-1];
  wire ing_first_s6 = ing_first_q[META_STAGES-1];
  wire ing_last_s6 = ing_last_q[META_STAGES-1];
  wire ing_bad_s6 = ing_bad_q[META_STAGES-1];
  wire [NKR_CLASS_W-1:0] ing_class_s6 = ing_class_q[META_STAGES-1];
  wire [NKR_GEN_W-1:0] ing_gen_s6 = ing_gen_q[META_STAGES-1];
  wire ing_no_weights_s6 = ing_no_weights_q[META_STAGES-1];
  wire fif_drop_s8;

  // ==========================================================================
  // Gain alignment and bundle index, s3 to s6
  // ==========================================================================
  wire [NKR_BEAT_W-1:0] aln_data_s6;
  wire [NKR_LANES-1:0] aln_sat_s6;
  wire [NKR_SNAP_W-1:0] bnd_snap_s6;
  wire [NKR_BUNDLE_W-1:0] bnd_index_s6;
  wire bnd_first_s6;
  wire bnd_last_s6;
  wire bnd_range_s6;

  nkr_ing_align #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_align (
      .clk         (clk),
      .cfg_gain_ref(cfg_gain_ref),
      .aln_data_s2 (frm_data_s2),
      .aln_gain_s2 (frm_gain_s2),
      .aln_data_s6 (aln_data_s6),
      .aln_sat_s6  (aln_sat_s6)
  );

  nkr_ing_bundle #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_bundle (
      .clk         (clk),
      .cfg_snap    (cfg_snap),
      .bnd_sc_s2   (frm_tag_s2[NKR_TAG_SC_LSB+:NKR_SC_W]),
      .bnd_snap_s6 (bnd_snap_s6),
      .bnd_index_s6(bnd_index_s6),
      .bnd_first_s6(bnd_first_s6),
      .bnd_last_s6 (bnd_last_s6),
      .bnd_range_s6(bnd_range_s6)
  );

  // ==========================================================================
  // RE flags, s6
  // ==========================================================================
  reg ing_re_sat_q;
  wire ing_beat_sat_s6 = |aln_sat_s6;
  wire ing_re_sat_s6 = ing_beat_sat_s6 || (!ing_first_s6 && ing_re_sat_q);
  wire ing_pilot_s6 = ing_class_s6 == NKR_CLASS_PILOT;
  wire ing_data_s6 = ing_class_s6 == NKR_CLASS_DATA;
  wire ing_re_end_s6 = ing_valid_s6 && ing_last_s6;
  reg [NKR_FLAG_W-1:0] ing_flags_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_re_sat_q <= 1'b0;
    end else if (ing_valid_s6) begin
      ing_re_sat_q <= ing_re_sat_s6;
    end
  end

  always @(*) begin
    ing_flags_s6                    = {NKR_FLAG_W{1'b0}};
    ing_flags_s6[NKR_FL_NO_WEIGHTS] = ing_data_s6 && ing_no_weights_s6;
    ing_flags_s6[NKR_FL_FRAMING]    = ing_bad_s6;
    ing_flags_s6[NKR_FL_IN_SAT]     = ing_re_sat_s6;
    ing_flags_s6[NKR_FL_RANGE]      = bnd_range_s6;
  end

  // ==========================================================================
  // Pilot beats and status, s7
  // ==========================================================================
  // A malformed RE and a lost RE can end in the same cycle. The counter
  // takes one event a cycle, so the second is counted one cycle later.
  reg ing_framing_owed_q;
  wire ing_framing_re = ing_re_end_s6 && (ing_bad_s6 || bnd_range_s6);
  wire ing_framing_now = ing_framing_re || ing_lost_s6;
  wire [NKR_ANTENNAS-1:0] ing_sat_beat_s6;

  // Saturated lanes placed at the antennas of this beat
  genvar antenna;
  generate
    for (antenna = 0; antenna < NKR_ANTENNAS; antenna = antenna + 1) begin : g_sat
      localparam integer ANT_BEAT = antenna / NKR_LANES;
      localparam [NKR_BEAT_IDX_W-1:0] SAT_BEAT = ANT_BEAT[NKR_BEAT_IDX_W-1:0];
      assign ing_sat_beat_s6[antenna] = ing_beat_s6 == SAT_BEAT && aln_sat_s6[antenna%NKR_LANES];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_framing_owed_q <= 1'b0;
    end else begin
      ing_framing_owed_q <= ing_framing_re && ing_lost_s6;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_pil_valid <= 1'b0;
      ing_sym_start <= 1'b0;
      ing_sat_inc   <= {NKR_ANTENNAS{1'b0}};
      ing_err       <= {NKR_ERR_W{1'b0}};
      ing_cnt       <= {NKR_CNT_W{1'b0}};
    end else begin
      ing_pil_valid               <= ing_valid_s6 && ing_pilot_s6;
      ing_sym_start               <= ing_start_s6;
      ing_sat_inc                 <= ing_valid_s6 ? ing_sat_beat_s6 : {NKR_ANTENNAS{1'b0}};
      ing_err                     <= {NKR_ERR_W{1'b0}};
      ing_err[NKR_ERR_FRAMING]    <= ing_framing_now;
      ing_err[NKR_ERR_IN_SAT]     <= ing_re_end_s6 && ing_re_sat_s6;
      ing_err[NKR_ERR_FIFO_OVF]   <= fif_drop_s8;
      ing_err[NKR_ERR_NO_WEIGHTS] <= ing_re_end_s6 && ing_flags_s6[NKR_FL_NO_WEIGHTS];
      ing_cnt                     <= {NKR_CNT_W{1'b0}};
      ing_cnt[NKR_CNT_UL_RE_IN]   <= ing_re_end_s6;
      ing_cnt[NKR_CNT_FRAMING]    <= ing_framing_now || ing_framing_owed_q;
      ing_cnt[NKR_CNT_FIFO_OVF]   <= fif_drop_s8;
    end
  end

  always @(posedge clk) begin
    if (ing_valid_s6 && ing_pilot_s6) begin
      ing_pil_data         <= aln_data_s6;
      ing_pil_beat         <= ing_beat_s6;
      ing_pil_last         <= ing_last_s6;
      ing_pil_tag          <= ing_tag_s6;
      ing_pil_bundle       <= bnd_index_s6;
      ing_pil_bundle_first <= bnd_first_s6;
      ing_pil_bundle_last  <= bnd_last_s6;
      ing_pil_snap         <= bnd_snap_s6;
      ing_pil_flags        <= ing_flags_s6;
    end
  end

  // ==========================================================================
  // Power meter
  // ==========================================================================
  nkr_ing_power #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_power (
      .clk             (clk),
      .rst_n           (rst_n),
      .pwr_valid_s6    (ing_valid_s6),
      .pwr_sym_start_s6(ing_start_s6),
      .pwr_sym_s6      (ing_tag_s6[NKR_GEN_W-1:0]),
      .pwr_data_s6     (aln_data_s6),
      .ing_pwr_valid   (ing_pwr_valid),
      .ing_pwr_tag     (ing_pwr_tag),
      .ing_pwr_sum     (ing_pwr_sum),
      .ing_pwr_count   (ing_pwr_count)
  );

  // ==========================================================================
  // Data RE FIFO, s7
  // ==========================================================================
  reg fif_valid_s7;
  reg [NKR_BEAT_W-1:0] fif_data_s7;
  reg fif_first_s7;
  reg fif_last_s7;
  reg [SIDE_W-1:0] fif_side_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fif_valid_s7 <= 1'b0;
    end else begin
      fif_valid_s7 <= ing_valid_s6 && ing_data_s6;
    end
  end

  always @(posedge clk) begin
    if (ing_valid_s6 && ing_data_s6) begin
      fif_data_s7  <= aln_data_s6;
      fif_first_s7 <= ing_first_s6;
      fif_last_s7  <= ing_last_s6;
      fif_side_s7  <= {bnd_snap_s6, ing_flags_s6, ing_gen_s6, bnd_index_s6, ing_tag_s6};
    end
  end

  // Uplink hold of the RE's generation, taken as the RE enters the FIFO
  wire fif_taken_s7;
  wire [NKR_FLAG_W-1:0] fif_flags_s7 = fif_side_s7[NKR_TAG_W+NKR_BUNDLE_W+NKR_GEN_W+:NKR_FLAG_W];
  wire [NKR_GEN_W-1:0] fif_gen_s7 = fif_side_s7[NKR_TAG_W+NKR_BUNDLE_W+:NKR_GEN_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_hold_add <= 1'b0;
      ing_hold_gen <= {NKR_GEN_W{1'b0}};
    end else begin
      ing_hold_add <= fif_taken_s7 && !fif_flags_s7[NKR_FL_NO_WEIGHTS];
      ing_hold_gen <= fif_gen_s7;
    end
  end

  nkr_ing_fifo #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS),
      .FIFO_RES    (FIFO_RES)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fif_valid_s7  (fif_valid_s7),
      .fif_data_s7   (fif_data_s7),
      .fif_first_s7  (fif_first_s7),
      .fif_last_s7   (fif_last_s7),
      .fif_side_s7   (fif_side_s7),
      .fif_drop_s8   (fif_drop_s8),
      .fif_taken_s7  (fif_taken_s7),
      .ing_dat_valid (ing_dat_valid),
      .mac_dat_ready (mac_dat_ready),
      .ing_dat_data  (ing_dat_data),
      .ing_dat_beat  (ing_dat_beat),
      .ing_dat_last  (ing_dat_last),
      .ing_dat_tag   (ing_dat_tag),
      .ing_dat_bundle(ing_dat_bundle),
      .ing_dat_gen   (ing_dat_gen),
      .ing_dat_flags (ing_dat_flags),
      .ing_dat_snap  (ing_dat_snap)
  );

endmodule
