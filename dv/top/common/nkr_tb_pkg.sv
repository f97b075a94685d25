// ============================================================================
// nkr_tb_pkg.sv  Drivers, monitors, scoreboard and environment
// ============================================================================

package nkr_tb_pkg;

  // ==========================================================================
  // Model and generator over DPI
  // ==========================================================================
  import "DPI-C" function int nkr_dpi_model_new(
    input int antennas,
    input int layers,
    input int prbs
  );
  import "DPI-C" function void nkr_dpi_model_reset(input int h);
  import "DPI-C" function void nkr_dpi_model_verbose(
    input int h,
    input int level
  );
  import "DPI-C" function void nkr_dpi_model_apb_write(
    input int h,
    input int addr,
    input int data
  );
  import "DPI-C" function void nkr_dpi_model_ul_beat(
    input int h,
    input bit [511:0] data,
    input bit [95:0] user,
    input int last
  );
  import "DPI-C" function int nkr_dpi_model_ul_pending(input int h);
  import "DPI-C" function int nkr_dpi_model_ul_pop(
    input int h,
    output bit [511:0] data,
    output bit [323:0] user,
    output int last,
    output int flag_mask,
    output int zeroed,
    output int k
  );
  import "DPI-C" function void nkr_dpi_model_measure(
    input int h,
    input bit [511:0] data,
    input bit [323:0] user
  );
  import "DPI-C" function string nkr_dpi_model_diagnose(
    input int h,
    input bit [511:0] data,
    input bit [323:0] user
  );
  import "DPI-C" function void nkr_dpi_model_exclude(
    input int h,
    input int layer,
    input int excluded
  );
  import "DPI-C" function void nkr_dpi_model_no_slot(
    input int h,
    input int first_bundle
  );
  import "DPI-C" function void nkr_dpi_model_metrics_clear(input int h);
  import "DPI-C" function real nkr_dpi_model_figure(
    input int h,
    input string name
  );
  import "DPI-C" function longint nkr_dpi_model_reg(
    input int h,
    input int addr
  );
  import "DPI-C" function int nkr_dpi_model_power(
    input int h,
    input int sym19,
    output longint sum,
    output int count
  );
  import "DPI-C" function int nkr_dpi_f_rule(input real p_rms);
  import "DPI-C" function int nkr_dpi_gen_new(
    input int antennas,
    input int layers,
    input int seed
  );
  import "DPI-C" function int nkr_dpi_gen_set(
    input int g,
    input string key,
    input real value
  );
  import "DPI-C" function real nkr_dpi_gen_get(
    input int g,
    input string key
  );
  import "DPI-C" function void nkr_dpi_gen_new_slot(input int g);
  import "DPI-C" function int nkr_dpi_gen_pilot(
    input int g,
    input int sc
  );
  import "DPI-C" function int nkr_dpi_gen_re(
    input int g,
    input int tag,
    input int pilot,
    output bit [95:0] user
  );
  import "DPI-C" function void nkr_dpi_gen_beat(
    input int g,
    input int beat,
    output bit [511:0] data
  );

  // ==========================================================================
  // Register map and codes of the interface datasheet
  // ==========================================================================
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_BUILD = 16'h0004;
  localparam bit [15:0] REG_ROLE = 16'h0008;
  localparam bit [15:0] REG_CFG_LAYERS = 16'h0010;
  localparam bit [15:0] REG_CFG_PRB = 16'h0014;
  localparam bit [15:0] REG_CFG_BUNDLE = 16'h0018;
  localparam bit [15:0] REG_CFG_GAIN = 16'h001C;
  localparam bit [15:0] REG_CFG_FLOOR = 16'h0020;
  localparam bit [15:0] REG_CFG_ZF_TH = 16'h0024;
  localparam bit [15:0] REG_CFG_MM_TH = 16'h0028;
  localparam bit [15:0] REG_CFG_ID = 16'h002C;
  localparam bit [15:0] REG_CFG_BTO = 16'h0030;
  localparam bit [15:0] REG_CFG_CTO = 16'h0034;
  localparam bit [15:0] REG_CFG_MTO = 16'h0038;
  localparam bit [15:0] REG_COMMIT = 16'h003C;
  localparam bit [15:0] REG_STATUS = 16'h0040;
  localparam bit [15:0] REG_ERR = 16'h0044;
  localparam bit [15:0] REG_IRQ_EN = 16'h0048;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h004C;
  localparam bit [15:0] REG_PWR_SYM = 16'h0050;
  localparam bit [15:0] REG_PWR_LO = 16'h0054;
  localparam bit [15:0] REG_PWR_HI = 16'h0058;
  localparam bit [15:0] REG_PWR_COUNT = 16'h005C;
  localparam bit [15:0] REG_CNT_BASE = 16'h0080;
  localparam bit [15:0] REG_ACTIVE_OFS = 16'h0100;
  localparam bit [15:0] REG_SCHED_BASE = 16'h0400;
  localparam bit [15:0] REG_SAT_BASE = 16'h0800;
  localparam bit [15:0] REG_PILOT_BASE = 16'h4000;
  localparam bit [15:0] REG_CAL_BASE = 16'h8000;

  localparam int ROLE_ROOT = 0;
  localparam int ROLE_UL_EN = 8;

  localparam int ERR_FRAMING = 0;
  localparam int ERR_IN_SAT = 1;
  localparam int ERR_EST_SAT = 2;
  localparam int ERR_CFG_ILLEGAL = 3;
  localparam int ERR_NO_SLOT = 4;
  localparam int ERR_BUNDLE_TO = 5;
  localparam int ERR_ZF_ILL = 9;
  localparam int ERR_MMSE_SING = 10;
  localparam int ERR_WEIGHT_SAT = 11;
  localparam int ERR_GEN_MISM = 12;
  localparam int ERR_UL_OVF = 16;
  localparam int ERR_FIFO_OVF = 17;
  localparam int ERR_NO_WEIGHTS = 19;
  localparam int ERR_COMMIT = 20;
  localparam int ERR_CFG_LATE = 22;
  localparam int ERR_PILOT_UNSET = 23;
  localparam int ERR_STALE_EPOCH = 24;
  localparam bit [31:0] ERR_MASK = 32'h01FF_FFFF;

  localparam int CNT_UL_RE_IN = 0;
  localparam int CNT_UL_RE_OUT = 1;
  localparam int CNT_UL_RE_FLAG = 2;
  localparam int CNT_BUNDLE_OK = 3;
  localparam int CNT_BUNDLE_BAD = 4;
  localparam int CNT_UL_OVF = 8;
  localparam int CNT_FRAMING = 13;
  localparam int CNT_FIFO_OVF = 14;
  localparam int CNT_STALE_EPOCH = 16;
  localparam int CNT_COUNT = 17;

  localparam int FL_NO_WEIGHTS = 0;
  localparam int FL_INVALID = 1;
  localparam int FL_GEN_MISM = 2;
  localparam int FL_FRAMING = 3;
  localparam int FL_IN_SAT = 4;
  localparam int FL_ILL_COND = 5;
  localparam int FL_NEAR_SING = 6;
  localparam int FL_RANGE = 11;

  localparam int CLASS_NONE = 0;
  localparam int CLASS_DATA = 1;
  localparam int CLASS_PILOT = 2;
  localparam int CLASS_DL = 3;

  localparam int SYMBOL_PERIOD = 17536;
  localparam int RE_CYCLES = 4;
  localparam int WEIGHT_DEADLINE = 983;  // 2 us
  localparam int LATENCY_LIMIT = 737;  // 1.5 us
  localparam int OUT_BUFFER = 64;
  localparam real CLK_PERIOD = 2.0345;  // ns
  localparam int APB_BOUND_PCLK = 10;
  localparam int APB_BOUND_CLK = 24;

  function automatic real uf16_value(bit [15:0] code, int bias);
    int e = int'(code[15:11]);
    real m = real'(code[10:0]) / 2048.0;
    if (e == 0) return m * (2.0 ** (1 - bias));
    return (1.0 + m) * (2.0 ** (e - bias));
  endfunction

  function automatic bit [30:0] make_tag(int sc, int sfn, int slot, int sym);
    return {sc[11:0], sfn[9:0], slot[4:0], sym[3:0]};
  endfunction

  // ==========================================================================
  // Scenario: configuration registers and channel knobs of one run
  // ==========================================================================
  class nkr_scenario;
    int k = 4;
    int l = 4;
    int p = 2;
    int zf = 0;
    int prb_first = 0;
    int prb_count = 4;
    int f = 0;  // 0 takes F from the power rule
    int gain_ref = 0;
    int floor_code = 'h0400;
    int zf_th = 'h0010;
    int mm_th = 'h4000;
    int cfg_id = 0;
    int bto = 4096;
    int cto = 4096;
    int mto = 4096;

    int chan = 0;
    real cond_db = 0.0;
    real rho_rx = 0.5;
    real rho_tx = 0.3;
    real snr_db = 20.0;
    real rms_dbfs = -18.0;
    int modulation = 4;
    int twin_a = -1;
    int twin_b = -1;
    int sat_ant = -1;
    int sat_count = 0;
    real sat_db = 30.0;
    int data_sat = 0;
    int zero_ant = -1;
    int gain_mode = 0;
    int weak_layer = -1;
    real weak_db = 0.0;
    int same_bundles = 0;

    function void apply_gen(int g);
      void'(nkr_dpi_gen_set(g, "k", k));
      void'(nkr_dpi_gen_set(g, "l", l));
      void'(nkr_dpi_gen_set(g, "p", p));
      void'(nkr_dpi_gen_set(g, "prb_first", prb_first));
      void'(nkr_dpi_gen_set(g, "prb_count", prb_count));
      void'(nkr_dpi_gen_set(g, "chan", chan));
      void'(nkr_dpi_gen_set(g, "cond_db", cond_db));
      void'(nkr_dpi_gen_set(g, "rho_rx", rho_rx));
      void'(nkr_dpi_gen_set(g, "rho_tx", rho_tx));
      void'(nkr_dpi_gen_set(g, "snr_db", snr_db));
      void'(nkr_dpi_gen_set(g, "rms_dbfs", rms_dbfs));
      void'(nkr_dpi_gen_set(g, "mod", modulation));
      void'(nkr_dpi_gen_set(g, "twin_a", twin_a));
      void'(nkr_dpi_gen_set(g, "twin_b", twin_b));
      void'(nkr_dpi_gen_set(g, "sat_ant", sat_ant));
      void'(nkr_dpi_gen_set(g, "sat_count", sat_count));
      void'(nkr_dpi_gen_set(g, "sat_db", sat_db));
      void'(nkr_dpi_gen_set(g, "data_sat", data_sat));
      void'(nkr_dpi_gen_set(g, "zero_ant", zero_ant));
      void'(nkr_dpi_gen_set(g, "gain_mode", gain_mode));
      void'(nkr_dpi_gen_set(g, "gain_ref", gain_ref));
      void'(nkr_dpi_gen_set(g, "weak_layer", weak_layer));
      void'(nkr_dpi_gen_set(g, "weak_db", weak_db));
      void'(nkr_dpi_gen_set(g, "same_bundles", same_bundles));
    endfunction

    function string describe();
      return $sformatf(
          "K %0d L %0d P %0d %s PRB %0d+%0d chan %0d cond %0.0f dB SNR %0.0f dB %0.0f dBFS",
          k,
          l,
          p,
          zf != 0 ? "ZF" : "MMSE",
          prb_first,
          prb_count,
          chan,
          cond_db,
          snr_db,
          rms_dbfs
      );
    endfunction
  endclass

  // ==========================================================================
  // APB driver
  // ==========================================================================
  class nkr_apb_driver;
    virtual nkr_chip_if vif;
    int model;
    int timeout_cycles = 2000;
    int errors = 0;
    int transfers = 0;
    int slow = 0;
    realtime longest = 0;

    // Bus times of the last transfer: its setup edge and its PREADY edge
    realtime last_setup = 0;
    realtime last_end = 0;

    // Core resets placed off the clock edges. The reset task counts the
    // falls and sets core_settling, which the caller clears once the core
    // has left reset, so that a transfer that meets such a reset between two
    // pclk edges, or its release, is not held to the transfer time bound.
    int core_resets = 0;
    bit core_settling = 0;

    // The next transfer drives its setup phase at once, not at the next
    // falling pclk edge
    bit drive_now = 0;

    function new(virtual nkr_chip_if chip, int model_handle);
      vif   = chip;
      model = model_handle;
    endfunction

    task idle();
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = 16'($urandom);
      vif.pwdata  = $urandom;
    endtask

    // One APB3 transfer; ok is 0 when the transfer timed out. A transfer
    // with the core out of reset must end within 10 pclk and 24 clk cycles
    // of its setup phase.
    task transfer(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                  output bit [31:0] rdata, output bit slverr, output bit ok);
      int waited = 0;
      realtime setup_time;
      realtime edge_time;
      realtime pclk_period = 0;
      bit core_in_reset = 0;
      int resets_at_start = core_resets;
      if (drive_now) drive_now = 1'b0;
      else @(negedge vif.pclk);
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = write ? wdata : $urandom;
      @(posedge vif.pclk);
      setup_time = $realtime;
      edge_time = setup_time;
      last_setup = setup_time;
      if (vif.rst_n !== 1'b1 || core_settling) core_in_reset = 1'b1;
      @(negedge vif.pclk);
      vif.penable = 1'b1;
      ok = 1'b1;
      forever begin
        @(posedge vif.pclk);
        pclk_period = $realtime - edge_time;
        edge_time = $realtime;
        if (vif.rst_n !== 1'b1 || core_settling) core_in_reset = 1'b1;
        if (vif.pready === 1'b1) break;
        waited++;
        if (waited > timeout_cycles) begin
          ok = 1'b0;
          break;
        end
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      last_end = edge_time;
      if (core_resets != resets_at_start) core_in_reset = 1'b1;
      transfers++;
      if (ok && !core_in_reset) begin
        realtime took = $realtime - setup_time;
        realtime bound = APB_BOUND_PCLK * pclk_period + APB_BOUND_CLK * CLK_PERIOD;
        if (took > longest) longest = took;
        if (took > bound + 0.01) begin
          slow++;
          if (slow <= 5) begin
            $display("FAIL apb: transfer to 0x%04x took %.1f ns, bound %.1f ns", addr, took,
                     bound);
          end
        end
      end
      @(negedge vif.pclk);
      idle();
    endtask

    // A write that completes without PSLVERR is mirrored into the model
    task write(input bit [15:0] addr, input bit [31:0] data, output bit slverr);
      bit [31:0] rdata;
      bit ok;
      transfer(1'b1, addr, data, rdata, slverr, ok);
      if (!ok) begin
        errors++;
        slverr = 1'b1;
        $display("FAIL apb: write 0x%04x timed out", addr);
      end else if (!slverr) begin
        nkr_dpi_model_apb_write(model, int'(addr), int'(data));
      end
    endtask

    task read(input bit [15:0] addr, output bit [31:0] data, output bit slverr);
      bit ok;
      transfer(1'b0, addr, 32'd0, data, slverr, ok);
      if (!ok) begin
        errors++;
        slverr = 1'b1;
        $display("FAIL apb: read 0x%04x timed out", addr);
      end
    endtask

    // Write that must succeed
    task wr(input bit [15:0] addr, input bit [31:0] data);
      bit slverr;
      write(addr, data, slverr);
      if (slverr) begin
        errors++;
        $display("FAIL apb: write 0x%04x = 0x%08x got PSLVERR", addr, data);
      end
    endtask

    task rd(input bit [15:0] addr, output bit [31:0] data);
      bit slverr;
      read(addr, data, slverr);
      if (slverr) begin
        errors++;
        $display("FAIL apb: read 0x%04x got PSLVERR", addr);
      end
    endtask
  endclass

  // ==========================================================================
  // Uplink input driver
  // ==========================================================================
  typedef enum int {
    RE_NORMAL,
    RE_SHORT,
    RE_LONG
  } re_shape_e;

  class nkr_ul_driver;
    virtual nkr_chip_if vif;
    int gen;
    int beats;
    longint stall_cycles = 0;
    longint beats_sent = 0;
    longint last_accept = 0;  // cycle of the last beat taken
    bit aborted = 0;
    bit reset_window = 0;  // tready may be low until the core leaves reset
    bit holding = 0;  // a beat is offered and not yet taken
    longint drive_cycle = -1;  // cycle in which the last beat was put on the bus
    longint next_free = 0;  // first cycle the next RE may start in

    function new(virtual nkr_chip_if chip, int gen_handle, int beat_count);
      vif   = chip;
      gen   = gen_handle;
      beats = beat_count;
    endfunction

    // Idle beats carry random data so nothing depends on them
    task idle();
      vif.ul_in_tvalid = 1'b0;
      vif.ul_in_tlast  = 1'($urandom);
      for (int w = 0; w < 16; w++) vif.ul_in_tdata[32*w+:32] = $urandom;
      for (int w = 0; w < 3; w++) vif.ul_in_tuser[32*w+:32] = $urandom;
    endtask

    // One beat, held until accepted; counts the cycles the input stalled.
    // A core reset abandons the beat and the rest of its RE.
    task beat(input bit [511:0] data, input bit [95:0] user, input bit last,
              input longint earliest = 0);
      if (aborted) return;
      @(negedge vif.clk);
      while (vif.cycle < earliest) @(negedge vif.clk);
      drive_cycle = vif.cycle;
      holding = 1'b1;
      vif.ul_in_tvalid = 1'b1;
      vif.ul_in_tdata  = data;
      vif.ul_in_tuser  = user;
      vif.ul_in_tlast  = last;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1 && !reset_window) begin
          aborted = 1'b1;
          break;
        end
        if (vif.ul_in_tready === 1'b1) break;
        if (vif.rst_n === 1'b1 && !reset_window) stall_cycles++;
      end
      holding = 1'b0;
      if (aborted) begin
        @(negedge vif.clk);
        idle();
        return;
      end
      beats_sent++;
      last_accept = vif.cycle;
    endtask

    // Drops tvalid at every falling edge that puts no new beat on the bus,
    // so back-to-back REs keep it high and any gap idles the bus
    task idler();
      forever begin
        @(negedge vif.clk);
        #0.01;
        if (!holding && drive_cycle != vif.cycle) idle();
      end
    endtask

    // One RE of the generator, starting at least RE_CYCLES cycles after the
    // previous one, so at 64 antennas the next RE's first beat follows the
    // last beat at once. A short RE ends early, a long one repeats its last
    // beat.
    task send_re(input bit [30:0] tag, input bit pilot, input re_shape_e shape = RE_NORMAL);
      bit [95:0] user;
      bit [511:0] data;
      int n;
      int count;
      longint start;
      n = nkr_dpi_gen_re(gen, int'(tag), int'(pilot), user);
      count = n;
      if (shape == RE_SHORT) count = (n > 1) ? n - 1 : 1;
      if (shape == RE_LONG) count = n + 1;
      if (shape == RE_SHORT && n == 1) begin
        // A one-beat RE cannot be shorter; a missing TLAST merges it with
        // the next beat instead, so it is sent long.
        count = 2;
      end
      start = -1;
      for (int b = 0; b < count && !aborted; b++) begin
        nkr_dpi_gen_beat(gen, (b < n) ? b : n - 1, data);
        beat(data, user, b == count - 1, (b == 0) ? next_free : 0);
        if (b == 0) start = drive_cycle;
      end
      next_free = start + longint'(RE_CYCLES);
    endtask
  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  class nkr_scoreboard;
    int model;
    string name;
    int errors = 0;
    int max_reports = 20;
    longint checked = 0;
    longint dropped = 0;
    longint latency_max = 0;
    longint latency_sum = 0;
    bit allow_drops = 0;
    longint in_cycle[$];
    longint last_output_cycle = 0;
    int drop_runs = 0;
    longint kept_mark = 0;
    longint kept_before_first_drop = -1;
    bit [15:0] flags_seen = '0;  // OR of output flags since the last clear
    real noise_sum = 0.0;  // reported noise of detected REs since the last clear
    longint noise_count = 0;
    bit accept_invalid = 0;  // take a zero RE with INVALID in place of the model's RE
    bit [30:0] invalid_tags[$];  // tags of the REs taken that way
    bit accept_gen_mism = 0;  // the same with GEN_MISM
    bit [30:0] gen_mism_tags[$];

    function new(int model_handle, string test_name);
      model = model_handle;
      name  = test_name;
      if (!$value$plusargs("max_reports=%d", max_reports)) max_reports = 20;
    endfunction

    function void report(string msg);
      errors++;
      if (errors <= max_reports) $display("FAIL %s: %s", name, msg);
    endfunction

    // Expected outputs the model holds that the design has not produced
    function int pending();
      return nkr_dpi_model_ul_pending(model);
    endfunction

    // Called by the input monitor when a data RE has been queued
    function void input_re(longint cycle);
      in_cycle.push_back(cycle);
    endfunction

    // Core reset: what is in flight is lost, nothing of it may come out
    function void flush();
      bit [511:0] d;
      bit [323:0] u;
      int last, mask, zeroed, k;
      while (nkr_dpi_model_ul_pop(
          model, d, u, last, mask, zeroed, k
      ) != 0) begin
      end
      in_cycle.delete();
    endfunction

    function string decode(bit [511:0] d, bit [323:0] u, int last);
      return $sformatf(
          "tag %08x (sc %0d sfn %0d slot %0d sym %0d) E %0d flags %04x noise %04x sinr0 %04x last %0d L0 %08x L1 %08x",
          u[30:0],
          u[30:19],
          u[18:9],
          u[8:4],
          u[3:0],
          u[35:32],
          u[51:36],
          u[67:52],
          u[83:68],
          last,
          d[31:0],
          d[63:32]
      );
    endfunction

    function bit same(bit [511:0] d, bit [323:0] u, bit last, bit [511:0] ed, bit [323:0] eu,
                      int elast, int mask);
      bit [15:0] fmask = 16'(mask);
      if (d !== ed) return 0;
      if (u[35:0] !== eu[35:0]) return 0;
      if ((u[51:36] & fmask) !== (eu[51:36] & fmask)) return 0;
      if (u[323:52] !== eu[323:52]) return 0;
      if (last !== 1'(elast)) return 0;
      return 1;
    endfunction

    // The RE the model expects, zeroed with INVALID as a bundle that timed
    // out gives it, or with the flag given
    function bit invalid_form(bit [511:0] d, bit [323:0] u, bit last, bit [323:0] eu, int elast,
                              int zero_flag = FL_INVALID);
      bit [15:0] bundle_flags = 16'h0360;  // ILL_COND, NEAR_SING, EST_SAT, WEIGHT_SAT
      bit [15:0] out_sat = 16'h0400;
      bit [15:0] expected = (eu[51:36] & ~bundle_flags & ~out_sat) | 16'(1 << zero_flag);
      if (d !== '0 || last !== 1'(elast)) return 0;
      if (u[35:0] !== {5'd0, eu[30:0]}) return 0;
      if ((u[51:36] & ~bundle_flags) !== expected) return 0;
      return u[323:52] === '0;
    endfunction

    function void output_re(bit [511:0] d, bit [323:0] u, bit last, longint cycle);
      bit [511:0] ed;
      bit [323:0] eu;
      int elast, mask, zeroed, k;
      int skipped = 0;
      bit matched = 0;
      longint entered;
      last_output_cycle = cycle;
      if (nkr_dpi_model_ul_pop(model, ed, eu, elast, mask, zeroed, k) == 0) begin
        report($sformatf("output with no expected RE: %s", decode(d, u, 32'(last))));
        return;
      end
      entered = in_cycle.size() > 0 ? in_cycle.pop_front() : cycle;

      // With drops allowed, skip expected REs until the tags meet
      if (allow_drops) begin
        while (u[30:0] != eu[30:0] && nkr_dpi_model_ul_pending(
            model
        ) > 0 && skipped < 100000) begin
          void'(nkr_dpi_model_ul_pop(model, ed, eu, elast, mask, zeroed, k));
          entered = in_cycle.size() > 0 ? in_cycle.pop_front() : cycle;
          skipped++;
        end
        if (skipped > 0) begin
          if (drop_runs == 0) kept_before_first_drop = checked - kept_mark;
          drop_runs++;
          dropped += longint'(skipped);
        end
      end

      flags_seen |= u[51:36];
      matched = same(d, u, last, ed, eu, elast, mask);
      checked++;
      if (!matched && accept_invalid && zeroed == 0 && invalid_form(d, u, last, eu, elast)) begin
        invalid_tags.push_back(u[30:0]);
        if (cycle - entered > latency_max) latency_max = cycle - entered;
        latency_sum += cycle - entered;
        return;
      end
      if (!matched && accept_gen_mism && zeroed == 0 &&
          invalid_form(d, u, last, eu, elast, FL_GEN_MISM)) begin
        gen_mism_tags.push_back(u[30:0]);
        if (cycle - entered > latency_max) latency_max = cycle - entered;
        latency_sum += cycle - entered;
        return;
      end
      if (!matched) begin
        string why = nkr_dpi_model_diagnose(model, d, u);
        report($sformatf(
               "RE %0d mismatch\n  got      %s\n  expected %s%s%s",
               checked - 1,
               decode(
                   d, u, 32'(last)
               ),
               decode(
                   ed, eu, elast
               ),
               why.len() > 0 ? "\n  " : "",
               why
               ));
        for (int l = 0; l < 16; l++) begin
          if (d[32*l+:32] !== ed[32*l+:32] && errors <= max_reports) begin
            $display("    layer %0d got %08x expected %08x", l, d[32*l+:32], ed[32*l+:32]);
          end
        end
      end
      nkr_dpi_model_measure(model, d, u);
      if (zeroed == 0) begin
        noise_sum += uf16_value(u[67:52], 0);
        noise_count++;
      end
      if (cycle - entered > latency_max) latency_max = cycle - entered;
      latency_sum += cycle - entered;
    endfunction
  endclass

  // ==========================================================================
  // Monitors
  // ==========================================================================
  class nkr_ul_in_monitor;
    virtual nkr_chip_if vif;
    int model;
    nkr_scoreboard sb;
    longint res_in = 0;

    // Beats held back from the model while a test settles the order of an
    // APB write and a beat that met in the design
    bit hold = 0;
    bit [511:0] held_data[$];
    bit [95:0] held_user[$];
    bit held_last[$];
    longint held_cycle[$];

    function new(virtual nkr_chip_if chip, int model_handle, nkr_scoreboard scoreboard);
      vif   = chip;
      model = model_handle;
      sb    = scoreboard;
    endfunction

    function void feed(bit [511:0] data, bit [95:0] user, bit last, longint cycle);
      int queued = nkr_dpi_model_ul_pending(model);
      nkr_dpi_model_ul_beat(model, data, user, int'(last));
      if (nkr_dpi_model_ul_pending(model) > queued) sb.input_re(cycle);
    endfunction

    // Feeds the held beats in order and stops holding
    function void release_held();
      hold = 0;
      foreach (held_data[i]) feed(held_data[i], held_user[i], held_last[i], held_cycle[i]);
      held_data.delete();
      held_user.delete();
      held_last.delete();
      held_cycle.delete();
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n === 1'b1 && vif.ul_in_tvalid === 1'b1 && vif.ul_in_tready === 1'b1) begin
          if (vif.ul_in_tlast === 1'b1) res_in++;
          if (hold) begin
            held_data.push_back(vif.ul_in_tdata);
            held_user.push_back(vif.ul_in_tuser);
            held_last.push_back(vif.ul_in_tlast);
            held_cycle.push_back(vif.cycle);
          end else begin
            feed(vif.ul_in_tdata, vif.ul_in_tuser, vif.ul_in_tlast, vif.cycle);
          end
        end
      end
    endtask
  endclass

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_HOLD
  } ready_mode_e;

  class nkr_ul_out_monitor;
    virtual nkr_chip_if vif;
    nkr_scoreboard sb;
    ready_mode_e mode = READY_ALWAYS;
    int ready_percent = 70;
    bit hold_low = 0;
    longint valid_in_reset = 0;
    longint unstable = 0;

    function new(virtual nkr_chip_if chip, nkr_scoreboard scoreboard);
      vif = chip;
      sb  = scoreboard;
    endfunction

    task drive_ready();
      forever begin
        @(negedge vif.clk);
        case (mode)
          READY_RANDOM: vif.ul_out_tready = ($urandom_range(99) < ready_percent);
          READY_HOLD:   vif.ul_out_tready = !hold_low;
          default:      vif.ul_out_tready = 1'b1;
        endcase
      end
    endtask

    // An output offered and not taken must stay offered and unchanged
    task run();
      bit         held = 0;
      bit [511:0] held_data;
      bit [323:0] held_user;
      bit         held_last;
      fork
        drive_ready();
      join_none
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          if (vif.ul_out_tvalid === 1'b1) begin
            if (valid_in_reset == 0) begin
              $display("FAIL %s: ul_out_tvalid high at cycle %0d with rst_n low", sb.name,
                       vif.cycle);
            end
            valid_in_reset++;
          end
          held = 0;
          continue;
        end
        if (held && (vif.ul_out_tvalid !== 1'b1 || vif.ul_out_tdata !== held_data ||
                     vif.ul_out_tuser !== held_user || vif.ul_out_tlast !== held_last)) begin
          unstable++;
          if (unstable <= 5) $display("FAIL %s: ul_out changed while stalled", sb.name);
        end
        if (vif.ul_out_tvalid === 1'b1 && vif.ul_out_tready === 1'b1) begin
          sb.output_re(vif.ul_out_tdata, vif.ul_out_tuser, vif.ul_out_tlast, vif.cycle);
          held = 0;
        end else if (vif.ul_out_tvalid === 1'b1) begin
          held = 1;
          held_data = vif.ul_out_tdata;
          held_user = vif.ul_out_tuser;
          held_last = vif.ul_out_tlast;
        end else begin
          held = 0;
        end
      end
    endtask
  endclass

  // ==========================================================================
  // Environment of one chip
  // ==========================================================================
  class nkr_env;
    string name;
    virtual nkr_chip_if vif;
    int antennas;
    int layers;
    int prbs;
    int beats;
    int seed = 1;
    int model;
    int gen;
    nkr_apb_driver apb;
    nkr_ul_driver drv;
    nkr_scoreboard sb;
    nkr_ul_in_monitor imon;
    nkr_ul_out_monitor omon;
    nkr_scenario sc;
    int f_used = 4;
    int sched_copy[20];
    int failures = 0;
    longint max_cycles = 5_000_000;
    int symbol_period = SYMBOL_PERIOD;
    int pos_sfn = 0;  // next slot to run
    int pos_slot = 0;
    bit watch_weights = 0;  // time every bundle of every pilot symbol
    longint weight_ready_max = -1;
    longint weight_polled_max = -1;
    longint weight_poll_max = 0;
    longint weight_bundles = 0;
    real worst_err_db = -999.0;
    real worst_sinr_err = 0.0;
    int expect_err_clear_mask = 0;

    function new(string test_name, virtual nkr_chip_if chip, int n_antennas, int n_layers,
                 int n_prbs);
      name = test_name;
      vif = chip;
      antennas = n_antennas;
      layers = n_layers;
      prbs = n_prbs;
      beats = n_antennas / 16;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      void'($urandom(seed));
      model = nkr_dpi_model_new(antennas, layers, prbs);
      gen   = nkr_dpi_gen_new(antennas, layers, seed);
      begin
        int level = 0;
        if ($value$plusargs("verbose=%d", level)) nkr_dpi_model_verbose(model, level);
      end
      apb  = new(chip, model);
      drv  = new(chip, gen, beats);
      sb   = new(model, test_name);
      imon = new(chip, model, sb);
      omon = new(chip, sb);
      sc   = new();
      for (int s = 0; s < 20; s++) sched_copy[s] = 0;
    endfunction

    function void fail(string msg);
      failures++;
      $display("FAIL %s: %s", name, msg);
    endfunction

    function void note(string msg);
      $display("[%0d] %s", vif.cycle, msg);
    endfunction

    // ------------------------------------------------------------------------
    // Start and resets
    // ------------------------------------------------------------------------
    task watchdog();
      while (vif.cycle < max_cycles) @(posedge vif.clk);
      fail($sformatf("watchdog expired after %0d cycles", max_cycles));
      $finish;
    endtask

    // Power-up: a few clock edges with both resets high, then both resets
    // asserted together and released after random lengths
    task start();
      drv.idle();
      apb.idle();
      vif.ul_out_tready = 1'b1;
      vif.dl_in_tvalid  = 1'b0;
      vif.dl_in_tdata   = '0;
      vif.dl_in_tuser   = '0;
      vif.dl_in_tlast   = 1'b0;
      vif.dl_out_tready = 1'b1;
      fork
        repeat (4) @(posedge vif.clk);
        repeat (4) @(posedge vif.pclk);
      join
      @(negedge vif.clk);
      vif.rst_n   = 1'b0;
      vif.presetn = 1'b0;
      fork
        watchdog();
        imon.run();
        omon.run();
        drv.idler();
      join_none
      repeat ($urandom_range(8, 3)) @(posedge vif.pclk);
      repeat ($urandom_range(12, 4)) @(posedge vif.clk);
      @(negedge vif.clk);
      vif.rst_n = 1'b1;
      @(negedge vif.pclk);
      vif.presetn = 1'b1;
      wait_core_ready();
    endtask

    task wait_core_ready();
      int waited = 0;
      while (vif.ul_in_tready !== 1'b1) begin
        @(posedge vif.clk);
        waited++;
        if (waited == 1000) fail("ul_in_tready not high 1000 cycles after the core reset");
      end
      drv.reset_window = 1'b0;
    endtask

    // Core reset in mid-traffic: everything in flight is lost. The caller
    // clears drv.aborted once it starts new traffic.
    task core_reset(int cycles);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      nkr_dpi_model_reset(model);
      sb.flush();
      for (int s = 0; s < 20; s++) sched_copy[s] = 0;
      repeat (cycles) @(negedge vif.clk);
      drv.reset_window = 1'b1;
      vif.rst_n = 1'b1;
    endtask

    // Core reset whose edges are placed at any time, off the clock edges:
    // rst_n falls after delay and rises length later
    /* verilator lint_off ZERODLY */
    task core_reset_at(realtime delay, realtime length);
      #(delay);
      vif.rst_n = 1'b0;
      apb.core_resets++;
      apb.core_settling = 1'b1;
      nkr_dpi_model_reset(model);
      sb.flush();
      for (int s = 0; s < 20; s++) sched_copy[s] = 0;
      #(length);
      drv.reset_window = 1'b1;
      vif.rst_n = 1'b1;
    endtask
    /* verilator lint_on ZERODLY */

    task apb_reset(int cycles);
      @(negedge vif.pclk);
      vif.presetn = 1'b0;
      repeat (cycles) @(negedge vif.pclk);
      vif.presetn = 1'b1;
    endtask

    // ------------------------------------------------------------------------
    // Configuration
    // ------------------------------------------------------------------------
    function int bundle_reg(int f);
      return (sc.p & 7) | ((sc.l & 7) << 8) | ((sc.zf & 1) << 16) | ((f & 7) << 24);
    endfunction

    // Draws the slot's channels, writes the shadow set and arms the commit
    // for the given frame and slot
    task configure(int at_sfn, int at_slot, bit new_channels = 1);
      sc.apply_gen(gen);
      if (new_channels) nkr_dpi_gen_new_slot(gen);
      f_used = sc.f != 0 ? sc.f : nkr_dpi_f_rule(nkr_dpi_gen_get(gen, "pilot_power"));
      for (int l = 0; l < 16; l++) nkr_dpi_model_exclude(model, l, 0);
      if (sc.twin_a >= 0) nkr_dpi_model_exclude(model, sc.twin_a, 1);
      if (sc.twin_b >= 0) nkr_dpi_model_exclude(model, sc.twin_b, 1);
      apb.wr(REG_ROLE, (1 << ROLE_ROOT) | (1 << ROLE_UL_EN));
      apb.wr(REG_CFG_LAYERS, sc.k);
      apb.wr(REG_CFG_PRB, sc.prb_first | (sc.prb_count << 16));
      apb.wr(REG_CFG_BUNDLE, bundle_reg(f_used));
      apb.wr(REG_CFG_GAIN, sc.gain_ref);
      apb.wr(REG_CFG_FLOOR, sc.floor_code);
      apb.wr(REG_CFG_ZF_TH, sc.zf_th);
      apb.wr(REG_CFG_MM_TH, sc.mm_th);
      apb.wr(REG_CFG_ID, sc.cfg_id);
      apb.wr(REG_CFG_BTO, sc.bto);
      apb.wr(REG_CFG_CTO, sc.cto);
      apb.wr(REG_CFG_MTO, sc.mto);
      apb.wr(REG_COMMIT, 32'h8000_0000 | (at_slot << 10) | at_sfn);
      note($sformatf("sfn %0d slot %0d: %s, F %0d", at_sfn, at_slot, sc.describe(), f_used));
    endtask

    task load_pilots(int sc_lo, int sc_hi);
      for (int s = sc_lo; s < sc_hi; s++)
        apb.wr(REG_PILOT_BASE + 16'(4 * s), nkr_dpi_gen_pilot(gen, s));
    endtask

    task set_schedule(int at_slot, int classes[14]);
      int v = 0;
      for (int y = 0; y < 14; y++) v |= (classes[y] & 3) << (2 * y);
      apb.wr(REG_SCHED_BASE + 16'(4 * at_slot), v);
      sched_copy[at_slot] = v;
    endtask

    function int class_of(int at_slot, int sym);
      return (sched_copy[at_slot] >> (2 * sym)) & 3;
    endfunction

    // ------------------------------------------------------------------------
    // Traffic
    // ------------------------------------------------------------------------
    // One symbol burst over the given subcarriers, then the idle gap to the
    // end of the symbol period
    task run_symbol(int at_sfn, int at_slot, int sym, int sc_lo, int sc_hi, int period = -1);
      longint t0 = vif.cycle;
      bit pilot = class_of(at_slot, sym) == CLASS_PILOT;
      int len = period < 0 ? symbol_period : period;
      if (pilot && watch_weights) begin
        timed_pilot(at_sfn, at_slot, sym, sc_lo, sc_hi, len);
      end else begin
        for (int s = sc_lo; s < sc_hi; s++) drv.send_re(make_tag(s, at_sfn, at_slot, sym), pilot);
      end
      while (vif.cycle - t0 < longint'(len)) @(negedge vif.clk);
    endtask

    function int bundle_count();
      int n = sc.prb_count / sc.p;
      return n < 1 ? 1 : n;
    endfunction

    function int bundle_of(int subcarrier);
      int b = (subcarrier / 12 - sc.prb_first) / sc.p;
      return b < bundle_count() ? b : bundle_count() - 1;
    endfunction

    // Weight-ready time of every bundle of a pilot symbol, from the cycle
    // the last beat of the bundle's last pilot RE is taken to the weight
    // store's write that makes it valid, as the bound monitor saw them. The
    // first APB read of BUNDLE_OK that counts the bundle gives the polled
    // figure beside it, an upper bound high by at most the poll interval.
    // Bundles become valid in bundle order, so the count names them.
    task timed_pilot(int at_sfn, int at_slot, int sym, int sc_lo, int sc_hi, int len);
      longint t0 = vif.cycle;
      int bundles = bundle_count();
      longint pilot_end[] = new[bundles];
      longint next_re[] = new[bundles];
      longint seen_at[] = new[bundles];
      longint poll_max = 0;
      int poll_limit = len - 200;
      for (int b = 0; b < bundles; b++) begin
        pilot_end[b] = -1;
        seen_at[b] = -1;
      end
      fork
        for (int s = sc_lo; s < sc_hi; s++) begin
          drv.send_re(make_tag(s, at_sfn, at_slot, sym), 1'b1);
          pilot_end[bundle_of(s)] = drv.last_accept;
        end
        begin
          bit [31:0] v;
          longint base;
          int counted = 0;
          longint read_start = vif.cycle;
          longint previous_start = read_start;
          apb.rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), v);
          base = longint'(v);
          while (counted < bundles && vif.cycle - t0 < longint'(poll_limit)) begin
            read_start = vif.cycle;
            apb.rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), v);
            while (longint'(counted) < longint'(v) - base && counted < bundles) begin
              seen_at[counted] = vif.cycle;
              counted++;
              if (vif.cycle - previous_start > poll_max) poll_max = vif.cycle - previous_start;
            end
            previous_start = read_start;
          end
        end
      join
      for (int b = 0; b < bundles; b++) begin
        int offset = ((sc.prb_first + b * sc.p) * 12 - sc_lo) * RE_CYCLES;
        longint ready;
        next_re[b] = t0 + longint'(len) + longint'(offset);
        if (seen_at[b] < 0) begin
          fail($sformatf("sfn %0d slot %0d symbol %0d: bundle %0d not counted valid", at_sfn,
                         at_slot, sym, b));
          continue;
        end
        if (vif.ready_at[b] < t0 || vif.ready_from[b] != pilot_end[b]) begin
          fail($sformatf("sfn %0d slot %0d symbol %0d: bundle %0d has no exact weight-ready time (monitor %0d to %0d, last pilot beat %0d)",
                         at_sfn, at_slot, sym, b, vif.ready_from[b], vif.ready_at[b],
                         pilot_end[b]));
          continue;
        end
        ready = vif.ready_at[b] - pilot_end[b];
        weight_bundles++;
        if (ready > weight_ready_max) weight_ready_max = ready;
        if (seen_at[b] - pilot_end[b] > weight_polled_max)
          weight_polled_max = seen_at[b] - pilot_end[b];
        if ($test$plusargs("verbose")) begin
          note($sformatf("bundle %0d weight ready %0d, polled %0d", b, ready,
                         seen_at[b] - pilot_end[b]));
        end
        if (sc.p >= 2 && ready > longint'(WEIGHT_DEADLINE)) begin
          fail($sformatf("bundle %0d weights ready %0d cycles after its last pilot RE, above 2 us",
                         b, ready));
        end
        if (vif.ready_at[b] >= next_re[b]) begin
          fail($sformatf("bundle %0d weights ready after the next symbol's first RE of it", b));
        end
      end
      if (poll_max > weight_poll_max) weight_poll_max = poll_max;
    endtask

    // Symbols of a slot over the active range of the scenario
    task run_slot(int at_sfn, int at_slot, int first_sym = 0, int last_sym = 13);
      int lo = sc.prb_first * 12;
      int hi = (sc.prb_first + sc.prb_count) * 12;
      for (int y = first_sym; y <= last_sym; y++) begin
        if (class_of(at_slot, y) == CLASS_DATA || class_of(at_slot, y) == CLASS_PILOT) begin
          run_symbol(at_sfn, at_slot, y, lo, hi);
        end
      end
    endtask

    function void advance_slot();
      pos_slot++;
      if (pos_slot == 20) begin
        pos_slot = 0;
        pos_sfn  = (pos_sfn + 1) % 1024;
      end
    endfunction

    // The next slot: configuration armed for it, its schedule and its
    // symbols first_sym to last_sym
    task run_next_slot(int classes[14], int first_sym = 0, int last_sym = 13);
      configure(pos_sfn, pos_slot);
      set_schedule(pos_slot, classes);
      run_slot(pos_sfn, pos_slot, first_sym, last_sym);
      advance_slot();
    endtask

    // Waits until every expected output has come out
    task drain(int limit = 50000);
      longint t0 = vif.cycle;
      while (sb.pending() > 0 && vif.cycle - t0 < longint'(limit)) @(posedge vif.clk);
      repeat (64) @(posedge vif.clk);
      if (sb.pending() > 0) begin
        fail($sformatf("%0d expected output REs missing after %0d cycles", sb.pending(), limit));
      end
    endtask

    // ------------------------------------------------------------------------
    // Checks of registers against the model
    // ------------------------------------------------------------------------
    task check_counter(int n, string what);
      bit [31:0] v;
      longint expected = longint'(nkr_dpi_model_figure(model, $sformatf("cnt%0d", n)));
      apb.rd(REG_CNT_BASE + 16'(4 * n), v);
      if (longint'(v) != expected) begin
        fail($sformatf("counter %0d (%s) reads %0d, expected %0d", n, what, v, expected));
      end
    endtask

    // ERR bits the model predicts must be set; listed bits must be clear
    task check_err(int must_clear_mask);
      bit [31:0] v;
      int expected = int'(nkr_dpi_model_figure(model, "err"));
      apb.rd(REG_ERR, v);
      if ((v & expected) != expected) begin
        fail($sformatf("ERR 0x%06x lacks bits 0x%06x the model sets", v, expected & ~v));
      end
      if ((v & must_clear_mask) != 0) begin
        fail($sformatf("ERR 0x%06x has unexpected bits 0x%06x", v, v & must_clear_mask));
      end
    endtask

    task check_stream_counters();
      check_counter(CNT_UL_RE_IN, "UL_RE_IN");
      check_counter(CNT_UL_RE_OUT, "UL_RE_OUT");
      check_counter(CNT_UL_RE_FLAG, "UL_RE_FLAG");
      check_counter(CNT_BUNDLE_OK, "BUNDLE_OK");
      check_counter(CNT_BUNDLE_BAD, "BUNDLE_BAD");
    endtask

    // Accuracy targets over the REs since the last clear
    function void check_accuracy(string what, real err_target = -45.0, real sinr_target = 0.2);
      real err_db = nkr_dpi_model_figure(model, "err_db");
      real sinr_err = nkr_dpi_model_figure(model, "sinr_err_db");
      real measured = nkr_dpi_model_figure(model, "re_measured");
      note($sformatf(
           "%s: error %.1f dB over %0d REs, SINR error %.3f dB",
           what,
           err_db,
           longint'(measured),
           sinr_err
           ));
      if (measured == 0.0) fail($sformatf("%s: no RE measured", what));
      if (err_db >= err_target)
        fail($sformatf("%s: error %.1f dB not below %.1f dB", what, err_db, err_target));
      if (sinr_err > sinr_target)
        fail($sformatf("%s: SINR error %.3f dB above %.1f dB", what, sinr_err, sinr_target));
      if (err_db > worst_err_db) worst_err_db = err_db;
      if (sinr_err > worst_sinr_err) worst_sinr_err = sinr_err;
    endfunction

    function void clear_phase();
      nkr_dpi_model_metrics_clear(model);
      sb.flags_seen = '0;
      sb.noise_sum = 0.0;
      sb.noise_count = 0;
    endfunction

    // ------------------------------------------------------------------------
    // Figures and verdict
    // ------------------------------------------------------------------------
    task finish(bit check_targets = 0, real err_target = -45.0, real sinr_target = 0.2);
      real err_db = nkr_dpi_model_figure(model, "err_db");
      real sinr_err = nkr_dpi_model_figure(model, "sinr_err_db");
      real herm;
      real resid;
      real bundles;
      real measured;
      herm = nkr_dpi_model_figure(model, "herm_ratio");
      resid = nkr_dpi_model_figure(model, "resid_ratio");
      bundles = nkr_dpi_model_figure(model, "bundles");
      measured = nkr_dpi_model_figure(model, "re_measured");

      // Worst over the phases checked so far and the REs since
      if (measured == 0.0) err_db = -999.0;
      if (worst_err_db > err_db) err_db = worst_err_db;
      if (worst_sinr_err > sinr_err) sinr_err = worst_sinr_err;
      $display("FIGURES %s: outputs %0d, RE latency max %0d cycles (%.0f ns), mean %.1f cycles",
               name, sb.checked, sb.latency_max, sb.latency_max * 2.0345,
               sb.checked > 0 ? real'(sb.latency_sum) / sb.checked : 0.0);
      $display(
          "FIGURES %s: error %.1f dB, SINR error %.3f dB, %0d REs measured last, input stalls %0d",
          name, err_db, sinr_err, longint'(measured), drv.stall_cycles);
      $display("FIGURES %s: %0d bundles, Hermitian bound ratio %.3f, residual bound ratio %.3f",
               name, longint'(bundles), herm, resid);
      $display("FIGURES %s: %0d APB transfers, longest %.1f ns out of reset", name, apb.transfers,
               apb.longest);
      if (weight_ready_max >= 0) begin
        $display(
            "FIGURES %s: weight ready within %0d cycles (%.0f ns) of the last pilot RE, %0d bundles, polled %0d cycles with a poll interval up to %0d cycles",
            name, weight_ready_max, weight_ready_max * 2.0345, weight_bundles, weight_polled_max,
            weight_poll_max);
      end
      if (nkr_dpi_model_figure(model, "bound_fail") > 0.0) begin
        fail(
            "a bundle of the model broke the Hermitian or residual bound of the numerics document");
      end
      if (drv.stall_cycles != 0) fail($sformatf("input stalled %0d cycles", drv.stall_cycles));
      if (omon.valid_in_reset != 0) begin
        fail($sformatf("ul_out_tvalid high in %0d cycles of core reset", omon.valid_in_reset));
      end
      if (omon.unstable != 0)
        fail($sformatf("ul_out changed while stalled %0d times", omon.unstable));
      if (apb.errors != 0) fail($sformatf("%0d APB errors", apb.errors));
      if (apb.slow != 0) fail($sformatf("%0d APB transfers beyond the transfer time bound", apb.slow));
      if (check_targets) begin
        if (sb.latency_max > longint'(LATENCY_LIMIT)) begin
          fail($sformatf("RE latency %0d cycles above 1.5 us", sb.latency_max));
        end
        if (err_db > -999.0 && err_db >= err_target) begin
          fail($sformatf("output error %.1f dB not below %.1f dB", err_db, err_target));
        end
        if (sinr_err > sinr_target) begin
          fail($sformatf("SINR error %.3f dB above %.1f dB", sinr_err, sinr_target));
        end
      end
      if (sb.errors != 0) fail($sformatf("%0d output REs mismatched", sb.errors));
      if (sb.checked == 0 && measured == 0.0 && !$test$plusargs("no_traffic_ok")) begin
        fail("no output RE was checked");
      end
      if (failures == 0) begin
        $display("PASS %s", name);
      end else begin
        $display("FAIL %s: %0d failed checks", name, failures);
      end
      $finish;
    endtask
  endclass

endpackage
