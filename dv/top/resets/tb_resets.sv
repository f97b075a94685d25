// ============================================================================
// tb_resets.sv  Core and APB resets alone in mid-traffic
// ============================================================================

module tb_resets;

  parameter int NKR_ANTENNAS = 64;
  parameter int NKR_LAYERS = 16;
  parameter int NKR_PRBS = 273;

  import nkr_tb_pkg::*;

  nkr_tb_harness #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_harness ();

  localparam bit [31:0] ID_VALUE = 32'h4E4B_5231;

  nkr_env env;
  int classes[14] = '{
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
      0,
      0,
      0
  };

  task automatic setup_traffic();
    env.sc.k = 8;
    env.sc.prb_first = 10;
    env.sc.prb_count = 6;
    env.load_pilots(120, 192);
  endtask

  // APB read that must be refused while the core is in reset
  task automatic read_in_reset();
    bit [31:0] v;
    bit err;
    env.apb.read(REG_ID, v, err);
    if (!err) env.fail("APB read during the core reset completed without PSLVERR");
    if (v != 0) env.fail($sformatf("APB read during the core reset returned 0x%08x", v));
  endtask

  // The first APB transfer after a reset ends: served normally
  task automatic first_apb_access(string after);
    bit [31:0] v;
    bit err;
    env.apb.read(REG_ID, v, err);
    if (err || v != ID_VALUE) begin
      env.fail($sformatf("first APB read after the %s: data 0x%08x, PSLVERR %0d", after, v, err));
    end
  endtask

  initial begin
    longint t0;
    bit [31:0] v;
    bit err;
    bit [511:0] beat_data;
    bit [95:0] beat_user;
    int n;
    #0.001;
    env = new("resets", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
    env.max_cycles = 1_500_000;
    env.start();
    setup_traffic();

    // ========================================================================
    // Core reset alone in mid-traffic
    // ========================================================================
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
            read_in_reset();
          end
        join
      end
    join
    env.advance_slot();
    if (!env.drv.aborted) env.fail("the core reset did not stop the input");

    // A beat waits at the input through the release and must be taken in
    // the first cycle tready is high
    env.drv.aborted = 1'b0;
    env.drv.reset_window = 1'b1;
    n = nkr_dpi_gen_re(env.gen, int'(make_tag(0, env.pos_sfn, env.pos_slot, 5)), 0, beat_user);
    nkr_dpi_gen_beat(env.gen, 0, beat_data);
    fork
      env.drv.beat(beat_data, beat_user, n == 1);
      begin
        env.wait_core_ready();
        env.drv.reset_window = 1'b1;
        first_apb_access("core reset");
      end
    join
    env.drv.reset_window = 1'b0;

    // Complete the RE so framing starts clean
    for (int b = 1; b < n; b++) begin
      nkr_dpi_gen_beat(env.gen, b, beat_data);
      env.drv.beat(beat_data, beat_user, b == n - 1);
    end
    @(negedge u_harness.clk);
    env.drv.idle();
    env.drain();

    // Everything is reprogrammed; a new slot must come out bit-exact
    env.apb.rd(REG_ROLE, v);
    if (v != 0) env.fail($sformatf("ROLE reads 0x%08x after the core reset", v));
    env.apb.rd(REG_SCHED_BASE, v);
    if (v != 0) env.fail($sformatf("SCHED 0 reads 0x%08x after the core reset", v));
    setup_traffic();
    env.run_next_slot(classes, 0, 2);
    env.drain();
    env.check_stream_counters();

    // ========================================================================
    // APB reset alone in mid-traffic
    // ========================================================================
    // A write is in flight when presetn falls, so it may or may not land.
    // The core keeps detecting without a change.
    env.configure(env.pos_sfn, env.pos_slot);
    env.set_schedule(env.pos_slot, classes);
    t0 = u_harness.vchip[0].cycle;
    fork
      env.run_slot(env.pos_sfn, env.pos_slot, 0, 3);
      begin
        while (u_harness.vchip[0].cycle - t0 < longint'(2 * SYMBOL_PERIOD + 300)) begin
          @(posedge u_harness.clk);
        end
        env.note("APB reset during a write");
        @(negedge u_harness.pclk);
        u_harness.vchip[0].psel = 1'b1;
        u_harness.vchip[0].penable = 1'b0;
        u_harness.vchip[0].pwrite = 1'b1;
        u_harness.vchip[0].paddr = REG_SCHED_BASE + 16'(4 * 19);
        u_harness.vchip[0].pwdata = 32'h0555_5555;
        @(negedge u_harness.pclk);
        u_harness.vchip[0].penable = 1'b1;
        @(negedge u_harness.pclk);
        u_harness.vchip[0].presetn = 1'b0;
        env.apb.idle();
        repeat (10) @(negedge u_harness.pclk);
        u_harness.vchip[0].presetn = 1'b1;
        first_apb_access("APB reset");
        env.apb.read(REG_SCHED_BASE + 16'(4 * 19), v, err);
        if (err || (v != 0 && v != 32'h0555_5555)) begin
          env.fail($sformatf(
                   "SCHED 19 reads 0x%08x (PSLVERR %0d) after the interrupted write", v, err));
        end
        env.apb.wr(REG_SCHED_BASE + 16'(4 * 19), 0);
      end
    join
    env.advance_slot();
    env.drain();
    env.apb.rd(REG_ACTIVE_OFS + REG_CFG_LAYERS, v);
    if (v != 32'(env.sc.k)) env.fail($sformatf("active K reads %0d after the APB reset", v));

    env.check_stream_counters();
    env.check_err(
        (1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_BUNDLE_TO) |
                  (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF));
    env.finish(1);
  end

endmodule
