// ============================================================================
// tree_cut_gram.svh  Leaf's upward line cut inside its Gram frame
// ============================================================================
// builds: a16_l4_c4 a16_l8_c4
// seeds: 1 2
// accept: a16_l4_c4/1 a16_l4_c4/2 a16_l8_c4/1

`include "nkr_tb_tree.svh"

// The line from the leaf (chip 3) to the middle chip is cut inside the
// leaf's first Gram packet of slot 1. The middle chip's port takes frames
// only whole and checked, so it drops the short unit as a CRC error and the
// leaf replays it. At four layers the packet (5 beats) is one link frame, cut
// at its third beat, so the middle chip's gram never sees part of it. From
// eight layers on the packet spans link frames and the cut starts in the
// second, so the middle chip holds the tag and the first body beats and
// starts to stream them upward.
//
// Odd seeds cut for 300 cycles, the replay arrives well inside CFG_CTO and
// every RE must equal the model. Even seeds cut for 6,000 cycles, beyond
// CFG_CTO (4,096). The middle chip then sends the slot's bundles INCOMPLETE
// with CHILD_TO, and from eight layers on it cuts the frame of the bundle it
// was streaming, which the root drops before its own timer closes that
// bundle (CHILD_TO on the root as well). The root answers with invalid
// inverse frames and the slot's REs must leave as zeros with INVALID. The
// middle chip finds the leaf down while those frames pass, so the leaf
// misses them and its own bundles time out. The replayed Gram frames come
// late and are dropped as stale. Slot 2 must equal the model.

int     cut_gram_cycles = 0;
int     cut_gram_skip   = 0;
int     cut_gram_beat   = 3;
event   cut_gram_arm;
longint cut_gram_at = -1;

for (genvar c = 1; c < CHIPS; c++) begin : g_cut_gram
  if (c == CHIPS - 1) begin : g_leaf
    initial begin
      forever begin
        @(cut_gram_arm);
        u_harness.g_link[c].g_child.u_up.cut_cycles = cut_gram_cycles;
        u_harness.g_link[c].g_child.u_up.cut_beat   = cut_gram_beat;
        u_harness.g_link[c].g_child.u_up.cut_skip   = cut_gram_skip;
        u_harness.g_link[c].g_child.u_up.cut_request++;
      end
    end
    initial begin
      forever begin
        @(posedge u_harness.clk);
        cut_gram_at = u_harness.g_link[c].g_child.u_up.cut_at;
      end
    end
  end
end

task automatic test_tree_cut_gram();
  int classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0,
                      0, 0};
  int leaf = CHIPS - 1;
  int middle, lo, hi, sfn, slot;
  int allowed;
  int packet = 1 + (NKR_LAYERS * (NKR_LAYERS + 1) + 4) / 5;
  bit long_cut;
  longint t0;
  bit [31:0] v;

  tree_start("tree_cut_gram", 3_000_000);
  if (CHIPS != 4) begin
    env.fail($sformatf("needs the four-chip tree, the build has %0d chips", CHIPS));
    tree_finish(1'b0);
    return;
  end
  middle = tree_parent(leaf);
  long_cut = (env.seed % 2 == 0);
  tree_link_up();
  tree_short_setup(8);
  lo = env.sc.prb_first * 12;
  hi = (env.sc.prb_first + env.sc.prb_count) * 12;

  // Slot 0
  tree_short_channel(0);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 5);
  env.drain();
  env.check_accuracy("slot 0");

  // Slot 1 with the cut
  cut_gram_cycles = long_cut ? 6000 : 300;
  cut_gram_skip   = (packet > 15) ? 1 : 0;
  cut_gram_beat   = (packet > 15) ? 1 : 3;
  ->cut_gram_arm;
  tree_crc_injected = 1'b1;
  env.note($sformatf("chip %0d upward line cut for %0d cycles at beat %0d of link frame %0d of its first Gram packet (%0d beats) of slot 1",
                     leaf, cut_gram_cycles, cut_gram_beat, cut_gram_skip, packet));
  allowed = (1 << TREE_ERR_LINK_CRC) | (1 << TREE_ERR_REPLAY);
  if (long_cut) begin
    tree_model_err     = 1'b0;
    tree_allowed_child = (1 << ERR_BUNDLE_TO) | (1 << TREE_ERR_LINK_DOWN);
    allowed |= (1 << TREE_ERR_CHILD_TO) | (1 << TREE_ERR_STALE) | (1 << TREE_ERR_LINK_DOWN) |
        (1 << ERR_BUNDLE_TO);
    nkr_dpi_model_force_timeout(env.model, 1);
  end
  tree_short_channel(1);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  if (long_cut) begin
    t0 = u_harness.vchip[0].cycle;
    tree_symbol_key = (slot << 4) | 2;
    for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 2), 1'b1);
    @(negedge u_harness.clk);
    tree_idle();
    while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);
  end else begin
    tree_run_symbol(sfn, slot, 2, lo, hi);
  end
  for (int y = 3; y <= 5; y++) tree_run_symbol(sfn, slot, y, lo, hi);
  env.advance_slot();
  env.drain();
  nkr_dpi_model_force_timeout(env.model, 0);
  if (!long_cut) env.check_accuracy("slot 1");

  if (cut_gram_at < 0) env.fail("the leaf sent no Gram frame in slot 1, nothing was cut");
  tree_expect_err(middle, 1 << TREE_ERR_LINK_CRC, "short unit of the cut frame");
  if (long_cut) begin
    tree_expect_err(middle, 1 << TREE_ERR_CHILD_TO, "leaf's Gram beyond CFG_CTO");
    tree_expect_err(middle, 1 << TREE_ERR_STALE, "replayed Gram frames after the timeout");
    if (packet > 15) tree_expect_err(0, 1 << TREE_ERR_CHILD_TO, "middle chip's cut frame dropped");
    tree_apb[middle].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_STALE), v);
    $display("FIGURES %s: %0d stale Gram frames counted on chip %0d, %0d bundles in the slot",
             env.name, v, middle, env.bundle_count());
    for (int c = 0; c < CHIPS; c++) begin
      bit [31:0] err;
      tree_apb[c].rd(REG_ERR, err);
      env.note($sformatf("chip %0d ERR %06x after the slot with the cut", c, err));
    end
  end

  // Slot 2 exact
  tree_short_channel(2);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 5);
  env.drain();
  env.check_accuracy("slot 2");

  $display("FIGURES %s: cut of %0d cycles from cycle %0d of the line, weight ready max %0d cycles (polled %0d), RE latency max %0d cycles",
           env.name, cut_gram_cycles, cut_gram_at, tree_exact_max, tree_weight_max,
           env.sb.latency_max);
  tree_check_chips(allowed);
  tree_finish(1'b0);
endtask
