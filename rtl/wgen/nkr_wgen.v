// ============================================================================
// nkr_wgen.v  Weight generation and uplink weight loads
// ============================================================================

module nkr_wgen #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input inv_wgen_valid,
    output wgen_inv_ready,
    input [NKR_TREE_W-1:0] inv_wgen_data,
    input inv_wgen_last,
    output wgen_find_valid,
    output [NKR_GEN_W-1:0] wgen_find_gen,
    output [NKR_BUNDLE_W-1:0] wgen_find_bundle,
    input wst_find_done,
    input wst_find_ok,
    input [NKR_WST_SLOT_W-1:0] wst_find_slot,
    output wgen_rd_req,
    output [NKR_WST_SLOT_W-1:0] wgen_rd_slot,
    output [NKR_QUAD_IDX_W-1:0] wgen_rd_quad,
    input wst_wgen_rd_gnt,
    input wst_wgen_rd_valid,
    input [NKR_QUAD_W-1:0] wst_rd_data,
    output wgen_wr_req,
    output [NKR_WST_SLOT_W-1:0] wgen_wr_slot,
    output [NKR_QUAD_IDX_W-1:0] wgen_wr_quad,
    output [NKR_QUAD_W-1:0] wgen_wr_data,
    input wst_wgen_wr_gnt,
    output wgen_meta_valid,
    output [NKR_WST_SLOT_W-1:0] wgen_meta_slot,
    output [NKR_META_W-1:0] wgen_meta_data,
    output wgen_meta_state_valid,
    output ld0_req,
    output [NKR_GEN_W-1:0] ld0_gen,
    output [NKR_BUNDLE_W-1:0] ld0_bundle,
    input wst_ld0_done,
    input [NKR_LD_W-1:0] wst_ld0_status,
    input [NKR_WST_SLOT_W-1:0] wst_ld0_slot,
    input [NKR_META_W-1:0] wst_ld0_meta,
    output ld0_rd_req,
    output [NKR_WST_SLOT_W-1:0] ld0_rd_slot,
    output [NKR_QUAD_IDX_W-1:0] ld0_rd_quad,
    input wst_ld0_rd_gnt,
    input wst_ld0_rd_valid,
    output ld0_retire,
    output [NKR_WST_SLOT_W-1:0] ld0_retire_slot,
    input mac_wgen_ld_valid,
    output wgen_mac_ld_ready,
    input [NKR_GEN_W-1:0] mac_wgen_ld_gen,
    input [NKR_BUNDLE_W-1:0] mac_wgen_ld_bundle,
    input mac_wgen_ld_set,
    input mac_wgen_dl_valid,
    output wgen_mac_dl_ready,
    input [NKR_GEN_W-1:0] mac_wgen_dl_gen,
    input [NKR_BUNDLE_W-1:0] mac_wgen_dl_bundle,
    input mac_wgen_dl_set,
    output ld1_req,
    output [NKR_GEN_W-1:0] ld1_gen,
    output [NKR_BUNDLE_W-1:0] ld1_bundle,
    input wst_ld1_done,
    input [NKR_LD_W-1:0] wst_ld1_status,
    input [NKR_WST_SLOT_W-1:0] wst_ld1_slot,
    input [NKR_META_W-1:0] wst_ld1_meta,
    output ld1_rd_req,
    output [NKR_WST_SLOT_W-1:0] ld1_rd_slot,
    output [NKR_QUAD_IDX_W-1:0] ld1_rd_quad,
    input wst_ld1_rd_gnt,
    input wst_ld1_rd_valid,
    output ld1_retire,
    output wgen_mac_dl_done,
    output wgen_mac_dl_set,
    output [NKR_LD_W-1:0] wgen_mac_dl_status,
    output reg [NKR_META_W-1:0] wgen_dl_meta,
    output wgen_mac_quad_valid,
    output wgen_mac_quad_set,
    output [NKR_QUAD_IDX_W-1:0] wgen_mac_quad_idx,
    output [NKR_QUAD_W-1:0] wgen_mac_quad_data,
    output wgen_mac_meta_valid,
    output wgen_mac_meta_set,
    output [NKR_META_W-1:0] wgen_mac_meta_data,
    output wgen_mac_ld_done,
    output wgen_mac_ld_set,
    output [NKR_LD_W-1:0] wgen_mac_ld_status,
    output wgen_mac_mu_valid,
    output [ROW_IDX_W-1:0] wgen_mac_mu_row,
    output [MU_W-1:0] wgen_mac_mu_data,
    output [NKR_IR_GSH_W-1:0] wgen_mac_mu_gsh,
    output wgen_mac_row_valid,
    input mac_wgen_row_ready,
    output [LANE_ROW_W-1:0] wgen_mac_row_data,
    input mac_wgen_col_valid,
    input [NKR_ROW_W-1:0] mac_wgen_col_data,
    input [NKR_LAYERS-1:0] mac_wgen_col_sat,
    output [NKR_ERR_W-1:0] wgen_err,
    output [NKR_CNT_W-1:0] wgen_cnt
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam CTXS = 2;
  localparam ROW_IDX_W = (NKR_LAYERS > 1) ? $clog2(NKR_LAYERS) : 1;
  localparam ROW_CNT_W = $clog2(NKR_LAYERS + 1);
  localparam FIELDS_W = NKR_LAYERS * NKR_IB_FIELD_W;
  localparam MU_W = NKR_LANES * NKR_MU_CW;
  localparam LANE_ROW_W = NKR_LANES * NKR_WORD_W;

  // --------------------------------------------------------------------------
  // Inverse intake and bundle contexts
  // --------------------------------------------------------------------------
  wire [               CTXS-1:0] wgen_ctx_busy;
  wire [               CTXS-1:0] wgen_ctx_found;
  wire [               CTXS-1:0] wgen_ctx_skip;
  wire [               CTXS-1:0] wgen_ctx_invalid;
  wire [               CTXS-1:0] wgen_ctx_ok;
  wire [CTXS*NKR_WST_SLOT_W-1:0] wgen_ctx_slot;
  wire [      CTXS*FIELDS_W-1:0] wgen_ctx_fields;
  wire [    CTXS*NKR_UF16_W-1:0] wgen_ctx_noise;
  wire [      CTXS*NKR_BF_W-1:0] wgen_ctx_flags;
  wire [     CTXS*ROW_CNT_W-1:0] wgen_ctx_rows;
  wire                           wgen_alloc_valid;
  wire                           wgen_alloc_ctx;
  wire                           wgen_free_valid;
  wire                           wgen_free_ctx;
  wire                           wgen_stg_rd_en;
  wire                           wgen_stg_rd_ctx;
  wire [          ROW_IDX_W-1:0] wgen_stg_rd_row;
  wire [               MU_W-1:0] wgen_stg_rd_data;

  nkr_wgen_in #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_in (
      .clk             (clk),
      .rst_n           (rst_n),
      .inv_wgen_valid  (inv_wgen_valid),
      .wgen_inv_ready  (wgen_inv_ready),
      .inv_wgen_data   (inv_wgen_data),
      .inv_wgen_last   (inv_wgen_last),
      .wgen_find_valid (wgen_find_valid),
      .wgen_find_gen   (wgen_find_gen),
      .wgen_find_bundle(wgen_find_bundle),
      .wst_find_done   (wst_find_done),
      .wst_find_ok     (wst_find_ok),
      .wst_find_slot   (wst_find_slot),
      .wgen_ctx_busy   (wgen_ctx_busy),
      .wgen_ctx_found  (wgen_ctx_found),
      .wgen_ctx_skip   (wgen_ctx_skip),
      .wgen_ctx_invalid(wgen_ctx_invalid),
      .wgen_ctx_ok     (wgen_ctx_ok),
      .wgen_ctx_slot   (wgen_ctx_slot),
      .wgen_ctx_fields (wgen_ctx_fields),
      .wgen_ctx_noise  (wgen_ctx_noise),
      .wgen_ctx_flags  (wgen_ctx_flags),
      .wgen_ctx_rows   (wgen_ctx_rows),
      .wgen_alloc_valid(wgen_alloc_valid),
      .wgen_alloc_ctx  (wgen_alloc_ctx),
      .wgen_free_valid (wgen_free_valid),
      .wgen_free_ctx   (wgen_free_ctx),
      .wgen_stg_rd_en  (wgen_stg_rd_en),
      .wgen_stg_rd_ctx (wgen_stg_rd_ctx),
      .wgen_stg_rd_row (wgen_stg_rd_row),
      .wgen_stg_rd_data(wgen_stg_rd_data)
  );

  // --------------------------------------------------------------------------
  // Estimate reads, mu load and rows into the array
  // --------------------------------------------------------------------------
  wire wgen_wb_quad_done;

  nkr_wgen_row #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_row (
      .clk               (clk),
      .rst_n             (rst_n),
      .wgen_alloc_valid  (wgen_alloc_valid),
      .wgen_alloc_ctx    (wgen_alloc_ctx),
      .wgen_ctx_busy     (wgen_ctx_busy),
      .wgen_ctx_found    (wgen_ctx_found),
      .wgen_ctx_skip     (wgen_ctx_skip),
      .wgen_ctx_slot     (wgen_ctx_slot),
      .wgen_ctx_fields   (wgen_ctx_fields),
      .wgen_ctx_rows     (wgen_ctx_rows),
      .wgen_stg_rd_en    (wgen_stg_rd_en),
      .wgen_stg_rd_ctx   (wgen_stg_rd_ctx),
      .wgen_stg_rd_row   (wgen_stg_rd_row),
      .wgen_stg_rd_data  (wgen_stg_rd_data),
      .wgen_rd_req       (wgen_rd_req),
      .wgen_rd_slot      (wgen_rd_slot),
      .wgen_rd_quad      (wgen_rd_quad),
      .wst_wgen_rd_gnt   (wst_wgen_rd_gnt),
      .wst_wgen_rd_valid (wst_wgen_rd_valid),
      .wst_rd_data       (wst_rd_data),
      .wgen_mac_mu_valid (wgen_mac_mu_valid),
      .wgen_mac_mu_row   (wgen_mac_mu_row),
      .wgen_mac_mu_data  (wgen_mac_mu_data),
      .wgen_mac_mu_gsh   (wgen_mac_mu_gsh),
      .wgen_mac_row_valid(wgen_mac_row_valid),
      .mac_wgen_row_ready(mac_wgen_row_ready),
      .wgen_mac_row_data (wgen_mac_row_data),
      .wgen_wb_quad_done (wgen_wb_quad_done)
  );

  // --------------------------------------------------------------------------
  // Write-back and metadata
  // --------------------------------------------------------------------------
  wire wgen_sat_event;

  nkr_wgen_wb #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_wb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wgen_alloc_valid     (wgen_alloc_valid),
      .wgen_alloc_ctx       (wgen_alloc_ctx),
      .wgen_ctx_busy        (wgen_ctx_busy),
      .wgen_ctx_found       (wgen_ctx_found),
      .wgen_ctx_skip        (wgen_ctx_skip),
      .wgen_ctx_invalid     (wgen_ctx_invalid),
      .wgen_ctx_ok          (wgen_ctx_ok),
      .wgen_ctx_slot        (wgen_ctx_slot),
      .wgen_ctx_fields      (wgen_ctx_fields),
      .wgen_ctx_noise       (wgen_ctx_noise),
      .wgen_ctx_flags       (wgen_ctx_flags),
      .mac_wgen_col_valid   (mac_wgen_col_valid),
      .mac_wgen_col_data    (mac_wgen_col_data),
      .mac_wgen_col_sat     (mac_wgen_col_sat),
      .wgen_wr_req          (wgen_wr_req),
      .wgen_wr_slot         (wgen_wr_slot),
      .wgen_wr_quad         (wgen_wr_quad),
      .wgen_wr_data         (wgen_wr_data),
      .wst_wgen_wr_gnt      (wst_wgen_wr_gnt),
      .wgen_wb_quad_done    (wgen_wb_quad_done),
      .wgen_meta_valid      (wgen_meta_valid),
      .wgen_meta_slot       (wgen_meta_slot),
      .wgen_meta_data       (wgen_meta_data),
      .wgen_meta_state_valid(wgen_meta_state_valid),
      .wgen_free_valid      (wgen_free_valid),
      .wgen_free_ctx        (wgen_free_ctx),
      .wgen_sat_event       (wgen_sat_event)
  );

  // --------------------------------------------------------------------------
  // Uplink weight loader
  // --------------------------------------------------------------------------
  wire                      wgen_ld_mismatch;
  wire                      wgen_ul_quad_valid;
  wire                      wgen_ul_quad_set;
  wire [NKR_QUAD_IDX_W-1:0] wgen_ul_quad_idx;
  wire [    NKR_QUAD_W-1:0] wgen_ul_quad_data;
  wire                      wgen_ul_meta_valid;
  wire                      wgen_ul_meta_set;
  wire [    NKR_META_W-1:0] wgen_ul_meta_data;

  nkr_wgen_ld #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_ld (
      .clk                (clk),
      .rst_n              (rst_n),
      .mac_wgen_ld_valid  (mac_wgen_ld_valid),
      .wgen_mac_ld_ready  (wgen_mac_ld_ready),
      .mac_wgen_ld_gen    (mac_wgen_ld_gen),
      .mac_wgen_ld_bundle (mac_wgen_ld_bundle),
      .mac_wgen_ld_set    (mac_wgen_ld_set),
      .ld0_req            (ld0_req),
      .ld0_gen            (ld0_gen),
      .ld0_bundle         (ld0_bundle),
      .wst_ld0_done       (wst_ld0_done),
      .wst_ld0_status     (wst_ld0_status),
      .wst_ld0_slot       (wst_ld0_slot),
      .wst_ld0_meta       (wst_ld0_meta),
      .ld0_rd_req         (ld0_rd_req),
      .ld0_rd_slot        (ld0_rd_slot),
      .ld0_rd_quad        (ld0_rd_quad),
      .wst_ld0_rd_gnt     (wst_ld0_rd_gnt),
      .wst_ld0_rd_valid   (wst_ld0_rd_valid),
      .wst_rd_data        (wst_rd_data),
      .ld0_retire         (ld0_retire),
      .ld0_retire_slot    (ld0_retire_slot),
      .wgen_mac_quad_valid(wgen_ul_quad_valid),
      .wgen_mac_quad_set  (wgen_ul_quad_set),
      .wgen_mac_quad_idx  (wgen_ul_quad_idx),
      .wgen_mac_quad_data (wgen_ul_quad_data),
      .wgen_mac_meta_valid(wgen_ul_meta_valid),
      .wgen_mac_meta_set  (wgen_ul_meta_set),
      .wgen_mac_meta_data (wgen_ul_meta_data),
      .wgen_mac_ld_done   (wgen_mac_ld_done),
      .wgen_mac_ld_set    (wgen_mac_ld_set),
      .wgen_mac_ld_status (wgen_mac_ld_status),
      .wgen_ld_mismatch   (wgen_ld_mismatch)
  );

  // --------------------------------------------------------------------------
  // Downlink weight loader
  // --------------------------------------------------------------------------
  wire                      wgen_dl_mismatch;
  wire                      wgen_dl_quad_valid;
  wire                      wgen_dl_quad_set;
  wire [NKR_QUAD_IDX_W-1:0] wgen_dl_quad_idx;
  wire [    NKR_QUAD_W-1:0] wgen_dl_quad_data;
  wire                      wgen_dl_meta_valid;
  wire [    NKR_META_W-1:0] wgen_dl_meta_data;

  // The metadata of a downlink load goes to dl, not into the set
  wire                      wgen_dl_meta_set;
  wire [NKR_WST_SLOT_W-1:0] wgen_dl_retire_slot;

  nkr_wgen_ld #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS),
      .WAIT_RETRY  (0)
  ) u_dl_ld (
      .clk                (clk),
      .rst_n              (rst_n),
      .mac_wgen_ld_valid  (mac_wgen_dl_valid),
      .wgen_mac_ld_ready  (wgen_mac_dl_ready),
      .mac_wgen_ld_gen    (mac_wgen_dl_gen),
      .mac_wgen_ld_bundle (mac_wgen_dl_bundle),
      .mac_wgen_ld_set    (mac_wgen_dl_set),
      .ld0_req            (ld1_req),
      .ld0_gen            (ld1_gen),
      .ld0_bundle         (ld1_bundle),
      .wst_ld0_done       (wst_ld1_done),
      .wst_ld0_status     (wst_ld1_status),
      .wst_ld0_slot       (wst_ld1_slot),
      .wst_ld0_meta       (wst_ld1_meta),
      .ld0_rd_req         (ld1_rd_req),
      .ld0_rd_slot        (ld1_rd_slot),
      .ld0_rd_quad        (ld1_rd_quad),
      .wst_ld0_rd_gnt     (wst_ld1_rd_gnt),
      .wst_ld0_rd_valid   (wst_ld1_rd_valid),
      .wst_rd_data        (wst_rd_data),
      .ld0_retire         (ld1_retire),
      .ld0_retire_slot    (wgen_dl_retire_slot),
      .wgen_mac_quad_valid(wgen_dl_quad_valid),
      .wgen_mac_quad_set  (wgen_dl_quad_set),
      .wgen_mac_quad_idx  (wgen_dl_quad_idx),
      .wgen_mac_quad_data (wgen_dl_quad_data),
      .wgen_mac_meta_valid(wgen_dl_meta_valid),
      .wgen_mac_meta_set  (wgen_dl_meta_set),
      .wgen_mac_meta_data (wgen_dl_meta_data),
      .wgen_mac_ld_done   (wgen_mac_dl_done),
      .wgen_mac_ld_set    (wgen_mac_dl_set),
      .wgen_mac_ld_status (wgen_mac_dl_status),
      .wgen_ld_mismatch   (wgen_dl_mismatch)
  );

  always @(posedge clk) begin
    if (wgen_dl_meta_valid) begin
      wgen_dl_meta <= wgen_dl_meta_data;
    end
  end

  wire [  NKR_WST_SLOT_W:0] unused_dl_ld = {wgen_dl_meta_set, wgen_dl_retire_slot};

  // --------------------------------------------------------------------------
  // Weight and metadata registers towards the array
  // --------------------------------------------------------------------------
  // Quads of both loaders share one write port, because the store returns
  // at most one read a cycle. The store's read data and metadata are
  // registered here, so no store output reaches the array in the same cycle.
  // The loaders' done still leaves at the old time, when the last quad is
  // written, which is early enough because the array reads a set one cycle
  // after an issue.
  reg                       wgen_quad_valid_q;
  reg                       wgen_quad_set_q;
  reg  [NKR_QUAD_IDX_W-1:0] wgen_quad_idx_q;
  reg  [    NKR_QUAD_W-1:0] wgen_quad_data_q;
  reg                       wgen_meta_valid_q;
  reg                       wgen_meta_set_q;
  reg  [    NKR_META_W-1:0] wgen_meta_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgen_quad_valid_q <= 1'b0;
      wgen_meta_valid_q <= 1'b0;
    end else begin
      wgen_quad_valid_q <= wgen_ul_quad_valid || wgen_dl_quad_valid;
      wgen_meta_valid_q <= wgen_ul_meta_valid;
    end
  end

  always @(posedge clk) begin
    if (wgen_ul_quad_valid || wgen_dl_quad_valid) begin
      wgen_quad_set_q  <= wgen_dl_quad_valid ? wgen_dl_quad_set : wgen_ul_quad_set;
      wgen_quad_idx_q  <= wgen_dl_quad_valid ? wgen_dl_quad_idx : wgen_ul_quad_idx;
      wgen_quad_data_q <= wgen_dl_quad_valid ? wgen_dl_quad_data : wgen_ul_quad_data;
    end
    if (wgen_ul_meta_valid) begin
      wgen_meta_set_q  <= wgen_ul_meta_set;
      wgen_meta_data_q <= wgen_ul_meta_data;
    end
  end

  assign wgen_mac_quad_valid = wgen_quad_valid_q;
  assign wgen_mac_quad_set   = wgen_quad_set_q;
  assign wgen_mac_quad_idx   = wgen_quad_idx_q;
  assign wgen_mac_quad_data  = wgen_quad_data_q;
  assign wgen_mac_meta_valid = wgen_meta_valid_q;
  assign wgen_mac_meta_set   = wgen_meta_set_q;
  assign wgen_mac_meta_data  = wgen_meta_data_q;

  // --------------------------------------------------------------------------
  // Errors and events
  // --------------------------------------------------------------------------
  reg [NKR_ERR_W-1:0] wgen_err_d;
  reg [NKR_CNT_W-1:0] wgen_cnt_d;

  always @(*) begin
    wgen_err_d                     = {NKR_ERR_W{1'b0}};
    wgen_err_d[NKR_ERR_WEIGHT_SAT] = wgen_sat_event;
    wgen_err_d[NKR_ERR_GEN_MISM]   = wgen_ld_mismatch || wgen_dl_mismatch;
    wgen_cnt_d                     = {NKR_CNT_W{1'b0}};
    wgen_cnt_d[NKR_CNT_WEIGHT_SAT] = wgen_sat_event;
  end

  assign wgen_err = wgen_err_d;
  assign wgen_cnt = wgen_cnt_d;

endmodule
