// ============================================================================
// tree_dl_leakage.svh  Downlink leakage of the whole tree
// ============================================================================
// builds: a16_l4_c2 a16_l4_c4
// seeds: 1
// accept: a16_l4_c4/1

`ifndef TREE_DL_LEAKAGE_SVH
`define TREE_DL_LEAKAGE_SVH

`include "nkr_tb_tree.svh"
`include "nkr_tb_dl.svh"

// ============================================================================
// Whole-array views for the downlink model
// ============================================================================
typedef struct {
  bit [511:0] data[TREE_BEATS];
  bit [95:0]  user;
} tree_dl_ul_re_t;

int tree_dl_owner[CHIPS];  // chip of each antenna block

// Uplink beats of every chip, joined into whole REs in array order
task automatic tree_dl_ul_snoop(nkr_dl_bench bench);
  tree_dl_ul_re_t open_re[CHIPS];
  tree_dl_ul_re_t done_re[CHIPS][$];
  tree_dl_ul_re_t re     [CHIPS];
  int             count  [CHIPS];
  bit             whole;

  for (int c = 0; c < CHIPS; c++) count[c] = 0;
  forever begin
    @(posedge u_harness.clk);
    for (int c = 0; c < CHIPS; c++) begin
      if (u_harness.vchip[c].rst_n !== 1'b1 || u_harness.vchip[c].ul_in_tvalid !== 1'b1 ||
          u_harness.vchip[c].ul_in_tready !== 1'b1)
        continue;
      if (count[c] < TREE_BEATS) open_re[c].data[count[c]] = u_harness.vchip[c].ul_in_tdata;
      open_re[c].user = u_harness.vchip[c].ul_in_tuser;
      count[c]++;
      if (u_harness.vchip[c].ul_in_tlast === 1'b1) begin
        if (count[c] == TREE_BEATS) done_re[c].push_back(open_re[c]);
        else bench.report($sformatf("chip %0d took an uplink RE of %0d beats", c, count[c]));
        count[c] = 0;
      end
    end

    forever begin
      whole = 1'b1;
      for (int c = 0; c < CHIPS; c++) if (done_re[c].size() == 0) whole = 1'b0;
      if (!whole) break;
      for (int c = 0; c < CHIPS; c++) re[c] = done_re[c].pop_front();
      for (int c = 1; c < CHIPS; c++) begin
        if (re[c].user != re[0].user)
          bench.report($sformatf("chip %0d took TUSER %024x with chip 0 at %024x", c, re[c].user,
                                 re[0].user));
      end
      for (int j = 0; j < CHIPS; j++) begin
        for (int b = 0; b < TREE_BEATS; b++) begin
          nkr_dpi_dl_ul_beat(bench.dl, re[tree_dl_owner[j]].data[b], re[0].user,
                             int'(j == CHIPS - 1 && b == TREE_BEATS - 1));
        end
      end
      nkr_dpi_dl_trim(bench.dl);
    end
  end
endtask

// Downlink beats of every chip, checked as whole REs in array order. Each
// chip must also end its own block with TLAST.
longint tree_dl_chip_res[CHIPS];
longint tree_dl_chip_sat[CHIPS];

task automatic tree_dl_out_snoop(nkr_dl_bench bench);
  tree_dl_beat_t beats[CHIPS][$];
  tree_dl_beat_t e;
  bit            whole;

  forever begin
    @(posedge u_harness.clk);
    for (int c = 0; c < CHIPS; c++) begin
      if (u_harness.vchip[c].rst_n !== 1'b1 || u_harness.vchip[c].dl_out_tvalid !== 1'b1 ||
          u_harness.vchip[c].dl_out_tready !== 1'b1)
        continue;
      e.data = u_harness.vchip[c].dl_out_tdata;
      e.user = u_harness.vchip[c].dl_out_tuser;
      e.last = u_harness.vchip[c].dl_out_tlast;
      beats[c].push_back(e);
      if (e.last) tree_dl_chip_res[c]++;
      if (e.user[32+DL_FL_SAT]) tree_dl_chip_sat[c]++;
    end

    forever begin
      whole = 1'b1;
      for (int c = 0; c < CHIPS; c++) if (beats[c].size() < TREE_BEATS) whole = 1'b0;
      if (!whole) break;
      for (int j = 0; j < CHIPS; j++) begin
        for (int b = 0; b < TREE_BEATS; b++) begin
          e = beats[tree_dl_owner[j]].pop_front();
          if (e.last != (b == TREE_BEATS - 1))
            bench.report($sformatf("chip %0d beat %0d of an RE has TLAST %0d", tree_dl_owner[j], b,
                                   e.last));
          bench.check_beat(e.data, e.user, j == CHIPS - 1 && b == TREE_BEATS - 1);
        end
      end
    end
  end
endtask

// ============================================================================
// Calibration of the tree
// ============================================================================
// Errors of the reciprocal channel per array antenna, as the one-chip
// bench draws them. The model takes the code of a chip other than the root
// directly, because only the root's APB is snooped.
task automatic tree_dl_calibrate(nkr_dl_bench bench, real spread_db);
  for (int a = 0; a < CHIPS * NKR_ANTENNAS; a++) begin
    real mag = 10.0 ** ((($urandom_range(2000) / 1000.0) - 1.0) * spread_db / 20.0);
    real phase = 2.0 * 3.14159265358979 * ($urandom_range(9999) / 10000.0);
    int  chip = tree_dl_owner[a / NKR_ANTENNAS];
    int  code;
    nkr_dpi_dl_set_cal_error(bench.dl, a, mag * $cos(phase), mag * $sin(phase));
    code = nkr_dpi_dl_cal_code(bench.dl, a);
    tree_apb[chip].wr(REG_CAL_BASE + 16'(4 * (a % NKR_ANTENNAS)), code);
    if (chip != 0) nkr_dpi_dl_apb_write(bench.dl, int'(REG_CAL_BASE) + 4 * a, code);
  end
endtask

// ============================================================================
// Leakage run
// ============================================================================
// The one-chip leakage run on the tree: per condition line a slot with a
// pilot on symbol 0, a few uplink data REs on symbol 1 and a downlink symbol
// at the root on symbol 2. The downlink model holds every antenna of the
// tree and checks every chip's beats bit for bit, and the leakage meter
// takes the whole array's output of each RE.
task automatic tree_dl_leakage_run(string name, int prb_first, int prb_count, int conditions,
                                   int bto, longint max_cycles);
  nkr_dl_conditions cases = new();
  nkr_dl_bench      bench;
  int               classes[14];
  int               lo = prb_first * 12;
  int               hi = (prb_first + prb_count) * 12;
  real              worst = -999.0;
  bit        [31:0] v;

  tree_start(name, max_cycles);
  conditions = cases.load(name, conditions);
  if (conditions == 0) $finish;
  for (int c = 0; c < CHIPS; c++) tree_dl_owner[tree_block[c]] = c;
  for (int c = 0; c < CHIPS; c++) begin
    tree_dl_chip_res[c] = 0;
    tree_dl_chip_sat[c] = 0;
  end

  bench = new(env, NKR_LAYERS);
  fork
    bench.apb_snoop();
    bench.in_monitor();
    bench.idler();
    tree_dl_ul_snoop(bench);
    tree_dl_out_snoop(bench);
  join_none

  tree_link_up();
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = prb_first;
  env.sc.prb_count = prb_count;
  env.sc.bto       = bto;
  env.note($sformatf("CFG_BTO %0d", bto));
  tree_pilots(lo, hi);
  tree_dl_calibrate(bench, 1.5);

  for (int i = 0; i < conditions; i++) begin
    real leak;
    cases.apply(env.sc, i);
    nkr_dpi_dl_metrics_clear(bench.dl);
    env.clear_phase();
    tree_configure(env.pos_sfn, env.pos_slot);
    dl_classes(classes, 0, 1, 1);
    tree_schedule(env.pos_slot, classes);
    tree_run_symbol(env.pos_sfn, env.pos_slot, 0, lo, hi);
    for (int s = lo; s < lo + 12; s++) tree_send_re(make_tag(s, env.pos_sfn, env.pos_slot, 1), 1'b0);
    @(negedge u_harness.clk);
    tree_idle();
    bench.send_symbol(env.pos_sfn, env.pos_slot, 2, lo, hi);
    env.advance_slot();
    bench.drain(400000);
    env.drain();
    leak = bench.leakage_db();
    bench.check_leakage($sformatf("slot %0d, %s", i, env.sc.describe()));
    if (leak > worst) worst = leak;
  end

  $display("DL_LEAKAGE worst %.1f dB over %0d conditions on %0d chips, target below %.1f dB",
           worst, conditions, CHIPS, DL_LEAKAGE_TARGET);

  // Counters of every chip. DL_SAT counts the chip's own beats with SAT,
  // whose flags the model has checked.
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * CNT_DL_RE_IN), v);
  if (longint'(v) != longint'(nkr_dpi_dl_figure(bench.dl, "cnt11")))
    env.fail($sformatf("root DL_RE_IN %0d, expected %0d", v, bench.in_res));
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_DL_RE_OUT), v);
    if (longint'(v) != bench.out_res)
      env.fail($sformatf("chip %0d DL_RE_OUT %0d, expected %0d", c, v, bench.out_res));
    if (tree_dl_chip_res[c] != bench.out_res)
      env.fail($sformatf("chip %0d gave %0d DL REs, the tree %0d", c, tree_dl_chip_res[c],
                         bench.out_res));
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_DL_SAT), v);
    if (longint'(v) != tree_dl_chip_sat[c])
      env.fail($sformatf("chip %0d DL_SAT %0d, expected %0d", c, v, tree_dl_chip_sat[c]));
  end
  env.note($sformatf("DL REs in %0d, out %0d on every chip, saturated beats %0d", bench.in_res,
                     bench.out_res, longint'(nkr_dpi_dl_figure(bench.dl, "cnt15"))));

  tree_check_chips(0);
  bench.fold();
  tree_finish(1'b0);
endtask

// CFG_BTO as in the other short tree runs
task automatic test_tree_dl_leakage();
  tree_dl_leakage_run("tree_dl_leakage", 60, 8, 4, 4096, 1_000_000);
endtask

`endif
