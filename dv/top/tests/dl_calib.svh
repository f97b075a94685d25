// ============================================================================
// dl_calib.svh  Calibration table, saturation, backpressure and core reset
// ============================================================================
// builds: a64_l16_c1 a16_l4_c1
// seeds: 1

`include "nkr_tb_dl.svh"

task automatic test_dl_calib();
  localparam int PRB_FIRST = 50;
  localparam int PRB_COUNT = 8;

  nkr_dl_bench bench;
  int          classes[14];
  int          lo = PRB_FIRST * 12;
  int          hi = (PRB_FIRST + PRB_COUNT) * 12;
  bit   [31:0] v;
  bit   [31:0] codes   [];
  longint      base;
  longint      stall_before;
  longint      role_done;
  longint      accepted_at;
  longint      ready_early = 0;
  longint      before_output;
  longint      held_res;

  bench = dl_begin("dl_calib", 800_000);
  dl_start(bench);
  bench.report_leakage = 0;
  codes = new[env.antennas];

  // Reset value 1.0 on every antenna
  for (int a = 0; a < env.antennas; a++) begin
    env.apb.rd(REG_CAL_BASE + 16'(4 * a), v);
    if (v != 32'h0000_4000) env.fail($sformatf("CAL %0d reads 0x%08x after reset", a, v));
  end

  // Written table reads back
  bench.calibrate(1.5);
  for (int a = 0; a < env.antennas; a++) begin
    codes[a] = nkr_dpi_dl_cal_code(bench.dl, a);
    env.apb.rd(REG_CAL_BASE + 16'(4 * a), v);
    if (v != codes[a]) env.fail($sformatf("CAL %0d reads 0x%08x, written 0x%08x", a, v, codes[a]));
  end

  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = PRB_FIRST;
  env.sc.prb_count = PRB_COUNT;
  env.load_pilots(lo, hi);
  bench.configure(env.pos_sfn, env.pos_slot);
  dl_classes(classes, 0, 1, 1);
  env.set_schedule(env.pos_slot, classes);
  env.run_symbol(env.pos_sfn, env.pos_slot, 0, lo, hi);
  dl_ul_data(env.pos_sfn, env.pos_slot, 1);

  // REs taken before the first output beat, with the output free
  base = bench.in_res;
  fork
    bench.send_symbol(env.pos_sfn, env.pos_slot, 2, lo, hi);
    begin
      longint beats_before = bench.out_beats;
      while (bench.out_beats == beats_before) @(posedge env.vif.clk);
      before_output = bench.in_res - base;
    end
  join

  // CAL written during traffic: REs in flight may use either value
  base = bench.in_res;
  fork
    bench.send_symbol(env.pos_sfn, env.pos_slot, 3, lo, hi);
    begin
      while (bench.in_res < base + 20) @(posedge env.vif.clk);
      for (int a = 0; a < 16; a++) begin
        env.apb.wr(REG_CAL_BASE + 16'(4 * a), {16'($urandom_range(16000) - 8000), 16'($urandom_range(8000) + 12000)});
      end
    end
  join
  bench.drain();

  // Saturation: coefficients near 2 + 2j on the first lanes and layer
  // symbols near full scale
  for (int a = 0; a < 4; a++) env.apb.wr(REG_CAL_BASE + 16'(4 * a), 32'h7FFF_7FFF);
  bench.flags_seen = '0;
  bench.rms_dbfs = -1.0;
  bench.send_symbol(env.pos_sfn, env.pos_slot, 4, lo, hi);
  bench.drain();
  if (!bench.flags_seen[DL_FL_SAT]) env.fail("no downlink beat carried SAT");
  if (nkr_dpi_dl_figure(bench.dl, "cnt15") == 0.0) env.fail("the model saw no saturated beat");
  env.apb.rd(REG_ERR, v);
  if (!v[ERR_DL_SAT]) env.fail($sformatf("ERR 0x%06x lacks DL_SAT", v));
  bench.check_counters();
  bench.check_antenna_sat();
  bench.rms_dbfs = -12.0;

  // Random output backpressure, then the output held: the input stalls and
  // nothing is dropped or reordered
  bench.mode = READY_RANDOM;
  bench.ready_percent = 30;
  bench.send_symbol(env.pos_sfn, env.pos_slot, 5, lo, hi);
  bench.drain();

  // With the output held from an empty pipeline the input stops once the
  // 16-RE queue and the 16-beat output FIFO are full, and never past the
  // bound of the interface datasheet
  bench.mode = READY_HOLD;
  bench.hold_low = 1;
  stall_before = bench.in_stall;
  base = bench.in_res;
  fork
    bench.send_symbol(env.pos_sfn, env.pos_slot, 6, lo, hi);
    begin
      repeat (3000) @(posedge env.vif.clk);
      if (bench.in_stall - stall_before < 2000) begin
        env.fail($sformatf("input held only %0d of 3000 cycles with the output held",
                           bench.in_stall - stall_before));
      end
      held_res = bench.in_res - base;
      bench.hold_low = 0;
    end
  join
  bench.drain();
  $display("DL_QUEUE %0d REs taken before the first output beat, %0d REs taken with the output held",
           before_output, held_res);
  if (held_res < 64'sd16 + 64'sd16 / longint'(env.beats) || held_res > bench.held_bound()) begin
    env.fail($sformatf("%0d REs taken with the output held, expected %0d to %0d", held_res,
                       64'sd16 + 64'sd16 / longint'(env.beats), bench.held_bound()));
  end
  bench.mode = READY_ALWAYS;
  env.advance_slot();
  env.drain();
  bench.check_counters();
  bench.check_err();

  // Core reset in mid-symbol with a beat offered across it: dl_in_tready
  // stays low through the reset and until ROLE enables the downlink again,
  // and the beat is then taken and leaves with NO_WEIGHTS
  base = bench.in_res;
  fork
    bench.send_symbol(env.pos_sfn, env.pos_slot, 7, lo, hi);
    begin
      while (bench.in_res < base + 30) @(posedge env.vif.clk);
      env.core_reset(40);
    end
    begin
      while (bench.in_res < base + 30) @(posedge env.vif.clk);
      wait (bench.in_aborted);
      repeat (2) @(posedge env.vif.clk);
      bench.in_aborted = 0;
      bench.send_re(bench.layer_symbols(-12.0), make_tag(lo, env.pos_sfn, env.pos_slot, 0), 1'b1,
                    1'b1);
      accepted_at = env.vif.cycle;
    end
    begin
      while (bench.in_res < base + 30) @(posedge env.vif.clk);
      @(negedge env.vif.rst_n);
      @(posedge env.vif.rst_n);
      env.wait_core_ready();
      repeat (200) @(posedge env.vif.clk) if (env.vif.dl_in_tready === 1'b1) ready_early++;
      env.apb.wr(REG_ROLE, DL_ROLE);
      role_done = env.vif.cycle;
    end
  join
  if (ready_early != 0) begin
    env.fail($sformatf("dl_in_tready high %0d cycles after the reset, before ROLE", ready_early));
  end
  if (accepted_at < role_done - 40) env.fail("the held downlink beat was taken before ROLE was written");
  env.note($sformatf("held downlink beat taken %0d cycles from the end of the ROLE write",
                     accepted_at - role_done));
  bench.drain();
  if (bench.flags_seen[DL_FL_NO_WEIGHTS] != 1'b1) env.fail("the beat after the reset did not carry NO_WEIGHTS");
  for (int a = 0; a < env.antennas; a++) begin
    env.apb.rd(REG_CAL_BASE + 16'(4 * a), v);
    if (v != 32'h0000_4000) env.fail($sformatf("CAL %0d reads 0x%08x after the core reset", a, v));
  end
  bench.check_counters();
  bench.finish();
endtask
