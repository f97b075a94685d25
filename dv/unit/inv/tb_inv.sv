// ============================================================================
// tb_inv.sv  Inverter unit test against the bit-exact model
// ============================================================================
module tb_inv;

  parameter NKR_LAYERS = 16;

  // --------------------------------------------------------------------------
  // Model and bundle generation over DPI
  // --------------------------------------------------------------------------
  import "DPI-C" function void tb_inv_init(
    input int n,
    input int seed
  );
  import "DPI-C" function int tb_inv_make_bundle(
    input int  model,
    input int  k,
    input int  zf,
    input int  f,
    input real level,
    input real cond,
    input real snr_db,
    input int  flags,
    input int  floor_code,
    input int  zf_thr,
    input int  mmse_thr,
    input int  gen,
    input int  bundle
  );
  import "DPI-C" function void tb_inv_gram_beat(
    input int idx,
    output bit [255:0] beat
  );
  import "DPI-C" function void tb_inv_expect(input int expect_body);
  import "DPI-C" function int tb_inv_pending();
  import "DPI-C" function void tb_inv_flush();
  import "DPI-C" function string tb_inv_message();
  import "DPI-C" function int tb_inv_check_beat(
    input bit [255:0] beat,
    input int last
  );
  import "DPI-C" function real tb_inv_resid_max();
  import "DPI-C" function real tb_inv_herm_max();
  import "DPI-C" function int tb_inv_last_flags();
  import "DPI-C" function void tb_inv_step_entry(
    input  int seq,
    input  int k,
    input  int row,
    input  int col,
    output int re,
    output int im,
    output int e
  );

  localparam int M_RAYLEIGH = 0;
  localparam int M_KRON = 1;
  localparam int M_TWINS = 2;
  localparam int M_ZERO_ANT = 3;
  localparam int M_ZERO_GRAM = 4;
  localparam int M_MAX_MAG = 5;
  localparam int M_IMBALANCE = 6;
  localparam int M_NEAR_ZERO = 7;

  localparam int LAT_LIMIT = 300;
  localparam int PERIOD_LIMIT = 80;
  localparam int GRAM_BEATS = 1 + (NKR_LAYERS * (NKR_LAYERS + 1) + 4) / 5;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------
  logic         clk;
  logic         rst_n;
  bit           run;  // copy of rst_n for the testbench's own processes
  logic         gram_inv_valid;
  logic         inv_gram_ready;
  logic [255:0] gram_inv_data;
  logic         gram_inv_last;
  logic         inv_wgen_valid;
  logic         wgen_inv_ready;
  logic [255:0] inv_wgen_data;
  logic         inv_wgen_last;
  logic [ 15:0] cfg_noise_floor;
  logic [ 15:0] cfg_zf_thresh;
  logic [ 15:0] cfg_mmse_thresh;
  logic [ 31:0] inv_err;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  nkr_inv #(
      .NKR_LAYERS(NKR_LAYERS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .gram_inv_valid (gram_inv_valid),
      .inv_gram_ready (inv_gram_ready),
      .gram_inv_data  (gram_inv_data),
      .gram_inv_last  (gram_inv_last),
      .inv_wgen_valid (inv_wgen_valid),
      .wgen_inv_ready (wgen_inv_ready),
      .inv_wgen_data  (inv_wgen_data),
      .inv_wgen_last  (inv_wgen_last),
      .cfg_noise_floor(cfg_noise_floor),
      .cfg_zf_thresh  (cfg_zf_thresh),
      .cfg_mmse_thresh(cfg_mmse_thresh),
      .inv_err        (inv_err)
  );

  // --------------------------------------------------------------------------
  // Bookkeeping
  // --------------------------------------------------------------------------
  int     errors = 0;
  longint cycle;
  int     sent = 0;
  int     received;
  int     bundles_out;
  longint t_in_last          [$];
  longint t_tag_in           [$];
  int     lat_max;
  int     lat_count;
  bit     lat_enforce = 1'b0;
  int     ready_mode = 0;
  int     ill_pulses;
  int     near_pulses;
  int     ill_bundles;
  int     near_bundles;
  string  test_name = "inv";

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle <= cycle + 1;
  end

  task automatic set_reset(input bit released);
    rst_n = released;
    run   = released;
  endtask

  task automatic fail(input string why);
    errors++;
    if (errors <= 10) $display("ERROR %0t: %s", $time, why);
  endtask

  // Output ready: always, random, or in long stalls
  always @(posedge clk) begin
    case (ready_mode)
      0: wgen_inv_ready <= 1'b1;
      1: wgen_inv_ready <= ($urandom_range(0, 99) < 60);
      default: wgen_inv_ready <= ($urandom_range(0, 99) < 8);
    endcase
  end

  // Output monitor
  bit expect_tag;
  int lat;

  initial begin
    expect_tag = 1'b1;
    received = 0;
    bundles_out = 0;
    lat_max = 0;
    lat_count = 0;
    ill_pulses = 0;
    near_pulses = 0;
    ill_bundles = 0;
    near_bundles = 0;
    forever @(posedge clk) monitor();
  end

  task automatic monitor();
    if (!run) begin
      expect_tag <= 1'b1;
    end else if (inv_wgen_valid && wgen_inv_ready) begin
      if (tb_inv_check_beat(inv_wgen_data, int'(inv_wgen_last)) != 0) begin
        fail(tb_inv_message());
      end
      received++;
      if (expect_tag && inv_wgen_data[71+3]) ill_bundles++;
      if (expect_tag && inv_wgen_data[71+4]) near_bundles++;
      expect_tag <= inv_wgen_last;
      if (inv_wgen_last) begin
        if (t_in_last.size() > 0) begin
          lat = int'(cycle - t_in_last.pop_front());
          if (lat > lat_max) lat_max = lat;
          lat_count++;
          if (lat_enforce && lat > LAT_LIMIT) fail($sformatf("latency %0d cycles", lat));
        end
        bundles_out++;
      end
    end
    if (run && inv_err[9]) ill_pulses++;
    if (run && inv_err[10]) near_pulses++;
  endtask

  // Step-by-step comparison of the stream with the model, +trace only
  bit trace = 1'b0;
  int trace_errors;

  // Bundles seen by each stage since reset, by their first beats
  int trace_seq[0:NKR_LAYERS];

  genvar gk;
  generate
    for (gk = 0; gk <= NKR_LAYERS; gk = gk + 1) begin : g_trace
      initial begin
        trace_seq[gk] = 0;
        forever @(posedge clk) trace_stage(gk);
      end
    end
  endgenerate

  task automatic trace_stage(input int k);
    int re, im, e, col, seq;
    logic [62:0] lane;
    if (!run) begin
      trace_seq[k] = 0;
      return;
    end
    if (!(trace && dut.en && dut.sc_valid[k])) return;
    if (dut.sc_first[k]) trace_seq[k]++;
    seq = trace_seq[k] - 1;
    for (int l = 0; l < 3; l++) begin
      if (dut.sc_lane_valid[k][l]) begin
        lane = dut.sc_lanes[k][l*63+:63];
        col  = int'(dut.sc_row[k]) + 3 * int'(dut.sc_grp[k]) + l;
        tb_inv_step_entry(seq, k, int'(dut.sc_row[k]), col, re, im, e);
        if (e == (1 << 20)) return;
        if ((lane[23:0] != re[23:0]) || (lane[47:24] != im[23:0]) ||
            ((re != 0 || im != 0) && lane[57:48] != e[9:0])) begin
          trace_errors++;
          if (trace_errors < 20) begin
            $display("TRACE bundle %0d step %0d (%0d,%0d): rtl %h %h %h, model %h %h %h", seq, k,
                     dut.sc_row[k], col, lane[23:0], lane[47:24], lane[57:48], re[23:0],
                     im[23:0], e[9:0]);
          end
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  bit [255:0] beat_buf[$];

  // One Gram bundle; gap_pct is the chance of an idle cycle before a beat,
  // cut gives the beat that carries last (0: the real last beat). Inputs
  // change on the falling edge, where ready is stable for the next rising one.
  bit present_now = 1'b0;

  task automatic send(input int nbeats, input int gap_pct, input int cut, input int extra);
    bit [255:0] beat;
    int total = (cut > 0) ? cut : nbeats + extra;
    for (int i = 0; i < total; i++) begin
      if (i < nbeats) tb_inv_gram_beat(i, beat);
      else beat = '0;
      while ($urandom_range(
          0, 99
      ) < gap_pct) begin
        @(negedge clk);
        gram_inv_valid = 1'b0;
      end
      if (present_now) present_now = 1'b0;
      else @(negedge clk);
      gram_inv_valid = 1'b1;
      gram_inv_data  = beat;
      gram_inv_last  = (i == total - 1);
      while (!inv_gram_ready) @(negedge clk);
      @(posedge clk);
      if (i == 0) t_tag_in.push_back(cycle);
    end
    t_in_last.push_back(cycle);
    @(negedge clk);
    gram_inv_valid = 1'b0;
    gram_inv_last  = 1'b0;
    sent++;
  endtask

  // Builds, queues and sends one bundle
  task automatic bundle(input int model, input int k, input int zf, input int f, input real level,
                        input real cond, input real snr, input int flags, input int floor_code,
                        input int zf_thr, input int mmse_thr, input int gap_pct);
    int n;
    cfg_noise_floor = floor_code[15:0];
    cfg_zf_thresh = zf_thr[15:0];
    cfg_mmse_thresh = mmse_thr[15:0];
    n = tb_inv_make_bundle(model, k, zf, f, level, cond, snr, flags, floor_code, zf_thr, mmse_thr,
                           sent, sent);
    tb_inv_expect(1);
    send(n, gap_pct, 0, 0);
  endtask

  task automatic drain(input int limit);
    int waited = 0;
    while ((tb_inv_pending() != 0) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    if (tb_inv_pending() != 0) fail($sformatf("%0d bundles still expected", tb_inv_pending()));
  endtask

  task automatic random_bundle(input int gap_pct);
    int  model = $urandom_range(0, 9);
    int  k = $urandom_range(1, NKR_LAYERS);
    int  zf = $urandom_range(0, 1);
    int  f = $urandom_range(1, 6);
    real level = 2.0 ** $urandom_range(4, 15);
    real cond = 5.0 + $urandom_range(0, 40);
    real snr = -5.0 + $urandom_range(0, 45);
    int  floor_code = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 32'h1000) : 32'h0800;
    int  zf_thr = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 32'hFFFF) : 32'h0010;
    int  mmse_thr = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 32'h0800) : 32'h0200;
    int  flags = ($urandom_range(0, 15) == 0) ? (1 << $urandom_range(0, 1)) : 0;
    if (model > 7) model = M_RAYLEIGH;
    if ($urandom_range(0, 9) == 0) snr = 300.0;
    bundle(model, k, zf, f, level, cond, snr, flags, floor_code, zf_thr, mmse_thr, gap_pct);
  endtask

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  int seed = 1;
  longint t0;
  int period_max;
  int period;
  real period_avg;

  initial begin
    trace_errors = 0;
    set_reset(1'b0);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    tb_inv_init(NKR_LAYERS, seed);
    gram_inv_valid  = 1'b0;
    gram_inv_data   = '0;
    gram_inv_last   = 1'b0;
    cfg_noise_floor = 16'h0800;
    cfg_zf_thresh   = 16'h0010;
    cfg_mmse_thresh = 16'h0200;
    repeat (5) @(negedge clk);
    set_reset(1'b1);
    present_now = 1'b1;

    // Directed cases, the first Gram beat in the first cycle after reset
    bundle(M_RAYLEIGH, 16, 0, 4, 2000.0, 0.0, 20.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    drain(2000);
    lat_enforce = 1'b1;
    bundle(M_RAYLEIGH, 16, 1, 4, 2000.0, 0.0, 20.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_RAYLEIGH, 1, 0, 2, 20000.0, 0.0, 10.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_RAYLEIGH, 4, 1, 3, 5000.0, 0.0, 30.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_RAYLEIGH, 8, 0, 6, 300.0, 0.0, 0.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_KRON, 16, 0, 5, 1000.0, 30.0, 30.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_KRON, 16, 1, 5, 1000.0, 30.0, 30.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_KRON, 8, 0, 4, 4000.0, 40.0, 40.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_KRON, 8, 1, 4, 4000.0, 50.0, 40.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_TWINS, 4, 0, 4, 3000.0, 0.0, 30.0, 0, 32'h0800, 32'h0010, 32'h0400, 0);
    bundle(M_TWINS, 16, 1, 4, 3000.0, 0.0, 30.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_ZERO_ANT, 8, 0, 4, 3000.0, 0.0, 20.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_ZERO_GRAM, 16, 0, 4, 3000.0, 0.0, 20.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_ZERO_GRAM, 16, 1, 4, 3000.0, 0.0, 20.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_MAX_MAG, 16, 0, 2, 1.0, 0.0, 20.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_MAX_MAG, 16, 1, 2, 1.0, 0.0, 20.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_IMBALANCE, 16, 0, 4, 3000.0, 0.0, 30.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_NEAR_ZERO, 4, 1, 2, 3000.0, 0.0, 30.0, 0, 32'h0800, 32'h0001, 32'h0200, 0);
    bundle(M_RAYLEIGH, 16, 0, 4, 50.0, 0.0, 300.0, 0, 32'h0000, 32'h0010, 32'h0200, 0);
    bundle(M_RAYLEIGH, 16, 0, 6, 100.0, 0.0, 300.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_RAYLEIGH, 16, 0, 4, 2000.0, 0.0, 20.0, 1, 32'h0800, 32'h0010, 32'h0200, 0);
    bundle(M_RAYLEIGH, 16, 1, 4, 2000.0, 0.0, 20.0, 2, 32'h0800, 32'h0010, 32'h0200, 0);
    drain(4000);

    // A short and a long Gram stream give a tag beat with INVALID
    begin : b_bad
      int n;
      n = tb_inv_make_bundle(M_RAYLEIGH, 16, 0, 4, 2000.0, 0.0, 20.0, 0, 32'h0800, 32'h0010,
                             32'h0200, sent, sent);
      tb_inv_expect(0);
      send(n, 0, (n > 8) ? n - 7 : n - 2, 0);
      n = tb_inv_make_bundle(M_RAYLEIGH, 8, 1, 4, 2000.0, 0.0, 20.0, 0, 32'h0800, 32'h0010,
                             32'h0200, sent, sent);
      tb_inv_expect(0);
      send(n, 0, 0, 3);
    end
    bundle(M_RAYLEIGH, 16, 0, 4, 2000.0, 0.0, 20.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    drain(4000);

    // Random bundles with input gaps and output backpressure, where the
    // latency limit does not apply
    lat_enforce = 1'b0;
    ready_mode  = 1;
    for (int i = 0; i < 30; i++) random_bundle(20);
    drain(20000);
    ready_mode = 2;
    for (int i = 0; i < 8; i++) random_bundle(0);
    drain(40000);
    ready_mode  = 0;
    lat_enforce = 1'b1;

    // Back-to-back bundles: accept interval and latency
    t_tag_in.delete();
    for (int i = 0; i < 24; i++) random_bundle(0);
    drain(20000);
    period_max = 0;
    period_avg = 0.0;
    for (int i = 1; i < t_tag_in.size(); i++) begin
      period = int'(t_tag_in[i] - t_tag_in[i-1]);
      if (period > period_max) period_max = period;
      period_avg += period;
    end
    period_avg = period_avg / (t_tag_in.size() - 1);
    $display("INFO back-to-back: bundle accepted every %0.1f cycles on average, %0d at most",
             period_avg, period_max);
    if (period_max > PERIOD_LIMIT) fail($sformatf("accept interval %0d cycles", period_max));

    // One bundle offered every 80 cycles: none waits, latency within the limit
    lat_max = 0;
    for (int i = 0; i < 16; i++) begin
      t0 = cycle;
      random_bundle(0);
      if (cycle - t0 > longint'(PERIOD_LIMIT)) fail($sformatf("bundle took %0d cycles to enter", cycle - t0));
      while (cycle - t0 < longint'(PERIOD_LIMIT)) @(posedge clk);
    end
    drain(4000);
    $display("INFO one bundle every %0d cycles: worst latency %0d cycles from the last Gram beat",
             PERIOD_LIMIT, lat_max);

    repeat (20) @(posedge clk);
    if (ill_pulses != ill_bundles)
      fail($sformatf("%0d ZF_ILL pulses for %0d bundles", ill_pulses, ill_bundles));
    if (near_pulses != near_bundles)
      fail($sformatf("%0d MMSE_SING pulses for %0d bundles", near_pulses, near_bundles));

    // Reset in mid-bundle, then the first beat in the first cycle after it
    fork
      random_bundle(0);
      begin
        repeat (GRAM_BEATS / 2) @(negedge clk);
        set_reset(1'b0);
      end
    join_any
    disable fork;
    @(negedge clk);
    gram_inv_valid = 1'b0;
    gram_inv_last  = 1'b0;
    repeat (3) @(posedge clk);
    tb_inv_flush();
    t_in_last.delete();
    @(negedge clk);
    set_reset(1'b1);
    present_now = 1'b1;
    bundle(M_KRON, 16, 0, 4, 2000.0, 20.0, 20.0, 0, 32'h0800, 32'h0010, 32'h0200, 0);
    for (int i = 0; i < 4; i++) random_bundle(0);
    drain(4000);

    // Reset while the pipeline is full, then traffic again
    for (int i = 0; i < 3; i++) random_bundle(0);
    repeat (100) @(negedge clk);
    set_reset(1'b0);
    repeat (2) @(negedge clk);
    tb_inv_flush();
    t_in_last.delete();
    set_reset(1'b1);
    for (int i = 0; i < 4; i++) random_bundle(0);
    drain(4000);

    repeat (20) @(posedge clk);
    $display("INFO %0d bundles sent, %0d beats checked, worst latency %0d cycles", sent, received,
             lat_max);
    $display("INFO residual at most %0.3f of its bound, Hermitian deviation at most %0.3f",
             tb_inv_resid_max(), tb_inv_herm_max());
    $display("INFO ZF_ILL bundles %0d, NEAR_SING bundles %0d", ill_bundles, near_bundles);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (4_000_000) @(posedge clk);
    $display("FAIL %s: timeout", test_name);
    $finish;
  end

endmodule
