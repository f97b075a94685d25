// ============================================================================
// che_paths.svh  Estimation paths seen at the ports
// ============================================================================
// builds: a16_l4_c1
// seeds: 1

`include "nkr_tb_dl.svh"

// Slot 0 writes pilot table entries during its pilot burst: entries of the
// last bundle well ahead of the burst, which this pilot must use, and
// entries of the first bundle well behind it, which only slot 1's pilot may
// use (interface datasheet, section 8). Both slots'
// data must equal the model, and every table transfer must meet the APB
// transfer time. Slot 2 runs a pilot of 136 one-PRB bundles and a downlink
// symbol of 30 REs bound to it with its output held. The 16 REs that fill
// the output FIFO issue, so bundle 0 is unpinned and bundles 1 to 135 stay
// pinned (architecture document, section 6.2). Slot 3's pilot over the same
// range then finds the 8 spare slots and bundle 0's slot free, and its
// bundles 9 to 135 are refused with NO_SLOT: their data REs must leave as
// zeros with INVALID, BUNDLE_BAD must count them and NO_SLOT must raise irq.

localparam int CHE_TABLE_PRBS = 24;
localparam int CHE_WRITES    = 4;
localparam int CHE_HELD_PRBS = 136;
localparam int CHE_SPARE     = 8;
localparam int CHE_ISSUED    = 16;  // REs of the output FIFO at 16 antennas
localparam int CHE_DL_RES    = 30;

function automatic bit [31:0] che_turned(bit [31:0] value);
  // Times j, which keeps the entry unit-modulus
  return {value[15:0], 16'(-$signed(value[31:16]))};
endfunction

task automatic test_che_paths();
  int          classes[14];
  int          lo, hi, sfn, slot;
  int          free_slots = CHE_SPARE + CHE_ISSUED / 12;
  int          refused = CHE_HELD_PRBS - free_slots;
  longint      base;
  int          half;
  bit   [31:0] v, ok0, bad0, ok, bad, expected_entry;
  nkr_dl_bench bench;

  bench = dl_begin("che_paths", 2_500_000);
  dl_start(bench);
  env.sc.k   = NKR_LAYERS;
  env.sc.l   = 4;
  env.sc.p   = 2;
  env.sc.bto = 4096;
  dl_classes(classes, 0, 1, 1);

  env.sc.prb_first = 40;
  lo = env.sc.prb_first * 12;
  hi = (env.sc.prb_first + CHE_TABLE_PRBS) * 12;
  env.load_pilots(lo, hi);

  // Slot 0: table writes ahead of and behind the pilot burst, then slot 1
  // with the written table
  env.sc.prb_count = CHE_TABLE_PRBS;
  for (int i = 0; i < 2; i++) begin
    sfn  = env.pos_sfn;
    slot = env.pos_slot;
    bench.configure(sfn, slot);
    env.set_schedule(slot, classes);
    env.clear_phase();
    base = env.imon.res_in;
    half = 60 + (hi - lo - 60) / 2;
    fork
      env.run_symbol(sfn, slot, 0, lo, hi);
      if (i == 0) begin
        while (env.imon.res_in < base + 60) @(posedge u_harness.clk);
        for (int w = 0; w < CHE_WRITES; w++) begin
          int ahead = hi - 1 - w;
          int behind = lo + w;
          env.apb.wr(REG_PILOT_BASE + 16'(4 * ahead),
                     che_turned(nkr_dpi_gen_pilot(env.gen, ahead)));
          env.apb.wr(REG_PILOT_BASE + 16'(4 * behind),
                     che_turned(nkr_dpi_gen_pilot(env.gen, behind)));
        end
        env.note($sformatf("%0d table writes done at input RE %0d of %0d", 2 * CHE_WRITES,
                           env.imon.res_in - base, hi - lo));
        if (env.imon.res_in - base >= longint'(half))
          env.fail("the table writes ended too late in the burst to be ahead of it");
      end
    join
    env.run_symbol(sfn, slot, 1, lo, hi);
    env.advance_slot();
    env.drain();
  end
  for (int w = 0; w < CHE_WRITES; w++) begin
    env.apb.rd(REG_PILOT_BASE + 16'(4 * (hi - 1 - w)), v);
    expected_entry = che_turned(nkr_dpi_gen_pilot(env.gen, hi - 1 - w));
    if (v != expected_entry)
      env.fail($sformatf("pilot entry %0d reads 0x%08x, written 0x%08x", hi - 1 - w, v,
                         expected_entry));
  end
  env.check_stream_counters();

  // Slot 2: one-PRB bundles pinned by a held downlink symbol
  env.sc.p         = 1;
  env.sc.prb_first = 0;
  env.sc.prb_count = CHE_HELD_PRBS;
  lo = 0;
  hi = CHE_HELD_PRBS * 12;
  env.load_pilots(lo, hi);
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  dl_classes(classes, 0, 1, 1);
  bench.configure(sfn, slot);
  env.set_schedule(slot, classes);
  env.run_symbol(sfn, slot, 0, lo, hi);
  bench.mode     = READY_HOLD;
  bench.hold_low = 1'b1;
  bench.send_symbol(sfn, slot, 2, lo, lo + CHE_DL_RES);
  repeat (2000) @(posedge u_harness.clk);
  if (bench.out_res >= longint'(CHE_DL_RES)) env.fail("the held downlink symbol left in full");
  env.advance_slot();

  // Slot 3: the pilot finds the spare slots and bundle 0's
  env.apb.wr(REG_ERR, 32'h01FF_FFFF);
  env.apb.wr(REG_IRQ_EN, 32'(1 << ERR_NO_SLOT));
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), ok0);
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), bad0);
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  bench.configure(sfn, slot);
  env.set_schedule(slot, classes);
  env.clear_phase();
  nkr_dpi_model_no_slot(env.model, free_slots);
  env.run_symbol(sfn, slot, 0, lo, hi);
  nkr_dpi_model_no_slot(env.model, -1);
  env.run_symbol(sfn, slot, 1, lo, hi);
  env.advance_slot();
  env.drain();
  env.apb.rd(REG_ERR, v);
  if (!v[ERR_NO_SLOT]) env.fail($sformatf("ERR 0x%06x lacks NO_SLOT with every slot pinned", v));
  if (u_harness.vchip[0].irq !== 1'b1) env.fail("irq low with NO_SLOT set and enabled");
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), ok);
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), bad);
  env.note($sformatf("pilot over pinned slots: ERR %06x, BUNDLE_OK +%0d, BUNDLE_BAD +%0d", v,
                     ok - ok0, bad - bad0));
  if (ok - ok0 != 32'(free_slots) || bad - bad0 != 32'(refused))
    env.fail($sformatf("%0d bundles counted valid and %0d bad, expected %0d and %0d", ok - ok0,
                       bad - bad0, free_slots, refused));
  if (!env.sb.flags_seen[FL_INVALID]) env.fail("no data RE of a refused bundle carried INVALID");
  env.apb.wr(REG_ERR, 32'(1 << ERR_NO_SLOT));
  repeat (40) @(posedge u_harness.clk);
  if (u_harness.vchip[0].irq !== 1'b0) env.fail("irq high after NO_SLOT was cleared");
  env.apb.wr(REG_IRQ_EN, 32'h0);

  // Downlink released
  bench.hold_low = 1'b0;
  bench.mode     = READY_ALWAYS;
  bench.drain(200000);
  env.check_stream_counters();
  bench.check_counters();
  bench.finish();
endtask
