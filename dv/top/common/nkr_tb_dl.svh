// ============================================================================
// nkr_tb_dl.svh  Downlink driver, monitors, scoreboard and leakage meter
// ============================================================================

`ifndef NKR_TB_DL_SVH
`define NKR_TB_DL_SVH

// ============================================================================
// Downlink model over DPI
// ============================================================================
import "DPI-C" function int nkr_dpi_dl_new(
  input int antennas,
  input int layers,
  input int prbs
);
import "DPI-C" function void nkr_dpi_dl_reset(input int h);
import "DPI-C" function void nkr_dpi_dl_verbose(
  input int h,
  input int level
);
import "DPI-C" function void nkr_dpi_dl_apb_write(
  input int h,
  input int addr,
  input int data
);
import "DPI-C" function void nkr_dpi_dl_apb_pending(
  input int h,
  input int addr,
  input int data
);
import "DPI-C" function void nkr_dpi_dl_ul_beat(
  input int h,
  input bit [511:0] data,
  input bit [95:0] user,
  input int last
);
import "DPI-C" function void nkr_dpi_dl_in_re(
  input int h,
  input bit [511:0] data,
  input bit [31:0] user,
  input int last
);
import "DPI-C" function int nkr_dpi_dl_pending(input int h);
import "DPI-C" function int nkr_dpi_dl_check_beat(
  input int h,
  input bit [511:0] data,
  input bit [63:0] user,
  input int last,
  output bit [511:0] exp_data,
  output bit [63:0] exp_user
);
import "DPI-C" function string nkr_dpi_dl_text();
import "DPI-C" function void nkr_dpi_dl_set_cal_error(
  input int h,
  input int antenna,
  input real re,
  input real im
);
import "DPI-C" function int nkr_dpi_dl_cal_code(
  input int h,
  input int antenna
);
import "DPI-C" function real nkr_dpi_dl_figure(
  input int h,
  input string name
);
import "DPI-C" function void nkr_dpi_dl_metrics_clear(input int h);
import "DPI-C" function void nkr_dpi_dl_tolerate_mism(
  input int h,
  input int on
);
import "DPI-C" function void nkr_dpi_dl_trim(input int h);

// ============================================================================
// Downlink codes of the interface datasheet
// ============================================================================
localparam int ROLE_DL_EN = 9;
localparam int DL_ROLE = (1 << ROLE_ROOT) | (1 << ROLE_UL_EN) | (1 << ROLE_DL_EN);

localparam int DL_FL_NO_WEIGHTS = 0;
localparam int DL_FL_INVALID = 1;
localparam int DL_FL_GEN_MISM = 2;
localparam int DL_FL_SAT = 3;
localparam int DL_FL_FRAMING = 4;

localparam int ERR_DL_SAT = 18;
localparam int CNT_DL_RE_IN = 11;
localparam int CNT_DL_RE_OUT = 12;
localparam int CNT_DL_SAT = 15;
localparam bit [15:0] REG_DL_SAT_BASE = 16'h0C00;

localparam real DL_LEAKAGE_TARGET = -40.0;  // dB of the desired layer

