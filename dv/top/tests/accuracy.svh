// ============================================================================
// accuracy.svh  Output and SINR error over the input range
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

`include "nkr_slot_steps.svh"

task automatic test_accuracy();
  steps_accuracy_run("accuracy", 12);
endtask
