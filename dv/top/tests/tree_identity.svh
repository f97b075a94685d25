// ============================================================================
// tree_identity.svh  Two-chip tree and one wide chip, same bits
// ============================================================================
// builds: a64_l16_c2 a128_l16_c1
// seeds: 1

`include "nkr_tb_tree.svh"

// Both builds run the same scenario and seed against the model of one chip of
// 128 antennas, so each is compared with the same expected bits. The output
// digest of the two runs must also be equal.
task automatic test_tree_identity();
  tree_start("tree_identity", 2_000_000);
  tree_link_up();
  tree_short_slots(4);
  tree_check_chips(0);
  tree_finish(1'b0);
endtask
