// ============================================================================
// dl_bundle_change.svh  New bundle size while a symbol reads old weights
// ============================================================================
// builds: a64_l16_c1 a16_l4_c1
// seeds: 1 2
// accept: a64_l16_c1/2 a16_l4_c1/1

`include "nkr_tb_dl.svh"

task automatic test_dl_bundle_change();
  localparam int PRB_FIRST = 40;
  localparam int PRB_COUNT = 12;

  nkr_dl_bench bench;
  int          classes[14];
  int          lo = PRB_FIRST * 12;
  int          hi = (PRB_FIRST + PRB_COUNT) * 12;
  int          p_old;
  int          p_new;
  int          sfn_a;
  int          slot_a;
  longint      zeroed_before;
  longint      base;
  int          lead;

  bench = dl_begin("dl_bundle_change", 600_000);
  dl_start(bench);

  // K = 12 is legal with every bundle size
  p_old = env.seed % 2 != 0 ? 2 : 4;
  p_new = env.seed % 2 != 0 ? 4 : 1;
  env.sc.k         = NKR_LAYERS < 12 ? NKR_LAYERS : 12;
  env.sc.l         = 4;
  env.sc.prb_first = PRB_FIRST;
  env.sc.prb_count = PRB_COUNT;
  env.load_pilots(lo, hi);

  // Slot A: pilot with the old bundle size
  env.sc.p = p_old;
  sfn_a    = env.pos_sfn;
  slot_a   = env.pos_slot;
  bench.configure(sfn_a, slot_a);
  dl_classes(classes, 0, 1, 1);
  env.set_schedule(slot_a, classes);
  env.run_symbol(sfn_a, slot_a, 0, lo, hi);
  dl_ul_data(sfn_a, slot_a, 1);
  bench.send_symbol(sfn_a, slot_a, 2, lo, hi);
  env.advance_slot();

  // Slot B's pilot with the new bundle size starts once the downlink symbol
  // has taken 60 % of its REs, so its intake stays ahead of the pilot
  env.sc.p = p_new;
  bench.configure(env.pos_sfn, env.pos_slot);
  dl_classes(classes, 0, 1, 1);
  env.set_schedule(env.pos_slot, classes);
  base = bench.in_res;
  lead = (hi - lo) * 6 / 10;
  fork
    bench.send_symbol(sfn_a, slot_a, 13, lo, hi);
    begin
      while (bench.in_res < base + longint'(lead)) @(posedge env.vif.clk);
      env.run_symbol(env.pos_sfn, env.pos_slot, 0, lo, hi);
    end
  join
  dl_ul_data(env.pos_sfn, env.pos_slot, 1);
  bench.send_symbol(env.pos_sfn, env.pos_slot, 2, lo, hi);
  bench.drain();
  if (bench.zeroed_res != 0) env.fail($sformatf("%0d downlink REs zeroed", bench.zeroed_res));

  // The output held while slot C's pilot overtakes a symbol's intake, which
  // the input rules forbid: every RE leaves with its own generation's
  // weights or as zeros with GEN_MISM or INVALID
  zeroed_before = bench.zeroed_res;
  bench.mode = READY_HOLD;
  bench.hold_low = 1;
  nkr_dpi_dl_tolerate_mism(bench.dl, 1);
  fork
    bench.send_symbol(env.pos_sfn, env.pos_slot, 3, lo, hi);
    begin
      repeat (200) @(posedge env.vif.clk);
      env.advance_slot();
      env.sc.p = p_old;
      bench.configure(env.pos_sfn, env.pos_slot);
      env.set_schedule(env.pos_slot, classes);
      env.run_symbol(env.pos_sfn, env.pos_slot, 0, lo, hi);
      bench.hold_low = 0;
    end
  join
  dl_ul_data(env.pos_sfn, env.pos_slot, 1);
  env.advance_slot();
  bench.drain();
  env.drain();
  env.note($sformatf("held symbol: %0d REs zeroed, %0d beats zeroed with GEN_MISM or INVALID",
                     bench.zeroed_res - zeroed_before,
                     longint'(nkr_dpi_dl_figure(bench.dl, "tolerated"))));

  bench.check_counters();
  env.check_err((1 << ERR_CFG_ILLEGAL) | (1 << ERR_BUNDLE_TO) | (1 << ERR_UL_OVF) |
                (1 << ERR_FIFO_OVF));
  bench.finish();
endtask
