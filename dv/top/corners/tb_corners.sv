// ============================================================================
// tb_corners.sv  Carrier edge, NO_WEIGHTS, bad channels and framing
// ============================================================================

module tb_corners;

  parameter int NKR_ANTENNAS = 64;
  parameter int NKR_LAYERS = 16;
  parameter int NKR_PRBS = 273;

  import nkr_tb_pkg::*;

  nkr_tb_harness #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_harness ();

  nkr_env env;
  int pilot_data[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int pilot_data2[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int pilot_last[14] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, CLASS_PILOT};
  int data_first[14] = '{
      CLASS_DATA,
      CLASS_DATA,
      CLASS_PILOT,
      CLASS_DATA,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0
  };

  // Default scenario of the small cases
  task automatic base();
    env.sc = new();
    env.sc.k = 4;
    env.sc.prb_first = 0;
    env.sc.prb_count = 4;
    env.sc.snr_db = 20.0;
    env.sc.rms_dbfs = -18.0;
  endtask

  task automatic check_flag(string what, int bit_index, bit expected);
    if (env.sb.flags_seen[bit_index] !== expected) begin
      env.fail(
          $sformatf(
          "%s: flag %0d %s on the outputs", what, bit_index, expected ? "never raised" : "raised"));
    end
  endtask

  // Counts of the saturated antennas against the model
  task automatic check_sat_counters(int first, int count);
    bit [31:0] v;
    for (int a = first; a < first + count; a++) begin
      automatic longint e = nkr_dpi_model_reg(env.model, 'h800 + 4 * a);
      env.apb.rd(REG_SAT_BASE + 16'(4 * a), v);
      if (longint'(v) != e) env.fail($sformatf("SAT %0d reads %0d, expected %0d", a, v, e));
    end
  endtask

  // Data symbol with a short, a long, a repeated and an out-of-range RE
  task automatic framing_symbol(int sfn, int slot, int sym);
    for (int s = 0; s < 48; s++) begin
      re_shape_e shape = RE_NORMAL;
      if (s == 5) shape = RE_SHORT;
      if (s == 9) shape = RE_LONG;
      env.drv.send_re(make_tag(s, sfn, slot, sym), 1'b0, shape);
      if (s == 21) env.drv.send_re(make_tag(21, sfn, slot, sym), 1'b0);
    end
    env.drv.send_re(make_tag(60, sfn, slot, sym), 1'b0);
  endtask

  initial begin
    longint sym_start;
    #0.001;
    env = new("corners", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
    env.max_cycles = 3_000_000;
    env.start();
    base();
    env.load_pilots(0, 136 * 12);
    env.load_pilots(268 * 12, 273 * 12);

    // Odd final bundle at the carrier edge, an all-zero and four saturated
    // antennas
    base();
    env.sc.k = 8;
    env.sc.prb_first = 268;
    env.sc.prb_count = 5;
    env.sc.zero_ant = 5;
    env.sc.sat_ant = 8;
    env.sc.sat_count = 4;
    env.sc.data_sat = 1;
    env.run_next_slot(pilot_data, 0, 1);
    env.drain();
    check_flag("edge", FL_IN_SAT, 1'b1);
    check_sat_counters(4, 12);

    // A pilot at the end of a slot, then the next slot's data symbols
    // before its own pilot
    base();
    env.note("pilot on symbol 13, then data on symbols 0 and 1 of the next slot");
    env.run_next_slot(pilot_last, 13, 13);
    env.sb.flags_seen = '0;
    env.configure(env.pos_sfn, env.pos_slot, 1'b0);
    env.set_schedule(env.pos_slot, data_first);
    env.run_slot(env.pos_sfn, env.pos_slot, 0, 1);
    env.drain();
    check_flag("data before the slot's pilot", FL_NO_WEIGHTS, 1'b1);
    env.sb.flags_seen = '0;
    env.run_slot(env.pos_sfn, env.pos_slot, 2, 3);
    env.advance_slot();
    env.drain();
    check_flag("data after the slot's pilot", FL_NO_WEIGHTS, 1'b0);

    // Two identical users, MMSE and ZF, estimated at 40 dB SNR. The MMSE
    // threshold is raised to 16 sigma^2 because the pivot of a twin pair
    // with estimated channels is about 6 sigma^2.
    for (int zf = 0; zf < 2; zf++) begin
      base();
      env.sc.k = 8;
      env.sc.zf = zf;
      env.sc.twin_a = 1;
      env.sc.twin_b = 5;
      env.sc.snr_db = 40.0;
      env.sc.mm_th = 'h1000;
      env.clear_phase();
      env.run_next_slot(pilot_data2, 0, 2);
      env.drain();
      check_flag(zf != 0 ? "ZF identical users" : "MMSE identical users",
                 zf != 0 ? FL_ILL_COND : FL_NEAR_SING, 1'b1);
      if (env.sb.flags_seen[10]) env.fail("identical users: an output mantissa was clamped");
      env.check_accuracy(
          zf != 0 ? "ZF identical users, other layers" : "MMSE identical users, other layers");
    end

    // Framing errors in a data symbol, then a clean data symbol
    base();
    env.sb.flags_seen = '0;
    env.configure(env.pos_sfn, env.pos_slot);
    env.set_schedule(env.pos_slot, pilot_data2);
    env.note("framing errors");
    env.run_slot(env.pos_sfn, env.pos_slot, 0, 0);
    sym_start = u_harness.vchip[0].cycle;
    framing_symbol(env.pos_sfn, env.pos_slot, 1);
    while (u_harness.vchip[0].cycle - sym_start < longint'(SYMBOL_PERIOD)) @(posedge u_harness.clk);
    env.run_slot(env.pos_sfn, env.pos_slot, 2, 2);
    env.advance_slot();
    env.drain();
    check_flag("framing", FL_FRAMING, 1'b1);
    check_flag("framing", FL_RANGE, 1'b1);

    // 136 bundles of one PRB at K = 12; every bundle must be valid before
    // the next symbol's RE of it
    base();
    env.sc.k = 12;
    env.sc.p = 1;
    env.sc.prb_count = 136;
    env.sc.bto = SYMBOL_PERIOD - 536;
    env.clear_phase();
    env.run_next_slot(pilot_data, 0, 1);
    env.drain();
    check_flag("1-PRB bundles", FL_INVALID, 1'b0);
    env.check_accuracy("1-PRB bundles at K = 12");

    // K not a multiple of L, with lane gain exponents above and below the
    // reference
    for (int i = 0; i < 2; i++) begin
      base();
      env.sc.k = i == 0 ? 5 : 13;
      env.sc.prb_count = 8;
      env.sc.gain_mode = 1;
      env.sc.gain_ref = 3;
      env.sc.snr_db = 20.0;
      env.clear_phase();
      env.run_next_slot(pilot_data, 0, 1);
      env.drain();
      env.check_accuracy($sformatf("K = %0d, L = 4", env.sc.k));
    end

    // -42 dBFS at a post-detection SINR near 30 dB
    base();
    env.sc.k = 16;
    env.sc.prb_count = 8;
    env.sc.rms_dbfs = -42.0;
    env.sc.snr_db = 13.0;
    env.clear_phase();
    env.run_next_slot(pilot_data2, 0, 2);
    env.drain();
    env.check_accuracy("-42 dBFS, SINR 30 dB");

    env.check_stream_counters();
    env.check_counter(CNT_FRAMING, "FRAMING");
    env.check_err(
        (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) | (1 << ERR_BUNDLE_TO) |
                  (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF));
    env.finish(0);
  end

endmodule
