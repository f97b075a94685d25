// ============================================================================
// tb_wgen.sv  Unit test of weight generation and weight loads
// ============================================================================

// Testbench agents keep their state in blocking variables inside clocked
// processes, which is safe because no other process reads it in that step.
/* verilator lint_off BLKSEQ */

module tb_wgen
  import tb_mac_pkg::*;
  import tb_wgen_pkg::*;
#(
    parameter int NKR_ANTENNAS = 64,
    parameter int NKR_LAYERS   = 16,
    parameter int NKR_PRBS     = 273
);

  localparam int NB = NKR_ANTENNAS / 16;
  localparam int NBW = (NB > 1) ? $clog2(NB) : 1;
  localparam int QUADS = NKR_ANTENNAS / 4;
  localparam int QW = $clog2(QUADS);
  localparam int L = NKR_LAYERS;
  localparam int LW = (L > 1) ? $clog2(L) : 1;
  localparam int META_W = MT_LAYER_W * L + 32;
  localparam int SLOT_W = $clog2(NKR_PRBS / 2 + 8);
  localparam int FB = (L + 2) / 3;
  localparam int RB = (L + 5) / 6;
  localparam int LINE_INTERVAL = (NB > 4) ? NB : 4;
  localparam int BUDGET = 100;

  // ==========================================================================
  // Clock, reset, bookkeeping
  // ==========================================================================
  logic   clk;
  logic   rst_n;
  logic   monitor_on;
  longint cyc;
  int     errors;
  string  test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  task automatic error(string message);
    if (errors < 20) $display("ERROR at cycle %0d: %s", cyc, message);
    errors++;
  endtask

  // Monitors follow reset through their own copy, because the reset net
  // itself is only used asynchronously
  task automatic set_reset(bit active);
    rst_n      = !active;
    monitor_on = !active;
  endtask

  // ==========================================================================
  // Devices under test and the weight store
  // ==========================================================================
  logic                     inv_wgen_valid;
  logic                     wgen_inv_ready;
  logic [            255:0] inv_wgen_data;
  logic                     inv_wgen_last;
  logic                     wgen_find_valid;
  logic [             18:0] wgen_find_gen;
  logic [              7:0] wgen_find_bundle;
  logic                     wst_find_done;
  logic                     wst_find_ok;
  logic [       SLOT_W-1:0] wst_find_slot;
  logic                     wgen_rd_req;
  logic [       SLOT_W-1:0] wgen_rd_slot;
  logic [           QW-1:0] wgen_rd_quad;
  logic                     wst_wgen_rd_gnt;
  logic                     wst_wgen_rd_valid;
  logic [   4*L*WORD_W-1:0] wst_rd_data;
  logic                     wgen_wr_req;
  logic [       SLOT_W-1:0] wgen_wr_slot;
  logic [           QW-1:0] wgen_wr_quad;
  logic [   4*L*WORD_W-1:0] wgen_wr_data;
  logic                     wst_wgen_wr_gnt;
  logic                     wgen_meta_valid;
  logic [       SLOT_W-1:0] wgen_meta_slot;
  logic [       META_W-1:0] wgen_meta_data;
  logic                     wgen_meta_state_valid;
  logic                     ld0_req;
  logic [             18:0] ld0_gen;
  logic [              7:0] ld0_bundle;
  logic                     wst_ld0_done;
  logic [              1:0] wst_ld0_status;
  logic [       SLOT_W-1:0] wst_ld0_slot;
  logic [       META_W-1:0] wst_ld0_meta;
  logic                     ld0_rd_req;
  logic [       SLOT_W-1:0] ld0_rd_slot;
  logic [           QW-1:0] ld0_rd_quad;
  logic                     wst_ld0_rd_gnt;
  logic                     wst_ld0_rd_valid;
  logic                     ld0_retire;
  logic [       SLOT_W-1:0] ld0_retire_slot;
  logic                     mac_wgen_ld_valid;
  logic                     wgen_mac_ld_ready;
  logic [             18:0] mac_wgen_ld_gen;
  logic [              7:0] mac_wgen_ld_bundle;
  logic                     mac_wgen_ld_set;
  logic                     wgen_mac_quad_valid;
  logic                     wgen_mac_quad_set;
  logic [           QW-1:0] wgen_mac_quad_idx;
  logic [   4*L*WORD_W-1:0] wgen_mac_quad_data;
  logic                     wgen_mac_meta_valid;
  logic                     wgen_mac_meta_set;
  logic [       META_W-1:0] wgen_mac_meta_data;
  logic                     wgen_mac_ld_done;
  logic                     wgen_mac_ld_set;
  logic [              1:0] wgen_mac_ld_status;
  logic                     wgen_mac_mu_valid;
  logic [           LW-1:0] wgen_mac_mu_row;
  logic [  LANES*MU_CW-1:0] wgen_mac_mu_data;
  logic [              6:0] wgen_mac_mu_gsh;
  logic                     wgen_mac_row_valid;
  logic                     mac_wgen_row_ready;
  logic [ LANES*WORD_W-1:0] wgen_mac_row_data;
  logic                     mac_wgen_col_valid;
  logic [     L*WORD_W-1:0] mac_wgen_col_data;
  logic [            L-1:0] mac_wgen_col_sat;
  logic [             31:0] wgen_err;
  logic [             15:0] wgen_cnt;
  logic                     ing_dat_valid;
  logic                     mac_dat_ready;
  logic [            511:0] ing_dat_data;
  logic [          NBW-1:0] ing_dat_beat;
  logic                     ing_dat_last;
  logic [             30:0] ing_dat_tag;
  logic [              7:0] ing_dat_bundle;
  logic [             18:0] ing_dat_gen;
  logic [             15:0] ing_dat_flags;
  logic                     mac_re_valid;
  logic [         48*L-1:0] mac_re_part;
  logic [             30:0] mac_re_tag;
  logic [             18:0] mac_re_gen;
  logic [              7:0] mac_re_bundle;
  logic [             15:0] mac_re_flags;
  logic [             43:0] unused_snap;
  logic [       META_W-1:0] mac_re_meta;
  logic                     mac_dl_ready;
  logic                     mac_dl_valid;
  logic [          NBW-1:0] mac_dl_beat;
  logic [             47:0] mac_dl_user;
  logic [2*SUM_W*LANES-1:0] mac_dl_sum;
  int                       busy_percent;
  logic                     mac_wgen_dl_valid;
  logic                     wgen_mac_dl_ready;
  logic [             18:0] mac_wgen_dl_gen;
  logic [              7:0] mac_wgen_dl_bundle;
  logic                     mac_wgen_dl_set;
  logic                     wgen_mac_dl_done;
  logic                     wgen_mac_dl_set;
  logic [              1:0] wgen_mac_dl_status;
  logic [       META_W-1:0] wgen_dl_meta;
  logic                     ld1_req;
  logic [             18:0] ld1_gen;
  logic [              7:0] ld1_bundle;
  logic                     ld1_rd_req;
  logic [       SLOT_W-1:0] ld1_rd_slot;
  logic [           QW-1:0] ld1_rd_quad;
  logic                     ld1_retire;
  logic                     mac_dl_ld_ready;
  logic                     mac_dl_ld_set;
  logic                     mac_dl_ld_done;
  logic [              1:0] mac_dl_ld_status;
  logic                     mac_dl_lost;
  logic                     mac_dl_lost_set;

  nkr_wgen #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_wgen (
      .clk                  (clk),
      .rst_n                (rst_n),
      .inv_wgen_valid       (inv_wgen_valid),
      .wgen_inv_ready       (wgen_inv_ready),
      .inv_wgen_data        (inv_wgen_data),
      .inv_wgen_last        (inv_wgen_last),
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
      .wst_ld1_done         (1'b0),
      .wst_ld1_status       (2'd0),
      .wst_ld1_slot         ({SLOT_W{1'b0}}),
      .wst_ld1_meta         ({META_W{1'b0}}),
      .ld1_rd_req           (ld1_rd_req),
      .ld1_rd_slot          (ld1_rd_slot),
      .ld1_rd_quad          (ld1_rd_quad),
      .wst_ld1_rd_gnt       (1'b0),
      .wst_ld1_rd_valid     (1'b0),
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
      .rst_n              (rst_n),
      .ing_dat_valid      (ing_dat_valid),
      .mac_dat_ready      (mac_dat_ready),
      .ing_dat_data       (ing_dat_data),
      .ing_dat_beat       (ing_dat_beat),
      .ing_dat_last       (ing_dat_last),
      .ing_dat_tag        (ing_dat_tag),
      .ing_dat_bundle     (ing_dat_bundle),
      .ing_dat_gen        (ing_dat_gen),
      .ing_dat_flags      (ing_dat_flags),
      .ing_dat_snap       (44'd0),
      .mac_re_valid       (mac_re_valid),
      .mac_re_part        (mac_re_part),
      .mac_re_tag         (mac_re_tag),
      .mac_re_gen         (mac_re_gen),
      .mac_re_bundle      (mac_re_bundle),
      .mac_re_flags       (mac_re_flags),
      .mac_re_snap        (unused_snap),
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
      .dl_mac_ld_valid    (1'b0),
      .mac_dl_ld_ready    (mac_dl_ld_ready),
      .dl_mac_ld_gen      (19'd0),
      .dl_mac_ld_bundle   (8'd0),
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
      .dl_mac_free        (1'b0),
      .dl_mac_free_set    (1'b0),
      .dl_mac_valid       (1'b0),
      .mac_dl_ready       (mac_dl_ready),
      .dl_mac_beat        ({NBW{1'b0}}),
      .dl_mac_set         (1'b0),
      .dl_mac_zero        (1'b0),
      .dl_mac_sym         ({(LANES * WORD_W) {1'b0}}),
      .dl_mac_user        (48'd0),
      .mac_dl_valid       (mac_dl_valid),
      .mac_dl_beat        (mac_dl_beat),
      .mac_dl_user        (mac_dl_user),
      .mac_dl_sum         (mac_dl_sum)
  );

  tb_wgen_wst #(
      .ANTS  (NKR_ANTENNAS),
      .LAYERS(L),
      .SLOT_W(SLOT_W),
      .QW    (QW)
  ) u_wst (
      .clk                  (clk),
      .rst_n                (rst_n),
      .busy_percent         (busy_percent),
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
      .cyc                  (cyc)
  );

  // ==========================================================================
  // Bundles: estimates in the store, inverse beats and expected weights
  // ==========================================================================
  localparam int K_VALID = 0;
  localparam int K_INVALID = 1;
  localparam int K_NOSLOT = 2;
  localparam int K_ABANDON = 3;
  localparam int K_SHORT = 4;
  localparam int K_LONG = 5;

  class gen_bundle_c;
    int kind;
    int gen;
    int bundle;
    int slot;
    int h_re[][];
    int h_im[][];
    int mu_re[][];
    int mu_im[][];
    int csh[];
    int gsh[];
    int wsh[];
    logic [23:0] beta[];
    logic [23:0] bias[];
    logic [15:0] sinr[];
    logic [15:0] noise;
    logic [15:0] flags;
    logic [META_MAX_W-1:0] meta;
    bit sat;
    bundle_c det;
    longint last_beat_cycle;
    bit checked;
  endclass

  gen_bundle_c gbs[int];
  int next_slot = 0;
  int next_gen = 1;
  int sat_bundles = 0;

  function automatic gen_bundle_c make_bundle(int gen, int bundle, int kind, bit force_sat);
    gen_bundle_c g = new();
    g.kind   = kind;
    g.gen    = gen;
    g.bundle = bundle;
    g.h_re   = new[NKR_ANTENNAS];
    g.h_im   = new[NKR_ANTENNAS];
    g.mu_re  = new[L];
    g.mu_im  = new[L];
    g.csh    = new[L];
    g.gsh    = new[L];
    g.wsh    = new[L];
    g.beta   = new[L];
    g.bias   = new[L];
    g.sinr   = new[L];
    for (int a = 0; a < NKR_ANTENNAS; a++) begin
      g.h_re[a] = new[L];
      g.h_im[a] = new[L];
      for (int l = 0; l < L; l++) begin
        g.h_re[a][l] = rng_chance(3) ? rng_w18(1'b1) : rng_range(-20000, 20000);
        g.h_im[a][l] = rng_chance(3) ? rng_w18(1'b1) : rng_range(-20000, 20000);
      end
    end
    for (int l = 0; l < L; l++) begin
      g.mu_re[l] = new[L];
      g.mu_im[l] = new[L];
      for (int j = 0; j < L; j++) begin
        g.mu_re[l][j] = rng_w20(1'b0);
        g.mu_im[l][j] = rng_w20(1'b0);
      end
      g.csh[l]  = rng_chance(5) ? rng_range(0, 31) : rng_range(0, 3);
      g.gsh[l]  = force_sat ? rng_range(12, 20) : rng_range(24, 32);
      g.wsh[l]  = rng_range(12, 24);
      g.beta[l] = 24'(rng_next());
      g.bias[l] = 24'(rng_next());
      g.sinr[l] = 16'(rng_next());
    end
    g.noise = 16'(rng_next());
    g.flags = 16'(rng_next()) & 16'h001C;
    if (kind == K_INVALID) g.flags[BF_INVALID] = 1'b1;
    if (kind == K_LONG && rng_chance(25)) g.flags[BF_INVALID] = 1'b1;
    g.checked = 1'b0;

    // Expected weights, a_la = sat_18(rnd(sum_j mu_lj u_j, gsh_l))
    g.det = new(gen, bundle, L, NKR_ANTENNAS);
    g.sat = 1'b0;
    for (int a = 0; a < NKR_ANTENNAS; a++) begin
      int u_re[] = new[L];
      int u_im[] = new[L];
      int a_re[];
      int a_im[];
      bit sat [];
      for (int j = 0; j < L; j++) begin
        bit clamp;
        model_preshift(g.h_re[a][j], g.h_im[a][j], g.csh[j], u_re[j], u_im[j], clamp);
      end
      model_column(g.mu_re, g.mu_im, g.gsh, u_re, u_im, L, a_re, a_im, sat);
      for (int l = 0; l < L; l++) begin
        g.det.wre[l][a] = a_re[l];
        g.det.wim[l][a] = a_im[l];
        if (sat[l]) g.sat = 1'b1;
      end
    end
    for (int l = 0; l < L; l++) g.det.wsh[l] = g.wsh[l];

    // Expected metadata
    g.meta = '0;
    if (kind != K_INVALID && kind != K_SHORT && kind != K_LONG) begin
      for (int l = 0; l < L; l++) begin
        g.meta[l*MT_LAYER_W+:6]     = g.wsh[l][5:0];
        g.meta[l*MT_LAYER_W+6+:24]  = g.beta[l];
        g.meta[l*MT_LAYER_W+30+:24] = g.bias[l];
        g.meta[l*MT_LAYER_W+54+:16] = g.sinr[l];
      end
    end
    g.meta[L*MT_LAYER_W+:16] = g.noise;
    g.meta[L*MT_LAYER_W+16+:16] = g.flags | ((kind == K_VALID && g.sat) ? 16'd1 << BF_WEIGHT_SAT : 16'd0);
    g.det.meta = g.meta;
    case (kind)
      K_VALID:  g.det.status = LD_OK;
      K_NOSLOT: g.det.status = LD_MISMATCH;
      default:  g.det.status = LD_INVALID;
    endcase
    if (kind == K_VALID && g.sat) sat_bundles++;

    // Estimates into the store
    if (kind != K_NOSLOT) begin
      slot_c s = new(gen, bundle, NKR_ANTENNAS, L);
      for (int a = 0; a < NKR_ANTENNAS; a++) begin
        for (int l = 0; l < L; l++) begin
          s.row_re[a][l] = g.h_re[a][l];
          s.row_im[a][l] = g.h_im[a][l];
        end
      end
      g.slot = next_slot;
      slots[next_slot] = s;
      slot_of[bundle_key(gen, bundle)] = next_slot;
      next_slot++;
    end
    gbs[bundle_key(gen, bundle)] = g;
    bundles[bundle_key(gen, bundle)] = g.det;
    return g;
  endfunction

  // ==========================================================================
  // Inverse beat driver (plays inv)
  // ==========================================================================
  class inv_beat_c;
    logic [255:0] data;
    bit last;
    int key;
    int gap;
  endclass

  inv_beat_c inv_q               [$];
  inv_beat_c inv_cur;
  bit        inv_active;
  int        inv_percent;
  bit        inv_preload;
  int        mu_pos_max_sent = 0;
  int        mu_neg_max_sent = 0;

  function automatic logic [255:0] garbage();
    logic [255:0] v;
    for (int k = 0; k < 8; k++) v[32*k+:32] = rng_next();
    return v;
  endfunction

  task automatic queue_inverse(gen_bundle_c g, int gap);
    inv_beat_c b = new();
    int key = bundle_key(g.gen, g.bundle);
    b.data = garbage();
    b.data[18:0] = g.gen[18:0];
    b.data[26:19] = g.bundle[7:0];
    b.data[86:71] = g.flags;
    b.data[102:87] = g.noise;
    b.last = g.kind == K_INVALID;
    b.key = key;
    b.gap = gap;
    inv_q.push_back(b);
    if (g.kind == K_INVALID) return;
    if (g.kind == K_LONG && g.flags[BF_INVALID]) begin
      queue_extra(key, rng_range(1, 5));
      return;
    end
    for (int f = 0; f < FB; f++) begin
      inv_beat_c fb = new();
      fb.data = garbage();
      for (int r = 0; r < 3; r++) begin
        int l = 3 * f + r;
        if (l < L) begin
          fb.data[85*r+:85] = {
            3'(rng_next()),
            g.sinr[l],
            g.bias[l],
            g.beta[l],
            g.wsh[l][5:0],
            g.gsh[l][6:0],
            g.csh[l][4:0]
          };
        end
      end
      fb.key = key;
      fb.gap = rng_chance(20) ? rng_range(1, 3) : 0;
      inv_q.push_back(fb);
    end
    for (int l = 0; l < L; l++) begin
      for (int k = 0; k < RB; k++) begin
        inv_beat_c mb = new();
        mb.data = garbage();
        for (int w = 0; w < 6; w++) begin
          if (6 * k + w < L) begin
            int re = g.mu_re[l][6*k+w];
            int im = g.mu_im[l][6*k+w];
            mb.data[40*w+:40] = mu_word(re, im);
            mu_pos_max_sent += int'(re == MU_MAX) + int'(im == MU_MAX);
            mu_neg_max_sent += int'(re == -MU_MAX) + int'(im == -MU_MAX);
          end
        end
        mb.last = (l == L - 1) && (k == RB - 1) && g.kind != K_LONG;
        mb.key  = key;
        mb.gap  = rng_chance(20) ? rng_range(1, 3) : 0;
        inv_q.push_back(mb);
      end
    end

    // A short frame ends with last on an earlier beat, down to the tag beat
    if (g.kind == K_SHORT) begin
      int keep = rng_range(1, FB + L * RB);
      while (inv_q.size() != 0 && inv_q[$].key == key && keep != 0) begin
        void'(inv_q.pop_back());
        keep--;
      end
      inv_q[$].last = 1'b1;
    end
    if (g.kind == K_LONG) queue_extra(key, rng_range(1, 5));
  endtask

  // Beats past the end of a frame, the last with last
  task automatic queue_extra(int key, int count);
    for (int k = 0; k < count; k++) begin
      inv_beat_c xb = new();
      xb.data = garbage();
      xb.last = k == count - 1;
      xb.key  = key;
      xb.gap  = 0;
      inv_q.push_back(xb);
    end
  endtask

  int inv_wait;

  task automatic inv_drive();
    inv_wgen_valid <= inv_active;
    inv_wgen_data  <= inv_active ? inv_cur.data : 'x;
    inv_wgen_last  <= inv_active && inv_cur.last;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_wait = 0;
      if (!inv_preload) begin
        inv_active = 1'b0;
      end else if (!inv_active && inv_q.size() != 0) begin
        inv_cur    = inv_q.pop_front();
        inv_active = 1'b1;
      end
      inv_drive();
    end else begin
      if (inv_wgen_valid && wgen_inv_ready) begin
        if (inv_cur.last) gbs[inv_cur.key].last_beat_cycle = cyc;
        inv_active = 1'b0;
      end
      if (!inv_active && inv_q.size() != 0) begin
        if (inv_wait < inv_q[0].gap || !rng_chance(inv_percent)) begin
          inv_wait++;
        end else begin
          inv_cur    = inv_q.pop_front();
          inv_active = 1'b1;
          inv_wait   = 0;
        end
      end
      inv_drive();
    end
  end

  // ==========================================================================
  // Data RE driver (plays ing)
  // ==========================================================================
  re_c    send_q         [$];
  re_c    drv_re;
  int     drv_beat;
  bit     drv_active;
  longint drv_next_start;
  int     drv_interval;
  bit     drv_preload;
  longint stall_cycles;

  class exp_re_c;
    logic [30:0] tag;
    int gen;
    int bundle;
    logic [15:0] flags;
    logic [48*MAX_LAYERS-1:0] part;
    logic [META_MAX_W-1:0] meta;
    longint accept_cycle;
  endclass

  exp_re_c exp_q[$];

  function automatic logic [15:0] map_bundle_flags(logic [15:0] bf);
    logic [15:0] f = '0;
    f[FL_EST_SAT]    = bf[BF_EST_SAT];
    f[FL_ILL_COND]   = bf[BF_ILL_COND];
    f[FL_NEAR_SING]  = bf[BF_NEAR_SING];
    f[FL_WEIGHT_SAT] = bf[BF_WEIGHT_SAT];
    return f;
  endfunction

  function automatic exp_re_c expect_re(re_c r);
    exp_re_c e = new();
    logic [15:0] noload_mask = (16'd1 << FL_NO_WEIGHTS) | (16'd1 << FL_FRAMING) | (16'd1 << FL_RANGE);
    e.tag    = r.tag;
    e.gen    = r.gen;
    e.bundle = r.bundle;
    e.flags  = r.flags;
    e.part   = '0;
    e.meta   = '0;
    if ((r.flags & noload_mask) == 0) begin
      int key = bundle_key(r.gen, r.bundle);
      int status = bundles.exists(key) ? bundles[key].status : LD_MISMATCH;
      case (status)
        LD_OK: begin
          int pre[];
          int pim[];
          bundle_c b = bundles[key];
          model_detect(b, r, 0, NKR_ANTENNAS, L, pre, pim);
          for (int l = 0; l < L; l++) begin
            e.part[48*l+:24]    = pre[l][23:0];
            e.part[48*l+24+:24] = pim[l][23:0];
          end
          e.meta  = b.meta;
          e.flags = e.flags | map_bundle_flags(b.bundle_flags());
        end
        LD_INVALID: e.flags[FL_INVALID] = 1'b1;
        default:    e.flags[FL_GEN_MISM] = 1'b1;
      endcase
    end
    return e;
  endfunction

  task automatic drive_beat();
    if (drv_active) begin
      ing_dat_valid  <= 1'b1;
      ing_dat_data   <= drv_re.beat_data(drv_beat, 0);
      ing_dat_beat   <= drv_beat[NBW-1:0];
      ing_dat_last   <= drv_beat == NB - 1;
      ing_dat_tag    <= drv_re.tag;
      ing_dat_gen    <= drv_re.gen[18:0];
      ing_dat_bundle <= drv_re.bundle[7:0];
      ing_dat_flags  <= drv_re.beat_flags[drv_beat];
    end else begin
      ing_dat_valid <= 1'b0;
      ing_dat_data  <= 'x;
      ing_dat_flags <= 'x;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (!drv_preload) begin
        drv_active = 1'b0;
        drv_beat   = 0;
      end else if (!drv_active && send_q.size() != 0) begin
        drv_re         = send_q.pop_front();
        drv_active     = 1'b1;
        drv_beat       = 0;
        drv_next_start = cyc + longint'(drv_interval);
      end
      drive_beat();
    end else begin
      if (ing_dat_valid && !mac_dat_ready) stall_cycles++;
      if (ing_dat_valid && mac_dat_ready) begin
        if (drv_beat == NB - 1) begin
          automatic exp_re_c e = expect_re(drv_re);
          e.accept_cycle = cyc;
          exp_q.push_back(e);
          drv_active = 1'b0;
        end else begin
          drv_beat++;
        end
      end
      if (!drv_active && send_q.size() != 0 && cyc >= drv_next_start) begin
        drv_re         = send_q.pop_front();
        drv_active     = 1'b1;
        drv_beat       = 0;
        drv_next_start = cyc + longint'(drv_interval) + longint'(drv_re.gap);
      end
      drive_beat();
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  int res_count;
  int meta_seen;
  int sat_events;
  int sat_expected_events;
  int mism_events;
  int budget_max;
  int budget_count;
  int budget_over;
  bit budget_enforce;

  always @(posedge clk) begin
    if (monitor_on && mac_re_valid) begin
      if (exp_q.size() == 0) begin
        error("result without an RE");
      end else begin
        automatic exp_re_c e = exp_q.pop_front();
        res_count++;
        if (mac_re_tag !== e.tag || mac_re_gen !== e.gen[18:0] || mac_re_bundle !== e.bundle[7:0])
          error($sformatf(
                "RE id: got tag %h gen %0d bundle %0d, expected tag %h gen %0d bundle %0d",
                mac_re_tag,
                mac_re_gen,
                mac_re_bundle,
                e.tag,
                e.gen,
                e.bundle
                ));
        if (mac_re_flags !== e.flags)
          error($sformatf(
                "RE %h gen %0d bundle %0d flags %h, expected %h",
                e.tag,
                e.gen,
                e.bundle,
                mac_re_flags,
                e.flags
                ));
        if (mac_re_meta !== e.meta[META_W-1:0]) error($sformatf("RE %h meta differs", e.tag));
        if (mac_re_part !== e.part[48*L-1:0])
          error($sformatf("RE %h gen %0d bundle %0d partials differ", e.tag, e.gen, e.bundle));
      end
    end
  end

  // Weights in place and metadata, checked when the bundle completes
  always @(posedge clk) begin
    if (monitor_on && wgen_meta_valid) begin
      automatic slot_c s;
      automatic gen_bundle_c g;
      meta_seen++;
      if (!slots.exists(int'(wgen_meta_slot))) begin
        error($sformatf("metadata for unknown slot %0d", wgen_meta_slot));
      end else begin
        s = slots[int'(wgen_meta_slot)];
        g = gbs[bundle_key(s.gen, s.bundle)];
        g.checked = 1'b1;
        if (g.kind == K_VALID && g.sat) sat_expected_events++;
        if (wgen_meta_state_valid !== (g.kind == K_VALID))
          error($sformatf("bundle %0d marked %0d", g.bundle, wgen_meta_state_valid));
        if (wgen_meta_data !== g.meta[META_W-1:0])
          error($sformatf(
                "bundle %0d metadata differs: %h expected %h",
                g.bundle,
                wgen_meta_data[META_W-1:META_W-32],
                g.meta[META_W-1:META_W-32]
                ));
        if (g.kind == K_VALID) begin
          automatic int bad = 0;
          for (int a = 0; a < NKR_ANTENNAS; a++) begin
            for (int l = 0; l < L; l++) begin
              if (s.row_re[a][l] != g.det.wre[l][a] || s.row_im[a][l] != g.det.wim[l][a]) begin
                if (bad < 3)
                  error($sformatf(
                        "bundle %0d antenna %0d layer %0d weight %0d,%0d expected %0d,%0d",
                        g.bundle,
                        a,
                        l,
                        s.row_re[a][l],
                        s.row_im[a][l],
                        g.det.wre[l][a],
                        g.det.wim[l][a]
                        ));
                bad++;
              end
            end
          end
          begin
            automatic int lat = int'(cyc - g.last_beat_cycle);
            budget_count++;
            if (lat > budget_max) budget_max = lat;
            if (budget_enforce && lat > BUDGET) begin
              budget_over++;
              error($sformatf(
                    "bundle %0d weights valid %0d cycles after its last inverse beat", g.bundle, lat
                    ));
            end
          end
        end else if (s.writes != 0) begin
          error($sformatf("invalid bundle %0d was written", g.bundle));
        end
      end
    end
    if (monitor_on && wgen_cnt[6]) sat_events++;
    if (monitor_on && wgen_err[12]) mism_events++;
    if (monitor_on && wgen_cnt[6] !== wgen_err[11]) error("saturation count and error differ");
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int next_sc = 0;

  function automatic re_c make_re(int gen, int bundle, logic [15:0] flags, int gap);
    re_c r = new(NKR_ANTENNAS);
    r.gen = gen;
    r.bundle = bundle;
    r.tag = {next_sc[11:0], 10'd9, 5'd1, 4'd3};
    next_sc = (next_sc + 1) % 3276;
    r.flags = flags;
    r.gap = gap;
    r.randomize_samples();
    foreach (r.beat_flags[b]) r.beat_flags[b] = flags;
    return r;
  endfunction

  task automatic queue_res(int gen, int bundle, int count, int gap);
    for (int k = 0; k < count; k++) send_q.push_back(make_re(gen, bundle, 16'd0, gap));
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_drain(int limit, string phase);
    int n = 0;
    while ((inv_q.size() != 0 || inv_active || send_q.size() != 0 || drv_active || exp_q.size() != 0
            || u_wgen.u_in.wgen_busy_q != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit)
      error($sformatf(
            "%s did not drain: %0d beats, %0d REs to send, %0d results due",
            phase,
            inv_q.size(),
            send_q.size(),
            exp_q.size()
            ));
    wait_cycles(30);
  endtask

  task automatic check_bundles(string phase);
    foreach (gbs[k]) begin
      gen_bundle_c g = gbs[k];
      if ((g.kind == K_VALID || g.kind == K_INVALID || g.kind == K_SHORT || g.kind == K_LONG)
          && !g.checked)
        error($sformatf("%s: bundle gen %0d bundle %0d never completed", phase, g.gen, g.bundle));
    end
    foreach (slots[k]) begin
      if (slots[k].readers != 0) error($sformatf("%s: slot %0d left with a reader", phase, k));
    end
  endtask

  int seed;
  int gen;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_name = $sformatf("tb_wgen A%0d L%0d seed %0d", NKR_ANTENNAS, L, seed);
    rng_seed(seed);
    errors              = 0;
    cyc                 = 0;
    res_count           = 0;
    meta_seen           = 0;
    sat_events          = 0;
    sat_expected_events = 0;
    mism_events         = 0;
    budget_max          = 0;
    budget_count        = 0;
    budget_over         = 0;
    busy_percent        = 0;
    inv_percent         = 100;
    inv_preload         = 1'b0;
    drv_preload         = 1'b0;
    drv_interval        = LINE_INTERVAL;
    drv_next_start      = 0;
    stall_cycles        = 0;
    budget_enforce      = 1'b1;
    set_reset(1'b0);
    #1 set_reset(1'b1);
    wait_cycles(5);
    #1 set_reset(1'b0);

    // ------------------------------------------------------------------------
    // A: budget, one bundle at a time with a free store
    // ------------------------------------------------------------------------
    gen = next_gen;
    next_gen++;
    for (int b = 0; b < 4; b++) begin
      automatic gen_bundle_c g = make_bundle(gen, b, K_VALID, b == 3);
      queue_inverse(g, 0);
      wait_drain(20000, "budget");
    end
    $display("budget: %0d bundles, weights valid at most %0d cycles after the last inverse beat",
             budget_count, budget_max);

    // ------------------------------------------------------------------------
    // A2: budget at the 2-PRB bundle rate, with a third of the store cycles
    //     taken by estimate writes and Gram reads
    // ------------------------------------------------------------------------
    budget_max   = 0;
    budget_count = 0;
    busy_percent = 33;
    gen          = next_gen;
    next_gen++;
    for (int b = 0; b < 8; b++) begin
      automatic gen_bundle_c g = make_bundle(gen, b, K_VALID, 1'b0);
      queue_inverse(g, (b == 0) ? 0 : 96 - (1 + FB + L * RB));
    end
    wait_drain(40000, "paced budget");
    $display(
        "paced budget: %0d bundles every 96 cycles, store busy %0d%%, weights valid at most %0d cycles after the last inverse beat",
        budget_count, busy_percent, budget_max);

    // ------------------------------------------------------------------------
    // B: a stream of bundles at full rate with store contention, every kind,
    //    and detection of the same bundles while they are generated
    // ------------------------------------------------------------------------
    budget_enforce = 1'b0;
    budget_max     = 0;
    busy_percent   = 30;
    inv_percent    = 80;
    gen            = next_gen;
    next_gen++;
    for (int b = 0; b < 14; b++) begin
      automatic int kind = K_VALID;
      automatic int pick = rng_range(0, 9);
      if (pick == 0) kind = K_INVALID;
      else if (pick == 1) kind = K_NOSLOT;
      else if (pick == 2) kind = K_ABANDON;
      begin
        automatic gen_bundle_c g = make_bundle(gen, b, kind, rng_chance(20));
        if (kind != K_ABANDON) queue_inverse(g, rng_range(0, 20));
      end
    end
    // REs of an unknown generation, flagged REs, then every bundle
    queue_res(gen + 100, 0, 3, 0);
    send_q.push_back(make_re(gen, 0, 16'd1 << FL_NO_WEIGHTS, 0));
    send_q.push_back(make_re(gen, 0, 16'd1 << FL_RANGE, 0));
    for (int b = 0; b < 14; b++) queue_res(gen, b, 12, rng_chance(50) ? 0 : 4);
    drv_interval = LINE_INTERVAL;
    fork
      begin
        // The store gives up on abandoned bundles after a while
        wait_cycles(3000);
        foreach (gbs[k]) begin
          if (gbs[k].kind == K_ABANDON && gbs[k].gen == gen) slots[gbs[k].slot].state = ST_INVALID;
        end
      end
    join_none
    wait_drain(400000, "stream");
    wait_cycles(3000);
    check_bundles("stream");
    $display(
        "stream: %0d REs, %0d bundles completed, worst weight latency %0d cycles under contention, input stall cycles %0d",
        res_count, meta_seen, budget_max, stall_cycles);

    // ------------------------------------------------------------------------
    // C: detection at line rate on valid bundles while generation runs
    // ------------------------------------------------------------------------
    busy_percent = 10;
    inv_percent  = 100;
    gen          = next_gen;
    next_gen++;
    for (int b = 0; b < 6; b++) begin
      automatic gen_bundle_c g = make_bundle(gen, b, K_VALID, 1'b0);
      queue_inverse(g, 0);
    end
    wait_drain(100000, "weights ahead");
    stall_cycles = 0;
    begin
      automatic int gen_next = next_gen;
      next_gen++;
      for (int b = 0; b < 6; b++) begin
        automatic gen_bundle_c g = make_bundle(gen_next, b, K_VALID, 1'b0);
        queue_inverse(g, 30);
      end
      for (int b = 0; b < 6; b++) queue_res(gen, b, 24, 0);
    end
    wait_drain(200000, "shared array");
    $display("shared array: input stall cycles %0d while weights were generated", stall_cycles);
    if (stall_cycles != 0) error("detection of valid bundles stalled the input");

    // ------------------------------------------------------------------------
    // D: reset in mid-traffic, then traffic in the first cycle after reset
    // ------------------------------------------------------------------------
    gen = next_gen;
    next_gen++;
    for (int b = 0; b < 6; b++) begin
      automatic gen_bundle_c g = make_bundle(gen, b, K_VALID, 1'b0);
      queue_inverse(g, 0);
      queue_res(gen, b, 12, 0);
    end
    wait_cycles(rng_range(100, 400));
    #3 set_reset(1'b1);
    inv_q.delete();
    send_q.delete();
    exp_q.delete();
    store_clear();
    gbs.delete();
    wait_cycles(3);
    gen = next_gen;
    next_gen++;
    for (int b = 0; b < 4; b++) begin
      automatic gen_bundle_c g = make_bundle(gen, b, K_VALID, 1'b0);
      queue_inverse(g, 0);
      queue_res(gen, b, 12, 0);
    end
    inv_preload    = 1'b1;
    drv_preload    = 1'b1;
    drv_next_start = 0;
    wait_cycles(2);
    @(negedge clk);
    set_reset(1'b0);
    inv_preload = 1'b0;
    drv_preload = 1'b0;
    wait_drain(200000, "after reset");
    check_bundles("after reset");

    // ------------------------------------------------------------------------
    // E: inverse frames cut short or running long among valid ones. Each
    //    such bundle ends invalid with nothing written, and the next frame
    //    starts in step.
    // ------------------------------------------------------------------------
    begin
      automatic int shorts = 0;
      automatic int longs = 0;
      gen          = next_gen;
      next_gen++;
      busy_percent = 20;
      inv_percent  = 90;

      // These frames break the rule that the checker asserts for inv
      $assertoff(0, tb_wgen.u_wgen.u_wgen_chk.a_inverse_framing);
      for (int b = 0; b < 16; b++) begin
        automatic int kind = K_VALID;
        automatic int pick = rng_range(0, 3);
        if (pick == 1) kind = K_SHORT;
        else if (pick == 2) kind = K_LONG;
        shorts += int'(kind == K_SHORT);
        longs += int'(kind == K_LONG);
        begin
          automatic gen_bundle_c g = make_bundle(gen, b, kind, 1'b0);
          queue_inverse(g, rng_range(0, 10));
        end
      end
      for (int b = 0; b < 16; b++) queue_res(gen, b, 6, 0);
      wait_drain(200000, "frame length");
      $asserton(0, tb_wgen.u_wgen.u_wgen_chk.a_inverse_framing);
      check_bundles("frame length");
      $display("frame length: %0d short and %0d long inverse frames among 16 bundles", shorts,
               longs);
    end

    // ------------------------------------------------------------------------
    // Summary
    // ------------------------------------------------------------------------
    if (u_wst.protocol_errors != 0)
      error($sformatf("%0d store protocol errors", u_wst.protocol_errors));
    if (sat_bundles == 0) error("no bundle saturated a weight");
    if (sat_events != sat_expected_events)
      error($sformatf(
            "%0d saturation events for %0d saturated bundles", sat_events, sat_expected_events));
    $display("events: %0d weight saturation pulses, %0d generation mismatches, %0d results",
             sat_events, mism_events, res_count);
    $display("mu extremes sent: %0d at +(2^19 - 1), %0d at -(2^19 - 1)", mu_pos_max_sent,
             mu_neg_max_sent);
    if (mu_pos_max_sent == 0 || mu_neg_max_sent == 0) error("a mu extreme was never sent");
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cyc > 3_000_000) begin
      $display("FAIL %s: watchdog", test_name);
      $finish;
    end
  end

endmodule
