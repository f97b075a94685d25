// ============================================================================
// reconfig.svh  Uplink reconfiguration every slot (downlink joins with dl)
// ============================================================================
// builds: a64_l16_c1 a16_l4_c1
// seeds: 1 2
// accept: a64_l16_c1/2 a16_l4_c1/2

`include "nkr_slot_steps.svh"

task automatic test_reconfig();
  steps_reconfig_run("reconfig", 10, 24);
endtask
