// ============================================================================
// nkr_slot_steps.svh  Slot, commit and flag steps of the one-chip tests
// ============================================================================

`ifndef NKR_SLOT_STEPS_SVH
`define NKR_SLOT_STEPS_SVH

import "DPI-C" function void nkr_dpi_model_force_timeout(
  input int h,
  input int on
);

// ============================================================================
// Start
// ============================================================================
// Environment of chip 0 out of reset, as a root with the uplink enabled
task automatic steps_begin(string name, longint max_cycles);
  env = new(name, u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = max_cycles;
  env.start();
  env.apb.wr(REG_ROLE, (1 << ROLE_ROOT) | (1 << ROLE_UL_EN));
endtask

// ============================================================================
// Shadow registers
// ============================================================================
function automatic bit [15:0] steps_shadow_addr(int index);
  case (index)
    0:       return REG_CFG_LAYERS;
    1:       return REG_CFG_PRB;
    2:       return REG_CFG_GAIN;
    3:       return REG_CFG_FLOOR;
    4:       return REG_CFG_ZF_TH;
    5:       return REG_CFG_MM_TH;
    6:       return REG_CFG_ID;
    7:       return REG_CFG_BTO;
    8:       return REG_CFG_CTO;
    9:       return REG_CFG_MTO;
    default: return REG_CFG_BUNDLE;
  endcase
endfunction

function automatic bit [31:0] steps_shadow_value(nkr_scenario s, int f, int index);
  case (index)
    0:       return s.k;
    1:       return s.prb_first | (s.prb_count << 16);
    2:       return s.gain_ref;
    3:       return s.floor_code;
    4:       return s.zf_th;
    5:       return s.mm_th;
    6:       return s.cfg_id;
    7:       return s.bto;
    8:       return s.cto;
    9:       return s.mto;
    default: return (s.p & 7) | ((s.l & 7) << 8) | ((s.zf & 1) << 16) | ((f & 7) << 24);
  endcase
endfunction

// Shadow registers first to last, CFG_BUNDLE at index 10
task automatic steps_write_shadow(nkr_scenario s, int f, int first, int last);
  for (int i = first; i <= last; i++) env.apb.wr(steps_shadow_addr(i), steps_shadow_value(s, f, i));
endtask

task automatic steps_arm(int sfn, int slot);
  env.apb.wr(REG_COMMIT, 32'h8000_0000 | (slot << 10) | sfn);
endtask

// Shadow, active and STATUS registers against the model
task automatic steps_check_config_regs(string what);
  bit [31:0] v;
  for (int addr = 'h10; addr <= 'h38; addr += 4) begin
    for (int copy = 0; copy < 2; copy++) begin
      bit [15:0] a        = 16'(addr + copy * 'h100);
      longint    expected = nkr_dpi_model_reg(env.model, int'(a));
      env.apb.rd(a, v);
      if (longint'(v) != expected) begin
        env.fail($sformatf("%s: register 0x%04x reads 0x%08x, expected 0x%08x", what, a, v,
                           expected));
      end
    end
  end
  env.apb.rd(REG_STATUS, v);
  if (longint'(v[8]) != ((nkr_dpi_model_reg(env.model, 'h40) >> 8) & 1)) begin
    env.fail($sformatf("%s: STATUS armed bit reads %0d", what, v[8]));
  end
endtask

// ============================================================================
// Scenario and estimate scale
// ============================================================================
// F from the mean pilot sample power by the rule of the interface
// datasheet (section 6.2)
function automatic int steps_f_rule(real p_in);
  int f;
  if (p_in <= 0.0) return 6;
  f = $rtoi($floor(15.0 - $ln(p_in) / $ln(2.0) / 2.0));
  if (f < 1) f = 1;
  if (f > 6) f = 6;
  return f;
endfunction

