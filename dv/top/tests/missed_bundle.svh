// ============================================================================
// missed_bundle.svh  Data behind a bundle its pilot never opened
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

`include "nkr_slot_steps.svh"

// The pilot symbol starts at bundle 1, so bundle 0 of its generation is never
// allocated. Under a bundle timeout longer than the gap to the data symbol,
// the data REs of bundle 0 wait for the timeout, and the rest of the burst
// must queue behind them without loss.
task automatic test_missed_bundle();
  nkr_scenario s = new();
  int          classes[14];
  int          f;

  steps_begin("missed_bundle", 1_000_000);
  s.k         = NKR_LAYERS;
  s.p         = 2;
  s.prb_first = 40;
  s.prb_count = 60;
  s.snr_db    = 25.0;
  s.rms_dbfs  = -24.0;
  s.bto       = 30000;
  env.load_pilots(40 * 12, 100 * 12);
  steps_classes(classes, 0, 1, 1);

  // A control slot with the whole pilot, then the pilot without bundle 0
  for (int i = 0; i < 2; i++) begin
    f = steps_draw(s);
    steps_write_shadow(s, f, 0, 10);
    steps_arm(env.pos_sfn, env.pos_slot);
    env.set_schedule(env.pos_slot, classes);
    env.clear_phase();
    env.run_symbol(env.pos_sfn, env.pos_slot, 0, (i == 0 ? 40 : 42) * 12, 100 * 12);
    env.run_symbol(env.pos_sfn, env.pos_slot, 1, 40 * 12, 100 * 12);
    env.advance_slot();
    env.drain(40000);
    if (i == 0) steps_expect_detected("whole pilot");
    else steps_expect_flag("pilot without bundle 0", FL_INVALID, 1'b1);
  end

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF) |
                (1 << ERR_NO_WEIGHTS) | (1 << STEPS_ERR_CFG_LATE));
  env.finish(0);
endtask
