// ============================================================================
// tree_drop_data.svh  A child's detector partials missing or late
// ============================================================================
// builds: a16_l4_c2 a16_l4_c4
// seeds: 1 2
// accept: a16_l4_c2/2 a16_l4_c4/2 a16_l4_c4/1

`include "nkr_tb_tree.svh"

// CFG_MTO is 800 cycles. In symbol 3 of slot 0 a leaf (chip 1 of two, chip
// 2 or 3 of four by seed) gets 24 REs less, so those REs must leave the root
// as zeros with MERGE_TO and the REs around them exactly as the model gives
// them. In symbol 4 the SerDes drops every detector frame of that leaf for
// 1,500 cycles, so the replayed partials come late: any RE of the symbol may
// then leave as zeros with MERGE_TO and its late partial is dropped as
// stale. Symbol 5 and slot 1 must match the model bit for bit.
task automatic test_tree_drop_data();
  int classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0,
                      0, 0};
  int victim, lo, hi, sfn, slot;
  longint t0;
  bit [31:0] v;

  tree_own_monitor = 1'b1;
  tree_start("tree_drop_data", 2_000_000);
  victim = (CHIPS == 4) ? ((env.seed % 2 == 1) ? 2 : 3) : 1;
  tree_link_up();
  tree_short_setup(8);
  env.sc.mto = 800;
  tree_child_counts = 1'b0;
  tree_model_err    = 1'b0;
  lo = env.sc.prb_first * 12;
  hi = (env.sc.prb_first + env.sc.prb_count) * 12;
  env.note($sformatf("chip %0d loses partials", victim));

  tree_short_channel(0);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  tree_run_symbol(sfn, slot, 2, lo, hi);

  // Symbol 3: input of the leaf cut
  t0 = u_harness.vchip[0].cycle;
  tree_symbol_key = (slot << 4) | 3;
  for (int s = lo; s < hi; s++) begin
    tree_skip[victim] = (s >= lo + 24 && s < lo + 48);
    tree_send_re(make_tag(s, sfn, slot, 3), 1'b0);
  end
  tree_skip[victim] = 1'b0;
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);

  // Symbol 4: detector frames of the leaf dropped on its line
  t0 = u_harness.vchip[0].cycle;
  tree_symbol_key = (slot << 4) | 4;
  tree_may_mark = 1'b1;
  fork
    begin
      repeat (32) @(posedge u_harness.clk);
      tree_line_fault(victim, TREE_LINE_DROP);
      repeat (1500) @(posedge u_harness.clk);
      tree_line_fault(victim, TREE_LINE_OK);
    end
  join_none
  for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 4), 1'b0);
  tree_may_mark = 1'b0;
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);

  tree_run_symbol(sfn, slot, 5, lo, hi);
  env.advance_slot();
  env.drain();

  if (tree_may_flagged == 0) env.fail("no RE of symbol 4 timed out while detector frames were dropped");
  tree_expect_err(tree_parent(victim), (1 << TREE_ERR_MERGE_TO) | (1 << TREE_ERR_STALE),
                  "partials missing, then late");
  tree_apb[tree_parent(victim)].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_STALE), v);
  $display("FIGURES %s: %0d stale partials counted on chip %0d", env.name, v, tree_parent(victim));
  if (v == 0) env.fail($sformatf("chip %0d dropped late partials but counts no STALE", tree_parent(victim)));

  // Slot 1 exact
  tree_short_channel(1);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 5);
  env.drain();
  env.check_accuracy("slot 1");

  tree_check_chips((1 << TREE_ERR_STALE) | (1 << TREE_ERR_MERGE_TO) | (1 << TREE_ERR_LINK_CRC) |
                   (1 << TREE_ERR_REPLAY));
  tree_finish(1'b0);
endtask
