// ============================================================================
// edge_bundles.svh  Odd final bundles at the carrier edge
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

`include "nkr_slot_steps.svh"

task automatic test_edge_bundles();
  // Final bundle of 7 PRBs, one shorter than P, a single PRB, whole carrier
  int          first[4] = '{262, 270, 272, 0};
  int          count[4] = '{11, 3, 1, 273};
  int          p[4] = '{4, 4, 1, 2};
  nkr_scenario s;
  int          classes[14];
  int          f;
  bit   [31:0] v;

  steps_begin("edge_bundles", 1_500_000);
  env.load_pilots(0, NKR_PRBS * 12);
  steps_classes(classes, 0, 1, 1);

  for (int i = 0; i < 4; i++) begin
    string what;
    s           = new();
    s.p         = p[i];
    s.prb_first = first[i];
    s.prb_count = count[i];
    s.k         = NKR_LAYERS;
    if (s.k > 12 * (p[i] < count[i] ? p[i] : count[i])) s.k = 12 * (p[i] < count[i] ? p[i] : count[i]);
    s.snr_db    = 25.0;
    s.rms_dbfs  = -18.0;
    s.chan      = i % 2;
    // All-zero antenna and four antennas saturated in pilots and data
    if (i == 0) begin
      s.zero_ant  = 3;
      s.sat_ant   = 10;
      s.sat_count = 4;
      s.data_sat  = 1;
    end
    f    = steps_draw(s);
    what = $sformatf("P %0d, PRB %0d+%0d, K %0d", s.p, s.prb_first, s.prb_count, s.k);
    env.note(what);
    steps_write_shadow(s, f, 0, 10);
    steps_arm(env.pos_sfn, env.pos_slot);
    env.clear_phase();
    steps_run_slot(classes, s.prb_first * 12, (s.prb_first + s.prb_count) * 12);
    env.drain();
    steps_expect_detected(what);
    if (i == 0) begin
      steps_expect_flag(what, FL_IN_SAT, 1'b1);
      for (int a = 0; a < 16; a++) begin
        longint expected = nkr_dpi_model_reg(env.model, 'h800 + 4 * a);
        env.apb.rd(REG_SAT_BASE + 16'(4 * a), v);
        if (longint'(v) != expected) begin
          env.fail($sformatf("SAT %0d reads %0d, expected %0d", a, v, expected));
        end
      end
    end
  end

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) |
                (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS) | (1 << STEPS_ERR_CFG_LATE));
  env.finish(0);
endtask
