// ============================================================================
// tree_dl.svh  Downlink precoding over the tree
// ============================================================================
// builds: a64_l16_c2 a128_l16_c1 a16_l4_c4
// seeds: 1
// accept: a128_l16_c1/1 a16_l4_c4/1

`include "nkr_tb_tree.svh"

// Each slot has a pilot on symbol 2, uplink data on 3 and downlink layer
// symbols on 4 and 5, sent to the root only. Every chip's downlink beats
// must equal those of the model of the whole array for that chip's antenna
// block, so the two-chip 128-antenna tree and the 128-antenna chip give the
// same downlink bits. Slot 0 is MMSE on a Rayleigh channel, slot 1 ZF on a
// correlated one.
task automatic test_tree_dl();
  int classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DL, CLASS_DL, 0, 0, 0, 0, 0, 0, 0, 0};
  int lo, hi, sfn, slot;
  longint t0;

  tree_start("tree_dl", 2_000_000);
  tree_link_up();
  tree_short_setup(NKR_ANTENNAS > 16 ? 4 : 8);
  lo = env.sc.prb_first * 12;
  hi = (env.sc.prb_first + env.sc.prb_count) * 12;

  for (int i = 0; i < 2; i++) begin
    tree_short_channel(i);
    env.clear_phase();
    sfn  = env.pos_sfn;
    slot = env.pos_slot;
    tree_configure(sfn, slot);
    tree_schedule(slot, classes);
    tree_run_symbol(sfn, slot, 2, lo, hi);
    tree_run_symbol(sfn, slot, 3, lo, hi);
    tree_dl_gen = int'(make_tag(0, sfn, slot, 2)) & 32'h7FFFF;
    for (int sym = 4; sym < 6; sym++) begin
      t0 = u_harness.vchip[0].cycle;
      tree_dl_symbol(sfn, slot, sym, lo, hi, 2000);
      while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);
    end
    env.advance_slot();
    env.drain();
    env.check_accuracy($sformatf("slot %0d", i));
    tree_dl_drain(20000);
  end

  tree_check_chips(0);
  tree_finish(1'b0);
endtask
