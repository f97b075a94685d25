// ============================================================================
// accuracy_full.svh  Accuracy grid over 100 PRBs
// ============================================================================
// builds: a64_l16_c1
// seeds: 1
// suite: accept

`include "nkr_slot_steps.svh"

task automatic test_accuracy_full();
  steps_accuracy_run("accuracy_full", 100);
endtask
