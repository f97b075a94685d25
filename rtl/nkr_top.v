// ============================================================================
// nkr_top.v  Nekkar-MIMO top level
// ============================================================================

module nkr_top #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input          clk,
    input          rst_n,
    input          pclk,
    input          presetn,
    // UL input
    input          ul_in_tvalid,
    output         ul_in_tready,
    input  [511:0] ul_in_tdata,
    input  [ 95:0] ul_in_tuser,
    input          ul_in_tlast,
    // UL output
    output         ul_out_tvalid,
    input          ul_out_tready,
    output [511:0] ul_out_tdata,
    output [323:0] ul_out_tuser,
    output         ul_out_tlast,
    // DL input
    input          dl_in_tvalid,
    output         dl_in_tready,
    input  [511:0] dl_in_tdata,
    input  [ 31:0] dl_in_tuser,
    input          dl_in_tlast,
    // DL output
    output         dl_out_tvalid,
    input          dl_out_tready,
    output [511:0] dl_out_tdata,
    output [ 47:0] dl_out_tuser,
    output         dl_out_tlast,
    // APB
    input          psel,
    input          penable,
    input          pwrite,
    input  [ 15:0] paddr,
    input  [ 31:0] pwdata,
    output [ 31:0] prdata,
    output         pready,
    output         pslverr,
    output         irq,
    // Tree port to the parent
    output         up_tx_valid,
    output         up_tx_ctrl,
    output [255:0] up_tx_data,
    input          up_rx_valid,
    input          up_rx_ctrl,
    input  [255:0] up_rx_data,
    // Tree port to child 0
    output         dn0_tx_valid,
    output         dn0_tx_ctrl,
    output [255:0] dn0_tx_data,
    input          dn0_rx_valid,
    input          dn0_rx_ctrl,
    input  [255:0] dn0_rx_data,
    // Tree port to child 1
    output         dn1_tx_valid,
    output         dn1_tx_ctrl,
    output [255:0] dn1_tx_data,
    input          dn1_rx_valid,
    input          dn1_rx_ctrl,
    input  [255:0] dn1_rx_data
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam MAC_OPS_W = NKR_LANES * NKR_WORD_W;
  localparam MAC_USER_W = NKR_DL_OUT_USER_W;
  localparam MAC_SUM_W = 2 * NKR_EST_W + 5;
  localparam MU_W = NKR_LANES * NKR_MU_CW;
  localparam ROW_IDX_W = (NKR_LAYERS > 1) ? $clog2(NKR_LAYERS) : 1;
  localparam PILOT_WORD_W = 2 * NKR_PILOT_W;
  localparam SCHED_TABLE_W = NKR_SLOTS * NKR_SYMBOLS * NKR_CLASS_W;

  // ==========================================================================
  // Core reset
  // ==========================================================================
  wire core_rst_n;

  nkr_reset_sync u_core_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // ==========================================================================
  // Unit outputs
  // ==========================================================================
  // seq
  wire [            NKR_SNAP_W-1:0] cfg_snap;
  wire [                       3:0] cfg_gain_ref;
  wire [                      15:0] cfg_noise_floor;
  wire [                      15:0] cfg_zf_thresh;
  wire [                      15:0] cfg_mmse_thresh;
  wire [                      15:0] cfg_bundle_timeout;
  wire [                      15:0] cfg_child_timeout;
  wire [                      15:0] cfg_merge_timeout;
  wire                              cfg_root;
  wire                              cfg_parent_en;
  wire [                       1:0] cfg_child_en;
  wire                              cfg_ul_en;
  wire                              cfg_dl_en;
  wire [         SCHED_TABLE_W-1:0] seq_sched_table;
  wire                              seq_pil_req;
  wire                              seq_pil_we;
  wire [                      11:0] seq_pil_addr;
  wire [                      31:0] seq_pil_wdata;
  wire                              seq_cal_req;
  wire                              seq_cal_we;
  wire [             NKR_ANT_W-1:0] seq_cal_addr;
  wire [                      31:0] seq_cal_wdata;
  // ing
  wire                              ing_slot_start;
  wire [             NKR_SFN_W-1:0] ing_slot_sfn;
  wire [            NKR_SLOT_W-1:0] ing_slot_slot;
  wire                              ing_pil_valid;
  wire [            NKR_BEAT_W-1:0] ing_pil_data;
  wire [        NKR_BEAT_IDX_W-1:0] ing_pil_beat;
  wire                              ing_pil_last;
  wire [             NKR_TAG_W-1:0] ing_pil_tag;
  wire [          NKR_BUNDLE_W-1:0] ing_pil_bundle;
  wire                              ing_pil_bundle_first;
  wire                              ing_pil_bundle_last;
  wire [            NKR_SNAP_W-1:0] ing_pil_snap;
  wire [            NKR_FLAG_W-1:0] ing_pil_flags;
  wire                              ing_sym_start;
  wire                              ing_dat_valid;
  wire [            NKR_BEAT_W-1:0] ing_dat_data;
  wire [        NKR_BEAT_IDX_W-1:0] ing_dat_beat;
  wire                              ing_dat_last;
  wire [             NKR_TAG_W-1:0] ing_dat_tag;
  wire [          NKR_BUNDLE_W-1:0] ing_dat_bundle;
  wire [             NKR_GEN_W-1:0] ing_dat_gen;
  wire [            NKR_FLAG_W-1:0] ing_dat_flags;
  wire [            NKR_SNAP_W-1:0] ing_dat_snap;
  wire                              ing_hold_add;
  wire [             NKR_GEN_W-1:0] ing_hold_gen;
  wire [          NKR_ANTENNAS-1:0] ing_sat_inc;
  wire                              ing_pwr_valid;
  wire [             NKR_GEN_W-1:0] ing_pwr_tag;
  wire [                      47:0] ing_pwr_sum;
  wire [                      31:0] ing_pwr_count;
  wire [             NKR_ERR_W-1:0] ing_err;
  wire [             NKR_CNT_W-1:0] ing_cnt;
  // che
  wire                              che_pil_ack;
  wire [          PILOT_WORD_W-1:0] che_pil_rdata;
  wire                              che_alloc_valid;
  wire [             NKR_GEN_W-1:0] che_alloc_gen;
  wire [          NKR_BUNDLE_W-1:0] che_alloc_bundle;
  wire [            NKR_SNAP_W-1:0] che_alloc_snap;
  wire                              che_alloc_first;
  wire                              che_wr_valid;
  wire [        NKR_WST_SLOT_W-1:0] che_wr_slot;
  wire [        NKR_QUAD_IDX_W-1:0] che_wr_quad;
  wire [            NKR_QUAD_W-1:0] che_wr_data;
  wire                              che_done_valid;
  wire [        NKR_WST_SLOT_W-1:0] che_done_slot;
  wire [             NKR_GEN_W-1:0] che_done_gen;
  wire [          NKR_BUNDLE_W-1:0] che_done_bundle;
  wire [            NKR_SNAP_W-1:0] che_done_snap;
  wire [           NKR_RESID_W-1:0] che_done_resid;
  wire [             NKR_DOF_W-1:0] che_done_dof;
  wire [              NKR_BF_W-1:0] che_done_flags;
  wire [             NKR_ERR_W-1:0] che_err;
  wire [             NKR_CNT_W-1:0] che_cnt;
  // wst
  wire                              wst_alloc_done;
  wire                              wst_alloc_ok;
  wire [        NKR_WST_SLOT_W-1:0] wst_alloc_slot;
  wire                              wst_gram_rd_gnt;
  wire                              wst_gram_rd_valid;
  wire                              wst_wgen_rd_gnt;
  wire                              wst_wgen_rd_valid;
  wire                              wst_wgen_wr_gnt;
  wire                              wst_find_done;
  wire                              wst_find_ok;
  wire [        NKR_WST_SLOT_W-1:0] wst_find_slot;
  wire                              wst_ld0_done;
  wire [              NKR_LD_W-1:0] wst_ld0_status;
  wire [        NKR_WST_SLOT_W-1:0] wst_ld0_slot;
  wire [            NKR_META_W-1:0] wst_ld0_meta;
  wire                              wst_ld0_rd_gnt;
  wire                              wst_ld0_rd_valid;
  wire                              wst_ld1_done;
  wire [              NKR_LD_W-1:0] wst_ld1_status;
  wire [        NKR_WST_SLOT_W-1:0] wst_ld1_slot;
  wire [            NKR_META_W-1:0] wst_ld1_meta;
  wire                              wst_ld1_rd_gnt;
  wire                              wst_ld1_rd_valid;
  wire                              wst_pin_bind_done;
  wire                              wst_pin_bind_ok;
  wire [            NKR_SNAP_W-1:0] wst_pin_bind_snap;
  wire [            NKR_QUAD_W-1:0] wst_rd_data;
  wire [             NKR_ERR_W-1:0] wst_err;
  wire [             NKR_CNT_W-1:0] wst_cnt;
  // gram
  wire                              gram_rd_req;
  wire [        NKR_WST_SLOT_W-1:0] gram_rd_slot;
  wire [        NKR_QUAD_IDX_W-1:0] gram_rd_quad;
  wire                              gram_taken_valid;
  wire [        NKR_WST_SLOT_W-1:0] gram_taken_slot;
  wire                              gram_c0_ready;
  wire                              gram_c1_ready;
  wire                              gram_inv_valid;
  wire [            NKR_TREE_W-1:0] gram_inv_data;
  wire                              gram_inv_last;
  wire                              gram_up_valid;
  wire [            NKR_TREE_W-1:0] gram_up_data;
  wire                              gram_up_last;
  wire [             NKR_ERR_W-1:0] gram_err;
  wire [             NKR_CNT_W-1:0] gram_cnt;
  // inv
  wire                              inv_gram_ready;
  wire                              inv_wgen_valid;
  wire [            NKR_TREE_W-1:0] inv_wgen_data;
  wire                              inv_wgen_last;
  wire [             NKR_ERR_W-1:0] inv_err;
  // wgen
  wire                              wgen_inv_ready;
  wire                              wgen_find_valid;
  wire [             NKR_GEN_W-1:0] wgen_find_gen;
  wire [          NKR_BUNDLE_W-1:0] wgen_find_bundle;
  wire                              wgen_rd_req;
  wire [        NKR_WST_SLOT_W-1:0] wgen_rd_slot;
  wire [        NKR_QUAD_IDX_W-1:0] wgen_rd_quad;
  wire                              wgen_wr_req;
  wire [        NKR_WST_SLOT_W-1:0] wgen_wr_slot;
  wire [        NKR_QUAD_IDX_W-1:0] wgen_wr_quad;
  wire [            NKR_QUAD_W-1:0] wgen_wr_data;
  wire                              wgen_meta_valid;
  wire [        NKR_WST_SLOT_W-1:0] wgen_meta_slot;
  wire [            NKR_META_W-1:0] wgen_meta_data;
  wire                              wgen_meta_state_valid;
  wire                              ld0_req;
  wire [             NKR_GEN_W-1:0] ld0_gen;
  wire [          NKR_BUNDLE_W-1:0] ld0_bundle;
  wire                              ld0_rd_req;
  wire [        NKR_WST_SLOT_W-1:0] ld0_rd_slot;
  wire [        NKR_QUAD_IDX_W-1:0] ld0_rd_quad;
  wire                              ld0_retire;
  wire [        NKR_WST_SLOT_W-1:0] ld0_retire_slot;
  wire                              wgen_mac_ld_ready;
  wire                              wgen_mac_quad_valid;
  wire                              wgen_mac_quad_set;
  wire [        NKR_QUAD_IDX_W-1:0] wgen_mac_quad_idx;
  wire [            NKR_QUAD_W-1:0] wgen_mac_quad_data;
  wire                              wgen_mac_meta_valid;
  wire                              wgen_mac_meta_set;
  wire [            NKR_META_W-1:0] wgen_mac_meta_data;
  wire                              wgen_mac_ld_done;
  wire                              wgen_mac_ld_set;
  wire [              NKR_LD_W-1:0] wgen_mac_ld_status;
  wire                              wgen_mac_mu_valid;
  wire [             ROW_IDX_W-1:0] wgen_mac_mu_row;
  wire [                  MU_W-1:0] wgen_mac_mu_data;
  wire [          NKR_IR_GSH_W-1:0] wgen_mac_mu_gsh;
  wire                              wgen_mac_row_valid;
  wire [             MAC_OPS_W-1:0] wgen_mac_row_data;
  wire [             NKR_ERR_W-1:0] wgen_err;
  wire [             NKR_CNT_W-1:0] wgen_cnt;
  wire                              wgen_mac_dl_ready;
  wire                              ld1_req;
  wire [             NKR_GEN_W-1:0] ld1_gen;
  wire [          NKR_BUNDLE_W-1:0] ld1_bundle;
  wire                              ld1_rd_req;
  wire [        NKR_WST_SLOT_W-1:0] ld1_rd_slot;
  wire [        NKR_QUAD_IDX_W-1:0] ld1_rd_quad;
  wire                              ld1_retire;
  wire                              wgen_mac_dl_done;
  wire                              wgen_mac_dl_set;
  wire [              NKR_LD_W-1:0] wgen_mac_dl_status;
  wire [            NKR_META_W-1:0] wgen_dl_meta;
  // mac
  wire                              mac_dat_ready;
  wire                              mac_re_valid;
  wire [NKR_PART_CW*NKR_LAYERS-1:0] mac_re_part;
  wire [             NKR_TAG_W-1:0] mac_re_tag;
  wire [             NKR_GEN_W-1:0] mac_re_gen;
  wire [          NKR_BUNDLE_W-1:0] mac_re_bundle;
  wire [            NKR_FLAG_W-1:0] mac_re_flags;
  wire [            NKR_SNAP_W-1:0] mac_re_snap;
  wire [            NKR_META_W-1:0] mac_re_meta;
  wire                              mac_wgen_ld_valid;
  wire [             NKR_GEN_W-1:0] mac_wgen_ld_gen;
  wire [          NKR_BUNDLE_W-1:0] mac_wgen_ld_bundle;
  wire                              mac_wgen_ld_set;
  wire                              mac_wgen_row_ready;
  wire                              mac_wgen_col_valid;
  wire [             NKR_ROW_W-1:0] mac_wgen_col_data;
  wire [            NKR_LAYERS-1:0] mac_wgen_col_sat;
  wire                              mac_dl_ready;
  wire                              mac_dl_valid;
  wire [        NKR_BEAT_IDX_W-1:0] mac_dl_beat;
  wire [            MAC_USER_W-1:0] mac_dl_user;
  wire [ 2*MAC_SUM_W*NKR_LANES-1:0] mac_dl_sum;
  wire                              mac_dl_ld_ready;
  wire                              mac_dl_ld_set;
  wire                              mac_wgen_dl_valid;
  wire [             NKR_GEN_W-1:0] mac_wgen_dl_gen;
  wire [          NKR_BUNDLE_W-1:0] mac_wgen_dl_bundle;
  wire                              mac_wgen_dl_set;
  wire                              mac_dl_ld_done;
  wire [              NKR_LD_W-1:0] mac_dl_ld_status;
  wire                              mac_dl_lost;
  wire                              mac_dl_lost_set;
  // dl
  wire                              dl_pin_bind_valid;
  wire                              dl_pin_bind_ctx;
  wire [             NKR_GEN_W-1:0] dl_pin_bind_gen;
  wire                              dl_pin_unpin_valid;
  wire                              dl_pin_unpin_ctx;
  wire [          NKR_BUNDLE_W-1:0] dl_pin_unpin_bundle;
  wire                              dl_pin_release_valid;
  wire                              dl_pin_release_ctx;
  wire                              dl_mac_ld_valid;
  wire [             NKR_GEN_W-1:0] dl_mac_ld_gen;
  wire [          NKR_BUNDLE_W-1:0] dl_mac_ld_bundle;
  wire                              dl_mac_free;
  wire                              dl_mac_free_set;
  wire                              dl_mac_valid;
  wire [        NKR_BEAT_IDX_W-1:0] dl_mac_beat;
  wire                              dl_mac_set;
  wire                              dl_mac_zero;
  wire [             MAC_OPS_W-1:0] dl_mac_sym;
  wire [            MAC_USER_W-1:0] dl_mac_user;
  wire                              dl_cal_ack;
  wire                              dl_cal_err;
  wire [                      31:0] dl_cal_rdata;
  wire                              dl_up_dl_ready;
  wire                              dl_dn_valid;
  wire [            NKR_TREE_W-1:0] dl_dn_data;
  wire                              dl_dn_last;
  wire [          NKR_ANTENNAS-1:0] dl_sat_inc;
  wire [             NKR_ERR_W-1:0] dl_err;
  wire [             NKR_CNT_W-1:0] dl_cnt;
  // post
  wire                              post_c0_det_ready;
  wire                              post_c1_det_ready;
  wire                              post_up_valid;
  wire [            NKR_TREE_W-1:0] post_up_data;
  wire                              post_up_last;
  wire [             NKR_ERR_W-1:0] post_err;
  wire [             NKR_CNT_W-1:0] post_cnt;
  // link
  wire                              lnk_up_gram_ready;
  wire                              lnk_up_det_ready;
  wire                              lnk_up_inv_valid;
  wire [            NKR_TREE_W-1:0] lnk_up_inv_data;
  wire                              lnk_up_inv_last;
  wire                              lnk_up_dl_valid;
  wire [            NKR_TREE_W-1:0] lnk_up_dl_data;
  wire                              lnk_up_dl_last;
  wire                              lnk_c0_gram_valid;
  wire [            NKR_TREE_W-1:0] lnk_c0_gram_data;
  wire                              lnk_c0_gram_last;
  wire                              lnk_c0_det_valid;
  wire [            NKR_TREE_W-1:0] lnk_c0_det_data;
  wire                              lnk_c0_det_last;
  wire                              lnk_c1_gram_valid;
  wire [            NKR_TREE_W-1:0] lnk_c1_gram_data;
  wire                              lnk_c1_gram_last;
  wire                              lnk_c1_det_valid;
  wire [            NKR_TREE_W-1:0] lnk_c1_det_data;
  wire                              lnk_c1_det_last;
  wire                              lnk_dn_inv_ready;
  wire                              lnk_dn_dl_ready;
  wire [                       3:0] lnk_link_up;
  wire [                       5:0] lnk_state;
  wire [                       2:0] lnk_stale_epoch;
  wire [             NKR_ERR_W-1:0] lnk_err;
  wire [             NKR_CNT_W-1:0] lnk_cnt;
  // downward forks
  wire                              fork_children;
  wire                              inv_fork_valid;
  wire [            NKR_TREE_W-1:0] inv_fork_data;
  wire                              inv_fork_last;
  wire                              inv_fork_dn_ready;
  wire                              inv_fork_ready;
  wire                              inv_fork_wgen_valid;
  wire                              inv_fork_root_ready;
  wire                              inv_dn_valid;
  wire [            NKR_TREE_W-1:0] inv_dn_data;
  wire                              inv_dn_last;
  wire                              wgen_up_inv_ready;
  wire                              dl_fork_valid;
  wire [            NKR_TREE_W-1:0] dl_fork_data;
  wire                              dl_fork_last;
  wire                              dl_fork_dn_ready;
  wire                              dl_fork_dl_valid;
  wire                              dl_fork_root_ready;
  wire                              dl_fork_up_ready;
  wire                              dl_fork_dn_valid;

  // ==========================================================================
  // Downward stream forks
  // ==========================================================================
  // The root forks its own inverse and layer streams, any other chip the
  // parent's. A beat moves only in a cycle where the local unit and the
  // children (when enabled) both take it, so a middle chip forwards exactly
  // the frames it uses.
  assign fork_children       = |cfg_child_en;

  // Inverse frames
  assign inv_fork_valid      = cfg_root ? inv_wgen_valid : lnk_up_inv_valid;
  assign inv_fork_data       = cfg_root ? inv_wgen_data : lnk_up_inv_data;
  assign inv_fork_last       = cfg_root ? inv_wgen_last : lnk_up_inv_last;
  assign inv_fork_dn_ready   = lnk_dn_inv_ready || !fork_children;
  assign inv_fork_ready      = wgen_inv_ready && inv_fork_dn_ready;

  assign inv_fork_wgen_valid = inv_fork_valid && inv_fork_dn_ready;
  assign inv_fork_root_ready = cfg_root && inv_fork_ready;
  assign wgen_up_inv_ready   = !cfg_root && inv_fork_ready;

  assign inv_dn_valid        = inv_fork_valid && wgen_inv_ready && fork_children;
  assign inv_dn_data         = inv_fork_data;
  assign inv_dn_last         = inv_fork_last;

  // Layer frames
  assign dl_fork_valid       = cfg_root ? dl_dn_valid : lnk_up_dl_valid;
  assign dl_fork_data        = cfg_root ? dl_dn_data : lnk_up_dl_data;
  assign dl_fork_last        = cfg_root ? dl_dn_last : lnk_up_dl_last;
  assign dl_fork_dn_ready    = lnk_dn_dl_ready || !fork_children;

  assign dl_fork_dl_valid    = !cfg_root && lnk_up_dl_valid && dl_fork_dn_ready;
  assign dl_fork_up_ready    = !cfg_root && dl_up_dl_ready && dl_fork_dn_ready;
  assign dl_fork_root_ready  = cfg_root && lnk_dn_dl_ready;

  assign dl_fork_dn_valid    = dl_fork_valid && (cfg_root || dl_up_dl_ready) && fork_children;

  // ==========================================================================
  // Status collection
  // ==========================================================================
  wire [NKR_ERR_W-1:0] top_err = ing_err | che_err | wst_err | gram_err | inv_err | wgen_err |
                                 post_err | dl_err | lnk_err;
  wire [NKR_CNT_W-1:0] top_cnt = ing_cnt | che_cnt | wst_cnt | gram_cnt | wgen_cnt | post_cnt |
                                 dl_cnt | lnk_cnt;

  // Outputs that no unit takes yet
  wire unused_outputs = ^{che_alloc_first, ld0_retire_slot, mac_re_bundle, lnk_state};

  // An RE that leaves the array ends its part of the uplink hold
  wire mac_hold_sub = mac_re_valid && !mac_re_flags[NKR_FL_NO_WEIGHTS];

  // Uplink input is ignored until software enables it
  wire ing_ul_valid = ul_in_tvalid && cfg_ul_en;

  nkr_seq #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_seq (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .pclk              (pclk),
      .presetn           (presetn),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .cfg_snap          (cfg_snap),
      .cfg_gain_ref      (cfg_gain_ref),
      .cfg_noise_floor   (cfg_noise_floor),
      .cfg_zf_thresh     (cfg_zf_thresh),
      .cfg_mmse_thresh   (cfg_mmse_thresh),
      .cfg_bundle_timeout(cfg_bundle_timeout),
      .cfg_child_timeout (cfg_child_timeout),
      .cfg_merge_timeout (cfg_merge_timeout),
      .cfg_root          (cfg_root),
      .cfg_parent_en     (cfg_parent_en),
      .cfg_child_en      (cfg_child_en),
      .cfg_ul_en         (cfg_ul_en),
      .cfg_dl_en         (cfg_dl_en),
      .ing_slot_start    (ing_slot_start),
      .ing_slot_sfn      (ing_slot_sfn),
      .ing_slot_slot     (ing_slot_slot),
      .seq_sched_table   (seq_sched_table),
      .top_err           (top_err),
      .top_cnt           (top_cnt),
      .ing_sat_inc       (ing_sat_inc),
      .dl_sat_inc        (dl_sat_inc),
      .ing_pwr_valid     (ing_pwr_valid),
      .ing_pwr_tag       (ing_pwr_tag),
      .ing_pwr_sum       (ing_pwr_sum),
      .ing_pwr_count     (ing_pwr_count),
      .lnk_link_up       (lnk_link_up),
      .lnk_stale_epoch   (lnk_stale_epoch),
      .seq_pil_req       (seq_pil_req),
      .seq_pil_we        (seq_pil_we),
      .seq_pil_addr      (seq_pil_addr),
      .seq_pil_wdata     (seq_pil_wdata),
      .che_pil_ack       (che_pil_ack),
      .che_pil_rdata     (che_pil_rdata),
      .seq_cal_req       (seq_cal_req),
      .seq_cal_we        (seq_cal_we),
      .seq_cal_addr      (seq_cal_addr),
      .seq_cal_wdata     (seq_cal_wdata),
      .dl_cal_ack        (dl_cal_ack),
      .dl_cal_err        (dl_cal_err),
      .dl_cal_rdata      (dl_cal_rdata)
  );

  nkr_ing #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_ing (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .ul_in_tvalid        (ing_ul_valid),
      .ul_in_tready        (ul_in_tready),
      .ul_in_tdata         (ul_in_tdata),
      .ul_in_tuser         (ul_in_tuser),
      .ul_in_tlast         (ul_in_tlast),
      .cfg_snap            (cfg_snap),
      .cfg_gain_ref        (cfg_gain_ref),
      .seq_sched_table     (seq_sched_table),
      .ing_slot_start      (ing_slot_start),
      .ing_slot_sfn        (ing_slot_sfn),
      .ing_slot_slot       (ing_slot_slot),
      .ing_pil_valid       (ing_pil_valid),
      .ing_pil_data        (ing_pil_data),
      .ing_pil_beat        (ing_pil_beat),
      .ing_pil_last        (ing_pil_last),
      .ing_pil_tag         (ing_pil_tag),
      .ing_pil_bundle      (ing_pil_bundle),
      .ing_pil_bundle_first(ing_pil_bundle_first),
      .ing_pil_bundle_last (ing_pil_bundle_last),
      .ing_pil_snap        (ing_pil_snap),
      .ing_pil_flags       (ing_pil_flags),
      .ing_sym_start       (ing_sym_start),
      .ing_dat_valid       (ing_dat_valid),
      .mac_dat_ready       (mac_dat_ready),
      .ing_dat_data        (ing_dat_data),
      .ing_dat_beat        (ing_dat_beat),
      .ing_dat_last        (ing_dat_last),
      .ing_dat_tag         (ing_dat_tag),
      .ing_dat_bundle      (ing_dat_bundle),
      .ing_dat_gen         (ing_dat_gen),
      .ing_dat_flags       (ing_dat_flags),
      .ing_dat_snap        (ing_dat_snap),
      .ing_hold_add        (ing_hold_add),
      .ing_hold_gen        (ing_hold_gen),
      .ing_sat_inc         (ing_sat_inc),
      .ing_pwr_valid       (ing_pwr_valid),
      .ing_pwr_tag         (ing_pwr_tag),
      .ing_pwr_sum         (ing_pwr_sum),
      .ing_pwr_count       (ing_pwr_count),
      .ing_err             (ing_err),
      .ing_cnt             (ing_cnt)
  );

  nkr_che #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_che (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .ing_pil_valid       (ing_pil_valid),
      .ing_pil_data        (ing_pil_data),
      .ing_pil_beat        (ing_pil_beat),
      .ing_pil_last        (ing_pil_last),
      .ing_pil_tag         (ing_pil_tag),
      .ing_pil_bundle      (ing_pil_bundle),
      .ing_pil_bundle_first(ing_pil_bundle_first),
      .ing_pil_bundle_last (ing_pil_bundle_last),
      .ing_pil_snap        (ing_pil_snap),
      .ing_pil_flags       (ing_pil_flags),
      .ing_sym_start       (ing_sym_start),
      .seq_pil_req         (seq_pil_req),
      .seq_pil_we          (seq_pil_we),
      .seq_pil_addr        (seq_pil_addr),
      .seq_pil_wdata       (seq_pil_wdata),
      .che_pil_ack         (che_pil_ack),
      .che_pil_rdata       (che_pil_rdata),
      .che_alloc_valid     (che_alloc_valid),
      .che_alloc_gen       (che_alloc_gen),
      .che_alloc_bundle    (che_alloc_bundle),
      .che_alloc_snap      (che_alloc_snap),
      .che_alloc_first     (che_alloc_first),
      .wst_alloc_done      (wst_alloc_done),
      .wst_alloc_ok        (wst_alloc_ok),
      .wst_alloc_slot      (wst_alloc_slot),
      .che_wr_valid        (che_wr_valid),
      .che_wr_slot         (che_wr_slot),
      .che_wr_quad         (che_wr_quad),
      .che_wr_data         (che_wr_data),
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

  nkr_wst #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_wst (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .cfg_bundle_timeout   (cfg_bundle_timeout),
      .che_alloc_valid      (che_alloc_valid),
      .che_alloc_gen        (che_alloc_gen),
      .che_alloc_bundle     (che_alloc_bundle),
      .che_alloc_snap       (che_alloc_snap),
      .wst_alloc_done       (wst_alloc_done),
      .wst_alloc_ok         (wst_alloc_ok),
      .wst_alloc_slot       (wst_alloc_slot),
      .che_wr_valid         (che_wr_valid),
      .che_wr_slot          (che_wr_slot),
      .che_wr_quad          (che_wr_quad),
      .che_wr_data          (che_wr_data),
      .che_done_valid       (che_done_valid),
      .che_done_slot        (che_done_slot),
      .che_done_flags       (che_done_flags),
      .gram_rd_req          (gram_rd_req),
      .gram_rd_slot         (gram_rd_slot),
      .gram_rd_quad         (gram_rd_quad),
      .wst_gram_rd_gnt      (wst_gram_rd_gnt),
      .wst_gram_rd_valid    (wst_gram_rd_valid),
      .gram_taken_valid     (gram_taken_valid),
      .gram_taken_slot      (gram_taken_slot),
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
      .wgen_find_valid      (wgen_find_valid),
      .wgen_find_gen        (wgen_find_gen),
      .wgen_find_bundle     (wgen_find_bundle),
      .wst_find_done        (wst_find_done),
      .wst_find_ok          (wst_find_ok),
      .wst_find_slot        (wst_find_slot),
      .wgen_meta_valid      (wgen_meta_valid),
      .wgen_meta_slot       (wgen_meta_slot),
      .wgen_meta_data       (wgen_meta_data),
      .wgen_meta_state_valid(wgen_meta_state_valid),
      .ld0_req              (ld0_req),
      .ld0_gen              (ld0_gen),
      .ld0_bundle           (ld0_bundle),
      .wst_ld0_done         (wst_ld0_done),
      .wst_ld0_status       (wst_ld0_status),
      .wst_ld0_slot         (wst_ld0_slot),
      .wst_ld0_meta         (wst_ld0_meta),
      .ld0_retire           (ld0_retire),
      .ld0_rd_req           (ld0_rd_req),
      .ld0_rd_slot          (ld0_rd_slot),
      .ld0_rd_quad          (ld0_rd_quad),
      .wst_ld0_rd_gnt       (wst_ld0_rd_gnt),
      .wst_ld0_rd_valid     (wst_ld0_rd_valid),
      .ld1_req              (ld1_req),
      .ld1_gen              (ld1_gen),
      .ld1_bundle           (ld1_bundle),
      .wst_ld1_done         (wst_ld1_done),
      .wst_ld1_status       (wst_ld1_status),
      .wst_ld1_slot         (wst_ld1_slot),
      .wst_ld1_meta         (wst_ld1_meta),
      .ld1_retire           (ld1_retire),
      .ld1_rd_req           (ld1_rd_req),
      .ld1_rd_slot          (ld1_rd_slot),
      .ld1_rd_quad          (ld1_rd_quad),
      .wst_ld1_rd_gnt       (wst_ld1_rd_gnt),
      .wst_ld1_rd_valid     (wst_ld1_rd_valid),
      .dl_pin_bind_valid    (dl_pin_bind_valid),
      .dl_pin_bind_ctx      (dl_pin_bind_ctx),
      .dl_pin_bind_gen      (dl_pin_bind_gen),
      .wst_pin_bind_done    (wst_pin_bind_done),
      .wst_pin_bind_ok      (wst_pin_bind_ok),
      .wst_pin_bind_snap    (wst_pin_bind_snap),
      .dl_pin_unpin_valid   (dl_pin_unpin_valid),
      .dl_pin_unpin_ctx     (dl_pin_unpin_ctx),
      .dl_pin_unpin_bundle  (dl_pin_unpin_bundle),
      .dl_pin_release_valid (dl_pin_release_valid),
      .dl_pin_release_ctx   (dl_pin_release_ctx),
      .ing_hold_add         (ing_hold_add),
      .ing_hold_gen         (ing_hold_gen),
      .mac_hold_sub         (mac_hold_sub),
      .mac_hold_gen         (mac_re_gen),
      .wst_rd_data          (wst_rd_data),
      .wst_err              (wst_err),
      .wst_cnt              (wst_cnt)
  );

  nkr_gram #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_gram (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .cfg_root         (cfg_root),
      .cfg_child_en     (cfg_child_en),
      .cfg_child_timeout(cfg_child_timeout),
      .che_done_valid   (che_done_valid),
      .che_done_slot    (che_done_slot),
      .che_done_gen     (che_done_gen),
      .che_done_bundle  (che_done_bundle),
      .che_done_snap    (che_done_snap),
      .che_done_resid   (che_done_resid),
      .che_done_dof     (che_done_dof),
      .che_done_flags   (che_done_flags),
      .gram_rd_req      (gram_rd_req),
      .gram_rd_slot     (gram_rd_slot),
      .gram_rd_quad     (gram_rd_quad),
      .wst_gram_rd_gnt  (wst_gram_rd_gnt),
      .wst_gram_rd_valid(wst_gram_rd_valid),
      .wst_rd_data      (wst_rd_data),
      .gram_taken_valid (gram_taken_valid),
      .gram_taken_slot  (gram_taken_slot),
      .lnk_c0_gram_valid(lnk_c0_gram_valid),
      .lnk_c0_gram_data (lnk_c0_gram_data),
      .lnk_c0_gram_last (lnk_c0_gram_last),
      .gram_c0_ready    (gram_c0_ready),
      .lnk_c1_gram_valid(lnk_c1_gram_valid),
      .lnk_c1_gram_data (lnk_c1_gram_data),
      .lnk_c1_gram_last (lnk_c1_gram_last),
      .gram_c1_ready    (gram_c1_ready),
      .gram_inv_valid   (gram_inv_valid),
      .gram_inv_data    (gram_inv_data),
      .gram_inv_last    (gram_inv_last),
      .inv_gram_ready   (inv_gram_ready),
      .gram_up_valid    (gram_up_valid),
      .gram_up_data     (gram_up_data),
      .gram_up_last     (gram_up_last),
      .lnk_up_gram_ready(lnk_up_gram_ready),
      .gram_err         (gram_err),
      .gram_cnt         (gram_cnt)
  );

  nkr_inv #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_inv (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .gram_inv_valid (gram_inv_valid),
      .inv_gram_ready (inv_gram_ready),
      .gram_inv_data  (gram_inv_data),
      .gram_inv_last  (gram_inv_last),
      .inv_wgen_valid (inv_wgen_valid),
      .wgen_inv_ready (inv_fork_root_ready),
      .inv_wgen_data  (inv_wgen_data),
      .inv_wgen_last  (inv_wgen_last),
      .cfg_noise_floor(cfg_noise_floor),
      .cfg_zf_thresh  (cfg_zf_thresh),
      .cfg_mmse_thresh(cfg_mmse_thresh),
      .inv_err        (inv_err)
  );

  nkr_wgen #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_wgen (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .inv_wgen_valid       (inv_fork_wgen_valid),
      .wgen_inv_ready       (wgen_inv_ready),
      .inv_wgen_data        (inv_fork_data),
      .inv_wgen_last        (inv_fork_last),
      .wgen_find_valid      (wgen_find_valid),
      .wgen_find_gen        (wgen_find_gen),
      .wgen_find_bundle     (wgen_find_bundle),
      .wst_find_done        (wst_find_done),
      .wst_find_ok          (wst_find_ok),
      .wst_find_slot        (wst_find_slot),
      .wgen_rd_req          (wgen_rd_req),
      .wgen_rd_slot         (wgen_rd_slot),
      .wgen_rd_quad         (wgen_rd_quad),
      .wst_wgen_rd_gnt      (wst_wgen_rd_gnt),
      .wst_wgen_rd_valid    (wst_wgen_rd_valid),
      .wst_rd_data          (wst_rd_data),
      .wgen_wr_req          (wgen_wr_req),
      .wgen_wr_slot         (wgen_wr_slot),
      .wgen_wr_quad         (wgen_wr_quad),
      .wgen_wr_data         (wgen_wr_data),
      .wst_wgen_wr_gnt      (wst_wgen_wr_gnt),
      .wgen_meta_valid      (wgen_meta_valid),
      .wgen_meta_slot       (wgen_meta_slot),
      .wgen_meta_data       (wgen_meta_data),
      .wgen_meta_state_valid(wgen_meta_state_valid),
      .ld0_req              (ld0_req),
      .ld0_gen              (ld0_gen),
      .ld0_bundle           (ld0_bundle),
      .wst_ld0_done         (wst_ld0_done),
      .wst_ld0_status       (wst_ld0_status),
      .wst_ld0_slot         (wst_ld0_slot),
      .wst_ld0_meta         (wst_ld0_meta),
      .ld0_rd_req           (ld0_rd_req),
      .ld0_rd_slot          (ld0_rd_slot),
      .ld0_rd_quad          (ld0_rd_quad),
      .wst_ld0_rd_gnt       (wst_ld0_rd_gnt),
      .wst_ld0_rd_valid     (wst_ld0_rd_valid),
      .ld0_retire           (ld0_retire),
      .ld0_retire_slot      (ld0_retire_slot),
      .mac_wgen_ld_valid    (mac_wgen_ld_valid),
      .wgen_mac_ld_ready    (wgen_mac_ld_ready),
      .mac_wgen_ld_gen      (mac_wgen_ld_gen),
      .mac_wgen_ld_bundle   (mac_wgen_ld_bundle),
      .mac_wgen_ld_set      (mac_wgen_ld_set),
      .mac_wgen_dl_valid    (mac_wgen_dl_valid),
      .wgen_mac_dl_ready    (wgen_mac_dl_ready),
      .mac_wgen_dl_gen      (mac_wgen_dl_gen),
      .mac_wgen_dl_bundle   (mac_wgen_dl_bundle),
      .mac_wgen_dl_set      (mac_wgen_dl_set),
      .ld1_req              (ld1_req),
      .ld1_gen              (ld1_gen),
      .ld1_bundle           (ld1_bundle),
      .wst_ld1_done         (wst_ld1_done),
      .wst_ld1_status       (wst_ld1_status),
      .wst_ld1_slot         (wst_ld1_slot),
      .wst_ld1_meta         (wst_ld1_meta),
      .ld1_rd_req           (ld1_rd_req),
      .ld1_rd_slot          (ld1_rd_slot),
      .ld1_rd_quad          (ld1_rd_quad),
      .wst_ld1_rd_gnt       (wst_ld1_rd_gnt),
      .wst_ld1_rd_valid     (wst_ld1_rd_valid),
      .ld1_retire           (ld1_retire),
      .wgen_mac_dl_done     (wgen_mac_dl_done),
      .wgen_mac_dl_set      (wgen_mac_dl_set),
      .wgen_mac_dl_status   (wgen_mac_dl_status),
      .wgen_dl_meta         (wgen_dl_meta),
      .wgen_mac_quad_valid  (wgen_mac_quad_valid),
      .wgen_mac_quad_set    (wgen_mac_quad_set),
      .wgen_mac_quad_idx    (wgen_mac_quad_idx),
      .wgen_mac_quad_data   (wgen_mac_quad_data),
      .wgen_mac_meta_valid  (wgen_mac_meta_valid),
      .wgen_mac_meta_set    (wgen_mac_meta_set),
      .wgen_mac_meta_data   (wgen_mac_meta_data),
      .wgen_mac_ld_done     (wgen_mac_ld_done),
      .wgen_mac_ld_set      (wgen_mac_ld_set),
      .wgen_mac_ld_status   (wgen_mac_ld_status),
      .wgen_mac_mu_valid    (wgen_mac_mu_valid),
      .wgen_mac_mu_row      (wgen_mac_mu_row),
      .wgen_mac_mu_data     (wgen_mac_mu_data),
      .wgen_mac_mu_gsh      (wgen_mac_mu_gsh),
      .wgen_mac_row_valid   (wgen_mac_row_valid),
      .mac_wgen_row_ready   (mac_wgen_row_ready),
      .wgen_mac_row_data    (wgen_mac_row_data),
      .mac_wgen_col_valid   (mac_wgen_col_valid),
      .mac_wgen_col_data    (mac_wgen_col_data),
      .mac_wgen_col_sat     (mac_wgen_col_sat),
      .wgen_err             (wgen_err),
      .wgen_cnt             (wgen_cnt)
  );

  nkr_mac #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_mac (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .ing_dat_valid      (ing_dat_valid),
      .mac_dat_ready      (mac_dat_ready),
      .ing_dat_data       (ing_dat_data),
      .ing_dat_beat       (ing_dat_beat),
      .ing_dat_last       (ing_dat_last),
      .ing_dat_tag        (ing_dat_tag),
      .ing_dat_bundle     (ing_dat_bundle),
      .ing_dat_gen        (ing_dat_gen),
      .ing_dat_flags      (ing_dat_flags),
      .ing_dat_snap       (ing_dat_snap),
      .mac_re_valid       (mac_re_valid),
      .mac_re_part        (mac_re_part),
      .mac_re_tag         (mac_re_tag),
      .mac_re_gen         (mac_re_gen),
      .mac_re_bundle      (mac_re_bundle),
      .mac_re_flags       (mac_re_flags),
      .mac_re_snap        (mac_re_snap),
      .mac_re_meta        (mac_re_meta),
      .mac_wgen_ld_valid  (mac_wgen_ld_valid),
      .wgen_mac_ld_ready  (wgen_mac_ld_ready),
      .mac_wgen_ld_gen    (mac_wgen_ld_gen),
      .mac_wgen_ld_bundle (mac_wgen_ld_bundle),
      .mac_wgen_ld_set    (mac_wgen_ld_set),
      .wgen_mac_quad_valid(wgen_mac_quad_valid),
      .wgen_mac_quad_set  (wgen_mac_quad_set),
      .wgen_mac_quad_idx  (wgen_mac_quad_idx),
      .wgen_mac_quad_data (wgen_mac_quad_data),
      .wgen_mac_meta_valid(wgen_mac_meta_valid),
      .wgen_mac_meta_set  (wgen_mac_meta_set),
      .wgen_mac_meta_data (wgen_mac_meta_data),
      .wgen_mac_ld_done   (wgen_mac_ld_done),
      .wgen_mac_ld_set    (wgen_mac_ld_set),
      .wgen_mac_ld_status (wgen_mac_ld_status),
      .wgen_mac_mu_valid  (wgen_mac_mu_valid),
      .wgen_mac_mu_row    (wgen_mac_mu_row),
      .wgen_mac_mu_data   (wgen_mac_mu_data),
      .wgen_mac_mu_gsh    (wgen_mac_mu_gsh),
      .wgen_mac_row_valid (wgen_mac_row_valid),
      .mac_wgen_row_ready (mac_wgen_row_ready),
      .wgen_mac_row_data  (wgen_mac_row_data),
      .mac_wgen_col_valid (mac_wgen_col_valid),
      .mac_wgen_col_data  (mac_wgen_col_data),
      .mac_wgen_col_sat   (mac_wgen_col_sat),
      .dl_mac_ld_valid    (dl_mac_ld_valid),
      .mac_dl_ld_ready    (mac_dl_ld_ready),
      .dl_mac_ld_gen      (dl_mac_ld_gen),
      .dl_mac_ld_bundle   (dl_mac_ld_bundle),
      .mac_dl_ld_set      (mac_dl_ld_set),
      .mac_wgen_dl_valid  (mac_wgen_dl_valid),
      .wgen_mac_dl_ready  (wgen_mac_dl_ready),
      .mac_wgen_dl_gen    (mac_wgen_dl_gen),
      .mac_wgen_dl_bundle (mac_wgen_dl_bundle),
      .mac_wgen_dl_set    (mac_wgen_dl_set),
      .wgen_mac_dl_done   (wgen_mac_dl_done),
      .wgen_mac_dl_set    (wgen_mac_dl_set),
      .wgen_mac_dl_status (wgen_mac_dl_status),
      .mac_dl_ld_done     (mac_dl_ld_done),
      .mac_dl_ld_status   (mac_dl_ld_status),
      .mac_dl_lost        (mac_dl_lost),
      .mac_dl_lost_set    (mac_dl_lost_set),
      .dl_mac_free        (dl_mac_free),
      .dl_mac_free_set    (dl_mac_free_set),
      .dl_mac_valid       (dl_mac_valid),
      .mac_dl_ready       (mac_dl_ready),
      .dl_mac_beat        (dl_mac_beat),
      .dl_mac_set         (dl_mac_set),
      .dl_mac_zero        (dl_mac_zero),
      .dl_mac_sym         (dl_mac_sym),
      .dl_mac_user        (dl_mac_user),
      .mac_dl_valid       (mac_dl_valid),
      .mac_dl_beat        (mac_dl_beat),
      .mac_dl_user        (mac_dl_user),
      .mac_dl_sum         (mac_dl_sum)
  );

  nkr_dl #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_dl (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .cfg_root            (cfg_root),
      .cfg_dl_en           (cfg_dl_en),
      .cfg_child_en        (cfg_child_en),
      .dl_in_tvalid        (dl_in_tvalid),
      .dl_in_tready        (dl_in_tready),
      .dl_in_tdata         (dl_in_tdata),
      .dl_in_tuser         (dl_in_tuser),
      .dl_in_tlast         (dl_in_tlast),
      .dl_out_tvalid       (dl_out_tvalid),
      .dl_out_tready       (dl_out_tready),
      .dl_out_tdata        (dl_out_tdata),
      .dl_out_tuser        (dl_out_tuser),
      .dl_out_tlast        (dl_out_tlast),
      .lnk_up_dl_valid     (dl_fork_dl_valid),
      .dl_up_dl_ready      (dl_up_dl_ready),
      .lnk_up_dl_data      (lnk_up_dl_data),
      .lnk_up_dl_last      (lnk_up_dl_last),
      .dl_dn_valid         (dl_dn_valid),
      .lnk_dn_dl_ready     (dl_fork_root_ready),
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
      .dl_pin_unpin_valid  (dl_pin_unpin_valid),
      .dl_pin_unpin_ctx    (dl_pin_unpin_ctx),
      .dl_pin_unpin_bundle (dl_pin_unpin_bundle),
      .dl_pin_release_valid(dl_pin_release_valid),
      .dl_pin_release_ctx  (dl_pin_release_ctx),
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
      .dl_mac_valid        (dl_mac_valid),
      .mac_dl_ready        (mac_dl_ready),
      .dl_mac_beat         (dl_mac_beat),
      .dl_mac_set          (dl_mac_set),
      .dl_mac_zero         (dl_mac_zero),
      .dl_mac_sym          (dl_mac_sym),
      .dl_mac_user         (dl_mac_user),
      .mac_dl_valid        (mac_dl_valid),
      .mac_dl_beat         (mac_dl_beat),
      .mac_dl_user         (mac_dl_user),
      .mac_dl_sum          (mac_dl_sum),
      .seq_cal_req         (seq_cal_req),
      .seq_cal_we          (seq_cal_we),
      .seq_cal_addr        (seq_cal_addr),
      .seq_cal_wdata       (seq_cal_wdata),
      .dl_cal_ack          (dl_cal_ack),
      .dl_cal_err          (dl_cal_err),
      .dl_cal_rdata        (dl_cal_rdata),
      .dl_sat_inc          (dl_sat_inc),
      .dl_err              (dl_err),
      .dl_cnt              (dl_cnt)
  );

  nkr_post #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_post (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .cfg_root         (cfg_root),
      .cfg_parent_en    (cfg_parent_en),
      .cfg_child_en     (cfg_child_en),
      .cfg_merge_timeout(cfg_merge_timeout),
      .mac_re_valid     (mac_re_valid),
      .mac_re_part      (mac_re_part),
      .mac_re_tag       (mac_re_tag),
      .mac_re_flags     (mac_re_flags),
      .mac_re_meta      (mac_re_meta),
      .mac_re_snap      (mac_re_snap),
      .lnk_c0_det_valid (lnk_c0_det_valid),
      .post_c0_det_ready(post_c0_det_ready),
      .lnk_c0_det_data  (lnk_c0_det_data),
      .lnk_c0_det_last  (lnk_c0_det_last),
      .lnk_c1_det_valid (lnk_c1_det_valid),
      .post_c1_det_ready(post_c1_det_ready),
      .lnk_c1_det_data  (lnk_c1_det_data),
      .lnk_c1_det_last  (lnk_c1_det_last),
      .post_up_valid    (post_up_valid),
      .lnk_up_det_ready (lnk_up_det_ready),
      .post_up_data     (post_up_data),
      .post_up_last     (post_up_last),
      .ul_out_tvalid    (ul_out_tvalid),
      .ul_out_tready    (ul_out_tready),
      .ul_out_tdata     (ul_out_tdata),
      .ul_out_tuser     (ul_out_tuser),
      .ul_out_tlast     (ul_out_tlast),
      .post_err         (post_err),
      .post_cnt         (post_cnt)
  );

  nkr_link u_link (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .cfg_root         (cfg_root),
      .cfg_parent_en    (cfg_parent_en),
      .cfg_child_en     (cfg_child_en),
      .up_tx_valid      (up_tx_valid),
      .up_tx_ctrl       (up_tx_ctrl),
      .up_tx_data       (up_tx_data),
      .up_rx_valid      (up_rx_valid),
      .up_rx_ctrl       (up_rx_ctrl),
      .up_rx_data       (up_rx_data),
      .dn0_tx_valid     (dn0_tx_valid),
      .dn0_tx_ctrl      (dn0_tx_ctrl),
      .dn0_tx_data      (dn0_tx_data),
      .dn0_rx_valid     (dn0_rx_valid),
      .dn0_rx_ctrl      (dn0_rx_ctrl),
      .dn0_rx_data      (dn0_rx_data),
      .dn1_tx_valid     (dn1_tx_valid),
      .dn1_tx_ctrl      (dn1_tx_ctrl),
      .dn1_tx_data      (dn1_tx_data),
      .dn1_rx_valid     (dn1_rx_valid),
      .dn1_rx_ctrl      (dn1_rx_ctrl),
      .dn1_rx_data      (dn1_rx_data),
      .gram_up_valid    (gram_up_valid),
      .gram_up_data     (gram_up_data),
      .gram_up_last     (gram_up_last),
      .lnk_up_gram_ready(lnk_up_gram_ready),
      .post_up_valid    (post_up_valid),
      .post_up_data     (post_up_data),
      .post_up_last     (post_up_last),
      .lnk_up_det_ready (lnk_up_det_ready),
      .lnk_up_inv_valid (lnk_up_inv_valid),
      .lnk_up_inv_data  (lnk_up_inv_data),
      .lnk_up_inv_last  (lnk_up_inv_last),
      .wgen_up_inv_ready(wgen_up_inv_ready),
      .lnk_up_dl_valid  (lnk_up_dl_valid),
      .lnk_up_dl_data   (lnk_up_dl_data),
      .lnk_up_dl_last   (lnk_up_dl_last),
      .dl_up_dl_ready   (dl_fork_up_ready),
      .lnk_c0_gram_valid(lnk_c0_gram_valid),
      .lnk_c0_gram_data (lnk_c0_gram_data),
      .lnk_c0_gram_last (lnk_c0_gram_last),
      .gram_c0_ready    (gram_c0_ready),
      .lnk_c0_det_valid (lnk_c0_det_valid),
      .lnk_c0_det_data  (lnk_c0_det_data),
      .lnk_c0_det_last  (lnk_c0_det_last),
      .post_c0_det_ready(post_c0_det_ready),
      .lnk_c1_gram_valid(lnk_c1_gram_valid),
      .lnk_c1_gram_data (lnk_c1_gram_data),
      .lnk_c1_gram_last (lnk_c1_gram_last),
      .gram_c1_ready    (gram_c1_ready),
      .lnk_c1_det_valid (lnk_c1_det_valid),
      .lnk_c1_det_data  (lnk_c1_det_data),
      .lnk_c1_det_last  (lnk_c1_det_last),
      .post_c1_det_ready(post_c1_det_ready),
      .inv_dn_valid     (inv_dn_valid),
      .inv_dn_data      (inv_dn_data),
      .inv_dn_last      (inv_dn_last),
      .lnk_dn_inv_ready (lnk_dn_inv_ready),
      .dl_dn_valid      (dl_fork_dn_valid),
      .dl_dn_data       (dl_fork_data),
      .dl_dn_last       (dl_fork_last),
      .lnk_dn_dl_ready  (lnk_dn_dl_ready),
      .lnk_link_up      (lnk_link_up),
      .lnk_state        (lnk_state),
      .lnk_stale_epoch  (lnk_stale_epoch),
      .lnk_err          (lnk_err),
      .lnk_cnt          (lnk_cnt)
  );

endmodule
