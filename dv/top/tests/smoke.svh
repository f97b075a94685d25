// ============================================================================
// smoke.svh  One slot, four PRBs, K = 4, pilot then data
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

task automatic test_smoke();
  int classes[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};

  env = new("smoke", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 200_000;
  env.start();

  // Configuration, schedule and pilots
  env.sc.k         = 4;
  env.sc.prb_first = 0;
  env.sc.prb_count = 4;
  env.sc.snr_db    = 20.0;
  env.sc.rms_dbfs  = -18.0;
  env.configure(0, 0);
  env.set_schedule(0, classes);
  env.load_pilots(0, 48);

  // Pilot and three data symbols
  env.run_slot(0, 0, 0, 3);
  env.drain();

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_WEIGHTS) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF));
  env.finish(1);
endtask
