// ============================================================================
// tree_hold_slots.svh  Next pilot while queued data hold the store
// ============================================================================
// builds: a16_l4_c2
// seeds: 1

`include "nkr_tb_tree.svh"

// Pilot A covers all 273 PRBs in 2-PRB bundles on symbol 12 of slot 0, and
// its data symbol on symbol 13 has two REs in each of the first eight
// bundles. From A's first inverse frame the root's downward line to chip 1
// carries nothing for HOLD_CUT cycles, so A's weights wait on both chips and
// A's data REs stay queued. Pilot B over the whole range comes on symbol 0 of
// slot 1 while they wait. A's queued REs hold all of A's slots, so B finds
// only the spare slots free, and its bundles past them that are allocated
// before the hold ends get NO_SLOT. Every input is legal. A's data REs must
// equal the model, and B's data symbol on symbol 3 must equal the model
// except REs of bundles past the spare ones, which may leave as zeros with
// INVALID. Slot 2 is a clean slot.

localparam int HOLD_CUT      = 2 * SYMBOL_PERIOD + 1600;
localparam int HOLD_TIMEOUT  = 65535;
localparam int HOLD_DATA_RES = 2;
localparam int HOLD_BUNDLES  = 8;

int     hold_request = 0;
int     hold_served = 0;
longint hold_cut_at;
longint hold_invalid;
longint hold_other;
int     hold_low_bundle;
bit     hold_in_b = 1'b0;

if (CHIPS > 1) begin : g_hold_cut
  initial begin
    forever begin
      wait (hold_request != hold_served);
      hold_served = hold_request;
      u_harness.g_link[1].g_child.u_down.cut_cycles = HOLD_CUT;
      u_harness.g_link[1].g_child.u_down.cut_beat   = 0;
      u_harness.g_link[1].g_child.u_down.cut_skip   = 0;
      u_harness.g_link[1].g_child.u_down.cut_request++;
    end
  end
  always @(posedge u_harness.clk) hold_cut_at <= u_harness.g_link[1].g_child.u_down.cut_at;
end else begin : g_no_hold_cut
  initial hold_cut_at = -1;
end

// Root REs that leave as zeros with a flag, and the lowest bundle of B's
// data symbol among them
initial begin
  hold_invalid    = 0;
  hold_other      = 0;
  hold_low_bundle = 1 << 30;
end

always @(posedge u_harness.clk) begin
  if (tree_counting && u_harness.vchip[0].rst_n === 1'b1 &&
      u_harness.vchip[0].ul_out_tvalid === 1'b1 && u_harness.vchip[0].ul_out_tready === 1'b1 &&
      (u_harness.vchip[0].ul_out_tuser[51:36] & TREE_FAULT_FLAGS) != 0) begin
    if (hold_in_b && u_harness.vchip[0].ul_out_tuser[36+FL_INVALID] &&
        (u_harness.vchip[0].ul_out_tuser[51:36] & ~(16'(1) << FL_INVALID) & TREE_FAULT_FLAGS) == 0)
    begin
      hold_invalid <= hold_invalid + 1;
      if (env.bundle_of(int'(u_harness.vchip[0].ul_out_tuser[30:19])) < hold_low_bundle)
        hold_low_bundle <= env.bundle_of(int'(u_harness.vchip[0].ul_out_tuser[30:19]));
    end else begin
      hold_other <= hold_other + 1;
    end
  end
end

task automatic test_tree_hold_slots();
  int        slot0[14] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, CLASS_PILOT, CLASS_DATA};
  int        slot1[14] = '{CLASS_PILOT, 0, 0, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        clean[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        lo;
  int        hi;
  int        bundles;
  int        bundle_sc;
  int        sfn;
  int        slot;
  longint    t0;
  bit [31:0] err;
  bit [31:0] v;
  bit [31:0] bad[CHIPS];
  bit [31:0] ok[CHIPS];
  bit        irq_seen = 1'b0;
  int        child = CHIPS - 1;

  tree_own_monitor = 1'b1;
  tree_start("tree_hold_slots", 900_000);
  if (CHIPS < 2) begin
    env.fail("needs a tree");
    tree_finish(1'b0);
    return;
  end
  tree_link_up();
  tree_child_counts = 1'b0;
  tree_model_err    = 1'b0;
  env.sc.k          = NKR_LAYERS;
  env.sc.l          = 4;
  env.sc.p          = 2;
  env.sc.prb_first  = 0;
  env.sc.prb_count  = NKR_PRBS;
  env.sc.bto        = HOLD_TIMEOUT;
  env.sc.cto        = HOLD_TIMEOUT;
  env.sc.mto        = HOLD_TIMEOUT;
  env.sc.snr_db     = 25.0;
  env.sc.rms_dbfs   = -18.0;
  lo        = 0;
  hi        = NKR_PRBS * 12;
  bundles   = env.bundle_count();
  bundle_sc = 12 * env.sc.p;
  tree_pilots(lo, hi);
  tree_wr(REG_IRQ_EN, 32'(1) << ERR_NO_SLOT);

  // Slot 0: pilot A with the line cut from its first inverse frame, then
  // data REs in A's first bundles
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, slot0);
  env.clear_phase();
  // Root's stall bound covers the cut
  u_harness.g_chip[0].u_top.u_inv.u_nkr_inv_chk.injected_outage_cyc = HOLD_CUT;
  hold_request++;
  t0 = u_harness.vchip[0].cycle;
  tree_symbol_key = (slot << 4) | 12;
  for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 12), 1'b1);
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < longint'(SYMBOL_PERIOD)) @(negedge u_harness.clk);
  tree_symbol_key = (slot << 4) | 13;
  for (int b = 0; b < HOLD_BUNDLES; b++) begin
    for (int i = 0; i < HOLD_DATA_RES; i++)
      tree_send_re(make_tag(lo + b * bundle_sc + 5 * i, sfn, slot, 13), 1'b0);
  end
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < 2 * longint'(SYMBOL_PERIOD)) @(negedge u_harness.clk);
  env.advance_slot();

  // Slot 1: pilot B while A's data wait, then B's data symbol, whose REs
  // past the spare bundles may leave as zeros with INVALID
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_schedule(slot, slot1);
  nkr_dpi_gen_new_slot(env.gen);
  tree_symbol_key = slot << 4;
  for (int s = lo; s < hi; s++) begin
    if (!irq_seen && u_harness.vchip[child].irq === 1'b1) irq_seen = 1'b1;
    tree_send_re(make_tag(s, sfn, slot, 0), 1'b1);
  end
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < 5 * longint'(SYMBOL_PERIOD)) begin
    if (!irq_seen && u_harness.vchip[child].irq === 1'b1) irq_seen = 1'b1;
    @(negedge u_harness.clk);
  end
  tree_symbol_key = (slot << 4) | 3;
  hold_in_b = 1'b1;
  for (int s = lo; s < hi; s++) begin
    tree_may_mark = env.bundle_of(s) >= HOLD_BUNDLES;
    tree_send_re(make_tag(s, sfn, slot, 3), 1'b0);
  end
  tree_may_mark = 1'b0;
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < 6 * longint'(SYMBOL_PERIOD)) @(negedge u_harness.clk);
  env.advance_slot();
  env.drain();
  hold_in_b = 1'b0;

  // Derived stall bound again
  u_harness.g_chip[0].u_top.u_inv.u_nkr_inv_chk.injected_outage_cyc = 0;

  // Outcome of pilot B
  if (hold_cut_at < 0) env.fail("the downward line to chip 1 was never cut");
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), ok[c]);
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), bad[c]);
    env.note($sformatf("chip %0d: BUNDLE_OK %0d, BUNDLE_BAD %0d", c, ok[c], bad[c]));
    if (ok[c] + bad[c] != 32'(2 * bundles))
      env.fail($sformatf("chip %0d counts %0d bundles, %0d were sent", c, ok[c] + bad[c],
                         2 * bundles));
  end
  tree_expect_err(child, 1 << ERR_NO_SLOT, "pilot B found too few free slots");
  if (bad[child] == 0) env.fail("chip 1 counts no bad bundle");
  if (!irq_seen) env.fail("chip 1 raised no interrupt for NO_SLOT");
  tree_apb[child].rd(REG_IRQ_STATUS, v);
  if (v[ERR_NO_SLOT] != 1'b1) env.fail("chip 1 IRQ_STATUS lacks NO_SLOT");
  if (hold_invalid == 0) env.fail("no RE of B's data symbol left as zeros with INVALID");
  if (hold_other != 0) env.fail($sformatf("%0d REs left as zeros with another flag", hold_other));
  if (hold_invalid != tree_may_flagged)
    env.fail($sformatf("%0d INVALID REs counted, %0d taken by the monitor", hold_invalid,
                       tree_may_flagged));
  if (hold_invalid > 0 && hold_low_bundle < HOLD_BUNDLES)
    env.fail($sformatf("bundle %0d of B has a spare slot but left INVALID", hold_low_bundle));
  $display("FIGURES tree_hold_slots: %0d bundles a pilot, line cut %0d cycles from cycle %0d of slot 0, %0d REs of B zeroed with INVALID from bundle %0d, BUNDLE_BAD %0d and %0d",
           bundles, HOLD_CUT, hold_cut_at - t0, hold_invalid, hold_low_bundle, bad[0], bad[child]);

  // Slot 2 with the reset timeouts
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_ERR, err);
    if ((err & ((1 << ERR_GEN_MISM) | (1 << ERR_FIFO_OVF) | (1 << TREE_ERR_MERGE_TO))) != 0)
      env.fail($sformatf("chip %0d ERR 0x%06x has GEN_MISM, FIFO_OVF or MERGE_TO", c, err));
  end
  env.sc.bto = 32768;
  env.sc.cto = 4096;
  env.sc.mto = 4096;
  env.clear_phase();
  tree_run_next_slot(clean, 2, 3);
  env.drain();
  env.check_accuracy("slot 2");
  if (hold_other != 0) env.fail("slot 2 has zeroed REs");
  tree_finish(1'b0);
endtask
