// ============================================================================
// dl_layer_change.svh  Layer count change during a downlink slot
// ============================================================================
// builds: a64_l16_c1 a16_l4_c1
// seeds: 1 2
// accept: a64_l16_c1/2 a16_l4_c1/1

`include "nkr_tb_dl.svh"

task automatic test_dl_layer_change();
  localparam int PRB_FIRST = 30;
  localparam int PRB_COUNT = 8;

  nkr_dl_bench bench;
  int          classes[14];
  int          lo = PRB_FIRST * 12;
  int          hi = (PRB_FIRST + PRB_COUNT) * 12;
  int          k_old;
  int          k_new;
  int          sfn_a;
  int          slot_a;
  longint      base;
  int          lead;

  bench = dl_begin("dl_layer_change", 600_000);
  dl_start(bench);
  bench.mode = READY_RANDOM;

  // Seed 1 adds layers, seed 2 removes them
  k_old = env.seed % 2 != 0 ? NKR_LAYERS / 2 : NKR_LAYERS;
  k_new = env.seed % 2 != 0 ? NKR_LAYERS : NKR_LAYERS / 2 - 1;

  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = PRB_FIRST;
  env.sc.prb_count = PRB_COUNT;
  env.sc.zf        = int'(env.seed % 2 == 0);
  env.load_pilots(lo, hi);

  // Slot A: pilot with the old K and a downlink symbol bound to it
  env.sc.k = k_old;
  sfn_a    = env.pos_sfn;
  slot_a   = env.pos_slot;
  bench.configure(sfn_a, slot_a);
  dl_classes(classes, 0, 1, 1);
  env.set_schedule(slot_a, classes);
  env.run_symbol(sfn_a, slot_a, 0, lo, hi);
  dl_ul_data(sfn_a, slot_a, 1);
  bench.send_symbol(sfn_a, slot_a, 2, lo, hi);
  env.advance_slot();

  // Slot B commits the new K at its first uplink beat, which arrives in the
  // middle of a downlink symbol bound to slot A's pilot
  env.sc.k = k_new;
  bench.configure(env.pos_sfn, env.pos_slot, 0);
  dl_classes(classes, 2, 0, 0);
  classes[3] = CLASS_DATA;
  env.set_schedule(env.pos_slot, classes);
  base = bench.in_res;
  lead = (hi - lo) / 2;
  fork
    bench.send_symbol(sfn_a, slot_a, 12, lo, hi);
    begin
      while (bench.in_res < base + longint'(lead)) @(posedge env.vif.clk);
      dl_ul_data(env.pos_sfn, env.pos_slot, 0);
    end
  join

  // After the commit and before the new pilot, still the old generation.
  // It ends without TLAST, so the next symbol starts by its tag.
  bench.send_symbol(env.pos_sfn, env.pos_slot, 1, lo, hi, 0);
  nkr_dpi_gen_new_slot(env.gen);
  env.run_symbol(env.pos_sfn, env.pos_slot, 2, lo, hi);
  dl_ul_data(env.pos_sfn, env.pos_slot, 3);

  // New pilot complete: the new K
  bench.send_symbol(env.pos_sfn, env.pos_slot, 4, lo, hi);
  env.advance_slot();
  bench.drain();
  env.drain();

  if (bench.zeroed_res != 0) env.fail($sformatf("%0d downlink REs zeroed", bench.zeroed_res));
  bench.check_counters();
  bench.check_err();
  env.check_err((1 << ERR_CFG_ILLEGAL) | (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) |
                (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF));
  bench.finish();
endtask
