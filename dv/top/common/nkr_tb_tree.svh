// ============================================================================
// nkr_tb_tree.svh  Tree runs over every chip of the harness
// ============================================================================

`ifndef NKR_TB_TREE_SVH
`define NKR_TB_TREE_SVH

import "DPI-C" function void nkr_dpi_model_merge_timeout(
  input int h,
  input int on
);
import "DPI-C" function int nkr_dpi_model_dl_expect(
  input int h,
  input int gen,
  input int sc,
  input bit [511:0] layers,
  input int antennas
);
import "DPI-C" function int nkr_dpi_model_dl_beat(
  input int h,
  input int beat,
  output bit [511:0] data
);

localparam int TREE_LATENCY_LIMIT = (CHIPS == 1) ? LATENCY_LIMIT : 1229;  // 1.5 us, 2.5 us
localparam int TREE_LINK_LIMIT    = 1400;
localparam int TREE_MAX_BUNDLES   = 280;
localparam int TREE_MODEL_MAX_ANT = 256;
localparam int TREE_BEATS         = NKR_ANTENNAS / 16;

localparam int TREE_ERR_CHILD_TO  = 6;
localparam int TREE_ERR_STALE     = 7;
localparam int TREE_ERR_MERGE_TO  = 8;
localparam int TREE_ERR_LINK_CRC  = 13;
localparam int TREE_ERR_REPLAY    = 14;
localparam int TREE_ERR_LINK_DOWN = 15;
localparam int TREE_ERR_CFG_MISM  = 21;

localparam int TREE_CNT_STALE     = 7;
localparam int TREE_CNT_CRC       = 9;
localparam int TREE_CNT_REPLAY    = 10;
localparam int TREE_CNT_DL_RE_IN  = 11;
localparam int TREE_CNT_DL_RE_OUT = 12;

localparam int TREE_FL_GEN_MISM   = 2;
localparam int TREE_FL_MERGE_TO   = 7;

// ERR bits a clean tree run leaves clear on every chip
localparam int TREE_CLEAR_MASK = (1 << ERR_FRAMING) | (1 << ERR_CFG_ILLEGAL) | (1 << ERR_NO_SLOT) |
    (1 << ERR_BUNDLE_TO) | (1 << TREE_ERR_CHILD_TO) | (1 << TREE_ERR_STALE) |
    (1 << TREE_ERR_MERGE_TO) | (1 << ERR_GEN_MISM) | (1 << TREE_ERR_LINK_CRC) |
    (1 << TREE_ERR_REPLAY) | (1 << TREE_ERR_LINK_DOWN) | (1 << ERR_UL_OVF) | (1 << ERR_FIFO_OVF) |
    (1 << ERR_NO_WEIGHTS) | (1 << TREE_ERR_CFG_MISM) | (1 << ERR_CFG_LATE) | (1 << ERR_PILOT_UNSET);

// Flags of an RE that a tree fault may zero
localparam bit [15:0] TREE_FAULT_FLAGS = (1 << FL_NO_WEIGHTS) | (1 << FL_INVALID) |
    (1 << TREE_FL_GEN_MISM) | (1 << TREE_FL_MERGE_TO);

// ============================================================================
// State of the tree run
// ============================================================================
nkr_apb_driver tree_apb            [CHIPS];
int            tree_block          [CHIPS];
bit            tree_skip           [CHIPS];
int            tree_per            = 1;
int            tree_re_cycles      = RE_CYCLES;
int            tree_drop_chip      = -1;
bit            tree_child_counts   = 1'b1;
bit            tree_model_err      = 1'b1;
int            tree_allowed_child  = 0;
longint        tree_stalls         = 0;
longint        tree_last_beat      = 0;
longint        tree_link_cycles    = -1;
longint        tree_weight_max     = -1;
longint        tree_weight_bundles = 0;
longint        tree_poll_max       = 0;
longint        tree_chip_weight    [CHIPS];
longint        tree_exact_max      = -1;
longint        tree_chip_exact     [CHIPS];
longint        tree_other_out      [CHIPS];
bit [63:0]     tree_digest;
longint        tree_digest_res;
bit            tree_counting       = 1'b0;
int unsigned   tree_error_every    = 0;
event          tree_error_change;
int            tree_symbol_key     = -1;
bit            tree_crc_injected   = 1'b0;

// Root output checked here instead of the one-chip monitor, so that REs hit
// by a fault may leave as flagged zeros
bit            tree_own_monitor    = 1'b0;
bit            tree_may_mark       = 1'b0;
bit            tree_may            [bit [30:0]];
longint        tree_may_count      = 0;
longint        tree_may_flagged    = 0;
longint        tree_merge_expected = 0;

// Root output by slot number: every RE, and those zeroed with INVALID alone,
// with MERGE_TO or with another fault flag
longint        tree_slot_out       [20];
longint        tree_slot_invalid   [20];
longint        tree_slot_merge     [20];
longint        tree_slot_other     [20];

// Bundle polling
bit            tree_poll_on        = 1'b0;
int            tree_pollers        = 0;
longint        tree_poll_base      [CHIPS];
int            tree_poll_count     [CHIPS];
longint        tree_seen           [CHIPS][TREE_MAX_BUNDLES];

// Input skew: a chip with a delay takes every uplink beat that many cycles
// after the root, through a queue of its own
typedef struct {
  longint     at;
  bit [511:0] data;
  bit [95:0]  user;
  bit         last;
} tree_late_beat_t;

int              tree_delay          [CHIPS];
tree_late_beat_t tree_late_q         [CHIPS][$];
longint          tree_late_stalls    = 0;

// Downlink
typedef struct {
  bit [511:0] data;
  bit [47:0]  user;
  bit         last;
} tree_dl_beat_t;

bit            tree_dl_on          = 1'b0;
int            tree_dl_gen         = 0;
tree_dl_beat_t tree_dl_expected    [CHIPS][$];
longint        tree_dl_beats       [CHIPS];
longint        tree_dl_res         [CHIPS];
longint        tree_dl_errors      = 0;
longint        tree_dl_sent        = 0;
longint        tree_dl_sat         = 0;
longint        tree_dl_latency_max = 0;
longint        tree_dl_in_cycle    [$];

