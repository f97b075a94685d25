// ============================================================================
// tree_quad_full.svh  Four 64-antenna chips over the full carrier
// ============================================================================
// builds: a64_l16_c4
// seeds: 1
// suite: accept

`include "nkr_tb_tree.svh"

task automatic test_tree_quad_full();
  int classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_DATA,
                      CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_DATA,
                      CLASS_DATA};

  tree_start("tree_quad_full", 20_000_000);
  tree_link_up();
  env.sc.k         = 16;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = 0;
  env.sc.prb_count = 273;
  // The bound monitor times each bundle at its valid write and fails a run
  // past 2 us, so CFG_BTO sits at the deadline and every bundle must be valid
  env.sc.bto       = WEIGHT_DEADLINE;
  if ($value$plusargs("bto=%d", env.sc.bto)) env.note($sformatf("CFG_BTO %0d", env.sc.bto));
  tree_pilots(0, 273 * 12);

  // A timed-out bundle leaves its REs as zeros, which fail the comparison
  for (int i = 0; i < 2; i++) begin
    env.sc.chan     = i;
    env.sc.zf       = i;
    env.sc.cond_db  = (i == 0) ? 0.0 : 30.0;
    env.sc.snr_db   = (i == 0) ? 20.0 : 30.0;
    env.sc.rms_dbfs = (i == 0) ? -18.0 : -30.0;
    env.clear_phase();
    tree_run_next_slot(classes, 2, 13);
    env.drain();
    env.check_accuracy($sformatf("slot %0d", i));
  end

  tree_check_chips(0);
  tree_finish(1'b1);
endtask
