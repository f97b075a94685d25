// ============================================================================
// cover_child_wait.svh  Root data waiting on a long child timeout
// ============================================================================
// builds: a16_l4_c2
// seeds: 1

`include "nkr_tb_tree.svh"

// Slot 1 runs with CFG_CTO at 35,000 cycles, two symbol periods, and 1-PRB
// bundles over 8 PRBs. It is the first uplink data since reset, so both
// weight sets are free. The child misses the pilot on symbol 0, so the root's
// Gram entries wait the whole child timeout and the merge buffer (four
// bundles) keeps the later bundles waiting longer still. The data REs of
// symbol 1 then wait for their weights: mac's look-ahead buffer holds the
// first bundle's REs and the next bundle's load, the input FIFO fills and
// the rest of the symbol is dropped with FIFO_OVF. A second pilot on symbol
// 2, which the child gets, supersedes the waiting generation while its data
// REs still wait. Every data RE of slot 1 that leaves must be zeros with
// INVALID or GEN_MISM, and the model's entries of the dropped REs are
// removed once FIFO_OVF has counted them. Slot 2 runs with the default
// timeouts and must equal the model bit for bit.
task automatic test_cover_child_wait();
  localparam int PRB_COUNT = 8;
  localparam int CTO_LONG  = 35000;

  int        classes[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_PILOT, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        clean[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        lo = 0;
  int        hi = PRB_COUNT * 12;
  int        sfn, slot;
  longint    t0;
  bit [31:0] dropped;

  tree_own_monitor = 1'b1;
  tree_start("cover_child_wait", 3_000_000);
  if (CHIPS != 2) begin
    env.fail($sformatf("needs the two-chip tree, the build has %0d chips", CHIPS));
    tree_finish(1'b0);
    return;
  end
  tree_link_up();
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 1;
  env.sc.prb_first = 0;
  env.sc.prb_count = PRB_COUNT;
  tree_pilots(lo, hi);
  tree_child_counts  = 1'b0;
  tree_model_err     = 1'b0;

  // Slot 1, child without the first pilot
  env.sc.cto = CTO_LONG;
  env.sc.bto = 65535;
  nkr_dpi_model_force_timeout(env.model, 1);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  tree_may_mark = 1'b1;
  for (int y = 0; y < 3; y++) begin
    t0 = u_harness.vchip[0].cycle;
    tree_symbol_key = (slot << 4) | y;
    tree_drop_chip = (y == 0) ? 1 : -1;
    for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, y), y != 1);
    @(negedge u_harness.clk);
    tree_idle();
    while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);
  end
  tree_drop_chip = -1;
  tree_may_mark  = 1'b0;
  repeat (4 * CTO_LONG) @(posedge u_harness.clk);
  env.advance_slot();
  nkr_dpi_model_force_timeout(env.model, 0);

  // Dropped REs leave the model's queue
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * CNT_FIFO_OVF), dropped);
  env.note($sformatf("slot 1: %0d data REs dropped, %0d left as flagged zeros, %0d still expected",
                     dropped, tree_may_flagged, nkr_dpi_model_ul_pending(env.model)));
  if (dropped == 0) env.fail("no data RE dropped while the weights waited");
  if (longint'(nkr_dpi_model_ul_pending(env.model)) != longint'(dropped)) begin
    env.fail($sformatf("%0d REs still expected after slot 1, FIFO_OVF counts %0d",
                       nkr_dpi_model_ul_pending(env.model), dropped));
  end
  while (nkr_dpi_model_ul_pending(env.model) > 0) begin
    bit [511:0] d;
    bit [323:0] u;
    int last, mask, zeroed, k;
    void'(nkr_dpi_model_ul_pop(env.model, d, u, last, mask, zeroed, k));
    if (env.sb.in_cycle.size() > 0) void'(env.sb.in_cycle.pop_front());
  end
  tree_expect_err(0, (1 << ERR_FIFO_OVF) | (1 << TREE_ERR_CHILD_TO), "data held behind the child");

  // Slot 2 exact
  env.sc.cto = 4096;
  env.sc.bto = 4096;
  env.clear_phase();
  tree_run_next_slot(clean, 2, 4);
  env.drain();
  env.check_accuracy("slot 2");

  // Links up and no unexpected ERR bit on either chip. The stream counters
  // are not compared, because the model does not drop REs.
  for (int c = 0; c < CHIPS; c++) begin
    bit [31:0] err, status;
    int allowed = (1 << ERR_FIFO_OVF) | (1 << ERR_BUNDLE_TO) | (1 << TREE_ERR_CHILD_TO) |
        (1 << TREE_ERR_STALE) | (1 << ERR_NO_SLOT) | (1 << ERR_GEN_MISM) |
        (1 << TREE_ERR_MERGE_TO) | ((c == 0) ? 0 : (1 << ERR_NO_WEIGHTS));
    tree_apb[c].rd(REG_ERR, err);
    tree_apb[c].rd(REG_STATUS, status);
    env.note($sformatf("chip %0d ERR %06x STATUS %03x", c, err, status));
    if ((status & 7) != ((tree_role(c) >> 1) & 7))
      env.fail($sformatf("chip %0d STATUS %03x: a tree port is down at the end", c, status));
    if ((err & TREE_CLEAR_MASK & ~allowed) != 0)
      env.fail($sformatf("chip %0d ERR 0x%06x has unexpected bits 0x%06x", c, err,
                         err & TREE_CLEAR_MASK & ~allowed));
  end
  tree_finish(1'b0);
endtask
