// ============================================================================
// cover_all_wait.svh  Uplink loads of pinned weights during a pilot burst
// ============================================================================
// builds: a16_l4_c2
// seeds: 1

`include "nkr_tb_tree.svh"

// An uplink load reads weights only while data REs reach mac, and legal
// input leaves at least 4,432 cycles between a data burst and the next
// pilot burst. The root's data REs therefore have to wait more than a
// symbol period for their weights while their generation stays in the
// store. Slot 0 runs
// 1-PRB bundles over 48 PRBs with CFG_CTO and CFG_BTO at 65,535. From before
// pilot A (symbol 0) until shortly before pilot B (symbol 2) the child's
// upward line drops every Gram frame and passes the control units, so both
// ports stay up, the root's Gram entries wait for the child and the data REs
// of symbol 1 wait in the input FIFO of both chips. The data symbol carries
// one RE a bundle, the bundle's first subcarrier, so that every RE opens a
// run of its own and needs a weight load. A downlink symbol of 12 REs, sent
// right after pilot A with dl_out_tready low on both chips, binds pilot A's
// generation and pins every bundle of it, so pilot B supersedes the
// generation without freeing its slots. Once the drop ends the child
// replays its Gram frames, and the root's bundles become valid one by one
// while pilot B's estimates are written and Gram rows are read, so the root's
// uplink loads wait beside che's writes, gram's reads and wgen's reads and
// writes. Every data RE and every downlink beat must equal the model. Slot
// 1 runs with the reset timeouts and must equal the model.
// The drop ends at cycle 34,800 of the slot, inside a range of at least
// 350 cycles (34,650 to 35,000) that gave the same run, because the child
// replays on its 512-cycle timer. +drop_end=<cycle> moves the end, and
// +all_wait_trace prints the five requests in every cycle that has one.

int     all_wait_cycles [CHIPS];
int     all_wait_four   [CHIPS];
bit     all_wait_on = 1'b0;
bit     all_wait_drop = 1'b0;

// Gram drop on the child's upward line, which only the two-chip tree has
if (CHIPS == 2) begin : g_all_wait_drop
  always @(all_wait_drop) u_harness.g_link[1].g_child.u_up.drop_gram = all_wait_drop;
end

// The five requests of the store's c_all_wait cover point, read at the
// bound checker of each chip
for (genvar c = 0; c < CHIPS; c++) begin : g_all_wait
  initial begin
    all_wait_cycles[c] = 0;
    all_wait_four[c]   = 0;
    forever begin
      int count;
      @(posedge u_harness.clk);
      if (!all_wait_on || u_harness.vchip[c].rst_n !== 1'b1) continue;
      count = int'(u_harness.g_chip[c].u_top.u_wst.u_wst_chk.gram_rd_req === 1'b1) +
          int'(u_harness.g_chip[c].u_top.u_wst.u_wst_chk.wgen_rd_req === 1'b1) +
          int'(u_harness.g_chip[c].u_top.u_wst.u_wst_chk.wgen_wr_req === 1'b1) +
          int'(u_harness.g_chip[c].u_top.u_wst.u_wst_chk.ld0_rd_req === 1'b1);
      if ($test$plusargs("all_wait_trace") && (count != 0 ||
          u_harness.g_chip[c].u_top.u_wst.u_wst_chk.che_wr_valid === 1'b1))
        $display("WAIT %0d chip %0d che %0d gram %0d wgen_rd %0d wgen_wr %0d ld0 %0d",
                 u_harness.vchip[0].cycle, c,
                 u_harness.g_chip[c].u_top.u_wst.u_wst_chk.che_wr_valid,
                 u_harness.g_chip[c].u_top.u_wst.u_wst_chk.gram_rd_req,
                 u_harness.g_chip[c].u_top.u_wst.u_wst_chk.wgen_rd_req,
                 u_harness.g_chip[c].u_top.u_wst.u_wst_chk.wgen_wr_req,
                 u_harness.g_chip[c].u_top.u_wst.u_wst_chk.ld0_rd_req);
      if (u_harness.g_chip[c].u_top.u_wst.u_wst_chk.che_wr_valid !== 1'b1) continue;
      if (count == 4) all_wait_cycles[c]++;
      if (count == 3) all_wait_four[c]++;
    end
  end
end

task automatic test_cover_all_wait();
  localparam int PRB_COUNT = 48;
  localparam int LONG      = 65535;
  localparam int DL_RES    = 12;
  localparam int DL_GAP    = 64;

  int        classes[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_PILOT, 0, 0, 0, 0, 0, 0, 0, 0, 0, CLASS_DL, 0};
  int        clean[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        lo = 0;
  int        hi = PRB_COUNT * 12;
  int        drop_end = 34800;
  int        sfn, slot;
  longint    t0, last_valid;
  int        seen;
  bit [31:0] dropped;

  tree_start("cover_all_wait", 3_000_000);
  if (CHIPS != 2) begin
    env.fail($sformatf("needs the two-chip tree, the build has %0d chips", CHIPS));
    tree_finish(1'b0);
    return;
  end
  void'($value$plusargs("drop_end=%d", drop_end));
  tree_link_up();
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 1;
  env.sc.prb_first = 0;
  env.sc.prb_count = PRB_COUNT;
  tree_pilots(lo, hi);

  // Slot 0 with long timeouts and the child's Gram frames dropped
  env.sc.cto = LONG;
  env.sc.bto = LONG;
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  all_wait_drop = 1'b1;
  all_wait_on = 1'b1;
  t0 = u_harness.vchip[0].cycle;
  fork
    begin
      while (u_harness.vchip[0].cycle - t0 < longint'(drop_end)) @(negedge u_harness.clk);
      all_wait_drop = 1'b0;
    end
  join_none

  // Pilot A, then the pinning downlink symbol with both outputs held
  tree_symbol_key = slot << 4;
  for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 0), 1'b1);
  @(negedge u_harness.clk);
  tree_idle();
  repeat (DL_GAP) @(negedge u_harness.clk);
  for (int c = 0; c < CHIPS; c++) u_harness.vchip[c].dl_out_tready = 1'b0;
  tree_dl_gen = int'(make_tag(0, sfn, slot, 0)) & 32'h7FFFF;
  tree_dl_symbol(sfn, slot, 12, lo, lo + DL_RES, 2000);
  env.note($sformatf("downlink symbol taken %0d cycles into the slot",
                     u_harness.vchip[0].cycle - t0));
  if (u_harness.vchip[0].cycle - t0 >= longint'(env.symbol_period))
    env.fail("the downlink symbol was not taken before the data symbol");

  // One data RE a bundle, then pilot B
  while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);
  tree_symbol_key = (slot << 4) | 1;
  for (int s = lo; s < hi; s += 12) tree_send_re(make_tag(s, sfn, slot, 1), 1'b0);
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < 2 * longint'(env.symbol_period)) @(negedge u_harness.clk);
  tree_symbol_key = (slot << 4) | 2;
  for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 2), 1'b1);
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < 3 * longint'(env.symbol_period)) @(negedge u_harness.clk);
  all_wait_on = 1'b0;
  last_valid = -1;
  for (int b = 0; b < env.bundle_count(); b++)
    if (u_harness.vchip[0].ready_at[b] > last_valid) last_valid = u_harness.vchip[0].ready_at[b];
  env.note($sformatf("drop ended at cycle %0d of the slot, root bundles last valid at %0d, pilot B started at %0d",
                     drop_end, last_valid - t0, 2 * env.symbol_period));
  seen = 0;
  for (int c = 0; c < CHIPS; c++) begin
    $display("FIGURES %s: chip %0d, %0d cycles with all five store requests, %0d with che and three",
             env.name, c, all_wait_cycles[c], all_wait_four[c]);
    seen += all_wait_cycles[c];
  end
  if (seen == 0)
    env.fail("no store saw che write while gram, wgen and the uplink load waited");

  // Held downlink released and compared
  for (int c = 0; c < CHIPS; c++) u_harness.vchip[c].dl_out_tready = 1'b1;
  env.advance_slot();
  env.drain();
  tree_dl_drain(20000);
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * CNT_FIFO_OVF), dropped);
  if (dropped != 0) env.fail($sformatf("%0d data REs dropped with FIFO_OVF", dropped));

  // Slot 1 exact
  env.sc.cto = 4096;
  env.sc.bto = 4096;
  env.clear_phase();
  tree_run_next_slot(clean, 2, 3);
  env.drain();
  env.check_accuracy("slot 1");

  tree_check_chips(1 << TREE_ERR_REPLAY);
  tree_finish(1'b0);
endtask
