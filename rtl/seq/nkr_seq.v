// ============================================================================
// nkr_seq.v  Registers, tables, counters and APB bridge
// ============================================================================

module nkr_seq #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    // APB3, pclk domain
    input pclk,
    input presetn,
    input psel,
    input penable,
    input pwrite,
    input [15:0] paddr,
    input [31:0] pwdata,
    output [31:0] prdata,
    output pready,
    output pslverr,
    // Interrupt, level, clk domain
    output irq,
    // Active configuration
    output [NKR_SNAP_W-1:0] cfg_snap,
    output [3:0] cfg_gain_ref,
    output [15:0] cfg_noise_floor,
    output [15:0] cfg_zf_thresh,
    output [15:0] cfg_mmse_thresh,
    output [15:0] cfg_bundle_timeout,
    output [15:0] cfg_child_timeout,
    output [15:0] cfg_merge_timeout,
    output cfg_root,
    output cfg_parent_en,
    output [1:0] cfg_child_en,
    output cfg_ul_en,
    output cfg_dl_en,
    // Slot boundary and schedule table
    input ing_slot_start,
    input [NKR_SFN_W-1:0] ing_slot_sfn,
    input [NKR_SLOT_W-1:0] ing_slot_slot,
    output [NKR_SLOTS*NKR_SYMBOLS*NKR_CLASS_W-1:0] seq_sched_table,
    // Events and status
    input [NKR_ERR_W-1:0] top_err,
    input [NKR_CNT_W-1:0] top_cnt,
    input [NKR_ANTENNAS-1:0] ing_sat_inc,
    input [NKR_ANTENNAS-1:0] dl_sat_inc,
    input ing_pwr_valid,
    input [18:0] ing_pwr_tag,
    input [47:0] ing_pwr_sum,
    input [31:0] ing_pwr_count,
    input [3:0] lnk_link_up,
    input [2:0] lnk_stale_epoch,
    // Pilot table in che
    output seq_pil_req,
    output seq_pil_we,
    output [11:0] seq_pil_addr,
    output [31:0] seq_pil_wdata,
    input che_pil_ack,
    input [31:0] che_pil_rdata,
    // Calibration table in dl
    output seq_cal_req,
    output seq_cal_we,
    output [NKR_ANT_W-1:0] seq_cal_addr,
    output [31:0] seq_cal_wdata,
    input dl_cal_ack,
    input dl_cal_err,
    input [31:0] dl_cal_rdata
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Bridge
  // --------------------------------------------------------------------------
  wire        seq_req_p;
  wire        seq_req_write_p;
  wire [15:0] seq_req_addr_p;
  wire [31:0] seq_req_wdata_p;
  wire        seq_halt_p;
  wire        seq_live_c;
  wire        seq_up_c;
  wire        seq_ack_c;
  wire        seq_busy_c;
  wire [31:0] seq_resp_rdata_c;
  wire        seq_resp_err_c;

  nkr_seq_apb #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_apb (
      .pclk            (pclk),
      .presetn         (presetn),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .seq_req_p       (seq_req_p),
      .seq_req_write_p (seq_req_write_p),
      .seq_req_addr_p  (seq_req_addr_p),
      .seq_req_wdata_p (seq_req_wdata_p),
      .seq_halt_p      (seq_halt_p),
      .seq_live_c      (seq_live_c),
      .seq_up_c        (seq_up_c),
      .seq_ack_c       (seq_ack_c),
      .seq_busy_c      (seq_busy_c),
      .seq_resp_rdata_c(seq_resp_rdata_c),
      .seq_resp_err_c  (seq_resp_err_c)
  );

  wire        seq_bus_rd;
  wire        seq_bus_wr;
  wire [15:0] seq_bus_addr;
  wire [31:0] seq_bus_wdata;
  wire [31:0] seq_cfg_rdata;
  wire        seq_cfg_hit;
  wire [31:0] seq_stat_rdata;
  wire        seq_stat_hit;

  nkr_seq_host #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_host (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_req_p       (seq_req_p),
      .seq_req_write_p (seq_req_write_p),
      .seq_req_addr_p  (seq_req_addr_p),
      .seq_req_wdata_p (seq_req_wdata_p),
      .seq_halt_p      (seq_halt_p),
      .seq_live_c      (seq_live_c),
      .seq_up_c        (seq_up_c),
      .seq_ack_c       (seq_ack_c),
      .seq_busy_c      (seq_busy_c),
      .seq_resp_rdata_c(seq_resp_rdata_c),
      .seq_resp_err_c  (seq_resp_err_c),
      .seq_bus_rd      (seq_bus_rd),
      .seq_bus_wr      (seq_bus_wr),
      .seq_bus_addr    (seq_bus_addr),
      .seq_bus_wdata   (seq_bus_wdata),
      .seq_cfg_rdata   (seq_cfg_rdata),
      .seq_cfg_hit     (seq_cfg_hit),
      .seq_stat_rdata  (seq_stat_rdata),
      .seq_stat_hit    (seq_stat_hit),
      .seq_pil_req     (seq_pil_req),
      .seq_pil_we      (seq_pil_we),
      .seq_pil_addr    (seq_pil_addr),
      .seq_pil_wdata   (seq_pil_wdata),
      .che_pil_ack     (che_pil_ack),
      .che_pil_rdata   (che_pil_rdata),
      .seq_cal_req     (seq_cal_req),
      .seq_cal_we      (seq_cal_we),
      .seq_cal_addr    (seq_cal_addr),
      .seq_cal_wdata   (seq_cal_wdata),
      .dl_cal_ack      (dl_cal_ack),
      .dl_cal_err      (dl_cal_err),
      .dl_cal_rdata    (dl_cal_rdata)
  );

  // --------------------------------------------------------------------------
  // Configuration and schedule
  // --------------------------------------------------------------------------
  wire seq_commit_ok;
  wire seq_commit_bad;
  wire seq_commit_late;
  wire seq_commit_armed;

  nkr_seq_cfg #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_cfg (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_bus_wr        (seq_bus_wr),
      .seq_bus_addr      (seq_bus_addr),
      .seq_bus_wdata     (seq_bus_wdata),
      .seq_cfg_rdata     (seq_cfg_rdata),
      .seq_cfg_hit       (seq_cfg_hit),
      .ing_slot_start    (ing_slot_start),
      .ing_slot_sfn      (ing_slot_sfn),
      .ing_slot_slot     (ing_slot_slot),
      .seq_sched_table   (seq_sched_table),
      .seq_commit_ok     (seq_commit_ok),
      .seq_commit_bad    (seq_commit_bad),
      .seq_commit_late   (seq_commit_late),
      .seq_commit_armed  (seq_commit_armed),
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
      .cfg_dl_en         (cfg_dl_en)
  );

  // --------------------------------------------------------------------------
  // Errors, meter and counters
  // --------------------------------------------------------------------------
  nkr_seq_stat #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_stat (
      .clk             (clk),
      .rst_n           (rst_n),
      .seq_bus_rd      (seq_bus_rd),
      .seq_bus_wr      (seq_bus_wr),
      .seq_bus_addr    (seq_bus_addr),
      .seq_bus_wdata   (seq_bus_wdata),
      .seq_stat_rdata  (seq_stat_rdata),
      .seq_stat_hit    (seq_stat_hit),
      .top_err         (top_err),
      .top_cnt         (top_cnt),
      .ing_sat_inc     (ing_sat_inc),
      .dl_sat_inc      (dl_sat_inc),
      .seq_commit_ok   (seq_commit_ok),
      .seq_commit_bad  (seq_commit_bad),
      .seq_commit_late (seq_commit_late),
      .seq_commit_armed(seq_commit_armed),
      .ing_pwr_valid   (ing_pwr_valid),
      .ing_pwr_tag     (ing_pwr_tag),
      .ing_pwr_sum     (ing_pwr_sum),
      .ing_pwr_count   (ing_pwr_count),
      .lnk_link_up     (lnk_link_up),
      .lnk_stale_epoch (lnk_stale_epoch),
      .irq             (irq)
  );

endmodule
