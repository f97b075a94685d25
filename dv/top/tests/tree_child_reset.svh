// ============================================================================
// tree_child_reset.svh  Core reset of one non-root chip in mid-traffic
// ============================================================================
// builds: a16_l4_c2 a16_l4_c4
// seeds: 1 2
// accept: a16_l4_c4/2 a16_l4_c2/2 a16_l4_c4/1

`include "nkr_tb_tree.svh"

// The chip is reset halfway through the second data symbol of slot 1: chip
// 1 of two chips, and of four chips the middle chip 1 (odd seeds) or the
// leaf 3 (even seeds). From then on it gets no uplink input until slot 2, so
// every later RE of slot 1 must leave the root as zeros with MERGE_TO, and
// the REs before the reset in that symbol may do so as well. Software then
// writes ROLE and the pilot table of the chip, the links come up in a new
// epoch, and slots 2 and 3 must match the model bit for bit. Slot 2 is the
// first full slot after the reset, and every one of its bundles must become
// valid on every chip, with no bundle counted bad anywhere.
task automatic test_tree_child_reset();
  int classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0,
                      0, 0};
  int victim, lo, hi, sfn, slot;
  bit [31:0] bad_before[CHIPS], bad;
  longint t0, reset_at, rejoin_took = -1;
  bit rejoined = 1'b0;

  tree_own_monitor = 1'b1;
  tree_start("tree_child_reset", 2_000_000);
  victim = (CHIPS == 4 && env.seed % 2 == 0) ? 3 : 1;
  tree_link_up();
  tree_short_setup(8);
  tree_child_counts  = 1'b0;
  tree_model_err     = 1'b0;
  tree_allowed_child = (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS) |
      (1 << TREE_ERR_CHILD_TO);
  lo = env.sc.prb_first * 12;
  hi = (env.sc.prb_first + env.sc.prb_count) * 12;
  env.note($sformatf("chip %0d is reset in slot 1", victim));

  // Slot 0
  tree_short_channel(0);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 5);
  env.drain();
  env.check_accuracy("slot 0");

  // Slot 1 with the reset halfway through symbol 4
  tree_short_channel(1);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  tree_run_symbol(sfn, slot, 2, lo, hi);
  tree_run_symbol(sfn, slot, 3, lo, hi);
  t0 = u_harness.vchip[0].cycle;
  tree_symbol_key = (slot << 4) | 4;
  tree_may_mark = 1'b1;
  for (int s = lo; s < hi; s++) begin
    if (s == lo + (hi - lo) / 2) begin
      tree_may_mark = 1'b0;
      reset_at = u_harness.vchip[0].cycle;
      u_harness.vchip[victim].rst_n = 1'b0;
      tree_skip[victim] = 1'b1;
      nkr_dpi_model_reset(tree_apb[victim].model);
      fork
        begin
          repeat ($urandom_range(40, 8)) @(negedge u_harness.clk);
          u_harness.vchip[victim].rst_n = 1'b1;
          tree_rejoin_chip(victim, lo, hi, rejoin_took);
          rejoined = 1'b1;
        end
      join_none
    end
    tree_send_re(make_tag(s, sfn, slot, 4), 1'b0);
  end
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);
  tree_run_symbol(sfn, slot, 5, lo, hi);
  env.advance_slot();
  wait (rejoined);
  tree_skip[victim] = 1'b0;
  env.drain();
  $display("FIGURES %s: chip %0d links up again %0d cycles after its reset", env.name, victim,
           rejoin_took);

  // The parent timed the chip out and lost its session with the old epoch
  tree_expect_err(tree_parent(victim), (1 << TREE_ERR_MERGE_TO) | (1 << TREE_ERR_LINK_DOWN),
                  "partials lost with the reset chip");
  if (tree_merge_expected == 0) env.fail("no RE was sent while the chip was out");

  // Slots 2 and 3 exact. The pilot of each is polled until its bundles are
  // valid on every chip.
  for (int i = 2; i < 4; i++) begin
    for (int c = 0; c < CHIPS; c++)
      tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), bad_before[c]);
    tree_short_channel(i);
    env.clear_phase();
    tree_run_next_slot(classes, 2, 5);
    env.drain();
    env.check_accuracy($sformatf("slot %0d", i));
    for (int c = 0; c < CHIPS; c++) begin
      tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), bad);
      if (bad != bad_before[c])
        env.fail($sformatf("slot %0d: chip %0d counted %0d bundles bad", i, c,
                           bad - bad_before[c]));
    end
  end

  tree_check_chips((1 << TREE_ERR_STALE) | (1 << TREE_ERR_MERGE_TO) | (1 << TREE_ERR_LINK_CRC) |
                   (1 << TREE_ERR_REPLAY) | (1 << TREE_ERR_LINK_DOWN));
  tree_finish(1'b0);
endtask
