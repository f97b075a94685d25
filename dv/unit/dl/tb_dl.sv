// ============================================================================
// tb_dl.sv  Downlink unit with the array against a reference model
// ============================================================================

// Driver and scoreboard state lives in class handles and queues that are set
// with blocking assignments inside the clocked processes that own them.
/* verilator lint_off BLKSEQ */

module tb_dl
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
  localparam int META_W = MT_LAYER_W * L + 32;
  localparam int AW = $clog2(NKR_ANTENNAS);

  // DL output flags
  localparam int DF_NO_WEIGHTS = 0;
  localparam int DF_INVALID = 1;
  localparam int DF_GEN_MISM = 2;
  localparam int DF_SAT = 3;
  localparam int DF_FRAMING = 4;

  // ==========================================================================
  // Clock, reset, bookkeeping
  // ==========================================================================
  logic   clk;
  logic   rst_n;
  logic   monitor_on;
  longint cyc;
  int     errors;
  string  test_name;

  task automatic set_reset(bit active);
    rst_n      = !active;
    monitor_on = !active;
  endtask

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
  // Device under test: dl and the array
  // ==========================================================================
  logic                     cfg_root;
  logic                     cfg_dl_en;
  logic [              1:0] cfg_child_en;
  logic                     dl_in_tvalid;
  logic                     dl_in_tready;
  logic [            511:0] dl_in_tdata;
  logic [             31:0] dl_in_tuser;
  logic                     dl_in_tlast;
  logic                     dl_out_tvalid;
  logic                     dl_out_tready;
  logic [            511:0] dl_out_tdata;
  logic [             47:0] dl_out_tuser;
  logic                     dl_out_tlast;
  logic                     dl_up_dl_ready;
  logic                     dl_dn_valid;
  logic [            255:0] dl_dn_data;
  logic                     dl_dn_last;
  logic                     ing_pil_valid;
  logic [             30:0] ing_pil_tag;
  logic [              7:0] ing_pil_bundle;
  logic [             43:0] ing_pil_snap;
  logic                     dl_pin_bind_valid;
  logic                     dl_pin_bind_ctx;
  logic [             18:0] dl_pin_bind_gen;
  logic                     wst_pin_bind_done;
  logic                     wst_pin_bind_ok;
  logic [             43:0] wst_pin_bind_snap;
  logic                     dl_pin_unpin_valid;
  logic                     dl_pin_unpin_ctx;
  logic [              7:0] dl_pin_unpin_bundle;
  logic                     dl_pin_release_valid;
  logic                     dl_pin_release_ctx;
  logic                     dl_mac_ld_valid;
  logic                     mac_dl_ld_ready;
  logic [             18:0] dl_mac_ld_gen;
  logic [              7:0] dl_mac_ld_bundle;
  logic                     mac_dl_ld_set;
  logic                     mac_dl_ld_done;
  logic [              1:0] mac_dl_ld_status;
  logic [       META_W-1:0] wgen_dl_meta;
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
  logic                     seq_cal_req;
  logic                     seq_cal_we;
  logic [           AW-1:0] seq_cal_addr;
  logic [             31:0] seq_cal_wdata;
  logic                     dl_cal_ack;
  logic                     dl_cal_err;
  logic [             31:0] dl_cal_rdata;
  logic [ NKR_ANTENNAS-1:0] dl_sat_inc;
  logic [             31:0] dl_err;
  logic [             15:0] dl_cnt;

  nkr_dl #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_dut (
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
      .dl_out_tvalid       (dl_out_tvalid),
      .dl_out_tready       (dl_out_tready),
      .dl_out_tdata        (dl_out_tdata),
      .dl_out_tuser        (dl_out_tuser),
      .dl_out_tlast        (dl_out_tlast),
      .lnk_up_dl_valid        (lnk_up_dl_valid),
      .dl_up_dl_ready        (dl_up_dl_ready),
      .lnk_up_dl_data         (lnk_up_dl_data),
      .lnk_up_dl_last         (lnk_up_dl_last),
      .dl_dn_valid         (dl_dn_valid),
      .lnk_dn_dl_ready        (lnk_dn_dl_ready),
      .dl_dn_data          (dl_dn_data),
      .dl_dn_last          (dl_dn_last),
      .ing_pil_valid       (ing_pil_valid),
      .ing_pil_last        (1'b1),
      .ing_pil_tag         (ing_pil_tag),
      .ing_pil_bundle      (ing_pil_bundle),
      .ing_pil_bundle_last (1'b1),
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

  // Layer frames from a parent are driven only in the non-root phase
  logic         lnk_up_dl_valid;
  logic [255:0] lnk_up_dl_data;
  logic         lnk_up_dl_last;
  logic         lnk_dn_dl_ready;

  // ==========================================================================
  // Weight loaders standing in for wgen and the store
  // ==========================================================================
  int   load_ready_percent;
  int   load_gap_percent;
  int   ul_loads;
  int   dl_loads;
  logic ul_loader_idle;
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
  ) u_ul_loader (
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
      .loads_taken        (ul_loads),
      .idle               (ul_loader_idle)
  );

  tb_mac_loader #(
      .ANTS  (NKR_ANTENNAS),
      .LAYERS(L),
      .BASE  (0)
  ) u_dl_loader (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready_percent      (load_ready_percent),
      .gap_percent        (load_gap_percent),
      .hold               (!ul_loader_idle),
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
      .loads_taken        (dl_loads),
      .idle               (dl_loader_idle)
  );

  assign wgen_mac_quad_valid = ul_quad_valid || dl_quad_valid;
  assign wgen_mac_quad_set   = dl_quad_valid ? dl_quad_set : ul_quad_set;
  assign wgen_mac_quad_idx   = dl_quad_valid ? dl_quad_idx : ul_quad_idx;
  assign wgen_mac_quad_data  = dl_quad_valid ? dl_quad_data : ul_quad_data;

  // A bundle in weight generation answers WAIT to its first two loads
  int dl_load_key;
  int wait_answers;

  always @(posedge clk) begin
    if (mac_wgen_dl_valid && wgen_mac_dl_ready)
      dl_load_key = bundle_key(int'(mac_wgen_dl_gen), int'(mac_wgen_dl_bundle));
    if (wgen_mac_dl_done && wgen_mac_dl_status == 2'(LD_WAIT)) begin
      wait_answers++;
      if (bundles[dl_load_key].loads >= 3) bundles[dl_load_key].status = LD_OK;
    end
  end

  // wgen keeps the metadata of the last downlink load for dl
  always @(posedge clk) begin
    if (dl_meta_valid) wgen_dl_meta <= dl_meta_data;
  end

  // ==========================================================================
  // Generations and the pin model of the store
  // ==========================================================================
  class gen_c;
    int id;
    int layers;
    int p;
    int first;
    int count;
    int nb;
    bit live;
    logic [43:0] snap;
  endclass

  gen_c gens[int];
  int   next_gen = 16;
  bit   have_newest;
  int   newest;
  bit   ctx_bound[2];
  int   ctx_gen[2];
  bit   unpinned[2][int];
  int   binds;
  int   unpins;
  int   releases;
  int   bind_wait;
  int   bind_ctx_q;
  int   bind_gen_q;

  // A nonzero fixed_p gives bundles of that size over PRBs 0 to 19
  int fixed_p = 0;

  function automatic gen_c make_gen(int bad_percent, bit live);
    gen_c g = new();
    g.id     = next_gen;
    next_gen = next_gen + 1;
    g.layers = rng_range(1, L);
    g.p      = 1 << rng_range(0, 2);
    g.first  = rng_range(0, 6);
    g.count  = rng_range(2, 14);
    if (fixed_p != 0) begin
      g.p     = fixed_p;
      g.first = 0;
      g.count = 20;
    end
    g.nb     = (g.count / g.p > 1) ? g.count / g.p : 1;
    g.live   = live;
    g.snap   = '0;
    g.snap[4:0] = 5'(g.layers);
    g.snap[7:5] = 3'd4;
    g.snap[10:8] = 3'(g.p);
    g.snap[13:11] = 3'd4;
    g.snap[23:15] = 9'(g.first);
    g.snap[32:24] = 9'(g.count);
    for (int b = 0; b < g.nb; b++) begin
      bundle_c bb = new(g.id, b, L, NKR_ANTENNAS);
      bb.randomize_weights(0, 1);
      for (int l = 0; l < L; l++) begin
        int e = rng_chance(4) ? rng_range(0, 63) : rng_range(31, 42);
        int m = rng_range(131072, 262143);
        bb.meta[l*MT_LAYER_W+6+:24] = {6'(e), 18'(m)};
      end
      if (rng_chance(bad_percent)) bb.status = rng_chance(50) ? LD_INVALID : LD_MISMATCH;
      else if (rng_chance(30)) bb.status = LD_WAIT;
      if (rng_chance(20)) bb.delay = rng_range(5, 60);
      bundles[bundle_key(g.id, b)] = bb;
    end
    gens[g.id] = g;
    return g;
  endfunction

  // Pilot completion as ing reports it, then two cycles to the newest gen
  task automatic complete_pilot(gen_c g);
    @(negedge clk);
    ing_pil_valid  = 1'b1;
    ing_pil_tag    = {12'd0, 19'(g.id)};
    ing_pil_bundle = 8'(g.nb - 1);
    ing_pil_snap   = g.snap;
    @(negedge clk);
    ing_pil_valid = 1'b0;
    repeat (3) @(negedge clk);
    have_newest = 1'b1;
    newest      = g.id;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_pin_bind_done <= 1'b0;
      wst_pin_bind_ok   <= 1'b0;
      bind_wait = 0;
      ctx_bound[0] = 1'b0;
      ctx_bound[1] = 1'b0;
    end else begin
      wst_pin_bind_done <= 1'b0;
      if (bind_wait == 1) begin
        automatic bit ok = gens.exists(bind_gen_q) && gens[bind_gen_q].live;
        wst_pin_bind_done <= 1'b1;
        wst_pin_bind_ok   <= ok;
        wst_pin_bind_snap <= ok ? gens[bind_gen_q].snap : 44'(rng_next());
        ctx_bound[bind_ctx_q] = ok;
        ctx_gen[bind_ctx_q] = bind_gen_q;
        unpinned[bind_ctx_q].delete();
      end
      if (bind_wait > 0) bind_wait--;
      if (dl_pin_bind_valid) begin
        if (bind_wait != 0) error("bind while a bind is answered");
        if (ctx_bound[dl_pin_bind_ctx]) error("bind of a context that still holds pins");
        bind_wait  = 2;
        bind_ctx_q = int'(dl_pin_bind_ctx);
        bind_gen_q = int'(dl_pin_bind_gen);
        binds++;
      end
      if (dl_pin_unpin_valid) begin
        if (!ctx_bound[dl_pin_unpin_ctx]) error("unpin of an unbound context");
        unpinned[dl_pin_unpin_ctx][int'(dl_pin_unpin_bundle)] = 1'b1;
        unpins++;
      end
      if (dl_pin_release_valid) begin
        if (!ctx_bound[dl_pin_release_ctx]) error("release of an unbound context");
        if (dl_pin_unpin_valid) error("unpin and release in one cycle");
        ctx_bound[dl_pin_release_ctx] = 1'b0;
        releases++;
      end
      // Every downlink load must find its bundle pinned
      if (mac_wgen_dl_valid && wgen_mac_dl_ready) begin
        automatic bit pinned = 1'b0;
        for (int c = 0; c < 2; c++) begin
          if (ctx_bound[c] && ctx_gen[c] == int'(mac_wgen_dl_gen)
              && !unpinned[c].exists(int'(mac_wgen_dl_bundle)))
            pinned = 1'b1;
        end
        if (!pinned)
          error($sformatf("load of unpinned bundle gen %0d bundle %0d", mac_wgen_dl_gen,
                          mac_wgen_dl_bundle));
      end
    end
  end

  // ==========================================================================
  // Calibration table shadow
  // ==========================================================================
  int     cal_re       [NKR_ANTENNAS];
  int     cal_im       [NKR_ANTENNAS];
  // Coefficients replaced in the last 60 cycles, which beats still in flight
  // or in the output FIFO may have used: {until, im, re}
  longint cal_hist     [NKR_ANTENNAS][$];

  task automatic cal_reset_shadow();
    for (int a = 0; a < NKR_ANTENNAS; a++) begin
      cal_re[a] = 16384;
      cal_im[a] = 0;
      cal_hist[a].delete();
    end
  endtask

  task automatic cal_access(bit write, int a, int re, int im, output logic [31:0] rdata);
    @(negedge clk);
    seq_cal_req   = 1'b1;
    seq_cal_we    = write;
    seq_cal_addr  = AW'(a);
    seq_cal_wdata = {16'(im), 16'(re)};
    if (write) begin
      cal_hist[a].push_back({32'(cyc + 60), 16'(cal_im[a]), 16'(cal_re[a])});
      cal_re[a] = re;
      cal_im[a] = im;
    end
    do @(posedge clk); while (!dl_cal_ack);
    rdata = dl_cal_rdata;
    if (dl_cal_err) error("calibration access answered with an error");
    if (write && dl_cal_rdata !== 32'd0) error("calibration write answered with read data");
    @(negedge clk);
    seq_cal_req = 1'b0;
  endtask

  // ==========================================================================
  // Reference model of the downlink arithmetic
  // ==========================================================================
  class dl_re_c;
    logic [30:0] tag;
    int x_re[16];
    int x_im[16];
    bit last;
    logic [7:0] flags;
    int gen;
    int bundle;
    int layers;
  endclass

  function automatic longint sat16(longint x, output bit clamped);
    clamped = 1'b0;
    if (x > 32767) begin
      clamped = 1'b1;
      return 32767;
    end
    if (x < -32767) begin
      clamped = 1'b1;
      return -32767;
    end
    return x;
  endfunction

  // v_l = sat_18(round(x_l * mant_l / 2^(exp_l - 16))), exact integer rounding
  function automatic int normalize(int x, logic [23:0] beta, output bit clamped);
    longint p = longint'(x) * longint'(beta[17:0]);
    int e = int'(beta[23:18]);
    longint v;
    if (e <= 16) v = p;
    else v = rnd(p, e - 16);
    return int'(sat18(v, clamped));
  endfunction

  // Lanes clamped in the last expected beat, for the DL_SAT pulses
  logic [LANES-1:0] lane_sat;
  int               v_clamps;
  int               sat_lanes_expected;
  int               sat_lanes_seen;

  always @(posedge clk) begin
    if (monitor_on) sat_lanes_seen += $countones(dl_sat_inc);
  end

  // Expected beat b of an RE with coefficient choice per antenna
  function automatic bit expect_beat(dl_re_c r, int b, int coef_re[16], int coef_im[16],
                                     output logic [511:0] data, output bit sat);
    bit zero = r.flags != 8'd0;
    sat      = 1'b0;
    data     = '0;
    lane_sat = '0;
    if (zero) return 1'b1;
    begin
      bundle_c bb = bundles[bundle_key(r.gen, r.bundle)];
      int v_re[16];
      int v_im[16];
      // A clamped layer symbol sets SAT on every beat of the RE
      for (int l = 0; l < L; l++) begin
        logic [23:0] beta = bb.meta[l*MT_LAYER_W+6+:24];
        bit c_re;
        bit c_im;
        v_re[l] = (l < r.layers) ? normalize(r.x_re[l], beta, c_re) : 0;
        v_im[l] = (l < r.layers) ? normalize(r.x_im[l], beta, c_im) : 0;
        if (l < r.layers && (c_re || c_im)) begin
          sat = 1'b1;
          v_clamps++;
        end
      end
      for (int i = 0; i < LANES; i++) begin
        int a = 16 * b + i;
        longint s_re = 0;
        longint s_im = 0;
        longint c_re = longint'(coef_re[i]);
        longint c_im = longint'(coef_im[i]);
        longint z_re;
        longint z_im;
        bit k1;
        bit k2;
        for (int l = 0; l < L; l++) begin
          s_re += longint'(bb.wre[l][a]) * v_re[l] - longint'(bb.wim[l][a]) * v_im[l];
          s_im += longint'(bb.wre[l][a]) * v_im[l] + longint'(bb.wim[l][a]) * v_re[l];
        end
        z_re = c_re * s_re - c_im * s_im;
        z_im = c_re * s_im + c_im * s_re;
        data[32*i+:16]    = 16'(sat16(rnd(z_re, 30), k1));
        data[32*i+16+:16] = 16'(sat16(rnd(z_im, 30), k2));
        sat = sat || k1 || k2;
        lane_sat[i] = k1 || k2;
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Downlink driver (plays the layer source at the root)
  // ==========================================================================
  dl_re_c send_q[$];
  dl_re_c exp_q [$];
  int     in_percent;
  int     out_percent;
  int     sent;
  bit     record_frames;
  longint first_in_cycle;
  longint last_in_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_in_tvalid    <= 1'b0;
      lnk_up_dl_valid <= 1'b0;
      lnk_beat = 0;
    end else begin
      if (!cfg_root && dl_in_tvalid && dl_in_tready) error("AXI-S input accepted off the root");
      if (lnk_up_dl_valid && dl_up_dl_ready) begin
        void'(lnk_q.pop_front());
        lnk_beat++;
        if (lnk_up_dl_last) begin
          if (lnk_beat == 3) begin
            exp_q.push_back(replay_q.pop_front());
            frames_in++;
          end else begin
            bad_frames_in++;
          end
          lnk_beat = 0;
        end
      end
      if (!(lnk_up_dl_valid && !dl_up_dl_ready)) begin
        if (lnk_q.size() != 0 && rng_chance(lnk_percent)) begin
          lnk_up_dl_valid <= 1'b1;
          lnk_up_dl_last  <= lnk_q[0][256];
          lnk_up_dl_data  <= lnk_q[0][255:0];
        end else begin
          lnk_up_dl_valid <= 1'b0;
        end
      end
      if (dl_in_tvalid && dl_in_tready) begin
        automatic dl_re_c r = send_q.pop_front();
        exp_q.push_back(r);
        if (record_frames) frame_res.push_back(r);
        if (sent == 0) first_in_cycle = cyc;
        last_in_cycle = cyc;
        sent++;
      end
      if (!(dl_in_tvalid && !dl_in_tready)) begin
        if (send_q.size() != 0 && rng_chance(in_percent)) begin
          automatic dl_re_c r = send_q[0];
          dl_in_tvalid <= 1'b1;
          dl_in_tuser  <= {1'b0, r.tag};
          dl_in_tlast  <= r.last;
          for (int l = 0; l < 16; l++) begin
            dl_in_tdata[32*l+:16]    <= 16'(r.x_re[l]);
            dl_in_tdata[32*l+16+:16] <= 16'(r.x_im[l]);
          end
        end else begin
          dl_in_tvalid <= 1'b0;
        end
      end
    end
  end

  // Output REs of the throughput phase
  real    throughput[2];
  int     out_res;
  longint out_first_cycle;
  longint out_last_cycle;

  always @(posedge clk) begin
    if (monitor_on && dl_out_tvalid && dl_out_tready && dl_out_tlast) begin
      if (out_res == 0) out_first_cycle = cyc;
      out_last_cycle = cyc;
      out_res++;
    end
  end

  // One DL symbol, with the outcome the bind and the layout give each RE.
  // Subcarriers advance by 1 to sc_step_max, and 1 gives a full carrier.
  int sc_step_max = 3;

  // A symbol starts at subcarrier sc_first when it is not negative
  int sc_first = -1;

  task automatic queue_symbol(int symbol, int res, int far_percent);
    int sc = (sc_first >= 0) ? sc_first - 1 : rng_range(0, 30);
    bit bound = have_newest && gens[newest].live;
    gen_c g = have_newest ? gens[newest] : null;
    for (int k = 0; k < res; k++) begin
      dl_re_c r = new();
      int prb;
      sc = sc + (rng_chance(far_percent) ? rng_range(8, 40) : rng_range(1, sc_step_max));
      if (sc > 4095) sc = 4095;
      r.tag  = {12'(sc), 10'd3, 5'd7, 4'(symbol)};
      r.last = k == res - 1;
      for (int l = 0; l < 16; l++) begin
        r.x_re[l] = rng_s16();
        r.x_im[l] = rng_s16();
      end
      r.flags = 8'd0;
      if (!have_newest) begin
        r.flags[DF_NO_WEIGHTS] = 1'b1;
      end else if (!bound) begin
        r.flags[DF_GEN_MISM] = 1'b1;
      end else begin
        prb = sc / 12;
        if (prb < g.first || prb >= g.first + g.count) begin
          r.flags[DF_FRAMING] = 1'b1;
        end else begin
          r.gen    = g.id;
          r.bundle = (prb - g.first) / g.p;
          if (r.bundle > g.nb - 1) r.bundle = g.nb - 1;
          r.layers = g.layers;
          case (bundles[bundle_key(g.id, r.bundle)].status)
            LD_INVALID:  r.flags[DF_INVALID] = 1'b1;
            LD_MISMATCH: r.flags[DF_GEN_MISM] = 1'b1;
            default:     ;
          endcase
        end
      end
      send_q.push_back(r);
    end
  endtask

  // ==========================================================================
  // Layer frames: captured at the root, replayed into a non-root chip
  // ==========================================================================
  logic   [256:0] dn_q        [$];
  logic   [256:0] lnk_q       [$];
  dl_re_c         replay_q    [$];
  dl_re_c         frame_res   [$];
  int             dn_percent;
  int             lnk_percent;
  int             lnk_beat;
  int             frames_in;
  int             bad_frames_in;
  int             bad_frames_sent;
  int             bad_frames_seen;

  always @(posedge clk) begin
    if (!monitor_on) bad_frames_seen <= 0;
    else bad_frames_seen <= bad_frames_seen + int'(u_dut.dl_in_bad_frame);
  end

  // A frame cut by a link flush ends early with its last flag, and a frame
  // joined to the head of the next one runs long. Both must be dropped whole.
  task automatic push_bad_frame(bit long_frame);
    int beats = long_frame ? rng_range(4, 6) : rng_range(1, 2);
    for (int k = 0; k < beats; k++) begin
      logic [255:0] data;
      for (int w = 0; w < 8; w++) data[32*w+:32] = 32'(rng_next());
      lnk_q.push_back({k == beats - 1, data});
    end
    bad_frames_sent++;
  endtask

  always @(posedge clk) begin
    lnk_dn_dl_ready <= rng_chance(dn_percent);
    if (monitor_on && dl_dn_valid && lnk_dn_dl_ready) dn_q.push_back({dl_dn_last, dl_dn_data});
  end


  // Uplink side of the array, used to take sets away from the downlink
  logic                   ing_dat_valid;
  logic                   mac_dat_ready;
  logic [          511:0] ing_dat_data;
  logic [        NBW-1:0] ing_dat_beat;
  logic                   ing_dat_last;
  logic [           18:0] ing_dat_gen;
  logic [            7:0] ing_dat_bundle;
  logic                   mac_re_valid;
  logic [       48*L-1:0] mac_re_part;
  logic [           30:0] mac_re_tag;
  logic [           18:0] mac_re_gen;
  logic [            7:0] mac_re_bundle;
  logic [           15:0] mac_re_flags;
  logic [           43:0] mac_re_snap;
  logic [     META_W-1:0] mac_re_meta;
  logic                   mac_wgen_ld_valid;
  logic                   wgen_mac_ld_ready;
  logic [           18:0] mac_wgen_ld_gen;
  logic [            7:0] mac_wgen_ld_bundle;
  logic                   mac_wgen_ld_set;
  logic                   mac_wgen_dl_valid;
  logic                   wgen_mac_dl_ready;
  logic [           18:0] mac_wgen_dl_gen;
  logic [            7:0] mac_wgen_dl_bundle;
  logic                   mac_wgen_dl_set;
  logic                   wgen_mac_dl_done;
  logic                   wgen_mac_dl_set;
  logic [            1:0] wgen_mac_dl_status;
  logic                   wgen_mac_quad_valid;
  logic                   wgen_mac_quad_set;
  logic [         QW-1:0] wgen_mac_quad_idx;
  logic [ 4*L*WORD_W-1:0] wgen_mac_quad_data;
  logic                   wgen_mac_meta_valid;
  logic                   wgen_mac_meta_set;
  logic [     META_W-1:0] wgen_mac_meta_data;
  logic                   wgen_mac_ld_done;
  logic                   wgen_mac_ld_set;
  logic [            1:0] wgen_mac_ld_status;
  logic                   mac_wgen_row_ready;
  logic                   mac_wgen_col_valid;
  logic [   L*WORD_W-1:0] mac_wgen_col_data;
  logic [          L-1:0] mac_wgen_col_sat;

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
      .ing_dat_tag        (31'd0),
      .ing_dat_bundle     (ing_dat_bundle),
      .ing_dat_gen        (ing_dat_gen),
      .ing_dat_flags      (16'd0),
      .ing_dat_snap       (44'd0),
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
      .wgen_mac_mu_valid  (1'b0),
      .wgen_mac_mu_row    ('0),
      .wgen_mac_mu_data   ('0),
      .wgen_mac_mu_gsh    ('0),
      .wgen_mac_row_valid (1'b0),
      .mac_wgen_row_ready (mac_wgen_row_ready),
      .wgen_mac_row_data  ('0),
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
  // Output scoreboard
  // ==========================================================================
  int out_beat;
  int res_checked;
  int beats_checked;
  int sat_beats;
  int flagged_res;
  int amb_used;

  always @(posedge clk) begin
    dl_out_tready <= rng_chance(out_percent);
    if (monitor_on && dl_out_tvalid && dl_out_tready) begin
      if (exp_q.size() == 0) begin
        error("downlink output beat without an input RE");
      end else begin
        automatic dl_re_c r = exp_q[0];
        automatic logic [511:0] data;
        automatic bit sat;
        automatic int coef_re[16];
        automatic int coef_im[16];
        automatic logic [7:0] flags;
        for (int i = 0; i < LANES; i++) begin
          coef_re[i] = cal_re[16*out_beat+i];
          coef_im[i] = cal_im[16*out_beat+i];
        end
        void'(expect_beat(r, out_beat, coef_re, coef_im, data, sat));
        sat_lanes_expected += $countones(lane_sat);
        // A coefficient replaced in the last cycles may still be in use
        for (int i = 0; i < LANES; i++) begin
          foreach (cal_hist[16*out_beat+i][h]) begin
            automatic longint e = cal_hist[16*out_beat+i][h];
            automatic logic [511:0] alt;
            automatic bit alt_sat;
            if (data[32*i+:32] !== dl_out_tdata[32*i+:32] && longint'(e[63:32]) > cyc) begin
              coef_re[i] = int'($signed(e[15:0]));
              coef_im[i] = int'($signed(e[31:16]));
              void'(expect_beat(r, out_beat, coef_re, coef_im, alt, alt_sat));
              // The beat's saturation flag follows the coefficient in use,
              // so it is taken from the output when a replaced one matches
              if (alt[32*i+:32] === dl_out_tdata[32*i+:32]) begin
                data[32*i+:32] = alt[32*i+:32];
                sat = dl_out_tuser[35];
                amb_used++;
              end
            end
          end
        end
        flags = r.flags;
        flags[DF_SAT] = sat;
        if (data !== dl_out_tdata) begin
          error($sformatf("RE sc %0d beat %0d data differs", r.tag[30:19], out_beat));
          for (int i = 0; i < LANES; i++) begin
            if (data[32*i+:32] !== dl_out_tdata[32*i+:32] && errors < 4)
              $display("  lane %0d got %h expected %h (gen %0d bundle %0d K %0d)", i,
                       dl_out_tdata[32*i+:32], data[32*i+:32], r.gen, r.bundle, r.layers);
          end
        end
        if (dl_out_tuser !== {8'd0, flags, 1'b0, r.tag})
          error($sformatf("RE sc %0d beat %0d tuser %h expected %h", r.tag[30:19], out_beat,
                          dl_out_tuser, {8'd0, flags, 1'b0, r.tag}));
        if (dl_out_tlast !== (out_beat == NB - 1))
          error($sformatf("tlast %b on beat %0d", dl_out_tlast, out_beat));
        beats_checked++;
        if (sat) sat_beats++;
        if (out_beat == NB - 1) begin
          void'(exp_q.pop_front());
          res_checked++;
          if (r.flags != 8'd0) flagged_res++;
          out_beat = 0;
        end else begin
          out_beat++;
        end
      end
    end
  end

  // REs accepted and not yet output in full
  localparam int HELD_MAX = 22 + 16 / NB;
  int held_max;

  always @(posedge clk) begin
    if (monitor_on && exp_q.size() > held_max) held_max = exp_q.size();
  end

  // Output stalls must never stall the array, and nothing waits forever
  always @(posedge clk) begin
    if (monitor_on && dl_out_tvalid && !dl_out_tready && $past(dl_out_tvalid)
        && !$past(dl_out_tready)) begin
      if (dl_out_tdata !== $past(dl_out_tdata)) error("output data changed under backpressure");
    end
  end

  // ==========================================================================
  // Uplink REs that take sets away from the downlink
  // ==========================================================================
  int  ul_gen;
  int  ul_pending;
  int  ul_beat;
  int  ul_bundle;
  int  lost_count;
  int  ul_percent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_dat_valid <= 1'b0;
      ul_beat = 0;
    end else begin
      if (mac_dl_lost) lost_count++;
      if (ing_dat_valid && mac_dat_ready) begin
        ul_beat++;
        if (ul_beat == NB) begin
          ul_beat = 0;
          ul_pending--;
          ul_bundle = (ul_bundle + 1) % 4;
        end
      end
      if (ul_pending > 0 && (ul_beat != 0 || rng_chance(ul_percent))) begin
        ing_dat_valid  <= 1'b1;
        ing_dat_beat   <= NBW'(ul_beat);
        ing_dat_last   <= ul_beat == NB - 1;
        ing_dat_gen    <= 19'(ul_gen);
        ing_dat_bundle <= 8'(ul_bundle);
        ing_dat_data   <= {16{32'(rng_next())}};
      end else begin
        ing_dat_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Every later phase would wait out its own limit behind a stuck one, so the
  // run ends at the first phase that does not drain
  task automatic drain_failed(string phase, int to_send);
    error($sformatf("%s did not drain: %0d to send, %0d due", phase, to_send, exp_q.size()));
    $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  endtask

  task automatic wait_drain(int limit, string phase);
    int n = 0;
    while ((send_q.size() != 0 || exp_q.size() != 0 || ul_pending > 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) drain_failed(phase, send_q.size());
    wait_cycles(20);
  endtask

  task automatic flush_tb();
    send_q.delete();
    exp_q.delete();
    out_beat   = 0;
    ul_pending = 0;
  endtask

  int seed;
  int counted_in;
  int counted_out;
  int first_ask[2];

  always @(posedge clk) begin
    if (!monitor_on) begin
      counted_in  <= 0;
      counted_out <= 0;
    end else begin
      counted_in  <= counted_in + int'(dl_cnt[11]);
      counted_out <= counted_out + int'(dl_cnt[12]);
    end
  end

  initial begin
    automatic logic [31:0] rdata;
    automatic gen_c g;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_name = $sformatf("tb_dl A%0d L%0d seed %0d", NKR_ANTENNAS, L, seed);
    rng_seed(seed);
    errors             = 0;
    cyc                = 0;
    held_max           = 0;
    v_clamps           = 0;
    load_ready_percent = 100;
    load_gap_percent   = 0;
    in_percent         = 100;
    out_percent        = 100;
    cfg_root           = 1'b1;
    cfg_dl_en          = 1'b1;
    cfg_child_en       = 2'b00;
    record_frames      = 1'b0;
    dn_percent         = 100;
    lnk_percent        = 100;
    frames_in          = 0;
    bad_frames_in      = 0;
    bad_frames_sent    = 0;

    ing_pil_valid      = 1'b0;
    ing_pil_tag        = '0;
    ing_pil_bundle     = '0;
    ing_pil_snap       = '0;
    seq_cal_req        = 1'b0;
    seq_cal_we         = 1'b0;
    seq_cal_addr       = '0;
    seq_cal_wdata      = '0;
    have_newest        = 1'b0;
    ul_pending         = 0;
    ul_bundle          = 0;
    lost_count         = 0;
    cal_reset_shadow();
    set_reset(1'b0);
    #1 set_reset(1'b1);
    wait_cycles(5);
    #1 set_reset(1'b0);
    wait_cycles(3);

    // ------------------------------------------------------------------------
    // A: no pilot yet, then one generation at full input rate
    // ------------------------------------------------------------------------
    queue_symbol(1, 6, 0);
    wait_drain(20000, "no pilot");
    for (int a = 0; a < NKR_ANTENNAS; a++) begin
      cal_access(1'b0, a, 0, 0, rdata);
      if (rdata !== 32'h0000_4000) error($sformatf("calibration %0d resets to %h", a, rdata));
    end
    for (int a = 0; a < NKR_ANTENNAS; a++) begin
      if (rng_chance(70)) begin
        cal_access(1'b1, a, rng_range(9000, 24000), rng_range(-12000, 12000), rdata);
      end
    end
    cal_access(1'b0, 3, 0, 0, rdata);
    if (rdata !== {16'(cal_im[3]), 16'(cal_re[3])}) error("calibration read-back differs");
    g = make_gen(0, 1'b1);
    complete_pilot(g);
    queue_symbol(2, 60, 10);
    wait_drain(100000, "one generation");
    $display("generation: %0d REs, %0d beats checked, %0d with saturation", res_checked,
             beats_checked, sat_beats);
    if (sat_beats == 0) error("no saturated beat");

    // ------------------------------------------------------------------------
    // B: refused loads, out-of-range subcarriers, a generation that is gone,
    //    backpressure on both sides and load gaps
    // ------------------------------------------------------------------------
    load_ready_percent = 60;
    load_gap_percent   = 20;
    in_percent         = 70;
    out_percent        = 50;
    for (int s = 0; s < 4; s++) begin
      g = make_gen(30, s != 2);
      complete_pilot(g);
      queue_symbol(3 + s, 40, 20);
      queue_symbol(8 + s, 10, 20);
      wait_drain(100000, "outcomes");
    end
    $display("outcomes: %0d REs in all, %0d flagged, %0d binds, %0d unpins, %0d releases, %0d waits",
             res_checked, flagged_res, binds, unpins, releases, wait_answers);
    if (wait_answers == 0) error("no load was answered WAIT");

    // ------------------------------------------------------------------------
    // C: uplink REs take the sets while a symbol is precoded, calibration
    //    written during traffic
    // ------------------------------------------------------------------------
    load_ready_percent = 100;
    load_gap_percent   = 0;
    in_percent         = 100;
    out_percent        = 80;
    ul_gen = 9000;
    for (int b = 0; b < 4; b++) begin
      automatic bundle_c bb = new(ul_gen, b, L, NKR_ANTENNAS);
      bb.randomize_weights(8, 12);
      bundles[bundle_key(ul_gen, b)] = bb;
    end
    g = make_gen(0, 1'b1);
    complete_pilot(g);
    ul_pending = 40;
    ul_percent = 3;
    wait_cycles(20);
    queue_symbol(12, 80, 5);
    queue_symbol(11, 80, 5);
    queue_symbol(10, 80, 5);
    wait_cycles(40);
    for (int k = 0; k < 6; k++) begin
      cal_access(1'b1, rng_range(0, NKR_ANTENNAS - 1), rng_range(9000, 24000),
                 rng_range(-12000, 12000), rdata);
      wait_cycles(rng_range(5, 30));
    end
    wait_drain(200000, "sharing");
    $display("sharing: %0d sets taken back, %0d uplink loads, %0d downlink loads, %0d ambiguous",
             lost_count, ul_loads, dl_loads, amb_used);
    if (lost_count == 0) error("no downlink set was taken back");

    // ------------------------------------------------------------------------
    // D: throughput with the array free, 1-PRB and 4-PRB bundles
    // ------------------------------------------------------------------------
    // A run is loaded while the one before it issues, which keeps line rate
    // when a run lasts longer than its load, the normalization stages and the
    // set hand-over (NKR_QUADS + 16 cycles). Shorter runs (1-PRB bundles at
    // 16 antennas) are held to that bound instead. The REs follow uplink
    // traffic, so the idle uplink run must give up its set.
    out_percent = 100;
    sc_step_max = 1;
    foreach (throughput[k]) begin
      automatic int p = (k == 0) ? 1 : 4;
      automatic real bound = real'(NB);
      fixed_p = p;
      g = make_gen(0, 1'b1);
      fixed_p = 0;
      for (int b = 0; b < g.nb; b++) begin
        bundles[bundle_key(g.id, b)].status = LD_OK;
        bundles[bundle_key(g.id, b)].delay  = 0;
      end
      complete_pilot(g);
      sent               = 0;
      out_res            = 0;
      sat_lanes_expected = 0;
      sat_lanes_seen     = 0;
      // The symbol starts on a bundle boundary, because a short first run
      // cannot hide the load of the next one
      sc_first = 0;
      queue_symbol(13, 200, 0);
      sc_first = -1;
      wait_drain(200000, "throughput");
      if (sat_lanes_seen != sat_lanes_expected || sat_lanes_expected == 0)
        error($sformatf("%0d antenna saturations pulsed on dl_sat_inc, %0d expected",
                        sat_lanes_seen, sat_lanes_expected));
      throughput[k] = real'(out_last_cycle - out_first_cycle) / real'(out_res - 1);
      if (12 * p * NB < QUADS + 16) bound = real'(QUADS + 16) / 12.0;
      $display("throughput: %0d REs, %0.2f cycles an RE (P = %0d, line rate %0d, bound %0.2f)",
               out_res, throughput[k], p, NB, bound);
      if (out_res != sent || throughput[k] > bound * 1.02)
        error($sformatf("%0d REs out at %0.2f cycles an RE with the array free", out_res,
                        throughput[k]));
    end
    out_percent = 80;
    sc_step_max = 3;

    // ------------------------------------------------------------------------
    // F: the root sends every RE down the tree, with a slow child port
    // ------------------------------------------------------------------------
    cfg_child_en  = 2'b01;
    record_frames = 1'b1;
    dn_percent    = 60;
    g = make_gen(20, 1'b1);
    complete_pilot(g);
    queue_symbol(9, 40, 10);
    wait_drain(100000, "root with a child");
    record_frames = 1'b0;
    cfg_child_en  = 2'b00;
    if (dn_q.size() != 3 * frame_res.size())
      error($sformatf("%0d frame beats for %0d REs", dn_q.size(), frame_res.size()));
    for (int k = 0; k < frame_res.size() && 3 * k + 2 < dn_q.size(); k++) begin
      automatic dl_re_c r = frame_res[k];
      automatic logic [511:0] layers;
      for (int l = 0; l < 16; l++) layers[32*l+:32] = {16'(r.x_im[l]), 16'(r.x_re[l])};
      if (dn_q[3*k] !== {1'b0, 204'd0, r.last, 1'b1, 19'(g.id), r.tag}
          || dn_q[3*k+1] !== {1'b0, layers[255:0]} || dn_q[3*k+2] !== {1'b1, layers[511:256]})
        error($sformatf("layer frame %0d differs", k));
    end
    $display("root with a child: %0d layer frames", dn_q.size() / 3);

    // ------------------------------------------------------------------------
    // G: the same frames into a chip that is not the root
    // ------------------------------------------------------------------------
    cfg_root = 1'b0;
    lnk_percent = 70;
    out_percent = 70;
    foreach (frame_res[k]) replay_q.push_back(frame_res[k]);
    foreach (dn_q[k]) begin
      if (k % 3 == 0 && rng_chance(15)) push_bad_frame(rng_chance(50));
      lnk_q.push_back(dn_q[k]);
    end
    push_bad_frame(1'b0);
    begin
      automatic int n = 0;
      while ((lnk_q.size() != 0 || exp_q.size() != 0) && n < 100000) begin
        @(posedge clk);
        n++;
      end
      if (n >= 100000) drain_failed("off the root", lnk_q.size());
    end
    wait_cycles(20);
    if (frames_in != frame_res.size())
      error($sformatf("%0d of %0d frames taken off the root", frames_in, frame_res.size()));
    if (bad_frames_in != bad_frames_sent || bad_frames_seen != bad_frames_sent)
      error($sformatf("%0d malformed frames sent, %0d taken, %0d flagged", bad_frames_sent,
                      bad_frames_in, bad_frames_seen));
    $display("off the root: %0d REs from layer frames, %0d malformed frames dropped", frames_in,
             bad_frames_seen);
    cfg_root    = 1'b1;
    out_percent = 80;

    // ------------------------------------------------------------------------
    // E: core reset in mid-symbol, then an RE in the first cycles after it
    // ------------------------------------------------------------------------
    g = make_gen(0, 1'b1);
    complete_pilot(g);
    queue_symbol(14, 50, 0);
    wait_cycles(rng_range(30, 120));
    #3 set_reset(1'b1);
    flush_tb();
    cal_reset_shadow();
    have_newest = 1'b0;
    wait_cycles(2);
    if (dl_in_tready) error("dl_in_tready high in reset");
    queue_symbol(1, 3, 0);
    @(negedge clk);
    set_reset(1'b0);
    begin
      automatic int n = 0;
      while (!(dl_in_tvalid && dl_in_tready) && n < 4) begin
        @(posedge clk);
        n++;
      end
      if (n >= 4) error("first RE after reset not accepted within 3 cycles");
    end
    wait_drain(20000, "after reset");
    g = make_gen(0, 1'b1);
    complete_pilot(g);
    queue_symbol(2, 20, 0);
    wait_drain(20000, "after reset, with weights");

    // ------------------------------------------------------------------------
    // H: first load after a reset, against the same load from idle
    // ------------------------------------------------------------------------
    // dl holds a load back only after a WAIT answer, and no load has been
    // answered since the reset, so the first load after a reset is asked as
    // many cycles after its RE is accepted as the same load from idle.
    for (int k = 0; k < 2; k++) begin
      if (k == 0) begin
        #3 set_reset(1'b1);
        flush_tb();
        cal_reset_shadow();
        have_newest = 1'b0;
        wait_cycles(2);
        @(negedge clk);
        set_reset(1'b0);
      end else begin
        wait_cycles(40);
        @(negedge clk);
      end
      // PRBs 0 to 19, so that the first RE is in range and needs a load
      fixed_p = 2;
      g = make_gen(0, 1'b1);
      fixed_p = 0;
      for (int b = 0; b < g.nb; b++) begin
        bundles[bundle_key(g.id, b)].status = LD_OK;
        bundles[bundle_key(g.id, b)].delay  = 0;
      end

      // The pilot goes in the first cycle after the release and the RE as
      // soon as its generation is the newest, so that the load is asked for
      // within 15 cycles of the reset.
      ing_pil_valid  = 1'b1;
      ing_pil_tag    = {12'd0, 19'(g.id)};
      ing_pil_bundle = 8'(g.nb - 1);
      ing_pil_snap   = g.snap;
      @(negedge clk);
      ing_pil_valid = 1'b0;
      @(negedge clk);
      have_newest = 1'b1;
      newest      = g.id;
      queue_symbol(3 + k, 4, 0);
      begin
        automatic int n = 0;
        while (!(dl_in_tvalid && dl_in_tready) && n < 100) begin
          @(posedge clk);
          n++;
        end
        n = 0;
        while (!dl_mac_ld_valid && n < 100) begin
          @(posedge clk);
          n++;
        end
        first_ask[k] = n;
      end
      wait_drain(20000, k == 0 ? "first load after reset" : "first load from idle");
    end
    $display("first load: asked %0d cycles after its RE after a reset, %0d from idle",
             first_ask[0], first_ask[1]);
    if (first_ask[0] != first_ask[1] || first_ask[1] >= 100)
      error($sformatf("first load after reset asked after %0d cycles, from idle after %0d",
                      first_ask[0], first_ask[1]));

    // ------------------------------------------------------------------------
    // Summary
    // ------------------------------------------------------------------------
    $display("total: %0d REs checked, %0d counted in, %0d counted out, %0d cycles", res_checked,
             counted_in, counted_out, cyc);
    if (counted_in != counted_out) error("DL_RE_IN and DL_RE_OUT differ after draining");
    $display("held: at most %0d REs accepted and not output (bound %0d), %0d clamped layer symbols",
             held_max, HELD_MAX, v_clamps);
    if (held_max > HELD_MAX) error($sformatf("%0d REs held, bound %0d", held_max, HELD_MAX));
    if (v_clamps == 0) error("no layer symbol was clamped");
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  // About six times the longest passing run (9,010 cycles at 64 antennas)
  always @(posedge clk) begin
    if (cyc > 60_000) begin
      $display("FAIL %s: watchdog", test_name);
      $finish;
    end
  end

endmodule
