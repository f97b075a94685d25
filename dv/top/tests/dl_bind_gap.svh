// ============================================================================
// dl_bind_gap.svh  Downlink binding right after a pilot's last beat
// ============================================================================
// builds: a16_l4_c1 a64_l16_c1
// seeds: 1

`include "nkr_tb_dl.svh"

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
// Bind gap of the interface datasheet (section 4.6)
function automatic int bind_gap_rule();
  int rule = 16;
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
// Test
// ============================================================================
task automatic test_dl_bind_gap();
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
