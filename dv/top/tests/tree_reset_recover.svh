// ============================================================================
// tree_reset_recover.svh  Root reset while children's Gram is on its way
// ============================================================================
// builds: a16_l4_c4 a16_l8_c4
// seeds: 1
// accept: a16_l4_c4/1

`include "nkr_tb_tree.svh"

// Slot 0 runs a pilot of 24 one-PRB bundles. Halfway through it the root
// is reset, and while it rejoins the children take the rest of the pilot.
// Their up ports are down, so their Gram of those bundles waits in the
// staging queues and in gram, and what is left after the new session
// reaches the root before it has a bundle of its own. The root must drop
// those frames with STALE, so that slot 1, the first slot after the reset,
// has every bundle valid on every chip, none counted bad, and equals the
// model.

task automatic test_tree_reset_recover();
  int        classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        lo, hi, sfn, slot;
  longint    t0, took;
  int        root_model;
  bit [31:0] err, stale, stale_before;
  bit [31:0] bad_before[CHIPS], bad;

  tree_start("tree_reset_recover", 1_000_000);
  if (CHIPS != 4) begin
    env.fail($sformatf("needs the four-chip tree, the build has %0d chips", CHIPS));
    tree_finish(1'b0);
    return;
  end
  tree_link_up();
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 1;
  env.sc.prb_first = 40;
  env.sc.prb_count = 24;
  env.sc.bto       = 4096;
  lo = env.sc.prb_first * 12;
  hi = (env.sc.prb_first + env.sc.prb_count) * 12;
  tree_pilots(lo, hi);

  // Slot 0, root reset halfway through its pilot. The REs that the root
  // misses go to a model of their own, so that the root's model holds what
  // the root holds.
  tree_short_channel(0);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  t0 = u_harness.vchip[0].cycle;
  tree_symbol_key = (slot << 4) | 2;
  for (int s = lo; s < (lo + hi) / 2; s++) tree_send_re(make_tag(s, sfn, slot, 2), 1'b1);
  tree_idle();
  env.core_reset(20);
  root_model   = env.model;
  env.model    = nkr_dpi_model_new(CHIPS * NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  tree_skip[0] = 1'b1;
  fork
    begin
      env.wait_core_ready();
      tree_rejoin_chip(0, lo, hi, took);
      env.note($sformatf("root links up again %0d cycles after its reset", took));
    end
    begin
      for (int s = (lo + hi) / 2; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 2), 1'b1);
      tree_idle();
    end
  join
  tree_skip[0] = 1'b0;
  env.model    = root_model;
  while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);
  env.advance_slot();
  for (int c = 1; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_ERR, err);
    env.note($sformatf("chip %0d ERR %06x after the root's reset", c, err));
    tree_apb[c].wr(REG_ERR, err);
  end
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_STALE), stale_before);

  // Slot 1 exact, every bundle valid on every chip
  for (int c = 0; c < CHIPS; c++)
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), bad_before[c]);
  tree_short_channel(1);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 3);
  env.drain();
  env.check_accuracy("slot 1");
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), bad);
    if (bad != bad_before[c])
      env.fail($sformatf("slot 1: chip %0d counted %0d bundles bad", c, bad - bad_before[c]));
  end
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_STALE), stale);
  $display("FIGURES %s: root drops %0d child Gram frames from before its reset, %0d of them before slot 1",
           env.name, stale, stale_before);
  if (stale == 0) env.fail("no child Gram frame from before the reset reached the root");

  tree_child_counts = 1'b0;
  tree_check_chips((1 << TREE_ERR_REPLAY) | (1 << TREE_ERR_LINK_DOWN) | (1 << ERR_BUNDLE_TO) |
                   (1 << TREE_ERR_STALE));
  tree_finish(1'b0);
endtask