// New channels for the scenario; returns F by the rule for the expected
// pilot power unless the scenario fixes it
function automatic int steps_draw(nkr_scenario s);
  s.apply_gen(env.gen);
  nkr_dpi_gen_new_slot(env.gen);
  for (int l = 0; l < 16; l++) nkr_dpi_model_exclude(env.model, l, 0);
  if (s.twin_a >= 0) nkr_dpi_model_exclude(env.model, s.twin_a, 1);
  if (s.twin_b >= 0) nkr_dpi_model_exclude(env.model, s.twin_b, 1);
  env.sc = s;
  return s.f != 0 ? s.f : steps_f_rule(nkr_dpi_gen_get(env.gen, "pilot_power"));
endfunction

// ============================================================================
// Slots
// ============================================================================
function automatic void steps_classes(output int classes[14], input int pilot_sym,
                                      input int data_first, input int data_last);
  for (int y = 0; y < 14; y++) classes[y] = CLASS_NONE;
  for (int y = data_first; y <= data_last; y++) classes[y] = CLASS_DATA;
  if (pilot_sym >= 0) classes[pilot_sym] = CLASS_PILOT;
endfunction

// Uplink symbols of the slot at env.pos_sfn and env.pos_slot over the
// subcarriers lo to hi - 1, without APB traffic. With lead set, symbol 0 is
// sent whatever its class.
task automatic steps_run_symbols(int classes[14], int lo, int hi, bit lead = 0);
  for (int y = 0; y < 14; y++) begin
    if (classes[y] == CLASS_DATA || classes[y] == CLASS_PILOT || (lead && y == 0)) begin
      env.run_symbol(env.pos_sfn, env.pos_slot, y, lo, hi);
    end
  end
  env.advance_slot();
endtask

task automatic steps_run_slot(int classes[14], int lo, int hi, bit lead = 0);
  env.set_schedule(env.pos_slot, classes);
  steps_run_symbols(classes, lo, hi, lead);
endtask

// ============================================================================
// Flags
// ============================================================================
localparam int STEPS_FL_GEN_MISM = 2;
localparam int STEPS_FL_OUT_SAT = 10;
localparam int STEPS_ERR_CFG_LATE = 22;
localparam int STEPS_ZERO_FLAGS = (1 << FL_NO_WEIGHTS) | (1 << FL_INVALID) |
    (1 << STEPS_FL_GEN_MISM) | (1 << FL_FRAMING) | (1 << FL_RANGE);

task automatic steps_expect_flag(string what, int bit_index, bit expected);
  if (env.sb.flags_seen[bit_index] !== expected) begin
    env.fail($sformatf("%s: flag %0d %s on the outputs", what, bit_index,
                       expected ? "never raised" : "raised"));
  end
endtask

// Every output since the last clear was detected with weights, apart from
// zeroed outputs with the allowed flags
task automatic steps_expect_detected(string what, int allowed = 0);
  int zeroed = int'(env.sb.flags_seen) & STEPS_ZERO_FLAGS & ~allowed;
  if (zeroed != 0) env.fail($sformatf("%s: outputs zeroed with flags 0x%04x", what, zeroed));
  if (nkr_dpi_model_figure(env.model, "re_measured") == 0.0) begin
    env.fail($sformatf("%s: no RE was detected", what));
  end
endtask

