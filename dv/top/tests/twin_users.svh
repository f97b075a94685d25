// ============================================================================
// twin_users.svh  Two identical users in MMSE and ZF
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

task automatic twin_users_check_flag(string what, int bit_index);
  if (!env.sb.flags_seen[bit_index]) begin
    env.fail($sformatf("%s: flag %0d never raised on the outputs", what, bit_index));
  end
endtask

task automatic test_twin_users();
  int pilot_data2[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};

  env = new("twin_users", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 300_000;
  env.start();
  env.load_pilots(0, 4 * 12);

  // Two identical users, MMSE and ZF, estimated at 40 dB SNR. Estimate
  // noise puts the pivot of a twin pair with 2-PRB bundles at up to about
  // 31 sigma^2, below the reset threshold of 64 sigma^2.
  for (int zf = 0; zf < 2; zf++) begin
    env.sc           = new();
    env.sc.k         = 8;
    env.sc.zf        = zf;
    env.sc.prb_count = 4;
    env.sc.twin_a    = 1;
    env.sc.twin_b    = 5;
    env.sc.snr_db    = 40.0;
    env.sc.rms_dbfs  = -18.0;
    env.clear_phase();
    env.run_next_slot(pilot_data2, 0, 2);
    env.drain();
    twin_users_check_flag(zf != 0 ? "ZF identical users" : "MMSE identical users",
                          zf != 0 ? FL_ILL_COND : FL_NEAR_SING);
    if (env.sb.flags_seen[10]) env.fail("identical users: an output mantissa was clamped");
    env.check_accuracy(zf != 0 ? "ZF identical users, other layers" :
                                 "MMSE identical users, other layers");
  end

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) |
                (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS));
  env.finish(0);
endtask
