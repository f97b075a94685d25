// ============================================================================
// tree_drop.svh  A child misses one pilot symbol
// ============================================================================
// builds: a16_l4_c2 a16_l4_c4
// seeds: 1 2
// accept: a16_l4_c4/1 a16_l4_c4/2 a16_l4_c2/2

`include "nkr_tb_tree.svh"
`include "nkr_slot_steps.svh"

// Slot 1's pilot symbol is not sent to the deepest leaf (chip 1 of two, chip
// 3 of four). Its parent's Gram waits CFG_CTO for it and sends the bundles on
// INCOMPLETE, so the root answers with invalid inverse frames. The leaf's
// partials carry NO_WEIGHTS, which the merge takes as INVALID, so the root's
// data REs of the slot leave as zeros with INVALID alone. The model takes the
// slot's bundles as timed out. With four chips the root's own CFG_CTO runs
// out before the middle chip's late Gram arrives, so the root may also raise
// CHILD_TO and drop that Gram as stale.
task automatic test_tree_drop();
  int classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0,
                      0, 0};
  int leaf = CHIPS - 1;
  bit [31:0] v;
  longint expected_bad;

  tree_start("tree_drop", 2_000_000);
  tree_link_up();
  env.sc.k         = NKR_LAYERS;
  env.sc.prb_first = 40;
  env.sc.prb_count = 8;
  tree_pilots(480, 576);
  tree_child_counts  = 1'b0;
  tree_model_err     = 1'b0;
  tree_allowed_child = 1 << ERR_NO_WEIGHTS;

  for (int i = 0; i < 3; i++) begin
    tree_drop_chip = (i == 1) ? leaf : -1;
    nkr_dpi_model_force_timeout(env.model, (i == 1) ? 1 : 0);
    env.clear_phase();
    tree_run_next_slot(classes, 2, 5);
    env.drain();
    if (i != 1) env.check_accuracy($sformatf("slot %0d", i));
  end
  tree_drop_chip = -1;

  // The leaf's parent times the leaf out, and every bundle of slot 1 is bad
  // on the root. The leaf holds no bundle of that generation.
  tree_expect_err(tree_parent(leaf), 1 << TREE_ERR_CHILD_TO, "child timeout");
  tree_expect_err(leaf, 1 << ERR_NO_WEIGHTS, "data without a pilot");
  expected_bad = longint'(nkr_dpi_model_figure(env.model, "cnt4"));
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), v);
    env.note($sformatf("chip %0d BUNDLE_BAD %0d", c, v));
    if (c != leaf && longint'(v) != expected_bad)
      env.fail($sformatf("chip %0d BUNDLE_BAD %0d, expected %0d", c, v, expected_bad));
    if (c == leaf && v != 0) env.fail($sformatf("leaf BUNDLE_BAD %0d, expected 0", v));
  end
  tree_check_chips((1 << ERR_BUNDLE_TO) | (1 << TREE_ERR_CHILD_TO) | (1 << TREE_ERR_STALE));
  tree_finish(1'b0);
endtask
