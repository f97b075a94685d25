// ============================================================================
// dl_bits.svh  Every downlink output bit against the model
// ============================================================================
// builds: a64_l16_c1 a16_l4_c1
// seeds: 1 2
// accept: a64_l16_c1/2 a16_l4_c1/1

`include "nkr_tb_dl.svh"

task automatic test_dl_bits();
  localparam int PRB_FIRST = 20;
  localparam int PRB_COUNT = 9;

  nkr_dl_bench bench;
  int          classes[14];
  int          lo = PRB_FIRST * 12;
  int          hi = (PRB_FIRST + PRB_COUNT) * 12;
  int          slot_k [2];
  int          slot_zf[2];

  bench = dl_begin("dl_bits", 400_000);
  dl_start(bench);

  // K below and at NKR_LAYERS, MMSE and ZF swapped between the seeds
  slot_k[0]  = NKR_LAYERS - 3;
  slot_k[1]  = NKR_LAYERS;
  slot_zf[0] = int'(env.seed % 2 == 0);
  slot_zf[1] = int'(env.seed % 2 != 0);
  if (env.seed % 2 == 0) bench.mode = READY_RANDOM;

  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = PRB_FIRST;
  env.sc.prb_count = PRB_COUNT;
  env.sc.snr_db    = 25.0;
  env.sc.rms_dbfs  = -18.0;
  env.load_pilots(lo, hi);

  // No pilot since the reset
  bench.send_symbol(0, 0, 13, lo, lo + 3);
  bench.drain();
  if (bench.flags_seen != 8'(1 << DL_FL_NO_WEIGHTS)) begin
    env.fail($sformatf("symbol before any pilot shows flags %02x", bench.flags_seen));
  end

  // Pilot, a few uplink data REs, then a downlink symbol that also covers
  // two subcarriers on each side of the active range (FRAMING)
  for (int i = 0; i < 2; i++) begin
    env.sc.k  = slot_k[i];
    env.sc.zf = slot_zf[i];
    env.sc.chan = i;
    bench.configure(env.pos_sfn, env.pos_slot);
    dl_classes(classes, 0, 1, 1);
    env.set_schedule(env.pos_slot, classes);
    env.run_symbol(env.pos_sfn, env.pos_slot, 0, lo, hi);
    dl_ul_data(env.pos_sfn, env.pos_slot, 1);
    bench.send_symbol(env.pos_sfn, env.pos_slot, 2, lo - 2, hi + 2);
    bench.send_symbol(env.pos_sfn, env.pos_slot, 3, lo, hi);
    env.advance_slot();
    bench.drain();
    env.drain();
  end

  // A pilot that skips bundle 1: its downlink REs leave as zeros with INVALID
  env.sc.k = slot_k[0];
  bench.configure(env.pos_sfn, env.pos_slot);
  dl_classes(classes, 0, 1, 0);
  env.set_schedule(env.pos_slot, classes);
  begin
    longint t0 = env.vif.cycle;
    for (int s = lo; s < hi; s++) begin
      if (s < lo + 24 || s >= lo + 48) env.drv.send_re(make_tag(s, env.pos_sfn, env.pos_slot, 0), 1'b1);
    end
    while (env.vif.cycle - t0 < longint'(SYMBOL_PERIOD)) @(negedge env.vif.clk);
  end
  bench.flags_seen = '0;
  bench.send_symbol(env.pos_sfn, env.pos_slot, 2, lo, hi);
  env.advance_slot();
  bench.drain();
  if (bench.flags_seen != 8'(1 << DL_FL_INVALID)) begin
    env.fail($sformatf("symbol after a pilot without bundle 1 shows flags %02x", bench.flags_seen));
  end

  bench.check_counters();
  bench.check_err();
  env.check_err((1 << ERR_CFG_ILLEGAL) | (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) |
                (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF));
  bench.finish();
endtask
