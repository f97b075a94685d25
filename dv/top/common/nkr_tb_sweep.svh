// ============================================================================
// nkr_tb_sweep.svh  Short MMSE and ZF run at the build's sizes
// ============================================================================
// Included in the body of a sweep test module that declares NKR_ANTENNAS,
// NKR_LAYERS and NKR_PRBS.

import nkr_tb_pkg::*;

nkr_tb_harness #(
    .NKR_ANTENNAS(NKR_ANTENNAS),
    .NKR_LAYERS  (NKR_LAYERS),
    .NKR_PRBS    (NKR_PRBS)
) u_harness ();

nkr_env env;
int     sweep_classes[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};

initial begin
  string name;
  #0.001;
  name = $sformatf("sweep_a%0d_l%0d", NKR_ANTENNAS, NKR_LAYERS);
  env = new(name, u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 400_000;
  env.start();
  env.sc.k = NKR_LAYERS;
  env.sc.prb_first = 30;
  env.sc.prb_count = 8;
  env.sc.snr_db = 20.0;
  env.sc.rms_dbfs = -24.0;
  env.load_pilots(30 * 12, 38 * 12);

  // MMSE on a Rayleigh channel, then ZF on a Kronecker channel
  for (int zf = 0; zf < 2; zf++) begin
    env.sc.zf = zf;
    env.sc.chan = zf;
    env.clear_phase();
      env.run_next_slot(sweep_classes, 0, 2);
    env.drain();
    env.check_accuracy(zf != 0 ? "ZF" : "MMSE");
  end
  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_BUNDLE_TO) |
                (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS));
  env.finish(1);
end
