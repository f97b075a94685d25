// ============================================================================
// backpressure.svh  Uplink output backpressure within and beyond the buffer
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2
// accept: a64_l16_c1/2

// Holds tready low for the given cycles, starting 80 REs into the symbol
task automatic backpressure_stall(int cycles);
  repeat (80 * RE_CYCLES) @(posedge u_harness.clk);
  env.sb.kept_mark  = env.sb.checked;
  env.omon.hold_low = 1'b1;
  repeat (cycles) @(posedge u_harness.clk);
  env.omon.hold_low = 1'b0;
endtask

task automatic test_backpressure();
  localparam int PRB_COUNT     = 24;
  localparam int WITHIN_CYCLES = 150;  // at most about 40 REs reach the buffer
  localparam int BEYOND_CYCLES = 700;  // about 175 REs reach the buffer

  int         classes[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  bit [31:0]  v;
  longint     drops;
  longint     delivered;

  env = new("backpressure", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 1_000_000;
  env.start();
  env.sc.k         = 8;
  env.sc.prb_count = PRB_COUNT;
  env.load_pilots(0, PRB_COUNT * 12);
  env.configure(env.pos_sfn, env.pos_slot);
  env.set_schedule(env.pos_slot, classes);
  env.sb.allow_drops     = 1'b1;
  env.omon.mode          = READY_RANDOM;
  env.omon.ready_percent = 40;

  // Pilot, then random tready at 40 % through a data symbol
  env.run_slot(env.pos_sfn, env.pos_slot, 0, 1);
  env.drain();
  if (env.sb.dropped != 0) env.fail($sformatf("%0d REs lost under random tready", env.sb.dropped));

  // tready held low within the buffer loses nothing
  env.omon.mode = READY_HOLD;
  fork
    env.run_slot(env.pos_sfn, env.pos_slot, 2, 2);
    backpressure_stall(WITHIN_CYCLES);
  join
  env.drain();
  if (env.sb.dropped != 0) begin
    env.fail($sformatf("%0d REs lost with tready low for %0d cycles", env.sb.dropped,
                       WITHIN_CYCLES));
  end
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_UL_OVF), v);
  if (v != 0) env.fail($sformatf("UL_OVF counts %0d within the buffer", v));

  // Beyond the buffer one contiguous run is dropped and counted, at least
  // the buffer's 64 REs before it come out, and the order is kept
  fork
    env.run_slot(env.pos_sfn, env.pos_slot, 3, 3);
    backpressure_stall(BEYOND_CYCLES);
  join
  env.drain();
  drops = env.sb.dropped;
  env.note($sformatf("beyond the buffer: %0d REs dropped, %0d kept after the stall began", drops,
                     env.sb.kept_before_first_drop));
  if (drops == 0) env.fail("no RE dropped with tready held low beyond the buffer");
  if (env.sb.drop_runs > 1) env.fail($sformatf("drops in %0d separate runs", env.sb.drop_runs));
  if (drops > 0 && env.sb.kept_before_first_drop < longint'(OUT_BUFFER)) begin
    env.fail($sformatf("only %0d REs kept before the first drop, buffer is %0d",
                       env.sb.kept_before_first_drop, OUT_BUFFER));
  end
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_UL_OVF), v);
  if (longint'(v) != drops) env.fail($sformatf("UL_OVF counts %0d, %0d REs were dropped", v, drops));
  env.apb.rd(REG_ERR, v);
  if (!v[ERR_UL_OVF]) env.fail("ERR.UL_OVF not set after drops");

  // Clean symbol after the overflow
  env.omon.mode = READY_ALWAYS;
  env.run_slot(env.pos_sfn, env.pos_slot, 4, 4);
  env.advance_slot();
  env.drain();
  if (env.sb.dropped != drops) env.fail("REs lost after the overflow");

  // The output count leaves out the dropped REs
  env.check_counter(CNT_UL_RE_IN, "UL_RE_IN");
  delivered = longint'(nkr_dpi_model_figure(env.model, "cnt1")) - drops;
  env.apb.rd(REG_CNT_BASE + 16'(4 * CNT_UL_RE_OUT), v);
  if (longint'(v) != delivered) begin
    env.fail($sformatf("UL_RE_OUT counts %0d, %0d REs were delivered", v, delivered));
  end
  env.finish(0);
endtask
