// ============================================================================
// reconfig_full.svh  Forty slots of reconfiguration (downlink joins with dl)
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// suite: accept

`include "nkr_slot_steps.svh"

task automatic test_reconfig_full();
  steps_reconfig_run("reconfig_full", 40, 273);
endtask
