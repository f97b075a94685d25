// ============================================================================
// nkr_wst.v  Weight store
// ============================================================================

module nkr_wst #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input [15:0] cfg_bundle_timeout,
    // che
    input che_alloc_valid,
    input [NKR_GEN_W-1:0] che_alloc_gen,
    input [NKR_BUNDLE_W-1:0] che_alloc_bundle,
    input [NKR_SNAP_W-1:0] che_alloc_snap,
    output wst_alloc_done,
    output wst_alloc_ok,
    output [NKR_WST_SLOT_W-1:0] wst_alloc_slot,
    input che_wr_valid,
    input [NKR_WST_SLOT_W-1:0] che_wr_slot,
    input [NKR_QUAD_IDX_W-1:0] che_wr_quad,
    input [NKR_QUAD_W-1:0] che_wr_data,
    input che_done_valid,
    input [NKR_WST_SLOT_W-1:0] che_done_slot,
    input [NKR_BF_W-1:0] che_done_flags,
    // gram
    input gram_rd_req,
    input [NKR_WST_SLOT_W-1:0] gram_rd_slot,
    input [NKR_QUAD_IDX_W-1:0] gram_rd_quad,
    output wst_gram_rd_gnt,
    output wst_gram_rd_valid,
    input gram_taken_valid,
    input [NKR_WST_SLOT_W-1:0] gram_taken_slot,
    // wgen
    input wgen_rd_req,
    input [NKR_WST_SLOT_W-1:0] wgen_rd_slot,
    input [NKR_QUAD_IDX_W-1:0] wgen_rd_quad,
    output wst_wgen_rd_gnt,
    output wst_wgen_rd_valid,
    input wgen_wr_req,
    input [NKR_WST_SLOT_W-1:0] wgen_wr_slot,
    input [NKR_QUAD_IDX_W-1:0] wgen_wr_quad,
    input [NKR_QUAD_W-1:0] wgen_wr_data,
    output wst_wgen_wr_gnt,
    input wgen_find_valid,
    input [NKR_GEN_W-1:0] wgen_find_gen,
    input [NKR_BUNDLE_W-1:0] wgen_find_bundle,
    output wst_find_done,
    output wst_find_ok,
    output [NKR_WST_SLOT_W-1:0] wst_find_slot,
    input wgen_meta_valid,
    input [NKR_WST_SLOT_W-1:0] wgen_meta_slot,
    input [NKR_META_W-1:0] wgen_meta_data,
    input wgen_meta_state_valid,
    // Load ports
    input ld0_req,
    input [NKR_GEN_W-1:0] ld0_gen,
    input [NKR_BUNDLE_W-1:0] ld0_bundle,
    output wst_ld0_done,
    output [NKR_LD_W-1:0] wst_ld0_status,
    output [NKR_WST_SLOT_W-1:0] wst_ld0_slot,
    output [NKR_META_W-1:0] wst_ld0_meta,
    input ld0_retire,
    input ld0_rd_req,
    input [NKR_WST_SLOT_W-1:0] ld0_rd_slot,
    input [NKR_QUAD_IDX_W-1:0] ld0_rd_quad,
    output wst_ld0_rd_gnt,
    output wst_ld0_rd_valid,
    input ld1_req,
    input [NKR_GEN_W-1:0] ld1_gen,
    input [NKR_BUNDLE_W-1:0] ld1_bundle,
    output wst_ld1_done,
    output [NKR_LD_W-1:0] wst_ld1_status,
    output [NKR_WST_SLOT_W-1:0] wst_ld1_slot,
    output [NKR_META_W-1:0] wst_ld1_meta,
    input ld1_retire,
    input ld1_rd_req,
    input [NKR_WST_SLOT_W-1:0] ld1_rd_slot,
    input [NKR_QUAD_IDX_W-1:0] ld1_rd_quad,
    output wst_ld1_rd_gnt,
    output wst_ld1_rd_valid,
    // Downlink pins
    input dl_pin_bind_valid,
    input dl_pin_bind_ctx,
    input [NKR_GEN_W-1:0] dl_pin_bind_gen,
    output wst_pin_bind_done,
    output wst_pin_bind_ok,
    output [NKR_SNAP_W-1:0] wst_pin_bind_snap,
    input dl_pin_unpin_valid,
    input dl_pin_unpin_ctx,
    input [NKR_BUNDLE_W-1:0] dl_pin_unpin_bundle,
    input dl_pin_release_valid,
    input dl_pin_release_ctx,
    // Uplink holds
    input ing_hold_add,
    input [NKR_GEN_W-1:0] ing_hold_gen,
    input mac_hold_sub,
    input [NKR_GEN_W-1:0] mac_hold_gen,
    // Read data of every client, errors and counters
    output [NKR_QUAD_W-1:0] wst_rd_data,
    output [NKR_ERR_W-1:0] wst_err,
    output [NKR_CNT_W-1:0] wst_cnt
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam WST_ADDR_W = NKR_WST_SLOT_W + NKR_QUAD_IDX_W;
  localparam WST_DEPTH = NKR_WST_SLOTS * NKR_QUADS;

  // ==========================================================================
  // Control
  // ==========================================================================
  wire                      wst_meta_wr_en;
  wire [NKR_WST_SLOT_W-1:0] wst_meta_wr_slot;
  wire                      wst_ld0_meta_rd_en;
  wire [NKR_WST_SLOT_W-1:0] wst_ld0_meta_rd_slot;
  wire                      wst_ld1_meta_rd_en;
  wire [NKR_WST_SLOT_W-1:0] wst_ld1_meta_rd_slot;

  nkr_wst_ctl #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_ctl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_bundle_timeout   (cfg_bundle_timeout),
      .che_alloc_valid      (che_alloc_valid),
      .che_alloc_gen        (che_alloc_gen),
      .che_alloc_bundle     (che_alloc_bundle),
      .che_alloc_snap       (che_alloc_snap),
      .wst_alloc_done       (wst_alloc_done),
      .wst_alloc_ok         (wst_alloc_ok),
      .wst_alloc_slot       (wst_alloc_slot),
      .che_done_valid       (che_done_valid),
      .che_done_slot        (che_done_slot),
      .che_done_flags       (che_done_flags),
      .gram_taken_valid     (gram_taken_valid),
      .gram_taken_slot      (gram_taken_slot),
      .wgen_find_valid      (wgen_find_valid),
      .wgen_find_gen        (wgen_find_gen),
      .wgen_find_bundle     (wgen_find_bundle),
      .wst_find_done        (wst_find_done),
      .wst_find_ok          (wst_find_ok),
      .wst_find_slot        (wst_find_slot),
      .wgen_meta_valid      (wgen_meta_valid),
      .wgen_meta_slot       (wgen_meta_slot),
      .wgen_meta_state_valid(wgen_meta_state_valid),
      .meta_wr_en           (wst_meta_wr_en),
      .meta_wr_slot         (wst_meta_wr_slot),
      .ld0_req              (ld0_req),
      .ld0_gen              (ld0_gen),
      .ld0_bundle           (ld0_bundle),
      .ld0_retire           (ld0_retire),
      .ld0_meta_rd_en       (wst_ld0_meta_rd_en),
      .ld0_meta_rd_slot     (wst_ld0_meta_rd_slot),
      .wst_ld0_done         (wst_ld0_done),
      .wst_ld0_status       (wst_ld0_status),
      .wst_ld0_slot         (wst_ld0_slot),
      .ld1_req              (ld1_req),
      .ld1_gen              (ld1_gen),
      .ld1_bundle           (ld1_bundle),
      .ld1_retire           (ld1_retire),
      .ld1_meta_rd_en       (wst_ld1_meta_rd_en),
      .ld1_meta_rd_slot     (wst_ld1_meta_rd_slot),
      .wst_ld1_done         (wst_ld1_done),
      .wst_ld1_status       (wst_ld1_status),
      .wst_ld1_slot         (wst_ld1_slot),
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
      .mac_hold_gen         (mac_hold_gen),
      .wst_err              (wst_err),
      .wst_cnt              (wst_cnt)
  );

  // ==========================================================================
  // Metadata
  // ==========================================================================
  // Two copies, one read port for each load port. The write lands in the
  // same edge that makes the slot valid, so a load that sees the slot valid
  // reads the new metadata.
  reg [NKR_META_W-1:0] wst_meta_data_s1;

  always @(posedge clk) begin
    if (wgen_meta_valid) begin
      wst_meta_data_s1 <= wgen_meta_data;
    end
  end

  nkr_ram_1r1w #(
      .WIDTH (NKR_META_W),
      .DEPTH (NKR_WST_SLOTS),
      .ADDR_W(NKR_WST_SLOT_W)
  ) u_meta0 (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wst_meta_wr_en),
      .wr_addr(wst_meta_wr_slot),
      .wr_data(wst_meta_data_s1),
      .rd_en  (wst_ld0_meta_rd_en),
      .rd_addr(wst_ld0_meta_rd_slot),
      .rd_data(wst_ld0_meta)
  );

  nkr_ram_1r1w #(
      .WIDTH (NKR_META_W),
      .DEPTH (NKR_WST_SLOTS),
      .ADDR_W(NKR_WST_SLOT_W)
  ) u_meta1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wst_meta_wr_en),
      .wr_addr(wst_meta_wr_slot),
      .wr_data(wst_meta_data_s1),
      .rd_en  (wst_ld1_meta_rd_en),
      .rd_addr(wst_ld1_meta_rd_slot),
      .rd_data(wst_ld1_meta)
  );

  // ==========================================================================
  // Slot data
  // ==========================================================================
  wire                  wst_ram_en;
  wire                  wst_ram_we;
  wire [WST_ADDR_W-1:0] wst_ram_addr;
  wire [NKR_QUAD_W-1:0] wst_ram_wdata;

  nkr_wst_arb #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .che_wr_valid     (che_wr_valid),
      .che_wr_slot      (che_wr_slot),
      .che_wr_quad      (che_wr_quad),
      .che_wr_data      (che_wr_data),
      .ld0_rd_req       (ld0_rd_req),
      .ld0_rd_slot      (ld0_rd_slot),
      .ld0_rd_quad      (ld0_rd_quad),
      .wst_ld0_rd_gnt   (wst_ld0_rd_gnt),
      .wst_ld0_rd_valid (wst_ld0_rd_valid),
      .ld1_rd_req       (ld1_rd_req),
      .ld1_rd_slot      (ld1_rd_slot),
      .ld1_rd_quad      (ld1_rd_quad),
      .wst_ld1_rd_gnt   (wst_ld1_rd_gnt),
      .wst_ld1_rd_valid (wst_ld1_rd_valid),
      .wgen_wr_req      (wgen_wr_req),
      .wgen_wr_slot     (wgen_wr_slot),
      .wgen_wr_quad     (wgen_wr_quad),
      .wgen_wr_data     (wgen_wr_data),
      .wst_wgen_wr_gnt  (wst_wgen_wr_gnt),
      .wgen_rd_req      (wgen_rd_req),
      .wgen_rd_slot     (wgen_rd_slot),
      .wgen_rd_quad     (wgen_rd_quad),
      .wst_wgen_rd_gnt  (wst_wgen_rd_gnt),
      .wst_wgen_rd_valid(wst_wgen_rd_valid),
      .gram_rd_req      (gram_rd_req),
      .gram_rd_slot     (gram_rd_slot),
      .gram_rd_quad     (gram_rd_quad),
      .wst_gram_rd_gnt  (wst_gram_rd_gnt),
      .wst_gram_rd_valid(wst_gram_rd_valid),
      .ram_en           (wst_ram_en),
      .ram_we           (wst_ram_we),
      .ram_addr         (wst_ram_addr),
      .ram_wdata        (wst_ram_wdata)
  );

  nkr_ram_sp #(
      .WIDTH (NKR_QUAD_W),
      .DEPTH (WST_DEPTH),
      .ADDR_W(WST_ADDR_W)
  ) u_data (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (wst_ram_en),
      .we   (wst_ram_we),
      .addr (wst_ram_addr),
      .wdata(wst_ram_wdata),
      .rdata(wst_rd_data)
  );

endmodule
