// ============================================================================
// tb_mac.sv  Unit test of the CMAC array
// ============================================================================

// Testbench agents keep their state in blocking variables inside clocked
// processes, which is safe because no other process reads it in that step.
/* verilator lint_off BLKSEQ */

module tb_mac
  import tb_mac_pkg::*;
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
  localparam int LINE_INTERVAL = (NB > 4) ? NB : 4;

  // ==========================================================================
  // Clock, reset, bookkeeping
  // ==========================================================================
  logic clk;
  logic rst_n;
  logic monitor_on;

  // Monitors follow reset through their own copy, because the reset net
  // itself is only used asynchronously
  task automatic set_reset(bit active);
    rst_n      = !active;
    monitor_on = !active;
  endtask
  longint cyc;
  int errors;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cyc <= cyc + 1;

  task automatic error(string message);
    if (errors < 20) $display("ERROR at cycle %0d: %s", cyc, message);
    errors++;
  endtask

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                     ing_dat_valid;
  logic                     mac_dat_ready;
  logic [            511:0] ing_dat_data;
  logic [          NBW-1:0] ing_dat_beat;
  logic                     ing_dat_last;
  logic [             30:0] ing_dat_tag;
  logic [              7:0] ing_dat_bundle;
  logic [             18:0] ing_dat_gen;
  logic [             15:0] ing_dat_flags;
  logic [             43:0] ing_dat_snap;
  logic                     mac_re_valid;
  logic [         48*L-1:0] mac_re_part;
  logic [             30:0] mac_re_tag;
  logic [             18:0] mac_re_gen;
  logic [              7:0] mac_re_bundle;
  logic [             15:0] mac_re_flags;
  logic [             43:0] mac_re_snap;
  logic [       META_W-1:0] mac_re_meta;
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
  logic                     dl_mac_ld_valid;
  logic                     mac_dl_ld_ready;
  logic [             18:0] dl_mac_ld_gen;
  logic [              7:0] dl_mac_ld_bundle;
  logic                     mac_dl_ld_set;
  logic                     mac_wgen_dl_valid;
  logic                     wgen_mac_dl_ready;
  logic [             18:0] mac_wgen_dl_gen;
  logic [              7:0] mac_wgen_dl_bundle;
  logic                     mac_wgen_dl_set;
  logic                     wgen_mac_dl_done;
  logic                     wgen_mac_dl_set;
  logic [              1:0] wgen_mac_dl_status;
  logic                     mac_dl_ld_done;
  logic [              1:0] mac_dl_ld_status;
  logic                     mac_dl_lost;
  logic                     mac_dl_lost_set;
  logic                     dl_mac_free;
  logic                     dl_mac_free_set;
  logic                     dl_mac_valid;
  logic                     mac_dl_ready;
  logic [          NBW-1:0] dl_mac_beat;
  logic                     dl_mac_set;
  logic                     dl_mac_zero;
  logic [ LANES*WORD_W-1:0] dl_mac_sym;
  logic [             47:0] dl_mac_user;
  logic                     mac_dl_valid;
  logic [          NBW-1:0] mac_dl_beat;
  logic [             47:0] mac_dl_user;
  logic [2*SUM_W*LANES-1:0] mac_dl_sum;

  nkr_mac #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_dut (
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

  // ==========================================================================
  // 128 antennas against two 64-antenna arrays (default build only)
  // ==========================================================================
  // Four layers keep the extra arrays small; the rounding of a beat does not
  // depend on the layer count.
  bit split_done;
  int split_errors;

  generate
    if (NKR_ANTENNAS == 64) begin : g_split
      tb_mac_split #(
          .LAYERS(4)
      ) u_split (
          .clk         (clk),
          .split_done  (split_done),
          .split_errors(split_errors)
      );
    end else begin : g_no_split
      assign split_done   = 1'b1;
      assign split_errors = 0;
    end
  endgenerate

  // ==========================================================================
  // Load responder
  // ==========================================================================
  int load_ready_percent;
  int load_gap_percent;
  int loads_taken;
  int dl_loads_taken;
  logic loader_idle;
  logic dl_loader_idle;
  logic ul_quad_valid;
  logic ul_quad_set;
  logic [QW-1:0] ul_quad_idx;
  logic [4*L*WORD_W-1:0] ul_quad_data;
  logic dl_quad_valid;
  logic dl_quad_set;
  logic [QW-1:0] dl_quad_idx;
  logic [4*L*WORD_W-1:0] dl_quad_data;
  logic dl_meta_valid;
  logic dl_meta_set;
  logic [META_W-1:0] dl_meta_data;

  tb_mac_loader #(
      .ANTS  (NKR_ANTENNAS),
      .LAYERS(L),
      .BASE  (0)
  ) u_loader (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready_percent      (load_ready_percent),
      .gap_percent        (load_gap_percent),
      .hold               (1'b0),
      .mac_wgen_ld_valid  (mac_wgen_ld_valid),
      .wgen_mac_ld_ready  (wgen_mac_ld_ready),
      .mac_wgen_ld_gen    (mac_wgen_ld_gen),
      .mac_wgen_ld_bundle (mac_wgen_ld_bundle),
      .mac_wgen_ld_set    (mac_wgen_ld_set),
      .wgen_mac_quad_valid(ul_quad_valid),
      .wgen_mac_quad_set  (ul_quad_set),
      .wgen_mac_quad_idx  (ul_quad_idx),
      .wgen_mac_quad_data (ul_quad_data),
      .wgen_mac_meta_valid(wgen_mac_meta_valid),
      .wgen_mac_meta_set  (wgen_mac_meta_set),
      .wgen_mac_meta_data (wgen_mac_meta_data),
      .wgen_mac_ld_done   (wgen_mac_ld_done),
      .wgen_mac_ld_set    (wgen_mac_ld_set),
      .wgen_mac_ld_status (wgen_mac_ld_status),
      .loads_taken        (loads_taken),
      .idle               (loader_idle)
  );

  // The downlink loader holds its quads while the uplink loader is busy,
  // as the single store port would
  tb_mac_loader #(
      .ANTS  (NKR_ANTENNAS),
      .LAYERS(L),
      .BASE  (0)
  ) u_dl_loader (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready_percent      (load_ready_percent),
      .gap_percent        (load_gap_percent),
      .hold               (!loader_idle),
      .mac_wgen_ld_valid  (mac_wgen_dl_valid),
      .wgen_mac_ld_ready  (wgen_mac_dl_ready),
      .mac_wgen_ld_gen    (mac_wgen_dl_gen),
      .mac_wgen_ld_bundle (mac_wgen_dl_bundle),
      .mac_wgen_ld_set    (mac_wgen_dl_set),
      .wgen_mac_quad_valid(dl_quad_valid),
      .wgen_mac_quad_set  (dl_quad_set),
      .wgen_mac_quad_idx  (dl_quad_idx),
      .wgen_mac_quad_data (dl_quad_data),
      .wgen_mac_meta_valid(dl_meta_valid),
      .wgen_mac_meta_set  (dl_meta_set),
      .wgen_mac_meta_data (dl_meta_data),
      .wgen_mac_ld_done   (wgen_mac_dl_done),
      .wgen_mac_ld_set    (wgen_mac_dl_set),
      .wgen_mac_ld_status (wgen_mac_dl_status),
      .loads_taken        (dl_loads_taken),
      .idle               (dl_loader_idle)
  );

  assign wgen_mac_quad_valid = ul_quad_valid || dl_quad_valid;
  assign wgen_mac_quad_set   = dl_quad_valid ? dl_quad_set : ul_quad_set;
  assign wgen_mac_quad_idx   = dl_quad_valid ? dl_quad_idx : ul_quad_idx;
  assign wgen_mac_quad_data  = dl_quad_valid ? dl_quad_data : ul_quad_data;

  always @(posedge clk) begin
    if (ul_quad_valid && dl_quad_valid) error("both loaders wrote a quad in one cycle");
  end

  // A downlink load reaches wgen from a register in the cycle after the take,
  // and no second load is taken while it waits there
  logic dl_take_q;
  logic dl_wait_q;
  int   dl_held_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_take_q <= 1'b0;
      dl_wait_q <= 1'b0;
    end else begin
      dl_take_q <= dl_mac_ld_valid && mac_dl_ld_ready;
      dl_wait_q <= mac_wgen_dl_valid && !wgen_mac_dl_ready;
      if (dl_take_q != (mac_wgen_dl_valid && !dl_wait_q))
        error("downlink load not forwarded in the cycle after its take");
      if (mac_wgen_dl_valid && mac_dl_ld_ready) error("downlink load taken while one waits");
      if (mac_wgen_dl_valid && !wgen_mac_dl_ready) dl_held_cycles++;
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
  bit     drv_enable;
  longint stall_cycles;
  int     res_accepted;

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

  // Expected result of an RE from the bundle table and the architecture model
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
      bundle_c b = bundles[bundle_key(r.gen, r.bundle)];
      case (b.status)
        LD_OK: begin
          int pre[];
          int pim[];
          model_detect(b, r, 0, NKR_ANTENNAS, L, pre, pim);
          for (int l = 0; l < L; l++) begin
            e.part[48*l+:24]    = pre[l][23:0];
            e.part[48*l+24+:24] = pim[l][23:0];
          end
          e.meta  = b.meta;
          e.flags = e.flags | map_bundle_flags(b.bundle_flags());
        end
        LD_INVALID:  e.flags[FL_INVALID] = 1'b1;
        LD_MISMATCH: e.flags[FL_GEN_MISM] = 1'b1;
        default:     ;
      endcase
    end
    return e;
  endfunction

  bit drv_preload;

  task automatic drive_beat();
    if (drv_active) begin
      ing_dat_valid  <= 1'b1;
      ing_dat_data   <= drv_re.beat_data(drv_beat, 0);
      ing_dat_beat   <= drv_beat[NBW-1:0];
      ing_dat_last   <= drv_beat == NB - 1;
      ing_dat_tag    <= drv_re.tag;
      ing_dat_snap   <= {drv_re.tag[12:0], drv_re.tag};
      ing_dat_gen    <= drv_re.gen[18:0];
      ing_dat_bundle <= drv_re.bundle[7:0];
      ing_dat_flags  <= drv_re.beat_flags[drv_beat];
    end else begin
      ing_dat_valid <= 1'b0;
      ing_dat_data  <= 'x;
      ing_dat_flags <= 'x;
    end
  endtask

  // With drv_preload the first RE is already presented while reset is low,
  // so it waits on mac_dat_ready in the first cycle after reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (!drv_preload) begin
        drv_active = 1'b0;
        drv_beat   = 0;
      end else if (!drv_active && drv_enable && send_q.size() != 0) begin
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
          automatic exp_re_c e;
          drv_re.accept_cycle = cyc;
          e = expect_re(drv_re);
          e.accept_cycle = cyc;
          exp_q.push_back(e);
          res_accepted++;
          drv_active = 1'b0;
        end else begin
          drv_beat++;
        end
      end
      if (!drv_active && drv_enable && send_q.size() != 0 && cyc >= drv_next_start) begin
        drv_re         = send_q.pop_front();
        drv_active     = 1'b1;
        drv_beat       = 0;
        drv_next_start = cyc + longint'(drv_interval) + longint'(drv_re.gap);
      end
      drive_beat();
    end
  end

  // ==========================================================================
  // Detection results
  // ==========================================================================
  longint lat_min;
  longint lat_max;
  longint lat_sum;
  int     lat_count;
  int     res_count;

  always @(posedge clk) begin
    if (monitor_on && mac_re_valid) begin
      if (exp_q.size() == 0) begin
        error("result without an RE");
      end else begin
        automatic exp_re_c e = exp_q.pop_front();
        automatic longint  lat = cyc - e.accept_cycle;
        res_count++;
        lat_sum += lat;
        lat_count++;
        if (lat < lat_min) lat_min = lat;
        if (lat > lat_max) lat_max = lat;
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
        if (mac_re_snap !== {e.tag[12:0], e.tag})
          error($sformatf("RE %h snapshot %h not passed through", e.tag, mac_re_snap));
        if (mac_re_flags !== e.flags)
          error($sformatf("RE %h flags %h, expected %h", e.tag, mac_re_flags, e.flags));
        if (mac_re_meta !== e.meta[META_W-1:0]) error($sformatf("RE %h meta differs", e.tag));
        for (int l = 0; l < L; l++) begin
          if (mac_re_part[48*l+:48] !== e.part[48*l+:48])
            error($sformatf(
                  "RE %h layer %0d: part %h, expected %h",
                  e.tag,
                  l,
                  mac_re_part[48*l+:48],
                  e.part[48*l+:48]
                  ));
        end
      end
    end
  end

  // ==========================================================================
  // Weight-generation rows (plays wgen)
  // ==========================================================================
  class gen_job_c;
    int mu_re[] [];
    int mu_im[] [];
    int gsh  [];
    int u_re [] [];
    int u_im [] [];
    int rows;

    function new(int rows_in, bit force_sat);
      rows  = rows_in;
      mu_re = new[L];
      mu_im = new[L];
      gsh   = new[L];
      for (int l = 0; l < L; l++) begin
        mu_re[l] = new[L];
        mu_im[l] = new[L];
        for (int j = 0; j < L; j++) begin
          mu_re[l][j] = rng_w20(1'b1);
          mu_im[l][j] = rng_w20(1'b1);
        end
        gsh[l] = force_sat ?
            rng_range(0, 26) : (rng_chance(10) ? rng_range(0, 127) : rng_range(28, 42));
      end
      u_re = new[rows];
      u_im = new[rows];
      for (int r = 0; r < rows; r++) begin
        u_re[r] = new[L];
        u_im[r] = new[L];
        for (int j = 0; j < L; j++) begin
          u_re[r][j] = rng_w18(1'b0);
          u_im[r][j] = rng_w18(1'b0);
        end
      end
    endfunction
  endclass

  class exp_col_c;
    logic [L*WORD_W-1:0] data;
    logic [L-1:0] sat;
  endclass

  typedef enum int {
    G_IDLE,
    G_MU,
    G_ROWS
  } gen_state_e;

  gen_job_c   gen_q           [$];
  gen_job_c   gj;
  gen_state_e gstate;
  int         gj_row;
  int         gj_mu;
  int         row_percent;
  exp_col_c   col_q           [$];
  int         cols_checked;
  int         sat_cols;
  int         mu_pos_max_sent;
  int         mu_neg_max_sent;

  function automatic logic [LANES*WORD_W-1:0] pack_lanes(int re[], int im[]);
    logic [LANES*WORD_W-1:0] v = '0;
    for (int j = 0; j < L; j++) v[WORD_W*j+:WORD_W] = word(re[j], im[j]);
    return v;
  endfunction

  function automatic logic [LANES*MU_CW-1:0] pack_mu(int re[], int im[]);
    logic [LANES*MU_CW-1:0] v = '0;
    for (int j = 0; j < L; j++) v[MU_CW*j+:MU_CW] = mu_word(re[j], im[j]);
    return v;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gstate = G_IDLE;
      wgen_mac_mu_valid  <= 1'b0;
      wgen_mac_row_valid <= 1'b0;
    end else begin
      wgen_mac_mu_valid <= 1'b0;
      if (gstate == G_ROWS && wgen_mac_row_valid && mac_wgen_row_ready) begin
        automatic exp_col_c c = new();
        automatic int a_re[];
        automatic int a_im[];
        automatic bit sat[];
        model_column(gj.mu_re, gj.mu_im, gj.gsh, gj.u_re[gj_row], gj.u_im[gj_row], L, a_re, a_im,
                     sat);
        for (int l = 0; l < L; l++) begin
          c.data[WORD_W*l+:WORD_W] = word(a_re[l], a_im[l]);
          c.sat[l] = sat[l];
        end
        col_q.push_back(c);
        gj_row++;
        if (gj_row == gj.rows) gstate = G_IDLE;
      end
      // mu of the next job goes in the cycle right after the last row
      if (gstate == G_IDLE && gen_q.size() != 0) begin
        gj     = gen_q.pop_front();
        gj_mu  = 0;
        gj_row = 0;
        gstate = G_MU;
      end
      case (gstate)
        G_MU: begin
          wgen_mac_row_valid <= 1'b0;
          wgen_mac_mu_valid  <= 1'b1;
          wgen_mac_mu_row    <= gj_mu[LW-1:0];
          wgen_mac_mu_data   <= pack_mu(gj.mu_re[gj_mu], gj.mu_im[gj_mu]);
          wgen_mac_mu_gsh    <= gj.gsh[gj_mu][6:0];
          for (int k = 0; k < L; k++) begin
            mu_pos_max_sent += int'(gj.mu_re[gj_mu][k] == MU_MAX) + int'(gj.mu_im[gj_mu][k] == MU_MAX);
            mu_neg_max_sent += int'(gj.mu_re[gj_mu][k] == -MU_MAX)
                + int'(gj.mu_im[gj_mu][k] == -MU_MAX);
          end
          gj_mu++;
          if (gj_mu == L) gstate = G_ROWS;
        end
        G_ROWS: begin
          if (!wgen_mac_row_valid || mac_wgen_row_ready) begin
            wgen_mac_row_valid <= rng_chance(row_percent);
          end
          wgen_mac_row_data <= pack_lanes(gj.u_re[gj_row], gj.u_im[gj_row]);
        end
        default: wgen_mac_row_valid <= 1'b0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (monitor_on && mac_wgen_col_valid) begin
      if (col_q.size() == 0) begin
        error("weight column without a row");
      end else begin
        automatic exp_col_c c = col_q.pop_front();
        cols_checked++;
        if (|c.sat) sat_cols++;
        if (mac_wgen_col_data !== c.data)
          error($sformatf(
                "weight column %0d differs: %h expected %h", cols_checked, mac_wgen_col_data, c.data
                ));
        if (mac_wgen_col_sat !== c.sat)
          error($sformatf(
                "weight column %0d saturation %b expected %b", cols_checked, mac_wgen_col_sat, c.sat
                ));
      end
    end
  end

  // ==========================================================================
  // Precoding beats (plays dl)
  // ==========================================================================
  class dl_beat_c;
    int key;
    int beat;
    logic [47:0] user;
    int s_re[];
    int s_im[];
    bit check;
    logic [2*SUM_W*LANES-1:0] sum;
  endclass

  typedef enum int {
    P_IDLE,
    P_REQ,
    P_WAIT,
    P_ISSUE
  } dl_state_e;

  dl_beat_c  dl_q          [$];
  dl_beat_c  dl_exp_q      [$];
  dl_beat_c  run_beats     [$];
  dl_state_e pstate;
  bundle_c   run_bundle;
  logic      run_set;
  bit        run_zero;
  int        dl_percent;
  int        dl_checked;
  int        dl_lost;
  int        dl_zero_beats;

  // The model holds one set, the set of its run
  assign dl_mac_free_set = run_set;

  // x_a = sum_l a_la * s_l for the antennas of the beat
  function automatic logic [2*SUM_W*LANES-1:0] model_precode(bundle_c b, dl_beat_c d);
    logic [2*SUM_W*LANES-1:0] v;
    for (int i = 0; i < LANES; i++) begin
      longint x_re = 0;
      longint x_im = 0;
      int a = 16 * d.beat + i;
      for (int l = 0; l < L; l++) begin
        x_re += longint'(b.wre[l][a]) * d.s_re[l] - longint'(b.wim[l][a]) * d.s_im[l];
        x_im += longint'(b.wre[l][a]) * d.s_im[l] + longint'(b.wim[l][a]) * d.s_re[l];
      end
      v[2*SUM_W*i+:SUM_W]       = x_re[SUM_W-1:0];
      v[2*SUM_W*i+SUM_W+:SUM_W] = x_im[SUM_W-1:0];
    end
    return v;
  endfunction

  // One run is the beats of consecutive REs of one bundle. It asks for a
  // set, waits for the load, issues its beats and frees the set, and asks
  // again after losing the set to an uplink load.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_mac_ld_valid <= 1'b0;
      dl_mac_valid    <= 1'b0;
      dl_mac_free     <= 1'b0;
      pstate = P_IDLE;
      run_beats.delete();
    end else begin
      dl_mac_free <= 1'b0;
      if (dl_mac_ld_valid && mac_dl_ld_ready) begin
        run_set = mac_dl_ld_set;
        pstate  = P_WAIT;
      end
      if (dl_mac_valid && mac_dl_ready) begin
        automatic dl_beat_c d = run_beats.pop_front();
        if (d.check) d.sum = run_zero ? '0 : model_precode(run_bundle, d);
        if (run_zero) dl_zero_beats++;
        dl_exp_q.push_back(d);
        if (run_beats.size() == 0) begin
          if (!run_zero) dl_mac_free <= 1'b1;
          pstate = P_IDLE;
        end
      end
      if (pstate == P_WAIT && mac_dl_ld_done) begin
        run_zero = mac_dl_ld_status != 2'(LD_OK);
        pstate   = P_ISSUE;
      end else if (pstate == P_ISSUE && mac_dl_lost) begin
        dl_lost++;
        pstate = P_REQ;
      end
      if (pstate == P_IDLE && dl_q.size() != 0 && rng_chance(dl_percent)) begin
        automatic int key = dl_q[0].key;
        while (dl_q.size() != 0 && dl_q[0].key == key) run_beats.push_back(dl_q.pop_front());
        run_bundle = bundles[key];
        pstate     = P_REQ;
      end
      dl_mac_ld_valid  <= pstate == P_REQ;
      dl_mac_ld_gen    <= 19'(run_bundle == null ? 0 : run_bundle.gen);
      dl_mac_ld_bundle <= 8'(run_bundle == null ? 0 : run_bundle.bundle);
      dl_mac_valid     <= pstate == P_ISSUE;
      if (pstate == P_ISSUE) begin
        dl_mac_beat <= run_beats[0].beat[NBW-1:0];
        dl_mac_set  <= run_set;
        dl_mac_zero <= run_zero;
        dl_mac_user <= run_beats[0].user;
        dl_mac_sym  <= pack_lanes(run_beats[0].s_re, run_beats[0].s_im);
      end
    end
  end

  always @(posedge clk) begin
    if (monitor_on && mac_dl_valid) begin
      if (dl_exp_q.size() == 0) begin
        error("precoding output without a beat");
      end else begin
        automatic dl_beat_c d = dl_exp_q.pop_front();
        dl_checked++;
        if (mac_dl_user !== d.user || mac_dl_beat !== d.beat[NBW-1:0])
          error($sformatf(
                "precoding beat order: user %h beat %0d, expected %h %0d",
                mac_dl_user,
                mac_dl_beat,
                d.user,
                d.beat
                ));
        if (d.check && mac_dl_sum !== d.sum)
          error($sformatf("precoding sums of beat %0d user %h differ", d.beat, d.user));
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int next_gen = 1;
  int next_sc = 0;

  // One generation of bundles with the given load behaviour
  function automatic int make_generation(int count, int bad_percent, int wait_percent);
    int gen = next_gen;
    next_gen++;
    for (int b = 0; b < count; b++) begin
      bundle_c bb = new(gen, b, L, NKR_ANTENNAS);
      bb.randomize_weights(14, 30);
      if (rng_chance(bad_percent)) bb.status = rng_chance(50) ? LD_INVALID : LD_MISMATCH;
      if (rng_chance(wait_percent)) bb.delay = rng_range(30, 300);
      bundles[bundle_key(gen, b)] = bb;
    end
    return gen;
  endfunction

  function automatic re_c make_re(int gen, int bundle, logic [15:0] flags, int gap);
    re_c r = new(NKR_ANTENNAS);
    r.gen = gen;
    r.bundle = bundle;
    r.tag = {next_sc[11:0], 10'd7, 5'd3, 4'd5};
    next_sc = (next_sc + 1) % 3276;
    r.flags = flags;
    r.gap = gap;
    r.randomize_samples();
    // Spread each flag over a random nonempty subset of the beats
    for (int f = 0; f < 16; f++) begin
      if (flags[f]) begin
        bit any = 1'b0;
        for (int b = 0; b < NB; b++) begin
          if (rng_chance(50)) begin
            r.beat_flags[b][f] = 1'b1;
            any = 1'b1;
          end
        end
        if (!any) r.beat_flags[rng_range(0, NB-1)][f] = 1'b1;
      end
    end
    return r;
  endfunction

  // A symbol over the bundles of a generation, with out-of-range REs at the
  // edges and occasional flagged REs inside runs
  task automatic make_symbol(int gen, int bundles_used, int prbs_lo, int prbs_hi, int flag_percent,
                             int short_percent, int gap_lo, int gap_hi);
    int margin = rng_range(0, 3);
    for (int k = 0; k < margin; k++) send_q.push_back(make_re(gen, 0, 16'd1 << FL_RANGE, 0));
    for (int b = 0; b < bundles_used; b++) begin
      int n = 12 * rng_range(prbs_lo, prbs_hi);
      if (rng_chance(short_percent)) n = rng_range(1, 5);
      for (int k = 0; k < n; k++) begin
        logic [15:0] flags = '0;
        if (rng_chance(flag_percent)) begin
          case (rng_range(
              0, 3
          ))
            0: flags[FL_NO_WEIGHTS] = 1'b1;
            1: flags[FL_FRAMING] = 1'b1;
            default: flags[FL_IN_SAT] = 1'b1;
          endcase
        end
        send_q.push_back(make_re(gen, b, flags, rng_range(gap_lo, gap_hi)));
      end
    end
    for (int k = 0; k < margin; k++) send_q.push_back(make_re(gen, 0, 16'd1 << FL_RANGE, 0));
  endtask

  // Rows that land exactly on and next to the saturation limits, with and
  // without a rounding carry: mu passes u_0 + m_l * u_1 through, gsh_l is 0
  // or 1, and u_0, u_1 walk a list of edge values. The mu extremes
  // +-(2^19 - 1) and -2^19 clamp unless u_1 is small.
  task automatic queue_edge_job();
    int edges[8] = '{131071, -131071, 65536, -65536, 65535, 1, -1, 0};
    int mu_edges[6] = '{1, 2, -131072, MU_MAX, -MU_MAX, -MU_MAX - 1};
    gen_job_c j = new(NKR_ANTENNAS, 1'b0);
    for (int l = 0; l < L; l++) begin
      for (int k = 0; k < L; k++) begin
        j.mu_re[l][k] = 0;
        j.mu_im[l][k] = 0;
      end
      j.mu_re[l][0] = 1;
      if (L > 1) j.mu_re[l][1] = mu_edges[l%6];
      j.gsh[l] = l % 2;
    end
    for (int r = 0; r < NKR_ANTENNAS; r++) begin
      for (int k = 0; k < L; k++) begin
        j.u_re[r][k] = 0;
        j.u_im[r][k] = 0;
      end
      j.u_re[r][0] = edges[r%8];
      j.u_im[r][0] = edges[(r/8)%8];
      if (L > 1) begin
        j.u_re[r][1] = edges[(r+3)%8];
        j.u_im[r][1] = edges[(r/2)%8];
      end
    end
    gen_q.push_back(j);
  endtask

  task automatic queue_gen_jobs(int jobs, int rows, bit force_sat);
    for (int k = 0; k < jobs; k++) begin
      gen_job_c j = new(rows, force_sat);
      gen_q.push_back(j);
    end
  endtask

  // REs over the bundles of a generation, a few REs a bundle
  task automatic queue_dl(int res, int gen, int count, bit check);
    for (int k = 0; k < res; k++) begin
      int key = bundle_key(gen, (k / 3) % count);
      int s_re[] = new[L];
      int s_im[] = new[L];
      for (int l = 0; l < L; l++) begin
        s_re[l] = rng_w18(1'b1);
        s_im[l] = rng_w18(1'b1);
      end
      for (int b = 0; b < NB; b++) begin
        dl_beat_c d = new();
        d.key   = key;
        d.beat  = b;
        d.user  = {16'hD1, 16'(k), 16'(b)};
        d.s_re  = s_re;
        d.s_im  = s_im;
        d.check = check;
        dl_q.push_back(d);
      end
    end
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_drain(int limit, string phase);
    int n = 0;
    while ((send_q.size() != 0 || drv_active || exp_q.size() != 0 || gen_q.size() != 0
            || gstate != G_IDLE || col_q.size() != 0 || dl_q.size() != 0 || pstate != P_IDLE
            || dl_exp_q.size() != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit)
      error($sformatf(
            "%s did not drain: %0d REs to send, %0d results due, %0d columns due",
            phase,
            send_q.size(),
            exp_q.size(),
            col_q.size()
            ));
    wait_cycles(20);
  endtask

  task automatic reset_phase_stats();
    stall_cycles = 0;
    lat_min = 1 << 30;
    lat_max = 0;
    lat_sum = 0;
    lat_count = 0;
  endtask

  task automatic flush_tb();
    send_q.delete();
    exp_q.delete();
    gen_q.delete();
    col_q.delete();
    dl_q.delete();
    dl_exp_q.delete();
  endtask

  int seed;
  int gen_a;
  int gen_b;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_name = $sformatf("tb_mac A%0d L%0d seed %0d", NKR_ANTENNAS, L, seed);
    rng_seed(seed);
    errors             = 0;
    cyc                = 0;
    res_count          = 0;
    res_accepted       = 0;
    cols_checked       = 0;
    sat_cols           = 0;
    mu_pos_max_sent    = 0;
    mu_neg_max_sent    = 0;
    dl_checked         = 0;
    load_ready_percent = 100;
    load_gap_percent   = 0;
    row_percent        = 100;
    dl_percent         = 100;
    drv_enable         = 1'b0;
    drv_interval       = LINE_INTERVAL;
    drv_next_start     = 0;
    dl_lost            = 0;
    dl_zero_beats      = 0;
    drv_preload        = 1'b0;
    stall_cycles       = 0;
    // A falling edge after time zero resets every flop, random start values included
    set_reset(1'b0);
    #1 set_reset(1'b1);
    wait_cycles(5);
    #1 set_reset(1'b0);

    // ------------------------------------------------------------------------
    // A: line rate across bundle switches, every load prompt
    // ------------------------------------------------------------------------
    reset_phase_stats();
    gen_a = make_generation(12, 0, 0);
    for (int s = 0; s < 3; s++) make_symbol(gen_a, 8, 1, 4, 3, 0, 0, 0);
    make_symbol(gen_a, 12, 1, 1, 0, 0, 0, 0);
    drv_interval = LINE_INTERVAL;
    drv_enable   = 1'b1;
    wait_drain(200000, "line rate");
    $display(
        "line rate: %0d REs, %0d loads, input stall cycles %0d, latency min %0d max %0d mean %0.1f",
        res_count, loads_taken, stall_cycles, lat_min, lat_max, real'(lat_sum) / real'(lat_count));
    if (stall_cycles != 0) error($sformatf("line rate lost %0d input cycles", stall_cycles));

    // ------------------------------------------------------------------------
    // B: WAIT, INVALID, MISMATCH, short runs, gaps and load backpressure
    // ------------------------------------------------------------------------
    reset_phase_stats();
    load_ready_percent = 60;
    load_gap_percent   = 20;
    gen_b              = make_generation(10, 30, 25);
    for (int s = 0; s < 3; s++) make_symbol(gen_b, 10, 1, 2, 10, 25, 0, 6);
    drv_interval = NB;
    wait_drain(400000, "load outcomes");
    $display("load outcomes: input stall cycles %0d (allowed while loads wait)", stall_cycles);

    // ------------------------------------------------------------------------
    // C: backlog at one beat a cycle across bundle switches
    // ------------------------------------------------------------------------
    reset_phase_stats();
    load_ready_percent = 100;
    load_gap_percent   = 0;
    gen_a              = make_generation(8, 0, 0);
    make_symbol(gen_a, 8, 2, 4, 0, 0, 0, 0);
    drv_interval = NB;
    wait_drain(200000, "backlog");
    $display("backlog: input stall cycles %0d over %0d cycles of input", stall_cycles, 8 * 36 * NB);

    // ------------------------------------------------------------------------
    // D: arbitration, detection at line rate with rows and precoding offered
    // ------------------------------------------------------------------------
    reset_phase_stats();
    gen_a = make_generation(10, 0, 0);
    for (int s = 0; s < 2; s++) make_symbol(gen_a, 10, 1, 2, 0, 0, 0, 0);
    queue_gen_jobs(3, NKR_ANTENNAS, 1'b0);
    queue_dl(40, gen_a, 10, 1'b1);
    drv_interval = LINE_INTERVAL;
    wait_drain(400000, "arbitration");
    $display("arbitration: input stall cycles %0d, %0d columns, %0d precoding beats, %0d sets lost",
             stall_cycles, cols_checked, dl_checked, dl_lost);
    if (stall_cycles != 0)
      error($sformatf("detection lost %0d input cycles to sharing", stall_cycles));

    // ------------------------------------------------------------------------
    // E: precoding values, with weight generation and saturation
    // ------------------------------------------------------------------------
    gen_a = make_generation(6, 30, 30);
    // A draw without a refused bundle leaves the zero path of precoding
    // unexercised, so the first bundle is refused then
    begin
      automatic bit refused = 1'b0;
      for (int b = 0; b < 6; b++) refused |= bundles[bundle_key(gen_a, b)].status != LD_OK;
      if (!refused) bundles[bundle_key(gen_a, 0)].status = LD_INVALID;
    end
    dl_percent = 70;
    load_ready_percent = 60;
    load_gap_percent = 20;
    queue_dl(60, gen_a, 6, 1'b1);
    queue_gen_jobs(2, NKR_ANTENNAS, 1'b1);
    queue_edge_job();
    wait_drain(200000, "precoding");
    $display("precoding: %0d beats checked, %0d zero, %0d columns, %0d with saturation",
             dl_checked, dl_zero_beats, cols_checked, sat_cols);
    if (dl_zero_beats == 0) error("no precoding run met a refused load");
    $display("precoding: %0d cycles a downlink load waited for wgen", dl_held_cycles);
    if (dl_held_cycles == 0) error("no downlink load waited for wgen");
    load_ready_percent = 100;
    load_gap_percent   = 0;
    if (sat_cols == 0) error("no saturated weight column was produced");

    // ------------------------------------------------------------------------
    // F: reset in mid-traffic, then an RE in the first cycle after reset
    // ------------------------------------------------------------------------
    reset_phase_stats();
    gen_a = make_generation(6, 10, 10);
    make_symbol(gen_a, 6, 1, 2, 5, 0, 0, 2);
    queue_gen_jobs(2, NKR_ANTENNAS, 1'b0);
    queue_dl(10, gen_a, 6, 1'b0);
    drv_interval = LINE_INTERVAL;
    wait_cycles(rng_range(150, 400));
    #3 set_reset(1'b1);
    flush_tb();
    wait_cycles(3);
    gen_a = make_generation(6, 0, 0);
    make_symbol(gen_a, 6, 1, 2, 0, 0, 0, 0);
    queue_gen_jobs(1, NKR_ANTENNAS, 1'b0);
    drv_next_start = 0;
    drv_preload    = 1'b1;
    wait_cycles(2);
    @(negedge clk);
    set_reset(1'b0);
    drv_preload = 1'b0;
    wait_drain(200000, "after reset");
    $display("after reset: %0d results in all, input stall cycles %0d", res_count, stall_cycles);

    // ------------------------------------------------------------------------
    // G: runs of one or two REs straight after reset, so the second set is
    //    loaded before the first run's result leaves
    // ------------------------------------------------------------------------
    for (int round = 0; round < 4; round++) begin
      wait_cycles(10);
      #3 set_reset(1'b1);
      flush_tb();
      wait_cycles(3);
      @(negedge clk);
      set_reset(1'b0);
      gen_a = make_generation(8, 0, 0);
      for (int b = 0; b < 8; b++) begin
        for (int k = 0; k < 1 + (b + round) % 2; k++) send_q.push_back(make_re(gen_a, b, 16'd0, 0));
      end
      drv_interval = NB;
      wait_drain(20000, "short runs");
    end
    $display("short runs after reset: %0d results in all", res_count);

    // ------------------------------------------------------------------------
    // Summary
    // ------------------------------------------------------------------------
    while (!split_done) @(posedge clk);
    if (split_errors != 0) error($sformatf("%0d split mismatches", split_errors));
    if (res_count == 0 || cols_checked == 0 || dl_checked == 0 || dl_lost == 0)
      error("a path was never exercised");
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
