// ============================================================================
// bad_input.svh  Bundle timeout, pilot framing and identical users
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

`include "nkr_slot_steps.svh"

function automatic nkr_scenario bad_input_config(int k);
  nkr_scenario s = new();
  s.k         = k;
  s.p         = 2;
  s.prb_first = 40;
  s.prb_count = 8;
  s.snr_db    = 25.0;
  s.rms_dbfs  = -24.0;
  return s;
endfunction

// Pilot symbol with a short RE in bundle 0, a long RE in bundle 1 and two
// swapped subcarriers in bundle 2, with bundle 3 clean
task automatic bad_input_pilot(int sfn, int slot, int sym, int lo);
  longint t0 = u_harness.vchip[0].cycle;
  for (int i = 0; i < 96; i++) begin
    int        sc = lo + i;
    re_shape_e shape = RE_NORMAL;
    if (i == 5) shape = RE_SHORT;
    if (i == 33) shape = RE_LONG;
    if (i == 60) sc = lo + 61;
    if (i == 61) sc = lo + 60;
    env.drv.send_re(make_tag(sc, sfn, slot, sym), 1'b1, shape);
  end
  while (u_harness.vchip[0].cycle - t0 < longint'(SYMBOL_PERIOD)) @(negedge u_harness.clk);
endtask

// Data symbol with a subcarrier that goes back by three
task automatic bad_input_data(int sfn, int slot, int sym, int lo);
  longint t0 = u_harness.vchip[0].cycle;
  for (int i = 0; i < 96; i++) begin
    int sc = lo + i;
    if (i == 80) sc = lo + 77;
    env.drv.send_re(make_tag(sc, sfn, slot, sym), 1'b0);
  end
  while (u_harness.vchip[0].cycle - t0 < longint'(SYMBOL_PERIOD)) @(negedge u_harness.clk);
endtask

task automatic test_bad_input();
  nkr_scenario s;
  int          classes[14];
  int          f;
  int          lo = 40 * 12;
  int          hi = 48 * 12;
  longint      checked;

  steps_begin("bad_input", 1_500_000);
  env.load_pilots(lo, hi);
  steps_classes(classes, 0, 1, 1);

  // Bundle timeout between two slots of valid weights on the same bundles.
  // CFG_BTO = 1 is more than NKR_WST_SLOTS + 4 cycles below any weight-ready
  // time, so every bundle of the middle slot must time out.
  s = bad_input_config(NKR_LAYERS);
  for (int i = 0; i < 3; i++) begin
    s.bto = i == 1 ? 1 : 4096;
    f     = steps_draw(s);
    steps_write_shadow(s, f, 0, 10);
    steps_arm(env.pos_sfn, env.pos_slot);
    env.clear_phase();
    checked = env.sb.checked;
    nkr_dpi_model_force_timeout(env.model, i == 1 ? 1 : 0);
    steps_run_slot(classes, lo, hi);
    nkr_dpi_model_force_timeout(env.model, 0);
    env.drain();
    if (i == 1) begin
      steps_expect_flag("CFG_BTO = 1", FL_INVALID, 1'b1);
      if (nkr_dpi_model_figure(env.model, "re_measured") != 0.0) begin
        env.fail("CFG_BTO = 1: REs of timed-out bundles were detected");
      end
      if (env.sb.checked - checked != 96) begin
        env.fail($sformatf("CFG_BTO = 1: %0d outputs for 96 data REs", env.sb.checked - checked));
      end
    end else begin
      steps_expect_detected($sformatf("CFG_BTO = 4096, slot %0d", i));
    end
  end

  // Framing errors inside a pilot symbol close bundles 0 to 2 invalid
  s = bad_input_config(NKR_LAYERS < 8 ? NKR_LAYERS : 8);
  f = steps_draw(s);
  steps_write_shadow(s, f, 0, 10);
  steps_arm(env.pos_sfn, env.pos_slot);
  env.set_schedule(env.pos_slot, classes);
  env.clear_phase();
  bad_input_pilot(env.pos_sfn, env.pos_slot, 0, lo);
  bad_input_data(env.pos_sfn, env.pos_slot, 1, lo);
  env.advance_slot();
  env.drain();
  steps_expect_flag("pilot framing", FL_INVALID, 1'b1);
  steps_expect_flag("data order", FL_FRAMING, 1'b1);
  if (nkr_dpi_model_figure(env.model, "re_measured") == 0.0) begin
    env.fail("pilot framing: the clean bundle was not detected");
  end

  // Two identical users in one cover group at full K. Estimate noise puts the
  // twin pivot at up to about 31 sigma^2, so the MMSE threshold is 64 sigma^2.
  for (int zf = 0; zf < 2; zf++) begin
    string what = zf != 0 ? "ZF identical users" : "MMSE identical users";
    s        = bad_input_config(NKR_LAYERS);
    s.zf     = zf;
    s.twin_a = 2;
    s.twin_b = 3;
    s.snr_db = 40.0;
    s.mm_th  = 'h4000;
    f        = steps_draw(s);
    steps_write_shadow(s, f, 0, 10);
    steps_arm(env.pos_sfn, env.pos_slot);
    env.clear_phase();
    steps_run_slot(classes, lo, hi);
    env.drain();
    steps_expect_flag(what, zf != 0 ? FL_ILL_COND : FL_NEAR_SING, 1'b1);
    steps_expect_flag(what, STEPS_FL_OUT_SAT, 1'b0);
    steps_expect_detected(what);
  end

  env.check_stream_counters();
  env.check_counter(CNT_FRAMING, "FRAMING");
  env.check_err((1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) | (1 << ERR_GEN_MISM) |
                (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS) | (1 << STEPS_ERR_CFG_LATE));
  env.finish(0);
endtask
