// ============================================================================
// gains_level.svh  Lane gains with K = 5 and 13, -42 dBFS at 30 dB
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

task automatic test_gains_level();
  int pilot_data [14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int pilot_data2[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};

  env = new("gains_level", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 400_000;
  env.start();
  env.load_pilots(0, 8 * 12);

  // K not a multiple of L, with lane gain exponents above and below the reference
  for (int i = 0; i < 2; i++) begin
    env.sc           = new();
    env.sc.k         = i == 0 ? 5 : 13;
    env.sc.prb_count = 8;
    env.sc.gain_mode = 1;
    env.sc.gain_ref  = 3;
    env.sc.snr_db    = 20.0;
    env.sc.rms_dbfs  = -18.0;
    env.clear_phase();
    env.run_next_slot(pilot_data, 0, 1);
    env.drain();
    env.check_accuracy($sformatf("K = %0d, L = 4, lane gains", env.sc.k));
  end

  // -42 dBFS at 13 dB per-antenna SNR, about 30 dB SINR after detection
  env.sc           = new();
  env.sc.k         = 16;
  env.sc.prb_count = 8;
  env.sc.rms_dbfs  = -42.0;
  env.sc.snr_db    = 13.0;
  env.clear_phase();
  env.run_next_slot(pilot_data2, 0, 2);
  env.drain();
  env.check_accuracy("-42 dBFS, SINR 30 dB");

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) |
                (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS));
  env.finish(1);
endtask
