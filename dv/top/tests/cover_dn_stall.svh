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
// right after it has sent chip 1 a link frame that starts an inverse packet
// and does not end it. Chip 1 holds the first part of the packet until the
// root's new INIT flushes its parent port, which must end the packet short,
// so chip 1's wgen cuts that bundle. The root rejoins, and the children's
// Gram of slot 2 that reaches it afterwards must be dropped as stale. Slot
// 3, the first slot after the reset, must have every bundle valid on every
// chip and equal the model.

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

// A frame's length is not fixed by the packet, because the staging queue
// also closes a frame after 8 idle cycles. The open frame is therefore
// found by its start bit and an empty last field alone.

// VC0 frame header on the root's port dn0, its payload beats or -1
function automatic int dn_stall_header();
  logic [255:0] d = u_harness.dn_tx_data[0][0];
  if (u_harness.dn_tx_valid[0][0] !== 1'b1 || u_harness.dn_tx_ctrl[0][0] !== 1'b1) return -1;
  if (d[3:0] != 4'h1 || d[56] != 1'b0) return -1;
  return int'(d[63:60]) + 1;
endfunction

// Header starts an inverse packet and ends none of it
function automatic bit dn_stall_open();
  logic [255:0] d = u_harness.dn_tx_data[0][0];
  return d[57] == 1'b1 && d[78:64] == '0;
endfunction

function automatic bit dn_stall_payload();
  return u_harness.dn_tx_valid[0][0] === 1'b1 && u_harness.dn_tx_ctrl[0][0] === 1'b0;
endfunction

task automatic test_cover_dn_stall();
  int        classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  int        lo, hi, sfn, slot;
  longint    t0, took;
  bit        found = 1'b0;
  bit        sent = 1'b0;
  bit        whole = 1'b0;
  int        beats = 0;
  int        next_left = -1;
  int        headers = 0;
  string     seen = "";
  longint    frame_end = -1;
  bit [31:0] err, replays, stale;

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
  tree_short_channel(1);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 3);
  env.drain();
  env.check_accuracy("slot 1");
  if (dn_stall_cut_at < 0) env.fail("no inverse frame was cut");

  // Replays of the cut line, read before the root's reset clears them. The
  // cut frame stays unacknowledged for the whole cut and the replay timer
  // (512 cycles) restarts at each resend, so the root goes back at least
  // 2,500 / (512 + 32) times, with 32 cycles for the line to come free.
  // A clean cut corrupts no beat, so no CRC error is required.
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_REPLAY), replays);
  $display("FIGURES %s: root replays %0d after the cut of slot 1", env.name, replays);
  if (replays < 2500 / (512 + 32))
    env.fail($sformatf("the root replayed %0d times over a 2500-cycle cut, expected %0d or more",
                       replays, 2500 / (512 + 32)));
  tree_expect_err(0, 1 << TREE_ERR_REPLAY, "the root replayed over the cut line");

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
    begin
      for (int s = lo; s < hi && !found; s++) tree_send_re(make_tag(s, sfn, slot, 2), 1'b1);
      sent = 1'b1;
    end
    begin
      while (!found && u_harness.vchip[0].cycle - t0 < longint'(env.symbol_period)) begin
        @(posedge u_harness.clk);
        beats = dn_stall_header();
        if (beats < 0) continue;
        found = dn_stall_open();
        if (headers < 6) seen = {seen, $sformatf(" %0d%s", beats, found ? " open" : "")};
        headers++;
      end

      // Payload of the open frame, which the port sends without a gap
      for (int b = 0; found && b < beats; b++) begin
        @(posedge u_harness.clk);
        if (!dn_stall_payload()) begin
          env.fail($sformatf("the root's open inverse frame has %0d of %0d payload beats", b, beats));
          break;
        end
      end
      frame_end = u_harness.vchip[0].cycle;

      // Next VC0 frame until the last RE has been sent
      while (found && !sent) begin
        @(posedge u_harness.clk);
        if (next_left < 0) begin
          next_left = dn_stall_header();
        end else if (next_left > 0 && dn_stall_payload()) begin
          next_left--;
        end
        if (next_left == 0) whole = 1'b1;
      end
    end
  join
  if (!found) begin
    env.fail($sformatf("the root sent no inverse frame that opens a packet in slot 2, %0d VC0 headers (payload beats:%s)",
                       headers, seen));
  end else begin
    env.note($sformatf("root reset %0d cycles after an open inverse frame of %0d payload beats",
                       u_harness.vchip[0].cycle - frame_end, beats));
    if (whole) env.fail("the root sent its next inverse frame whole before its reset, so no packet is cut");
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

  // Slot 3 exact, every bundle valid on every chip. BUNDLE_BAD is not
  // compared, because each child counts one bundle of slot 2 bad while
  // slot 3 runs.
  tree_short_channel(3);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 3);
  env.drain();
  env.check_accuracy("slot 3");
  tree_apb[0].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_STALE), stale);
  $display("FIGURES %s: root drops %0d child Gram frames from before its reset", env.name, stale);

  tree_child_counts = 1'b0;
  tree_check_chips((1 << TREE_ERR_LINK_CRC) | (1 << TREE_ERR_REPLAY) | (1 << TREE_ERR_LINK_DOWN) |
                   (1 << ERR_BUNDLE_TO) | (1 << TREE_ERR_CHILD_TO) | (1 << TREE_ERR_STALE));
  tree_finish(1'b0);
endtask
