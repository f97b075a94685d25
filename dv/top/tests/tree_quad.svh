// ============================================================================
// tree_quad.svh  Four chips, tree of depth two, use case 1 checks
// ============================================================================
// builds: a16_l4_c4 a16_l8_c4
// seeds: 1 2
// accept: a16_l4_c4/1 a16_l4_c4/2 a16_l8_c4/2

`include "nkr_tb_tree.svh"

task automatic test_tree_quad();
  tree_start("tree_quad", 2_000_000);
  tree_link_up();
  tree_short_slots(8);
  tree_check_chips(0);
  tree_finish(1'b1);
endtask
