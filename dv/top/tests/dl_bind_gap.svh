// ============================================================================
// dl_bind_gap.svh  Downlink binding right after a pilot's last beat
// ============================================================================
// builds: a16_l4_c1 a64_l16_c1 a16_l4_c2 a16_l4_c4
// seeds: 1
// accept: a16_l4_c4/1 a16_l4_c1/1

`include "nkr_tb_dl.svh"
`include "nkr_tb_tree.svh"

// Each trial sends a pilot of two bundles on its own uplink symbol and a
// downlink probe symbol whose first RE is taken a chosen number of cycles
// after the pilot's last beat. A second downlink model completes the pilot
// only after the probe's first RE, so every probe must equal one of the two
// models on all its beats. From the bind gap of the interface datasheet
// (section 4.6) on, only the newest pilot is correct, and below it a probe
// bound to the generation before must carry its weights where they are
// pinned, or zeros with GEN_MISM. The gap at which the probe changes over
// is found by bisection below the rule and printed. +bind_rule=<cycles>
// moves the upper end of the search.
//
// On a tree the probe goes to the root, and every chip's beats of it are
// compared with the model of the whole array for both bindings. The gap is
// counted from the root's last pilot beat, which every chip takes in the
// same cycle. The first pilot after the core reset is probed at the rule's
// gap while its weights still wait for chip 1's Gram frames.

// ============================================================================
// Bench with the model of the earlier binding
// ============================================================================
typedef enum int {
  BIND_NONE,
  BIND_NEW,
  BIND_OLD
} bind_outcome_e;

