// ============================================================================
// tree_child_miss.svh  Child misses a pilot of many one-PRB bundles
// ============================================================================
// builds: a16_l4_c2 a64_l16_c2
// seeds: 1 2
// accept: a64_l16_c2/1 a64_l16_c2/2

`include "nkr_tb_tree.svh"

// Two chips with CFG_BTO, CFG_CTO and CFG_MTO at their reset values run 74
// one-PRB bundles from PRB 0 at K = 12, or NKR_LAYERS where the build has
// fewer (+bundles=<n> sets another count). Every bundle of a pilot that the
// child misses waits CFG_CTO for the child from its own first arrival.
//
// On odd seeds the child gets none of slot 0's pilot REs and both chips get
// its data symbol. Each bundle must be counted bad within CFG_CTO of its
// last pilot beat plus the ready time of interface datasheet section 6.8
// (600 + 42 i cycles for bundle i of a one-PRB pilot), the slot's data REs
// must leave the root as zeros with INVALID alone and none dropped, and slot
// 1, one symbol period after slot 0's data, must be valid and exact on both
// chips.
//
// On even seeds the child is reset 100 cycles into slot 0's pilot and set up
// again, and the pilot of slot 1, three symbol periods later, must be whole
// and exact on both chips.
localparam int MISS_BUNDLES   = 74;
localparam int MISS_READY_T0  = (NKR_ANTENNAS > 64) ? 800 : 600;
localparam int MISS_READY_W   = (NKR_ANTENNAS > 64) ? 76 : 42;
localparam int MISS_SETUP     = 4000;  // cycles kept free for APB setup before a pilot
localparam int MISS_RESET_AT  = 100;
localparam int MISS_RESET_LEN = 10;

// ERR bits that a missed pilot must leave clear, NO_WEIGHTS aside on the child
localparam int MISS_CLEAR = TREE_CLEAR_MASK & ~((1 << ERR_BUNDLE_TO) |
    (1 << TREE_ERR_CHILD_TO) | (1 << TREE_ERR_STALE));

task automatic miss_counts(int c, output bit [31:0] ok, output bit [31:0] bad);
  tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), ok);
  tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), bad);
endtask

task automatic miss_wait_until(longint at);
  while (u_harness.vchip[0].cycle < at) @(negedge u_harness.clk);
endtask

// Shadow set, commit and schedule of the next slot on every chip
task automatic miss_setup(int classes[14]);
  env.clear_phase();
  tree_configure(env.pos_sfn, env.pos_slot);
  tree_schedule(env.pos_slot, classes);
endtask

// Pilot at the given cycle and data of a slot on both chips, every bundle
// counted valid on both and none bad
task automatic miss_clean_slot(longint pilot_at, int lo, int hi, string what);
  int pilot_data[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  bit [31:0] ok, bad[CHIPS], after;
  miss_setup(pilot_data);
  for (int c = 0; c < CHIPS; c++) miss_counts(c, ok, bad[c]);
  if (u_harness.vchip[0].cycle > pilot_at)
    env.fail($sformatf("%s: setup ended %0d cycles after the pilot was due", what,
                       u_harness.vchip[0].cycle - pilot_at));
  miss_wait_until(pilot_at);
  tree_run_symbol(env.pos_sfn, env.pos_slot, 0, lo, hi);
  tree_run_symbol(env.pos_sfn, env.pos_slot, 1, lo, hi);
  env.advance_slot();
  env.drain();
  env.check_accuracy(what);
  for (int c = 0; c < CHIPS; c++) begin
    miss_counts(c, ok, after);
    if (after != bad[c])
      env.fail($sformatf("%s: chip %0d counted %0d bundles bad", what, c, after - bad[c]));
  end
  if (env.sb.dropped != 0) env.fail($sformatf("%0d data REs never left the root", env.sb.dropped));
endtask

// ============================================================================
// Odd seeds: slot 0's pilot to the root alone
// ============================================================================
task automatic miss_pilot(int lo, int hi);
  int        pilot_data[14] = '{CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        bundles = env.bundle_count();
  int        sfn, slot, worst_bundle, late, limit;
  longint    t0, lag, worst_lag, last_lag, data_res;
  longint    pilot_end[] = new[bundles];
  bit [31:0] v, err, ok0[CHIPS], bad0[CHIPS], ok, bad;

  miss_setup(pilot_data);
  sfn      = env.pos_sfn;
  slot     = env.pos_slot;
  data_res = longint'(hi) - longint'(lo);
  for (int c = 0; c < CHIPS; c++) miss_counts(c, ok0[c], bad0[c]);

  // BUNDLE_BAD of the root polled from the pilot's start
  tree_poll_base[0]  = longint'(bad0[0]);
  tree_poll_count[0] = 0;
  tree_poll_on       = 1'b1;
  fork
    tree_poll(0, CNT_BUNDLE_BAD);
  join_none

  nkr_dpi_model_force_timeout(env.model, 1);
  t0              = u_harness.vchip[0].cycle;
  tree_symbol_key = slot << 4;
  tree_drop_chip  = 1;
  for (int s = lo; s < hi; s++) begin
    tree_send_re(make_tag(s, sfn, slot, 0), 1'b1);
    pilot_end[env.bundle_of(s)] = tree_last_beat;
  end
  @(negedge u_harness.clk);
  tree_idle();
  tree_drop_chip = -1;
  nkr_dpi_model_force_timeout(env.model, 0);

  // Data symbol to both chips one symbol period after the pilot
  miss_wait_until(t0 + longint'(env.symbol_period));
  tree_symbol_key = (slot << 4) | 1;
  for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 1), 1'b0);
  @(negedge u_harness.clk);
  tree_idle();
  env.advance_slot();

  // Polling stops when every bundle is counted or slot 1's setup is due
  while (tree_poll_count[0] < bundles && u_harness.vchip[0].cycle <
         t0 + 2 * longint'(env.symbol_period) - longint'(MISS_SETUP))
    @(posedge u_harness.clk);
  tree_poll_on = 1'b0;
  while (tree_pollers > 0) @(posedge u_harness.clk);

  // Each bundle counted bad in time. BUNDLE_BAD names no bundle, so the kth
  // count is set against the kth bundle's limit, which a design that meets
  // every bundle's own limit also meets.
  worst_lag    = -1;
  worst_bundle = -1;
  last_lag     = -1;
  late         = 0;
  for (int b = 0; b < tree_poll_count[0]; b++) begin
    lag   = tree_seen[0][b] - pilot_end[b];
    limit = env.sc.cto + MISS_READY_T0 + MISS_READY_W * b;
    if (lag > worst_lag) begin
      worst_lag    = lag;
      worst_bundle = b;
    end
    if (lag - tree_poll_max <= longint'(limit)) continue;
    if (late == 0)
      env.fail($sformatf("slot 0: bad bundle count %0d came %0d cycles after bundle %0d's last pilot beat, limit %0d",
                         b + 1, lag, b, limit));
    late++;
  end
  if (late > 1) env.fail($sformatf("slot 0: %0d bad bundle counts later than their limit", late));
  if (tree_poll_count[0] > 0)
    last_lag = tree_seen[0][tree_poll_count[0]-1] - pilot_end[bundles-1];
  if (tree_poll_count[0] < bundles)
    env.fail($sformatf("slot 0: %0d of %0d bundles counted bad by %0d cycles after the pilot's last beat",
                       tree_poll_count[0], bundles,
                       u_harness.vchip[0].cycle - pilot_end[bundles-1]));
  $display("FIGURES %s: %0d of %0d bundles counted bad, the last %0d cycles after the pilot's last beat, worst lag %0d cycles (count %0d), poll interval %0d, CFG_CTO %0d",
           env.name, tree_poll_count[0], bundles, last_lag, worst_lag, worst_bundle + 1,
           tree_poll_max, env.sc.cto);

  // The root counts every bundle bad, the child none
  for (int c = 0; c < CHIPS; c++) begin
    miss_counts(c, ok, bad);
    env.note($sformatf("slot 0: chip %0d BUNDLE_OK +%0d, BUNDLE_BAD +%0d", c, ok - ok0[c],
                       bad - bad0[c]));
    if (ok != ok0[c])
      env.fail($sformatf("slot 0: chip %0d counted %0d bundles valid", c, ok - ok0[c]));
    if (bad - bad0[c] != ((c == 0) ? 32'(bundles) : 32'd0))
      env.fail($sformatf("slot 0: chip %0d counted %0d bundles bad, expected %0d", c,
                         bad - bad0[c], (c == 0) ? bundles : 0));
  end

  // Slot 1 one symbol period after slot 0's data symbol
  miss_clean_slot(t0 + 2 * longint'(env.symbol_period), lo, hi, "slot 1");

  // Slot 0's data REs zeros with INVALID alone, every one output
  $display("FIGURES %s: slot 0 data REs %0d in, %0d out, %0d zeros with INVALID alone, %0d with MERGE_TO, %0d with another fault flag",
           env.name, data_res, tree_slot_out[slot], tree_slot_invalid[slot], tree_slot_merge[slot],
           tree_slot_other[slot]);
  if (tree_slot_invalid[slot] != data_res || tree_slot_out[slot] != data_res)
    env.fail($sformatf("slot 0: %0d of %0d data REs left as zeros with INVALID alone",
                       tree_slot_invalid[slot], data_res));
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * CNT_FIFO_OVF), v);
  if (v != 0) env.fail($sformatf("root FIFO_OVF counts %0d dropped REs", v));

  // CHILD_TO on the root and NO_WEIGHTS on the child, no other fault
  tree_expect_err(0, 1 << TREE_ERR_CHILD_TO, "the child missed the pilot");
  tree_expect_err(1, 1 << ERR_NO_WEIGHTS, "data without a pilot");
  for (int c = 0; c < CHIPS; c++) begin
    int clear = MISS_CLEAR & ~((c == 0) ? 0 : (1 << ERR_NO_WEIGHTS));
    tree_apb[c].rd(REG_ERR, err);
    if ((err & clear) != 0)
      env.fail($sformatf("chip %0d ERR 0x%06x has unexpected bits 0x%06x", c, err, err & clear));
  end
endtask

// ============================================================================
// Even seeds: the child reset 100 cycles into slot 0's pilot
// ============================================================================
task automatic miss_child_reset(int lo, int hi);
  int        pilot_only[14] = '{CLASS_PILOT, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        sfn, slot;
  longint    t0, reset_at, release_at, table_at, rejoin_took;
  bit        rejoined = 1'b0;
  bit [31:0] v;
  // A variable index, so that builds of one chip still elaborate the test
  int        child = 1;

  miss_setup(pilot_only);
  sfn = env.pos_sfn;
  slot = env.pos_slot;
  nkr_dpi_model_force_timeout(env.model, 1);
  t0              = u_harness.vchip[0].cycle;
  tree_symbol_key = slot << 4;
  for (int s = lo; s < hi; s++) begin
    if (!tree_skip[child] && u_harness.vchip[0].cycle - t0 >= longint'(MISS_RESET_AT)) begin
      reset_at = u_harness.vchip[0].cycle;
      u_harness.vchip[child].rst_n = 1'b0;
      tree_skip[child] = 1'b1;
      nkr_dpi_model_reset(tree_apb[child].model);
      env.note($sformatf("chip 1 reset %0d cycles into the pilot", reset_at - t0));
      fork
        begin
          repeat (MISS_RESET_LEN) @(negedge u_harness.clk);
          u_harness.vchip[child].rst_n = 1'b1;
          release_at = u_harness.vchip[0].cycle;
          tree_rejoin_chip(1, lo, hi, rejoin_took);
          table_at = u_harness.vchip[0].cycle;
          rejoined = 1'b1;
        end
      join_none
    end
    tree_send_re(make_tag(s, sfn, slot, 0), 1'b1);
  end
  @(negedge u_harness.clk);
  tree_idle();
  nkr_dpi_model_force_timeout(env.model, 0);
  env.advance_slot();
  while (!rejoined &&
         u_harness.vchip[0].cycle < t0 + 3 * longint'(env.symbol_period) - longint'(MISS_SETUP))
    @(negedge u_harness.clk);
  if (!rejoined) begin
    env.fail("chip 1 was not set up again before the next pilot was due");
    wait (rejoined);
  end
  tree_skip[child] = 1'b0;
  $display("FIGURES %s: chip 1 links up again %0d cycles after its reset, pilot table written after %0d, %0d cycles before the next pilot",
           env.name, release_at + rejoin_took - reset_at, table_at - reset_at,
           t0 + 3 * longint'(env.symbol_period) - table_at);

  // Slot 1 three symbol periods after slot 0's pilot
  miss_clean_slot(t0 + 3 * longint'(env.symbol_period), lo, hi, "slot 1");
  $display("FIGURES %s: slot 1 data REs %0d in, %0d out, %0d zeros with INVALID alone, %0d with MERGE_TO, %0d with another fault flag",
           env.name, hi - lo, tree_slot_out[slot+1], tree_slot_invalid[slot+1],
           tree_slot_merge[slot+1], tree_slot_other[slot+1]);
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * CNT_FIFO_OVF), v);
  if (v != 0) env.fail($sformatf("root FIFO_OVF counts %0d dropped REs", v));
endtask

task automatic test_tree_child_miss();
  int bundles = MISS_BUNDLES;
  int lo, hi;

  tree_start("tree_child_miss", 600_000);
  if (CHIPS != 2) begin
    env.fail($sformatf("needs the two-chip tree, the build has %0d chips", CHIPS));
    tree_finish(1'b0);
    return;
  end
  fork
    tree_tally_monitor();
  join_none
  env.sb.allow_drops = 1'b1;
  tree_child_counts  = 1'b0;
  tree_model_err     = 1'b0;
  tree_allowed_child = 1 << ERR_NO_WEIGHTS;
  tree_link_up();
  tree_reset_timeouts();

  // One-PRB bundles from PRB 0, every pilot entry of the range written
  void'($value$plusargs("bundles=%d", bundles));
  if (bundles < 1 || bundles > NKR_PRBS / 2) begin
    env.fail($sformatf("%0d bundles do not fit the build", bundles));
    bundles = MISS_BUNDLES;
  end
  env.sc.k         = NKR_LAYERS < 12 ? NKR_LAYERS : 12;
  env.sc.l         = 4;
  env.sc.p         = 1;
  env.sc.zf        = 0;
  env.sc.prb_first = 0;
  env.sc.prb_count = bundles;
  lo               = 0;
  hi               = bundles * 12;
  tree_short_channel(0);
  tree_pilots(lo, hi);
  env.note($sformatf("%0d one-PRB bundles at K %0d", bundles, env.sc.k));

  if (env.seed % 2 == 1) begin
    miss_pilot(lo, hi);
    tree_check_chips((1 << ERR_BUNDLE_TO) | (1 << TREE_ERR_CHILD_TO) | (1 << TREE_ERR_STALE));
  end else begin
    miss_child_reset(lo, hi);
    tree_check_chips((1 << ERR_BUNDLE_TO) | (1 << TREE_ERR_CHILD_TO) | (1 << TREE_ERR_STALE) |
                     (1 << TREE_ERR_LINK_CRC) | (1 << TREE_ERR_REPLAY) |
                     (1 << TREE_ERR_LINK_DOWN));
  end
  tree_finish(1'b0);
endtask
