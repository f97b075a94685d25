// ============================================================================
// cover_dn_stall.svh  Inverse packets stalled and cut on the way down
// ============================================================================
// builds: a16_l8_c4
// seeds: 1

`include "nkr_tb_tree.svh"

// From eight layers on an inverse packet (20 beats at eight layers) spans
// two link frames. Slot 1 cuts the downward line from the root to chip 1 for
// 2,500 cycles at its first inverse frame of a pilot with 24 1-PRB bundles.
// The root's port to chip 1 fills its replay window and staging queue, so
// the root's inverse stream is held inside a packet, and the line recovers
// by replay, so slot 1 must equal the model. In slot 2 the root is reset
// right after it has sent the first link frame (15 beats) of an inverse
// packet to chip 1. Chip 1 holds the first part of the packet until the
// root's new INIT flushes its parent port, which must end the packet short,
// so chip 1's wgen cuts that bundle. The root rejoins and slot 3 must equal
// the model.

int dn_stall_request = 0;
int dn_stall_served  = 0;
longint dn_stall_cut_at;

if (CHIPS == 4) begin : g_dn_stall
  initial begin
    forever begin
      wait (dn_stall_request != dn_stall_served);
      dn_stall_served = dn_stall_request;
      u_harness.g_link[1].g_child.u_down.cut_cycles = 2500;
      u_harness.g_link[1].g_child.u_down.cut_beat   = 0;
      u_harness.g_link[1].g_child.u_down.cut_skip   = 0;
      u_harness.g_link[1].g_child.u_down.cut_request++;
    end
  end
  always @(posedge u_harness.clk) dn_stall_cut_at <= u_harness.g_link[1].g_child.u_down.cut_at;
end else begin : g_no_dn_stall
  initial dn_stall_cut_at = -1;
end

// First link frame of a multi-frame inverse packet on the root's port dn0:
// a VC0 frame header with 15 payload beats, start set and no packet end
function automatic bit dn_stall_first_frame();
  logic [255:0] d = u_harness.dn_tx_data[0][0];
  return u_harness.dn_tx_valid[0][0] === 1'b1 && u_harness.dn_tx_ctrl[0][0] === 1'b1 &&
      d[3:0] == 4'h1 && d[56] == 1'b0 && d[57] == 1'b1 && d[63:60] == 4'd14 && d[78:64] == '0;
endfunction

task automatic test_cover_dn_stall();
  int        classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        lo, hi, sfn, slot;
  longint    t0, took;
  bit        found = 1'b0;
  bit [31:0] err;

  tree_start("cover_dn_stall", 4_000_000);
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
  tree_pilots(lo, hi);

  // Slot 0
  tree_short_channel(0);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 3);
  env.drain();
  env.check_accuracy("slot 0");

  // Slot 1 with the downward line cut
  dn_stall_request++;
  tree_crc_injected = 1'b1;
  tree_short_channel(1);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 3);
  env.drain();
  env.check_accuracy("slot 1");
  if (dn_stall_cut_at < 0) env.fail("no inverse frame was cut");

  // Slot 2 with the root reset after the first frame of an inverse packet
  tree_short_channel(2);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  t0 = u_harness.vchip[0].cycle;
  tree_symbol_key = (slot << 4) | 2;
  fork
    for (int s = lo; s < hi && !found; s++) tree_send_re(make_tag(s, sfn, slot, 2), 1'b1);
    begin
      while (!found && u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) begin
        @(posedge u_harness.clk);
        if (dn_stall_first_frame()) found = 1'b1;
      end
    end
  join
  if (!found) begin
    env.fail("the root sent no inverse packet over two link frames in slot 2");
  end else begin
    repeat (16) @(posedge u_harness.clk);
    tree_idle();
    env.core_reset(20);
    env.wait_core_ready();
    tree_rejoin_chip(0, lo, hi, took);
    env.note($sformatf("root links up again %0d cycles after its reset", took));
  end
  while (u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) @(negedge u_harness.clk);
  env.advance_slot();
  for (int c = 1; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_ERR, err);
    env.note($sformatf("chip %0d ERR %06x after the root's reset", c, err));
    tree_apb[c].wr(REG_ERR, err);
  end

  // Slot 3 exact
  tree_short_channel(3);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 3);
  env.drain();
  env.check_accuracy("slot 3");

  tree_child_counts = 1'b0;
  tree_check_chips((1 << TREE_ERR_LINK_CRC) | (1 << TREE_ERR_REPLAY) | (1 << TREE_ERR_LINK_DOWN) |
                   (1 << ERR_BUNDLE_TO) | (1 << TREE_ERR_CHILD_TO) | (1 << TREE_ERR_STALE));
  tree_finish(1'b0);
endtask
