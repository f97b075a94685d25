// ============================================================================
// apb_core_reset.svh  Core reset at every phase of an APB transfer
// ============================================================================
// builds: a16_l4_c1
// seeds: 1 2 3

// rst_n falls at every point of an APB write or read of IRQ_EN, from the
// pclk edge before its setup edge to just past its PREADY edge. The fall is
// placed on a 0.25 ns grid and 2 ps either side of every rising clk edge and
// every pclk edge of that span, so the sweep covers every ordering of the
// rst_n edge against the pclk and clk edges. A simulator settles each
// ordering one way and never leaves a flop metastable, which the sweep
// therefore does not cover.
/* verilator lint_off ZERODLY */
class apb_reset_sweep;
  localparam bit [31:0] ID_VALUE = 32'h4E4B_5231;
  localparam bit [31:0] WRITE_VALUE = 32'h0000_00FF;
  localparam bit [31:0] HELD_VALUE = 32'h00A5_5A3C;
  localparam real NEAR = 0.002;
  localparam real STEP = 0.25;

  virtual nkr_chip_if vif;
  realtime pclk_period;
  realtime clk_period;
  realtime reach = 0;  // setup edge to PREADY edge, longest undisturbed transfer
  realtime clk_rise = 0;  // latest rising clk edge

  // Tallies
  int points = 0;
  int max_reports = 4;
  int failed = 0;
  int sweep_failed = 0;
  int refused = 0;
  int served_before = 0;
  int served_after = 0;
  int first_cycle = 0;
  realtime first_wait_max = 0;

  function new(virtual nkr_chip_if chip);
    vif = chip;
    void'($value$plusargs("max_reports=%d", max_reports));
  endfunction

  // The first few failures of each sweep are printed, the rest counted
  function void report(string what);
    failed++;
    sweep_failed++;
    if (sweep_failed <= max_reports) env.fail(what);
  endfunction

  task track_clk();
    forever begin
      @(posedge vif.clk);
      clk_rise = $realtime;
    end
  endtask

  // Clock periods and the longest undisturbed transfer over a spread of
  // clk phases
  task measure();
    realtime t;
    bit [31:0] v;
    fork
      track_clk();
    join_none
    @(posedge vif.clk);
    t = $realtime;
    @(posedge vif.clk);
    clk_period = $realtime - t;
    @(posedge vif.pclk);
    t = $realtime;
    @(posedge vif.pclk);
    pclk_period = $realtime - t;
    for (int i = 0; i < 16; i++) begin
      env.apb.wr(REG_IRQ_EN, HELD_VALUE);
      if (env.apb.last_end - env.apb.last_setup > reach) reach = env.apb.last_end - env.apb.last_setup;
      env.apb.rd(REG_IRQ_EN, v);
      if (env.apb.last_end - env.apb.last_setup > reach) reach = env.apb.last_end - env.apb.last_setup;
      if (v != HELD_VALUE) env.fail($sformatf("IRQ_EN reads 0x%08x, written 0x%08x", v, HELD_VALUE));
      repeat (i % 3) @(posedge vif.clk);
    end
    env.apb.wr(REG_IRQ_EN, 0);
    env.note($sformatf("pclk %.3f ns, clk %.4f ns, transfer %.3f ns from setup to PREADY",
                       pclk_period, clk_period, reach));
  endtask

  // One core reset of the given length in clk cycles. A negative edge_index
  // places the fall offset from the transfer's setup edge. Otherwise
  // edge_index / 2 picks an edge of the span and edge_index % 2 the side of
  // it, and beyond is set when the span holds no such edge.
  task point(bit write, int length, int edge_index, realtime offset, output bit beyond);
    bit [31:0] rdata;
    bit [31:0] v;
    bit        slverr;
    bit        ok;
    bit        first_read = points % 2 == 0;
    bit        tready_in_reset;
    bit        served;
    realtime   setup;
    realtime   fall;
    realtime   rise;
    realtime   ready;
    realtime   returned;
    realtime   first_setup;
    realtime   phase;
    realtime   edges[$];
    bit [31:0] expected;
    string     kind;
    string     place;
    string     answer;
    string     what;

    beyond = 1'b0;
    if (!write) env.apb.wr(REG_IRQ_EN, HELD_VALUE);

    // The setup edge is two pclk periods after this edge
    @(posedge vif.pclk);
    setup = $realtime + 2 * pclk_period;
    if (edge_index < 0) begin
      fall = setup + offset;
    end else begin
      realtime lo = setup - pclk_period;
      realtime hi = setup + reach + pclk_period / 2;
      realtime t = clk_rise;
      for (int m = 0; lo + m * pclk_period / 2 <= hi; m++) edges.push_back(lo + m * pclk_period / 2);
      while (t < lo) t += clk_period;
      for (; t <= hi; t += clk_period) edges.push_back(t);
      edges.sort();
      if (edge_index / 2 >= edges.size()) begin
        beyond = 1'b1;
        return;
      end
      fall = edges[edge_index/2] + (edge_index % 2 == 0 ? -NEAR : NEAR);
    end
    phase = fall - clk_rise;
    phase -= $floor(phase / clk_period) * clk_period;
    kind = "read";
    if (write) kind = "write";
    what = $sformatf("%s of IRQ_EN, %0d-cycle reset falling %.3f ns from the setup edge, %.3f ns after a rising clk edge",
                     kind, length, fall - setup, phase);
    points++;

    fork
      begin
        #(pclk_period * 0.75);
        env.apb.transfer(write, REG_IRQ_EN, WRITE_VALUE, rdata, slverr, ok);
        returned = $realtime;
      end
      begin
        realtime start = $realtime;
        fork
          env.core_reset_at(fall - start, length * clk_period);
          begin
            #(fall - start);
            fall = $realtime;
            @(posedge vif.clk);
            #(NEAR);
            tready_in_reset = vif.ul_in_tready;
          end
        join
        rise = $realtime;
        wait (vif.ul_in_tready === 1'b1);
        ready = $realtime;
        env.apb.core_settling = 1'b0;
      end
    join
    if (tready_in_reset !== 1'b0) report({what, ": ul_in_tready high at the first clk edge of the reset"});
    if (env.apb.last_setup < setup - NEAR || env.apb.last_setup > setup + NEAR) begin
      report($sformatf("%s: setup edge at %.3f ns, planned at %.3f ns", what, env.apb.last_setup,
                       setup));
    end

    // The outcome allowed depends on where the setup edge lies. A transfer
    // set up before the fall is refused or was served before it. One set up
    // while rst_n is low, which stays low for three more pclk cycles, is
    // refused. One set up in a shorter reset or before the release, when
    // ul_in_tready rises again, is refused or served after it, and a later
    // one is served. A refused transfer reads zero and has no effect after
    // the release.
    if (env.apb.last_end < fall) place = "before";
    else if (setup < fall) place = "in flight";
    else if (setup < rise && rise - setup >= 3 * pclk_period) place = "in reset";
    else if (setup < ready) place = "releasing";
    else place = "after";
    served = ok && !slverr;
    answer = "refused";
    if (served) answer = "served";
    if (!ok) begin
      report({what, ": no PREADY"});
    end else if (slverr) begin
      if (place == "before" || place == "after") report({what, ": PSLVERR out of reset"});
      else refused++;
      if (rdata != 0) report($sformatf("%s: PSLVERR with data 0x%08x", what, rdata));
    end else if (place == "before" || place == "in flight") begin
      served_before++;
      if (!write && rdata != HELD_VALUE) begin
        report($sformatf("%s: read 0x%08x without PSLVERR, 0x%08x before the reset", what, rdata,
                         HELD_VALUE));
      end
    end else if (place == "in reset") begin
      report($sformatf("%s: transfer set up with rst_n low completed without PSLVERR (data 0x%08x)",
                       what, rdata));
    end else begin
      served_after++;
      if (!write && rdata != 0) begin
        report($sformatf("%s: read 0x%08x after the release, reset value 0", what, rdata));
      end
    end

    // First access after the release, in its first pclk cycle when the bus
    // is free by then
    if (returned <= ready) #(NEAR);
    env.apb.drive_now = 1'b1;
    if (first_read) begin
      env.apb.transfer(1'b0, REG_ID, 0, v, slverr, ok);
      first_setup = env.apb.last_setup;
      if (!ok || slverr || v != ID_VALUE) begin
        report($sformatf("%s: first read after the release, ID: data 0x%08x, PSLVERR %0d%s", what,
                         v, slverr, ok ? "" : ", no PREADY"));
      end
    end else begin
      bit [31:0] id = 32'(points & 255);
      env.apb.transfer(1'b1, REG_CFG_ID, id, v, slverr, ok);
      first_setup = env.apb.last_setup;
      if (!ok || slverr) begin
        report($sformatf("%s: first write after the release, CFG_ID: PSLVERR %0d%s", what, slverr,
                         ok ? "" : ", no PREADY"));
      end
      env.apb.read(REG_CFG_ID, v, slverr);
      if (slverr || v != id) begin
        report($sformatf("%s: CFG_ID reads 0x%08x (PSLVERR %0d) after writing 0x%02x", what, v,
                         slverr, id));
      end
    end
    if (first_setup - ready <= pclk_period + NEAR) first_cycle++;
    if (first_setup - ready > first_wait_max) first_wait_max = first_setup - ready;

    // Effect after the release
    expected = write && served && setup >= fall ? WRITE_VALUE : 0;
    env.apb.read(REG_IRQ_EN, v, slverr);
    if (slverr || v != expected) begin
      report($sformatf("%s (%s, %s): IRQ_EN reads 0x%08x (PSLVERR %0d) after the release, expected 0x%08x",
                       what, place, answer, v, slverr, expected));
    end
    if (v != 0) env.apb.wr(REG_IRQ_EN, 0);
  endtask

  task sweep(bit write, int length);
    bit    beyond;
    int    first = points;
    string kind = "read";
    sweep_failed = 0;
    for (realtime x = -pclk_period; x <= reach + pclk_period / 2; x += STEP) begin
      point(write, length, -1, x, beyond);
    end
    for (int e = 0; ; e++) begin
      point(write, length, e, 0, beyond);
      if (beyond) break;
    end
    if (write) kind = "write";
    env.note($sformatf("%s, %0d-cycle resets: %0d points, %0d failed checks", kind, length,
                       points - first, sweep_failed));
  endtask

  // A write waits for the core's acknowledge as rst_n falls 2 ps ahead of
  // a pclk edge, for every pclk edge of the transfer, and the reset lasts
  // 10 cycles
  task waiting_write();
    bit beyond;
    for (int k = 1; k * pclk_period < reach; k++) point(1'b1, 10, -1, k * pclk_period - NEAR, beyond);
  endtask

  function void summary();
    $display("FIGURES %s: %0d core resets in APB transfers, %0d refused, %0d served before the reset, %0d served after",
             env.name, points, refused, served_before, served_after);
    $display("FIGURES %s: %0d first accesses set up in the first pclk cycle after the release, longest wait %.3f ns",
             env.name, first_cycle, first_wait_max);
    if (failed > 0) env.fail($sformatf("%0d failed checks in the core resets", failed));
  endfunction
endclass
/* verilator lint_on ZERODLY */

task automatic test_apb_core_reset();
  int lengths[4] = '{1, 3, 10, 40};
  int classes[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  apb_reset_sweep resets;

  env = new("apb_core_reset", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 4_000_000;
  env.start();
  resets = new(env.vif);
  resets.measure();

  // ==========================================================================
  // Core resets of 1, 3, 10 and 40 cycles over a write and a read
  // ==========================================================================
  // +apb_mix runs the waiting write alone
  if ($test$plusargs("apb_mix")) begin
    resets.waiting_write();
  end else begin
    foreach (lengths[n]) begin
      resets.sweep(1'b1, lengths[n]);
      resets.sweep(1'b0, lengths[n]);
    end
  end
  resets.summary();

  // ==========================================================================
  // A slot after the last reset
  // ==========================================================================
  env.sc.prb_count = 2;
  env.load_pilots(0, 24);
  env.run_next_slot(classes, 0, 1);
  env.drain();
  env.check_stream_counters();
  env.finish(1);
endtask
