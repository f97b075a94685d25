// ============================================================================
// tree_sweep.svh  Sweep points outside CI, one to four chips
// ============================================================================
// builds: a16_l8_c1 a16_l16_c1 a32_l4_c1 a32_l8_c1 a32_l16_c1 a64_l4_c1 a64_l8_c1 a16_l4_c2 a16_l8_c2 a16_l16_c2 a32_l4_c2 a32_l16_c2 a64_l4_c2 a64_l8_c2 a16_l8_c4 a16_l16_c4 a32_l4_c4 a32_l8_c4 a32_l16_c4 a64_l4_c4 a64_l8_c4 a64_l16_c4
// seeds: 1
// suite: accept

task automatic test_tree_sweep();
  sweep_run("tree_sweep");
endtask
