// ============================================================================
// close_pilots.svh  Pilot within the weight latency of the one before
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2

`include "nkr_slot_steps.svh"

// Each trial is one slot of four symbols sent without their symbol periods,
// which the input rules of the interface datasheet (section 4.3) forbid:
// pilot A, a short data symbol D right behind it, pilot B a chosen offset
// after A's last beat and, once B's weights are ready, B's data symbol. The
// offsets sweep pilot B across the weight latency of A's bundles, so that B
// supersedes generation A while some of its bundles are between gram and
// wgen. For this input the datasheet still requires exactly one output per
// data RE in order, and an RE detected only with its own bundle's and
// generation's weights, else zeros with E = 0 and the flag of the cause
// (sections 4.4 and 4.5). Every RE of D must therefore equal the model or
// leave as zeros with GEN_MISM, and every RE of B's data must equal the
// model. A legal slot follows the trials and must be exact with every bundle
// valid.

localparam int CLOSE_PRB_FIRST = 40;
localparam int CLOSE_PRB_COUNT = 8;
localparam int CLOSE_D_PER_BUNDLE = 2;
localparam int CLOSE_OFFSETS = 14;

task automatic close_classes(output int classes[14]);
  for (int y = 0; y < 14; y++) classes[y] = CLASS_NONE;
  classes[0] = CLASS_PILOT;
  classes[1] = CLASS_DATA;
  classes[2] = CLASS_PILOT;
  classes[3] = CLASS_DATA;
endtask

task automatic close_counter(int n, output longint value);
  bit [31:0] v;
  env.apb.rd(REG_CNT_BASE + 16'(4 * n), v);
  value = longint'(v);
endtask

task automatic test_close_pilots();
  int     classes[14];
  int     lo = CLOSE_PRB_FIRST * 12;
  int     hi = (CLOSE_PRB_FIRST + CLOSE_PRB_COUNT) * 12;
  int     bundle_sc;
  int     bundles;
  int     offset;
  int     crowded = 0;
  int     short_trials = 0;
  longint dropped = 0;
  longint zeroed = 0;
  int     data_res = 0;
  longint ok_before;
  longint ok_after;
  longint model_ok_before;
  longint flag_count;
  bit     [31:0] v;

  steps_begin("close_pilots", 1_500_000);
  env.sc.p         = env.seed % 2 != 0 ? 2 : 1;
  env.sc.k         = NKR_LAYERS < 12 * env.sc.p ? NKR_LAYERS : 12 * env.sc.p;
  env.sc.prb_first = CLOSE_PRB_FIRST;
  env.sc.prb_count = CLOSE_PRB_COUNT;
  env.sc.snr_db    = 25.0;
  env.sc.rms_dbfs  = -24.0;
  env.sc.bto       = 16000;
  env.load_pilots(lo, hi);
  env.configure(env.pos_sfn, env.pos_slot);
  close_classes(classes);
  bundle_sc = 12 * env.sc.p;
  bundles   = env.bundle_count();

  for (int trial = 0; trial < CLOSE_OFFSETS; trial++) begin
    int     sfn = env.pos_sfn;
    int     slot = env.pos_slot;
    longint a_start;
    longint a_end;
    longint b_start;
    longint mism_before = longint'(env.sb.gen_mism_tags.size());
    bit     overlap = 1'b0;

    // Offsets from just behind D to past the weight latency, shifted by seed
    offset = 80 + trial * 60 + (env.seed * 17) % 60;
    env.set_schedule(slot, classes);
    env.clear_phase();
    close_counter(CNT_BUNDLE_OK, ok_before);
    model_ok_before = longint'(nkr_dpi_model_figure(env.model, $sformatf("cnt%0d", CNT_BUNDLE_OK)));
    env.sb.accept_gen_mism = 1'b1;

    // Pilot A, data D of A's generation, pilot B at the offset
    nkr_dpi_gen_new_slot(env.gen);
    a_start = env.vif.cycle;
    for (int s = lo; s < hi; s++) env.drv.send_re(make_tag(s, sfn, slot, 0), 1'b1);
    a_end = env.drv.last_accept;
    for (int b = 0; b < bundles; b++) begin
      for (int i = 0; i < CLOSE_D_PER_BUNDLE; i++) begin
        env.drv.send_re(make_tag(lo + b * bundle_sc + 5 * i, sfn, slot, 1), 1'b0);
      end
    end
    data_res += bundles * CLOSE_D_PER_BUNDLE;
    while (env.vif.cycle < a_end + longint'(offset) - 1) @(posedge env.vif.clk);
    if (env.vif.cycle > a_end + longint'(offset)) short_trials++;
    nkr_dpi_gen_new_slot(env.gen);
    b_start = env.vif.cycle;
    for (int b = 0; b < bundles; b++) begin
      if (env.vif.ready_at[b] < a_start) overlap = 1'b1;
    end
    for (int s = lo; s < hi; s++) env.drv.send_re(make_tag(s, sfn, slot, 2), 1'b1);

    // D leaves before B's data is sent, so only D may carry GEN_MISM
    env.drain();
    env.sb.accept_gen_mism = 1'b0;
    while (env.vif.cycle < env.drv.last_accept + 2000) @(posedge env.vif.clk);
    for (int s = lo; s < hi; s++) env.drv.send_re(make_tag(s, sfn, slot, 3), 1'b0);
    data_res += hi - lo;
    env.drain();
    env.advance_slot();

    close_counter(CNT_BUNDLE_OK, ok_after);
    if (overlap) crowded++;
    zeroed += longint'(env.sb.gen_mism_tags.size()) - mism_before;
    dropped += longint'(nkr_dpi_model_figure(env.model, $sformatf("cnt%0d", CNT_BUNDLE_OK))) -
        model_ok_before - (ok_after - ok_before);
    $display("CLOSE offset %4d (B %0d cycles after A's last beat)%s: %0d bundles counted valid of %0d, %0d REs of D zeroed with GEN_MISM",
             offset, b_start - a_end, overlap ? ", within A's weight latency" : "",
             ok_after - ok_before, 2 * bundles,
             longint'(env.sb.gen_mism_tags.size()) - mism_before);
    if (ok_after - ok_before > longint'(2 * bundles)) begin
      env.fail($sformatf("offset %0d: %0d bundles counted valid, %0d pilot bundles sent", offset,
                         ok_after - ok_before, 2 * bundles));
    end
    steps_expect_detected($sformatf("offset %0d", offset), 1 << FL_GEN_MISM);
  end

  // A legal slot: pilot and data a symbol period apart
  classes[2] = CLASS_NONE;
  classes[3] = CLASS_NONE;
  env.clear_phase();
  close_counter(CNT_BUNDLE_OK, ok_before);
  nkr_dpi_gen_new_slot(env.gen);
  steps_run_slot(classes, lo, hi);
  data_res += hi - lo;
  env.drain();
  close_counter(CNT_BUNDLE_OK, ok_after);
  if (ok_after - ok_before != longint'(bundles)) begin
    env.fail($sformatf("legal slot: %0d of %0d bundles valid", ok_after - ok_before, bundles));
  end
  steps_expect_detected("legal slot");

  $display("FIGURES close_pilots: %0d trials, %0d with pilot B inside A's weight latency, %0d bundles never valid, %0d REs of D zeroed with GEN_MISM, %0d data REs",
           CLOSE_OFFSETS, crowded, dropped, zeroed, data_res);
  if (crowded == 0) env.fail("no trial started pilot B inside the weight latency of pilot A");
  if (short_trials != 0) env.fail($sformatf("%0d trials sent pilot B late", short_trials));

  // Exactly one output per data RE, counters with the zeroed REs added
  if (env.sb.checked != longint'(data_res)) begin
    env.fail($sformatf("%0d outputs for %0d data REs", env.sb.checked, data_res));
  end
  env.check_counter(CNT_UL_RE_IN, "UL_RE_IN");
  env.check_counter(CNT_UL_RE_OUT, "UL_RE_OUT");
  env.check_counter(CNT_BUNDLE_BAD, "BUNDLE_BAD");
  close_counter(CNT_UL_RE_FLAG, flag_count);
  if (flag_count != longint'(nkr_dpi_model_figure(env.model, $sformatf("cnt%0d", CNT_UL_RE_FLAG))) +
      zeroed) begin
    env.fail($sformatf("UL_RE_FLAG reads %0d, the model counts %0d and %0d REs left with GEN_MISM",
                       flag_count, longint'(nkr_dpi_model_figure(env.model, "cnt2")), zeroed));
  end
  env.apb.rd(REG_ERR, v);
  if (zeroed > 0 && v[ERR_GEN_MISM] != 1'b1) env.fail("ERR lacks GEN_MISM");
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF) |
                (1 << ERR_NO_WEIGHTS) | (1 << STEPS_ERR_CFG_LATE));
  env.finish(0);
endtask
