// ============================================================================
// corners.svh  Carrier edge, NO_WEIGHTS and framing
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

// Default scenario of the small cases
task automatic corners_base();
  env.sc           = new();
  env.sc.k         = 4;
  env.sc.prb_first = 0;
  env.sc.prb_count = 4;
  env.sc.snr_db    = 20.0;
  env.sc.rms_dbfs  = -18.0;
endtask

task automatic corners_check_flag(string what, int bit_index, bit expected);
  if (env.sb.flags_seen[bit_index] !== expected) begin
    env.fail($sformatf("%s: flag %0d %s on the outputs", what, bit_index,
                       expected ? "never raised" : "raised"));
  end
endtask

// Saturation counts against the model
task automatic corners_check_sat(int first, int count);
  bit [31:0] v;
  for (int a = first; a < first + count; a++) begin
    longint expected = nkr_dpi_model_reg(env.model, 'h800 + 4 * a);
    env.apb.rd(REG_SAT_BASE + 16'(4 * a), v);
    if (longint'(v) != expected) env.fail($sformatf("SAT %0d reads %0d, expected %0d", a, v, expected));
  end
endtask

// Data symbol with a short, a long, a repeated and an out-of-range RE
task automatic corners_framing_symbol(int sfn, int slot, int sym);
  for (int s = 0; s < 48; s++) begin
    re_shape_e shape = RE_NORMAL;
    if (s == 5) shape = RE_SHORT;
    if (s == 9) shape = RE_LONG;
    env.drv.send_re(make_tag(s, sfn, slot, sym), 1'b0, shape);
    if (s == 21) env.drv.send_re(make_tag(21, sfn, slot, sym), 1'b0);
  end
  env.drv.send_re(make_tag(60, sfn, slot, sym), 1'b0);
endtask

task automatic test_corners();
  int     pilot_data [14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int     pilot_data2[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int     pilot_last [14] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, CLASS_PILOT};
  int     data_first [14] = '{CLASS_DATA, CLASS_DATA, CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  longint sym_start;

  env = new("corners", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 3_000_000;
  env.start();
  corners_base();
  env.load_pilots(0, 4 * 12);
  env.load_pilots(268 * 12, 273 * 12);

  // Odd final bundle at the carrier edge, one all-zero and four saturated antennas
  corners_base();
  env.sc.k         = 8;
  env.sc.prb_first = 268;
  env.sc.prb_count = 5;
  env.sc.zero_ant  = 5;
  env.sc.sat_ant   = 8;
  env.sc.sat_count = 4;
  env.sc.data_sat  = 1;
  env.run_next_slot(pilot_data, 0, 1);
  env.drain();
  corners_check_flag("edge", FL_IN_SAT, 1'b1);
  corners_check_sat(4, 12);

  // Pilot at the end of a slot, then the next slot's data before its own pilot
  corners_base();
  env.note("pilot on symbol 13, then data on symbols 0 and 1 of the next slot");
  env.run_next_slot(pilot_last, 13, 13);
  env.sb.flags_seen = '0;
  env.configure(env.pos_sfn, env.pos_slot, 1'b0);
  env.set_schedule(env.pos_slot, data_first);
  env.run_slot(env.pos_sfn, env.pos_slot, 0, 1);
  env.drain();
  corners_check_flag("data before the slot's pilot", FL_NO_WEIGHTS, 1'b1);
  env.sb.flags_seen = '0;
  env.run_slot(env.pos_sfn, env.pos_slot, 2, 3);
  env.advance_slot();
  env.drain();
  corners_check_flag("data after the slot's pilot", FL_NO_WEIGHTS, 1'b0);

  // Framing errors in a data symbol, then a clean data symbol
  corners_base();
  env.sb.flags_seen = '0;
  env.configure(env.pos_sfn, env.pos_slot);
  env.set_schedule(env.pos_slot, pilot_data2);
  env.note("framing errors");
  env.run_slot(env.pos_sfn, env.pos_slot, 0, 0);
  sym_start = u_harness.vchip[0].cycle;
  corners_framing_symbol(env.pos_sfn, env.pos_slot, 1);
  while (u_harness.vchip[0].cycle - sym_start < longint'(SYMBOL_PERIOD)) @(posedge u_harness.clk);
  env.run_slot(env.pos_sfn, env.pos_slot, 2, 2);
  env.advance_slot();
  env.drain();
  corners_check_flag("framing", FL_FRAMING, 1'b1);
  corners_check_flag("framing", FL_RANGE, 1'b1);

  env.check_stream_counters();
  env.check_counter(CNT_FRAMING, "FRAMING");
  env.check_err((1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) | (1 << ERR_BUNDLE_TO) |
                (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF));
  env.finish(0);
endtask
