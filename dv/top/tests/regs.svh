// ============================================================================
// regs.svh  Register map, commit, errors, counters and tables
// ============================================================================
// builds: a64_l16_c1
// seeds: 1 2 3
// accept: a64_l16_c1/2 a64_l16_c1/3

`include "nkr_tb_dl.svh"

task automatic regs_expect_read(bit [15:0] addr, bit [31:0] expected, string what);
  bit [31:0] v;
  bit err;
  env.apb.read(addr, v, err);
  if (err) env.fail($sformatf("%s (0x%04x) read got PSLVERR", what, addr));
  else if (v !== expected) begin
    env.fail($sformatf("%s (0x%04x) reads 0x%08x, expected 0x%08x", what, addr, v, expected));
  end
endtask

task automatic regs_expect_slverr(bit [15:0] addr);
  bit [31:0] v;
  bit err;
  env.apb.read(addr, v, err);
  if (!err || v != 0) begin
    env.fail($sformatf("read of unlisted 0x%04x: PSLVERR %0d, data 0x%08x", addr, err, v));
  end
  env.apb.write(addr, $urandom, err);
  if (!err) env.fail($sformatf("write of unlisted 0x%04x completed without PSLVERR", addr));
endtask

// One RE of a data symbol, enough to start a slot and take a commit
task automatic regs_one_re(int sfn, int slot, int sc);
  env.drv.send_re(make_tag(sc, sfn, slot, 0), 1'b0);
endtask

function automatic bit [31:0] regs_bundle_word(int p, int l, int zf, int f);
  return 32'(p | (l << 8) | (zf << 16) | (f << 24));
endfunction

// Arms a commit of the shadow set for the next slot and starts that slot
task automatic regs_commit_next(output bit [31:0] err_bits);
  env.apb.wr(REG_COMMIT, 32'h8000_0000 | 32'(env.pos_slot << 10) | 32'(env.pos_sfn));
  env.apb.wr(REG_SCHED_BASE + 16'(4 * env.pos_slot), 32'h1);
  env.sched_copy[env.pos_slot] = 1;
  regs_one_re(env.pos_sfn, env.pos_slot, 0);
  env.advance_slot();
  repeat (200) @(posedge u_harness.clk);
  env.apb.rd(REG_ERR, err_bits);
endtask

task automatic test_regs();
  // Read-write registers: address, writable mask, reset value
  localparam int RW_REGS = 15;
  bit [15:0] rw_addr [RW_REGS] = '{
      REG_ROLE,
      REG_CFG_LAYERS,
      REG_CFG_PRB,
      REG_CFG_BUNDLE,
      REG_CFG_GAIN,
      REG_CFG_FLOOR,
      REG_CFG_ZF_TH,
      REG_CFG_MM_TH,
      REG_CFG_ID,
      REG_CFG_BTO,
      REG_CFG_CTO,
      REG_CFG_MTO,
      REG_COMMIT,
      REG_IRQ_EN,
      REG_SCHED_BASE + 16'(4 * 7)
  };
  bit [31:0] rw_mask [RW_REGS] = '{
      32'h0000_030F,
      32'h0000_001F,
      32'h01FF_01FF,
      32'h0701_0707,
      32'h0000_000F,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h8000_7FFF,
      ERR_MASK,
      32'h0FFF_FFFF
  };
  bit [31:0] rw_reset[RW_REGS] = '{
      32'h0000_0000,
      32'h0000_0010,
      32'h0111_0000,
      32'h0400_0402,
      32'h0000_0000,
      32'h0000_0400,
      32'h0000_0010,
      32'h0000_4000,
      32'h0000_0000,
      32'h0000_8000,
      32'h0000_1000,
      32'h0000_1000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000
  };
  string     rw_name [RW_REGS] = '{
      "ROLE",
      "CFG_LAYERS",
      "CFG_PRB",
      "CFG_BUNDLE",
      "CFG_GAIN",
      "CFG_FLOOR",
      "CFG_ZF_TH",
      "CFG_MM_TH",
      "CFG_ID",
      "CFG_BTO",
      "CFG_CTO",
      "CFG_MTO",
      "COMMIT",
      "IRQ_EN",
      "SCHED 7"
  };

  int pilot_data[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  bit [31:0] v;
  bit [31:0] w;
  bit [31:0] errs;
  bit err;
  bit [31:0] active_before[12];
  longint sum;
  int count;
  nkr_dl_bench bench;
  int dl_lo;
  int dl_hi;
  int dl_saturated;
  #0.001;
  env = new("regs", u_harness.vchip[0], NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = 1_500_000;
  bench = new(env, NKR_LAYERS);
  bench.report_leakage = 0;
  bench.idle();
  env.start();
  bench.start();

  // ========================================================================
  // Identity and reset values
  // ========================================================================
  regs_expect_read(REG_ID, 32'h4E4B_5231, "ID");
  regs_expect_read(REG_BUILD, 32'(NKR_ANTENNAS & 255) | 32'(NKR_LAYERS << 8) | 32'(NKR_PRBS << 16),
              "BUILD");
  for (int i = 0; i < RW_REGS; i++)
  regs_expect_read(rw_addr[i], rw_reset[i], rw_name[i]);
  for (int i = 1; i < 12; i++) begin
    regs_expect_read(REG_ACTIVE_OFS + rw_addr[i], rw_reset[i], {"ACTIVE ", rw_name[i]});
  end
  regs_expect_read(REG_STATUS, 0, "STATUS");
  regs_expect_read(REG_ERR, 0, "ERR");
  regs_expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS");
  for (int n = 0; n < CNT_COUNT; n++) begin
    regs_expect_read(REG_CNT_BASE + 16'(4 * n), 0, $sformatf("CNT %0d", n));
  end
  for (int s = 0; s < 20; s++)
  regs_expect_read(REG_SCHED_BASE + 16'(4 * s), 0, $sformatf("SCHED %0d", s));
  for (int a = 0; a < NKR_ANTENNAS; a++) begin
    regs_expect_read(REG_SAT_BASE + 16'(4 * a), 0, $sformatf("SAT %0d", a));
    regs_expect_read(REG_DL_SAT_BASE + 16'(4 * a), 0, $sformatf("DL_SAT %0d", a));
  end
  if (u_harness.vchip[0].irq !== 1'b0) env.fail("irq high after reset");

  // ========================================================================
  // Read-write and shadow registers: fields, unused bits, no commit
  // ========================================================================
  for (int i = 1; i < 12; i++) begin
    env.apb.read(REG_ACTIVE_OFS + rw_addr[i], active_before[i], err);
  end
  for (int i = 0; i < RW_REGS; i++) begin
    if (rw_addr[i] == REG_COMMIT) continue;
    env.apb.wr(rw_addr[i], 32'hFFFF_FFFF);
    regs_expect_read(rw_addr[i], rw_mask[i], {rw_name[i], " all ones"});
    w = $urandom;
    env.apb.wr(rw_addr[i], w);
    regs_expect_read(rw_addr[i], w & rw_mask[i], rw_name[i]);
    env.apb.wr(rw_addr[i], rw_reset[i]);
  end
  for (int i = 1; i < 12; i++) begin
    regs_expect_read(REG_ACTIVE_OFS + rw_addr[i], active_before[i], {
                "ACTIVE after shadow writes ", rw_name[i]});
  end

  // Read-only registers ignore writes (PSLVERR on them is not specified)
  env.apb.write(REG_ID, 32'h0, err);
  regs_expect_read(REG_ID, 32'h4E4B_5231, "ID after a write");
  env.apb.write(REG_ACTIVE_OFS + REG_CFG_LAYERS, 32'h3, err);
  regs_expect_read(REG_ACTIVE_OFS + REG_CFG_LAYERS, 32'h10, "ACTIVE CFG_LAYERS after a write");

  // Writing the unused ERR bits clears nothing, and they read zero
  env.apb.rd(REG_ERR, v);
  env.apb.wr(REG_ERR, ~ERR_MASK);
  env.apb.rd(REG_ERR, w);
  if ((w & ~ERR_MASK) != 0 || (v & ~w) != 0) begin
    env.fail($sformatf("ERR 0x%08x became 0x%08x after writing its unused bits", v, w));
  end

  // New read-clear registers before any traffic
  env.apb.wr(REG_CNT_BASE + 16'(4 * CNT_STALE_EPOCH), 32'hFFFF_FFFF);
  regs_expect_read(REG_CNT_BASE + 16'(4 * CNT_STALE_EPOCH), 0, "STALE_EPOCH counter after a write");
  env.apb.wr(REG_DL_SAT_BASE + 16'(4 * (NKR_ANTENNAS - 1)), 32'hFFFF_FFFF);
  regs_expect_read(REG_DL_SAT_BASE + 16'(4 * (NKR_ANTENNAS - 1)), 0,
                   $sformatf("DL_SAT %0d after a write", NKR_ANTENNAS - 1));

  // ========================================================================
  // Unlisted addresses
  // ========================================================================
  regs_expect_slverr(16'h0002);
  regs_expect_slverr(16'h000C);
  regs_expect_slverr(16'h0060);
  regs_expect_slverr(16'h007C);
  regs_expect_slverr(REG_CNT_BASE + 16'(4 * CNT_COUNT));
  regs_expect_slverr(16'h00FC);
  regs_expect_slverr(16'h0100);
  regs_expect_slverr(16'h010C);
  regs_expect_slverr(16'h013C);
  regs_expect_slverr(16'h0200);
  regs_expect_slverr(REG_SCHED_BASE + 16'(4 * 20));
  regs_expect_slverr(REG_SAT_BASE + 16'(4 * NKR_ANTENNAS));
  regs_expect_slverr(16'h0BFC);
  regs_expect_slverr(REG_DL_SAT_BASE + 16'(4 * NKR_ANTENNAS));
  regs_expect_slverr(16'h0FFC);
  regs_expect_slverr(16'h3FFC);
  regs_expect_slverr(REG_CAL_BASE + 16'(4 * NKR_ANTENNAS));
  regs_expect_slverr(16'hFFFC);

  // ========================================================================
  // Tables
  // ========================================================================
  for (int i = 0; i < 6; i++) begin
    automatic int k = i == 0 ? 0 : (i == 1 ? 4095 : (i == 2 ? 2047 : $urandom_range(4094, 1)));
    w = $urandom;
    env.apb.wr(REG_PILOT_BASE + 16'(4 * k), w);
    regs_expect_read(REG_PILOT_BASE + 16'(4 * k), w, $sformatf("PILOT %0d", k));
  end
  // Calibration coefficients reset to 1.0
  for (int a = 0; a < NKR_ANTENNAS; a += NKR_ANTENNAS - 1) begin
    regs_expect_read(REG_CAL_BASE + 16'(4 * a), 32'h0000_4000, $sformatf("CAL %0d", a));
    w = $urandom;
    env.apb.wr(REG_CAL_BASE + 16'(4 * a), w);
    regs_expect_read(REG_CAL_BASE + 16'(4 * a), w, $sformatf("CAL %0d", a));
    env.apb.wr(REG_CAL_BASE + 16'(4 * a), 32'h0000_4000);
  end
  for (int s = 0; s < 20; s++) begin
    w = $urandom;
    env.apb.wr(REG_SCHED_BASE + 16'(4 * s), w);
    regs_expect_read(REG_SCHED_BASE + 16'(4 * s), w & 32'h0FFF_FFFF, $sformatf("SCHED %0d", s));
    env.apb.wr(REG_SCHED_BASE + 16'(4 * s), 0);
  end

  // ========================================================================
  // Commit at an armed target
  // ========================================================================
  env.pos_sfn  = 3;
  env.pos_slot = 4;
  env.apb.wr(REG_ROLE, (1 << ROLE_ROOT) | (1 << ROLE_UL_EN));
  env.apb.wr(REG_CFG_LAYERS, 4);
  env.apb.wr(REG_CFG_PRB, 32'h0004_0000);
  env.apb.wr(REG_CFG_BUNDLE, regs_bundle_word(2, 4, 0, 3));
  env.apb.wr(REG_CFG_ID, 32'h5A);
  env.apb.wr(REG_COMMIT, 32'h8000_0000 | (5 << 10) | 3);
  regs_expect_read(REG_STATUS, 32'h100, "STATUS armed");
  regs_expect_read(REG_COMMIT, 32'h8000_0000 | (5 << 10) | 3, "COMMIT armed");
  env.apb.wr(REG_SCHED_BASE + 16'(4 * 4), 32'h1);
  env.apb.wr(REG_SCHED_BASE + 16'(4 * 5), 32'h1);
  env.sched_copy[4] = 1;
  env.sched_copy[5] = 1;
  regs_one_re(3, 4, 0);
  repeat (100) @(posedge u_harness.clk);
  regs_expect_read(REG_ACTIVE_OFS + REG_CFG_LAYERS, 32'h10, "ACTIVE K before the target slot");
  regs_expect_read(REG_STATUS, 32'h100, "STATUS armed before the target slot");
  regs_one_re(3, 5, 0);
  repeat (100) @(posedge u_harness.clk);
  regs_expect_read(REG_ACTIVE_OFS + REG_CFG_LAYERS, 32'h4, "ACTIVE K after the commit");
  regs_expect_read(REG_ACTIVE_OFS + REG_CFG_BUNDLE, regs_bundle_word(2, 4, 0, 3),
              "ACTIVE CFG_BUNDLE after the commit");
  regs_expect_read(REG_ACTIVE_OFS + REG_CFG_ID, 32'h5A, "ACTIVE CFG_ID after the commit");
  regs_expect_read(REG_STATUS, 32'h0, "STATUS after the commit");
  regs_expect_read(REG_COMMIT, (5 << 10) | 3, "COMMIT after the commit");
  env.apb.rd(REG_ERR, v);
  if (!v[ERR_COMMIT]) env.fail("ERR.COMMIT not set by the commit");
  if (v[ERR_CFG_ILLEGAL]) env.fail("ERR.CFG_ILLEGAL set by a legal commit");

  // ==========================================================================
  // Commit naming the slot in progress: refused at the write
  // ==========================================================================
  env.apb.wr(REG_SCHED_BASE + 16'(4 * 6), 32'h1);
  env.sched_copy[6] = 1;
  regs_one_re(3, 6, 0);
  repeat (100) @(posedge u_harness.clk);
  env.apb.wr(REG_ERR, 32'hFFFF_FFFF);
  env.apb.wr(REG_CFG_LAYERS, 8);
  env.apb.wr(REG_COMMIT, 32'h8000_0000 | (6 << 10) | 3);
  env.apb.rd(REG_COMMIT, v);
  if (v[31]) env.fail("armed bit set by a commit naming the slot in progress");
  regs_expect_read(REG_STATUS, 32'h0, "STATUS after a late commit");
  env.apb.rd(REG_ERR, v);
  if (!v[ERR_CFG_LATE]) env.fail($sformatf("ERR 0x%06x lacks CFG_LATE after a late commit", v));
  if (v[ERR_COMMIT]) env.fail("ERR.COMMIT set by a late commit");
  env.drv.send_re(make_tag(12, 3, 6, 0), 1'b0);
  repeat (100) @(posedge u_harness.clk);
  regs_expect_read(REG_ACTIVE_OFS + REG_CFG_LAYERS, 32'h4, "ACTIVE K after a late commit");
  env.apb.wr(REG_CFG_LAYERS, 4);
  env.pos_slot = 7;

  // ========================================================================
  // Illegal commits: the active set stays, CFG_ILLEGAL is set
  // ========================================================================
  for (int c = 0; c < 10; c++) begin
    automatic bit [31:0] layers = 4;
    automatic bit [31:0] prb = 32'h0004_0000;
    automatic bit [31:0] bundle = regs_bundle_word(2, 4, 0, 3);
    string what;
    case (c)
      0: begin
        layers = 0;
        what   = "K = 0";
      end
      1: begin
        layers = NKR_LAYERS + 1;
        what   = "K above NKR_LAYERS";
      end
      2: begin
        layers = 13;
        prb = 32'h0001_0000;
        bundle = regs_bundle_word(1, 4, 0, 3);
        what = "K above 12 min(P, count)";
      end
      3: begin
        bundle = regs_bundle_word(2, 3, 0, 3);
        what   = "L = 3";
      end
      4: begin
        bundle = regs_bundle_word(3, 4, 0, 3);
        what   = "P = 3";
      end
      5: begin
        bundle = regs_bundle_word(2, 4, 0, 0);
        what   = "F = 0";
      end
      6: begin
        bundle = regs_bundle_word(2, 4, 0, 7);
        what   = "F = 7";
      end
      7: begin
        prb  = 32'h0000_0000;
        what = "count = 0";
      end
      8: begin
        prb  = 32'(NKR_PRBS - 2) | (4 << 16);
        what = "first + count above NKR_PRBS";
      end
      default: begin
        prb = 32'(NKR_PRBS / 2 + 1) << 16;
        bundle = regs_bundle_word(1, 4, 0, 3);
        what = "bundles above NKR_BUNDLES";
      end
    endcase
    env.apb.wr(REG_ERR, 32'hFFFF_FFFF);
    env.apb.wr(REG_CFG_LAYERS, layers);
    env.apb.wr(REG_CFG_PRB, prb);
    env.apb.wr(REG_CFG_BUNDLE, bundle);
    regs_commit_next(errs);
    env.note($sformatf("illegal commit (%s): ERR 0x%06x", what, errs));
    if (!errs[ERR_CFG_ILLEGAL]) env.fail($sformatf("illegal commit (%s) not flagged", what));
    if (errs[ERR_COMMIT]) env.fail($sformatf("illegal commit (%s) flagged as taken", what));
    regs_expect_read(REG_ACTIVE_OFS + REG_CFG_LAYERS, 32'h4, {"ACTIVE K after illegal ", what});
    regs_expect_read(REG_ACTIVE_OFS + REG_CFG_PRB, 32'h0004_0000, {"ACTIVE PRB after illegal ", what});
    env.apb.rd(REG_COMMIT, v);
    if (v[31]) env.fail($sformatf("armed bit still set after illegal commit (%s)", what));
  end
  env.apb.wr(REG_CFG_LAYERS, 4);
  env.apb.wr(REG_CFG_PRB, 32'h0004_0000);
  env.apb.wr(REG_CFG_BUNDLE, regs_bundle_word(2, 4, 0, 3));

  // ========================================================================
  // Sticky errors, W1C and the interrupt
  // ========================================================================
  // The last illegal commit set CFG_ILLEGAL and its data RE, before any
  // pilot of its slot, NO_WEIGHTS
  env.apb.rd(REG_ERR, v);
  if (!v[ERR_NO_WEIGHTS]) env.fail($sformatf("ERR 0x%06x lacks NO_WEIGHTS", v));
  if (!v[ERR_CFG_ILLEGAL]) env.fail($sformatf("ERR 0x%06x lacks CFG_ILLEGAL", v));
  env.apb.wr(REG_ERR, 32'h0);
  regs_expect_read(REG_ERR, v, "ERR after writing zero");

  // The interrupt follows an enabled bit
  w = 32'(1 << ERR_CFG_ILLEGAL) | 32'(1 << ERR_FIFO_OVF) | 32'(1 << ERR_STALE_EPOCH);
  env.apb.wr(REG_IRQ_EN, w);
  regs_expect_read(REG_IRQ_STATUS, v & w, "IRQ_STATUS");
  repeat (20) @(posedge u_harness.clk);
  if (u_harness.vchip[0].irq !== 1'(v[ERR_CFG_ILLEGAL])) begin
    env.fail("irq does not follow the enabled CFG_ILLEGAL bit");
  end
  env.apb.wr(REG_ERR, 32'(1 << ERR_CFG_ILLEGAL));
  regs_expect_read(REG_ERR, v & ~32'(1 << ERR_CFG_ILLEGAL), "ERR after clearing CFG_ILLEGAL");
  repeat (20) @(posedge u_harness.clk);
  if (u_harness.vchip[0].irq !== 1'b0) env.fail("irq high after the enabled error was cleared");
  regs_expect_read(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing");

  // ========================================================================
  // Counters, power meter and saturation counters from traffic
  // ========================================================================
  env.sc.k = 4;
  env.sc.prb_count = 2;
  env.sc.sat_ant = 2;
  env.sc.sat_count = 2;
  env.sc.data_sat = 1;
  env.load_pilots(0, 24);
  env.run_next_slot(pilot_data, 0, 1);
  regs_one_re(env.pos_sfn, env.pos_slot, 0);
  env.advance_slot();
  env.drain();
  for (int n = 0; n < 3; n++) begin
    env.check_counter(n, "after traffic");
    env.check_counter(n, "read twice");
  end
  env.apb.wr(REG_CNT_BASE + 16'(4 * CNT_UL_RE_IN), 32'h1);
  regs_expect_read(REG_CNT_BASE + 16'(4 * CNT_UL_RE_IN), 0, "UL_RE_IN after a write");
  env.check_counter(CNT_BUNDLE_OK, "BUNDLE_OK");

  // The meter of the last complete symbol, the pilot symbol before it
  env.apb.rd(REG_PWR_SYM, v);
  if (nkr_dpi_model_power(env.model, int'(v[18:0]), sum, count) == 0) begin
    env.fail($sformatf("PWR_SYM names symbol 0x%05x, which the model did not see", v[18:0]));
  end else begin
    regs_expect_read(REG_PWR_LO, sum[31:0], "PWR_LO");
    regs_expect_read(REG_PWR_HI, 32'(sum[47:32]), "PWR_HI");
    regs_expect_read(REG_PWR_COUNT, count, "PWR_COUNT");
  end
  for (int a = 0; a < 6; a++) begin
    automatic longint e = nkr_dpi_model_reg(env.model, 'h800 + 4 * a);
    regs_expect_read(REG_SAT_BASE + 16'(4 * a), 32'(e), $sformatf("SAT %0d", a));
  end
  env.apb.wr(REG_SAT_BASE + 16'(4 * 2), 32'h0);
  regs_expect_read(REG_SAT_BASE + 16'(4 * 2), 0, "SAT 2 after a write");
  regs_expect_read(REG_CNT_BASE + 16'(4 * CNT_STALE_EPOCH), 0, "STALE_EPOCH counter of one chip");

  // ========================================================================
  // Downlink saturation counters
  // ========================================================================
  // A downlink symbol near full scale on the last generation, with the
  // calibration of the first four antennas near 2 + 2j
  dl_lo = env.sc.prb_first * 12;
  dl_hi = (env.sc.prb_first + env.sc.prb_count) * 12;
  env.apb.wr(REG_ROLE, DL_ROLE);
  for (int a = 0; a < 4; a++) env.apb.wr(REG_CAL_BASE + 16'(4 * a), 32'h7FFF_7FFF);
  bench.rms_dbfs = -1.0;
  bench.send_symbol(env.pos_sfn, env.pos_slot, 5, dl_lo, dl_hi);
  bench.drain();
  bench.check_antenna_sat();
  bench.check_counters();
  dl_saturated = 0;
  for (int a = 0; a < NKR_ANTENNAS; a++) begin
    automatic longint e = longint'(nkr_dpi_dl_figure(bench.dl, $sformatf("sat%0d", a)));
    if (e != 0) dl_saturated++;
  end
  if (dl_saturated == 0) env.fail("the downlink model saw no saturated antenna");

  // A read returns the count and leaves it, any write clears it
  bench.check_antenna_sat();
  for (int a = 0; a < 4; a++) begin
    env.apb.rd(REG_DL_SAT_BASE + 16'(4 * a), v);
    env.apb.wr(REG_DL_SAT_BASE + 16'(4 * a), $urandom);
    regs_expect_read(REG_DL_SAT_BASE + 16'(4 * a), 0,
                     $sformatf("DL_SAT %0d after a write (was %0d)", a, v));
  end
  bench.check_antenna_sat();
  bench.finish(0);
endtask
