// ============================================================================
// bundles_1prb_full.svh  Most one-PRB bundles under the reset bundle timeout
// ============================================================================
// builds: a64_l16_c1 a128_l16_c1 a64_l16_c2
// seeds: 1
// suite: accept

`include "nkr_tb_tree.svh"

// The pilot opens the largest legal count of one-PRB bundles (NKR_BUNDLES,
// 136 at 273 PRBs), whose backlog in the weight store drains long after the
// pilot symbol. CFG_BTO keeps its reset value, which is read back from every
// chip and written unchanged with the rest of the shadow set. Every bundle
// must become valid on every chip, and the data symbol must match the model
// exactly. The data symbol is sent at the first symbol boundary after the
// last bundle is counted, so that the array serves the backlog alone.
// +data_sym=1 sends it in the symbol after the pilot instead, and
// +bto=<cycles> writes another CFG_BTO. At 128 antennas that data symbol is
// outside the rule of the interface datasheet (section 6.8), so under the
// reset CFG_BTO the REs of the late bundles wait and overflow the input FIFO.
task automatic bundles_full_poll_stop();
  tree_poll_on = 1'b0;
  while (tree_pollers > 0) @(posedge u_harness.clk);
endtask

task automatic test_bundles_1prb_full();
  int classes[14] = '{CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_DATA,
                      CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_DATA, CLASS_DATA,
                      CLASS_DATA, CLASS_DATA};
  int bundles;
  int data_sym = 0;
  int lo, hi;
  bit [31:0] v;
  bit done;
  longint t0, pilot_done, all_valid, limit;
  longint pilot_end[];

  tree_start("bundles_1prb_full", 1_000_000);
  tree_link_up();

  // Reset value of CFG_BTO
  tree_apb[0].rd(REG_CFG_BTO, v);
  env.sc.bto = int'(v);
  for (int c = 1; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CFG_BTO, v);
    if (int'(v) != env.sc.bto)
      env.fail($sformatf("chip %0d CFG_BTO resets to %0d, chip 0 to %0d", c, v, env.sc.bto));
  end
  $display("FIGURES bundles_1prb_full: CFG_BTO reset value %0d cycles", env.sc.bto);
  if ($value$plusargs("bto=%d", env.sc.bto)) env.note($sformatf("CFG_BTO %0d", env.sc.bto));
  void'($value$plusargs("data_sym=%d", data_sym));

  env.sc.k         = 12;
  env.sc.p         = 1;
  env.sc.prb_first = 0;
  env.sc.prb_count = NKR_PRBS / 2;
  lo               = 0;
  hi               = (NKR_PRBS / 2) * 12;
  bundles          = env.bundle_count();
  pilot_end        = new[bundles];
  tree_pilots(lo, hi);

  env.clear_phase();
  tree_configure(env.pos_sfn, env.pos_slot);
  tree_schedule(env.pos_slot, classes);

  // Pilot with BUNDLE_OK polled on every chip
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), v);
    tree_poll_base[c]  = longint'(v);
    tree_poll_count[c] = 0;
  end
  tree_poll_on = 1'b1;
  for (int c = 0; c < CHIPS; c++) begin
    automatic int chip = c;
    fork
      tree_poll(chip);
    join_none
  end

  t0 = u_harness.vchip[0].cycle;
  tree_symbol_key = (env.pos_slot << 4);
  for (int s = lo; s < hi; s++) begin
    tree_send_re(make_tag(s, env.pos_sfn, env.pos_slot, 0), 1'b1);
    pilot_end[env.bundle_of(s)] = tree_last_beat;
  end
  @(negedge u_harness.clk);
  tree_idle();
  pilot_done = u_harness.vchip[0].cycle;

  // Every bundle counted, within CFG_BTO of the last pilot RE and a margin
  // for the poll and the timeout scan
  limit = pilot_done + longint'(env.sc.bto) + 2000;
  if (data_sym == 0) begin
    do begin
      @(posedge u_harness.clk);
      done = 1'b1;
      for (int c = 0; c < CHIPS; c++) if (tree_poll_count[c] < bundles) done = 1'b0;
    end while (!done && u_harness.vchip[0].cycle < limit);
    bundles_full_poll_stop();
    all_valid = u_harness.vchip[0].cycle;
    data_sym  = int'((all_valid - t0) / longint'(env.symbol_period)) + 1;
    if (data_sym > 13) data_sym = 13;
  end

  // Data symbol
  while (u_harness.vchip[0].cycle - t0 < longint'(data_sym) * longint'(env.symbol_period))
    @(negedge u_harness.clk);
  env.note($sformatf("data symbol %0d at cycle %0d of the slot", data_sym,
                     u_harness.vchip[0].cycle - t0));
  tree_symbol_key = (env.pos_slot << 4) | data_sym;
  for (int s = lo; s < hi; s++)
    tree_send_re(make_tag(s, env.pos_sfn, env.pos_slot, data_sym), 1'b0);
  @(negedge u_harness.clk);
  tree_idle();
  if (tree_poll_on) begin
    while (u_harness.vchip[0].cycle < limit) begin
      done = 1'b1;
      for (int c = 0; c < CHIPS; c++) if (tree_poll_count[c] < bundles) done = 1'b0;
      if (done) break;
      @(posedge u_harness.clk);
    end
    bundles_full_poll_stop();
  end
  env.advance_slot();
  env.drain();

  // Weight-ready time of every bundle on every chip
  for (int b = 0; b < bundles; b++) begin
    longint ready = -1;
    for (int c = 0; c < CHIPS; c++) begin
      if (tree_poll_count[c] <= b) begin
        env.fail($sformatf("bundle %0d not counted valid on chip %0d", b, c));
        continue;
      end
      if (tree_seen[c][b] - pilot_end[b] > ready) ready = tree_seen[c][b] - pilot_end[b];
      if (tree_seen[c][b] - pilot_end[b] > tree_chip_weight[c])
        tree_chip_weight[c] = tree_seen[c][b] - pilot_end[b];
    end
    if (ready < 0) continue;
    tree_weight_bundles++;
    if (ready > tree_weight_max) tree_weight_max = ready;
    if ($test$plusargs("verbose")) env.note($sformatf("bundle %0d weight ready %0d", b, ready));
  end
  if (tree_weight_max > longint'(env.sc.bto))
    env.fail($sformatf("a bundle counted valid %0d cycles after its last pilot RE, above CFG_BTO %0d",
                       tree_weight_max, env.sc.bto));
  $display("FIGURES bundles_1prb_full: %0d bundles, pilot burst %0d cycles, worst weight ready %0d cycles, poll interval %0d",
           bundles, pilot_done - t0, tree_weight_max, tree_poll_max);
  env.check_accuracy($sformatf("%0d one-PRB bundles at K = 12", bundles));

  tree_check_chips(0);
  tree_finish(1'b0);
endtask
