// ============================================================================
// wst_unopened.svh  Unopened bundle of a superseded, held generation
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

`include "nkr_tb_dl.svh"
`include "nkr_slot_steps.svh"

// The active range holds three bundles of four PRBs. Pilot A skips bundle 1,
// so generation A never opens it. A downlink symbol of four REs in bundle 2
// binds generation A with its output held, so the store keeps every bundle of
// that generation pinned. The uplink data symbol carries 24 REs of bundle 0
// and 12 of bundle 1 and comes before bundle 0 is valid, so its REs wait in
// the input FIFO. Pilot B follows at once, and its first bundle supersedes
// generation A before bundle 1's REs load. Those REs must leave as zeros with
// INVALID and count in UL_RE_FLAG, GEN_MISM must stay clear, and bundle 0's
// REs must be detected with generation A's weights.
task automatic test_wst_unopened();
  localparam int PRB_FIRST = 40;
  localparam int BUNDLE_SC = 48;
  localparam int HELD_RES = 24;
  localparam int UNOPENED_RES = 12;
  localparam int DL_RES = 4;

  nkr_dl_bench bench;
  int          classes[14];
  int          lo = PRB_FIRST * 12;
  int          hi = lo + 3 * BUNDLE_SC;
  int          sfn;
  int          slot;
  int          seen_before;
  int          data_res;
  longint      t0;
  longint      pilot_b_at;
  bit   [31:0] v;

  bench = dl_begin("wst_unopened", 400_000);
  dl_start(bench);
  env.sc.k         = NKR_LAYERS;
  env.sc.p         = BUNDLE_SC / 12;
  env.sc.prb_first = PRB_FIRST;
  env.sc.prb_count = 3 * BUNDLE_SC / 12;
  env.sc.snr_db    = 25.0;
  env.sc.rms_dbfs  = -24.0;
  env.load_pilots(lo, hi);
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  bench.configure(sfn, slot);
  dl_classes(classes, 0, 1, 1);
  classes[2] = CLASS_PILOT;
  classes[3] = CLASS_DATA;
  env.set_schedule(slot, classes);
  env.clear_phase();
  seen_before = u_harness.g_chip[0].u_top.u_wst.u_wst_chk.unopened_superseded;

  // Pilot A over bundles 0 and 2
  t0 = env.vif.cycle;
  for (int sc = lo; sc < hi; sc++) begin
    if (sc < lo + BUNDLE_SC || sc >= lo + 2 * BUNDLE_SC) begin
      env.drv.send_re(make_tag(sc, sfn, slot, 0), 1'b1);
    end
  end

  // Downlink symbol bound to generation A, uplink data and pilot B at once
  bench.mode     = READY_HOLD;
  bench.hold_low = 1'b1;
  fork
    begin
      repeat (16) @(posedge env.vif.clk);
      bench.send_symbol(sfn, slot, 13, lo + 2 * BUNDLE_SC, lo + 2 * BUNDLE_SC + DL_RES);
    end
    begin
      for (int sc = lo + BUNDLE_SC - HELD_RES; sc < lo + BUNDLE_SC + UNOPENED_RES; sc++) begin
        env.drv.send_re(make_tag(sc, sfn, slot, 1), 1'b0);
      end
      pilot_b_at = env.vif.cycle;
      for (int sc = lo; sc < hi; sc++) env.drv.send_re(make_tag(sc, sfn, slot, 2), 1'b1);
    end
  join
  env.note($sformatf("pilot A at %0d, pilot B at %0d, bundle 0 of pilot A valid at %0d", t0,
                     pilot_b_at, env.vif.ready_at[0]));
  if (env.vif.ready_at[0] >= 0 && env.vif.ready_at[0] < pilot_b_at) begin
    env.fail("bundle 0 of pilot A was valid before pilot B started");
  end
  env.drain();
  if (u_harness.g_chip[0].u_top.u_wst.u_wst_chk.unopened_superseded == seen_before) begin
    env.fail("no load of bundle 1 found generation A superseded and held");
  end
  steps_expect_flag("unopened bundle", FL_INVALID, 1'b1);
  steps_expect_flag("unopened bundle", STEPS_FL_GEN_MISM, 1'b0);
  steps_expect_detected("bundle 0 of generation A", 1 << FL_INVALID);
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_UL_RE_FLAG), v);
  if (v != 32'(UNOPENED_RES)) begin
    env.fail($sformatf("UL_RE_FLAG counts %0d, %0d REs of the unopened bundle sent", v,
                       UNOPENED_RES));
  end

  // Downlink released, then a data symbol on generation B
  bench.hold_low = 1'b0;
  bench.mode     = READY_ALWAYS;
  bench.drain();
  if (bench.zeroed_res != 0) env.fail($sformatf("%0d downlink REs zeroed", bench.zeroed_res));
  while (env.vif.cycle - pilot_b_at < longint'(SYMBOL_PERIOD)) @(negedge env.vif.clk);
  env.clear_phase();
  env.run_symbol(sfn, slot, 3, lo, hi);
  env.advance_slot();
  env.drain();
  steps_expect_detected("generation B");

  data_res = HELD_RES + UNOPENED_RES + (hi - lo);
  if (env.sb.checked != longint'(data_res)) begin
    env.fail($sformatf("%0d outputs for %0d data REs", env.sb.checked, data_res));
  end
  env.check_stream_counters();
  bench.check_counters();
  bench.check_err();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) |
                (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS) | (1 << STEPS_ERR_CFG_LATE));
  bench.finish();
endtask
