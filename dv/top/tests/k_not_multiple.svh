// ============================================================================
// k_not_multiple.svh  Noise and SINR with K not a multiple of L
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

task automatic test_k_not_multiple();
  localparam real NOISE_LIMIT_DB = 0.25;

  int classes[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int ks     [ 4] = '{5, 6, 13, 14};

  env = new("k_not_multiple", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 600_000;
  env.start();
  env.load_pilots(0, 24 * 12);

  // The reported noise is checked against the generator's own noise
  // variance, so a wrong degree-of-freedom count shows as a bias. Leaving
  // out the unused cover codes would read 1.4 dB high at K = 13.
  foreach (ks[i]) begin
    real truth;
    real mean;
    real bias_db;

    env.sc           = new();
    env.sc.k         = ks[i];
    env.sc.l         = 4;
    env.sc.p         = 2;
    env.sc.prb_count = 24;
    env.sc.chan      = i % 2;
    env.sc.snr_db    = 20.0;
    env.sc.rms_dbfs  = -24.0;
    env.clear_phase();
    env.run_next_slot(classes, 0, 1);
    env.drain();
    env.check_accuracy($sformatf("K = %0d, L = 4", ks[i]));

    truth = nkr_dpi_gen_get(env.gen, "noise_power");
    if (env.sb.noise_count == 0) begin
      env.fail($sformatf("K = %0d: no detected RE", ks[i]));
      continue;
    end
    mean    = env.sb.noise_sum / env.sb.noise_count;
    bias_db = 10.0 * $log10(mean / truth);
    $display("FIGURES k_not_multiple: K = %0d, reported noise %.1f, generated %.1f, bias %.3f dB",
             ks[i], mean, truth, bias_db);
    if (bias_db > NOISE_LIMIT_DB || bias_db < -NOISE_LIMIT_DB) begin
      env.fail($sformatf("K = %0d: noise biased by %.3f dB", ks[i], bias_db));
    end
  end

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_BUNDLE_TO) |
                (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS));
  env.finish(1);
endtask
