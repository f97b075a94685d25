// ============================================================================
// tree_order.svh  Antenna blocks assigned to the chips in reverse
// ============================================================================
// builds: a16_l4_c2 a16_l4_c4
// seeds: 1 2

`include "nkr_tb_tree.svh"

// Chip c takes the beats of block CHIPS-1-c, while the model keeps the array
// order. The digest must equal that of tree_pair or tree_quad on the same
// build and seed.
task automatic test_tree_order();
  tree_start("tree_order", 2_000_000);
  for (int c = 0; c < CHIPS; c++) tree_block[c] = CHIPS - 1 - c;
  tree_link_up();
  tree_short_slots(8);
  tree_check_chips(0);
  tree_finish(1'b0);
endtask
