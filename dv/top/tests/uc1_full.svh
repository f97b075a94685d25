// ============================================================================
// uc1_full.svh  Use case 1 acceptance run over the full carrier
// ============================================================================
// builds: a64_l16_c1
// seeds: 1
// suite: accept

task automatic test_uc1_full();
  localparam int SLOTS = 8;

  // Pilots on symbols 2 and 11, data on every other symbol. Symbols 0 and 1
  // precede the slot's first pilot and come out flagged NO_WEIGHTS.
  int  classes  [   14] = '{
      CLASS_DATA, CLASS_DATA, CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_DATA,
      CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_PILOT, CLASS_DATA, CLASS_DATA
  };

  // Input level from -6 to -42 dBFS in both modes, condition numbers to 30 dB
  real slot_rms [SLOTS] = '{-6.0, -18.0, -30.0, -42.0, -6.0, -18.0, -30.0, -42.0};
  int  slot_zf  [SLOTS] = '{0, 0, 0, 0, 1, 1, 1, 1};
  int  slot_chan[SLOTS] = '{0, 1, 0, 1, 1, 0, 1, 0};
  real slot_cond[SLOTS] = '{10.0, 0.0, 30.0, 20.0, 0.0, 30.0, 20.0, 30.0};
  real slot_snr [SLOTS] = '{20.0, 25.0, 30.0, 25.0, 20.0, 30.0, 25.0, 30.0};

  env = new("uc1_full", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 40_000_000;
  env.start();

  env.sc.k         = 16;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = 0;
  env.sc.prb_count = 273;
  // The bound monitor times each bundle at its valid write and fails a run
  // past 2 us, so CFG_BTO sits at the deadline and every bundle must be valid
  env.sc.bto       = WEIGHT_DEADLINE;
  env.load_pilots(0, 273 * 12);
  env.watch_weights = 1'b1;

  for (int i = 0; i < SLOTS; i++) begin
    env.sc.chan     = slot_chan[i];
    env.sc.zf       = slot_zf[i];
    env.sc.cond_db  = slot_cond[i];
    env.sc.snr_db   = slot_snr[i];
    env.sc.rms_dbfs = slot_rms[i];
    env.clear_phase();
    env.run_next_slot(classes);
    env.drain();
    env.check_accuracy($sformatf("slot %0d", i));
  end

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) |
                (1 << ERR_FIFO_OVF));
  env.finish(1);
endtask