// ============================================================================
// Monitors
// ============================================================================
// Output digest of the root, comparable between builds and tests that run
// the same scenario and seed
always @(posedge u_harness.clk) begin
  bit [63:0] h;
  if (tree_counting && u_harness.chip[0].rst_n === 1'b1 &&
      u_harness.chip[0].ul_out_tvalid === 1'b1 && u_harness.chip[0].ul_out_tready === 1'b1) begin
    h = tree_digest;
    for (int w = 0; w < 16; w++)
      h = (h ^ 64'(u_harness.chip[0].ul_out_tdata[32*w+:32])) * 64'h0000_0100_0000_01B3;
    for (int w = 0; w < 10; w++)
      h = (h ^ 64'(u_harness.chip[0].ul_out_tuser[32*w+:32])) * 64'h0000_0100_0000_01B3;
    h = (h ^ 64'({u_harness.chip[0].ul_out_tlast, u_harness.chip[0].ul_out_tuser[323:320]})) *
        64'h0000_0100_0000_01B3;
    tree_digest <= h;
    tree_digest_res <= tree_digest_res + 1;
  end
end

// Only the root may offer uplink output
always @(posedge u_harness.clk) begin
  for (int c = 1; c < CHIPS; c++) begin
    if (tree_counting && u_harness.vchip[c].ul_out_tvalid === 1'b1)
      tree_other_out[c] <= tree_other_out[c] + 1;
  end
end

// Bit-error knob of every SerDes line
for (genvar c = 1; c < CHIPS; c++) begin : g_tree_errors
  initial begin
    forever begin
      @(tree_error_change);
      u_harness.g_link[c].g_child.u_up.error_every   = tree_error_every;
      u_harness.g_link[c].g_child.u_down.error_every = tree_error_every;
    end
  end
end

// Faults on the upward line of each chip
localparam int TREE_LINE_OK      = 0;
localparam int TREE_LINE_DROP    = 1;  // detector frames removed
localparam int TREE_LINE_CORRUPT = 2;  // detector frames fail their CRC

int            tree_line_mode      [CHIPS];
event          tree_fault_change;

for (genvar c = 1; c < CHIPS; c++) begin : g_tree_faults
  initial begin
    forever begin
      @(tree_fault_change);
      u_harness.g_link[c].g_child.u_up.drop_detector    = tree_line_mode[c] == TREE_LINE_DROP;
      u_harness.g_link[c].g_child.u_up.corrupt_detector = tree_line_mode[c] == TREE_LINE_CORRUPT;
    end
  end
end

task automatic tree_line_fault(int c, int mode);
  tree_line_mode[c] = mode;
  if (mode == TREE_LINE_CORRUPT) tree_crc_injected = 1'b1;
  ->tree_fault_change;
endtask

function automatic int tree_parent(int c);
  return (c == 3) ? 1 : 0;
endfunction

// ----------------------------------------------------------------------------
// Root output against the model
// ----------------------------------------------------------------------------
// An RE whose tag was marked while a fault was under way may leave either as
// the model gives it or as zeros with a fault flag. Every other RE must equal
// the model bit for bit.
function automatic void tree_out_re(bit [511:0] d, bit [323:0] u, bit last, longint cycle);
  bit [511:0] ed;
  bit [323:0] eu;
  int elast, mask, zeroed, k;
  longint entered;
  bit flagged_zero;

  if (nkr_dpi_model_ul_pop(env.model, ed, eu, elast, mask, zeroed, k) == 0) begin
    env.sb.report($sformatf("output with no expected RE: %s", env.sb.decode(d, u, 32'(last))));
    return;
  end
  entered = env.sb.in_cycle.size() > 0 ? env.sb.in_cycle.pop_front() : cycle;
  env.sb.checked++;
  env.sb.flags_seen |= u[51:36];

  flagged_zero = d == '0 && u[35:32] == 4'd0 && (u[51:36] & TREE_FAULT_FLAGS) != 0;
  if (env.sb.same(d, u, last, ed, eu, elast, mask)) begin
    nkr_dpi_model_measure(env.model, d, u);
  end else if (tree_may.exists(eu[30:0]) && u[30:0] == eu[30:0] && last == 1'(elast) &&
               flagged_zero) begin
    tree_may_flagged++;
  end else begin
    env.sb.report($sformatf("RE %0d mismatch\n  got      %s\n  expected %s",
                            env.sb.checked - 1, env.sb.decode(d, u, 32'(last)),
                            env.sb.decode(ed, eu, elast)));
  end
  if (cycle - entered > env.sb.latency_max) env.sb.latency_max = cycle - entered;
  env.sb.latency_sum += cycle - entered;
endfunction

task automatic tree_out_monitor();
  forever begin
    @(posedge u_harness.clk);
    if (u_harness.vchip[0].rst_n === 1'b1 && u_harness.vchip[0].ul_out_tvalid === 1'b1 &&
        u_harness.vchip[0].ul_out_tready === 1'b1) begin
      tree_out_re(u_harness.vchip[0].ul_out_tdata, u_harness.vchip[0].ul_out_tuser,
                  u_harness.vchip[0].ul_out_tlast, u_harness.vchip[0].cycle);
    end
  end
endtask

// Root output counted by slot and fault flags, beside the scoreboard
task automatic tree_tally_monitor();
  bit [15:0] fault;
  int slot;
  for (int s = 0; s < 20; s++) begin
    tree_slot_out[s]     = 0;
    tree_slot_invalid[s] = 0;
    tree_slot_merge[s]   = 0;
    tree_slot_other[s]   = 0;
  end
  forever begin
    @(posedge u_harness.clk);
    if (u_harness.vchip[0].rst_n !== 1'b1 || u_harness.vchip[0].ul_out_tvalid !== 1'b1 ||
        u_harness.vchip[0].ul_out_tready !== 1'b1)
      continue;
    slot = int'(u_harness.vchip[0].ul_out_tuser[8:4]);
    if (slot >= 20) continue;
    fault = u_harness.vchip[0].ul_out_tuser[51:36] & TREE_FAULT_FLAGS;
    tree_slot_out[slot]++;
    if (fault == 16'(1 << FL_INVALID) && u_harness.vchip[0].ul_out_tdata == '0)
      tree_slot_invalid[slot]++;
    else if (fault[TREE_FL_MERGE_TO]) tree_slot_merge[slot]++;
    else if (fault != 0) tree_slot_other[slot]++;
  end
endtask

// ----------------------------------------------------------------------------
// Downlink output of every chip against the model of the whole array
// ----------------------------------------------------------------------------
task automatic tree_dl_monitor();
  tree_dl_beat_t e;
  longint took;
  forever begin
    @(posedge u_harness.clk);
    for (int c = 0; c < CHIPS; c++) begin
      if (!tree_dl_on || u_harness.vchip[c].rst_n !== 1'b1 ||
          u_harness.vchip[c].dl_out_tvalid !== 1'b1 || u_harness.vchip[c].dl_out_tready !== 1'b1)
        continue;
      tree_dl_beats[c]++;
      if (u_harness.vchip[c].dl_out_tlast === 1'b1) begin
        tree_dl_res[c]++;
        if (c == 0 && tree_dl_in_cycle.size() > 0) begin
          took = u_harness.vchip[0].cycle - tree_dl_in_cycle.pop_front();
          if (took > tree_dl_latency_max) tree_dl_latency_max = took;
        end
      end
      if (tree_dl_expected[c].size() == 0) begin
        tree_dl_errors++;
        if (tree_dl_errors <= 10)
          $display("FAIL %s: chip %0d DL beat with no expected beat, tuser %012x", env.name, c,
                   u_harness.vchip[c].dl_out_tuser);
        continue;
      end
      e = tree_dl_expected[c].pop_front();
      if (u_harness.vchip[c].dl_out_tdata !== e.data || u_harness.vchip[c].dl_out_tuser !== e.user ||
          u_harness.vchip[c].dl_out_tlast !== e.last) begin
        tree_dl_errors++;
        if (tree_dl_errors <= 10) begin
          $display("FAIL %s: chip %0d DL beat mismatch, tuser %012x last %0d, expected %012x %0d",
                   env.name, c, u_harness.vchip[c].dl_out_tuser, u_harness.vchip[c].dl_out_tlast,
                   e.user, e.last);
          for (int i = 0; i < 16; i++) begin
            if (u_harness.vchip[c].dl_out_tdata[32*i+:32] !== e.data[32*i+:32])
              $display("    lane %0d got %08x expected %08x", i,
                       u_harness.vchip[c].dl_out_tdata[32*i+:32], e.data[32*i+:32]);
          end
        end
      end
    end
  end
endtask

// ============================================================================
// Start
// ============================================================================
function automatic int tree_role(int c);
  if (CHIPS == 1) return 'h301;
  if (CHIPS == 2) return (c == 0) ? 'h305 : 'h302;
  return (c == 0) ? 'h30D : (c == 1) ? 'h306 : 'h302;
endfunction

task automatic tree_idle();
  for (int c = 0; c < CHIPS; c++) begin
    if (tree_delay[c] > 0) continue;
    u_harness.vchip[c].ul_in_tvalid = 1'b0;
    u_harness.vchip[c].ul_in_tlast  = 1'($urandom);
    for (int w = 0; w < 16; w++) u_harness.vchip[c].ul_in_tdata[32*w+:32] = $urandom;
    for (int w = 0; w < 3; w++) u_harness.vchip[c].ul_in_tuser[32*w+:32] = $urandom;
  end
endtask

task automatic tree_reset_all(bit value);
  for (int c = 0; c < CHIPS; c++) u_harness.vchip[c].rst_n = value;
endtask

task automatic tree_preset_all(bit value);
  for (int c = 0; c < CHIPS; c++) u_harness.vchip[c].presetn = value;
endtask

// One environment and model of all the tree's antennas on the root, and an
// APB driver with a model of its own on every other chip
task automatic tree_start(string name, longint max_cycles);
  int waited = 0;
  bit ready;

  if (CHIPS * NKR_ANTENNAS > TREE_MODEL_MAX_ANT) begin
    $display("FAIL %s: the model holds at most %0d antennas, the tree has %0d", name,
             TREE_MODEL_MAX_ANT, CHIPS * NKR_ANTENNAS);
    $finish;
  end
  env = new(name, u_harness.vchip[0], CHIPS * NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS);
  env.max_cycles = max_cycles;
  if ($value$plusargs("re_cycles=%d", tree_re_cycles))
    env.note($sformatf("one RE every %0d cycles", tree_re_cycles));
  tree_apb[0] = env.apb;
  for (int c = 1; c < CHIPS; c++)
    tree_apb[c] = new(u_harness.vchip[c], nkr_dpi_model_new(NKR_ANTENNAS, NKR_LAYERS, NKR_PRBS));
  for (int c = 0; c < CHIPS; c++) begin
    tree_block[c] = c;
    tree_skip[c] = 1'b0;
    tree_apb[c].idle();
    u_harness.vchip[c].ul_out_tready = 1'b1;
    u_harness.vchip[c].dl_in_tvalid  = 1'b0;
    u_harness.vchip[c].dl_in_tdata   = '0;
    u_harness.vchip[c].dl_in_tuser   = '0;
    u_harness.vchip[c].dl_in_tlast   = 1'b0;
    u_harness.vchip[c].dl_out_tready = 1'b1;
  end
  tree_idle();

  // Power-up of every chip together
  fork
    repeat (4) @(posedge u_harness.clk);
    repeat (4) @(posedge u_harness.pclk);
  join
  @(negedge u_harness.clk);
  tree_reset_all(1'b0);
  tree_preset_all(1'b0);
  fork
    env.watchdog();
    tree_dl_monitor();
  join_none
  if (tree_own_monitor) begin
    fork
      tree_out_monitor();
    join_none
  end else begin
    fork
      env.omon.run();
    join_none
  end
  repeat ($urandom_range(8, 3)) @(posedge u_harness.pclk);
  repeat ($urandom_range(12, 4)) @(posedge u_harness.clk);
  @(negedge u_harness.clk);
  tree_reset_all(1'b1);
  @(negedge u_harness.pclk);
  tree_preset_all(1'b1);
  do begin
    @(posedge u_harness.clk);
    waited++;
    ready = 1'b1;
    for (int c = 0; c < CHIPS; c++) if (u_harness.vchip[c].ul_in_tready !== 1'b1) ready = 1'b0;
  end while (!ready && waited < 1000);
  if (!ready) env.fail("ul_in_tready not high on every chip 1000 cycles after the core reset");
  tree_counting = 1'b1;
endtask

// STATUS of the listed chips polled until every enabled port is up
task automatic tree_wait_links(bit chips[CHIPS], longint limit, output bit up,
                               output longint took);
  bit [31:0] status;
  longint t0 = u_harness.vchip[0].cycle;
  do begin
    took = u_harness.vchip[0].cycle - t0;
    up = 1'b1;
    for (int c = 0; c < CHIPS; c++) begin
      if (!chips[c]) continue;
      tree_apb[c].rd(REG_STATUS, status);
      if ((status & 7) != ((tree_role(c) >> 1) & 7)) up = 1'b0;
    end
  end while (!up && u_harness.vchip[0].cycle - t0 < limit);
endtask

// ROLE on every chip, then STATUS polled until every enabled port is up
task automatic tree_link_up();
  bit [31:0] status;
  bit all[CHIPS];
  bit up;
  longint took;

  for (int c = 0; c < CHIPS; c++) all[c] = 1'b1;
  for (int c = 0; c < CHIPS; c++) tree_apb[c].wr(REG_ROLE, tree_role(c));
  tree_wait_links(all, 10000, up, took);
  tree_link_cycles = took;
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_STATUS, status);
    env.note($sformatf("chip %0d ROLE %03x STATUS %03x", c, tree_role(c), status));
  end
  if (!up) begin
    env.fail("tree links not up within 10000 cycles of the first ROLE write");
  end else if (took > longint'(TREE_LINK_LIMIT)) begin
    env.fail($sformatf("tree links up only %0d cycles after the first ROLE write, limit %0d",
                       took, TREE_LINK_LIMIT));
  end
endtask

// ============================================================================
// Configuration on every chip
// ============================================================================
task automatic tree_wr(input bit [15:0] addr, input bit [31:0] data);
  for (int c = 0; c < CHIPS; c++) tree_apb[c].wr(addr, data);
endtask

task automatic tree_configure(int at_sfn, int at_slot);
  env.sc.apply_gen(env.gen);
  nkr_dpi_gen_new_slot(env.gen);
  env.f_used = env.sc.f != 0 ? env.sc.f : nkr_dpi_f_rule(nkr_dpi_gen_get(env.gen, "pilot_power"));
  for (int l = 0; l < 16; l++) nkr_dpi_model_exclude(env.model, l, 0);
  tree_wr(REG_CFG_LAYERS, env.sc.k);
  tree_wr(REG_CFG_PRB, env.sc.prb_first | (env.sc.prb_count << 16));
  tree_wr(REG_CFG_BUNDLE, env.bundle_reg(env.f_used));
  tree_wr(REG_CFG_GAIN, env.sc.gain_ref);
  tree_wr(REG_CFG_FLOOR, env.sc.floor_code);
  tree_wr(REG_CFG_ZF_TH, env.sc.zf_th);
  tree_wr(REG_CFG_MM_TH, env.sc.mm_th);
  tree_wr(REG_CFG_ID, env.sc.cfg_id);
  tree_wr(REG_CFG_BTO, env.sc.bto);
  tree_wr(REG_CFG_CTO, env.sc.cto);
  tree_wr(REG_CFG_MTO, env.sc.mto);
  tree_wr(REG_COMMIT, 32'h8000_0000 | (at_slot << 10) | at_sfn);
  env.note($sformatf("sfn %0d slot %0d: %s, F %0d", at_sfn, at_slot, env.sc.describe(),
                     env.f_used));
endtask

// CFG_BTO, CFG_CTO and CFG_MTO kept at the values they reset to, which every
// chip must share
task automatic tree_reset_timeouts();
  bit [15:0] addr[3] = '{REG_CFG_BTO, REG_CFG_CTO, REG_CFG_MTO};
  bit [31:0] v, root[3];
  for (int i = 0; i < 3; i++) begin
    tree_apb[0].rd(addr[i], root[i]);
    for (int c = 1; c < CHIPS; c++) begin
      tree_apb[c].rd(addr[i], v);
      if (v != root[i])
        env.fail($sformatf("chip %0d register 0x%04x resets to %0d, the root's to %0d", c,
                           addr[i], v, root[i]));
    end
  end
  env.sc.bto = int'(root[0]);
  env.sc.cto = int'(root[1]);
  env.sc.mto = int'(root[2]);
  env.note($sformatf("reset timeouts: CFG_BTO %0d, CFG_CTO %0d, CFG_MTO %0d", env.sc.bto,
                     env.sc.cto, env.sc.mto));
endtask

task automatic tree_schedule(int at_slot, int classes[14]);
  int v = 0;
  for (int y = 0; y < 14; y++) v |= (classes[y] & 3) << (2 * y);
  tree_wr(REG_SCHED_BASE + 16'(4 * at_slot), v);
  env.sched_copy[at_slot] = v;
endtask

task automatic tree_pilots_of(int c, int sc_lo, int sc_hi);
  for (int s = sc_lo; s < sc_hi; s++)
    tree_apb[c].wr(REG_PILOT_BASE + 16'(4 * s), nkr_dpi_gen_pilot(env.gen, s));
endtask

// Every chip's table written at the same time. The outer fork keeps the
// wait to these writers, not the monitors that the test has started.
task automatic tree_pilots(int sc_lo, int sc_hi);
  fork
    begin
      for (int c = 0; c < CHIPS; c++) begin
        automatic int chip = c;
        fork
          tree_pilots_of(chip, sc_lo, sc_hi);
        join_none
      end
      wait fork;
    end
  join
endtask

// ============================================================================
// Traffic
// ============================================================================
// Every chip takes its own block of beats of the RE in the same cycles. The
// model takes the whole RE in array order, whatever the blocks. A chip in
// tree_skip gets no beat, so a data RE leaves the root incomplete.
task automatic tree_send_re(input bit [30:0] tag, input bit pilot);
  bit [511:0] data[16];
  bit [95:0] user;
  int n, queued, period, cycles;
  int next[CHIPS];
  int late[CHIPS];
  bit busy;
  bit incomplete = 1'b0;
  longint last_beat = 0;

  n = nkr_dpi_gen_re(env.gen, int'(tag), int'(pilot), user);
  tree_per = n / CHIPS;
  period = (tree_per > tree_re_cycles) ? tree_per : tree_re_cycles;
  for (int b = 0; b < n; b++) nkr_dpi_gen_beat(env.gen, b, data[b]);
  for (int c = 1; c < CHIPS; c++) if (tree_skip[c]) incomplete = 1'b1;
  if (!pilot && tree_may_mark) begin
    tree_may[tag] = 1'b1;
    tree_may_count++;
  end
  if (!pilot && incomplete) tree_merge_expected++;
  queued = nkr_dpi_model_ul_pending(env.model);
  nkr_dpi_model_merge_timeout(env.model, int'(!pilot && incomplete));
  for (int b = 0; b < n; b++)
    nkr_dpi_model_ul_beat(env.model, data[b], user, int'(b == n - 1));
  nkr_dpi_model_merge_timeout(env.model, 0);

  for (int c = 0; c < CHIPS; c++)
    next[c] = ((pilot && c == tree_drop_chip) || tree_skip[c]) ? tree_per : 0;
  for (int c = 0; c < CHIPS; c++) begin
    late[c] = tree_per;
    if (tree_delay[c] > 0) begin
      late[c] = next[c];
      next[c] = tree_per;
    end
  end
  cycles = 0;
  do begin
    @(negedge u_harness.clk);
    for (int c = 0; c < CHIPS; c++) begin
      if (late[c] < tree_per) begin
        tree_late_q[c].push_back('{u_harness.vchip[0].cycle + longint'(tree_delay[c]),
                                   data[tree_block[c]*tree_per+late[c]], user,
                                   late[c] == tree_per - 1});
        late[c]++;
      end
      if (tree_delay[c] > 0) continue;
      u_harness.vchip[c].ul_in_tvalid = (next[c] < tree_per);
      if (next[c] < tree_per) begin
        u_harness.vchip[c].ul_in_tdata = data[tree_block[c]*tree_per+next[c]];
        u_harness.vchip[c].ul_in_tuser = user;
        u_harness.vchip[c].ul_in_tlast = (next[c] == tree_per - 1);
      end
    end
    @(posedge u_harness.clk);
    cycles++;
    busy = 1'b0;
    for (int c = 0; c < CHIPS; c++) begin
      if (next[c] < tree_per) begin
        if (u_harness.vchip[c].ul_in_tready === 1'b1) begin
          next[c]++;
          if (next[c] == tree_per) last_beat = u_harness.vchip[0].cycle;
        end else begin
          tree_stalls++;
        end
      end
      if (next[c] < tree_per || late[c] < tree_per) busy = 1'b1;
    end
  end while (busy);

  tree_last_beat = last_beat;
  if (nkr_dpi_model_ul_pending(env.model) > queued) env.sb.input_re(last_beat);

  // Idle only in a gap, so that REs of one beat a chip keep the line rate
  if (cycles < period) begin
    @(negedge u_harness.clk);
    tree_idle();
    repeat (period - cycles - 1) @(negedge u_harness.clk);
  end
endtask

// Beats of a delayed chip, each in the cycle its queue entry names. The
// input is never stalled out of reset, so a beat not taken is counted as a
// stall and dropped.
task automatic tree_late_driver(int c);
  tree_late_beat_t e;
  bit offered;
  forever begin
    @(negedge u_harness.clk);
    offered = tree_late_q[c].size() > 0 && tree_late_q[c][0].at <= u_harness.vchip[c].cycle;
    if (offered) begin
      e = tree_late_q[c].pop_front();
      u_harness.vchip[c].ul_in_tvalid = 1'b1;
      u_harness.vchip[c].ul_in_tdata  = e.data;
      u_harness.vchip[c].ul_in_tuser  = e.user;
      u_harness.vchip[c].ul_in_tlast  = e.last;
    end else begin
      u_harness.vchip[c].ul_in_tvalid = 1'b0;
      u_harness.vchip[c].ul_in_tlast  = 1'($urandom);
      for (int w = 0; w < 16; w++) u_harness.vchip[c].ul_in_tdata[32*w+:32] = $urandom;
    end
    @(posedge u_harness.clk);
    if (offered && u_harness.vchip[c].ul_in_tready !== 1'b1) begin
      tree_late_stalls++;
      tree_stalls++;
    end
  end
endtask

// Delays every later uplink beat of chip c by the given cycles
task automatic tree_set_delay(int c, int cycles);
  if (c == 0 || c >= CHIPS) begin
    env.fail($sformatf("chip %0d cannot take a delay", c));
    return;
  end
  if (tree_delay[c] == 0 && cycles > 0) begin
    fork
      tree_late_driver(c);
    join_none
  end
  tree_delay[c] = cycles;
endtask

// BUNDLE_OK, or another bundle counter, of one chip read back to back while
// a pilot symbol runs
task automatic tree_poll(int c, int counter = CNT_BUNDLE_OK);
  bit [31:0] v;
  longint read_start, previous;
  tree_pollers++;
  previous = u_harness.vchip[0].cycle;
  while (tree_poll_on) begin
    read_start = u_harness.vchip[0].cycle;
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * counter), v);
    while (longint'(tree_poll_count[c]) < longint'(v) - tree_poll_base[c] &&
           tree_poll_count[c] < TREE_MAX_BUNDLES) begin
      tree_seen[c][tree_poll_count[c]] = u_harness.vchip[0].cycle;
      tree_poll_count[c]++;
      if (u_harness.vchip[0].cycle - previous > tree_poll_max)
        tree_poll_max = u_harness.vchip[0].cycle - previous;
    end
    previous = read_start;
  end
  tree_pollers--;
endtask

// Weight-ready time of every bundle of a pilot symbol on every chip, from the
// last beat of the bundle's last pilot RE at the chip's input to the weight
// store's write that makes it valid there, as the chip's bound monitor saw
// them. The polled figure runs to the BUNDLE_OK read that counts the bundle
// on the last chip, high by at most the poll interval.
task automatic tree_timed_pilot(int at_sfn, int at_slot, int sym, int sc_lo, int sc_hi, int len);
  longint t0 = u_harness.vchip[0].cycle;
  int bundles = env.bundle_count();
  longint pilot_end[] = new[bundles];
  bit [31:0] v;
  bit done;

  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), v);
    tree_poll_base[c] = longint'(v);
    tree_poll_count[c] = 0;
  end
  tree_poll_on = 1'b1;
  for (int c = 0; c < CHIPS; c++) begin
    automatic int chip = c;
    fork
      tree_poll(chip);
    join_none
  end

  for (int s = sc_lo; s < sc_hi; s++) begin
    tree_send_re(make_tag(s, at_sfn, at_slot, sym), 1'b1);
    pilot_end[env.bundle_of(s)] = tree_last_beat;
  end
  @(negedge u_harness.clk);
  tree_idle();

  do begin
    @(posedge u_harness.clk);
    done = 1'b1;
    for (int c = 0; c < CHIPS; c++) if (tree_poll_count[c] < bundles) done = 1'b0;
  end while (!done && u_harness.vchip[0].cycle - t0 < longint'(len) - 200);
  tree_poll_on = 1'b0;
  while (tree_pollers > 0) @(posedge u_harness.clk);

  for (int b = 0; b < bundles; b++) begin
    longint ready = -1;
    for (int c = 0; c < CHIPS; c++) begin
      if (tree_poll_count[c] <= b) begin
        env.fail($sformatf("sfn %0d slot %0d symbol %0d: bundle %0d not counted valid on chip %0d",
                           at_sfn, at_slot, sym, b, c));
      end else if (tree_seen[c][b] - pilot_end[b] > ready) begin
        ready = tree_seen[c][b] - pilot_end[b];
      end
    end
    for (int c = 0; c < CHIPS; c++) begin
      if (tree_poll_count[c] > b && tree_seen[c][b] - pilot_end[b] > tree_chip_weight[c])
        tree_chip_weight[c] = tree_seen[c][b] - pilot_end[b];
    end
    if (ready < 0) continue;
    tree_weight_bundles++;
    if (ready > tree_weight_max) tree_weight_max = ready;

    // Exact figure of every chip that counted the bundle
    for (int c = 0; c < CHIPS; c++) begin
      longint at = u_harness.vchip[c].ready_at[b];
      longint from = u_harness.vchip[c].ready_from[b];
      if (tree_poll_count[c] <= b) continue;
      if (at < t0 || from < t0 || from > pilot_end[b] + longint'(tree_delay[c])) begin
        env.fail($sformatf("sfn %0d slot %0d symbol %0d: bundle %0d has no exact weight-ready time on chip %0d (monitor %0d to %0d, last pilot beat %0d)",
                           at_sfn, at_slot, sym, b, c, from, at, pilot_end[b]));
        continue;
      end
      if (at - from > tree_chip_exact[c]) tree_chip_exact[c] = at - from;
      if (at - from > tree_exact_max) tree_exact_max = at - from;
      if ($test$plusargs("verbose")) begin
        env.note($sformatf("bundle %0d chip %0d weight ready %0d, polled %0d", b, c, at - from,
                           tree_seen[c][b] - pilot_end[b]));
      end
    end
  end
endtask

task automatic tree_run_symbol(int at_sfn, int at_slot, int sym, int sc_lo, int sc_hi);
  longint t0 = u_harness.vchip[0].cycle;
  bit pilot = env.class_of(at_slot, sym) == CLASS_PILOT;
  tree_symbol_key = (at_slot << 4) | sym;
  if (pilot && tree_drop_chip < 0) begin
    tree_timed_pilot(at_sfn, at_slot, sym, sc_lo, sc_hi, env.symbol_period);
  end else begin
    for (int s = sc_lo; s < sc_hi; s++) tree_send_re(make_tag(s, at_sfn, at_slot, sym), pilot);
  end
  @(negedge u_harness.clk);
  tree_idle();
  while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);
endtask

// The next slot: configuration armed for it on every chip, its schedule and
// the symbols first_sym to last_sym over the scenario's range
task automatic tree_run_next_slot(int classes[14], int first_sym, int last_sym);
  int lo = env.sc.prb_first * 12;
  int hi = (env.sc.prb_first + env.sc.prb_count) * 12;
  tree_configure(env.pos_sfn, env.pos_slot);
  tree_schedule(env.pos_slot, classes);
  for (int y = first_sym; y <= last_sym; y++) begin
    if (env.class_of(env.pos_slot, y) == CLASS_DATA || env.class_of(env.pos_slot, y) == CLASS_PILOT)
      tree_run_symbol(env.pos_sfn, env.pos_slot, y, lo, hi);
  end
  env.advance_slot();
endtask

// ============================================================================
// Scenario shared by the pair, order and replay tests
// ============================================================================
// Use case 1 form over a short range (pilot on symbol 2, data on 3 to 5),
// MMSE on a Rayleigh channel in even slots and ZF on a correlated one at
// 30 dB condition number in odd slots
task automatic tree_short_setup(int prb_count);
  env.sc.k         = NKR_LAYERS;
  env.sc.l         = 4;
  env.sc.p         = 2;
  env.sc.prb_first = 40;
  env.sc.prb_count = prb_count;
  env.sc.bto       = 4096;
  tree_pilots(env.sc.prb_first * 12, (env.sc.prb_first + prb_count) * 12);
endtask

task automatic tree_short_channel(int i);
  env.sc.chan     = i % 2;
  env.sc.zf       = i % 2;
  env.sc.cond_db  = (i % 2 == 0) ? 0.0 : 30.0;
  env.sc.snr_db   = (i % 2 == 0) ? 20.0 : 30.0;
  env.sc.rms_dbfs = (i % 2 == 0) ? -18.0 : -24.0;
endtask

task automatic tree_short_slots(int prb_count);
  int classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0,
                      0, 0};
  tree_short_setup(prb_count);
  for (int i = 0; i < 2; i++) begin
    tree_short_channel(i);
    env.clear_phase();
    tree_run_next_slot(classes, 2, 5);
    env.drain();
    env.check_accuracy($sformatf("slot %0d", i));
  end
endtask

// ============================================================================
// Faults
// ============================================================================
// A chip after its core reset: ROLE, its links and its pilot table. The
// shadow set, schedule and commit follow with the next slot on every chip.
task automatic tree_rejoin_chip(int c, int sc_lo, int sc_hi, output longint took);
  bit chips[CHIPS];
  bit up;
  longint t0 = u_harness.vchip[0].cycle;
  longint waited;

  while (u_harness.vchip[c].ul_in_tready !== 1'b1) @(posedge u_harness.clk);
  tree_apb[c].wr(REG_ROLE, tree_role(c));
  for (int i = 0; i < CHIPS; i++) chips[i] = (i == c || i == tree_parent(c) || tree_parent(i) == c);
  tree_wait_links(chips, 10000, up, waited);
  took = u_harness.vchip[0].cycle - t0;
  if (!up) env.fail($sformatf("chip %0d links not up again within 10000 cycles", c));
  tree_pilots_of(c, sc_lo, sc_hi);
endtask

// ============================================================================
// Downlink
// ============================================================================
// Layer symbols of one downlink symbol at the root, one RE a beat while
// dl_in_tready allows. Each accepted RE gives every chip the expected beats
// of its own antenna block.
task automatic tree_dl_symbol(int at_sfn, int at_slot, int sym, int sc_lo, int sc_hi, int amplitude);
  bit [511:0] layers;
  bit [511:0] beat;
  bit [30:0] tag;
  int n, sat;
  tree_dl_beat_t e;

  tree_dl_on = 1'b1;
  for (int s = sc_lo; s < sc_hi; s++) begin
    tag = make_tag(s, at_sfn, at_slot, sym);
    for (int l = 0; l < 16; l++) begin
      int re = $urandom_range(2 * amplitude, 0) - amplitude;
      int im = $urandom_range(2 * amplitude, 0) - amplitude;
      layers[32*l+:32] = {16'(im), 16'(re)};
    end
    @(negedge u_harness.clk);
    u_harness.vchip[0].dl_in_tvalid = 1'b1;
    u_harness.vchip[0].dl_in_tdata  = layers;
    u_harness.vchip[0].dl_in_tuser  = {1'b0, tag};
    u_harness.vchip[0].dl_in_tlast  = (s == sc_hi - 1);
    do @(posedge u_harness.clk); while (u_harness.vchip[0].dl_in_tready !== 1'b1);
    tree_dl_sent++;
    tree_dl_in_cycle.push_back(u_harness.vchip[0].cycle);

    n = nkr_dpi_model_dl_expect(env.model, tree_dl_gen, s, layers, CHIPS * NKR_ANTENNAS);
    if (n == 0) begin
      env.fail($sformatf("DL subcarrier %0d: the model holds no valid bundle of generation %05x",
                         s, tree_dl_gen));
      continue;
    end
    for (int c = 0; c < CHIPS; c++) begin
      for (int b = 0; b < TREE_BEATS; b++) begin
        sat = nkr_dpi_model_dl_beat(env.model, tree_block[c] * TREE_BEATS + b, beat);
        e.data = beat;
        e.user = {8'd0, 4'd0, 1'(sat), 3'd0, 1'b0, tag};
        e.last = (b == TREE_BEATS - 1);
        if (sat != 0) tree_dl_sat++;
        tree_dl_expected[c].push_back(e);
      end
    end
  end
  @(negedge u_harness.clk);
  u_harness.vchip[0].dl_in_tvalid = 1'b0;
  u_harness.vchip[0].dl_in_tlast  = 1'b0;
  u_harness.vchip[0].dl_in_tdata  = '0;
endtask

// Every chip's downlink output drained and counted
task automatic tree_dl_drain(int limit);
  longint t0 = u_harness.vchip[0].cycle;
  bit pending;
  bit [31:0] v;
  do begin
    @(posedge u_harness.clk);
    pending = 1'b0;
    for (int c = 0; c < CHIPS; c++) if (tree_dl_expected[c].size() != 0) pending = 1'b1;
  end while (pending && u_harness.vchip[0].cycle - t0 < longint'(limit));
  repeat (64) @(posedge u_harness.clk);
  for (int c = 0; c < CHIPS; c++) begin
    if (tree_dl_expected[c].size() != 0)
      env.fail($sformatf("chip %0d: %0d DL beats missing after %0d cycles", c,
                         tree_dl_expected[c].size(), limit));
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_DL_RE_OUT), v);
    env.note($sformatf("chip %0d DL beats %0d, REs %0d, DL_RE_OUT %0d", c, tree_dl_beats[c],
                       tree_dl_res[c], v));
    if (longint'(v) != tree_dl_sent)
      env.fail($sformatf("chip %0d DL_RE_OUT %0d, expected %0d", c, v, tree_dl_sent));
    if (tree_dl_res[c] != tree_dl_sent)
      env.fail($sformatf("chip %0d gave %0d DL REs for %0d sent", c, tree_dl_res[c],
                         tree_dl_sent));
  end
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_DL_RE_IN), v);
  if (longint'(v) != tree_dl_sent)
    env.fail($sformatf("root DL_RE_IN %0d, expected %0d", v, tree_dl_sent));
  if (tree_dl_errors != 0) env.fail($sformatf("%0d DL beats differ from the model", tree_dl_errors));
endtask

// ============================================================================
// Checks and verdict
// ============================================================================
// Counters and ERR of every chip. Every chip takes every RE and validates
// every bundle, so the model's input and bundle counts hold on each.
task automatic tree_check_chips(int allowed);
  bit [31:0] v, err, crc, replay, status;
  longint crc_sum = 0, replay_sum = 0;
  longint expected_in = longint'(nkr_dpi_model_figure(env.model, "cnt0"));
  longint expected_ok = longint'(nkr_dpi_model_figure(env.model, "cnt3"));
  longint expected_bad = longint'(nkr_dpi_model_figure(env.model, "cnt4"));
  int chip_allowed;

  if (tree_own_monitor) begin
    tree_check_root_counters();
  end else begin
    env.check_stream_counters();
  end
  if (tree_model_err) env.check_err(TREE_CLEAR_MASK & ~allowed);
  for (int c = 0; c < CHIPS; c++) begin
    chip_allowed = allowed | ((c == 0) ? 0 : tree_allowed_child);
    tree_apb[c].rd(REG_ERR, err);
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_CRC), crc);
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_REPLAY), replay);
    tree_apb[c].rd(REG_STATUS, status);
    crc_sum += longint'(crc);
    replay_sum += longint'(replay);
    env.note($sformatf("chip %0d ERR %06x CRC %0d REPLAY %0d STATUS %03x", c, err, crc, replay,
                       status));
    if ((status & 7) != ((tree_role(c) >> 1) & 7))
      env.fail($sformatf("chip %0d STATUS %03x: a tree port is down at the end", c, status));
    if ((err & TREE_CLEAR_MASK & ~chip_allowed) != 0)
      env.fail($sformatf("chip %0d ERR 0x%06x has unexpected bits 0x%06x", c, err,
                         err & TREE_CLEAR_MASK & ~chip_allowed));
    if (c == 0) continue;
    if (tree_other_out[c] != 0)
      env.fail($sformatf("chip %0d offered uplink output in %0d cycles", c, tree_other_out[c]));
    if (tree_apb[c].errors != 0) env.fail($sformatf("chip %0d: %0d APB errors", c, tree_apb[c].errors));
    if (tree_apb[c].slow != 0)
      env.fail($sformatf("chip %0d: %0d APB transfers beyond the bound", c, tree_apb[c].slow));
    if (!tree_child_counts) continue;
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_UL_RE_IN), v);
    if (longint'(v) != expected_in)
      env.fail($sformatf("chip %0d UL_RE_IN %0d, expected %0d", c, v, expected_in));
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), v);
    if (longint'(v) != expected_ok)
      env.fail($sformatf("chip %0d BUNDLE_OK %0d, expected %0d", c, v, expected_ok));
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), v);
    if (longint'(v) != expected_bad)
      env.fail($sformatf("chip %0d BUNDLE_BAD %0d, expected %0d", c, v, expected_bad));
  end
  $display("FIGURES %s: link CRC errors %0d, replays %0d, over all chips", env.name, crc_sum,
           replay_sum);
  if (tree_crc_injected && (crc_sum == 0 || replay_sum == 0))
    env.fail("bit errors were injected but no CRC error or replay was counted");
endtask

// Root counters when faults may flag REs the model gives unflagged
task automatic tree_check_root_counters();
  bit [31:0] v;
  int counters[5] = '{CNT_UL_RE_IN, CNT_UL_RE_OUT, CNT_UL_RE_FLAG, CNT_BUNDLE_OK, CNT_BUNDLE_BAD};
  for (int i = 0; i < 5; i++) begin
    longint expected = longint'(nkr_dpi_model_figure(env.model, $sformatf("cnt%0d", counters[i])));
    if (counters[i] == CNT_UL_RE_FLAG) expected += tree_may_flagged;
    tree_apb[0].rd(REG_CNT_BASE + 16'(4 * counters[i]), v);
    if (longint'(v) != expected)
      env.fail($sformatf("root counter %0d reads %0d, expected %0d", counters[i], v, expected));
  end
endtask

// ERR bits that one chip must show
task automatic tree_expect_err(int c, int bits, string why);
  bit [31:0] err;
  tree_apb[c].rd(REG_ERR, err);
  if ((err & bits) != bits)
    env.fail($sformatf("chip %0d ERR 0x%06x lacks 0x%06x (%s)", c, err, bits & ~err, why));
endtask

// Figures of the tree, then the common verdict. With targets the use case 1
// figures apply: weights within 2 us of the last pilot RE, RE latency within
// 2.5 us of the last input beat (1.5 us on one chip), error and SINR as on a
// chip.
task automatic tree_finish(bit check_targets);
  $display("FIGURES %s: links up %0d cycles after the first ROLE write", env.name,
           tree_link_cycles);
  $display("FIGURES %s: output digest %016x over %0d REs", env.name, tree_digest,
           tree_digest_res);
  if (tree_weight_max >= 0) begin
    string chips = "";
    string polled = "";
    for (int c = 0; c < CHIPS; c++) begin
      chips  = {chips, tree_exact_max < 0 ? " -" : $sformatf(" %0d", tree_chip_exact[c])};
      polled = {polled, $sformatf(" %0d", tree_chip_weight[c])};
    end
    $display("FIGURES %s: weight ready of each chip's counted bundles, worst%s cycles, polled%s cycles",
             env.name, chips, polled);
  end
  if (tree_own_monitor) begin
    $display("FIGURES %s: %0d REs marked under a fault, %0d of them flagged zeros, %0d MERGE_TO REs expected",
             env.name, tree_may_count, tree_may_flagged, tree_merge_expected);
  end
  if (tree_dl_sent > 0) begin
    $display("FIGURES %s: %0d DL REs sent, every chip's beats compared, %0d saturated beats, root DL latency max %0d cycles",
             env.name, tree_dl_sent, tree_dl_sat, tree_dl_latency_max);
  end
  env.weight_ready_max = tree_exact_max;
  env.weight_polled_max = tree_weight_max;
  env.weight_bundles = tree_weight_bundles;
  env.weight_poll_max = tree_poll_max;
  env.drv.stall_cycles = tree_stalls;
  if (check_targets) begin
    // The polled bound decides only where no bundle was timed exactly
    if (tree_exact_max > longint'(WEIGHT_DEADLINE))
      env.fail($sformatf("weights ready %0d cycles after the last pilot RE, above 2 us",
                         tree_exact_max));
    if (tree_exact_max < 0 && tree_weight_max > longint'(WEIGHT_DEADLINE))
      env.fail($sformatf("weights ready within %0d cycles of the last pilot RE by the poll, above 2 us",
                         tree_weight_max));
    if (env.sb.latency_max > longint'(TREE_LATENCY_LIMIT))
      env.fail($sformatf("RE latency %0d cycles above %s", env.sb.latency_max,
                         CHIPS == 1 ? "1.5 us" : "2.5 us"));
  end
  env.finish(1'b0);
endtask

`endif
