// ============================================================================
// tree_crc.svh  Bit errors on every tree line, replays stay exact
// ============================================================================
// builds: a16_l4_c2 a16_l4_c4
// seeds: 1 2
// accept: a16_l4_c4/1 a16_l4_c4/2 a16_l4_c2/1

`include "nkr_tb_tree.svh"

// One beat in a few hundred has a bit flipped on every line in both
// directions, from the first ROLE write on.
task automatic test_tree_crc();
  tree_start("tree_crc", 2_000_000);
  tree_error_every = (env.seed % 2 == 1) ? 300 : 211;
  tree_crc_injected = 1'b1;
  ->tree_error_change;
  env.note($sformatf("one beat in %0d corrupted on every line", tree_error_every));
  tree_link_up();
  tree_short_slots(8);
  tree_check_chips((1 << TREE_ERR_LINK_CRC) | (1 << TREE_ERR_REPLAY));
  tree_finish(1'b0);
endtask
