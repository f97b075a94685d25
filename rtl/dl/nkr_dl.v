// ============================================================================
// nkr_dl.v  Downlink intake, precoding control and antenna output
// ============================================================================

module nkr_dl #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input                                    clk,
    input                                    rst_n,
    input                                    cfg_root,
    input                                    cfg_dl_en,
    input  [                            1:0] cfg_child_en,
    input                                    dl_in_tvalid,
    output                                   dl_in_tready,
    input  [                 NKR_BEAT_W-1:0] dl_in_tdata,
    input  [           NKR_DL_IN_USER_W-1:0] dl_in_tuser,
    input                                    dl_in_tlast,
    output                                   dl_out_tvalid,
    input                                    dl_out_tready,
    output [                 NKR_BEAT_W-1:0] dl_out_tdata,
    output [          NKR_DL_OUT_USER_W-1:0] dl_out_tuser,
    output                                   dl_out_tlast,
    input                                    lnk_up_dl_valid,
    output                                   dl_up_dl_ready,
    input  [                 NKR_TREE_W-1:0] lnk_up_dl_data,
    input                                    lnk_up_dl_last,
    output                                   dl_dn_valid,
    input                                    lnk_dn_dl_ready,
    output [                 NKR_TREE_W-1:0] dl_dn_data,
    output                                   dl_dn_last,
    input                                    ing_pil_valid,
    input                                    ing_pil_last,
    input  [                  NKR_TAG_W-1:0] ing_pil_tag,
    input  [               NKR_BUNDLE_W-1:0] ing_pil_bundle,
    input                                    ing_pil_bundle_last,
    input  [                 NKR_SNAP_W-1:0] ing_pil_snap,
    output                                   dl_pin_bind_valid,
    output                                   dl_pin_bind_ctx,
    output [                  NKR_GEN_W-1:0] dl_pin_bind_gen,
    input                                    wst_pin_bind_done,
    input                                    wst_pin_bind_ok,
    input  [                 NKR_SNAP_W-1:0] wst_pin_bind_snap,
    output                                   dl_pin_unpin_valid,
    output                                   dl_pin_unpin_ctx,
    output [               NKR_BUNDLE_W-1:0] dl_pin_unpin_bundle,
    output                                   dl_pin_release_valid,
    output                                   dl_pin_release_ctx,
    output                                   dl_mac_ld_valid,
    input                                    mac_dl_ld_ready,
    output [                  NKR_GEN_W-1:0] dl_mac_ld_gen,
    output [               NKR_BUNDLE_W-1:0] dl_mac_ld_bundle,
    input                                    mac_dl_ld_set,
    input                                    mac_dl_ld_done,
    input  [                   NKR_LD_W-1:0] mac_dl_ld_status,
    input  [                 NKR_META_W-1:0] wgen_dl_meta,
    input                                    mac_dl_lost,
    input                                    mac_dl_lost_set,
    output                                   dl_mac_free,
    output                                   dl_mac_free_set,
    output                                   dl_mac_valid,
    input                                    mac_dl_ready,
    output [             NKR_BEAT_IDX_W-1:0] dl_mac_beat,
    output                                   dl_mac_set,
    output                                   dl_mac_zero,
    output [       NKR_LANES*NKR_WORD_W-1:0] dl_mac_sym,
    output [          NKR_DL_OUT_USER_W-1:0] dl_mac_user,
    input                                    mac_dl_valid,
    input  [             NKR_BEAT_IDX_W-1:0] mac_dl_beat,
    input  [          NKR_DL_OUT_USER_W-1:0] mac_dl_user,
    input  [2*(2*NKR_EST_W+5)*NKR_LANES-1:0] mac_dl_sum,
    input                                    seq_cal_req,
    input                                    seq_cal_we,
    input  [                  NKR_ANT_W-1:0] seq_cal_addr,
    input  [                           31:0] seq_cal_wdata,
    output                                   dl_cal_ack,
    output                                   dl_cal_err,
    output [                           31:0] dl_cal_rdata,
    output [               NKR_ANTENNAS-1:0] dl_sat_inc,
    output [                  NKR_ERR_W-1:0] dl_err,
    output [                  NKR_CNT_W-1:0] dl_cnt
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam OUT_DEPTH = 16;
  localparam DL_FL_NO_WEIGHTS = 0;
  localparam DL_FL_GEN_MISM = 2;
  localparam DL_FL_FRAMING = 4;

  // ==========================================================================
  // Intake and binding
  // ==========================================================================
  wire                     dl_rec_valid;
  wire                     dl_rec_ready;
  wire [   NKR_BEAT_W-1:0] dl_rec_data;
  wire [    NKR_TAG_W-1:0] dl_rec_tag;
  wire [NKR_DL_FLAG_W-1:0] dl_rec_flags;
  wire                     dl_rec_first;
  wire                     dl_rec_last;
  wire                     dl_rec_bound;
  wire                     dl_rec_ctx;
  wire [    NKR_GEN_W-1:0] dl_rec_gen;
  wire [ NKR_BUNDLE_W-1:0] dl_rec_bundle;
  wire [      NKR_K_W-1:0] dl_rec_layers;
  wire                     dl_in_accept;
  wire                     dl_in_no_weights;
  wire                     dl_in_bad_frame;

  nkr_dl_in #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_in (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_root            (cfg_root),
      .cfg_dl_en           (cfg_dl_en),
      .cfg_child_en        (cfg_child_en),
      .dl_in_tvalid        (dl_in_tvalid),
      .dl_in_tready        (dl_in_tready),
      .dl_in_tdata         (dl_in_tdata),
      .dl_in_tuser         (dl_in_tuser),
      .dl_in_tlast         (dl_in_tlast),
      .lnk_up_dl_valid     (lnk_up_dl_valid),
      .dl_up_dl_ready      (dl_up_dl_ready),
      .lnk_up_dl_data      (lnk_up_dl_data),
      .lnk_up_dl_last      (lnk_up_dl_last),
      .dl_dn_valid         (dl_dn_valid),
      .lnk_dn_dl_ready     (lnk_dn_dl_ready),
      .dl_dn_data          (dl_dn_data),
      .dl_dn_last          (dl_dn_last),
      .ing_pil_valid       (ing_pil_valid),
      .ing_pil_last        (ing_pil_last),
      .ing_pil_tag         (ing_pil_tag),
      .ing_pil_bundle      (ing_pil_bundle),
      .ing_pil_bundle_last (ing_pil_bundle_last),
      .ing_pil_snap        (ing_pil_snap),
      .dl_pin_bind_valid   (dl_pin_bind_valid),
      .dl_pin_bind_ctx     (dl_pin_bind_ctx),
      .dl_pin_bind_gen     (dl_pin_bind_gen),
      .wst_pin_bind_done   (wst_pin_bind_done),
      .wst_pin_bind_ok     (wst_pin_bind_ok),
      .wst_pin_bind_snap   (wst_pin_bind_snap),
      .dl_pin_release_valid(dl_pin_release_valid),
      .dl_pin_release_ctx  (dl_pin_release_ctx),
      .dl_rec_valid        (dl_rec_valid),
      .dl_rec_ready        (dl_rec_ready),
      .dl_rec_data         (dl_rec_data),
      .dl_rec_tag          (dl_rec_tag),
      .dl_rec_flags        (dl_rec_flags),
      .dl_rec_first        (dl_rec_first),
      .dl_rec_last         (dl_rec_last),
      .dl_rec_bound        (dl_rec_bound),
      .dl_rec_ctx          (dl_rec_ctx),
      .dl_rec_gen          (dl_rec_gen),
      .dl_rec_bundle       (dl_rec_bundle),
      .dl_rec_layers       (dl_rec_layers),
      .dl_in_accept        (dl_in_accept),
      .dl_in_no_weights    (dl_in_no_weights),
      .dl_in_bad_frame     (dl_in_bad_frame)
  );

  // ==========================================================================
  // Runs, loads and normalization
  // ==========================================================================
  wire dl_out_pop;

  nkr_dl_run #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS),
      .OUT_DEPTH   (OUT_DEPTH)
  ) u_run (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dl_rec_valid        (dl_rec_valid),
      .dl_rec_ready        (dl_rec_ready),
      .dl_rec_data         (dl_rec_data),
      .dl_rec_tag          (dl_rec_tag),
      .dl_rec_flags        (dl_rec_flags),
      .dl_rec_first        (dl_rec_first),
      .dl_rec_last         (dl_rec_last),
      .dl_rec_bound        (dl_rec_bound),
      .dl_rec_ctx          (dl_rec_ctx),
      .dl_rec_gen          (dl_rec_gen),
      .dl_rec_bundle       (dl_rec_bundle),
      .dl_rec_layers       (dl_rec_layers),
      .dl_mac_ld_valid     (dl_mac_ld_valid),
      .mac_dl_ld_ready     (mac_dl_ld_ready),
      .dl_mac_ld_gen       (dl_mac_ld_gen),
      .dl_mac_ld_bundle    (dl_mac_ld_bundle),
      .mac_dl_ld_set       (mac_dl_ld_set),
      .mac_dl_ld_done      (mac_dl_ld_done),
      .mac_dl_ld_status    (mac_dl_ld_status),
      .wgen_dl_meta        (wgen_dl_meta),
      .mac_dl_lost         (mac_dl_lost),
      .mac_dl_lost_set     (mac_dl_lost_set),
      .dl_mac_free         (dl_mac_free),
      .dl_mac_free_set     (dl_mac_free_set),
      .dl_pin_unpin_valid  (dl_pin_unpin_valid),
      .dl_pin_unpin_ctx    (dl_pin_unpin_ctx),
      .dl_pin_unpin_bundle (dl_pin_unpin_bundle),
      .dl_pin_release_valid(dl_pin_release_valid),
      .dl_pin_release_ctx  (dl_pin_release_ctx),
      .dl_mac_valid        (dl_mac_valid),
      .mac_dl_ready        (mac_dl_ready),
      .dl_mac_beat         (dl_mac_beat),
      .dl_mac_set          (dl_mac_set),
      .dl_mac_zero         (dl_mac_zero),
      .dl_mac_sym          (dl_mac_sym),
      .dl_mac_user         (dl_mac_user),
      .dl_out_pop          (dl_out_pop)
  );

  // ==========================================================================
  // Calibration and output
  // ==========================================================================
  wire                     dl_sat_beat;
  wire                     dl_re_out;
  wire [NKR_DL_FLAG_W-1:0] dl_re_out_flags;

  nkr_dl_out #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS),
      .OUT_DEPTH   (OUT_DEPTH)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_cal_req    (seq_cal_req),
      .seq_cal_we     (seq_cal_we),
      .seq_cal_addr   (seq_cal_addr),
      .seq_cal_wdata  (seq_cal_wdata),
      .dl_cal_ack     (dl_cal_ack),
      .dl_cal_err     (dl_cal_err),
      .dl_cal_rdata   (dl_cal_rdata),
      .mac_dl_valid   (mac_dl_valid),
      .mac_dl_beat    (mac_dl_beat),
      .mac_dl_user    (mac_dl_user),
      .mac_dl_sum     (mac_dl_sum),
      .dl_out_tvalid  (dl_out_tvalid),
      .dl_out_tready  (dl_out_tready),
      .dl_out_tdata   (dl_out_tdata),
      .dl_out_tuser   (dl_out_tuser),
      .dl_out_tlast   (dl_out_tlast),
      .dl_out_pop     (dl_out_pop),
      .dl_sat_inc     (dl_sat_inc),
      .dl_sat_beat    (dl_sat_beat),
      .dl_re_out      (dl_re_out),
      .dl_re_out_flags(dl_re_out_flags)
  );

  // ==========================================================================
  // Errors and events
  // ==========================================================================
  reg [NKR_ERR_W-1:0] dl_err_d;
  reg [NKR_CNT_W-1:0] dl_cnt_d;

  always @(*) begin
    dl_err_d                     = {NKR_ERR_W{1'b0}};
    dl_err_d[NKR_ERR_DL_SAT]     = dl_sat_beat;
    dl_err_d[NKR_ERR_NO_WEIGHTS] = dl_in_no_weights;
    dl_err_d[NKR_ERR_GEN_MISM]   = dl_re_out_flags[DL_FL_GEN_MISM];
    dl_err_d[NKR_ERR_FRAMING]    = dl_re_out_flags[DL_FL_FRAMING] || dl_in_bad_frame;
    dl_cnt_d                     = {NKR_CNT_W{1'b0}};
    dl_cnt_d[NKR_CNT_DL_RE_IN]   = dl_in_accept;
    dl_cnt_d[NKR_CNT_DL_RE_OUT]  = dl_re_out;
    dl_cnt_d[NKR_CNT_DL_SAT]     = dl_sat_beat;
  end

  wire unused_flags = dl_re_out_flags[DL_FL_NO_WEIGHTS];

  // Events are registered, because the intake events follow lnk_up_dl_valid
  // in the same cycle and both that input and the error gather pass top-level
  // gates.
  reg [NKR_ERR_W-1:0] dl_err_q;
  reg [NKR_CNT_W-1:0] dl_cnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_err_q <= {NKR_ERR_W{1'b0}};
      dl_cnt_q <= {NKR_CNT_W{1'b0}};
    end else begin
      dl_err_q <= dl_err_d;
      dl_cnt_q <= dl_cnt_d;
    end
  end

  assign dl_err = dl_err_q;
  assign dl_cnt = dl_cnt_q;

endmodule
