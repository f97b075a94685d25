// ============================================================================
// frame_wrap.svh  Frame and SFN wrap with a shrinking pilot
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

`include "nkr_slot_steps.svh"

function automatic nkr_scenario frame_wrap_config(int count);
  nkr_scenario s = new();
  s.k         = NKR_LAYERS;
  s.p         = 2;
  s.prb_first = 20;
  s.prb_count = count;
  s.snr_db    = 25.0;
  s.rms_dbfs  = -24.0;
  return s;
endfunction

// Starts at sfn 1023, so the run crosses the frame boundary and the SFN wrap.
// Slot 0 and 1 of the new frame repeat slot numbers whose earlier pilots
// covered 16 PRBs. Slot 0 commits an 8-PRB range and its data symbol still
// spans 16 PRBs, slot 1 returns to 16 PRBs but its pilot symbol stops after
// 8 of them.
task automatic test_frame_wrap();
  localparam int WIDE = 16;
  localparam int NARROW = 8;
  nkr_scenario wide_sc;
  nkr_scenario narrow_sc;
  int          classes[14];
  int          f;
  int          lo = 20 * 12;
  int          wide_hi = (20 + WIDE) * 12;
  int          narrow_hi = (20 + NARROW) * 12;
  string       what;

  steps_begin("frame_wrap", 2_500_000);
  env.load_pilots(lo, wide_hi);
  env.pos_sfn  = 1023;
  env.pos_slot = 0;
  wide_sc      = frame_wrap_config(WIDE);
  narrow_sc    = frame_wrap_config(NARROW);

  // Frame 1023, one commit at slot 0. Slots of no uplink symbol are left out
  // as a TDD frame leaves out its downlink slots.
  for (int slot = 0; slot < 19; slot++) begin
    if (slot % 3 != 0 && slot != 1) continue;
    wide_sc.chan = slot % 2;
    f = steps_draw(wide_sc);
    if (slot == 0) begin
      steps_write_shadow(wide_sc, f, 0, 10);
      steps_arm(1023, 0);
    end
    steps_classes(classes, slot % 4, slot % 4 + 1, slot % 4 + 1);
    env.pos_slot = slot;
    what = $sformatf("sfn 1023 slot %0d", slot);
    env.clear_phase();
    steps_run_slot(classes, lo, wide_hi);
    env.drain();
    steps_expect_detected(what);

    // Armed for slot 2, which carries no uplink symbol, so the commit must
    // wait for that slot to come round instead of landing in slot 3
    if (slot == 1) begin
      steps_write_shadow(narrow_sc, f, 0, 10);
      steps_arm(1023, 2);
    end
    if (slot == 9) steps_check_config_regs("sfn 1023 slot 9, armed for slot 2");
  end

  // Slot 19 ends with a second pilot on symbol 13
  void'(steps_draw(wide_sc));
  steps_classes(classes, 11, 12, 12);
  classes[13] = CLASS_PILOT;
  env.clear_phase();
  steps_run_slot(classes, lo, wide_hi);
  env.drain();
  steps_expect_detected("sfn 1023 slot 19");

  // Frame 0 slot 0 with data ahead of the slot's own pilot, then the narrow
  // pilot and a data symbol across the old range
  f = steps_draw(narrow_sc);
  steps_write_shadow(narrow_sc, f, 0, 10);
  steps_arm(0, 0);
  steps_classes(classes, 2, 3, 3);
  classes[0] = CLASS_DATA;
  env.set_schedule(0, classes);
  env.clear_phase();
  env.run_symbol(0, 0, 0, lo, narrow_hi);
  env.drain();
  steps_expect_flag("sfn 0 slot 0 symbol 0", FL_NO_WEIGHTS, 1'b1);
  if (nkr_dpi_model_figure(env.model, "re_measured") != 0.0) begin
    env.fail("sfn 0 slot 0 symbol 0: REs detected with the weights of another slot");
  end
  env.clear_phase();
  env.run_symbol(0, 0, 2, lo, narrow_hi);
  env.run_symbol(0, 0, 3, lo, wide_hi);
  env.advance_slot();
  env.drain();
  steps_expect_flag("sfn 0 slot 0 above the new range", FL_RANGE, 1'b1);
  steps_expect_flag("sfn 0 slot 0", FL_INVALID, 1'b0);
  if (nkr_dpi_model_figure(env.model, "re_measured") == 0.0) begin
    env.fail("sfn 0 slot 0: no RE within the new range was detected");
  end

  // Frame 0 slot 1 back on the full range, with a pilot over 8 PRBs only
  f = steps_draw(wide_sc);
  steps_write_shadow(wide_sc, f, 0, 10);
  steps_arm(0, 1);
  steps_classes(classes, 0, 1, 1);
  env.set_schedule(1, classes);
  env.clear_phase();
  env.run_symbol(0, 1, 0, lo, narrow_hi);
  env.run_symbol(0, 1, 1, lo, wide_hi);
  env.advance_slot();
  env.drain();
  steps_expect_flag("sfn 0 slot 1 above the pilot", FL_INVALID, 1'b1);
  steps_expect_flag("sfn 0 slot 1", FL_RANGE, 1'b0);
  if (nkr_dpi_model_figure(env.model, "re_measured") == 0.0) begin
    env.fail("sfn 0 slot 1: no RE under the pilot was detected");
  end

  // Frame 0 slot 2 clean again
  void'(steps_draw(wide_sc));
  steps_classes(classes, 0, 1, 1);
  env.clear_phase();
  steps_run_slot(classes, lo, wide_hi);
  env.drain();
  steps_expect_detected("sfn 0 slot 2");

  env.check_stream_counters();
  env.check_err((1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) | (1 << ERR_GEN_MISM) |
                (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF) | (1 << STEPS_ERR_CFG_LATE));
  env.finish(0);
endtask