class nkr_bind_bench extends nkr_dl_bench;
  int         dl_prev;

  // Uplink beats kept from dl_prev until the probe's first RE
  bit         hold_pilot = 1'b0;
  bit [511:0] held_data   [$];
  bit [ 95:0] held_user   [$];
  bit         held_last   [$];
  bit         prev_in_reset = 1'b0;

  // Probe symbol
  bit [ 18:0] probe_sym = '1;
  bit         probe_new = 1'b1;
  bit         probe_old = 1'b1;
  longint     probe_beats = 0;
  longint     probe_accept = -1;
  longint     probe_zeroed = 0;
  bit [  7:0] probe_flags = '0;
  longint     sat_beats = 0;

  function new(nkr_env environment, int n_layers);
    super.new(environment, n_layers);
    dl_prev = nkr_dpi_dl_new(environment.antennas, n_layers, environment.prbs);
    nkr_dpi_dl_tolerate_mism(dl_prev, 1);
  endfunction

  task start();
    super.start();
    fork
      prev_stream();
      prev_apb();
    join_none
  endtask

  function void feed_ul(bit [511:0] data, bit [95:0] user, bit last);
    nkr_dpi_dl_ul_beat(dl_prev, data, user, int'(last));
    if (last) nkr_dpi_dl_trim(dl_prev);
  endfunction

  // Uplink before downlink within a cycle, so that a probe taken in the
  // pilot's last cycle sees the same order in both models
  task prev_stream();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        if (!prev_in_reset) nkr_dpi_dl_reset(dl_prev);
        prev_in_reset = 1'b1;
        hold_pilot = 1'b0;
        held_data.delete();
        held_user.delete();
        held_last.delete();
        continue;
      end
      prev_in_reset = 1'b0;
      if (vif.ul_in_tvalid === 1'b1 && vif.ul_in_tready === 1'b1) begin
        if (hold_pilot) begin
          held_data.push_back(vif.ul_in_tdata);
          held_user.push_back(vif.ul_in_tuser);
          held_last.push_back(vif.ul_in_tlast);
        end else begin
          feed_ul(vif.ul_in_tdata, vif.ul_in_tuser, vif.ul_in_tlast);
        end
      end
      if (vif.dl_in_tvalid === 1'b1 && vif.dl_in_tready === 1'b1) begin
        nkr_dpi_dl_in_re(dl_prev, vif.dl_in_tdata, vif.dl_in_tuser, int'(vif.dl_in_tlast));
        if (vif.dl_in_tuser[18:0] == probe_sym && probe_accept < 0) begin
          probe_accept = vif.cycle;
          foreach (held_data[i]) feed_ul(held_data[i], held_user[i], held_last[i]);
          held_data.delete();
          held_user.delete();
          held_last.delete();
          hold_pilot = 1'b0;
        end
      end
    end
  endtask

  task prev_apb();
    forever begin
      @(posedge vif.pclk);
      if (vif.psel === 1'b1 && vif.penable === 1'b0 && vif.pwrite === 1'b1) begin
        nkr_dpi_dl_apb_pending(dl_prev, int'(vif.paddr), int'(vif.pwdata));
      end
      if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1 &&
          vif.pwrite === 1'b1 && vif.pslverr === 1'b0) begin
        nkr_dpi_dl_apb_write(dl_prev, int'(vif.paddr), int'(vif.pwdata));
      end
    end
  endtask

  function void arm_probe(bit [18:0] sym);
    probe_sym    = sym;
    probe_new    = 1'b1;
    probe_old    = 1'b1;
    probe_beats  = 0;
    probe_accept = -1;
    probe_zeroed = 0;
    probe_flags  = '0;
  endfunction

  // Every beat against both models. A probe beat may match either, and
  // every other beat must match both.
  virtual function void check_beat(bit [511:0] data, bit [47:0] user, bit last);
    bit [511:0] exp_data;
    bit [ 63:0] exp_user;
    int         verdict_new;
    int         verdict_old;
    real        tolerated = nkr_dpi_dl_figure(dl_prev, "tolerated");
    string      text;

    verdict_new = nkr_dpi_dl_check_beat(dl, data, {16'd0, user}, int'(last), exp_data, exp_user);
    text = nkr_dpi_dl_text();
    verdict_old = nkr_dpi_dl_check_beat(dl_prev, data, {16'd0, user}, int'(last), exp_data,
                                        exp_user);
    if (out_first < 0) out_first = vif.cycle;
    out_last = vif.cycle;
    out_beats++;
    flags_seen |= user[39:32];
    if (user[32+DL_FL_SAT]) sat_beats++;
    if (last) begin
      re_done.push_back(vif.cycle);
      out_res++;
      if ((user[39:32] & 8'h17) != 0) zeroed_res++;
    end

    if (user[18:0] == probe_sym) begin
      probe_beats++;
      probe_flags |= user[39:32];
      if (verdict_new != 0) probe_new = 1'b0;
      if (verdict_old != 0) probe_old = 1'b0;
      if (nkr_dpi_dl_figure(dl_prev, "tolerated") > tolerated) probe_zeroed++;
    end else if (verdict_new != 0) begin
      report($sformatf("beat %0d at cycle %0d: %s", out_beats - 1, vif.cycle, text));
    end else if (verdict_old != 0) begin
      report($sformatf("beat %0d at cycle %0d, earlier binding: %s", out_beats - 1, vif.cycle,
                       nkr_dpi_dl_text()));
    end
  endfunction
endclass

// ============================================================================
// Rule and trials
// ============================================================================
// Bind gaps of the interface datasheet (section 4.6)
localparam int BIND_CHIP_RULE = 16;
localparam int BIND_TREE_RULE = 16;
localparam int BIND_TREE_DROP = 3000;

function automatic int bind_gap_rule();
  int rule = (CHIPS == 1) ? BIND_CHIP_RULE : BIND_TREE_RULE;
  void'($value$plusargs("bind_rule=%d", rule));
  return rule;
endfunction

localparam int BIND_PRB_FIRST = 40;
localparam int BIND_PRB_COUNT = 4;
localparam int BIND_PROBE_RES = 4;
localparam int BIND_PILOTS = 6;  // pilot symbols 0 to 5 of a slot
localparam int BIND_DATA_SYM = 6;
localparam int BIND_PIN_SYM = 13;

class nkr_bind_trial;
  string         kind;
  int            target;
  longint        gap;
  bind_outcome_e outcome;
  longint        zeroed;
endclass

task automatic bind_classes(output int classes[14]);
  for (int y = 0; y < 14; y++) classes[y] = CLASS_DL;
  for (int y = 0; y < BIND_PILOTS; y++) classes[y] = CLASS_PILOT;
  classes[BIND_DATA_SYM] = CLASS_DATA;
endtask

// Next pilot symbol, moving to a new slot after the last one
task automatic bind_next_symbol(ref int sym);
  int classes[14];
  sym++;
  if (sym == BIND_PILOTS) begin
    env.advance_slot();
    bind_classes(classes);
    env.set_schedule(env.pos_slot, classes);
    sym = 0;
  end
endtask

// One pilot with new channels and its probe. kind is "reset" for the first
// pilot after a core reset, "superseded" when the generation before is free
// to go and "pinned" when a held downlink symbol pins it.
task automatic bind_trial(nkr_bind_bench bench, ref int sym, input string kind,
                          input int target, output nkr_bind_trial trial);
  int     lo = BIND_PRB_FIRST * 12;
  int     hi = (BIND_PRB_FIRST + BIND_PRB_COUNT) * 12;
  int     sfn = env.pos_sfn;
  int     slot = env.pos_slot;
  longint t0 = env.vif.cycle;
  longint pilot_end;
  bit     pinned = kind == "pinned";
  int     pin_res = int'(bench.held_bound()) - BIND_PROBE_RES - 2;
  int     probe_lo = lo + 12 * env.sc.p;

  trial        = new();
  trial.kind   = kind;
  trial.target = target;

  // Symbol that pins the generation before, held at the output. dl drops
  // the pin of a bundle once the bundle's last RE has issued, so the symbol
  // is longer than the output FIFO and pipeline take and reaches the probe's
  // bundle after them.
  if (pinned) begin
    bench.mode     = READY_HOLD;
    bench.hold_low = 1'b1;
    bench.send_symbol(sfn, slot, BIND_PIN_SYM, lo + 8, lo + 8 + pin_res);
    repeat (64) @(posedge env.vif.clk);
    t0 = env.vif.cycle;
  end

  // Pilot, with its last RE kept from the model of the earlier binding
  nkr_dpi_gen_new_slot(env.gen);
  for (int s = lo; s < hi; s++) begin
    if (s == hi - 1) bench.hold_pilot = 1'b1;
    env.drv.send_re(make_tag(s, sfn, slot, sym), 1'b1);
  end
  pilot_end = env.drv.last_accept;

  // Probe taken target cycles after the pilot's last beat
  bench.arm_probe(19'(make_tag(0, sfn, slot, 7 + sym)));
  while (env.vif.cycle < pilot_end + longint'(target) - 1) @(posedge env.vif.clk);
  bench.send_symbol(sfn, slot, 7 + sym, probe_lo, probe_lo + BIND_PROBE_RES);
  trial.gap = bench.probe_accept - pilot_end;
  if (pinned) begin
    repeat (64) @(posedge env.vif.clk);
    bench.hold_low = 1'b0;
    bench.mode     = READY_ALWAYS;
  end
  bench.drain();

  if (bench.probe_beats != longint'(BIND_PROBE_RES * env.beats)) begin
    env.fail($sformatf("probe at gap %0d: %0d of %0d beats came out", trial.gap,
                       bench.probe_beats, BIND_PROBE_RES * env.beats));
    trial.outcome = BIND_NONE;
  end else if (bench.probe_new) begin
    trial.outcome = BIND_NEW;
  end else if (bench.probe_old) begin
    trial.outcome = BIND_OLD;
  end else begin
    trial.outcome = BIND_NONE;
  end
  trial.zeroed = bench.probe_zeroed;
  $display("DL_BIND %-10s gap %4d (target %4d)  flags %02x  %s%s", kind, trial.gap, target,
           bench.probe_flags,
           trial.outcome == BIND_NEW ? "new pilot" :
           trial.outcome == BIND_OLD ? "generation before" : "neither",
           trial.outcome == BIND_OLD && trial.zeroed > 0 ?
           $sformatf(", %0d beats zeroed", trial.zeroed) : "");

  // Outcomes that the rule allows
  if (trial.outcome == BIND_NONE) begin
    env.fail($sformatf("%s probe at gap %0d matches neither binding", kind, trial.gap));
  end else if (trial.outcome == BIND_OLD && trial.gap >= longint'(bind_gap_rule())) begin
    env.fail($sformatf("%s probe at gap %0d bound the generation before, rule %0d", kind,
                       trial.gap, bind_gap_rule()));
  end else if (trial.outcome == BIND_OLD && pinned && trial.zeroed > 0) begin
    env.fail($sformatf("pinned probe at gap %0d zeroed %0d beats", trial.gap, trial.zeroed));
  end else if (trial.outcome == BIND_OLD && trial.zeroed > 0 &&
               bench.probe_flags[DL_FL_INVALID]) begin
    env.fail($sformatf("%s probe at gap %0d zeroed with INVALID", kind, trial.gap));
  end

  while (env.vif.cycle - t0 < longint'(SYMBOL_PERIOD)) @(negedge env.vif.clk);
  bind_next_symbol(sym);
endtask

// ============================================================================
// One chip
// ============================================================================
task automatic bind_gap_chip();
  nkr_bind_bench bench;
  nkr_bind_trial trial;
  int            classes[14];
  int            lo = BIND_PRB_FIRST * 12;
  int            hi = (BIND_PRB_FIRST + BIND_PRB_COUNT) * 12;
  int            rule = bind_gap_rule();
  int            sym = 0;
  int            old_gap = 1;
  longint        in_base;
  longint        out_base;
  longint        sat_base;
  int            new_gap;
  int            trials = 0;
  int            olds = 0;
  bit            reset_old = 1'b0;
  bit [31:0]     v;

  env   = new("dl_bind_gap", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 2_000_000;
  bench = new(env, NKR_LAYERS);
  bench.idle();
  env.start();
  bench.start();
  env.apb.wr(REG_ROLE, DL_ROLE);

  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = BIND_PRB_FIRST;
  env.sc.prb_count = BIND_PRB_COUNT;
  env.sc.snr_db    = 25.0;
  env.sc.rms_dbfs  = -18.0;
  env.load_pilots(lo, hi);
  bench.configure(env.pos_sfn, env.pos_slot);
  bind_classes(classes);
  env.set_schedule(env.pos_slot, classes);

  // First pilot after the core reset, probe right after its last beat
  bind_trial(bench, sym, "reset", 1, trial);
  trials++;
  if (trial.outcome == BIND_OLD) olds++;

  // The changeover lies between a probe that bound the generation before
  // and one that bound the new pilot, at most at the rule's gap
  new_gap = rule;
  bind_trial(bench, sym, "superseded", new_gap, trial);
  trials++;
  bind_trial(bench, sym, "superseded", old_gap, trial);
  trials++;
  if (trial.outcome == BIND_OLD) begin
    olds++;
    while (new_gap - old_gap > 1) begin
      int middle = (old_gap + new_gap) / 2;
      bind_trial(bench, sym, "superseded", middle, trial);
      trials++;
      if (trial.outcome == BIND_OLD) begin
        old_gap = middle;
        olds++;
      end else begin
        new_gap = middle;
      end
    end

    // Both sides again with the generation before pinned
    bind_trial(bench, sym, "pinned", old_gap, trial);
    trials++;
    if (trial.outcome == BIND_OLD) olds++;
    bind_trial(bench, sym, "pinned", new_gap, trial);
    trials++;
  end else begin
    new_gap = old_gap;
  end

  // The last old gap again after a core reset, with no generation before
  env.core_reset(40);
  env.wait_core_ready();
  in_base  = bench.in_res;
  out_base = bench.out_res;
  sat_base = bench.sat_beats;
  bench.flags_seen = '0;
  env.drv.aborted = 1'b0;
  env.apb.wr(REG_ROLE, DL_ROLE);
  env.load_pilots(lo, hi);
  env.advance_slot();
  sym = 0;
  bench.configure(env.pos_sfn, env.pos_slot);
  env.set_schedule(env.pos_slot, classes);
  bind_trial(bench, sym, "reset", old_gap, trial);
  trials++;
  if (trial.outcome == BIND_OLD) begin
    olds++;
    reset_old = 1'b1;
  end

  // A slot with uplink data, and a downlink symbol a period after its pilot
  env.advance_slot();
  nkr_dpi_gen_new_slot(env.gen);
  env.set_schedule(env.pos_slot, classes);
  bench.arm_probe('1);
  env.run_symbol(env.pos_sfn, env.pos_slot, 0, lo, hi);
  fork
    env.run_symbol(env.pos_sfn, env.pos_slot, BIND_DATA_SYM, lo, hi);
    bench.send_symbol(env.pos_sfn, env.pos_slot, 7, lo, hi);
  join
  env.advance_slot();
  bench.drain();
  env.drain();

  $display("FIGURES dl_bind_gap: probes bind the new pilot from a gap of %0d cycles, rule %0d cycles, %0d trials, %0d bound the generation before",
           new_gap, rule, trials, olds);

  // Counters and errors since the core reset against the beats seen
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_DL_RE_IN), v);
  if (longint'(v) != bench.in_res - in_base) begin
    env.fail($sformatf("DL_RE_IN reads %0d, %0d REs taken", v, bench.in_res - in_base));
  end
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_DL_RE_OUT), v);
  if (longint'(v) != bench.out_res - out_base) begin
    env.fail($sformatf("DL_RE_OUT reads %0d, %0d REs out", v, bench.out_res - out_base));
  end
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_DL_SAT), v);
  if (longint'(v) != bench.sat_beats - sat_base) begin
    env.fail($sformatf("DL_SAT reads %0d, %0d beats with SAT", v, bench.sat_beats - sat_base));
  end
  env.apb.rd(REG_ERR, v);
  if (reset_old && v[ERR_NO_WEIGHTS] != 1'b1) begin
    env.fail("ERR lacks NO_WEIGHTS after a probe without weights");
  end
  if (bench.flags_seen[DL_FL_GEN_MISM] && v[ERR_GEN_MISM] != 1'b1) begin
    env.fail("ERR lacks GEN_MISM after a probe zeroed with it");
  end
  bench.check_err();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF));
  bench.finish();
endtask

// ============================================================================
// Tree
// ============================================================================
// The probe goes to the root and every chip's beats of it are kept. Each RE
// of each chip is then compared with the beats of the new pilot, with the
// weights of the generation before where the model still holds them, and
// with zeros and one flag.
tree_dl_beat_t bind_tree_seen [CHIPS][$];
bit [18:0]     bind_tree_sym = '1;
longint        bind_tree_stray = 0;

// The first pilot after the core reset runs with chip 1's Gram frames
// dropped on its upward line for BIND_TREE_DROP cycles and every chip's
// downlink output held during the probe, so that its probe is taken long
// before the root's inverse comes back. +bind_drop=<cycles> moves the end
// of the drop, 0 turns both off.
bit bind_tree_drop = 1'b0;

if (CHIPS > 1) begin : g_bind_drop
  initial begin
    forever begin
      @(bind_tree_drop);
      u_harness.g_link[1].g_child.u_up.drop_gram = bind_tree_drop;
    end
  end
end

task automatic bind_tree_monitor();
  forever begin
    @(posedge u_harness.clk);
    for (int c = 0; c < CHIPS; c++) begin
      tree_dl_beat_t beat;
      if (tree_dl_on || u_harness.vchip[c].rst_n !== 1'b1 ||
          u_harness.vchip[c].dl_out_tvalid !== 1'b1 || u_harness.vchip[c].dl_out_tready !== 1'b1)
        continue;
      beat.data = u_harness.vchip[c].dl_out_tdata;
      beat.user = u_harness.vchip[c].dl_out_tuser;
      beat.last = u_harness.vchip[c].dl_out_tlast;
      tree_dl_beats[c]++;
      if (beat.last) tree_dl_res[c]++;
      if (beat.user[18:0] == bind_tree_sym) begin
        bind_tree_seen[c].push_back(beat);
      end else begin
        bind_tree_stray++;
        if (bind_tree_stray <= 10)
          $display("FAIL %s: chip %0d DL beat of no probe, tuser %012x", env.name, c, beat.user);
      end
    end
  end
endtask

// Beats of one RE on every chip from the model for generation gen, into
// bind_tree_expected. Returns 0 when the model holds no valid bundle of it
// for the subcarrier.
tree_dl_beat_t bind_tree_expected [CHIPS][TREE_BEATS];

function automatic int bind_tree_expect(int gen, int sc, bit [511:0] layers, bit [30:0] tag);
  bit [511:0] data;
  int sat;
  if (gen < 0) return 0;
  if (nkr_dpi_model_dl_expect(env.model, gen, sc, layers, CHIPS * NKR_ANTENNAS) == 0) return 0;
  for (int c = 0; c < CHIPS; c++) begin
    for (int b = 0; b < TREE_BEATS; b++) begin
      sat = nkr_dpi_model_dl_beat(env.model, tree_block[c] * TREE_BEATS + b, data);
      bind_tree_expected[c][b].data = data;
      bind_tree_expected[c][b].user = {8'd0, 4'd0, 1'(sat), 3'd0, 1'b0, tag};
      bind_tree_expected[c][b].last = (b == TREE_BEATS - 1);
    end
  end
  return 1;
endfunction

function automatic bit bind_tree_same(tree_dl_beat_t a, tree_dl_beat_t b);
  return a.data === b.data && a.user === b.user && a.last === b.last;
endfunction

function automatic bit bind_tree_zero(tree_dl_beat_t a, bit [30:0] tag, int flag, bit last);
  return a.data === '0 && a.user === {8'd0, 8'(1 << flag), 1'b0, tag} && a.last === last;
endfunction

// Pilot of new channels on symbol sym and the probe target cycles after its
// last beat at the root. kind is "reset" for the first pilot after the core
// reset and "superseded" otherwise.
task automatic bind_tree_trial(ref int sym, input string kind, input int target, input int prev_gen,
                               output nkr_bind_trial trial);
  int            lo = env.sc.prb_first * 12;
  int            hi = (env.sc.prb_first + env.sc.prb_count) * 12;
  int            probe_lo = lo + 12 * env.sc.p;
  int            sfn = env.pos_sfn;
  int            slot = env.pos_slot;
  int            gen = int'(make_tag(0, sfn, slot, sym)) & 32'h7FFFF;
  bit [30:0]     last_tag = make_tag(hi - 1, sfn, slot, sym);
  longint        t0 = u_harness.vchip[0].cycle;
  longint        pilot_end = -1;
  longint        accept = -1;
  int            old_flag = kind == "reset" ? DL_FL_NO_WEIGHTS : DL_FL_GEN_MISM;
  tree_dl_beat_t new_beats[BIND_PROBE_RES][CHIPS][TREE_BEATS];
  tree_dl_beat_t old_beats[BIND_PROBE_RES][CHIPS][TREE_BEATS];
  bit            old_known[BIND_PROBE_RES];
  bit [30:0]     tags[BIND_PROBE_RES];
  bit            all_new = 1'b1;
  bit            all_old = 1'b1;
  longint        zeroed = 0;
  longint        waited;
  string         chips = "";
  int            drop = BIND_TREE_DROP;
  bit            hold;
  int            waiting = 0;
  string         verdict;

  trial        = new();
  trial.kind   = kind;
  trial.target = target;
  for (int c = 0; c < CHIPS; c++) bind_tree_seen[c].delete();
  bind_tree_sym = 19'(make_tag(0, sfn, slot, 7 + sym));
  nkr_dpi_gen_new_slot(env.gen);
  void'($value$plusargs("bind_drop=%d", drop));
  hold = kind == "reset" && drop > 0;
  if (hold) begin
    bind_tree_drop = 1'b1;
    fork
      begin
        repeat (drop) @(negedge u_harness.clk);
        bind_tree_drop = 1'b0;
      end
    join_none
  end
  if (hold) for (int c = 0; c < CHIPS; c++) u_harness.vchip[c].dl_out_tready = 1'b0;

  fork
    for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, sym), 1'b1);
    begin
      do @(posedge u_harness.clk);
      while (!(u_harness.vchip[0].ul_in_tvalid === 1'b1 && u_harness.vchip[0].ul_in_tready === 1'b1 &&
               u_harness.vchip[0].ul_in_tlast === 1'b1 &&
               u_harness.vchip[0].ul_in_tuser[30:0] == last_tag));
      pilot_end = u_harness.vchip[0].cycle;
      while (u_harness.vchip[0].cycle < pilot_end + longint'(target) - 1) @(posedge u_harness.clk);

      // Probe at the root, one RE a beat
      for (int r = 0; r < BIND_PROBE_RES; r++) begin
        bit [511:0] layers;
        tags[r] = make_tag(probe_lo + r, sfn, slot, 7 + sym);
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
        if (r == 0) begin
          accept = u_harness.vchip[0].cycle;
          for (int b = 0; b < env.bundle_count(); b++)
            if (u_harness.vchip[0].ready_at[b] < t0) waiting++;
        end
        tree_dl_sent++;
        if (bind_tree_expect(gen, probe_lo + r, layers, tags[r]) == 0)
          env.fail($sformatf("probe subcarrier %0d: the model holds no valid bundle of %05x",
                             probe_lo + r, gen));
        new_beats[r] = bind_tree_expected;
        old_known[r] = bind_tree_expect(prev_gen, probe_lo + r, layers, tags[r]) != 0;
        old_beats[r] = bind_tree_expected;
      end
      @(negedge u_harness.clk);
      u_harness.vchip[0].dl_in_tvalid = 1'b0;
      u_harness.vchip[0].dl_in_tlast  = 1'b0;
    end
  join
  @(negedge u_harness.clk);
  tree_idle();
  trial.gap = accept - pilot_end;
  if (hold) begin
    repeat (200) @(negedge u_harness.clk);
    for (int c = 0; c < CHIPS; c++) u_harness.vchip[c].dl_out_tready = 1'b1;
  end
  while (bind_tree_drop) @(negedge u_harness.clk);

  // Every chip's beats of the probe
  waited = 0;
  while (waited < 20000) begin
    bit done = 1'b1;
    for (int c = 0; c < CHIPS; c++)
      if (bind_tree_seen[c].size() < BIND_PROBE_RES * TREE_BEATS) done = 1'b0;
    if (done) break;
    @(posedge u_harness.clk);
    waited++;
  end
  repeat (64) @(posedge u_harness.clk);

  for (int c = 0; c < CHIPS; c++) begin
    bit chip_new = 1'b1;
    bit chip_old = 1'b1;
    if (bind_tree_seen[c].size() != BIND_PROBE_RES * TREE_BEATS) begin
      env.fail($sformatf("probe at gap %0d: chip %0d gave %0d of %0d beats", trial.gap, c,
                         bind_tree_seen[c].size(), BIND_PROBE_RES * TREE_BEATS));
      chip_new = 1'b0;
      chip_old = 1'b0;
    end else begin
      for (int r = 0; r < BIND_PROBE_RES; r++) begin
        bit re_new = 1'b1;
        bit re_weights = old_known[r] && kind != "reset";
        bit re_zero = 1'b1;
        for (int b = 0; b < TREE_BEATS; b++) begin
          tree_dl_beat_t seen = bind_tree_seen[c][r*TREE_BEATS+b];
          if (!bind_tree_same(seen, new_beats[r][c][b])) re_new = 1'b0;
          if (!old_known[r] || !bind_tree_same(seen, old_beats[r][c][b])) re_weights = 1'b0;
          if (!bind_tree_zero(seen, tags[r], old_flag, b == TREE_BEATS - 1)) re_zero = 1'b0;
        end
        if (!re_new) chip_new = 1'b0;
        if (!re_weights && !re_zero) chip_old = 1'b0;
        if (re_zero) zeroed++;
      end
    end
    if (!chip_new) all_new = 1'b0;
    if (!chip_old) all_old = 1'b0;
    verdict = chip_new ? "new" : chip_old ? "before" : "neither";
    chips = {chips, $sformatf(", chip %0d %s", c, verdict)};
  end
  trial.outcome = all_new ? BIND_NEW : all_old ? BIND_OLD : BIND_NONE;
  trial.zeroed  = zeroed;
  verdict = trial.outcome == BIND_NEW ? "new pilot" :
      trial.outcome == BIND_OLD ? "generation before" : "neither";
  $display("DL_BIND %-10s gap %4d (target %4d)  %s%s, %0d REs zeroed over all chips, %0d bundles not valid on the root at the probe",
           kind, trial.gap, target, verdict, chips, zeroed, waiting);
  if (hold && waiting < env.bundle_count())
    env.fail($sformatf("%0d of %0d bundles were valid on the root before the probe",
                       env.bundle_count() - waiting, env.bundle_count()));

  // Outcomes that the rule allows
  if (trial.outcome == BIND_NONE) begin
    env.fail($sformatf("%s probe at gap %0d matches neither binding on every chip:%s", kind,
                       trial.gap, chips));
  end else if (trial.outcome == BIND_OLD && trial.gap >= longint'(bind_gap_rule())) begin
    env.fail($sformatf("%s probe at gap %0d bound the generation before, rule %0d", kind,
                       trial.gap, bind_gap_rule()));
  end

  while (u_harness.vchip[0].cycle - t0 < longint'(SYMBOL_PERIOD)) @(negedge u_harness.clk);
  sym++;
  if (sym == BIND_PILOTS) begin
    int classes[14];
    env.advance_slot();
    bind_classes(classes);
    tree_schedule(env.pos_slot, classes);
    sym = 0;
  end
endtask

task automatic bind_gap_tree();
  nkr_bind_trial trial;
  int            classes[14];
  int            lo;
  int            hi;
  int            rule = bind_gap_rule();
  int            reset_gap = rule;
  int            sym = 0;
  int            prev_gen = -1;
  int            old_gap = 1;
  int            new_gap;
  int            trials = 0;
  int            olds = 0;
  bit            reset_old = 1'b0;
  string         reset_verdict;
  bit [31:0]     v;

  tree_start("dl_bind_gap", 2_000_000);
  fork
    bind_tree_monitor();
  join_none
  tree_link_up();
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = BIND_PRB_FIRST;
  env.sc.prb_count = BIND_PRB_COUNT;
  env.sc.snr_db    = 25.0;
  env.sc.rms_dbfs  = -18.0;
  void'($value$plusargs("bind_p=%d", env.sc.p));
  void'($value$plusargs("bind_first=%d", env.sc.prb_first));
  void'($value$plusargs("bind_prbs=%d", env.sc.prb_count));
  env.sc.cto       = 65535;
  env.sc.bto       = 65535;
  lo = env.sc.prb_first * 12;
  hi = (env.sc.prb_first + env.sc.prb_count) * 12;
  tree_pilots(lo, hi);
  tree_configure(env.pos_sfn, env.pos_slot);
  bind_classes(classes);
  tree_schedule(env.pos_slot, classes);

  // First pilot after the core reset. +reset_gap moves its probe.
  void'($value$plusargs("reset_gap=%d", reset_gap));
  prev_gen = int'(make_tag(0, env.pos_sfn, env.pos_slot, sym)) & 32'h7FFFF;
  bind_tree_trial(sym, "reset", reset_gap, -1, trial);
  trials++;
  if (trial.outcome == BIND_OLD) begin
    olds++;
    reset_old = 1'b1;
  end

  // Changeover between a probe that bound the generation before and one
  // that bound the new pilot, at most at the rule's gap
  new_gap = rule;
  begin
    int gen = int'(make_tag(0, env.pos_sfn, env.pos_slot, sym)) & 32'h7FFFF;
    bind_tree_trial(sym, "superseded", new_gap, prev_gen, trial);
    prev_gen = gen;
  end
  trials++;
  begin
    int gen = int'(make_tag(0, env.pos_sfn, env.pos_slot, sym)) & 32'h7FFFF;
    bind_tree_trial(sym, "superseded", old_gap, prev_gen, trial);
    prev_gen = gen;
  end
  trials++;
  if (trial.outcome == BIND_OLD) begin
    olds++;
    while (new_gap - old_gap > 1) begin
      int middle = (old_gap + new_gap) / 2;
      int gen = int'(make_tag(0, env.pos_sfn, env.pos_slot, sym)) & 32'h7FFFF;
      bind_tree_trial(sym, "superseded", middle, prev_gen, trial);
      prev_gen = gen;
      trials++;
      if (trial.outcome == BIND_OLD) begin
        old_gap = middle;
        olds++;
      end else begin
        new_gap = middle;
      end
    end
  end else begin
    new_gap = old_gap;
  end

  // A slot with uplink data, and a downlink symbol a period after its pilot
  env.advance_slot();
  tree_configure(env.pos_sfn, env.pos_slot);
  tree_schedule(env.pos_slot, classes);
  env.clear_phase();
  tree_run_symbol(env.pos_sfn, env.pos_slot, 0, lo, hi);
  tree_dl_gen = int'(make_tag(0, env.pos_sfn, env.pos_slot, 0)) & 32'h7FFFF;
  fork
    tree_run_symbol(env.pos_sfn, env.pos_slot, BIND_DATA_SYM, lo, hi);
    tree_dl_symbol(env.pos_sfn, env.pos_slot, 7, lo, hi, 2000);
  join
  env.advance_slot();
  env.drain();
  tree_dl_drain(20000);
  env.check_accuracy("data slot");

  reset_verdict = reset_old ? "no generation" : "the pilot";
  $display("FIGURES dl_bind_gap: probes bind the new pilot from a gap of %0d cycles, rule %0d cycles, %0d trials, %0d bound the generation before, probe after the reset at gap %0d bound %s",
           new_gap, rule, trials, olds, reset_gap, reset_verdict);
  if (bind_tree_stray != 0) env.fail($sformatf("%0d downlink beats of no probe", bind_tree_stray));
  tree_apb[0].rd(REG_ERR, v);
  if (reset_old && v[ERR_NO_WEIGHTS] != 1'b1) env.fail("root ERR lacks NO_WEIGHTS");
  tree_check_chips((1 << ERR_NO_WEIGHTS) | (1 << ERR_GEN_MISM) | (1 << TREE_ERR_REPLAY));
  tree_finish(1'b0);
endtask

// ============================================================================
// Test
// ============================================================================
task automatic test_dl_bind_gap();
  if (CHIPS == 1) begin
    bind_gap_chip();
  end else begin
    bind_gap_tree();
  end
endtask
