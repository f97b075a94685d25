// ============================================================================
// dl_leakage.svh  Inter-layer leakage over a few bundles
// ============================================================================
// builds: a64_l16_c1
// seeds: 1

`include "nkr_tb_dl.svh"

task automatic test_dl_leakage();
  dl_leakage_run("dl_leakage", 60, 8, 4, 600_000);
endtask
