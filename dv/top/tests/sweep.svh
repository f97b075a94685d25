// ============================================================================
// sweep.svh  MMSE and ZF at K = NKR_LAYERS on one to four chips
// ============================================================================
// builds: a16_l4_c1 a16_l4_c4 a32_l8_c2 a64_l16_c1 a64_l16_c2
// seeds: 1
// accept: a16_l4_c4/1 a64_l16_c2/1 a64_l16_c1/1

`include "nkr_tb_tree.svh"

// Both slots draw their channels at a set Gram condition number, so that a
// tree of 16 antennas at 16 layers stays inside the 30 dB of the accuracy
// target. The tree_sweep test runs the other points of the sweep.
task automatic sweep_run(string name);
  int classes[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};

  tree_start(name, 1_000_000);
  tree_link_up();
  env.note($sformatf("%0d chips of %0d antennas, %0d layers", CHIPS, NKR_ANTENNAS, NKR_LAYERS));
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = 30;
  env.sc.prb_count = 16;
  env.sc.bto       = 4096;
  tree_pilots(30 * 12, 46 * 12);

  // MMSE on a Rayleigh channel, then ZF on a Kronecker channel
  for (int zf = 0; zf < 2; zf++) begin
    env.sc.zf       = zf;
    env.sc.chan     = zf;
    env.sc.cond_db  = (zf != 0) ? 30.0 : 20.0;
    env.sc.snr_db   = (zf != 0) ? 30.0 : 20.0;
    env.sc.rms_dbfs = (zf != 0) ? -30.0 : -18.0;
    env.clear_phase();
    tree_run_next_slot(classes, 0, 2);
    env.note($sformatf("worst Gram condition %.1f dB", nkr_dpi_gen_get(env.gen, "cond_db")));
    env.drain();
    env.check_accuracy(zf != 0 ? "ZF" : "MMSE");
  end

  tree_check_chips(0);
  tree_finish(1'b1);
endtask

task automatic test_sweep();
  sweep_run("sweep");
endtask
