// ============================================================================
// tree_skew_bind.svh  Downlink binding on a tree with input skew
// ============================================================================
// builds: a16_l4_c2 a16_l4_c4
// seeds: 1
// accept: a16_l4_c4/1

`include "nkr_tb_tree.svh"

// Every chip but the root takes every uplink beat a fixed number of cycles
// after the root, so on four chips the leaf under chip 1 has no skew behind
// its own parent and a two-hop allowance behind the root. Slot 0 probes the
// first pilot after the core reset 30 cycles after its last beat at the
// root, with the other chips so far behind that the probe reaches them
// before their own pilot starts. Slot 1 runs at the largest skew of the
// interface datasheet (section 5.5) for the reset timeouts, over a range
// long enough to fill the root's alignment buffer to that bound, and slot 2
// at a smaller skew with CFG_CTO and CFG_MTO at the least values the rule
// allows for it. A probe inside the skewed bind gap (section 4.6) must give
// the new pilot's beats on every chip. Outside it the root must still bind
// the pilot, and every other chip may give the pilot's beats or zeros with
// a flag; what each chip gave is printed. The uplink output must equal the
// model with no RE late at the merge.

localparam int SKEW_HOP     = 250;  // one hop of partials or Gram frames
localparam int SKEW_DEPTH   = (CHIPS == 4) ? 2 : 1;
localparam int SKEW_BUFFER  = 248;  // REs of post's alignment buffer
localparam int SKEW_RESET_TO = 4096;
localparam int SKEW_PRBS    = 24;
localparam int SKEW_SMALL   = 300;
localparam int SKEW_OUTSIDE = 30;
localparam int SKEW_FAR     = 2000;

typedef struct {
  int new_res;
  int zero_res;
  int other_res;
  bit [7:0] flags;
} skew_chip_t;

function automatic int skew_limit(int cto, int mto);
  int re_cycles = (TREE_BEATS > RE_CYCLES) ? TREE_BEATS : RE_CYCLES;
  int limit = SKEW_BUFFER * re_cycles;
  if (cto < limit) limit = cto;
  if (mto < limit) limit = mto;
  return limit - SKEW_HOP * SKEW_DEPTH;
endfunction

// Pilot over lo to hi on pilot_sym and a probe of BIND_PROBE_RES REs on the
// downlink symbol probe_sym, taken target cycles after the root's last pilot
// beat. strict requires the new pilot's beats on every chip.
task automatic skew_probe(int pilot_sym, int probe_sym, int target, bit strict, string what);
  int         lo = env.sc.prb_first * 12;
  int         hi = (env.sc.prb_first + env.sc.prb_count) * 12;
  int         probe_lo = lo + 12 * env.sc.p;
  int         sfn = env.pos_sfn;
  int         slot = env.pos_slot;
  int         gen = int'(make_tag(0, sfn, slot, pilot_sym)) & 32'h7FFFF;
  bit [30:0]  last_tag = make_tag(hi - 1, sfn, slot, pilot_sym);
  bit [30:0]  tags[BIND_PROBE_RES];
  tree_dl_beat_t expected[BIND_PROBE_RES][CHIPS][TREE_BEATS];
  skew_chip_t chip[CHIPS];
  longint     t0 = u_harness.vchip[0].cycle;
  longint     pilot_end = -1;
  longint     accept = -1;
  longint     waited = 0;
  string      text = "";

  for (int c = 0; c < CHIPS; c++) begin
    bind_tree_seen[c].delete();
    chip[c] = '{0, 0, 0, 8'd0};
  end
  bind_tree_sym = 19'(make_tag(0, sfn, slot, probe_sym));
  fork
    for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, pilot_sym), 1'b1);
    begin
      do @(posedge u_harness.clk);
      while (!(u_harness.vchip[0].ul_in_tvalid === 1'b1 && u_harness.vchip[0].ul_in_tready === 1'b1 &&
               u_harness.vchip[0].ul_in_tlast === 1'b1 &&
               u_harness.vchip[0].ul_in_tuser[30:0] == last_tag));
      pilot_end = u_harness.vchip[0].cycle;
      while (u_harness.vchip[0].cycle < pilot_end + longint'(target) - 1) @(posedge u_harness.clk);
      for (int r = 0; r < BIND_PROBE_RES; r++) begin
        bit [511:0] layers;
        tags[r] = make_tag(probe_lo + r, sfn, slot, probe_sym);
        for (int l = 0; l < 16; l++) begin
          int re = $urandom_range(4000, 0) - 2000;
          int im = $urandom_range(4000, 0) - 2000;
          layers[32*l+:32] = {16'(im), 16'(re)};
        end
        @(negedge u_harness.clk);
        u_harness.vchip[0].dl_in_tvalid = 1'b1;
        u_harness.vchip[0].dl_in_tdata  = layers;
        u_harness.vchip[0].dl_in_tuser  = {1'b0, tags[r]};
        u_harness.vchip[0].dl_in_tlast  = (r == BIND_PROBE_RES - 1);
        do @(posedge u_harness.clk); while (u_harness.vchip[0].dl_in_tready !== 1'b1);
        if (r == 0) accept = u_harness.vchip[0].cycle;
        tree_dl_sent++;
        if (bind_tree_expect(gen, probe_lo + r, layers, tags[r]) == 0)
          env.fail($sformatf("%s: the model holds no valid bundle of %05x at subcarrier %0d", what,
                             gen, probe_lo + r));
        expected[r] = bind_tree_expected;
      end
      @(negedge u_harness.clk);
      u_harness.vchip[0].dl_in_tvalid = 1'b0;
      u_harness.vchip[0].dl_in_tlast  = 1'b0;
    end
  join
  @(negedge u_harness.clk);
  tree_idle();

  while (waited < 20000) begin
    bit done = 1'b1;
    for (int c = 0; c < CHIPS; c++)
      if (bind_tree_seen[c].size() < BIND_PROBE_RES * TREE_BEATS) done = 1'b0;
    if (done) break;
    @(posedge u_harness.clk);
    waited++;
  end
  repeat (64) @(posedge u_harness.clk);

  // Each RE of each chip: the new pilot's beats, zeros with one flag, or other
  for (int c = 0; c < CHIPS; c++) begin
    if (bind_tree_seen[c].size() != BIND_PROBE_RES * TREE_BEATS) begin
      env.fail($sformatf("%s: chip %0d gave %0d of %0d probe beats", what, c,
                         bind_tree_seen[c].size(), BIND_PROBE_RES * TREE_BEATS));
      continue;
    end
    for (int r = 0; r < BIND_PROBE_RES; r++) begin
      bit re_new = 1'b1;
      bit re_zero = 1'b0;
      for (int f = 0; f < 3; f++) begin
        bit all = 1'b1;
        for (int b = 0; b < TREE_BEATS; b++)
          if (!bind_tree_zero(bind_tree_seen[c][r*TREE_BEATS+b], tags[r], f, b == TREE_BEATS - 1))
            all = 1'b0;
        if (all) begin
          re_zero = 1'b1;
          chip[c].flags |= 8'(1 << f);
        end
      end
      for (int b = 0; b < TREE_BEATS; b++)
        if (!bind_tree_same(bind_tree_seen[c][r*TREE_BEATS+b], expected[r][c][b])) re_new = 1'b0;
      if (re_new) chip[c].new_res++;
      else if (re_zero) chip[c].zero_res++;
      else chip[c].other_res++;
    end
    text = {text, $sformatf(", chip %0d %0d new %0d zeros (flags %02x) %0d other", c,
                            chip[c].new_res, chip[c].zero_res, chip[c].flags, chip[c].other_res)};
  end
  $display("SKEW_BIND %s: skew %0d, gap %0d (target %0d)%s", what, tree_delay[CHIPS-1],
           accept - pilot_end, target, text);

  for (int c = 0; c < CHIPS; c++) begin
    if (chip[c].other_res != 0)
      env.fail($sformatf("%s: chip %0d gave %0d probe REs that are neither the pilot's nor flagged zeros",
                         what, c, chip[c].other_res));
    if ((strict || c == 0) && chip[c].new_res != BIND_PROBE_RES)
      env.fail($sformatf("%s: gap %0d with skew %0d, chip %0d gave the pilot's beats on %0d of %0d REs, zeros with flags %02x on %0d",
                         what, accept - pilot_end, tree_delay[CHIPS-1], c, chip[c].new_res,
                         BIND_PROBE_RES, chip[c].flags, chip[c].zero_res));
  end
  while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);
endtask

task automatic test_tree_skew_bind();
  int classes[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_PILOT, CLASS_DATA, CLASS_DL, CLASS_DL, CLASS_DL,
                      0, 0, 0, 0, 0, 0, 0};
  int lo, hi;
  int skew;
  int small_to;

  tree_start("tree_skew_bind", 1_500_000);
  fork
    bind_tree_monitor();
  join_none
  tree_link_up();
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = 40;
  env.sc.prb_count = SKEW_PRBS;
  env.sc.snr_db    = 25.0;
  env.sc.rms_dbfs  = -18.0;
  env.sc.bto       = 8192;
  env.sc.cto       = SKEW_RESET_TO;
  env.sc.mto       = SKEW_RESET_TO;
  lo = env.sc.prb_first * 12;
  hi = (env.sc.prb_first + env.sc.prb_count) * 12;
  tree_pilots(lo, hi);

  // Slot 0, the first pilot after the reset over two bundles, with chip 1
  // so far behind that the probe's layer frames reach it before its pilot
  // starts
  env.sc.prb_count = 4;
  for (int c = 1; c < CHIPS; c++) tree_set_delay(c, SKEW_FAR);
  env.note($sformatf("chips 1 to %0d take their input %0d cycles after the root", CHIPS - 1,
                     SKEW_FAR));
  tree_configure(env.pos_sfn, env.pos_slot);
  tree_schedule(env.pos_slot, classes);
  skew_probe(0, 5, SKEW_OUTSIDE, 1'b0, "first pilot, far outside the skewed gap");
  env.advance_slot();

  // Slot 1 at the largest skew for the reset timeouts
  env.sc.prb_count = SKEW_PRBS;
  skew = skew_limit(SKEW_RESET_TO, SKEW_RESET_TO);
  void'($value$plusargs("skew=%d", skew));
  for (int c = 1; c < CHIPS; c++) tree_set_delay(c, skew);
  env.note($sformatf("chips 1 to %0d take their input %0d cycles after the root", CHIPS - 1, skew));
  tree_configure(env.pos_sfn, env.pos_slot);
  tree_schedule(env.pos_slot, classes);
  skew_probe(0, 5, SKEW_OUTSIDE, 1'b0, "second pilot, outside the skewed gap");
  tree_run_symbol(env.pos_sfn, env.pos_slot, 1, lo, hi);
  skew_probe(2, 6, skew + BIND_TREE_RULE, 1'b1, "third pilot, at the skewed gap");
  tree_run_symbol(env.pos_sfn, env.pos_slot, 3, lo, hi);
  env.advance_slot();
  env.drain();

  // Slot 2 at a smaller skew, with the child and merge timeouts at its bound
  skew = SKEW_SMALL;
  small_to = skew + SKEW_HOP * SKEW_DEPTH;
  for (int c = 1; c < CHIPS; c++) tree_set_delay(c, skew);
  env.sc.cto = small_to;
  env.sc.mto = small_to;
  env.note($sformatf("skew %0d, CFG_CTO and CFG_MTO %0d", skew, small_to));
  tree_configure(env.pos_sfn, env.pos_slot);
  tree_schedule(env.pos_slot, classes);
  skew_probe(0, 5, skew + BIND_TREE_RULE, 1'b1, "fourth pilot, at the skewed gap");
  tree_run_symbol(env.pos_sfn, env.pos_slot, 1, lo, hi);
  tree_dl_gen = int'(make_tag(0, env.pos_sfn, env.pos_slot, 0)) & 32'h7FFFF;
  tree_dl_symbol(env.pos_sfn, env.pos_slot, 4, lo, hi, 2000);
  env.advance_slot();
  env.drain();
  tree_dl_drain(20000);

  $display("FIGURES %s: input skew %0d and %0d cycles, %0d late beats not taken", env.name,
           skew_limit(SKEW_RESET_TO, SKEW_RESET_TO), SKEW_SMALL, tree_late_stalls);
  if (bind_tree_stray != 0) env.fail($sformatf("%0d downlink beats of no probe", bind_tree_stray));
  tree_allowed_child = (1 << ERR_NO_WEIGHTS) | (1 << ERR_GEN_MISM);
  tree_check_chips(0);
  tree_finish(1'b0);
endtask
