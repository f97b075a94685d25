// ============================================================================
// bundles_1prb_outside.svh  One-PRB bundles past the data rule
// ============================================================================
// builds: a64_l16_c1 a128_l16_c1
// seeds: 1
// accept: a128_l16_c1/1

`include "nkr_prb_rule.svh"

// The most one-PRB bundles (NKR_PRBS / 2) with a data symbol right after the
// pilot, past the rule of the interface datasheet (section 6.8). At 64
// antennas CFG_BTO is the 2 us deadline, at 128 antennas it is just short of
// the data symbol, so the late bundles time out before their data REs come.
// Each RE must match the model or be zero with INVALID, a bundle is zeroed
// whole and as the timeout table allows (section 6.7), BUNDLE_BAD,
// UL_RE_FLAG, BUNDLE_TO and irq must show it, and no RE may wait or be lost.
// The next slot, inside the rule, must match the model exactly.
// +prbs=<count> and +bto=<cycles> override the choice.
task automatic test_bundles_1prb_outside();
  int          bto = NKR_ANTENNAS > 64 ? 16384 : WEIGHT_DEADLINE;
  int          count = NKR_PRBS / 2;
  int          rule_count;
  int          bundles;
  int          zeroed[];
  int          bad_first;
  int          bad;
  int          flagged;
  int          late;
  longint      t_slot;
  bit   [31:0] v;

  void'($value$plusargs("bto=%d", bto));
  void'($value$plusargs("prbs=%d", count));
  late       = bto + NKR_PRBS / 2 + 12;
  rule_count = prb_rule_bundles(NKR_ANTENNAS, NKR_PRBS, 1, bto);
  prb_begin("bundles_1prb_outside", 400_000, count);
  env.note($sformatf("%0d one-PRB bundles, CFG_BTO %0d, %0d inside the rule", count, bto, rule_count));
  if (count <= rule_count) env.fail($sformatf("%0d bundles are inside the rule", count));

  // Slot past the rule
  env.sb.accept_invalid = 1'b1;
  prb_run_slot(count, bto, 1'b0, t_slot);
  env.sb.accept_invalid = 1'b0;
  bundles = env.bundle_count();
  zeroed  = new[bundles];
  foreach (env.sb.invalid_tags[i]) zeroed[env.bundle_of(int'(env.sb.invalid_tags[i][30:19]))]++;

  // Zeroed bundles whole, and each outcome as the timeout table allows
  bad_first = bundles;
  bad       = 0;
  for (int b = 0; b < bundles; b++) begin
    longint ready = prb_ready(b, t_slot);
    if (zeroed[b] == 0) begin
      if (ready < 0) env.fail($sformatf("bundle %0d detected with no weight-ready time", b));
      if (ready > longint'(late))
        env.fail($sformatf("bundle %0d valid %0d cycles after its last pilot RE", b, ready));
      continue;
    end
    if (zeroed[b] != 12) env.fail($sformatf("bundle %0d has %0d of 12 REs zeroed", b, zeroed[b]));
    if (ready >= 0 && ready <= longint'(bto))
      env.fail($sformatf("bundle %0d zeroed with weights ready %0d cycles after its last pilot RE", b,
                         ready));
    if (bad_first == bundles) bad_first = b;
    bad++;
  end
  if (bad == 0) env.fail("no bundle timed out past the rule");
  if (bad_first < rule_count)
    env.fail($sformatf("bundle %0d timed out, the rule keeps %0d valid", bad_first, rule_count));
  $display("FIGURES bundles_1prb_outside: %0d bundles, CFG_BTO %0d, bundles %0d to %0d zeroed with INVALID, rule %0d",
           bundles, bto, bad_first, bundles - 1, rule_count);
  env.check_accuracy($sformatf("%0d valid one-PRB bundles at K = 12", bundles - bad));

  // Counters, error and interrupt of the timed-out bundles
  flagged = env.sb.invalid_tags.size();
  prb_check_counters(bad, flagged);
  env.apb.rd(REG_ERR, v);
  if (!v[ERR_BUNDLE_TO]) env.fail("BUNDLE_TO not set past the rule");
  env.apb.rd(REG_IRQ_STATUS, v);
  if (v != (1 << ERR_BUNDLE_TO)) env.fail($sformatf("IRQ_STATUS 0x%06x, expected BUNDLE_TO alone", v));
  if (u_harness.vchip[0].irq !== 1'b1) env.fail("irq low with BUNDLE_TO enabled and set");
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF) |
                (1 << ERR_NO_WEIGHTS));
  env.apb.wr(REG_ERR, 1 << ERR_BUNDLE_TO);
  repeat (8) @(posedge u_harness.clk);
  if (u_harness.vchip[0].irq !== 1'b0) env.fail("irq high after BUNDLE_TO was cleared");

  // Next slot inside the rule, exact
  env.sb.invalid_tags.delete();
  prb_run_slot(rule_count, bto, 1'b1, t_slot);
  if (env.sb.flags_seen[FL_INVALID]) env.fail("an RE flagged INVALID in the slot after");
  env.check_accuracy($sformatf("%0d one-PRB bundles in the slot after", rule_count));
  prb_check_counters(bad, flagged);
  env.apb.rd(REG_ERR, v);
  if (v[ERR_BUNDLE_TO]) env.fail("BUNDLE_TO set again in the slot after");
  if (u_harness.vchip[0].irq !== 1'b0) env.fail("irq high in the slot after");
  env.finish(1);
endtask
