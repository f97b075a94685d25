// ============================================================================
// tree_pair.svh  Two chips against the model of all their antennas
// ============================================================================
// builds: a16_l4_c2 a64_l16_c2
// seeds: 1 2
// accept: a16_l4_c2/2 a64_l16_c2/2 a64_l16_c2/1

`include "nkr_tb_tree.svh"

task automatic test_tree_pair();
  tree_start("tree_pair", 2_000_000);
  tree_link_up();
  tree_short_slots(NKR_ANTENNAS > 16 ? 4 : 8);
  tree_check_chips(0);
  tree_finish(1'b0);
endtask
