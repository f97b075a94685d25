// ============================================================================
// tree_crc_slot.svh  Replays of detector frames across a slot boundary
// ============================================================================
// builds: a16_l4_c2 a16_l4_c4
// seeds: 1
// accept: a16_l4_c4/1

`include "nkr_tb_tree.svh"

// Full carrier, pilot on symbol 12 and data on 13 of slot 0, then pilot on
// symbol 0 and data on 1 of slot 1 with a new configuration. From 150 REs
// before the end of slot 0's last burst until 2,000 cycles into slot 1's
// pilot burst, every detector frame of the deepest leaf fails its CRC, so
// the leaf's link replays from slot 0's frames while slot 1 has started and
// its Gram frames queue behind them. CFG_CTO and CFG_MTO are 16,000 cycles
// and CFG_BTO 12,000, so nothing times out, and every RE must equal the model.
task automatic test_tree_crc_slot();
  int classes0[14] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, CLASS_PILOT, CLASS_DATA};
  int classes1[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int leaf = CHIPS - 1;
  int lo = 0;
  int hi = 273 * 12;
  int sfn, slot;
  longint weight_before;

  tree_start("tree_crc_slot", 3_000_000);
  tree_link_up();
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = 0;
  env.sc.prb_count = 273;
  env.sc.bto       = 12000;
  env.sc.cto       = 16000;
  env.sc.mto       = 16000;
  tree_pilots(lo, hi);

  // Fault from late in slot 0's data burst into slot 1's pilot burst
  fork
    begin
      wait (tree_symbol_key == 13);
      repeat ((hi - lo - 150) * RE_CYCLES) @(posedge u_harness.clk);
      tree_line_fault(leaf, TREE_LINE_CORRUPT);
      env.note($sformatf("detector frames of chip %0d corrupted", leaf));
      wait (tree_symbol_key == (1 << 4));
      repeat (2000) @(posedge u_harness.clk);
      tree_line_fault(leaf, TREE_LINE_OK);
      env.note($sformatf("detector frames of chip %0d clean again", leaf));
    end
  join_none

  for (int i = 0; i < 2; i++) begin
    tree_short_channel(i);
    env.clear_phase();
    sfn  = env.pos_sfn;
    slot = env.pos_slot;
    tree_configure(sfn, slot);
    if (i == 0) begin
      tree_schedule(slot, classes0);
    end else begin
      tree_schedule(slot, classes1);
    end
    tree_run_symbol(sfn, slot, (i == 0) ? 12 : 0, lo, hi);
    tree_run_symbol(sfn, slot, (i == 0) ? 13 : 1, lo, hi);
    env.advance_slot();
  end
  env.drain(100000);
  env.check_accuracy("slots 0 and 1");

  $display("FIGURES %s: under replay across the slot boundary, weight ready max %0d cycles (polled %0d), RE latency max %0d cycles",
           env.name, tree_exact_max, tree_weight_max, env.sb.latency_max);
  tree_check_chips((1 << TREE_ERR_LINK_CRC) | (1 << TREE_ERR_REPLAY));
  tree_finish(1'b0);
endtask
