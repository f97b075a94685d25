// ============================================================================
// nkr_che.v  Channel estimation from the pilot symbol
// ============================================================================

module nkr_che #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    // Pilot beats from ing
    input ing_pil_valid,
    input [NKR_BEAT_W-1:0] ing_pil_data,
    input [NKR_BEAT_IDX_W-1:0] ing_pil_beat,
    input ing_pil_last,
    input [NKR_TAG_W-1:0] ing_pil_tag,
    input [NKR_BUNDLE_W-1:0] ing_pil_bundle,
    input ing_pil_bundle_first,
    input ing_pil_bundle_last,
    input [NKR_SNAP_W-1:0] ing_pil_snap,
    input [NKR_FLAG_W-1:0] ing_pil_flags,
    input ing_sym_start,
    // Pilot table access from seq
    input seq_pil_req,
    input seq_pil_we,
    input [NKR_SC_W-1:0] seq_pil_addr,
    input [PILOT_WORD_W-1:0] seq_pil_wdata,
    output che_pil_ack,
    output [PILOT_WORD_W-1:0] che_pil_rdata,
    // Weight store
    output che_alloc_valid,
    output [NKR_GEN_W-1:0] che_alloc_gen,
    output [NKR_BUNDLE_W-1:0] che_alloc_bundle,
    output [NKR_SNAP_W-1:0] che_alloc_snap,
    output che_alloc_first,
    input wst_alloc_done,
    input wst_alloc_ok,
    input [NKR_WST_SLOT_W-1:0] wst_alloc_slot,
    output che_wr_valid,
    output [NKR_WST_SLOT_W-1:0] che_wr_slot,
    output [NKR_QUAD_IDX_W-1:0] che_wr_quad,
    output [NKR_QUAD_W-1:0] che_wr_data,
    output che_done_valid,
    output [NKR_WST_SLOT_W-1:0] che_done_slot,
    output [NKR_GEN_W-1:0] che_done_gen,
    output [NKR_BUNDLE_W-1:0] che_done_bundle,
    output [NKR_SNAP_W-1:0] che_done_snap,
    output [NKR_RESID_W-1:0] che_done_resid,
    output [NKR_DOF_W-1:0] che_done_dof,
    output [NKR_BF_W-1:0] che_done_flags,
    // Status
    output [NKR_ERR_W-1:0] che_err,
    output [NKR_CNT_W-1:0] che_cnt
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam CTX_W = 2;
  localparam SUM_W = 26;
  localparam RECIP_W = NKR_RECIP_N_W + 1;
  localparam ITEM_W = 2 * NKR_LAYERS * 2 * SUM_W;
  localparam ENERGY_W = 2 * NKR_Z_W - 2 + 5;
  localparam PILOT_WORD_W = 2 * NKR_PILOT_W;

  // ==========================================================================
  // Pilot beat register
  // ==========================================================================
  // The datapath runs one cycle behind the port, so the pilot table lookup,
  // taken from the port, has a whole cycle for its read.
  reg                      inp_valid_q;
  reg                      inp_sym_start_q;
  reg [    NKR_BEAT_W-1:0] inp_data_q;
  reg [NKR_BEAT_IDX_W-1:0] inp_beat_q;
  reg                      inp_last_q;
  reg [     NKR_TAG_W-1:0] inp_tag_q;
  reg [  NKR_BUNDLE_W-1:0] inp_bundle_q;
  reg                      inp_bundle_first_q;
  reg                      inp_bundle_last_q;
  reg [    NKR_SNAP_W-1:0] inp_snap_q;
  reg [    NKR_FLAG_W-1:0] inp_flags_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inp_valid_q     <= 1'b0;
      inp_sym_start_q <= 1'b0;
    end else begin
      inp_valid_q     <= ing_pil_valid;
      inp_sym_start_q <= ing_sym_start;
    end
  end

  always @(posedge clk) begin
    inp_data_q         <= ing_pil_data;
    inp_beat_q         <= ing_pil_beat;
    inp_last_q         <= ing_pil_last;
    inp_tag_q          <= ing_pil_tag;
    inp_bundle_q       <= ing_pil_bundle;
    inp_bundle_first_q <= ing_pil_bundle_first;
    inp_bundle_last_q  <= ing_pil_bundle_last;
    inp_snap_q         <= ing_pil_snap;
    inp_flags_q        <= ing_pil_flags;
  end

  // ==========================================================================
  // Pilot table
  // ==========================================================================
  wire [PILOT_WORD_W-1:0] pil_value_s2;
  wire pil_unset_s2;

  nkr_che_pilot #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_pilot (
      .clk          (clk),
      .rst_n        (rst_n),
      .pil_lookup_s0(ing_pil_valid && ing_pil_beat == {NKR_BEAT_IDX_W{1'b0}}),
      .pil_addr_s0  (ing_pil_tag[NKR_TAG_SC_LSB+:NKR_SC_W]),
      .pil_value_s2 (pil_value_s2),
      .pil_unset_s2 (pil_unset_s2),
      .seq_pil_req  (seq_pil_req),
      .seq_pil_we   (seq_pil_we),
      .seq_pil_addr (seq_pil_addr),
      .seq_pil_wdata(seq_pil_wdata),
      .che_pil_ack  (che_pil_ack),
      .che_pil_rdata(che_pil_rdata)
  );

  // ==========================================================================
  // Despreading
  // ==========================================================================
  wire [1:0] dsp_quad_s4;
  wire [1:0] dsp_quad_s5;
  wire [3:0] dsp_enable_s5;
  wire [3:0] dsp_negate_s5;
  wire [NKR_LANES*2*NKR_Z_W-1:0] dsp_z_s5;
  wire [ENERGY_W-1:0] dsp_energy_s10;

  nkr_che_despread #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_despread (
      .clk           (clk),
      .dsp_data_s0   (inp_data_q),
      .dsp_sc_s0     (inp_tag_q[NKR_TAG_SC_LSB+:NKR_SC_W]),
      .dsp_bundle_s0 (inp_bundle_q),
      .dsp_snap_s0   (inp_snap_q),
      .dsp_pilot_s1  (pil_value_s2),
      .dsp_quad_s4   (dsp_quad_s4),
      .dsp_quad_s5   (dsp_quad_s5),
      .dsp_enable_s5 (dsp_enable_s5),
      .dsp_negate_s5 (dsp_negate_s5),
      .dsp_z_s5      (dsp_z_s5),
      .dsp_energy_s10(dsp_energy_s10)
  );

  // ==========================================================================
  // Control
  // ==========================================================================
  wire trk_acc_s4;
  wire trk_buf_s4;
  wire [NKR_BEAT_IDX_W-1:0] trk_beat_s4;
  wire trk_fresh_s4;
  wire fin_read_f0;
  wire fin_buf_f0;
  wire [NKR_BEAT_IDX_W-1:0] fin_beat_f0;
  wire [1:0] fin_antquad_f0;
  wire fin_half_f0;
  wire itm_valid_f2;
  wire itm_token_f2;
  wire [CTX_W-1:0] itm_ctx_f2;
  wire [NKR_QUAD_IDX_W-1:0] itm_quad_f2;
  wire itm_half_f2;
  wire itm_first_f2;
  wire itm_last_f2;
  wire [NKR_LAYERS*RECIP_W-1:0] itm_recip_f2;
  wire [2:0] itm_scale_f2;
  wire [NKR_WST_SLOT_W-1:0] itm_slot_f2;
  wire [ITEM_W-1:0] itm_sums_f2;
  wire est_sat_valid;
  wire [CTX_W-1:0] est_sat_ctx;
  wire rsd_done_valid;
  wire [CTX_W-1:0] rsd_done_ctx;
  wire [NKR_RESID_W-1:0] rsd_done_sum;

  nkr_che_ctrl #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ing_pil_valid       (inp_valid_q),
      .ing_pil_beat        (inp_beat_q),
      .ing_pil_last        (inp_last_q),
      .ing_pil_tag         (inp_tag_q),
      .ing_pil_bundle      (inp_bundle_q),
      .ing_pil_bundle_first(inp_bundle_first_q),
      .ing_pil_bundle_last (inp_bundle_last_q),
      .ing_pil_snap        (inp_snap_q),
      .ing_pil_flags       (inp_flags_q),
      .ing_sym_start       (inp_sym_start_q),
      .trk_acc_s4          (trk_acc_s4),
      .trk_buf_s4          (trk_buf_s4),
      .trk_beat_s4         (trk_beat_s4),
      .trk_fresh_s4        (trk_fresh_s4),
      .dsp_energy_s10      (dsp_energy_s10),
      .pil_unset_s1        (pil_unset_s2),
      .che_alloc_valid     (che_alloc_valid),
      .che_alloc_gen       (che_alloc_gen),
      .che_alloc_bundle    (che_alloc_bundle),
      .che_alloc_snap      (che_alloc_snap),
      .che_alloc_first     (che_alloc_first),
      .wst_alloc_done      (wst_alloc_done),
      .wst_alloc_ok        (wst_alloc_ok),
      .wst_alloc_slot      (wst_alloc_slot),
      .fin_read_f0         (fin_read_f0),
      .fin_buf_f0          (fin_buf_f0),
      .fin_beat_f0         (fin_beat_f0),
      .fin_antquad_f0      (fin_antquad_f0),
      .fin_half_f0         (fin_half_f0),
      .itm_valid_f2        (itm_valid_f2),
      .itm_token_f2        (itm_token_f2),
      .itm_ctx_f2          (itm_ctx_f2),
      .itm_quad_f2         (itm_quad_f2),
      .itm_half_f2         (itm_half_f2),
      .itm_first_f2        (itm_first_f2),
      .itm_last_f2         (itm_last_f2),
      .itm_recip_f2        (itm_recip_f2),
      .itm_scale_f2        (itm_scale_f2),
      .itm_slot_f2         (itm_slot_f2),
      .est_sat_valid       (est_sat_valid),
      .est_sat_ctx         (est_sat_ctx),
      .rsd_done_valid      (rsd_done_valid),
      .rsd_done_ctx        (rsd_done_ctx),
      .rsd_done_sum        (rsd_done_sum),
      .che_done_valid      (che_done_valid),
      .che_done_slot       (che_done_slot),
      .che_done_gen        (che_done_gen),
      .che_done_bundle     (che_done_bundle),
      .che_done_snap       (che_done_snap),
      .che_done_resid      (che_done_resid),
      .che_done_dof        (che_done_dof),
      .che_done_flags      (che_done_flags),
      .che_err             (che_err),
      .che_cnt             (che_cnt)
  );

  // ==========================================================================
  // Bundle sums
  // ==========================================================================
  nkr_che_acc #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_acc (
      .clk           (clk),
      .rst_n         (rst_n),
      .acc_valid_s4  (trk_acc_s4),
      .acc_buf_s4    (trk_buf_s4),
      .acc_beat_s4   (trk_beat_s4),
      .acc_fresh_s4  (trk_fresh_s4),
      .acc_quad_s4   (dsp_quad_s4),
      .acc_quad_s5   (dsp_quad_s5),
      .acc_enable_s5 (dsp_enable_s5),
      .acc_negate_s5 (dsp_negate_s5),
      .acc_z_s5      (dsp_z_s5),
      .fin_read_f0   (fin_read_f0),
      .fin_buf_f0    (fin_buf_f0),
      .fin_beat_f0   (fin_beat_f0),
      .fin_antquad_f0(fin_antquad_f0),
      .fin_half_f0   (fin_half_f0),
      .fin_sums_f2   (itm_sums_f2)
  );

  // ==========================================================================
  // Estimates and residual energy
  // ==========================================================================
  nkr_che_est #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_est (
      .clk          (clk),
      .rst_n        (rst_n),
      .itm_valid_f2 (itm_valid_f2),
      .itm_ctx_f2   (itm_ctx_f2),
      .itm_quad_f2  (itm_quad_f2),
      .itm_half_f2  (itm_half_f2),
      .itm_recip_f2 (itm_recip_f2),
      .itm_scale_f2 (itm_scale_f2),
      .itm_slot_f2  (itm_slot_f2),
      .itm_sums_f2  (itm_sums_f2),
      .est_sat_valid(est_sat_valid),
      .est_sat_ctx  (est_sat_ctx),
      .che_wr_valid (che_wr_valid),
      .che_wr_slot  (che_wr_slot),
      .che_wr_quad  (che_wr_quad),
      .che_wr_data  (che_wr_data)
  );

  nkr_che_resid #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_resid (
      .clk           (clk),
      .rst_n         (rst_n),
      .itm_valid_f2  (itm_valid_f2),
      .itm_token_f2  (itm_token_f2),
      .itm_ctx_f2    (itm_ctx_f2),
      .itm_first_f2  (itm_first_f2),
      .itm_last_f2   (itm_last_f2),
      .itm_recip_f2  (itm_recip_f2),
      .itm_sums_f2   (itm_sums_f2),
      .rsd_done_valid(rsd_done_valid),
      .rsd_done_ctx  (rsd_done_ctx),
      .rsd_done_sum  (rsd_done_sum)
  );

endmodule
