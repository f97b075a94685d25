// ============================================================================
// bundles_1prb_inside.svh  One-PRB bundles at the edge of the data rule
// ============================================================================
// builds: a64_l16_c1 a128_l16_c1
// seeds: 1
// accept: a128_l16_c1/1

`include "nkr_prb_rule.svh"

// The largest count of one-PRB bundles that the rule of the interface
// datasheet (section 6.8) allows with a data symbol right after the pilot.
// At 64 antennas and below CFG_BTO bounds it, so the run takes the 2 us
// deadline as CFG_BTO and stays short. At 128 antennas the data symbol
// bounds it, under a CFG_BTO just short of the data symbol. Every bundle must
// be valid before the data symbol, with its exact weight-ready time, and
// every RE must match the model without waiting. +prbs=<count> and
// +bto=<cycles> override the choice.
task automatic test_bundles_1prb_inside();
  int bto = NKR_ANTENNAS > 64 ? 16384 : WEIGHT_DEADLINE;
  int count;
  int bundles;
  longint start, first, last;

  void'($value$plusargs("bto=%d", bto));
  count = prb_rule_bundles(NKR_ANTENNAS, NKR_PRBS, 1, bto);
  void'($value$plusargs("prbs=%d", count));
  prb_begin("bundles_1prb_inside", 200_000, count);
  env.note($sformatf("%0d one-PRB bundles, CFG_BTO %0d, last bundle ready by the rule at %0d",
                     count, bto, prb_last_ready(NKR_ANTENNAS, 1, count)));

  prb_run_slot(count, bto, 1'b1, start);
  bundles = env.bundle_count();
  if (env.sb.flags_seen[FL_INVALID]) env.fail("an RE flagged INVALID inside the rule");
  env.check_accuracy($sformatf("%0d one-PRB bundles at K = 12", count));

  // Queue of the bundles, first and last
  first = prb_ready(0, start);
  last  = prb_ready(bundles - 1, start);
  $display("FIGURES bundles_1prb_inside: %0d bundles, CFG_BTO %0d, ready %0d to %0d cycles, %0.1f cycles a bundle",
           bundles, bto, first, last, bundles > 1 ? real'(last - first) / (bundles - 1) : 0.0);
  if (last > longint'(prb_last_ready(NKR_ANTENNAS, 1, bundles)))
    env.fail($sformatf("last bundle ready %0d cycles after its last pilot RE, the rule allows %0d",
                       last, prb_last_ready(NKR_ANTENNAS, 1, bundles)));
  if (u_harness.vchip[0].irq !== 1'b0) env.fail("irq high inside the rule");

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) |
                (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS));
  env.finish(1);
endtask
