// ============================================================================
// dl_overlap.svh  Downlink symbol across uplink data and pilot bursts
// ============================================================================
// builds: a64_l16_c1 a16_l4_c1
// seeds: 1

`include "nkr_tb_dl.svh"

task automatic test_dl_overlap();
  localparam int PRB_FIRST = 0;
  localparam int PRB_COUNT = 168;

  nkr_dl_bench bench;
  int          classes[14];
  int          lo = PRB_FIRST * 12;
  int          hi = (PRB_FIRST + PRB_COUNT) * 12;
  int          res = hi - lo;
  int          sfn_a;
  int          slot_a;
  longint      data_start;
  longint      pilot_start = -1;
  bit          first_done = 0;
  int          in_data;
  int          in_pilot;
  real         free_rate;
  longint      zeroed_before;

  bench = dl_begin("dl_overlap", 1_000_000);
  dl_start(bench);
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = PRB_FIRST;
  env.sc.prb_count = PRB_COUNT;
  env.load_pilots(lo, hi);

  // Slot A: pilot, then a downlink symbol alone for the free-array rate
  sfn_a  = env.pos_sfn;
  slot_a = env.pos_slot;
  bench.configure(sfn_a, slot_a);
  dl_classes(classes, 0, 13, 13);
  env.set_schedule(slot_a, classes);
  env.run_symbol(sfn_a, slot_a, 0, lo, hi);
  bench.clear_timing();
  bench.send_symbol(sfn_a, slot_a, 1, lo, hi);
  bench.drain();
  free_rate = bench.out_cycles_per_re();

  // Slot B keeps the configuration; its channels are drawn before its pilot
  env.advance_slot();
  bench.configure(env.pos_sfn, env.pos_slot, 0);
  env.set_schedule(env.pos_slot, classes);
  zeroed_before = bench.zeroed_res;

  // The downlink symbol starts with slot A's last uplink data burst. At 64
  // antennas it is held through the burst and then overlaps slot B's pilot.
  // At 16 antennas it ends inside the burst, and a second symbol starts
  // just before the pilot.
  fork
    begin
      data_start = env.vif.cycle;
      env.run_symbol(sfn_a, slot_a, 13, lo, hi);
      nkr_dpi_gen_new_slot(env.gen);
      env.watch_weights = 1'b1;
      pilot_start = env.vif.cycle;
      env.run_symbol(env.pos_sfn, env.pos_slot, 0, lo, hi);
      env.watch_weights = 1'b0;
      env.run_symbol(env.pos_sfn, env.pos_slot, 1, lo, hi);
    end
    begin
      bench.send_symbol(sfn_a, slot_a, 12, lo, hi);
      first_done = 1;
    end
    begin
      repeat (SYMBOL_PERIOD - 300) @(posedge env.vif.clk);
      if (first_done) bench.send_symbol(sfn_a, slot_a, 11, lo, hi);
    end
  join
  env.advance_slot();
  bench.drain(200000);
  env.drain();

  // Throughput in each window
  in_data  = bench.res_between(data_start, data_start + 4 * res);
  in_pilot = bench.res_between(pilot_start, pilot_start + 4 * res);
  $display("DL_THROUGHPUT free %.2f cycles/RE, during uplink data %s, during pilot %s", free_rate,
           in_data > 1 ? $sformatf("%.2f cycles/RE (%0d REs)",
                                   bench.rate_between(data_start, data_start + 4 * res), in_data) :
                         $sformatf("held (%0d REs)", in_data),
           in_pilot > 1 ? $sformatf("%.2f cycles/RE (%0d REs)",
                                    bench.rate_between(pilot_start, pilot_start + 4 * res), in_pilot) :
                          $sformatf("%0d REs", in_pilot));
  if (bench.zeroed_res != zeroed_before) begin
    env.fail($sformatf("%0d downlink REs zeroed", bench.zeroed_res - zeroed_before));
  end
  bench.check_counters();
  bench.check_err();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) |
                (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS));
  bench.finish();
endtask
