// ============================================================================
// sweep.svh  Short MMSE and ZF run at the build's sizes
// ============================================================================
// builds: a16_l4_c1 a32_l8_c1 a64_l8_c1
// seeds: 1

task automatic test_sweep();
  int classes[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};

  env = new("sweep", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 400_000;
  env.start();
  env.note($sformatf("build of %0d antennas and %0d layers", NKR_ANTENNAS, NKR_LAYERS));
  env.sc.k         = NKR_LAYERS;
  env.sc.prb_first = 30;
  env.sc.prb_count = 8;
  env.sc.snr_db    = 20.0;
  env.sc.rms_dbfs  = -24.0;
  env.load_pilots(30 * 12, 38 * 12);

  // MMSE on a Rayleigh channel, then ZF on a Kronecker channel
  for (int zf = 0; zf < 2; zf++) begin
    env.sc.zf   = zf;
    env.sc.chan = zf;
    env.clear_phase();
    env.run_next_slot(classes, 0, 2);
    env.drain();
    env.check_accuracy(zf != 0 ? "ZF" : "MMSE");
  end

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_BUNDLE_TO) |
                (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS));
  env.finish(1);
endtask
