// ============================================================================
// tree_slot_held.svh  Slots held by bundles whose inverse never comes
// ============================================================================
// builds: a16_l4_c2
// seeds: 1

`include "nkr_tb_tree.svh"

// The root is reset as pilot A of 136 one-PRB bundles starts, so chip 1
// takes A alone and never gets A's inverse. Each of A's bundles keeps its
// slot on chip 1 until CFG_BTO, which is longer than the time to the next
// pilot. Pilot B of 16 one-PRB bundles follows after the root has rejoined,
// so chip 1 finds 8 free slots: bundles 0 to 7 of B get one and bundles 8
// to 15 are refused with NO_SLOT. The outcome is that of the interface
// datasheet (section 6.7): chip 1 raises NO_SLOT and its interrupt and
// counts the refused bundles bad, they go up invalid so the root answers
// them INVALID without CHILD_TO and counts them bad, their data REs leave
// the root as zeros with INVALID, and every other RE is exact. Once A has timed out on
// chip 1 (BUNDLE_TO), a clean slot has every bundle valid on both chips.

localparam int HELD_BTO      = 30000;
localparam int HELD_A_FIRST  = 0;
localparam int HELD_A_COUNT  = 136;
localparam int HELD_B_FIRST  = 40;
localparam int HELD_B_COUNT  = 16;
localparam int HELD_SLOTS    = 136 + 8;  // NKR_BUNDLES and the spare slots
localparam int HELD_CHILD    = (CHIPS > 1) ? 1 : 0;
localparam int HELD_SETTLE   = 3000;  // cycles for B's bundles to resolve

task automatic held_range(int first, int count);
  env.sc.prb_first = first;
  env.sc.prb_count = count;
endtask

task automatic held_counts(int c, output bit [31:0] ok, output bit [31:0] bad);
  tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), ok);
  tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), bad);
endtask

task automatic test_tree_slot_held();
  int        pilot_a[14] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, CLASS_PILOT};
  int        pilot_data[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        a_lo = HELD_A_FIRST * 12;
  int        a_hi = (HELD_A_FIRST + HELD_A_COUNT) * 12;
  int        b_lo = HELD_B_FIRST * 12;
  int        b_hi = (HELD_B_FIRST + HELD_B_COUNT) * 12;
  int        free_slots = HELD_SLOTS - HELD_A_COUNT;
  int        refused = HELD_B_COUNT - free_slots;
  int        root_model;
  int        timeout_wait;
  int        sfn, slot;
  longint    a_start, a_end, b_end, took;
  bit [31:0] err, status, ok, bad, ok0[CHIPS], bad0[CHIPS], stale;

  tree_start("tree_slot_held", 1_500_000);
  if (CHIPS != 2) begin
    env.fail($sformatf("needs the two-chip tree, the build has %0d chips", CHIPS));
    tree_finish(1'b0);
    return;
  end
  tree_link_up();
  env.sc.k   = NKR_LAYERS;
  env.sc.l   = 4;
  env.sc.p   = 1;
  env.sc.bto = HELD_BTO;
  tree_short_channel(0);
  tree_pilots_of(1, a_lo, a_hi);

  // Slot 0: pilot A on chip 1 alone, the root reset at its start
  held_range(HELD_A_FIRST, HELD_A_COUNT);
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, pilot_a);
  env.core_reset(20);
  root_model   = env.model;
  env.model    = nkr_dpi_model_new(CHIPS * NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  tree_skip[0] = 1'b1;
  a_start      = u_harness.vchip[0].cycle;
  fork
    begin
      env.wait_core_ready();
      tree_rejoin_chip(0, b_lo, b_hi, took);
      env.note($sformatf("root links up again and its table written %0d cycles after its reset",
                         took));
    end
    begin
      tree_symbol_key = (slot << 4) | 13;
      for (int s = a_lo; s < a_hi; s++) tree_send_re(make_tag(s, sfn, slot, 13), 1'b1);
      a_end = tree_last_beat;
      tree_idle();
    end
  join
  tree_skip[0] = 1'b0;
  env.model    = root_model;
  while (u_harness.vchip[0].cycle - a_start < longint'(env.symbol_period)) @(negedge u_harness.clk);
  env.advance_slot();
  tree_apb[HELD_CHILD].rd(REG_ERR, err);
  env.note($sformatf("chip 1 ERR %06x after the root's reset", err));
  tree_apb[HELD_CHILD].wr(REG_ERR, err);
  for (int c = 0; c < CHIPS; c++) begin
    held_counts(c, ok0[c], bad0[c]);
    tree_apb[c].wr(REG_IRQ_EN, 32'(1 << ERR_NO_SLOT));
  end
  if (ok0[HELD_CHILD] != 0 || bad0[HELD_CHILD] != 0)
    env.fail($sformatf("chip 1 counted %0d bundles of A valid and %0d bad before B", ok0[HELD_CHILD],
                       bad0[HELD_CHILD]));

  // Slot 1: pilot B and its data, B's bundles from free_slots on refused
  held_range(HELD_B_FIRST, HELD_B_COUNT);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, pilot_data);
  nkr_dpi_model_no_slot(env.model, free_slots);
  a_start = u_harness.vchip[0].cycle;
  tree_symbol_key = slot << 4;
  for (int s = b_lo; s < b_hi; s++) tree_send_re(make_tag(s, sfn, slot, 0), 1'b1);
  b_end = tree_last_beat;
  @(negedge u_harness.clk);
  tree_idle();
  nkr_dpi_model_no_slot(env.model, -1);

  // Counts of B before any bundle of A times out
  repeat (HELD_SETTLE) @(negedge u_harness.clk);
  for (int c = 0; c < CHIPS; c++) begin
    held_counts(c, ok, bad);
    env.note($sformatf("chip %0d after B: BUNDLE_OK +%0d, BUNDLE_BAD +%0d", c, ok - ok0[c],
                       bad - bad0[c]));
    if (ok - ok0[c] != 32'(free_slots) || bad - bad0[c] != 32'(refused))
      env.fail($sformatf("chip %0d counted %0d bundles of B valid and %0d bad, expected %0d and %0d",
                         c, ok - ok0[c], bad - bad0[c], free_slots, refused));
  end
  while (u_harness.vchip[0].cycle - a_start < longint'(env.symbol_period)) @(negedge u_harness.clk);
  env.note($sformatf("pilot B ended %0d cycles after A's last beat, CFG_BTO %0d", b_end - a_end,
                     HELD_BTO));
  if (b_end - a_end + 8000 > longint'(HELD_BTO))
    env.fail("pilot B ended too close to A's timeouts for the slots to be held");
  tree_run_symbol(sfn, slot, 1, b_lo, b_hi);
  env.advance_slot();
  env.drain();

  // Flags, counters and interrupt of B
  tree_expect_err(HELD_CHILD, 1 << ERR_NO_SLOT, "B's bundles refused a slot");
  tree_apb[0].rd(REG_ERR, err);
  if (err[ERR_NO_SLOT]) env.fail($sformatf("root ERR 0x%06x has NO_SLOT with slots free", err));
  if (err[TREE_ERR_CHILD_TO])
    env.fail($sformatf("root ERR 0x%06x has CHILD_TO, though the refused bundles go up invalid",
                       err));
  if (u_harness.vchip[HELD_CHILD].irq !== 1'b1) env.fail("chip 1 irq low with NO_SLOT set and enabled");
  if (u_harness.vchip[0].irq !== 1'b0) env.fail("root irq high with only NO_SLOT enabled");
  tree_apb[HELD_CHILD].rd(REG_IRQ_STATUS, status);
  if (status != 32'(1 << ERR_NO_SLOT))
    env.fail($sformatf("chip 1 IRQ_STATUS 0x%06x, expected NO_SLOT alone", status));
  tree_check_root_counters();
  tree_apb[HELD_CHILD].wr(REG_ERR, 32'(1 << ERR_NO_SLOT));
  repeat (40) @(posedge u_harness.clk);
  if (u_harness.vchip[HELD_CHILD].irq !== 1'b0) env.fail("chip 1 irq high after NO_SLOT was cleared");
  for (int c = 0; c < CHIPS; c++) tree_apb[c].wr(REG_IRQ_EN, 32'h0);

  // A's bundles time out on chip 1
  timeout_wait = HELD_BTO + HELD_SLOTS + 500;
  while (u_harness.vchip[0].cycle < a_end + longint'(timeout_wait))
    @(posedge u_harness.clk);
  tree_expect_err(HELD_CHILD, 1 << ERR_BUNDLE_TO, "A's bundles timed out");
  held_counts(HELD_CHILD, ok, bad);
  env.note($sformatf("chip 1 after A's timeout: BUNDLE_BAD %0d", bad));
  if (bad != 32'(refused + HELD_A_COUNT))
    env.fail($sformatf("chip 1 BUNDLE_BAD %0d after A timed out, expected %0d", bad,
                       refused + HELD_A_COUNT));
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_STALE), stale);
  $display("FIGURES %s: chip 1 refused %0d of %0d bundles of B with %0d of A held, root dropped %0d stale Gram frames",
           env.name, refused, HELD_B_COUNT, HELD_A_COUNT, stale);

  // Slot 2 exact with every bundle valid on both chips
  for (int c = 0; c < CHIPS; c++) held_counts(c, ok0[c], bad0[c]);
  tree_short_channel(1);
  env.clear_phase();
  tree_run_next_slot(pilot_data, 0, 1);
  env.drain();
  for (int c = 0; c < CHIPS; c++) begin
    held_counts(c, ok, bad);
    if (ok - ok0[c] != HELD_B_COUNT || bad != bad0[c])
      env.fail($sformatf("slot 2: chip %0d counted %0d valid and %0d bad", c, ok - ok0[c],
                         bad - bad0[c]));
  end

  tree_child_counts = 1'b0;
  tree_model_err    = 1'b0;
  tree_check_chips((1 << TREE_ERR_REPLAY) | (1 << TREE_ERR_LINK_DOWN) | (1 << ERR_BUNDLE_TO) |
                   (1 << TREE_ERR_STALE) | (1 << ERR_NO_SLOT));
  tree_finish(1'b0);
endtask
