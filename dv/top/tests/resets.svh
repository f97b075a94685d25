// ============================================================================
// resets.svh  Core and APB resets alone in mid-traffic
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2 3
// accept: a64_l16_c1/2 a64_l16_c1/3

task automatic resets_traffic();
  env.sc.k         = 8;
  env.sc.prb_first = 10;
  env.sc.prb_count = 6;
  env.load_pilots(120, 192);
endtask

// APB read that must be refused while the core is in reset
task automatic resets_read_in_reset();
  bit [31:0] v;
  bit        err;
  env.apb.read(REG_ID, v, err);
  if (!err) env.fail("APB read during the core reset completed without PSLVERR");
  if (v != 0) env.fail($sformatf("APB read during the core reset returned 0x%08x", v));
endtask

// The first APB transfer after a reset ends is served normally
task automatic resets_first_apb(string after);
  localparam bit [31:0] ID_VALUE = 32'h4E4B_5231;
  bit [31:0] v;
  bit        err;
  env.apb.read(REG_ID, v, err);
  if (err || v != ID_VALUE) begin
    env.fail($sformatf("first APB read after the %s: data 0x%08x, PSLVERR %0d", after, v, err));
  end
endtask

// Downlink beat offered from the core reset's release on. ROLE resets to
// zero, so the DL enable bit is clear and the beat must be held with
// dl_in_tready low, during the reset and after it.
task automatic resets_first_dl_beat();
  @(negedge u_harness.clk);
  u_harness.vchip[0].dl_in_tvalid = 1'b1;
  u_harness.vchip[0].dl_in_tuser  = 32'(make_tag(0, env.pos_sfn, env.pos_slot, 6));
  u_harness.vchip[0].dl_in_tdata  = {16{$urandom}};
  u_harness.vchip[0].dl_in_tlast  = 1'b1;
  while (u_harness.vchip[0].ul_in_tready !== 1'b1) begin
    @(posedge u_harness.clk);
    if (u_harness.vchip[0].dl_in_tready === 1'b1) env.fail("dl_in_tready high in the core reset");
  end
  repeat (8) begin
    @(posedge u_harness.clk);
    if (u_harness.vchip[0].dl_in_tready === 1'b1) begin
      env.fail("dl_in_tready high after the core reset with the DL enable bit clear");
    end
  end
  @(negedge u_harness.clk);
  u_harness.vchip[0].dl_in_tvalid = 1'b0;
endtask

task automatic test_resets();
  int         classes[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  longint     t0;
  bit [ 31:0] v;
  bit         err;
  bit [511:0] beat_data;
  bit [ 95:0] beat_user;
  int         n;

  env = new("resets", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 1_500_000;
  env.start();
  resets_traffic();

  // ==========================================================================
  // Core reset alone in mid-traffic
  // ==========================================================================
  // The reset lands in the second data symbol. Outputs before it are
  // checked, REs in flight are lost and none of them may come out later.
  env.configure(env.pos_sfn, env.pos_slot);
  env.set_schedule(env.pos_slot, classes);
  t0 = u_harness.vchip[0].cycle;
  fork
    env.run_slot(env.pos_sfn, env.pos_slot, 0, 3);
    begin
      while (u_harness.vchip[0].cycle - t0 < longint'(2 * SYMBOL_PERIOD + 150)) begin
        @(posedge u_harness.clk);
      end
      env.note("core reset");
      fork
        env.core_reset(40);
        begin
          repeat (3) @(posedge u_harness.clk);
          resets_read_in_reset();
        end
      join
    end
  join
  env.advance_slot();
  if (!env.drv.aborted) env.fail("the core reset did not stop the input");

  // An uplink and a downlink beat wait through the release. The uplink beat
  // must be taken in the first cycle ul_in_tready is high.
  env.drv.aborted      = 1'b0;
  env.drv.reset_window = 1'b1;
  n = nkr_dpi_gen_re(env.gen, int'(make_tag(0, env.pos_sfn, env.pos_slot, 5)), 0, beat_user);
  nkr_dpi_gen_beat(env.gen, 0, beat_data);
  fork
    env.drv.beat(beat_data, beat_user, n == 1);
    begin
      env.wait_core_ready();
      env.drv.reset_window = 1'b1;
      resets_first_apb("core reset");
    end
    resets_first_dl_beat();
  join
  env.drv.reset_window = 1'b0;

  // Rest of the RE, so framing starts clean
  for (int b = 1; b < n; b++) begin
    nkr_dpi_gen_beat(env.gen, b, beat_data);
    env.drv.beat(beat_data, beat_user, b == n - 1);
  end
  @(negedge u_harness.clk);
  env.drv.idle();
  env.drain();

  // Everything is reprogrammed and a new slot must come out bit-exact
  env.apb.rd(REG_ROLE, v);
  if (v != 0) env.fail($sformatf("ROLE reads 0x%08x after the core reset", v));
  env.apb.rd(REG_SCHED_BASE, v);
  if (v != 0) env.fail($sformatf("SCHED 0 reads 0x%08x after the core reset", v));
  resets_traffic();
  env.run_next_slot(classes, 0, 2);
  env.drain();
  env.check_stream_counters();

  // ==========================================================================
  // APB reset alone in mid-traffic
  // ==========================================================================
  // A write is in flight when presetn falls, so it may or may not land. The
  // reset falls and rises inside the second data symbol's burst, and the
  // core keeps detecting without a change.
  env.configure(env.pos_sfn, env.pos_slot);
  env.set_schedule(env.pos_slot, classes);
  t0 = u_harness.vchip[0].cycle;
  fork
    env.run_slot(env.pos_sfn, env.pos_slot, 0, 3);
    begin
      while (u_harness.vchip[0].cycle - t0 < longint'(2 * SYMBOL_PERIOD + 60)) begin
        @(posedge u_harness.clk);
      end
      env.note("APB reset during a write");
      @(negedge u_harness.pclk);
      u_harness.vchip[0].psel    = 1'b1;
      u_harness.vchip[0].penable = 1'b0;
      u_harness.vchip[0].pwrite  = 1'b1;
      u_harness.vchip[0].paddr   = REG_SCHED_BASE + 16'(4 * 19);
      u_harness.vchip[0].pwdata  = 32'h0555_5555;
      @(negedge u_harness.pclk);
      u_harness.vchip[0].penable = 1'b1;
      @(negedge u_harness.pclk);
      u_harness.vchip[0].presetn = 1'b0;
      env.apb.idle();
      repeat (10) @(negedge u_harness.pclk);

      // Release just after a rising edge, so the next edge is the first
      // cycle out of reset and is the setup phase of the next transfer
      @(posedge u_harness.pclk);
      #0.1;
      u_harness.vchip[0].presetn = 1'b1;
      resets_first_apb("APB reset");
      env.apb.read(REG_SCHED_BASE + 16'(4 * 19), v, err);
      if (err || (v != 0 && v != 32'h0555_5555)) begin
        env.fail($sformatf("SCHED 19 reads 0x%08x (PSLVERR %0d) after the interrupted write", v,
                           err));
      end
      env.apb.wr(REG_SCHED_BASE + 16'(4 * 19), 0);
    end
  join
  env.advance_slot();
  env.drain();
  env.apb.rd(REG_ACTIVE_OFS + REG_CFG_LAYERS, v);
  if (v != 32'(env.sc.k)) env.fail($sformatf("active K reads %0d after the APB reset", v));

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_BUNDLE_TO) |
                (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF));
  env.finish(1);
endtask