// ============================================================================
// Reconfiguration every slot
// ============================================================================
// Configuration of slot index of a reconfiguration run. K, P, L, mode and
// PRB range change every slot, with K = 1 and K = NKR_LAYERS, a range at the
// carrier edge and a range shorter than P among them.
function automatic nkr_scenario steps_reconfig_config(int index, int max_count);
  nkr_scenario s = new();
  int          p_choice[3] = '{2, 4, 1};
  int          k_max;

  s.p         = p_choice[index % 3];
  s.l         = $urandom_range(1) != 0 ? 4 : 2;
  s.zf        = index % 2;
  s.prb_count = $urandom_range(max_count, 1);
  if (index == 0) s.prb_count = max_count;
  if (index == 5) begin
    s.p         = 4;
    s.prb_count = 3;
  end
  if (index % 5 == 4) s.prb_count = s.prb_count | 1;

  // At most NKR_PRBS / 2 bundles, odd for the carrier edge
  if (s.prb_count / s.p > NKR_PRBS / 2) s.prb_count = s.p * (NKR_PRBS / 2) - 1;
  if (index % 5 == 4) begin
    s.prb_first = NKR_PRBS - s.prb_count;
  end else begin
    s.prb_first = $urandom_range(NKR_PRBS - s.prb_count, 0);
  end

  k_max = 12 * (s.p < s.prb_count ? s.p : s.prb_count);
  if (k_max > NKR_LAYERS) k_max = NKR_LAYERS;
  s.k = $urandom_range(k_max, 1);
  if (index == 0) s.k = k_max;
  if (index == 1) s.k = 1;

  s.chan      = $urandom_range(1);
  s.cond_db   = s.chan == 0 && $urandom_range(1) != 0 ? 20.0 : 0.0;
  s.snr_db    = 20.0 + $urandom_range(10);
  s.rms_dbfs  = -24.0 - 6.0 * $urandom_range(3);
  s.gain_mode = 1;
  s.gain_ref  = $urandom_range(3);
  s.cfg_id    = index & 255;
  s.bto       = 8000;

  // Noise floor of 0.25, 1 or 3 LSB squared and thresholds around their
  // reset values
  case ($urandom_range(2))
    0:       s.floor_code = 'h0100;
    1:       s.floor_code = 'h0400;
    default: s.floor_code = 'h0C00;
  endcase
  s.zf_th = 'h0008 << $urandom_range(2);
  s.mm_th = 'h0100 << $urandom_range(2);
  return s;
endfunction

