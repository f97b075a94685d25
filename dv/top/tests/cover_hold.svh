// ============================================================================
// cover_hold.svh  Held outputs against the store and output buffer
// ============================================================================
// builds: a16_l4_c1
// seeds: 1

`include "nkr_tb_dl.svh"

// Slot A runs a pilot with 1-PRB bundles over 136 PRBs, which is every
// bundle the store keeps, and a data symbol with ul_out_tready low for
// 1,000 cycles, beyond the 64-RE output buffer. A downlink symbol of 30 REs
// then binds slot A's generation with dl_out_tready low, so its last RE
// never issues and every bundle of that generation stays pinned. Slot B's
// pilot over the same range finds only the spare slots free, and its later
// bundles must be refused with NO_SLOT. Slot B carries no uplink data, so
// the refused bundles are seen only in ERR.
task automatic test_cover_hold();
  localparam int PRB_COUNT   = 136;
  localparam int HOLD_CYCLES = 1000;
  localparam int DL_RES      = 30;

  nkr_dl_bench bench;
  int          classes_a[14];
  int          classes_b[14];
  int          hi = PRB_COUNT * 12;
  int          sfn_a;
  int          slot_a;
  bit   [31:0] v;
  longint      drops;

  bench = dl_begin("cover_hold", 2_000_000);
  dl_start(bench);
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 1;
  env.sc.prb_first = 0;
  env.sc.prb_count = PRB_COUNT;
  env.load_pilots(0, hi);

  // Slot A: pilot, data with the uplink output held
  sfn_a  = env.pos_sfn;
  slot_a = env.pos_slot;
  bench.configure(sfn_a, slot_a);
  dl_classes(classes_a, 0, 1, 1);
  env.set_schedule(slot_a, classes_a);
  env.run_symbol(sfn_a, slot_a, 0, 0, hi);
  env.sb.allow_drops = 1'b1;
  env.omon.mode      = READY_HOLD;
  fork
    env.run_symbol(sfn_a, slot_a, 1, 0, hi);
    begin
      repeat (80 * RE_CYCLES) @(posedge u_harness.clk);
      env.sb.kept_mark  = env.sb.checked;
      env.omon.hold_low = 1'b1;
      repeat (HOLD_CYCLES) @(posedge u_harness.clk);
      env.omon.hold_low = 1'b0;
    end
  join
  env.drain();
  drops = env.sb.dropped;
  env.note($sformatf("uplink output held %0d cycles, %0d REs dropped", HOLD_CYCLES, drops));
  if (drops == 0) env.fail("no RE dropped with ul_out_tready low beyond the buffer");
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_UL_OVF), v);
  if (longint'(v) != drops) env.fail($sformatf("UL_OVF counts %0d, %0d REs were dropped", v, drops));
  env.omon.mode = READY_ALWAYS;

  // Downlink symbol bound to slot A's generation, output held
  bench.mode     = READY_HOLD;
  bench.hold_low = 1'b1;
  bench.send_symbol(sfn_a, slot_a, 2, 0, DL_RES);
  repeat (2000) @(posedge u_harness.clk);
  if (bench.out_res >= longint'(DL_RES)) env.fail("the held downlink symbol left in full");

  // Slot B: pilot only, over the pinned range
  env.advance_slot();
  bench.configure(env.pos_sfn, env.pos_slot);
  for (int y = 0; y < 14; y++) classes_b[y] = CLASS_NONE;
  classes_b[0] = CLASS_PILOT;
  env.set_schedule(env.pos_slot, classes_b);
  env.run_symbol(env.pos_sfn, env.pos_slot, 0, 0, hi);
  env.advance_slot();
  env.apb.rd(REG_ERR, v);
  if (!v[ERR_NO_SLOT]) env.fail($sformatf("ERR 0x%06x lacks NO_SLOT with every slot pinned", v));
  if (!v[ERR_UL_OVF]) env.fail($sformatf("ERR 0x%06x lacks UL_OVF", v));

  // Downlink released
  bench.hold_low = 1'b0;
  bench.mode     = READY_ALWAYS;
  bench.drain(200000);
  env.drain();
  bench.check_counters();
  bench.finish();
endtask
