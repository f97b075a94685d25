// ============================================================================
// nkr_inv.v  Gram inverter, LDL^H in Gauss-Jordan form
// ============================================================================

module nkr_inv #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,

    // Gram beat stream
    input                   gram_inv_valid,
    output                  inv_gram_ready,
    input  [NKR_TREE_W-1:0] gram_inv_data,
    input                   gram_inv_last,

    // Inverse beat stream
    output                  inv_wgen_valid,
    input                   wgen_inv_ready,
    output [NKR_TREE_W-1:0] inv_wgen_data,
    output                  inv_wgen_last,

    // Configuration
    input [15:0] cfg_noise_floor,
    input [15:0] cfg_zf_thresh,
    input [15:0] cfg_mmse_thresh,

    // Error pulses
    output [NKR_ERR_W-1:0] inv_err
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Internal formats
  // --------------------------------------------------------------------------
  localparam N = NKR_LAYERS;
  localparam MANT_W = 24;  // internal float mantissa, I and Q
  localparam EXP_W = 10;  // internal float exponent
  localparam AUX_W = 5;  // pivot scale carried by diagonal entries
  localparam MU_W = NKR_MU_W;
  localparam THR_W = 40;  // pivot threshold mantissa
  localparam HE_W = 12;  // threshold exponents
  localparam ROW_W = (N > 2) ? $clog2(N) : 1;
  localparam GRP_W = ((N + 2) / 3 > 1) ? $clog2((N + 2) / 3) : 1;
  localparam LANE_W = 2 * MANT_W + EXP_W + AUX_W;
  localparam REC_W = 2 + 19 + 8 + 44 + 16 + 16 + 5 + 2 * (MANT_W + EXP_W + 1) + 5 * N;

  // --------------------------------------------------------------------------
  // Stream between the elimination steps
  // --------------------------------------------------------------------------
  wire                       en;
  wire                       sc_valid        [0:N];
  wire                       sc_first        [0:N];
  wire                       sc_last         [0:N];
  wire        [   ROW_W-1:0] sc_row          [0:N];
  wire        [   GRP_W-1:0] sc_grp          [0:N];
  wire        [         2:0] sc_lane_valid   [0:N];
  wire        [3*LANE_W-1:0] sc_lanes        [0:N];
  wire                       hd_zf           [0:N];
  wire        [         4:0] hd_keff         [0:N];
  wire        [   THR_W-1:0] hd_clamp_mant   [0:N];
  wire signed [    HE_W-1:0] hd_clamp_exp    [0:N];
  wire                       hd_clamp_pk     [0:N];
  wire        [         1:0] hd_clamp_flag   [0:N];
  wire                       hd_near_en      [0:N];
  wire        [   THR_W-1:0] hd_near_mant    [0:N];
  wire signed [    HE_W-1:0] hd_near_exp     [0:N];
  wire        [  MANT_W-1:0] hd_cinv_mant    [0:N];
  wire signed [    HE_W-1:0] hd_cinv_exp     [0:N];
  wire                       hd_ill          [0:N];
  wire                       hd_near         [0:N];

  // Bundle records
  wire                       rec_in_ready;
  wire                       rec_in_valid;
  wire                       rec_in_skip;
  wire                       rec_in_suppress;
  wire        [        18:0] rec_in_gen;
  wire        [         7:0] rec_in_bundle;
  wire        [        43:0] rec_in_snap;
  wire        [        15:0] rec_in_flags;
  wire        [        15:0] rec_in_noise;
  wire        [         4:0] rec_in_keff;
  wire        [  MANT_W-1:0] rec_in_s_mant;
  wire signed [   EXP_W-1:0] rec_in_s_exp;
  wire                       rec_in_s_zero;
  wire        [  MANT_W-1:0] rec_in_ss_mant;
  wire signed [   EXP_W-1:0] rec_in_ss_exp;
  wire                       rec_in_ss_zero;
  wire        [     5*N-1:0] rec_in_csh;

  // --------------------------------------------------------------------------
  // Intake
  // --------------------------------------------------------------------------
  nkr_inv_in #(
      .N     (N),
      .MANT_W(MANT_W),
      .EXP_W (EXP_W),
      .AUX_W (AUX_W),
      .ROW_W (ROW_W),
      .GRP_W (GRP_W),
      .THR_W (THR_W),
      .HE_W  (HE_W)
  ) u_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .en               (en),
      .gram_inv_valid   (gram_inv_valid),
      .inv_gram_ready   (inv_gram_ready),
      .gram_inv_data    (gram_inv_data),
      .gram_inv_last    (gram_inv_last),
      .cfg_noise_floor  (cfg_noise_floor),
      .cfg_zf_thresh    (cfg_zf_thresh),
      .cfg_mmse_thresh  (cfg_mmse_thresh),
      .rec_ready        (rec_in_ready),
      .rec_valid        (rec_in_valid),
      .rec_skip         (rec_in_skip),
      .rec_suppress     (rec_in_suppress),
      .rec_gen          (rec_in_gen),
      .rec_bundle       (rec_in_bundle),
      .rec_snap         (rec_in_snap),
      .rec_flags        (rec_in_flags),
      .rec_noise        (rec_in_noise),
      .rec_keff         (rec_in_keff),
      .rec_s_mant       (rec_in_s_mant),
      .rec_s_exp        (rec_in_s_exp),
      .rec_s_zero       (rec_in_s_zero),
      .rec_ss_mant      (rec_in_ss_mant),
      .rec_ss_exp       (rec_in_ss_exp),
      .rec_ss_zero      (rec_in_ss_zero),
      .rec_csh          (rec_in_csh),
      .out_valid        (sc_valid[0]),
      .out_first        (sc_first[0]),
      .out_last         (sc_last[0]),
      .out_row          (sc_row[0]),
      .out_grp          (sc_grp[0]),
      .out_lane_valid   (sc_lane_valid[0]),
      .out_lanes        (sc_lanes[0]),
      .out_hd_zf        (hd_zf[0]),
      .out_hd_keff      (hd_keff[0]),
      .out_hd_clamp_mant(hd_clamp_mant[0]),
      .out_hd_clamp_exp (hd_clamp_exp[0]),
      .out_hd_clamp_pk  (hd_clamp_pk[0]),
      .out_hd_clamp_flag(hd_clamp_flag[0]),
      .out_hd_near_en   (hd_near_en[0]),
      .out_hd_near_mant (hd_near_mant[0]),
      .out_hd_near_exp  (hd_near_exp[0]),
      .out_hd_cinv_mant (hd_cinv_mant[0]),
      .out_hd_cinv_exp  (hd_cinv_exp[0]),
      .out_hd_ill       (hd_ill[0]),
      .out_hd_near      (hd_near[0])
  );

  // --------------------------------------------------------------------------
  // Elimination steps
  // --------------------------------------------------------------------------
  genvar gk;
  generate
    for (gk = 0; gk < N; gk = gk + 1) begin : g_step
      localparam integer STEP_I = gk;
      localparam [4:0] STEP = STEP_I[4:0];

      nkr_inv_stage #(
          .N     (N),
          .MANT_W(MANT_W),
          .EXP_W (EXP_W),
          .AUX_W (AUX_W),
          .ROW_W (ROW_W),
          .GRP_W (GRP_W),
          .THR_W (THR_W),
          .HE_W  (HE_W)
      ) u_stage (
          .clk              (clk),
          .rst_n            (rst_n),
          .en               (en),
          .step_index       (STEP),
          .in_valid         (sc_valid[gk]),
          .in_first         (sc_first[gk]),
          .in_row           (sc_row[gk]),
          .in_grp           (sc_grp[gk]),
          .in_lane_valid    (sc_lane_valid[gk]),
          .in_lanes         (sc_lanes[gk]),
          .in_hd_zf         (hd_zf[gk]),
          .in_hd_keff       (hd_keff[gk]),
          .in_hd_clamp_mant (hd_clamp_mant[gk]),
          .in_hd_clamp_exp  (hd_clamp_exp[gk]),
          .in_hd_clamp_pk   (hd_clamp_pk[gk]),
          .in_hd_clamp_flag (hd_clamp_flag[gk]),
          .in_hd_near_en    (hd_near_en[gk]),
          .in_hd_near_mant  (hd_near_mant[gk]),
          .in_hd_near_exp   (hd_near_exp[gk]),
          .in_hd_cinv_mant  (hd_cinv_mant[gk]),
          .in_hd_cinv_exp   (hd_cinv_exp[gk]),
          .in_hd_ill        (hd_ill[gk]),
          .in_hd_near       (hd_near[gk]),
          .out_valid        (sc_valid[gk+1]),
          .out_first        (sc_first[gk+1]),
          .out_last         (sc_last[gk+1]),
          .out_row          (sc_row[gk+1]),
          .out_grp          (sc_grp[gk+1]),
          .out_lane_valid   (sc_lane_valid[gk+1]),
          .out_lanes        (sc_lanes[gk+1]),
          .out_hd_zf        (hd_zf[gk+1]),
          .out_hd_keff      (hd_keff[gk+1]),
          .out_hd_clamp_mant(hd_clamp_mant[gk+1]),
          .out_hd_clamp_exp (hd_clamp_exp[gk+1]),
          .out_hd_clamp_pk  (hd_clamp_pk[gk+1]),
          .out_hd_clamp_flag(hd_clamp_flag[gk+1]),
          .out_hd_near_en   (hd_near_en[gk+1]),
          .out_hd_near_mant (hd_near_mant[gk+1]),
          .out_hd_near_exp  (hd_near_exp[gk+1]),
          .out_hd_cinv_mant (hd_cinv_mant[gk+1]),
          .out_hd_cinv_exp  (hd_cinv_exp[gk+1]),
          .out_hd_ill       (hd_ill[gk+1]),
          .out_hd_near      (hd_near[gk+1])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Bundle records, intake to tail in bundle order
  // --------------------------------------------------------------------------
  wire                     rec_valid;
  wire                     rec_pop;
  wire        [ REC_W-1:0] rec_data;
  // Occupancy and the layer count are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [       3:0] rec_count;
  wire        [       4:0] pass_keff;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     rec_skip;
  wire                     rec_suppress;
  wire        [      18:0] rec_gen;
  wire        [       7:0] rec_bundle;
  wire        [      43:0] rec_snap;
  wire        [      15:0] rec_flags;
  wire        [      15:0] rec_noise;
  wire        [       4:0] rec_keff;
  wire        [MANT_W-1:0] rec_s_mant;
  wire signed [ EXP_W-1:0] rec_s_exp;
  wire                     rec_s_zero;
  wire        [MANT_W-1:0] rec_ss_mant;
  wire signed [ EXP_W-1:0] rec_ss_exp;
  wire                     rec_ss_zero;
  wire        [   5*N-1:0] rec_csh;

  nkr_fifo #(
      .WIDTH (REC_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_records (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(rec_in_valid),
      .wr_ready(rec_in_ready),
      .wr_data({
        rec_in_skip,
        rec_in_suppress,
        rec_in_gen,
        rec_in_bundle,
        rec_in_snap,
        rec_in_flags,
        rec_in_noise,
        rec_in_keff,
        rec_in_s_mant,
        rec_in_s_exp,
        rec_in_s_zero,
        rec_in_ss_mant,
        rec_in_ss_exp,
        rec_in_ss_zero,
        rec_in_csh
      }),
      .rd_valid(rec_valid),
      .rd_ready(rec_pop),
      .rd_data(rec_data),
      .count(rec_count)
  );

  assign {rec_skip, rec_suppress, rec_gen, rec_bundle, rec_snap, rec_flags, rec_noise, rec_keff,
          rec_s_mant, rec_s_exp, rec_s_zero, rec_ss_mant, rec_ss_exp, rec_ss_zero,
          rec_csh} = rec_data;

  // --------------------------------------------------------------------------
  // Capture and row pass
  // --------------------------------------------------------------------------
  wire                       job_ready;
  wire                       job_valid;
  wire                       job_skip;
  wire        [        18:0] job_gen;
  wire        [         7:0] job_bundle;
  wire        [        43:0] job_snap;
  wire        [        15:0] job_flags;
  wire        [         1:0] buf_free;
  wire                       pass_start;
  wire                       pass_buf;
  wire        [        15:0] pass_flags;
  wire        [         2:0] pass_inv_flags;
  wire        [         2:0] pass_f;
  wire                       pass_zf;
  wire                       pass_suppress;
  wire        [        18:0] pass_gen;
  wire        [         7:0] pass_bundle;
  wire        [        43:0] pass_snap;
  wire        [        15:0] pass_noise;
  wire        [  MANT_W-1:0] pass_s_mant;
  wire signed [   EXP_W-1:0] pass_s_exp;
  wire                       pass_s_zero;
  wire        [  MANT_W-1:0] pass_ss_mant;
  wire signed [   EXP_W-1:0] pass_ss_exp;
  wire                       pass_ss_zero;
  wire        [     5*N-1:0] pass_csh;
  wire                       mu_valid;
  wire        [   ROW_W-1:0] mu_row;
  wire        [2*MU_W*N-1:0] mu_data;
  wire                       row_valid;
  wire        [   ROW_W-1:0] row_index;
  wire                       row_used;
  wire        [  MANT_W-1:0] row_dll_mant;
  wire signed [   EXP_W-1:0] row_dll_exp;
  wire        [        40:0] row_sum;
  wire signed [   EXP_W+1:0] row_emax;
  wire        [         7:0] row_tsum;

  nkr_inv_rows #(
      .N     (N),
      .MANT_W(MANT_W),
      .EXP_W (EXP_W),
      .AUX_W (AUX_W),
      .ROW_W (ROW_W),
      .GRP_W (GRP_W),
      .MU_W  (MU_W)
  ) u_rows (
      .clk           (clk),
      .rst_n         (rst_n),
      .en            (en),
      .in_valid      (sc_valid[N]),
      .in_first      (sc_first[N]),
      .in_last       (sc_last[N]),
      .in_row        (sc_row[N]),
      .in_grp        (sc_grp[N]),
      .in_lane_valid (sc_lane_valid[N]),
      .in_lanes      (sc_lanes[N]),
      .in_hd_ill     (hd_ill[N]),
      .in_hd_near    (hd_near[N]),
      .rec_valid     (rec_valid),
      .rec_pop       (rec_pop),
      .rec_skip      (rec_skip),
      .rec_suppress  (rec_suppress),
      .rec_gen       (rec_gen),
      .rec_bundle    (rec_bundle),
      .rec_snap      (rec_snap),
      .rec_flags     (rec_flags),
      .rec_noise     (rec_noise),
      .rec_keff      (rec_keff),
      .rec_s_mant    (rec_s_mant),
      .rec_s_exp     (rec_s_exp),
      .rec_s_zero    (rec_s_zero),
      .rec_ss_mant   (rec_ss_mant),
      .rec_ss_exp    (rec_ss_exp),
      .rec_ss_zero   (rec_ss_zero),
      .rec_csh       (rec_csh),
      .job_ready     (job_ready),
      .job_valid     (job_valid),
      .job_skip      (job_skip),
      .job_gen       (job_gen),
      .job_bundle    (job_bundle),
      .job_snap      (job_snap),
      .job_flags     (job_flags),
      .buf_free      (buf_free),
      .pass_start    (pass_start),
      .pass_buf      (pass_buf),
      .pass_flags    (pass_flags),
      .pass_inv_flags(pass_inv_flags),
      .pass_keff     (pass_keff),
      .pass_f        (pass_f),
      .pass_zf       (pass_zf),
      .pass_suppress (pass_suppress),
      .pass_gen      (pass_gen),
      .pass_bundle   (pass_bundle),
      .pass_snap     (pass_snap),
      .pass_noise    (pass_noise),
      .pass_s_mant   (pass_s_mant),
      .pass_s_exp    (pass_s_exp),
      .pass_s_zero   (pass_s_zero),
      .pass_ss_mant  (pass_ss_mant),
      .pass_ss_exp   (pass_ss_exp),
      .pass_ss_zero  (pass_ss_zero),
      .pass_csh      (pass_csh),
      .mu_valid      (mu_valid),
      .mu_row        (mu_row),
      .mu_data       (mu_data),
      .row_valid     (row_valid),
      .row_index     (row_index),
      .row_used      (row_used),
      .row_dll_mant  (row_dll_mant),
      .row_dll_exp   (row_dll_exp),
      .row_sum       (row_sum),
      .row_emax      (row_emax),
      .row_tsum      (row_tsum)
  );

  // --------------------------------------------------------------------------
  // Row fields
  // --------------------------------------------------------------------------
  wire             fld_valid;
  wire [ROW_W-1:0] fld_row;
  wire [      4:0] fld_csh;
  wire [      6:0] fld_gsh;
  wire [      5:0] fld_wsh;
  wire [     23:0] fld_beta;
  wire [     23:0] fld_bias;
  wire [     15:0] fld_sinr;

  nkr_inv_fields #(
      .N     (N),
      .MANT_W(MANT_W),
      .EXP_W (EXP_W),
      .ROW_W (ROW_W)
  ) u_fields (
      .clk         (clk),
      .rst_n       (rst_n),
      .scale_f     (pass_f),
      .zf          (pass_zf),
      .s_mant      (pass_s_mant),
      .s_exp       (pass_s_exp),
      .s_zero      (pass_s_zero),
      .ss_mant     (pass_ss_mant),
      .ss_exp      (pass_ss_exp),
      .ss_zero     (pass_ss_zero),
      .csh         (pass_csh),
      .row_valid   (row_valid),
      .row_index   (row_index),
      .row_used    (row_used),
      .row_dll_mant(row_dll_mant),
      .row_dll_exp (row_dll_exp),
      .row_sum     (row_sum),
      .row_emax    (row_emax),
      .row_tsum    (row_tsum),
      .fld_valid   (fld_valid),
      .fld_row     (fld_row),
      .fld_csh     (fld_csh),
      .fld_gsh     (fld_gsh),
      .fld_wsh     (fld_wsh),
      .fld_beta    (fld_beta),
      .fld_bias    (fld_bias),
      .fld_sinr    (fld_sinr)
  );

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  wire err_zf_ill;
  wire err_mmse_sing;

  nkr_inv_emit #(
      .N    (N),
      .MU_W (MU_W),
      .ROW_W(ROW_W)
  ) u_emit (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job_skip      (job_skip),
      .job_gen       (job_gen),
      .job_bundle    (job_bundle),
      .job_snap      (job_snap),
      .job_flags     (job_flags),
      .buf_free      (buf_free),
      .pass_start    (pass_start),
      .pass_buf      (pass_buf),
      .pass_flags    (pass_flags),
      .pass_inv_flags(pass_inv_flags),
      .pass_suppress (pass_suppress),
      .pass_gen      (pass_gen),
      .pass_bundle   (pass_bundle),
      .pass_snap     (pass_snap),
      .pass_noise    (pass_noise),
      .mu_valid      (mu_valid),
      .mu_row        (mu_row),
      .mu_data       (mu_data),
      .fld_valid     (fld_valid),
      .fld_row       (fld_row),
      .fld_csh       (fld_csh),
      .fld_gsh       (fld_gsh),
      .fld_wsh       (fld_wsh),
      .fld_beta      (fld_beta),
      .fld_bias      (fld_bias),
      .fld_sinr      (fld_sinr),
      .inv_wgen_valid(inv_wgen_valid),
      .wgen_inv_ready(wgen_inv_ready),
      .inv_wgen_data (inv_wgen_data),
      .inv_wgen_last (inv_wgen_last),
      .err_zf_ill    (err_zf_ill),
      .err_mmse_sing (err_mmse_sing)
  );

  assign inv_err = ({{(NKR_ERR_W - 1) {1'b0}}, err_zf_ill} << NKR_ERR_ZF_ILL) |
      ({{(NKR_ERR_W - 1) {1'b0}}, err_mmse_sing} << NKR_ERR_MMSE_SING);

endmodule
