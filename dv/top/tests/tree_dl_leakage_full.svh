// ============================================================================
// tree_dl_leakage_full.svh  Use case 2 leakage on four full-size chips
// ============================================================================
// builds: a64_l16_c4
// seeds: 1
// suite: accept

`include "tree_dl_leakage.svh"

// CFG_BTO is raised to 4096 cycles, because four 64-antenna chips at full
// carrier give weights up to 1,112 cycles after the last pilot RE and would
// time bundles out under the 2 us value.
task automatic test_tree_dl_leakage_full();
  tree_dl_leakage_run("tree_dl_leakage_full", 0, 273, 10, 4096, 3_000_000);
endtask
