// ============================================================================
// generations.svh  Two generations in a slot, every RE against its own
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

task automatic test_generations();
  int     classes[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_PILOT, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int     lo;
  int     hi;
  int     data_res = 0;
  bit [31:0] v;

  env = new("generations", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 1_000_000;
  env.start();
  env.sc.k         = 8;
  env.sc.p         = 2;
  env.sc.prb_first = 40;
  env.sc.prb_count = 13;
  env.sc.snr_db    = 25.0;
  env.sc.rms_dbfs  = -18.0;
  env.load_pilots(40 * 12, 53 * 12);
  env.watch_weights = 1'b1;
  lo = 40 * 12;
  hi = 53 * 12;

  // Every bundle draws its own channel, and the second pilot of each slot
  // sees new channels, so weights of another bundle or generation cannot
  // reproduce an output bit for bit
  for (int slot = 0; slot < 2; slot++) begin
    env.sc.zf = slot;
    env.configure(env.pos_sfn, env.pos_slot);
    env.set_schedule(env.pos_slot, classes);
    env.run_slot(env.pos_sfn, env.pos_slot, 0, 1);
    nkr_dpi_gen_new_slot(env.gen);
    env.run_slot(env.pos_sfn, env.pos_slot, 2, 4);
    env.advance_slot();
    data_res += 3 * (hi - lo);
  end
  env.drain();

  // Exactly one output per data RE
  if (env.sb.checked != longint'(data_res)) begin
    env.fail($sformatf("%0d outputs for %0d data REs", env.sb.checked, data_res));
  end
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_UL_RE_OUT), v);
  if (v != 32'(data_res)) env.fail($sformatf("UL_RE_OUT counts %0d, %0d data REs sent", v, data_res));
  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_BUNDLE_TO) |
                (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF) |
                (1 << ERR_NO_WEIGHTS));
  env.finish(1);
endtask
