// ============================================================================
// tree_reset_drain.svh  Root reset under a pilot of many one-PRB bundles
// ============================================================================
// builds: a64_l16_c2
// seeds: 1

`include "nkr_tb_tree.svh"

// Two chips with CFG_BTO, CFG_CTO and CFG_MTO at their reset values take
// pilot A of 74 one-PRB bundles from PRB 0 at K = 12, or NKR_LAYERS where
// the build has fewer (+bundles=<n> sets another count). The root is held
// in reset for 10 cycles, 100 cycles into A, and the child takes the rest
// of A, so its Gram frames of A wait for a link to a root that holds no
// bundle of its own. The root is set up again while A runs, and pilot B
// starts three symbol periods after A, on slot 1 with its data symbol after
// it. B is the first pilot after the reset with both ports up, so every
// bundle of B must be valid on both chips and every data RE exact. The test
// runs at 16 layers, where a Gram frame is 56 link beats and the child's
// frames of A take about CFG_CTO to cross the link.
localparam int DRAIN_BUNDLES   = 74;
localparam int DRAIN_RESET_AT  = 100;
localparam int DRAIN_RESET_LEN = 10;
localparam int DRAIN_SETUP     = 2000;  // cycles before B for the last counter reads

task automatic test_tree_reset_drain();
  int        pilot_a[14] = '{CLASS_PILOT, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        pilot_data[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        bundles = DRAIN_BUNDLES;
  int        lo, hi, sfn, slot, root_model, b_slot;
  longint    t_a, t_b, reset_at, release_at, table_at, rejoin_took;
  bit        reset_done, rejoined;
  bit [31:0] v, status, stale, bad[CHIPS], after;

  tree_start("tree_reset_drain", 600_000);
  if (CHIPS != 2) begin
    env.fail($sformatf("needs the two-chip tree, the build has %0d chips", CHIPS));
    tree_finish(1'b0);
    return;
  end
  fork
    tree_tally_monitor();
  join_none
  env.sb.allow_drops = 1'b1;
  tree_child_counts  = 1'b0;
  tree_link_up();
  tree_reset_timeouts();

  void'($value$plusargs("bundles=%d", bundles));
  if (bundles < 1 || bundles > NKR_PRBS / 2) begin
    env.fail($sformatf("%0d bundles do not fit the build", bundles));
    bundles = DRAIN_BUNDLES;
  end
  env.sc.k         = NKR_LAYERS < 12 ? NKR_LAYERS : 12;
  env.sc.l         = 4;
  env.sc.p         = 1;
  env.sc.zf        = 0;
  env.sc.prb_first = 0;
  env.sc.prb_count = bundles;
  lo               = 0;
  hi               = bundles * 12;
  tree_short_channel(0);
  tree_pilots(lo, hi);
  env.note($sformatf("%0d one-PRB bundles at K %0d", bundles, env.sc.k));

  // --------------------------------------------------------------------------
  // Slot 0: pilot A, the root reset 100 cycles into it
  // --------------------------------------------------------------------------
  // The REs that the root misses go to a model of their own, so that the
  // root's model holds what the root holds.
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, pilot_a);
  reset_done      = 1'b0;
  rejoined        = 1'b0;
  t_a             = u_harness.vchip[0].cycle;
  tree_symbol_key = slot << 4;
  for (int s = lo; s < hi; s++) begin
    if (!reset_done && u_harness.vchip[0].cycle - t_a >= longint'(DRAIN_RESET_AT)) begin
      reset_done = 1'b1;
      reset_at   = u_harness.vchip[0].cycle;
      u_harness.vchip[0].rst_n = 1'b0;
      root_model = env.model;
      nkr_dpi_model_reset(root_model);
      env.sb.flush();
      for (int i = 0; i < 20; i++) env.sched_copy[i] = 0;
      env.model    = nkr_dpi_model_new(CHIPS * NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
      tree_skip[0] = 1'b1;
      env.note($sformatf("root reset %0d cycles into pilot A", reset_at - t_a));
      fork
        begin
          repeat (DRAIN_RESET_LEN) @(negedge u_harness.clk);
          u_harness.vchip[0].rst_n = 1'b1;
          release_at = u_harness.vchip[0].cycle;
          tree_rejoin_chip(0, lo, hi, rejoin_took);
          table_at = u_harness.vchip[0].cycle;
          rejoined = 1'b1;
        end
      join_none
    end
    tree_send_re(make_tag(s, sfn, slot, 0), 1'b1);
  end
  @(negedge u_harness.clk);
  tree_idle();
  env.advance_slot();
  t_b = t_a + 3 * longint'(env.symbol_period);
  while (!rejoined && u_harness.vchip[0].cycle < t_b - longint'(DRAIN_SETUP))
    @(negedge u_harness.clk);
  if (!rejoined) begin
    env.fail("the root was not set up again before pilot B was due");
    wait (rejoined);
  end
  tree_skip[0] = 1'b0;
  env.model    = root_model;

  // --------------------------------------------------------------------------
  // Slot 1: pilot B three symbol periods after A, then its data symbol
  // --------------------------------------------------------------------------
  env.clear_phase();
  b_slot = env.pos_slot;
  tree_configure(env.pos_sfn, env.pos_slot);
  tree_schedule(env.pos_slot, pilot_data);
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_STATUS, status);
    if ((status & 7) != ((tree_role(c) >> 1) & 7))
      env.fail($sformatf("chip %0d STATUS %03x: a tree port is down before pilot B", c, status));
  end
  $display("FIGURES %s: root links up again %0d cycles after its reset, pilot table written after %0d, set up again %0d cycles before pilot B",
           env.name, release_at + rejoin_took - reset_at, table_at - reset_at,
           t_b - u_harness.vchip[0].cycle);

  // The child's bundles of A time out before B, so its counts are read late
  while (u_harness.vchip[0].cycle < t_b - longint'(DRAIN_SETUP)) @(negedge u_harness.clk);
  for (int c = 0; c < CHIPS; c++) tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), bad[c]);
  if (u_harness.vchip[0].cycle > t_b)
    env.fail($sformatf("setup ended %0d cycles after pilot B was due",
                       u_harness.vchip[0].cycle - t_b));
  while (u_harness.vchip[0].cycle < t_b) @(negedge u_harness.clk);
  tree_run_symbol(env.pos_sfn, env.pos_slot, 0, lo, hi);
  tree_run_symbol(env.pos_sfn, env.pos_slot, 1, lo, hi);
  env.advance_slot();
  env.drain();
  env.check_accuracy("pilot B");

  // Every bundle of B valid on both chips, every data RE out and exact
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), after);
    if (after != bad[c])
      env.fail($sformatf("pilot B: chip %0d counted %0d bundles bad", c, after - bad[c]));
  end
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_STALE), stale);
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * CNT_FIFO_OVF), v);
  $display("FIGURES %s: B's data REs %0d in, %0d out, %0d zeros with INVALID alone, %0d with MERGE_TO, %0d with another fault flag, %0d not output (FIFO_OVF %0d), root STALE %0d",
           env.name, hi - lo, tree_slot_out[b_slot], tree_slot_invalid[b_slot],
           tree_slot_merge[b_slot], tree_slot_other[b_slot], env.sb.dropped, v, stale);
  if (env.sb.dropped != 0)
    env.fail($sformatf("%0d data REs of B never left the root", env.sb.dropped));
  if (v != 0) env.fail($sformatf("root FIFO_OVF counts %0d dropped REs", v));

  tree_check_chips((1 << TREE_ERR_REPLAY) | (1 << TREE_ERR_LINK_DOWN) | (1 << ERR_BUNDLE_TO) |
                   (1 << TREE_ERR_STALE));
  tree_finish(1'b0);
endtask