// Every fourth slot holds the previous configuration while the next one is
// written across its start, half before and half after, and armed for the
// slot after it. The second hold slot is also armed for itself with an
// illegal mixed shadow set, which must be refused. Some slots start with a
// symbol of class 0, which is dropped but still carries the slot start.
task automatic steps_reconfig_run(string name, int slots, int max_count);
  nkr_scenario now_sc;
  nkr_scenario next_sc;
  int          classes[14];
  int          f;
  bit          armed_ahead = 0;
  int          holds = 0;
  bit          illegal_done = 0;

  steps_begin(name, 1_000_000 + longint'(slots) * 80_000);
  env.load_pilots(0, NKR_PRBS * 12);

  for (int i = 0; i < slots; i++) begin
    bit    hold = i % 4 == 3 && i + 1 < slots;
    int    pilot_sym = i % 3;
    int    data_last = pilot_sym + 1 + (i % 4 == 0 ? 1 : 0);
    bit    lead = pilot_sym == 1 && i % 2 == 1;
    int    lo;
    int    hi;
    string what;

    steps_classes(classes, pilot_sym, pilot_sym + 1, data_last);
    if (pilot_sym == 2) classes[0] = CLASS_DATA;
    env.clear_phase();

    if (!hold) begin
      if (!armed_ahead) begin
        next_sc = steps_reconfig_config(i, max_count);
        f       = steps_draw(next_sc);
        steps_write_shadow(next_sc, f, 0, 10);
        steps_arm(env.pos_sfn, env.pos_slot);
      end
      armed_ahead = 0;
      now_sc      = next_sc;
      lo          = now_sc.prb_first * 12;
      hi          = (now_sc.prb_first + now_sc.prb_count) * 12;
      what        = $sformatf("slot %0d (%s, F %0d)", i, now_sc.describe(), f);
      env.note(what);
      steps_run_slot(classes, lo, hi, lead);

    end else begin
      holds++;
      next_sc = steps_reconfig_config(i + 1, max_count);
      void'(steps_draw(now_sc));
      lo   = now_sc.prb_first * 12;
      hi   = (now_sc.prb_first + now_sc.prb_count) * 12;
      what = $sformatf("hold slot %0d (%s)", i, now_sc.describe());
      env.note(what);

      // L = 3 makes the mixed set illegal
      if (holds == 2) begin
        env.apb.wr(REG_CFG_BUNDLE, 32'h0400_0302);
        steps_arm(env.pos_sfn, env.pos_slot);
        illegal_done = 1;
      end
      steps_write_shadow(next_sc, 0, 0, 4);
      env.set_schedule(env.pos_slot, classes);
      fork
        steps_run_symbols(classes, lo, hi, lead);
        begin
          repeat (2000) @(posedge u_harness.clk);
          steps_write_shadow(next_sc, 0, 5, 9);
          steps_check_config_regs(what);
        end
      join

      f = steps_draw(next_sc);
      steps_write_shadow(next_sc, f, 10, 10);
      steps_arm(env.pos_sfn, env.pos_slot);
      armed_ahead = 1;
    end

    env.drain();
    steps_expect_detected(what, 1 << FL_NO_WEIGHTS);
    steps_expect_flag(what, FL_NO_WEIGHTS, pilot_sym == 2);
  end

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (illegal_done ? 0 : (1 << ERR_CFG_ILLEGAL)) |
                (1 << ERR_NO_SLOT) | (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) |
                (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF) | (1 << STEPS_ERR_CFG_LATE));
  env.finish(0);
endtask

// ============================================================================
// Accuracy grid
// ============================================================================
// One point of the accuracy grid: a slot of a pilot and a data symbol over
// count PRBs, checked against the use case 1 limits
task automatic steps_accuracy_point(real dbfs, int k, int chan, real cond_db, int zf,
                                   real snr_db, int count);
  nkr_scenario s = new();
  int          classes[14];
  int          f;
  real         err_db;
  real         sinr_err;
  string       what;

  s.k         = k;
  s.p         = 2;
  s.zf        = zf;
  s.prb_first = 100;
  s.prb_count = count;
  s.chan      = chan;
  s.cond_db   = cond_db;
  s.snr_db    = snr_db;
  s.rms_dbfs  = dbfs;
  f           = steps_draw(s);
  steps_write_shadow(s, f, 0, 10);
  steps_arm(env.pos_sfn, env.pos_slot);
  steps_classes(classes, 0, 1, 1);
  env.clear_phase();
  steps_run_slot(classes, 100 * 12, (100 + count) * 12);
  env.drain();

  err_db   = nkr_dpi_model_figure(env.model, "err_db");
  sinr_err = nkr_dpi_model_figure(env.model, "sinr_err_db");
  what     = $sformatf("%5.0f dBFS  K %2d  %-9s  cond %4.1f dB  %-4s  SNR %4.1f dB  F %0d", dbfs,
                       k, chan != 0 ? "Kronecker" : "Rayleigh", nkr_dpi_gen_get(env.gen, "cond_db"),
                       zf != 0 ? "ZF" : "MMSE", snr_db, f);
  $display("ACCURACY %s  error %6.1f dB  SINR error %5.3f dB", what, err_db, sinr_err);
  env.check_accuracy(what);
endtask

task automatic steps_accuracy_run(string name, int count);
  real dbfs[5] = '{-6.0, -12.0, -24.0, -36.0, -42.0};

  steps_begin(name, 3_000_000 + longint'(count) * 150_000);
  env.load_pilots(100 * 12, (100 + count) * 12);

  // SNRs put the reported SINRs near 30 dB, where the SINR limit ends, except
  // at 30 dB condition number, where the weak layers are the ones in range
  for (int i = 0; i < 5; i++) begin
    steps_accuracy_point(dbfs[i], 1, 0, 0.0, 0, 10.0, count);
    steps_accuracy_point(dbfs[i], NKR_LAYERS, 0, 0.0, 0, 12.0, count);
    steps_accuracy_point(dbfs[i], NKR_LAYERS, 1, 0.0, 0, 12.0, count);
    steps_accuracy_point(dbfs[i], NKR_LAYERS, 0, 30.0, 0, 30.0, count);
    steps_accuracy_point(dbfs[i], NKR_LAYERS, 0, 30.0, 1, 30.0, count);
  end

  env.check_stream_counters();
  env.check_err((1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
                (1 << ERR_BUNDLE_TO) | (1 << ERR_GEN_MISM) | (1 << ERR_UL_OVF) |
                (1 << ERR_FIFO_OVF) | (1 << ERR_NO_WEIGHTS) | (1 << STEPS_ERR_CFG_LATE));
  env.finish(1);
endtask

`endif
