// ============================================================================
// cover_inv_cut.svh  Inverse packet cut after body beats
// ============================================================================
// builds: a16_l8_c4
// seeds: 1

`include "nkr_tb_tree.svh"

// At eight layers an inverse packet is 20 beats and spans link frames. In
// slot 0 the root is reset right after its port to chip 1 has sent a link
// frame that carries body beats of the inverse packet of the slot's last
// bundle and does not end it. Chip 1 holds the newest beat of that frame
// until the root's new INIT flushes its parent port, which ends the packet
// on that beat, so chip 1's wgen and chip 3's, fed through chip 1, take a
// frame cut after a body beat and must leave the bundle invalid. Chip 2 is
// cut the same way unless its own port had sent the packet's end before the
// reset. The last bundle is chosen because the root has then merged every
// Gram of the slot, so no child partial of the slot is left for the root
// after it rejoins. Slot 1 must equal the model.

typedef struct {
  int left;  // payload beats of the frame still to come, 0 between frames
  int index;  // payload beat within the frame
  int beats;
  bit start;
  bit ends;
  bit target;  // the frame belongs to the last bundle's packet
  bit cut_ready;  // a frame of that packet with body beats and no end has been sent
  bit whole;  // that packet has been sent to its end
} inv_cut_port_t;

inv_cut_port_t inv_cut_port[2];

// One cycle of the root's line to child port p. The tag beat, payload beat
// 0 of a frame with start set, names the bundle.
function automatic void inv_cut_step(int p, int last_bundle);
  inv_cut_port_t s = inv_cut_port[p];
  logic [255:0] d = u_harness.dn_tx_data[0][p];
  if (u_harness.dn_tx_valid[0][p] === 1'b1 && u_harness.dn_tx_ctrl[0][p] === 1'b1) begin
    s.left = 0;
    if (d[3:0] == 4'h1 && d[56] == 1'b0) begin
      s.beats = int'(d[63:60]) + 1;
      s.left  = s.beats;
      s.index = 0;
      s.start = d[57];
      s.ends  = d[78:64] != '0;
    end
  end else if (u_harness.dn_tx_valid[0][p] === 1'b1 && s.left != 0) begin
    if (s.start && s.index == 0) s.target = int'(d[26:19]) == last_bundle;
    s.index++;
    s.left--;
    if (s.left == 0 && s.target) begin
      if (s.ends) s.whole = 1'b1;
      else if (!s.start || s.beats > 1) s.cut_ready = 1'b1;
    end
  end
  inv_cut_port[p] = s;
endfunction

task automatic test_cover_inv_cut();
  int            classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int            lo, hi, sfn, slot, nb;
  longint        t0, took;
  bit [31:0]     ok_before[CHIPS];
  bit [31:0]     bad_before[CHIPS];
  bit [31:0]     ok, bad, err;
  int            bad_expected;

  tree_start("cover_inv_cut", 3_000_000);
  if (CHIPS != 4 || NKR_LAYERS < 8) begin
    env.fail($sformatf("needs four chips of eight or more layers, the build has %0d chips of %0d",
                       CHIPS, NKR_LAYERS));
    tree_finish(1'b0);
    return;
  end
  tree_link_up();
  env.sc.k         = 8;
  env.sc.l         = 4;
  env.sc.p         = 1;
  env.sc.prb_first = 40;
  env.sc.prb_count = 24;
  env.sc.bto       = 4096;
  lo = env.sc.prb_first * 12;
  hi = (env.sc.prb_first + env.sc.prb_count) * 12;
  nb = env.bundle_count();
  tree_pilots(lo, hi);

  // Slot 0: pilot, root reset inside the last bundle's inverse packet
  for (int c = 1; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), ok_before[c]);
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), bad_before[c]);
  end
  for (int p = 0; p < 2; p++) inv_cut_port[p] = '{default: 0};
  tree_short_channel(1);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  t0 = u_harness.vchip[0].cycle;
  tree_symbol_key = (slot << 4) | 2;
  fork
    for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 2), 1'b1);
    while (!inv_cut_port[0].cut_ready && u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) begin
      @(posedge u_harness.clk);
      for (int p = 0; p < 2; p++) inv_cut_step(p, nb - 1);
    end
  join

  // One more cycle, so that the frame's last beat is on the line whatever
  // the order of this process and the line model at the clock edge
  if (!inv_cut_port[0].cut_ready) begin
    env.fail($sformatf("the root sent no frame of body beats that leaves the last inverse packet open (%0d cycles)",
                       u_harness.vchip[0].cycle - t0));
  end else if (inv_cut_port[0].whole) begin
    env.fail("the root sent the last inverse packet whole before the cut frame");
  end else begin
    @(posedge u_harness.clk);
    for (int p = 0; p < 2; p++) inv_cut_step(p, nb - 1);
    env.note($sformatf("root reset after a frame of %0d payload beats (start %0d) inside bundle %0d's inverse packet, %0d cycles into the slot",
                       inv_cut_port[0].beats, inv_cut_port[0].start, nb - 1, u_harness.vchip[0].cycle - t0));
    if (inv_cut_port[1].whole) env.note("chip 2 was sent the whole packet before the reset");
    tree_idle();
    env.core_reset(20);
    env.wait_core_ready();
    tree_rejoin_chip(0, lo, hi, took);
    env.note($sformatf("root links up again %0d cycles after its reset", took));
  end
  while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);
  env.advance_slot();

  // Every child: the slot's other bundles valid, the cut one invalid
  for (int c = 1; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_OK), ok);
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_BUNDLE_BAD), bad);
    tree_apb[c].rd(REG_ERR, err);
    env.note($sformatf("chip %0d: %0d bundles valid, %0d invalid in the cut slot, ERR %06x", c,
                       ok - ok_before[c], bad - bad_before[c], err));
    tree_apb[c].wr(REG_ERR, err);
    bad_expected = (c == 2 && inv_cut_port[1].whole) ? 0 : 1;
    if (bad - bad_before[c] != bad_expected || ok - ok_before[c] != nb - bad_expected)
      env.fail($sformatf("chip %0d counted %0d valid and %0d invalid bundles, expected %0d and %0d",
                         c, ok - ok_before[c], bad - bad_before[c], nb - bad_expected,
                         bad_expected));
  end

  // Slot 1 exact. The run ends with the data burst, without the rest of
  // its symbol period.
  tree_short_channel(2);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  tree_run_symbol(sfn, slot, 2, lo, hi);
  tree_symbol_key = (slot << 4) | 3;
  for (int s = lo; s < hi; s++) tree_send_re(make_tag(s, sfn, slot, 3), 1'b0);
  @(negedge u_harness.clk);
  tree_idle();
  env.advance_slot();
  env.drain();
  env.check_accuracy("slot 1");

  tree_child_counts = 1'b0;
  tree_check_chips((1 << TREE_ERR_LINK_CRC) | (1 << TREE_ERR_REPLAY) | (1 << TREE_ERR_LINK_DOWN));
  tree_finish(1'b0);
endtask
