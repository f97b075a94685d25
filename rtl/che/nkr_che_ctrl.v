// ============================================================================
// nkr_che_ctrl.v  Bundle tracking, contexts, allocation and finalization
// ============================================================================

module nkr_che_ctrl #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input ing_pil_valid,
    input [NKR_BEAT_IDX_W-1:0] ing_pil_beat,
    input ing_pil_last,
    // The subcarrier of the tag is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input [NKR_TAG_W-1:0] ing_pil_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input [NKR_BUNDLE_W-1:0] ing_pil_bundle,
    input ing_pil_bundle_first,
    input ing_pil_bundle_last,
    input [NKR_SNAP_W-1:0] ing_pil_snap,
    input [NKR_FLAG_W-1:0] ing_pil_flags,
    input ing_sym_start,
    output trk_acc_s4,
    output trk_buf_s4,
    output [NKR_BEAT_IDX_W-1:0] trk_beat_s4,
    output trk_fresh_s4,
    input [ENERGY_W-1:0] dsp_energy_s10,
    input pil_unset_s1,
    output reg che_alloc_valid,
    output reg [NKR_GEN_W-1:0] che_alloc_gen,
    output reg [NKR_BUNDLE_W-1:0] che_alloc_bundle,
    output reg [NKR_SNAP_W-1:0] che_alloc_snap,
    output reg che_alloc_first,
    input wst_alloc_done,
    input wst_alloc_ok,
    input [NKR_WST_SLOT_W-1:0] wst_alloc_slot,
    output fin_read_f0,
    output fin_buf_f0,
    output [NKR_BEAT_IDX_W-1:0] fin_beat_f0,
    output [1:0] fin_antquad_f0,
    output fin_half_f0,
    output reg itm_valid_f2,
    output reg itm_token_f2,
    output reg [CTX_W-1:0] itm_ctx_f2,
    output reg [NKR_QUAD_IDX_W-1:0] itm_quad_f2,
    output reg itm_half_f2,
    output reg itm_first_f2,
    output reg itm_last_f2,
    output reg [NKR_LAYERS*RECIP_W-1:0] itm_recip_f2,
    output reg [2:0] itm_scale_f2,
    output reg [NKR_WST_SLOT_W-1:0] itm_slot_f2,
    input est_sat_valid,
    input [CTX_W-1:0] est_sat_ctx,
    input rsd_done_valid,
    input [CTX_W-1:0] rsd_done_ctx,
    input [NKR_RESID_W-1:0] rsd_done_sum,
    output reg che_done_valid,
    output reg [NKR_WST_SLOT_W-1:0] che_done_slot,
    output reg [NKR_GEN_W-1:0] che_done_gen,
    output reg [NKR_BUNDLE_W-1:0] che_done_bundle,
    output reg [NKR_SNAP_W-1:0] che_done_snap,
    output reg [NKR_RESID_W-1:0] che_done_resid,
    output reg [NKR_DOF_W-1:0] che_done_dof,
    output reg [NKR_BF_W-1:0] che_done_flags,
    output reg [NKR_ERR_W-1:0] che_err,
    output reg [NKR_CNT_W-1:0] che_cnt
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam CTX_N = 4;
  localparam CTX_W = 2;
  localparam PTR_W = CTX_W + 1;
  localparam GROUPS = NKR_LAYERS / 2;
  localparam RECIP_W = NKR_RECIP_N_W + 1;
  localparam ENERGY_W = 2 * NKR_Z_W - 2 + 5;
  localparam ITEMS = 2 * NKR_QUADS;
  localparam ITEM_W = $clog2(ITEMS);
  localparam NSC_W = 8;
  localparam BEAT_STAGES = 10;
  localparam CLOSE_STAGES = 7;
  localparam ACC_STAGES = 4;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [PTR_W-1:0] CTX_FULL = CTX_N;
  localparam [ITEM_W-1:0] ITEM_ONE = 1;
  localparam integer ITEMS_M1 = ITEMS - 1;
  localparam [ITEM_W-1:0] ITEM_LAST = ITEMS_M1[ITEM_W-1:0];
  localparam [NSC_W-1:0] NSC_ONE = 1;
  localparam [NSC_W-1:0] NSC_MAX = {NSC_W{1'b1}};

  // ==========================================================================
  // Contexts
  // ==========================================================================
  // A context lives from the bundle's first RE to its che_done. Contexts are
  // opened, finalized and retired in ring order.
  reg [NKR_GEN_W-1:0] ctx_gen_q[0:CTX_N-1];
  reg [NKR_BUNDLE_W-1:0] ctx_bundle_q[0:CTX_N-1];
  reg [NKR_SNAP_W-1:0] ctx_snap_q[0:CTX_N-1];
  reg [CTX_N-1:0] ctx_buf_q;
  reg [CTX_N-1:0] ctx_closed_q;
  reg [CTX_N-1:0] ctx_bad_q;
  reg [CTX_N-1:0] ctx_answered_q;
  reg [CTX_N-1:0] ctx_alloc_ok_q;
  reg [CTX_N-1:0] ctx_est_sat_q;
  reg [NKR_WST_SLOT_W-1:0] ctx_slot_q[0:CTX_N-1];
  reg [NSC_W-1:0] ctx_nsc_q[0:CTX_N-1];
  reg [CTX_N-1:0] ctx_unset_q;
  reg [NKR_RESID_W-1:0] ctx_zsum_q[0:CTX_N-1];
  reg [GROUPS*RECIP_W-1:0] ctx_recip_q[0:CTX_N-1];

  reg [PTR_W-1:0] ring_wr_q;
  reg [PTR_W-1:0] ring_fin_q;
  reg [PTR_W-1:0] ring_rd_q;
  wire [PTR_W-1:0] ring_used = ring_wr_q - ring_rd_q;
  wire [CTX_W-1:0] ring_new_ctx = ring_wr_q[CTX_W-1:0];

  // ==========================================================================
  // Bundle tracking, s0
  // ==========================================================================
  // A bundle opens at its first subcarrier, at most once a symbol and in
  // increasing order, and needs a free context and a free buffer. Any RE of
  // another bundle, or a new symbol, truncates the open bundle. A truncated
  // or malformed bundle gives its buffer back at once.
  reg trk_open_q;
  reg [CTX_W-1:0] trk_ctx_q;
  reg [NKR_BUNDLE_W-1:0] trk_bundle_q;
  reg trk_buf_q;
  reg trk_bad_q;
  reg trk_acc_q;
  reg trk_opened_q;
  reg [NKR_BUNDLE_W-1:0] trk_last_bundle_q;
  reg trk_gen_new_q;
  reg [1:0] buf_busy_q;

  wire pil_first_s0 = ing_pil_valid && ing_pil_beat == {NKR_BEAT_IDX_W{1'b0}};
  wire pil_last_s0 = ing_pil_valid && ing_pil_last;
  wire pil_range_s0 = ing_pil_flags[NKR_FL_RANGE];
  wire pil_bad_s0 = ing_pil_flags[NKR_FL_FRAMING];

  wire trk_same_s0 = trk_open_q && !ing_sym_start && !pil_range_s0 &&
                     ing_pil_bundle == trk_bundle_q;
  wire trk_trunc_s0 = trk_open_q && (ing_sym_start || (pil_first_s0 && !trk_same_s0));
  wire trk_after_s0 = !trk_opened_q || ing_sym_start || ing_pil_bundle > trk_last_bundle_q;
  wire trk_want_s0 = pil_first_s0 && !pil_range_s0 && ing_pil_bundle_first && trk_after_s0;
  wire [1:0] trk_freed_s0 = trk_trunc_s0 ? (trk_buf_q ? 2'b10 : 2'b01) : 2'b00;
  wire [1:0] trk_buf_free_s0 = ~buf_busy_q | trk_freed_s0;
  wire trk_open_s0 = trk_want_s0 && ring_used != CTX_FULL && trk_buf_free_s0 != 2'b00;
  wire trk_drop_s0 = trk_want_s0 && !trk_open_s0;
  wire trk_new_buf_s0 = !trk_buf_free_s0[0];

  wire trk_acc_s0 = pil_first_s0 ? (trk_open_s0 || trk_same_s0) : (ing_pil_valid && trk_acc_q);
  wire [CTX_W-1:0] trk_ctx_s0 = trk_open_s0 ? ring_new_ctx : trk_ctx_q;
  wire trk_buf_s0 = trk_open_s0 ? trk_new_buf_s0 : trk_buf_q;
  wire trk_bad_s0 = (trk_open_s0 ? 1'b0 : trk_bad_q) || (trk_acc_s0 && pil_last_s0 && pil_bad_s0);
  wire trk_end_s0 = trk_acc_s0 && pil_last_s0 && ing_pil_bundle_last;
  wire trk_fresh_s0 = trk_open_s0;

  // Buffer release at s0: truncated (unless passed on) or malformed end
  wire [1:0] trk_buf_bit_s0 = trk_buf_s0 ? 2'b10 : 2'b01;
  wire [1:0] trk_take_s0 = trk_open_s0 ? (trk_new_buf_s0 ? 2'b10 : 2'b01) : 2'b00;
  wire [1:0] trk_give_s0 = (trk_freed_s0 & ~trk_take_s0) |
                           ((trk_end_s0 && trk_bad_s0) ? trk_buf_bit_s0 : 2'b00);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_open_q        <= 1'b0;
      trk_ctx_q         <= {CTX_W{1'b0}};
      trk_bundle_q      <= {NKR_BUNDLE_W{1'b0}};
      trk_buf_q         <= 1'b0;
      trk_bad_q         <= 1'b0;
      trk_acc_q         <= 1'b0;
      trk_opened_q      <= 1'b0;
      trk_last_bundle_q <= {NKR_BUNDLE_W{1'b0}};
      trk_gen_new_q     <= 1'b1;
    end else begin
      if (trk_open_s0) begin
        trk_open_q        <= 1'b1;
        trk_ctx_q         <= ring_new_ctx;
        trk_bundle_q      <= ing_pil_bundle;
        trk_buf_q         <= trk_new_buf_s0;
        trk_opened_q      <= 1'b1;
        trk_last_bundle_q <= ing_pil_bundle;
        trk_gen_new_q     <= 1'b0;
      end else begin
        if (trk_trunc_s0) begin
          trk_open_q <= 1'b0;
        end
        if (ing_sym_start) begin
          trk_opened_q  <= 1'b0;
          trk_gen_new_q <= 1'b1;
        end
      end
      if (trk_end_s0) begin
        trk_open_q <= 1'b0;
      end
      if (pil_first_s0) begin
        trk_acc_q <= trk_acc_s0;
      end
      if (trk_open_s0 || (trk_acc_s0 && pil_last_s0)) begin
        trk_bad_q <= trk_bad_s0;
      end
    end
  end

  // ==========================================================================
  // Beat pipeline, s1 to s10
  // ==========================================================================
  reg [BEAT_STAGES-1:0] bt_acc_q;
  reg [BEAT_STAGES-1:0] bt_fresh_q;
  reg [BEAT_STAGES-1:0] bt_re_last_q;
  reg [BEAT_STAGES-1:0] bt_end_q;
  reg [CLOSE_STAGES-1:0] bt_end_bad_q;
  reg [CLOSE_STAGES-1:0] bt_trunc_q;
  reg [ACC_STAGES-1:0] bt_buf_q;
  reg [CTX_W-1:0] bt_ctx_q[0:BEAT_STAGES-1];
  reg [CTX_W-1:0] bt_trunc_ctx_q[0:BEAT_STAGES-1];
  reg [NKR_BEAT_IDX_W-1:0] bt_beat_q[0:BEAT_STAGES-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_acc_q   <= {BEAT_STAGES{1'b0}};
      bt_end_q   <= {BEAT_STAGES{1'b0}};
      bt_trunc_q <= {CLOSE_STAGES{1'b0}};
    end else begin
      bt_acc_q   <= {bt_acc_q[BEAT_STAGES-2:0], trk_acc_s0};
      bt_end_q   <= {bt_end_q[BEAT_STAGES-2:0], trk_end_s0};
      bt_trunc_q <= {bt_trunc_q[CLOSE_STAGES-2:0], trk_trunc_s0};
    end
  end

  always @(posedge clk) begin
    bt_fresh_q        <= {bt_fresh_q[BEAT_STAGES-2:0], trk_fresh_s0};
    bt_re_last_q      <= {bt_re_last_q[BEAT_STAGES-2:0], pil_last_s0};
    bt_end_bad_q      <= {bt_end_bad_q[CLOSE_STAGES-2:0], trk_bad_s0};
    bt_buf_q          <= {bt_buf_q[ACC_STAGES-2:0], trk_buf_s0};
    bt_ctx_q[0]       <= trk_ctx_s0;
    bt_trunc_ctx_q[0] <= trk_ctx_q;
    bt_beat_q[0]      <= ing_pil_beat;
    for (stage = 1; stage < BEAT_STAGES; stage = stage + 1) begin
      bt_ctx_q[stage]       <= bt_ctx_q[stage-1];
      bt_trunc_ctx_q[stage] <= bt_trunc_ctx_q[stage-1];
      bt_beat_q[stage]      <= bt_beat_q[stage-1];
    end
  end

  assign trk_acc_s4   = bt_acc_q[3];
  assign trk_buf_s4   = bt_buf_q[3];
  assign trk_beat_s4  = bt_beat_q[3];
  assign trk_fresh_s4 = bt_fresh_q[3];

  // s7: the last update of a bundle is in its buffer
  wire cls_end_s7 = bt_end_q[6];
  wire cls_end_bad_s7 = bt_end_bad_q[6];
  wire [CTX_W-1:0] cls_end_ctx_s7 = bt_ctx_q[6];
  wire cls_trunc_s7 = bt_trunc_q[6];
  wire [CTX_W-1:0] cls_trunc_ctx_s7 = bt_trunc_ctx_q[6];

  // s10: energy and subcarrier count of the open bundle
  reg [NKR_RESID_W-1:0] zs_sum_q;
  reg [NSC_W-1:0] zs_count_q;
  wire zs_acc_s10 = bt_acc_q[9];
  wire zs_fresh_s10 = bt_fresh_q[9];
  wire [NKR_RESID_W-1:0] zs_sum_s10 = (zs_fresh_s10 ? {NKR_RESID_W{1'b0}} : zs_sum_q) +
                                      {{(NKR_RESID_W - ENERGY_W) {1'b0}}, dsp_energy_s10};
  wire [NSC_W-1:0] zs_base_s10 = zs_fresh_s10 ? {NSC_W{1'b0}} : zs_count_q;
  wire [NSC_W-1:0] zs_count_s10 = (bt_re_last_q[9] && zs_base_s10 != NSC_MAX) ?
                                  zs_base_s10 + NSC_ONE : zs_base_s10;
  wire zs_end_s10 = bt_end_q[9];
  wire [CTX_W-1:0] zs_ctx_s10 = bt_ctx_q[9];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zs_sum_q   <= {NKR_RESID_W{1'b0}};
      zs_count_q <= {NSC_W{1'b0}};
    end else if (zs_acc_s10) begin
      zs_sum_q   <= zs_sum_s10;
      zs_count_q <= zs_count_s10;
    end
  end

  // ==========================================================================
  // Allocation request and answer
  // ==========================================================================
  reg [CTX_W-1:0] alc_ctx_s1;
  reg [CTX_W-1:0] alc_ctx_s2;
  reg [CTX_W-1:0] alc_ctx_s3;
  reg alc_wait_s2;
  reg alc_wait_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      che_alloc_valid  <= 1'b0;
      che_alloc_gen    <= {NKR_GEN_W{1'b0}};
      che_alloc_bundle <= {NKR_BUNDLE_W{1'b0}};
      che_alloc_snap   <= {NKR_SNAP_W{1'b0}};
      che_alloc_first  <= 1'b0;
      alc_wait_s2      <= 1'b0;
      alc_wait_s3      <= 1'b0;
    end else begin
      che_alloc_valid <= trk_open_s0;
      if (trk_open_s0) begin
        che_alloc_gen    <= ing_pil_tag[NKR_GEN_W-1:0];
        che_alloc_bundle <= ing_pil_bundle;
        che_alloc_snap   <= ing_pil_snap;
        che_alloc_first  <= trk_gen_new_q || ing_sym_start;
      end
      alc_wait_s2 <= che_alloc_valid;
      alc_wait_s3 <= alc_wait_s2;
    end
  end

  always @(posedge clk) begin
    alc_ctx_s1 <= ring_new_ctx;
    alc_ctx_s2 <= alc_ctx_s1;
    alc_ctx_s3 <= alc_ctx_s2;
  end

  wire alc_ok_s3 = wst_alloc_done && wst_alloc_ok;

  // ==========================================================================
  // Bundle geometry, su1 to su5
  // ==========================================================================
  // RECIP[L * n_g] for every group g, where n_g counts the cover blocks of
  // group g among the 12 * Pb / L blocks of the bundle's Pb PRBs.
  reg su_valid_1;
  reg su_valid_2;
  reg su_valid_3;
  reg su_valid_4;
  reg [CTX_W-1:0] su_ctx_1;
  reg [CTX_W-1:0] su_ctx_2;
  reg [CTX_W-1:0] su_ctx_3;
  reg [CTX_W-1:0] su_ctx_4;
  reg [NKR_BUNDLE_W-1:0] su_bundle_1;
  reg [NKR_PRB_W-1:0] su_last_1;
  reg [NKR_PRB_W-1:0] su_count_1;
  reg [1:0] su_log_p_1;
  reg su_l4_1;
  reg su_l4_2;
  reg su_l4_3;
  reg su_l4_4;
  reg [3:0] su_groups_1;
  reg [3:0] su_groups_2;
  reg [3:0] su_groups_3;
  reg [3:0] su_groups_4;
  reg su_is_last_2;
  reg [NKR_PRB_W-1:0] su_last_prbs_2;
  reg [1:0] su_log_p_2;
  reg [5:0] su_blocks_3;
  reg [5:0] su_quot_4;
  reg [2:0] su_rem_4;

  wire [NKR_PRB_W-1:0] su_count_s0 = ing_pil_snap[NKR_SNAP_COUNT_LSB+:NKR_PRB_W];
  wire [2:0] su_p_s0 = ing_pil_snap[NKR_SNAP_P_LSB+:3];
  wire [1:0] su_log_p_s0 = (su_p_s0 == 3'd4) ? 2'd2 : (su_p_s0 == 3'd2) ? 2'd1 : 2'd0;
  wire su_l4_s0 = ing_pil_snap[NKR_SNAP_L_LSB+:3] == 3'd4;
  // G = ceil(K / L) drops bit 0 of K + L - 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NKR_K_W:0] su_k_up_s0 = {1'b0, ing_pil_snap[NKR_SNAP_K_LSB+:NKR_K_W]} +
                                (su_l4_s0 ? 6'd3 : 6'd1);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NKR_PRB_W-1:0] su_nb_s0 = su_count_s0 >> su_log_p_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      su_valid_1 <= 1'b0;
      su_valid_2 <= 1'b0;
      su_valid_3 <= 1'b0;
      su_valid_4 <= 1'b0;
    end else begin
      su_valid_1 <= trk_open_s0;
      su_valid_2 <= su_valid_1;
      su_valid_3 <= su_valid_2;
      su_valid_4 <= su_valid_3;
    end
  end

  wire [NKR_PRB_W-1:0] su_base_1 = su_last_1 << su_log_p_1;
  wire [NKR_PRB_W-1:0] su_p_2 = {{(NKR_PRB_W - 1) {1'b0}}, 1'b1} << su_log_p_2;
  wire [NKR_PRB_W-1:0] su_prbs_2 = su_is_last_2 ? su_last_prbs_2 : su_p_2;
  wire [NKR_PRB_W+1:0] su_triple_2 = {2'b00, su_prbs_2} + {1'b0, su_prbs_2, 1'b0};
  wire [NKR_PRB_W+1:0] su_blocks_2 = su_l4_2 ? su_triple_2 : {su_triple_2[NKR_PRB_W:0], 1'b0};
  wire [8:0] su_divmod_3;

  nkr_che_divmod_rom u_blocks (
      .index({su_groups_3[2:0] - 3'd1, su_blocks_3}),
      .value(su_divmod_3)
  );

  always @(posedge clk) begin
    su_ctx_1 <= ring_new_ctx;
    su_bundle_1 <= ing_pil_bundle;
    su_last_1      <= (su_nb_s0 == {NKR_PRB_W{1'b0}}) ? {NKR_PRB_W{1'b0}} :
                      su_nb_s0 - {{(NKR_PRB_W - 1) {1'b0}}, 1'b1};
    su_count_1 <= su_count_s0;
    su_log_p_1 <= su_log_p_s0;
    su_l4_1 <= su_l4_s0;
    su_groups_1 <= su_l4_s0 ? su_k_up_s0[5:2] : su_k_up_s0[4:1];

    su_ctx_2 <= su_ctx_1;
    su_is_last_2 <= {1'b0, su_bundle_1} == su_last_1;
    su_last_prbs_2 <= su_count_1 - su_base_1;
    su_log_p_2 <= su_log_p_1;
    su_l4_2 <= su_l4_1;
    su_groups_2 <= su_groups_1;

    su_ctx_3 <= su_ctx_2;
    su_blocks_3 <= (su_blocks_2 > 11'd63) ? 6'd63 : su_blocks_2[5:0];
    su_l4_3 <= su_l4_2;
    su_groups_3 <= su_groups_2;

    su_ctx_4 <= su_ctx_3;
    su_quot_4 <= su_divmod_3[8:3];
    su_rem_4 <= su_divmod_3[2:0];
    su_l4_4 <= su_l4_3;
    su_groups_4 <= su_groups_3;
  end

  wire [GROUPS*RECIP_W-1:0] su_recip_4;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam [2:0] GROUP_ID = group;
      wire su_used_4 = {1'b0, GROUP_ID} < su_groups_4;
      // The remainder is below 8, so the test is constant for group 7
      /* verilator lint_off CMPCONST */
      wire [5:0] su_blocks_4 = su_quot_4 + {5'd0, GROUP_ID < su_rem_4};
      /* verilator lint_on CMPCONST */
      wire [6:0] su_index_4 = !su_used_4 ? 7'd0 :
                              su_l4_4 ? {su_blocks_4[4:0], 2'b00} : {su_blocks_4, 1'b0};

      nkr_che_recip_rom u_recip (
          .index(su_index_4),
          .value(su_recip_4[group*RECIP_W+:RECIP_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Finalizer
  // ==========================================================================
  // A closed, allocated and well-formed bundle is read out as 2 * NKR_QUADS
  // items of two antennas. Any other bundle sends a single token through
  // the same pipeline, so every che_done leaves in context order.
  reg fin_busy_q;
  reg [ITEM_W-1:0] fin_item_q;
  reg [CTX_W-1:0] fin_ctx_q;

  wire [CTX_W-1:0] fin_head = ring_fin_q[CTX_W-1:0];
  wire fin_ready = !fin_busy_q && ring_fin_q != ring_wr_q && ctx_closed_q[fin_head] &&
                   ctx_answered_q[fin_head];
  wire fin_good = !ctx_bad_q[fin_head] && !ctx_unset_q[fin_head] && ctx_alloc_ok_q[fin_head];
  wire fin_start = fin_ready && fin_good;
  wire fin_token = fin_ready && !fin_good;
  wire fin_end = fin_busy_q && fin_item_q == ITEM_LAST;
  wire [CTX_W-1:0] fin_ctx = fin_busy_q ? fin_ctx_q : fin_head;
  wire [NKR_QUAD_IDX_W-1:0] fin_quad = fin_item_q[ITEM_W-1:1];

  // Buffer release by the finalizer, after the last read or with the token
  wire [1:0] fin_give = (fin_end || (fin_token && !ctx_bad_q[fin_head])) ?
                        (ctx_buf_q[fin_ctx] ? 2'b10 : 2'b01) : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_busy_q <= 1'b0;
      fin_item_q <= {ITEM_W{1'b0}};
      fin_ctx_q  <= {CTX_W{1'b0}};
    end else begin
      if (fin_start) begin
        fin_busy_q <= 1'b1;
        fin_item_q <= {ITEM_W{1'b0}};
        fin_ctx_q  <= fin_head;
      end else if (fin_busy_q) begin
        fin_item_q <= fin_item_q + ITEM_ONE;
        if (fin_end) begin
          fin_busy_q <= 1'b0;
        end
      end
    end
  end

  assign fin_read_f0 = fin_busy_q;
  assign fin_buf_f0  = ctx_buf_q[fin_ctx_q];
  generate
    if (NKR_BEATS > 1) begin : g_beats
      assign fin_beat_f0 = fin_quad[NKR_QUAD_IDX_W-1:2];
    end else begin : g_one_beat
      assign fin_beat_f0 = 1'b0;
    end
  endgenerate

  assign fin_antquad_f0 = fin_quad[1:0];
  assign fin_half_f0    = fin_item_q[0];

  // Item tags, f1 and f2
  reg itm_valid_f1;
  reg itm_token_f1;
  reg [CTX_W-1:0] itm_ctx_f1;
  reg [NKR_QUAD_IDX_W-1:0] itm_quad_f1;
  reg itm_half_f1;
  reg itm_first_f1;
  reg itm_last_f1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itm_valid_f1 <= 1'b0;
      itm_token_f1 <= 1'b0;
      itm_valid_f2 <= 1'b0;
      itm_token_f2 <= 1'b0;
    end else begin
      itm_valid_f1 <= fin_busy_q;
      itm_token_f1 <= fin_token;
      itm_valid_f2 <= itm_valid_f1;
      itm_token_f2 <= itm_token_f1;
    end
  end

  always @(posedge clk) begin
    itm_ctx_f1   <= fin_ctx;
    itm_quad_f1  <= fin_quad;
    itm_half_f1  <= fin_item_q[0];
    itm_first_f1 <= fin_item_q == {ITEM_W{1'b0}};
    itm_last_f1  <= fin_end || fin_token;
    itm_ctx_f2   <= itm_ctx_f1;
    itm_quad_f2  <= itm_quad_f1;
    itm_half_f2  <= itm_half_f1;
    itm_first_f2 <= itm_first_f1;
    itm_last_f2  <= itm_last_f1;
    itm_scale_f2 <= ctx_snap_q[itm_ctx_f1][NKR_SNAP_F_LSB+:3];
    itm_slot_f2  <= ctx_slot_q[itm_ctx_f1];
  end

  // Reciprocal of every layer, zero at and above K
  wire [NKR_K_W-1:0] itm_k_f1 = ctx_snap_q[itm_ctx_f1][NKR_SNAP_K_LSB+:NKR_K_W];
  wire itm_l4_f1 = ctx_snap_q[itm_ctx_f1][NKR_SNAP_L_LSB+:3] == 3'd4;
  wire [GROUPS*RECIP_W-1:0] itm_groups_f1 = ctx_recip_q[itm_ctx_f1];

  genvar layer;
  generate
    for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_layer
      localparam [NKR_K_W-1:0] LAYER_ID = layer;
      localparam GROUP_L4 = layer / 4;
      localparam GROUP_L2 = layer / 2;
      wire [RECIP_W-1:0] itm_recip_f1 = itm_l4_f1 ? itm_groups_f1[GROUP_L4*RECIP_W+:RECIP_W] :
                                                    itm_groups_f1[GROUP_L2*RECIP_W+:RECIP_W];

      always @(posedge clk) begin
        itm_recip_f2[layer*RECIP_W+:RECIP_W] <= (LAYER_ID < itm_k_f1) ? itm_recip_f1 :
                                                                        {RECIP_W{1'b0}};
      end
    end
  endgenerate

  // ==========================================================================
  // Done stage
  // ==========================================================================
  // The context's energy is selected one cycle before the subtraction, and
  // the context is retired only when che_done leaves.
  reg dn_valid_q;
  reg [CTX_W-1:0] dn_ctx_q;
  reg [NKR_RESID_W-1:0] dn_zsum_q;
  reg [NKR_RESID_W-1:0] dn_sum_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_valid_q <= 1'b0;
      dn_ctx_q   <= {CTX_W{1'b0}};
      dn_zsum_q  <= {NKR_RESID_W{1'b0}};
      dn_sum_q   <= {NKR_RESID_W{1'b0}};
    end else begin
      dn_valid_q <= rsd_done_valid;
      if (rsd_done_valid) begin
        dn_ctx_q  <= rsd_done_ctx;
        dn_zsum_q <= ctx_zsum_q[rsd_done_ctx];
        dn_sum_q  <= rsd_done_sum;
      end
    end
  end

  // ==========================================================================
  // Context and buffer state
  // ==========================================================================
  integer ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_q      <= {PTR_W{1'b0}};
      ring_fin_q     <= {PTR_W{1'b0}};
      ring_rd_q      <= {PTR_W{1'b0}};
      buf_busy_q     <= 2'b00;
      ctx_buf_q      <= {CTX_N{1'b0}};
      ctx_closed_q   <= {CTX_N{1'b0}};
      ctx_bad_q      <= {CTX_N{1'b0}};
      ctx_answered_q <= {CTX_N{1'b0}};
      ctx_alloc_ok_q <= {CTX_N{1'b0}};
      ctx_est_sat_q  <= {CTX_N{1'b0}};
      ctx_unset_q    <= {CTX_N{1'b0}};
      for (ctx = 0; ctx < CTX_N; ctx = ctx + 1) begin
        ctx_gen_q[ctx]    <= {NKR_GEN_W{1'b0}};
        ctx_bundle_q[ctx] <= {NKR_BUNDLE_W{1'b0}};
        ctx_snap_q[ctx]   <= {NKR_SNAP_W{1'b0}};
        ctx_slot_q[ctx]   <= {NKR_WST_SLOT_W{1'b0}};
        ctx_nsc_q[ctx]    <= {NSC_W{1'b0}};
        ctx_zsum_q[ctx]   <= {NKR_RESID_W{1'b0}};
        ctx_recip_q[ctx]  <= {(GROUPS * RECIP_W) {1'b0}};
      end
    end else begin
      buf_busy_q <= (buf_busy_q & ~trk_give_s0 & ~fin_give) | trk_take_s0;

      if (trk_open_s0) begin
        ring_wr_q                    <= ring_wr_q + PTR_ONE;
        ctx_gen_q[ring_new_ctx]      <= ing_pil_tag[NKR_GEN_W-1:0];
        ctx_bundle_q[ring_new_ctx]   <= ing_pil_bundle;
        ctx_snap_q[ring_new_ctx]     <= ing_pil_snap;
        ctx_buf_q[ring_new_ctx]      <= trk_new_buf_s0;
        ctx_closed_q[ring_new_ctx]   <= 1'b0;
        ctx_bad_q[ring_new_ctx]      <= 1'b0;
        ctx_answered_q[ring_new_ctx] <= 1'b0;
        ctx_alloc_ok_q[ring_new_ctx] <= 1'b0;
        ctx_est_sat_q[ring_new_ctx]  <= 1'b0;
        ctx_unset_q[ring_new_ctx]    <= 1'b0;
        ctx_nsc_q[ring_new_ctx]      <= {NSC_W{1'b0}};
        ctx_zsum_q[ring_new_ctx]     <= {NKR_RESID_W{1'b0}};
      end

      // An RE whose pilot entry was never written spoils its bundle
      if (bt_acc_q[0] && pil_unset_s1) begin
        ctx_unset_q[bt_ctx_q[0]] <= 1'b1;
      end

      if (alc_wait_s3) begin
        ctx_answered_q[alc_ctx_s3] <= 1'b1;
        ctx_alloc_ok_q[alc_ctx_s3] <= alc_ok_s3;
        ctx_slot_q[alc_ctx_s3]     <= wst_alloc_slot;
      end

      if (su_valid_4) begin
        ctx_recip_q[su_ctx_4] <= su_recip_4;
      end

      if (cls_trunc_s7) begin
        ctx_closed_q[cls_trunc_ctx_s7] <= 1'b1;
        ctx_bad_q[cls_trunc_ctx_s7]    <= 1'b1;
      end
      if (cls_end_s7) begin
        ctx_closed_q[cls_end_ctx_s7] <= 1'b1;
        ctx_bad_q[cls_end_ctx_s7]    <= cls_end_bad_s7;
      end

      if (zs_end_s10) begin
        ctx_zsum_q[zs_ctx_s10] <= zs_sum_s10;
        ctx_nsc_q[zs_ctx_s10]  <= zs_count_s10;
      end

      if (est_sat_valid) begin
        ctx_est_sat_q[est_sat_ctx] <= 1'b1;
      end

      if (fin_end || fin_token) begin
        ring_fin_q <= ring_fin_q + PTR_ONE;
      end

      if (dn_valid_q) begin
        ring_rd_q <= ring_rd_q + PTR_ONE;
      end
    end
  end

  // ==========================================================================
  // Done, errors and counters
  // ==========================================================================
  wire [NKR_SNAP_W-1:0] dn_snap = ctx_snap_q[dn_ctx_q];
  wire dn_no_slot = !ctx_alloc_ok_q[dn_ctx_q];
  wire dn_unset = ctx_unset_q[dn_ctx_q];
  wire dn_good = !ctx_bad_q[dn_ctx_q] && !dn_unset && !dn_no_slot;
  wire [NSC_W-1:0] dn_nsc = ctx_nsc_q[dn_ctx_q];
  wire [NSC_W-1:0] dn_k = {{(NSC_W - NKR_K_W) {1'b0}}, dn_snap[NKR_SNAP_K_LSB+:NKR_K_W]};
  wire [NSC_W-1:0] dn_free = (dn_nsc > dn_k) ? dn_nsc - dn_k : {NSC_W{1'b0}};
  wire [NKR_DOF_W-1:0] dn_dof = {{(NKR_DOF_W - NSC_W) {1'b0}}, dn_free} << NKR_ANT_W;
  wire dn_est_sat = ctx_est_sat_q[dn_ctx_q];

  // R is sized for a four-chip tree, so the difference never wraps
  wire [NKR_RESID_W-1:0] dn_resid = dn_zsum_q - dn_sum_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      che_done_valid  <= 1'b0;
      che_done_slot   <= {NKR_WST_SLOT_W{1'b0}};
      che_done_gen    <= {NKR_GEN_W{1'b0}};
      che_done_bundle <= {NKR_BUNDLE_W{1'b0}};
      che_done_snap   <= {NKR_SNAP_W{1'b0}};
      che_done_resid  <= {NKR_RESID_W{1'b0}};
      che_done_dof    <= {NKR_DOF_W{1'b0}};
      che_done_flags  <= {NKR_BF_W{1'b0}};
      che_err         <= {NKR_ERR_W{1'b0}};
      che_cnt         <= {NKR_CNT_W{1'b0}};
    end else begin
      che_done_valid <= dn_valid_q;
      if (dn_valid_q) begin
        che_done_slot <= ctx_slot_q[dn_ctx_q];
        che_done_gen <= ctx_gen_q[dn_ctx_q];
        che_done_bundle <= ctx_bundle_q[dn_ctx_q];
        che_done_snap <= dn_snap;
        che_done_resid <= dn_good ? dn_resid : {NKR_RESID_W{1'b0}};
        che_done_dof <= dn_good ? dn_dof : {NKR_DOF_W{1'b0}};
        che_done_flags <= {NKR_BF_W{1'b0}};
        che_done_flags[NKR_BF_INVALID] <= !dn_good;
        che_done_flags[NKR_BF_NO_SLOT] <= dn_no_slot;
        che_done_flags[NKR_BF_EST_SAT] <= dn_est_sat;
      end
      che_err                      <= {NKR_ERR_W{1'b0}};
      che_err[NKR_ERR_FRAMING]     <= trk_drop_s0;
      che_err[NKR_ERR_NO_SLOT]     <= alc_wait_s3 && !alc_ok_s3;
      che_err[NKR_ERR_EST_SAT]     <= dn_valid_q && dn_est_sat;
      che_err[NKR_ERR_PILOT_UNSET] <= dn_valid_q && dn_unset;
      che_cnt                      <= {NKR_CNT_W{1'b0}};
      che_cnt[NKR_CNT_EST_SAT]     <= dn_valid_q && dn_est_sat;
    end
  end

endmodule
