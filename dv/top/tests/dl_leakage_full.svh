// ============================================================================
// dl_leakage_full.svh  Use case 2 leakage over the full carrier
// ============================================================================
// builds: a64_l16_c1
// seeds: 1
// suite: accept

`include "nkr_tb_dl.svh"

task automatic test_dl_leakage_full();
  dl_leakage_run("dl_leakage_full", 0, 273, 10, 6_000_000);
endtask
