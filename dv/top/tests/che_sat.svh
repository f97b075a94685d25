// ============================================================================
// che_sat.svh  Antennas saturated during a pilot
// ============================================================================
// builds: a16_l4_c1
// seeds: 1

// Two antennas saturate by 30 dB in the pilot symbol alone. IN_SAT must be
// set in ERR while no data RE carries the IN_SAT flag, the SAT a counts,
// the EST_SAT counter and the estimate flags of the data REs must follow the
// model, and a clean slot after it must be exact. EST_SAT counts a bundle
// once however many of its estimates were clamped.

localparam int CHE_SAT_ANT   = 3;
localparam int CHE_SAT_COUNT = 2;
localparam int CHE_CNT_EST_SAT = 5;

task automatic test_che_sat();
  int        classes[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  bit [31:0] v;

  env = new("che_sat", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 500_000;
  env.start();
  env.sc.k         = NKR_LAYERS;
  env.sc.prb_first = 40;
  env.sc.prb_count = 8;
  env.load_pilots(env.sc.prb_first * 12, (env.sc.prb_first + env.sc.prb_count) * 12);

  // Saturated pilot, clean data
  env.sc.sat_ant   = CHE_SAT_ANT;
  env.sc.sat_count = CHE_SAT_COUNT;
  env.sc.data_sat  = 0;
  env.clear_phase();
  env.run_next_slot(classes, 0, 1);
  env.drain();
  env.apb.rd(REG_ERR, v);
  env.note($sformatf("saturated pilot: ERR %06x, SAT %0d %0d, EST_SAT bundles %0d", v,
                     CHE_SAT_ANT, nkr_dpi_model_reg(env.model, 'h800 + 4 * CHE_SAT_ANT),
                     longint'(nkr_dpi_model_figure(env.model, "cnt5"))));
  if (!v[ERR_IN_SAT]) env.fail($sformatf("ERR 0x%06x lacks IN_SAT after a saturated pilot", v));
  if (env.sb.flags_seen[FL_IN_SAT]) env.fail("IN_SAT on a data RE whose samples did not saturate");
  for (int a = 0; a < NKR_ANTENNAS; a++) begin
    longint expected = nkr_dpi_model_reg(env.model, 'h800 + 4 * a);
    env.apb.rd(REG_SAT_BASE + 16'(4 * a), v);
    if (longint'(v) != expected) env.fail($sformatf("SAT %0d reads %0d, expected %0d", a, v, expected));
  end
  env.check_counter(CHE_CNT_EST_SAT, "EST_SAT");

  // Clean slot
  env.sc.sat_ant   = -1;
  env.sc.sat_count = 0;
  env.clear_phase();
  env.run_next_slot(classes, 0, 1);
  env.drain();
  env.check_stream_counters();
  env.check_counter(CHE_CNT_EST_SAT, "EST_SAT");
  env.check_err((1 << ERR_NO_SLOT) | (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) |
                (1 << ERR_FIFO_OVF) | (1 << ERR_UL_OVF) | (1 << ERR_PILOT_UNSET) |
                (1 << ERR_FRAMING));
  env.finish(0);
endtask
