// ============================================================================
// tb_uc1_short.sv  Use case 1 at line rate over a reduced PRB range
// ============================================================================

module tb_uc1_short;

  parameter int NKR_ANTENNAS = 64;
  parameter int NKR_LAYERS = 16;
  parameter int NKR_PRBS = 273;

  import nkr_tb_pkg::*;

  nkr_tb_harness #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_harness ();

  // Pilot on symbol 2 as a front-loaded reference, data on 3 to 5
  localparam int FIRST_SYM = 2;
  localparam int LAST_SYM = 5;
  localparam int PRB_FIRST = 100;
  localparam int PRB_COUNT = 24;

  nkr_env env;
  int classes[14] = '{
      0,
      0,
      CLASS_PILOT,
      CLASS_DATA,
      CLASS_DATA,
      CLASS_DATA,
      0,
      0,
      0,
      0,
      0,
      0,
      0,
      0
  };

  // Channel, mode and level of each slot
  int slot_chan[4] = '{0, 1, 0, 1};
  int slot_zf[4] = '{0, 0, 1, 1};
  real slot_cond[4] = '{0.0, 0.0, 30.0, 20.0};
  real slot_snr[4] = '{20.0, 15.0, 30.0, 25.0};
  real slot_rms[4] = '{-18.0, -30.0, -24.0, -42.0};

  initial begin
    #0.001;
    env = new("uc1_short", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
    env.max_cycles = 2_000_000;
    env.start();

    env.sc.k = 16;
    env.sc.l = 4;
    env.sc.p = 2;
    env.sc.prb_first = PRB_FIRST;
    env.sc.prb_count = PRB_COUNT;
    env.sc.bto = WEIGHT_DEADLINE;
    env.load_pilots(PRB_FIRST * 12, (PRB_FIRST + PRB_COUNT) * 12);

    // Detection over the four slots; a bundle not valid within 2 us times
    // out and its REs fail the comparison
    for (int i = 0; i < 4; i++) begin
      env.sc.chan = slot_chan[i];
      env.sc.zf = slot_zf[i];
      env.sc.cond_db = slot_cond[i];
      env.sc.snr_db = slot_snr[i];
      env.sc.rms_dbfs = slot_rms[i];
      env.clear_phase();
      env.run_next_slot(classes, FIRST_SYM, LAST_SYM);
      env.drain();
      env.check_accuracy($sformatf("slot %0d", i));
    end
    env.check_stream_counters();
    env.check_err(
        (1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                  (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) |
                  (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS));

    // Weight-ready time to 8 cycles
    env.sc.chan = 0;
    env.sc.zf = 0;
    env.sc.cond_db = 0.0;
    env.sc.snr_db = 20.0;
    env.sc.rms_dbfs = -18.0;
    env.measure_weight_ready(8, env.weight_ready_bound);
    if (env.weight_ready_bound < 0) begin
      env.fail("weight-ready time not measurable through CFG_BTO");
    end else if (env.weight_ready_bound > longint'(WEIGHT_DEADLINE)) begin
      env.fail($sformatf("weight-ready time %0d cycles above 2 us", env.weight_ready_bound));
    end
    env.finish(1);
  end

endmodule
