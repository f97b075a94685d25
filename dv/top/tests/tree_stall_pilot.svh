// ============================================================================
// tree_stall_pilot.svh  Next pilot during a stalled inverse stream
// ============================================================================
// builds: a16_l4_c2
// seeds: 1 2

`include "nkr_tb_tree.svh"

// Pilot A is on symbol 12 of slot 0 and a data symbol of two REs a bundle on
// symbol 13. From A's first inverse frame the root's downward line to chip 1
// carries nothing for STALL_CUT cycles, so the root's inverse stream is held
// once its port to chip 1 is full, and with it the root's own weight
// generation. Pilot B comes on symbol 0 of slot 1, a symbol period after the
// data symbol, while A's weights are still on their way, and its data symbol
// over the whole range follows on symbol 1. The line then recovers by
// replay, and A's weights are ready well inside CFG_BTO. Every input is
// legal and the timeouts are long, so every data RE must equal the model.
// Slot 2 is a clean slot with the reset timeouts. Seed 1 uses 2-PRB
// bundles, seed 2 1-PRB bundles.

localparam int STALL_PRB_FIRST = 40;
localparam int STALL_PRB_COUNT = 8;
localparam int STALL_TIMEOUT   = 65535;
localparam int STALL_CUT       = 2 * SYMBOL_PERIOD + 1600;
localparam int STALL_DATA_RES  = 2;

int     stall_request = 0;
int     stall_served = 0;
longint stall_cut_at;
longint stall_zeroed;
bit [15:0] stall_flags;

if (CHIPS > 1) begin : g_stall_cut
  initial begin
    forever begin
      wait (stall_request != stall_served);
      stall_served = stall_request;
      u_harness.g_link[1].g_child.u_down.cut_cycles = STALL_CUT;
      u_harness.g_link[1].g_child.u_down.cut_beat   = 0;
      u_harness.g_link[1].g_child.u_down.cut_skip   = 0;
      u_harness.g_link[1].g_child.u_down.cut_request++;
    end
  end
  always @(posedge u_harness.clk) stall_cut_at <= u_harness.g_link[1].g_child.u_down.cut_at;
end else begin : g_no_stall_cut
  initial stall_cut_at = -1;
end

// Root REs that leave as zeros with a flag
initial begin
  stall_zeroed = 0;
  stall_flags  = '0;
end

always @(posedge u_harness.clk) begin
  if (tree_counting && u_harness.vchip[0].rst_n === 1'b1 &&
      u_harness.vchip[0].ul_out_tvalid === 1'b1 && u_harness.vchip[0].ul_out_tready === 1'b1 &&
      (u_harness.vchip[0].ul_out_tuser[51:36] & TREE_FAULT_FLAGS) != 0) begin
    stall_zeroed <= stall_zeroed + 1;
    stall_flags  <= stall_flags | u_harness.vchip[0].ul_out_tuser[51:36];
  end
end

task automatic test_tree_stall_pilot();
  int        slot0[14] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, CLASS_PILOT, CLASS_DATA};
  int        slot1[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        clean[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        lo = STALL_PRB_FIRST * 12;
  int        hi = (STALL_PRB_FIRST + STALL_PRB_COUNT) * 12;
  int        seed = 1;
  int        bundles;
  int        bundle_sc;
  int        sfn;
  int        slot;
  int        pending[4];
  longint    t0;
  longint    b_start;
  bit [31:0] ok;

  tree_start("tree_stall_pilot", 600_000);
  if (CHIPS < 2) begin
    env.fail("needs a tree");
    tree_finish(1'b0);
    return;
  end
  void'($value$plusargs("seed=%d", seed));
  tree_link_up();
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = (seed % 2 == 1) ? 2 : 1;
  env.sc.prb_first = STALL_PRB_FIRST;
  env.sc.prb_count = STALL_PRB_COUNT;
  env.sc.bto       = STALL_TIMEOUT;
  env.sc.cto       = STALL_TIMEOUT;
  env.sc.mto       = STALL_TIMEOUT;
  env.sc.snr_db    = 25.0;
  env.sc.rms_dbfs  = -18.0;
  bundles   = env.bundle_count();
  bundle_sc = 12 * env.sc.p;
  tree_pilots(lo, hi);

  // Slot 0: pilot A with the line cut from its first inverse frame
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, slot0);
  env.clear_phase();
  stall_request++;
  t0 = u_harness.vchip[0].cycle;
  tree_symbol_key = (slot << 4) | 12;
  for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 12), 1'b1);
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < longint'(SYMBOL_PERIOD)) @(negedge u_harness.clk);
  tree_symbol_key = (slot << 4) | 13;
  for (int b = 0; b < bundles; b++) begin
    for (int i = 0; i < STALL_DATA_RES; i++)
      tree_send_re(make_tag(lo + b * bundle_sc + 5 * i, sfn, slot, 13), 1'b0);
  end
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < 2 * longint'(SYMBOL_PERIOD)) @(negedge u_harness.clk);
  env.advance_slot();

  // Slot 1: pilot B while A's weights wait, then its data symbol
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_schedule(slot, slot1);
  b_start = u_harness.vchip[0].cycle;
  for (int c = 0; c < CHIPS; c++) begin
    pending[c] = 0;
    for (int b = 0; b < bundles; b++)
      if (u_harness.vchip[c].ready_at[b] < t0) pending[c]++;
  end
  nkr_dpi_gen_new_slot(env.gen);
  tree_symbol_key = slot << 4;
  for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 0), 1'b1);
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < 3 * longint'(SYMBOL_PERIOD)) @(negedge u_harness.clk);
  tree_symbol_key = (slot << 4) | 1;
  for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 1), 1'b0);
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < 4 * longint'(SYMBOL_PERIOD)) @(negedge u_harness.clk);
  env.advance_slot();
  env.drain();

  // Stimulus reached the case
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), ok);
    env.note($sformatf("chip %0d: %0d of pilot A's %0d bundles not valid when pilot B started, BUNDLE_OK %0d",
                       c, pending[c], bundles, ok));
  end
  if (stall_cut_at < 0) env.fail("the downward line to chip 1 was never cut");
  if (pending[1] == 0) env.fail("every bundle of pilot A was valid on chip 1 before pilot B");
  $display("FIGURES tree_stall_pilot: %0d-PRB bundles, line cut %0d cycles from cycle %0d of slot 0, pilot B at %0d, %0d and %0d of %0d bundles of A pending on the root and chip 1, %0d root REs zeroed (flags %04x)",
           env.sc.p, STALL_CUT, stall_cut_at - t0, b_start - t0, pending[0], pending[1], bundles,
           stall_zeroed, stall_flags);

  // Slot 2 with the reset timeouts
  env.sc.bto = 32768;
  env.sc.cto = 4096;
  env.sc.mto = 4096;
  env.clear_phase();
  tree_run_next_slot(clean, 2, 3);
  env.drain();
  env.check_accuracy("slot 2");

  tree_allowed_child = 1 << TREE_ERR_LINK_DOWN;
  tree_check_chips((1 << TREE_ERR_REPLAY) | (1 << TREE_ERR_LINK_CRC));
  tree_finish(1'b0);
endtask
