// ============================================================================
// cover_dl_cut.svh  Layer frame cut by a flush at a child
// ============================================================================
// builds: a16_l8_c4
// seeds: 1

`include "nkr_tb_tree.svh"

// Layer frames go to both children of the root in the same cycles. In slot
// 0 chip 1's dl_out_tready is held low while a downlink symbol runs, so
// chip 1's dl, its receive buffer and the root's staging queue towards it
// fill, and the root's layer stream stops. When it stops inside a layer
// frame, the root's port to chip 2 closes its open link frame after its idle
// time and sends it, so chip 2 holds the newest beat of that layer frame and
// its dl has read the beats before it. The stream is released and held again
// until it stops so. The root is then reset, and its new INIT flushes chip
// 2's parent port, which ends the layer frame on the held beat. Chip 2 must
// drop the short frame with FRAMING, and count and output exactly the REs
// whose frames came whole. Every downlink beat that any chip outputs must
// equal the model's beat for that RE and chip, in order. The root rejoins
// and slot 1, downlink included, must equal the model.

typedef struct {
  int left;  // payload beats of the frame still to come, 0 between frames
  bit ends;  // the frame's last payload beat ends a layer frame
  bit open;  // the last frame sent ended inside a layer frame
  longint last_beat;  // cycle of the latest layer payload beat
} dl_cut_port_t;

dl_cut_port_t dl_cut_port;

// One cycle of the root's layer channel to child port p
function automatic void dl_cut_step(int p);
  dl_cut_port_t s = dl_cut_port;
  logic [255:0] d = u_harness.dn_tx_data[0][p];
  if (u_harness.dn_tx_valid[0][p] === 1'b1 && u_harness.dn_tx_ctrl[0][p] === 1'b1) begin
    s.left = 0;
    if (d[3:0] == 4'h1 && d[56] == 1'b1) begin
      s.left = int'(d[63:60]) + 1;
      s.ends = d[64+int'(d[63:60])];
    end
  end else if (u_harness.dn_tx_valid[0][p] === 1'b1 && s.left != 0) begin
    s.left--;
    s.last_beat = u_harness.vchip[0].cycle;
    if (s.left == 0) s.open = !s.ends;
  end
  dl_cut_port = s;
endfunction

task automatic test_cover_dl_cut();
  localparam int HOLD_TRIES = 8;
  localparam longint QUIET  = 300;

  int           classes[14] = '{0, 0, CLASS_PILOT, CLASS_DATA, CLASS_DL, CLASS_DL, 0, 0, 0, 0, 0, 0, 0, 0};
  int           lo, hi, sfn, slot;
  int           held = 1;
  int           cut = 2;
  bit           stop = 1'b0;
  bit           found = 1'b0;
  int           tries = 0;
  longint       t0, took, accepted_at;
  bit [31:0]    err, re_in, re_out;
  bit [31:0]    in_before[CHIPS];
  bit [31:0]    out_before[CHIPS];
  longint       res_before[CHIPS];

  tree_start("cover_dl_cut", 3_000_000);
  if (CHIPS != 4) begin
    env.fail($sformatf("needs the four-chip tree, the build has %0d chips", CHIPS));
    tree_finish(1'b0);
    return;
  end
  tree_link_up();
  tree_short_setup(32);
  lo = env.sc.prb_first * 12;
  hi = (env.sc.prb_first + env.sc.prb_count) * 12;

  // Slot 0: pilot, then a downlink symbol with chip 1 held
  tree_short_channel(1);
  env.clear_phase();
  sfn  = env.pos_sfn;
  slot = env.pos_slot;
  tree_configure(sfn, slot);
  tree_schedule(slot, classes);
  tree_run_symbol(sfn, slot, 2, lo, hi);
  for (int c = 1; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_DL_RE_IN), in_before[c]);
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_DL_RE_OUT), out_before[c]);
    res_before[c] = tree_dl_res[c];
  end
  tree_dl_gen = int'(make_tag(0, sfn, slot, 2)) & 32'h7FFFF;
  tree_dl_on  = 1'b1;
  dl_cut_port = '{default: 0};
  u_harness.vchip[held].dl_out_tready = 1'b0;
  t0 = u_harness.vchip[0].cycle;
  accepted_at = t0;
  fork
    // Layer REs offered at the root until the stop, each taken one with
    // every chip's expected beats
    begin
      bit [511:0] layers;
      bit [511:0] beat;
      bit [30:0] tag;
      int n, sat;
      tree_dl_beat_t e;
      for (int s = lo; s < hi && !stop; s++) begin
        tag = make_tag(s, sfn, slot, 4);
        for (int l = 0; l < 16; l++) begin
          int re = $urandom_range(4000, 0) - 2000;
          int im = $urandom_range(4000, 0) - 2000;
          layers[32*l+:32] = {16'(im), 16'(re)};
        end
        @(negedge u_harness.clk);
        u_harness.vchip[0].dl_in_tvalid = 1'b1;
        u_harness.vchip[0].dl_in_tdata  = layers;
        u_harness.vchip[0].dl_in_tuser  = {1'b0, tag};
        u_harness.vchip[0].dl_in_tlast  = (s == hi - 1);
        do @(posedge u_harness.clk); while (u_harness.vchip[0].dl_in_tready !== 1'b1 && !stop);
        if (u_harness.vchip[0].dl_in_tready !== 1'b1) break;
        accepted_at = u_harness.vchip[0].cycle;
        tree_dl_sent++;
        n = nkr_dpi_model_dl_expect(env.model, tree_dl_gen, s, layers, CHIPS * NKR_ANTENNAS);
        if (n == 0) begin
          env.fail($sformatf("DL subcarrier %0d: the model holds no valid bundle", s));
          continue;
        end
        for (int c = 0; c < CHIPS; c++) begin
          for (int b = 0; b < TREE_BEATS; b++) begin
            sat = nkr_dpi_model_dl_beat(env.model, tree_block[c] * TREE_BEATS + b, beat);
            e.data = beat;
            e.user = {8'd0, 4'd0, 1'(sat), 3'd0, 1'b0, tag};
            e.last = (b == TREE_BEATS - 1);
            tree_dl_expected[c].push_back(e);
          end
        end
      end
      @(negedge u_harness.clk);
      u_harness.vchip[0].dl_in_tvalid = 1'b0;
      u_harness.vchip[0].dl_in_tlast  = 1'b0;
    end

    // Stream stopped with the link frame to chip 2 ending inside a layer
    // frame, or chip 1 released for a few beats to move the stop
    begin
      while (!found && tries < HOLD_TRIES && u_harness.vchip[0].cycle - t0 < 100000) begin
        @(posedge u_harness.clk);
        dl_cut_step(1);
        if (u_harness.vchip[0].cycle - accepted_at < QUIET ||
            u_harness.vchip[0].cycle - dl_cut_port.last_beat < QUIET)
          continue;
        if (dl_cut_port.open) begin
          found = 1'b1;
        end else begin
          tries++;
          env.note($sformatf("layer stream stopped between layer frames, chip %0d released for %0d cycles",
                             held, 2 * tries + 1));
          u_harness.vchip[held].dl_out_tready = 1'b1;
          repeat (2 * tries + 1) @(posedge u_harness.clk);
          u_harness.vchip[held].dl_out_tready = 1'b0;
          accepted_at = u_harness.vchip[0].cycle;
        end
      end
      stop = 1'b1;
    end
  join
  env.note($sformatf("%0d layer REs taken before the root stopped", tree_dl_sent));

  if (!found) begin
    env.fail($sformatf("the layer stream never stopped inside a layer frame in %0d tries", tries));
  end else begin
    env.note($sformatf("chip %0d holds part of a layer frame, root reset %0d cycles after its last layer beat to it",
                       cut, u_harness.vchip[0].cycle - dl_cut_port.last_beat));
    env.core_reset(20);
    env.wait_core_ready();
    tree_rejoin_chip(0, lo, hi, took);
    env.note($sformatf("root links up again %0d cycles after its reset", took));
  end

  // Chip 1 released, then every chip drained of what it holds
  u_harness.vchip[held].dl_out_tready = 1'b1;
  repeat (4000) @(negedge u_harness.clk);
  for (int c = 1; c < CHIPS; c++) begin
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_DL_RE_IN), re_in);
    tree_apb[c].rd(REG_CNT_BASE + 16'(4 * TREE_CNT_DL_RE_OUT), re_out);
    tree_apb[c].rd(REG_ERR, err);
    env.note($sformatf("chip %0d: %0d DL REs in, %0d out, %0d output of %0d sent, ERR %06x", c,
                       re_in - in_before[c], re_out - out_before[c], tree_dl_res[c] - res_before[c],
                       tree_dl_sent, err));
    if (longint'(re_in) - longint'(in_before[c]) != tree_dl_res[c] - res_before[c] ||
        longint'(re_out) - longint'(out_before[c]) != tree_dl_res[c] - res_before[c])
      env.fail($sformatf("chip %0d counts %0d DL REs in and %0d out, but output %0d", c,
                         re_in - in_before[c], re_out - out_before[c],
                         tree_dl_res[c] - res_before[c]));
    if (found && c == cut && !err[ERR_FRAMING])
      env.fail($sformatf("chip %0d ERR %06x lacks FRAMING for the cut layer frame", c, err));
    if (found && c == cut && tree_dl_res[c] - res_before[c] >= tree_dl_sent)
      env.fail($sformatf("chip %0d output every layer RE sent, so no frame was cut", c));
    tree_apb[c].wr(REG_ERR, err);
    tree_apb[c].wr(REG_CNT_BASE + 16'(4 * TREE_CNT_DL_RE_IN), 0);
    tree_apb[c].wr(REG_CNT_BASE + 16'(4 * TREE_CNT_DL_RE_OUT), 0);
  end
  $display("FIGURES %s: %0d layer REs sent in the cut symbol, chip %0d output %0d", env.name,
           tree_dl_sent, cut, tree_dl_res[cut] - res_before[cut]);
  for (int c = 0; c < CHIPS; c++) begin
    tree_dl_expected[c].delete();
    tree_dl_res[c] = 0;
    tree_dl_beats[c] = 0;
  end
  tree_dl_sent = 0;
  tree_dl_in_cycle.delete();
  env.advance_slot();

  // Slot 1 exact, downlink included. The downlink symbol follows the data
  // burst at once, and the run ends without the rest of their periods.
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
  tree_dl_gen = int'(make_tag(0, sfn, slot, 2)) & 32'h7FFFF;
  tree_dl_symbol(sfn, slot, 4, lo, hi, 2000);
  env.advance_slot();
  env.drain();
  env.check_accuracy("slot 1");
  tree_dl_drain(20000);

  tree_child_counts = 1'b0;
  tree_check_chips((1 << ERR_FRAMING) | (1 << TREE_ERR_LINK_CRC) | (1 << TREE_ERR_REPLAY) |
                   (1 << TREE_ERR_LINK_DOWN));
  tree_finish(1'b0);
endtask
