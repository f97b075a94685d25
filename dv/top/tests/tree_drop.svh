// ============================================================================
// tree_drop.svh  A child misses one pilot symbol
// ============================================================================
// builds: a16_l4_c2
// seeds: 1 2

`include "nkr_tb_tree.svh"
`include "nkr_slot_steps.svh"

// Slot 1's pilot symbol is not sent to chip 1. The root's Gram waits CFG_CTO
// for the child and sends the bundles on INCOMPLETE, so every bundle of the
// slot is invalid on every chip and its data REs leave as zeros with INVALID.
// The model takes the slot's bundles as timed out, which gives the same REs.
task automatic test_tree_drop();
  int classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0,
                      0, 0};
  bit [31:0] v;
  longint expected_bad;

  tree_start("tree_drop", 2_000_000);
  tree_link_up();
  env.sc.k         = NKR_LAYERS;
  env.sc.prb_first = 40;
  env.sc.prb_count = 8;
  tree_pilots(480, 576);
  tree_child_counts = 1'b0;
  tree_model_err    = 1'b0;

  for (int i = 0; i < 3; i++) begin
    tree_drop_chip = (i == 1) ? 1 : -1;
    nkr_dpi_model_force_timeout(env.model, (i == 1) ? 1 : 0);
    env.clear_phase();
    tree_run_next_slot(classes, 2, 5);
    env.drain();
    if (i != 1) env.check_accuracy($sformatf("slot %0d", i));
  end
  tree_drop_chip = -1;

  // Root: CHILD_TO and every bundle of slot 1 bad
  tree_apb[0].rd(REG_ERR, v);
  if (((v >> 6) & 1) == 0) env.fail($sformatf("root ERR 0x%06x lacks CHILD_TO", v));
  expected_bad = longint'(nkr_dpi_model_figure(env.model, "cnt4"));
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), v);
    env.note($sformatf("chip %0d BUNDLE_BAD %0d", c, v));
    if (c == 0 && longint'(v) != expected_bad)
      env.fail($sformatf("root BUNDLE_BAD %0d, expected %0d", v, expected_bad));
  end
  tree_check_chips((1 << ERR_BUNDLE_TO) | (1 << 6));
  tree_finish(1'b0);
endtask