// ============================================================================
// Bench of chip 0's downlink
// ============================================================================
class nkr_dl_bench;
  nkr_env host;
  virtual nkr_chip_if vif;
  int dl;
  int beats;
  string name;

  // Input driver
  longint in_res = 0;
  longint in_stall = 0;
  bit in_aborted = 0;
  bit holding = 0;
  longint drive_cycle = -1;
  real rms_dbfs = -12.0;

  // Output monitor
  ready_mode_e mode = READY_ALWAYS;
  int ready_percent = 70;
  bit hold_low = 0;
  longint out_beats = 0;
  longint out_res = 0;
  longint out_first = -1;
  longint out_last = -1;
  longint zeroed_res = 0;
  longint valid_in_reset = 0;
  longint unstable = 0;
  int errors = 0;
  int max_reports = 20;
  bit [7:0] flags_seen = '0;
  longint re_done[$];  // cycle of each RE's last beat

  // The leakage meter needs CAL to undo the calibration errors
  bit report_leakage = 1;

  // Core reset
  bit in_reset = 0;
  longint ready_in_reset = 0;

  // REs accepted and not yet output in full, against the bound of the
  // interface datasheet. A tree run turns the check off, because its
  // output is complete only once every chip has given its beats.
  bit check_held = 1;
  longint outstanding = 0;
  longint outstanding_max = 0;

  function new(nkr_env environment, int n_layers);
    host = environment;
    vif = environment.vif;
    name = environment.name;
    beats = environment.beats;
    dl = nkr_dpi_dl_new(environment.antennas, n_layers, environment.prbs);
    if (!$value$plusargs("max_reports=%d", max_reports)) max_reports = 20;
    begin
      int level = 0;
      if ($value$plusargs("verbose=%d", level)) nkr_dpi_dl_verbose(dl, level);
    end
  endfunction

  function void report(string msg);
    errors++;
    if (errors <= max_reports) $display("FAIL %s: %s", name, msg);
  endfunction

  task start();
    fork
      reset_watch();
      ul_snoop();
      apb_snoop();
      in_monitor();
      out_ready();
      out_monitor();
      idler();
      held_count();
    join_none
  endtask

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  // The model forgets everything at the first edge of a core reset
  task reset_watch();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        if (!in_reset) begin
          in_reset = 1;
          nkr_dpi_dl_reset(dl);
        end
        if (vif.dl_in_tready === 1'b1) ready_in_reset++;
      end else begin
        in_reset = 0;
      end
    end
  endtask

  task ul_snoop();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n === 1'b1 && vif.ul_in_tvalid === 1'b1 && vif.ul_in_tready === 1'b1) begin
        nkr_dpi_dl_ul_beat(dl, vif.ul_in_tdata, vif.ul_in_tuser, int'(vif.ul_in_tlast));
        if (vif.ul_in_tlast === 1'b1) nkr_dpi_dl_trim(dl);
      end
    end
  endtask

  // A write that ends without PSLVERR has taken effect in the core
  task apb_snoop();
    forever begin
      @(posedge vif.pclk);
      if (vif.psel === 1'b1 && vif.penable === 1'b0 && vif.pwrite === 1'b1) begin
        nkr_dpi_dl_apb_pending(dl, int'(vif.paddr), int'(vif.pwdata));
      end
      if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1 &&
          vif.pwrite === 1'b1 && vif.pslverr === 1'b0) begin
        nkr_dpi_dl_apb_write(dl, int'(vif.paddr), int'(vif.pwdata));
      end
    end
  endtask

  task in_monitor();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n === 1'b1 && vif.dl_in_tvalid === 1'b1 && vif.dl_in_tready === 1'b1) begin
        nkr_dpi_dl_in_re(dl, vif.dl_in_tdata, vif.dl_in_tuser, int'(vif.dl_in_tlast));
      end
    end
  endtask

  task held_count();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        outstanding = 0;
        continue;
      end
      if (vif.dl_in_tvalid === 1'b1 && vif.dl_in_tready === 1'b1) outstanding++;
      if (vif.dl_out_tvalid === 1'b1 && vif.dl_out_tready === 1'b1 && vif.dl_out_tlast === 1'b1)
        outstanding--;
      if (outstanding > outstanding_max) outstanding_max = outstanding;
    end
  endtask

  function longint held_bound();
    return 64'sd22 + 64'sd16 / longint'(beats);
  endfunction

  task out_ready();
    forever begin
      @(negedge vif.clk);
      case (mode)
        READY_RANDOM: vif.dl_out_tready = ($urandom_range(99) < ready_percent);
        READY_HOLD:   vif.dl_out_tready = !hold_low;
        default:      vif.dl_out_tready = 1'b1;
      endcase
    end
  endtask

  // Every beat against the model; a beat offered and not taken must stay
  task out_monitor();
    bit         held = 0;
    bit [511:0] held_data;
    bit [ 47:0] held_user;
    bit         held_last;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        if (vif.dl_out_tvalid === 1'b1) begin
          if (valid_in_reset == 0) report($sformatf("dl_out_tvalid high at cycle %0d with rst_n low", vif.cycle));
          valid_in_reset++;
        end
        held = 0;
        continue;
      end
      if (held && (vif.dl_out_tvalid !== 1'b1 || vif.dl_out_tdata !== held_data ||
                   vif.dl_out_tuser !== held_user || vif.dl_out_tlast !== held_last)) begin
        unstable++;
        if (unstable <= 5) report($sformatf("dl_out changed while stalled at cycle %0d", vif.cycle));
      end
      if (vif.dl_out_tvalid === 1'b1 && vif.dl_out_tready === 1'b1) begin
        check_beat(vif.dl_out_tdata, vif.dl_out_tuser, vif.dl_out_tlast);
        held = 0;
      end else if (vif.dl_out_tvalid === 1'b1) begin
        held = 1;
        held_data = vif.dl_out_tdata;
        held_user = vif.dl_out_tuser;
        held_last = vif.dl_out_tlast;
      end else begin
        held = 0;
      end
    end
  endtask

  virtual function void check_beat(bit [511:0] data, bit [47:0] user, bit last);
    bit [511:0] exp_data;
    bit [ 63:0] exp_user;
    int         verdict;
    verdict = nkr_dpi_dl_check_beat(dl, data, {16'd0, user}, int'(last), exp_data, exp_user);
    if (out_first < 0) out_first = vif.cycle;
    out_last = vif.cycle;
    out_beats++;
    flags_seen |= user[39:32];
    if (last) begin
      re_done.push_back(vif.cycle);
      out_res++;
      if ((user[39:32] & 8'h17) != 0) zeroed_res++;
    end
    if (verdict != 0) begin
      report($sformatf("beat %0d at cycle %0d: %s", out_beats - 1, vif.cycle, nkr_dpi_dl_text()));
      if (errors <= max_reports) begin
        for (int i = 0; i < 16; i++) begin
          if (data[32*i+:32] !== exp_data[32*i+:32]) begin
            $display("    lane %0d got %08x expected %08x", i, data[32*i+:32], exp_data[32*i+:32]);
          end
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Input driver
  // --------------------------------------------------------------------------
  task idle();
    vif.dl_in_tvalid = 1'b0;
    vif.dl_in_tlast  = 1'($urandom);
    for (int w = 0; w < 16; w++) vif.dl_in_tdata[32*w+:32] = $urandom;
    vif.dl_in_tuser = $urandom;
  endtask

  // 64-QAM layer symbols at rms_dbfs per layer; every lane is filled, so
  // lanes at or above K carry symbols the block must ignore
  function bit [511:0] layer_symbols(real level_dbfs);
    bit [511:0] data;
    real step = 32768.0 * (10.0 ** (level_dbfs / 20.0)) / $sqrt(42.0);
    for (int l = 0; l < 16; l++) begin
      int i_level = 2 * $urandom_range(7) - 7;
      int q_level = 2 * $urandom_range(7) - 7;
      int i_value = $rtoi(i_level * step);
      int q_value = $rtoi(q_level * step);
      if (i_value > 32767) i_value = 32767;
      if (i_value < -32768) i_value = -32768;
      if (q_value > 32767) q_value = 32767;
      if (q_value < -32768) q_value = -32768;
      data[32*l+:32] = {q_value[15:0], i_value[15:0]};
    end
    return data;
  endfunction

  // One RE a beat, held until taken. A core reset drops the beat unless
  // keep_through_reset is set, in which case it stays offered.
  task send_re(bit [511:0] data, bit [30:0] tag, bit last, bit keep_through_reset = 0);
    if (in_aborted) return;
    @(negedge vif.clk);
    drive_cycle = vif.cycle;
    holding = 1'b1;
    vif.dl_in_tvalid = 1'b1;
    vif.dl_in_tdata  = data;
    vif.dl_in_tuser  = {1'b0, tag};
    vif.dl_in_tlast  = last;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1 && !keep_through_reset) begin
        in_aborted = 1;
        break;
      end
      if (vif.rst_n === 1'b1 && vif.dl_in_tready === 1'b1) break;
      in_stall++;
    end
    holding = 1'b0;
    if (in_aborted) begin
      @(negedge vif.clk);
      idle();
      return;
    end
    in_res++;
  endtask

  // Drops tvalid at every falling edge that puts no new RE on the bus
  task idler();
    forever begin
      @(negedge vif.clk);
      #0.01;
      if (!holding && drive_cycle != vif.cycle) idle();
    end
  endtask

  // A symbol over subcarriers lo to hi - 1, with TLAST on its last RE
  // unless tlast is clear, so that the next symbol starts by its tag alone
  task send_symbol(int sfn, int slot, int sym, int lo, int hi, bit tlast = 1);
    for (int s = lo; s < hi && !in_aborted; s++) begin
      send_re(layer_symbols(rms_dbfs), make_tag(s, sfn, slot, sym), tlast && s == hi - 1);
    end
  endtask

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  // As env.configure, with the downlink enabled in ROLE
  task configure(int at_sfn, int at_slot, bit new_channels = 1);
    nkr_scenario sc = host.sc;
    sc.apply_gen(host.gen);
    if (new_channels) nkr_dpi_gen_new_slot(host.gen);
    host.f_used = sc.f != 0 ? sc.f : nkr_dpi_f_rule(nkr_dpi_gen_get(host.gen, "pilot_power"));
    for (int l = 0; l < 16; l++) nkr_dpi_model_exclude(host.model, l, 0);
    if (sc.twin_a >= 0) nkr_dpi_model_exclude(host.model, sc.twin_a, 1);
    if (sc.twin_b >= 0) nkr_dpi_model_exclude(host.model, sc.twin_b, 1);
    host.apb.wr(REG_ROLE, DL_ROLE);
    host.apb.wr(REG_CFG_LAYERS, sc.k);
    host.apb.wr(REG_CFG_PRB, sc.prb_first | (sc.prb_count << 16));
    host.apb.wr(REG_CFG_BUNDLE, host.bundle_reg(host.f_used));
    host.apb.wr(REG_CFG_GAIN, sc.gain_ref);
    host.apb.wr(REG_CFG_FLOOR, sc.floor_code);
    host.apb.wr(REG_CFG_ZF_TH, sc.zf_th);
    host.apb.wr(REG_CFG_MM_TH, sc.mm_th);
    host.apb.wr(REG_CFG_ID, sc.cfg_id);
    host.apb.wr(REG_CFG_BTO, sc.bto);
    host.apb.wr(REG_CFG_CTO, sc.cto);
    host.apb.wr(REG_CFG_MTO, sc.mto);
    host.apb.wr(REG_COMMIT, 32'h8000_0000 | (at_slot << 10) | at_sfn);
    host.note($sformatf("sfn %0d slot %0d: %s, F %0d", at_sfn, at_slot, sc.describe(), host.f_used));
  endtask

  // Calibration errors of the reciprocal channel, magnitude within
  // +-spread_db and any phase, and the CAL codes that undo them
  task calibrate(real spread_db);
    for (int a = 0; a < host.antennas; a++) begin
      real mag = 10.0 ** ((($urandom_range(2000) / 1000.0) - 1.0) * spread_db / 20.0);
      real phase = 2.0 * 3.14159265358979 * ($urandom_range(9999) / 10000.0);
      nkr_dpi_dl_set_cal_error(dl, a, mag * $cos(phase), mag * $sin(phase));
      host.apb.wr(REG_CAL_BASE + 16'(4 * a), nkr_dpi_dl_cal_code(dl, a));
    end
  endtask

  // --------------------------------------------------------------------------
  // Waits and checks
  // --------------------------------------------------------------------------
  task drain(int limit = 100000);
    longint t0 = vif.cycle;
    while (nkr_dpi_dl_pending(dl) > 0 && vif.cycle - t0 < longint'(limit)) @(posedge vif.clk);
    repeat (32) @(posedge vif.clk);
    if (nkr_dpi_dl_pending(dl) > 0) begin
      host.fail($sformatf("%0d expected downlink beats missing after %0d cycles",
                         nkr_dpi_dl_pending(dl), limit));
    end
  endtask

  task check_counters();
    int counters[3] = '{CNT_DL_RE_IN, CNT_DL_RE_OUT, CNT_DL_SAT};
    foreach (counters[i]) begin
      bit [31:0] v;
      longint expected = longint'(nkr_dpi_dl_figure(dl, $sformatf("cnt%0d", counters[i])));
      host.apb.rd(REG_CNT_BASE + 16'(4 * counters[i]), v);
      if (longint'(v) != expected) begin
        host.fail($sformatf("counter %0d reads %0d, expected %0d", counters[i], v, expected));
      end
    end
  endtask

  // Per-antenna DL_SAT a registers
  task check_antenna_sat();
    for (int a = 0; a < host.antennas; a++) begin
      bit [31:0] v;
      longint expected = longint'(nkr_dpi_dl_figure(dl, $sformatf("sat%0d", a)));
      host.apb.rd(REG_DL_SAT_BASE + 16'(4 * a), v);
      if (longint'(v) != expected) begin
        host.fail($sformatf("DL_SAT %0d reads %0d, expected %0d", a, v, expected));
      end
    end
  endtask

  // ERR bits the downlink model sets must be set
  task check_err();
    bit [31:0] v;
    int expected = int'(nkr_dpi_dl_figure(dl, "err"));
    host.apb.rd(REG_ERR, v);
    if ((v & expected) != expected) begin
      host.fail($sformatf("ERR 0x%06x lacks downlink bits 0x%06x", v, expected & ~v));
    end
  endtask

  function real leakage_db();
    return nkr_dpi_dl_figure(dl, "leak_worst_db");
  endfunction

  function void check_leakage(string what);
    real worst = nkr_dpi_dl_figure(dl, "leak_worst_db");
    real mean = nkr_dpi_dl_figure(dl, "leak_mean_db");
    real runs = nkr_dpi_dl_figure(dl, "leak_runs");
    host.note($sformatf("%s: leakage worst %.1f dB (bundle %0d layer %0d), mean %.1f dB over %0d bundle runs",
                       what, worst, int'(nkr_dpi_dl_figure(dl, "leak_worst_bundle")),
                       int'(nkr_dpi_dl_figure(dl, "leak_worst_layer")), mean, longint'(runs)));
    if (runs == 0.0) host.fail($sformatf("%s: no bundle run measured", what));
    if (worst >= DL_LEAKAGE_TARGET) begin
      host.fail($sformatf("%s: leakage %.1f dB not below %.1f dB", what, worst, DL_LEAKAGE_TARGET));
    end
  endfunction

  // Output span of the REs since the last clear, in cycles an RE
  function real out_cycles_per_re();
    if (out_res < 2) return 0.0;
    return real'(out_last - out_first) / real'(out_res - 1);
  endfunction

  // Output REs completed in the window t0 to t1 - 1
  function int res_between(longint t0, longint t1);
    int n = 0;
    foreach (re_done[i]) if (re_done[i] >= t0 && re_done[i] < t1) n++;
    return n;
  endfunction

  // Cycles an RE over the span of the REs completed in a window
  function real rate_between(longint t0, longint t1);
    longint first = -1;
    longint last = -1;
    int n = 0;
    foreach (re_done[i]) begin
      if (re_done[i] < t0 || re_done[i] >= t1) continue;
      if (first < 0) first = re_done[i];
      last = re_done[i];
      n++;
    end
    return n < 2 ? 0.0 : real'(last - first) / real'(n - 1);
  endfunction

  function void clear_timing();
    out_first = -1;
    out_last  = -1;
    out_res   = 0;
  endfunction

  // Downlink verdict folded into the environment's
  function void fold();
    if (errors != 0) host.fail($sformatf("%0d downlink output beats mismatched", errors));
    if (unstable != 0) host.fail($sformatf("dl_out changed while stalled %0d times", unstable));
    if (valid_in_reset != 0) host.fail($sformatf("dl_out_tvalid high in %0d cycles of core reset", valid_in_reset));
    if (ready_in_reset != 0) host.fail($sformatf("dl_in_tready high in %0d cycles of core reset", ready_in_reset));
    if (check_held && outstanding_max > held_bound()) begin
      host.fail($sformatf("%0d downlink REs held at once, above %0d", outstanding_max, held_bound()));
    end
    $display("FIGURES %s: downlink %0d REs in, %0d REs out (%0d zeroed), input held %0d cycles, up to %0d REs held",
             name, in_res, out_beats / longint'(beats), zeroed_res, in_stall, outstanding_max);
    if (report_leakage) begin
      $display("FIGURES %s: downlink leakage worst %.1f dB, mean %.1f dB over %0d bundle runs since the last clear",
               name, nkr_dpi_dl_figure(dl, "leak_worst_db"), nkr_dpi_dl_figure(dl, "leak_mean_db"),
               longint'(nkr_dpi_dl_figure(dl, "leak_runs")));
    end
  endfunction

  task finish(bit check_targets = 0);
    fold();
    host.finish(check_targets);
  endtask
endclass

// ============================================================================
// Start and slots
// ============================================================================
// Chip 0 out of reset as a root with both directions enabled
function automatic nkr_dl_bench dl_begin(string name, longint max_cycles);
  nkr_dl_bench bench;
  env = new(name, u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = max_cycles;
  bench = new(env, NKR_LAYERS);
  return bench;
endfunction

task automatic dl_start(nkr_dl_bench bench);
  bench.idle();
  env.start();
  bench.start();
  env.apb.wr(REG_ROLE, DL_ROLE);
endtask

// Schedule of a slot: a pilot, uplink data symbols and downlink symbols
function automatic void dl_classes(output int classes[14], input int pilot_sym, input int data_first,
                                   input int data_last);
  for (int y = 0; y < 14; y++) classes[y] = CLASS_DL;
  for (int y = data_first; y <= data_last; y++) classes[y] = CLASS_DATA;
  if (pilot_sym >= 0) classes[pilot_sym] = CLASS_PILOT;
endfunction

// A few uplink data REs of the first bundle, so that the uplink path is
// checked in every downlink test
task automatic dl_ul_data(int sfn, int slot, int sym, int res = 12);
  int lo = env.sc.prb_first * 12;
  for (int s = lo; s < lo + res; s++) env.drv.send_re(make_tag(s, sfn, slot, sym), 1'b0);
endtask

// ============================================================================
// Leakage runs
// ============================================================================
// One slot a line of the condition file: pilot on symbol 0, a few uplink
// data REs on symbol 1 and a downlink symbol over the active range on
// symbol 2. The calibration errors of the reciprocal channel are drawn once
// and undone by the CAL table.
localparam string DL_CONDITIONS = "dv/tests/cases/dl_leakage_conditions.txt";

class nkr_dl_conditions;
  int  chan    [$];
  int  zf      [$];
  real cond_db [$];
  real rms_dbfs[$];
  real snr_db  [$];

  // The first count lines, or 0 when the file cannot be read
  function int load(string name, int count);
    int    fd = $fopen(DL_CONDITIONS, "r");
    string line;
    if (fd == 0) begin
      $display("FAIL %s: cannot open %s", name, DL_CONDITIONS);
      return 0;
    end
    while ($fgets(line, fd) != 0 && chan.size() < count) begin
      int  c, z;
      real cond, rms, snr;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %f %f %f", c, z, cond, rms, snr) != 5) continue;
      chan.push_back(c);
      zf.push_back(z);
      cond_db.push_back(cond);
      rms_dbfs.push_back(rms);
      snr_db.push_back(snr);
    end
    $fclose(fd);
    if (chan.size() == 0) $display("FAIL %s: no condition in %s", name, DL_CONDITIONS);
    return chan.size();
  endfunction

  function void apply(nkr_scenario sc, int i);
    sc.chan     = chan[i];
    sc.zf       = zf[i];
    sc.cond_db  = cond_db[i];
    sc.rms_dbfs = rms_dbfs[i];
    sc.snr_db   = snr_db[i];
  endfunction
endclass

task automatic dl_leakage_run(string name, int prb_first, int prb_count, int conditions,
                              longint max_cycles);
  nkr_dl_conditions cases = new();
  int               classes[14];
  int               lo = prb_first * 12;
  int               hi = (prb_first + prb_count) * 12;
  real              worst = -999.0;
  nkr_dl_bench      bench;

  bench = dl_begin(name, max_cycles);
  conditions = cases.load(name, conditions);
  if (conditions == 0) $finish;

  dl_start(bench);
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = prb_first;
  env.sc.prb_count = prb_count;
  env.load_pilots(lo, hi);
  bench.calibrate(1.5);

  for (int i = 0; i < conditions; i++) begin
    real leak;
    cases.apply(env.sc, i);
    nkr_dpi_dl_metrics_clear(bench.dl);
    bench.configure(env.pos_sfn, env.pos_slot);
    dl_classes(classes, 0, 1, 1);
    env.set_schedule(env.pos_slot, classes);
    env.run_symbol(env.pos_sfn, env.pos_slot, 0, lo, hi);
    dl_ul_data(env.pos_sfn, env.pos_slot, 1);
    bench.send_symbol(env.pos_sfn, env.pos_slot, 2, lo, hi);
    env.advance_slot();
    bench.drain(200000);
    env.drain();
    leak = bench.leakage_db();
    bench.check_leakage($sformatf("slot %0d, %s", i, env.sc.describe()));
    if (leak > worst) worst = leak;
  end

  $display("DL_LEAKAGE worst %.1f dB over %0d conditions, target below %.1f dB", worst, conditions,
           DL_LEAKAGE_TARGET);
  bench.check_counters();
  env.check_err((1 << ERR_CFG_ILLEGAL) | (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) |
                (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF));
  bench.finish();
endtask

`endif
