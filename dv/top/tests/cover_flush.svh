// ============================================================================
// cover_flush.svh  Root reset with layer frames held at the child
// ============================================================================
// builds: a16_l4_c2
// seeds: 1 2
// accept: a16_l4_c2/2

`include "nkr_tb_tree.svh"

// The slots run over 32 PRBs. Slot 0 is a clean pilot, data and downlink
// slot. In slot 1 the child's dl_out_tready is held low while a downlink
// symbol of 384 REs runs, so the child's dl queue, its receive buffer and
// the root's downward layer channel fill and the root's input stalls. The
// root is then reset. Its new INIT flushes the child's parent port, which
// cuts a layer packet that the child's dl has partly read, and the dl then
// drops the short frame with FRAMING. Whether a packet is partly read at the
// flush depends on where the held dl stopped, so the drop is reported and not
// required. The held downlink output is not compared. The root
// rejoins with its ROLE and pilot table, and slot 2 must equal the model.
// Seed 2 resets the root 40 cycles later than seed 1.
task automatic test_cover_flush();
  int        classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DL, CLASS_DL, 0, 0, 0, 0, 0, 0, 0, 0};
  int        lo, hi, sfn, slot;
  int        uplink[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        sent = 0;
  int        child = CHIPS - 1;
  bit [511:0] layers;
  longint    t0, took;
  bit [31:0] err;

  tree_start("cover_flush", 3_000_000);
  if (CHIPS != 2) begin
    env.fail($sformatf("needs the two-chip tree, the build has %0d chips", CHIPS));
    tree_finish(1'b0);
    return;
  end
  tree_link_up();
  tree_short_setup(32);
  lo = env.sc.prb_first * 12;
  hi = (env.sc.prb_first + env.sc.prb_count) * 12;

  // Slot 0 exact, downlink included
  tree_short_channel(0);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  tree_run_symbol(sfn, slot, 2, lo, hi);
  tree_run_symbol(sfn, slot, 3, lo, hi);
  tree_dl_gen = int'(make_tag(0, sfn, slot, 2)) & 32'h7FFFF;
  t0 = u_harness.vchip[0].cycle;
  tree_dl_symbol(sfn, slot, 4, lo, hi, 2000);
  while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);
  env.advance_slot();
  env.drain();
  env.check_accuracy("slot 0");
  tree_dl_drain(20000);

  // Slot 1: child's downlink output held, layer REs sent until the root stalls
  tree_short_channel(1);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  tree_run_symbol(sfn, slot, 2, lo, hi);
  tree_run_symbol(sfn, slot, 3, lo, hi);
  env.drain();
  tree_dl_on = 1'b0;
  u_harness.vchip[child].dl_out_tready = 1'b0;
  t0 = u_harness.vchip[0].cycle;
  for (int s = lo; s < hi; s++) begin
    int waited = 0;
    for (int l = 0; l < 16; l++) begin
      layers[32*l+:16]    = 16'($urandom_range(4000)) - 16'd2000;
      layers[32*l+16+:16] = 16'($urandom_range(4000)) - 16'd2000;
    end
    @(negedge u_harness.clk);
    u_harness.vchip[0].dl_in_tvalid = 1'b1;
    u_harness.vchip[0].dl_in_tdata  = layers;
    u_harness.vchip[0].dl_in_tuser  = {1'b0, make_tag(s, sfn, slot, 4)};
    u_harness.vchip[0].dl_in_tlast  = (s == hi - 1);
    do begin
      @(posedge u_harness.clk);
      waited++;
    end while (u_harness.vchip[0].dl_in_tready !== 1'b1 && waited < 3000);
    if (waited >= 3000) break;
    sent++;
  end
  @(negedge u_harness.clk);
  u_harness.vchip[0].dl_in_tvalid = 1'b0;
  u_harness.vchip[0].dl_in_tlast  = 1'b0;
  env.note($sformatf("%0d layer REs taken before the root stalled", sent));
  if (sent == hi - lo) env.fail("the root took every layer RE with the child's output held");
  if (env.seed % 2 == 0) repeat (40) @(negedge u_harness.clk);

  // Root reset, rejoin, then the child's output released
  env.core_reset(20);
  env.wait_core_ready();
  tree_rejoin_chip(0, lo, hi, took);
  env.note($sformatf("root links up again %0d cycles after its reset", took));
  repeat (500) @(negedge u_harness.clk);
  u_harness.vchip[child].dl_out_tready = 1'b1;
  repeat (3000) @(negedge u_harness.clk);
  for (int c = 0; c < CHIPS; c++) tree_dl_expected[c].delete();
  tree_apb[child].rd(REG_ERR, err);
  env.note($sformatf("child ERR %06x after the flush", err));
  $display("FIGURES %s: child ERR.FRAMING %0d after the flush", env.name, err[ERR_FRAMING]);
  tree_apb[child].wr(REG_ERR, err);
  env.advance_slot();

  // Slot 2 exact on the uplink
  tree_short_channel(2);
  env.clear_phase();
  tree_run_next_slot(uplink, 2, 3);
  env.drain();
  env.check_accuracy("slot 2");
  tree_apb[0].rd(REG_ERR, err);
  env.note($sformatf("root ERR %06x at the end", err));
  tree_finish(1'b0);
endtask
