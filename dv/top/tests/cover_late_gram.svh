// ============================================================================
// cover_late_gram.svh  Child Gram frames arriving after the root's timeout
// ============================================================================
// builds: a16_l4_c2
// seeds: 1

`include "nkr_tb_tree.svh"

// The child's upward line is cut for 6,000 cycles at the third beat of its
// first Gram packet of slot 1, beyond CFG_CTO (4,096). The root's entries
// leave INCOMPLETE with CHILD_TO, so slot 1's REs must leave as zeros with
// INVALID, and the replayed Gram frames come late and must be dropped as
// stale. Slot 2 must equal the model.

int late_gram_request = 0;
int late_gram_served  = 0;

if (CHIPS == 2) begin : g_late_gram
  initial begin
    forever begin
      wait (late_gram_request != late_gram_served);
      late_gram_served = late_gram_request;
      u_harness.g_link[1].g_child.u_up.cut_cycles = 6000;
      u_harness.g_link[1].g_child.u_up.cut_beat   = 3;
      u_harness.g_link[1].g_child.u_up.cut_skip   = 0;
      u_harness.g_link[1].g_child.u_up.cut_request++;
    end
  end
end

task automatic test_cover_late_gram();
  int        classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        lo, hi, sfn, slot;
  longint    t0;
  bit [31:0] v;

  tree_start("cover_late_gram", 3_000_000);
  if (CHIPS != 2) begin
    env.fail($sformatf("needs the two-chip tree, the build has %0d chips", CHIPS));
    tree_finish(1'b0);
    return;
  end
  tree_link_up();
  tree_short_setup(8);
  lo = env.sc.prb_first * 12;
  hi = (env.sc.prb_first + env.sc.prb_count) * 12;

  // Slot 0
  tree_short_channel(0);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 4);
  env.drain();
  env.check_accuracy("slot 0");

  // Slot 1 with the cut
  late_gram_request++;
  tree_crc_injected  = 1'b1;
  tree_model_err     = 1'b0;
  tree_allowed_child = (1 << ERR_BUNDLE_TO) | (1 << TREE_ERR_LINK_DOWN);
  nkr_dpi_model_force_timeout(env.model, 1);
  tree_short_channel(1);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  t0 = u_harness.vchip[0].cycle;
  tree_symbol_key = (slot << 4) | 2;
  for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 2), 1'b1);
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);
  for (int y = 3; y <= 4; y++) tree_run_symbol(sfn, slot, y, lo, hi);
  env.advance_slot();
  env.drain();
  nkr_dpi_model_force_timeout(env.model, 0);
  tree_expect_err(0, (1 << TREE_ERR_CHILD_TO) | (1 << TREE_ERR_STALE), "child Gram after CFG_CTO");
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_STALE), v);
  $display("FIGURES %s: %0d stale Gram frames counted on the root, %0d bundles in the slot",
           env.name, v, env.bundle_count());

  // Slot 2 exact
  tree_short_channel(2);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 4);
  env.drain();
  env.check_accuracy("slot 2");

  tree_check_chips((1 << TREE_ERR_LINK_CRC) | (1 << TREE_ERR_REPLAY) | (1 << TREE_ERR_CHILD_TO) |
                   (1 << TREE_ERR_STALE) | (1 << TREE_ERR_LINK_DOWN) | (1 << ERR_BUNDLE_TO));
  tree_finish(1'b0);
endtask
