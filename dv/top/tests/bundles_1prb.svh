// ============================================================================
// bundles_1prb.svh  136 bundles of one PRB at K = 12
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

task automatic test_bundles_1prb();
  int classes[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};

  env = new("bundles_1prb", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 300_000;
  env.start();
  env.load_pilots(0, 136 * 12);

  // The backlog of one-PRB bundles waits in the weight store. The bundle
  // timeout is set to the next symbol's first RE of the last bundle, every
  // bundle must be valid before the next symbol's RE of it, and the worst
  // weight-ready time is reported.
  env.sc.k          = 12;
  env.sc.p          = 1;
  env.sc.prb_first  = 0;
  env.sc.prb_count  = 136;
  env.sc.bto        = SYMBOL_PERIOD - 536;
  env.watch_weights = 1'b1;
  env.clear_phase();
  env.run_next_slot(classes, 0, 1);
  env.drain();
  if (env.sb.flags_seen[FL_INVALID]) env.fail("an RE of a 1-PRB bundle flagged INVALID");
  env.check_accuracy("1-PRB bundles at K = 12");

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) |
                (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS));
  env.finish(1);
endtask
