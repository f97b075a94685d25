// ============================================================================
// uc1_short.svh  Use case 1 at line rate over 24 PRBs
// ============================================================================
// builds: a64_l16_c1
// seeds: 1

task automatic test_uc1_short();
  localparam int PRB_FIRST = 100;
  localparam int PRB_COUNT = 24;

  // Pilot on symbol 2 as a front-loaded reference, data on 3 to 5
  int  classes  [14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0};

  // Channel, mode and level of each slot
  int  slot_chan[ 4] = '{0, 1, 0, 1};
  int  slot_zf  [ 4] = '{0, 0, 1, 1};
  real slot_cond[ 4] = '{0.0, 0.0, 30.0, 20.0};
  real slot_snr [ 4] = '{20.0, 15.0, 30.0, 25.0};
  real slot_rms [ 4] = '{-18.0, -30.0, -24.0, -42.0};

  env = new("uc1_short", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 2_000_000;
  env.start();

  env.sc.k         = 16;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = PRB_FIRST;
  env.sc.prb_count = PRB_COUNT;
  env.sc.bto       = WEIGHT_DEADLINE;
  env.load_pilots(PRB_FIRST * 12, (PRB_FIRST + PRB_COUNT) * 12);
  env.watch_weights = 1'b1;

  // A bundle not valid within 2 us times out and its REs fail the comparison
  for (int i = 0; i < 4; i++) begin
    env.sc.chan     = slot_chan[i];
    env.sc.zf       = slot_zf[i];
    env.sc.cond_db  = slot_cond[i];
    env.sc.snr_db   = slot_snr[i];
    env.sc.rms_dbfs = slot_rms[i];
    env.clear_phase();
    env.run_next_slot(classes, 2, 5);
    env.drain();
    env.check_accuracy($sformatf("slot %0d", i));
  end

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) |
                (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS));
  env.finish(1);
endtask
