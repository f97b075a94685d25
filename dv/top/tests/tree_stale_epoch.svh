// ============================================================================
// tree_stale_epoch.svh  Frames of an old link session delivered late
// ============================================================================
// builds: a16_l4_c2 a16_l4_c4
// seeds: 1
// accept: a16_l4_c4/1

`include "nkr_tb_tree.svh"

// In slot 0 the SerDes models of the deepest leaf keep a copy of one detector
// frame on its upward line and one inverse frame on its downward line. After
// the slot, the leaf's parent enable is cleared and set again, so its port
// starts a new session with a new epoch and the parent's port flushes. The
// two copies are then put on the lines again, with their old epochs and good
// CRCs. The parent must drop the detector frame (src of the old leaf epoch)
// and the leaf the inverse frame (dst of its old epoch), and each must raise
// STALE_EPOCH and count it once. Slot 1 must equal the model.

// A one-chip build has no leaf to drive these.
event        stale_epoch_capture;
event        stale_epoch_inject;
/* verilator lint_off UNDRIVEN */
int unsigned stale_epoch_beats   [2];
bit [255:0]  stale_epoch_header  [2];
bit [15:0]   stale_epoch_session [2];
longint      stale_epoch_injected[2];
/* verilator lint_on UNDRIVEN */

for (genvar c = 1; c < CHIPS; c++) begin : g_stale_epoch
  if (c == CHIPS - 1) begin : g_leaf
    initial begin
      forever begin
        @(stale_epoch_capture);
        u_harness.g_link[c].g_child.u_up.capture_vc   = 1'b1;
        u_harness.g_link[c].g_child.u_down.capture_vc = 1'b0;
        u_harness.g_link[c].g_child.u_up.capture_request++;
        u_harness.g_link[c].g_child.u_down.capture_request++;
      end
    end
    initial begin
      forever begin
        @(stale_epoch_inject);
        u_harness.g_link[c].g_child.u_up.inject_request++;
        u_harness.g_link[c].g_child.u_down.inject_request++;
      end
    end
    initial begin
      forever begin
        @(posedge u_harness.clk);
        stale_epoch_beats[0]    = u_harness.g_link[c].g_child.u_up.stored_beats;
        stale_epoch_header[0]   = u_harness.g_link[c].g_child.u_up.stored_header;
        stale_epoch_session[0]  = u_harness.g_link[c].g_child.u_up.session;
        stale_epoch_injected[0] = u_harness.g_link[c].g_child.u_up.injected_at;
        stale_epoch_beats[1]    = u_harness.g_link[c].g_child.u_down.stored_beats;
        stale_epoch_header[1]   = u_harness.g_link[c].g_child.u_down.stored_header;
        stale_epoch_session[1]  = u_harness.g_link[c].g_child.u_down.session;
        stale_epoch_injected[1] = u_harness.g_link[c].g_child.u_down.injected_at;
      end
    end
  end
end

task automatic test_tree_stale_epoch();
  int classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DATA, CLASS_DATA, 0, 0, 0, 0, 0, 0,
                      0, 0};
  string line_name[2] = '{"upward", "downward"};
  int leaf = CHIPS - 1;
  int parent, receiver;
  bit chips[CHIPS];
  bit up;
  longint took, t0;
  bit [31:0] v, err;

  tree_start("tree_stale_epoch", 2_000_000);
  if (CHIPS < 2) begin
    env.fail("needs a tree of two or four chips");
    tree_finish(1'b0);
    return;
  end
  parent = tree_parent(leaf);
  tree_link_up();
  tree_short_setup(8);

  // Slot 0 with one frame kept on each line of the leaf
  ->stale_epoch_capture;
  tree_short_channel(0);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 5);
  env.drain();
  env.check_accuracy("slot 0");
  for (int i = 0; i < 2; i++) begin
    if (stale_epoch_beats[i] == 0) begin
      env.fail($sformatf("no frame was captured on the leaf's %s line", line_name[i]));
    end else begin
      env.note($sformatf("%s frame kept: %0d beats, src %02x dst %02x seq %0d vc %0d",
                         line_name[i], stale_epoch_beats[i], stale_epoch_header[i][15:8],
                         stale_epoch_header[i][23:16], stale_epoch_header[i][55:48],
                         stale_epoch_header[i][56]));
    end
  end

  // New session of the leaf's upward port
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_STALE_EPOCH), v);
    if (v != 0) env.fail($sformatf("chip %0d STALE_EPOCH count %0d before the new session", c, v));
  end
  tree_apb[leaf].wr(REG_ROLE, tree_role(leaf) & ~32'h2);
  repeat (16) @(posedge u_harness.clk);
  t0 = u_harness.vchip[0].cycle;
  tree_apb[leaf].wr(REG_ROLE, tree_role(leaf));
  for (int c = 0; c < CHIPS; c++) chips[c] = (c == leaf || c == parent);
  tree_wait_links(chips, 10000, up, took);
  if (!up) env.fail("leaf's link not up again within 10000 cycles of the ROLE write");
  repeat (200) @(posedge u_harness.clk);
  for (int i = 0; i < 2; i++) begin
    env.note($sformatf("%s line now carries src %02x dst %02x", line_name[i],
                       stale_epoch_session[i][7:0], stale_epoch_session[i][15:8]));
    if (stale_epoch_session[i] == stale_epoch_header[i][23:8])
      env.fail($sformatf("the %s line kept its epochs, the kept frame is of the current session",
                         line_name[i]));
  end
  for (int c = 0; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_STALE_EPOCH), v);
    if (v != 0) env.fail($sformatf("chip %0d STALE_EPOCH count %0d after the new session", c, v));
  end

  // Old frames delivered late
  ->stale_epoch_inject;
  t0 = u_harness.vchip[0].cycle;
  while ((stale_epoch_injected[0] < 0 || stale_epoch_injected[1] < 0) &&
         u_harness.vchip[0].cycle - t0 < 2000)
    @(posedge u_harness.clk);
  if (stale_epoch_injected[0] < 0 || stale_epoch_injected[1] < 0)
    env.fail("a kept frame found no gap on its line within 2000 cycles");
  repeat (300) @(posedge u_harness.clk);
  for (int c = 0; c < CHIPS; c++) begin
    receiver = (c == parent || c == leaf) ? 1 : 0;
    tree_apb[c].rd(REG_ERR, err);
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * CNT_STALE_EPOCH), v);
    env.note($sformatf("chip %0d ERR %07x STALE_EPOCH count %0d", c, err, v));
    if (err[ERR_STALE_EPOCH] != 1'(receiver))
      env.fail($sformatf("chip %0d STALE_EPOCH bit %0d, expected %0d", c, err[ERR_STALE_EPOCH],
                         receiver));
    if (v != 32'(receiver))
      env.fail($sformatf("chip %0d STALE_EPOCH count %0d, expected %0d", c, v, receiver));
  end
  $display("FIGURES %s: leaf link up %0d cycles after its ROLE write, old frames put on the lines at cycles %0d and %0d",
           env.name, took, stale_epoch_injected[0], stale_epoch_injected[1]);

  // Slot 1 exact
  tree_short_channel(1);
  env.clear_phase();
  tree_run_next_slot(classes, 2, 5);
  env.drain();
  env.check_accuracy("slot 1");

  tree_check_chips(1 << TREE_ERR_LINK_DOWN);
  tree_finish(1'b0);
endtask
