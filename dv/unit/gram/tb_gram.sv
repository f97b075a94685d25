// ============================================================================
// tb_gram.sv  Unit test of the Gram unit
// ============================================================================

// ============================================================================
// Harness for one build size
// ============================================================================
module tb_gram_h #(
    parameter int          NKR_ANTENNAS = 64,
    parameter int          NKR_LAYERS   = 16,
    parameter int          NKR_PRBS     = 273,
    parameter int unsigned SEED_OFS     = 0,
    parameter string       NAME         = "gram"
) (
    input  logic clk,
    input  logic start,
    input  int   seed,
    output logic done,
    output int   errors
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // The models below update their state with blocking assignments in
  // clocked processes, read only by themselves.
  /* verilator lint_off BLKSEQ */

  localparam int SLOTS = NKR_WST_SLOTS;
  localparam int SLOT_W = NKR_WST_SLOT_W;
  localparam int QUADS = NKR_QUADS;
  localparam int QUAD_IDX_W = NKR_QUAD_IDX_W;
  localparam int QUAD_W = NKR_QUAD_W;
  localparam int ROW_W = NKR_ROW_W;
  localparam int GB = NKR_GB_BEATS;
  localparam int BODY_W = NKR_GB_PER_BEAT * NKR_GRAM_W;
  localparam int NSC = NKR_GB_PER_BEAT * GB;  // scalars of a body, pads included
  localparam int L = NKR_LAYERS;
  localparam int A = NKR_ANTENNAS;

  // ==========================================================================
  // Random numbers and errors
  // ==========================================================================
  int unsigned rng;
  string       first_error = "";

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int below(int n);
    return int'(next_random() % n);
  endfunction

  task automatic error(string message);
    if (errors < 10) $display("ERROR %s at %0t: %s", NAME, $time, message);
    if (errors == 0) first_error = message;
    errors++;
  endtask

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                    rst_n;
  bit                      run;  // rst_n for the testbench processes
  logic                    cfg_root;
  logic [             1:0] cfg_child_en;
  logic [            15:0] cfg_child_timeout;
  logic                    che_done_valid;
  logic [      SLOT_W-1:0] che_done_slot;
  logic [   NKR_GEN_W-1:0] che_done_gen;
  logic [NKR_BUNDLE_W-1:0] che_done_bundle;
  logic [  NKR_SNAP_W-1:0] che_done_snap;
  logic [ NKR_RESID_W-1:0] che_done_resid;
  logic [   NKR_DOF_W-1:0] che_done_dof;
  logic [    NKR_BF_W-1:0] che_done_flags;
  logic                    gram_rd_req;
  logic [      SLOT_W-1:0] gram_rd_slot;
  logic [  QUAD_IDX_W-1:0] gram_rd_quad;
  logic                    wst_gram_rd_gnt;
  logic                    wst_gram_rd_valid;
  logic [      QUAD_W-1:0] wst_rd_data;
  logic                    gram_taken_valid;
  logic [      SLOT_W-1:0] gram_taken_slot;
  logic                    lnk_gram_valid                            [2];
  logic [  NKR_TREE_W-1:0] lnk_gram_data                             [2];
  logic                    lnk_gram_last                             [2];
  logic                    gram_child_ready                          [2];
  logic                    gram_inv_valid;
  logic [  NKR_TREE_W-1:0] gram_inv_data;
  logic                    gram_inv_last;
  logic                    inv_gram_ready;
  logic                    gram_up_valid;
  logic [  NKR_TREE_W-1:0] gram_up_data;
  logic                    gram_up_last;
  logic                    lnk_up_gram_ready;
  logic [   NKR_ERR_W-1:0] gram_err;
  logic [   NKR_CNT_W-1:0] gram_cnt;

  nkr_gram #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_root         (cfg_root),
      .cfg_child_en     (cfg_child_en),
      .cfg_child_timeout(cfg_child_timeout),
      .che_done_valid   (che_done_valid),
      .che_done_slot    (che_done_slot),
      .che_done_gen     (che_done_gen),
      .che_done_bundle  (che_done_bundle),
      .che_done_snap    (che_done_snap),
      .che_done_resid   (che_done_resid),
      .che_done_dof     (che_done_dof),
      .che_done_flags   (che_done_flags),
      .gram_rd_req      (gram_rd_req),
      .gram_rd_slot     (gram_rd_slot),
      .gram_rd_quad     (gram_rd_quad),
      .wst_gram_rd_gnt  (wst_gram_rd_gnt),
      .wst_gram_rd_valid(wst_gram_rd_valid),
      .wst_rd_data      (wst_rd_data),
      .gram_taken_valid (gram_taken_valid),
      .gram_taken_slot  (gram_taken_slot),
      .lnk_c0_gram_valid(lnk_gram_valid[0]),
      .lnk_c0_gram_data (lnk_gram_data[0]),
      .lnk_c0_gram_last (lnk_gram_last[0]),
      .gram_c0_ready    (gram_child_ready[0]),
      .lnk_c1_gram_valid(lnk_gram_valid[1]),
      .lnk_c1_gram_data (lnk_gram_data[1]),
      .lnk_c1_gram_last (lnk_gram_last[1]),
      .gram_c1_ready    (gram_child_ready[1]),
      .gram_inv_valid   (gram_inv_valid),
      .gram_inv_data    (gram_inv_data),
      .gram_inv_last    (gram_inv_last),
      .inv_gram_ready   (inv_gram_ready),
      .gram_up_valid    (gram_up_valid),
      .gram_up_data     (gram_up_data),
      .gram_up_last     (gram_up_last),
      .lnk_up_gram_ready(lnk_up_gram_ready),
      .gram_err         (gram_err),
      .gram_cnt         (gram_cnt)
  );

  // ==========================================================================
  // Frames
  // ==========================================================================
  typedef struct {
    int          gen;
    int          bundle;
    logic [43:0] snap;
    logic [15:0] flags;
    logic [NKR_RESID_W-1:0] resid;
    logic [15:0] dof;
    logic [43:0] body[NSC];
    bit          cut;  // expected to end short, only the tag is compared
  } frame_t;

  typedef struct {
    frame_t frame;
    int     not_before;
    int     length;
    int     stall_at;
    int     stall_cycles;
  } child_frame_t;

  int           cycle;
  int           child_last_cycle[2];
  int           arrival_cycle   [longint];  // first arrival of a bundle, local or child
  int           close_cycle     [longint];  // last beat of its merged frame
  frame_t       expect_q[$];
  child_frame_t child_q [2] [$];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [43:0] make_snap(int cfg_id);
    logic [43:0] snap = '0;
    snap[NKR_SNAP_K_LSB+:5] = 5'(L);
    snap[NKR_SNAP_ID_LSB+:NKR_SNAP_ID_W] = NKR_SNAP_ID_W'(cfg_id);
    snap[NKR_SNAP_COUNT_LSB+:9] = 9'(next_random());
    return snap;
  endfunction

  // Entry-wise sum modulo 2^44, pad scalars included
  function automatic void body_add(inout logic [43:0] x[NSC], input logic [43:0] y[NSC]);
    for (int s = 0; s < NSC; s++) x[s] = x[s] + y[s];
  endfunction

  function automatic void random_body(output logic [43:0] body[NSC]);
    for (int s = 0; s < NSC; s++) begin
      body[s] = (s < 2 * NKR_ENTRIES) ? {12'(next_random()), 32'(next_random())} : 44'd0;
    end
  endfunction

  function automatic void zero_body(output logic [43:0] body[NSC]);
    for (int s = 0; s < NSC; s++) body[s] = 44'd0;
  endfunction

  // ==========================================================================
  // Store responder
  // ==========================================================================
  // Estimates of every slot as quads. Grants come on the falling edge with
  // probability gnt_pct, data two cycles after the grant.
  logic [QUAD_W-1:0] mem              [SLOTS] [QUADS];
  int                gnt_pct;
  int                read_due         [    $];
  int                read_slot        [    $];
  int                read_quad        [    $];
  int                last_quad_cycle  [int];
  int                first_grant_cycle[int];

  always @(negedge clk) begin
    wst_gram_rd_valid <= 1'b0;
    wst_gram_rd_gnt   <= 1'b0;
    if (!run) begin
      read_due.delete();
      read_slot.delete();
      read_quad.delete();
    end else begin
      if (read_due.size() != 0 && read_due[0] == cycle) begin
        automatic int s = read_slot.pop_front();
        automatic int q = read_quad.pop_front();
        void'(read_due.pop_front());
        wst_gram_rd_valid <= 1'b1;
        wst_rd_data       <= mem[s][q];
        if (q == QUADS - 1) last_quad_cycle[s] = cycle;
      end
      if (gram_rd_req && below(100) < gnt_pct) begin
        wst_gram_rd_gnt <= 1'b1;
        read_due.push_back(cycle + 2);
        read_slot.push_back(int'(gram_rd_slot));
        read_quad.push_back(int'(gram_rd_quad));
        if (gram_rd_quad == 0 && !first_grant_cycle.exists(int'(gram_rd_slot))) begin
          first_grant_cycle[int'(gram_rd_slot)] = cycle;
        end
      end
    end
  end

  // ==========================================================================
  // Local bundles
  // ==========================================================================
  int next_slot;
  int taken_expect[$];
  int n_taken;
  int local_count;

  // Random estimates, written into the store; returns the exact Gram
  task automatic make_estimates(input int slot, input int mode, output logic [43:0] gram[NSC]);
    longint re_h[A][L];
    longint im_h[A][L];
    for (int a = 0; a < A; a++) begin
      for (int l = 0; l < L; l++) begin
        if (mode == 1) begin
          re_h[a][l] = ((next_random() & 1) != 0) ? 131071 : -131071;
          im_h[a][l] = ((next_random() & 1) != 0) ? 131071 : -131071;
        end else if (mode == 2) begin
          re_h[a][l] = 131071;
          im_h[a][l] = -131071;
        end else begin
          re_h[a][l] = longint'(signed'(18'(next_random())));
          im_h[a][l] = longint'(signed'(18'(next_random())));
          if (re_h[a][l] == -131072) re_h[a][l] = -131071;
          if (im_h[a][l] == -131072) im_h[a][l] = -131071;
        end
      end
    end
    for (int q = 0; q < QUADS; q++) begin
      automatic logic [QUAD_W-1:0] quad = '0;
      for (int r = 0; r < 4; r++) begin
        for (int l = 0; l < L; l++) begin
          quad[r*ROW_W+36*l+:18]    = 18'(re_h[4*q+r][l]);
          quad[r*ROW_W+36*l+18+:18] = 18'(im_h[4*q+r][l]);
        end
      end
      mem[slot][q] = quad;
    end
    zero_body(gram);
    for (int i = 0; i < L; i++) begin
      for (int j = i; j < L; j++) begin
        automatic longint re_sum = 0;
        automatic longint im_sum = 0;
        automatic int n = i * L - (i * (i - 1)) / 2 + (j - i);
        for (int a = 0; a < A; a++) begin
          re_sum += re_h[a][i] * re_h[a][j] + im_h[a][i] * im_h[a][j];
          im_sum += re_h[a][i] * im_h[a][j] - im_h[a][i] * re_h[a][j];
        end
        gram[2*n]   = 44'(re_sum);
        gram[2*n+1] = 44'(im_sum);
      end
    end
  endtask

  // kind: 0 read, 1 closed invalid by che, 2 no slot
  task automatic issue_local(input int gen, input int bundle, input int kind, input int cfg_id,
                             input int mode, output frame_t frame);
    logic [43:0] gram[NSC];
    int slot = next_slot;
    next_slot = (next_slot + 1) % SLOTS;
    if (!arrival_cycle.exists(longint'(gen) * 256 + longint'(bundle))) begin
      arrival_cycle[longint'(gen)*256+longint'(bundle)] = cycle;
    end
    frame.gen    = gen;
    frame.bundle = bundle;
    frame.snap   = make_snap(cfg_id);
    frame.flags  = 16'(next_random()) & 16'h0024;
    frame.resid  = NKR_RESID_W'({next_random(), next_random()});
    frame.dof    = 16'(next_random());
    frame.cut    = 0;
    zero_body(gram);
    if (kind == 0) begin
      make_estimates(slot, mode, gram);
      taken_expect.push_back(slot);
    end else begin
      frame.flags[NKR_BF_INVALID] = 1'b1;
      if (kind == 2) frame.flags[NKR_BF_NO_SLOT] = 1'b1;
    end
    frame.body      = gram;
    che_done_valid  = 1'b1;
    che_done_slot   = SLOT_W'(slot);
    che_done_gen    = NKR_GEN_W'(gen);
    che_done_bundle = NKR_BUNDLE_W'(bundle);
    che_done_snap   = frame.snap;
    che_done_resid  = frame.resid;
    che_done_dof    = frame.dof;
    che_done_flags  = frame.flags;
    @(negedge clk);
    che_done_valid = 1'b0;
    local_count++;
  endtask

  // Taken pulses follow the read bundles in order
  always @(posedge clk) begin
    if (run && gram_taken_valid) begin
      if (taken_expect.size() == 0) begin
        error("taken pulse without a read bundle");
      end else begin
        automatic int s = taken_expect.pop_front();
        if (int'(gram_taken_slot) != s)
          error($sformatf("taken slot %0d, expected %0d", gram_taken_slot, s));
        n_taken++;
      end
    end
  end

  // ==========================================================================
  // Child streams
  // ==========================================================================
  int child_gap_pct;

  function automatic frame_t child_frame(int gen, int bundle, int cfg_id);
    frame_t f;
    random_body(f.body);
    f.gen    = gen;
    f.bundle = bundle;
    f.snap   = make_snap(cfg_id);
    f.flags  = 16'(next_random()) & 16'h0004;
    f.resid  = NKR_RESID_W'({next_random(), next_random()});
    f.dof    = 16'(next_random());
    f.cut    = 0;
    return f;
  endfunction

  task automatic send_child(input int c, input frame_t f, input int delay, input int length);
    child_frame_t cf;
    cf.frame        = f;
    cf.not_before   = cycle + delay;
    cf.length       = length;
    cf.stall_at     = -1;
    cf.stall_cycles = 0;
    child_q[c].push_back(cf);
  endtask

  // A frame that stops before body beat stall_at for stall_cycles
  task automatic send_child_stall(input int c, input frame_t f, input int stall_at,
                                  input int stall_cycles);
    send_child(c, f, 0, GB);
    child_q[c][child_q[c].size()-1].stall_at     = stall_at + 1;
    child_q[c][child_q[c].size()-1].stall_cycles = stall_cycles;
  endtask

  for (genvar c = 0; c < 2; c++) begin : g_child
    initial begin
      lnk_gram_valid[c] = 1'b0;
      lnk_gram_last[c]  = 1'b0;
      lnk_gram_data[c]  = '0;
      forever begin
        @(negedge clk);
        if (!run) begin
          lnk_gram_valid[c] = 1'b0;
        end else if (child_q[c].size() != 0 && child_q[c][0].not_before <= cycle &&
                     !lnk_gram_valid[c]) begin
          automatic child_frame_t cf = child_q[c][0];
          automatic logic [NKR_TREE_W-1:0] beat;
          automatic int beats = cf.length;
          automatic bit cut = 0;
          void'(child_q[c].pop_front());
          for (int k = 0; k <= beats && !cut; k++) begin
            beat = '0;
            if (k == 0) begin
              beat[NKR_BT_GEN_LSB+:NKR_GEN_W]       = NKR_GEN_W'(cf.frame.gen);
              beat[NKR_BT_BUNDLE_LSB+:NKR_BUNDLE_W] = NKR_BUNDLE_W'(cf.frame.bundle);
              beat[NKR_BT_SNAP_LSB+:NKR_SNAP_W]     = cf.frame.snap;
              beat[NKR_BT_FLAGS_LSB+:NKR_BF_W]      = cf.frame.flags;
              beat[NKR_BT_RESID_LSB+:NKR_RESID_W]   = cf.frame.resid;
              beat[NKR_BT_DOF_LSB+:NKR_DOF_W]       = cf.frame.dof;
            end else begin
              for (int m = 0; m < NKR_GB_PER_BEAT; m++) begin
                beat[m*NKR_GRAM_W+:NKR_GRAM_W] = cf.frame.body[(k-1)*NKR_GB_PER_BEAT+m];
              end
            end
            if (k == cf.stall_at) begin
              lnk_gram_valid[c] = 1'b0;
              repeat (cf.stall_cycles) @(negedge clk);
            end
            while (below(
                100
            ) < child_gap_pct) begin
              lnk_gram_valid[c] = 1'b0;
              @(negedge clk);
            end
            lnk_gram_valid[c] = 1'b1;
            lnk_gram_data[c]  = beat;
            lnk_gram_last[c]  = k == beats;
            if (k == 0) begin
              automatic longint key = longint'(cf.frame.gen) * 256 + longint'(cf.frame.bundle);
              if (!arrival_cycle.exists(key) || arrival_cycle[key] > cycle) begin
                arrival_cycle[key] = cycle;
              end
            end
            do begin
              @(posedge clk);
              if (!run) cut = 1;
            end while (!gram_child_ready[c] && !cut);
            if (k == beats) child_last_cycle[c] = cycle;
            @(negedge clk);
            lnk_gram_valid[c] = 1'b0;
            lnk_gram_last[c]  = 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Output check
  // ==========================================================================
  int     ready_pct;
  int     out_beat;
  frame_t got;
  int     frames_out;
  int     latency_max;
  int     latency_sum;
  int     latency_n;
  bit     latency_on;
  int     last_out_cycle[$];
  int     slot_of_key   [longint];

  always @(negedge clk) begin
    inv_gram_ready    <= below(100) < ready_pct;
    lnk_up_gram_ready <= below(100) < ready_pct;
  end

  function automatic string frame_diff(frame_t g, frame_t e);
    if (g.gen != e.gen || g.bundle != e.bundle) begin
      return $sformatf("bundle %0d/%0d, expected %0d/%0d", g.gen, g.bundle, e.gen, e.bundle);
    end
    if (g.snap !== e.snap) return $sformatf("bundle %0d snapshot", e.bundle);
    if (g.flags !== e.flags)
      return $sformatf("bundle %0d flags %04h, expected %04h", e.bundle, g.flags, e.flags);
    if (g.resid !== e.resid) return $sformatf("bundle %0d residual", e.bundle);
    if (g.dof !== e.dof) return $sformatf("bundle %0d degrees of freedom", e.bundle);
    for (int s = 0; s < NSC; s++) begin
      if (g.body[s] !== e.body[s]) begin
        return $sformatf("bundle %0d scalar %0d %011h, expected %011h", e.bundle, s, g.body[s],
                         e.body[s]);
      end
    end
    return "";
  endfunction

  always @(posedge clk) begin
    logic         valid;
    logic         ready;
    logic [255:0] data;
    logic         last;
    valid = cfg_root ? gram_inv_valid : gram_up_valid;
    ready = cfg_root ? inv_gram_ready : lnk_up_gram_ready;
    data  = cfg_root ? gram_inv_data : gram_up_data;
    last  = cfg_root ? gram_inv_last : gram_up_last;
    if (!run) begin
      out_beat = 0;
    end else if (valid && ready) begin
      if (out_beat == 0) begin
        got.gen    = int'(data[NKR_BT_GEN_LSB+:NKR_GEN_W]);
        got.bundle = int'(data[NKR_BT_BUNDLE_LSB+:NKR_BUNDLE_W]);
        got.snap   = data[NKR_BT_SNAP_LSB+:NKR_SNAP_W];
        got.flags  = data[NKR_BT_FLAGS_LSB+:NKR_BF_W];
        got.resid  = data[NKR_BT_RESID_LSB+:NKR_RESID_W];
        got.dof    = data[NKR_BT_DOF_LSB+:NKR_DOF_W];
        zero_body(got.body);
        if ((data >> (NKR_BT_DOF_LSB + NKR_DOF_W)) != '0) error("tag beat spare bits set");
      end else begin
        for (int m = 0; m < NKR_GB_PER_BEAT; m++) begin
          got.body[(out_beat-1)*NKR_GB_PER_BEAT+m] = data[m*NKR_GRAM_W+:NKR_GRAM_W];
        end
        if (data[255:BODY_W] != '0) error("body beat spare bits set");
      end
      if (last && out_beat > GB || !last && out_beat == GB) error("last in the wrong place");
      if (last) begin
        automatic longint key = longint'(got.gen) * 256 + longint'(got.bundle);
        frames_out++;
        close_cycle[key] = cycle;
        last_out_cycle.push_back(cycle);
        if (expect_q.size() == 0) begin
          error($sformatf("unexpected frame for bundle %0d", got.bundle));
        end else begin
          automatic frame_t e = expect_q.pop_front();
          automatic string  d = "";
          if (e.cut) begin
            if (out_beat == GB) d = $sformatf("bundle %0d not cut", e.bundle);
            else if (got.gen != e.gen || got.bundle != e.bundle) d = "cut frame of another bundle";
          end else if (out_beat != GB) begin
            d = $sformatf("bundle %0d cut after %0d body beats", e.bundle, out_beat);
          end else begin
            d = frame_diff(got, e);
          end
          if (d != "") error(d);
        end
        if (latency_on && slot_of_key.exists(key) && last_quad_cycle.exists(slot_of_key[key])) begin
          automatic int lat = cycle - last_quad_cycle[slot_of_key[key]];
          latency_n++;
          latency_sum += lat;
          if (lat > latency_max) latency_max = lat;
        end
        out_beat = 0;
      end else begin
        out_beat++;
      end
    end
  end

  // Error and counter pulses
  int n_child_to;
  int n_stale_err;
  int n_stale_cnt;
  int n_cfg_mism;
  int n_overflow;

  always @(posedge clk) begin
    if (run) begin
      n_child_to += int'(gram_err[NKR_ERR_CHILD_TO]);
      n_stale_err += int'(gram_err[NKR_ERR_STALE]);
      n_stale_cnt += int'(gram_cnt[NKR_CNT_STALE]);
      n_cfg_mism += int'(gram_err[NKR_ERR_CFG_MISM]);
      n_overflow += int'(gram_err[NKR_ERR_FIFO_OVF]);
    end
  end

  // Pipeline allowances: a bundle's reads or drain, whichever is longer,
  // and a frame on the output, each with a few cycles of latency
  localparam int CTO_E = 3000;
  localparam int PIPE_BUNDLE = ((A > GB) ? A : GB) + 8;
  localparam int PIPE_FRAME = GB + 9;

  // A bundle closes no sooner than CFG_CTO after its first arrival and no
  // later than that plus the allowance
  task automatic check_close(input string part, input int g, input int bundle, input int allowance);
    longint key = longint'(g) * 256 + longint'(bundle);
    int cto = int'(cfg_child_timeout);
    int took;
    if (!arrival_cycle.exists(key) || !close_cycle.exists(key)) begin
      error($sformatf("%s: bundle %0d not seen", part, bundle));
      return;
    end
    took = close_cycle[key] - arrival_cycle[key];
    if (took < cto || took > cto + allowance) begin
      error($sformatf(
            "%s: bundle %0d closed %0d cycles after its first arrival, expected %0d to %0d",
            part,
            bundle,
            took,
            cto,
            cto + allowance
            ));
    end
  endtask

  // The same for bundles 0 to n - 1 of one generation, read back to back:
  // the pipeline starts bundle b no earlier than its arrival and than one
  // bundle's reads after the one before, and it then needs the reads and two
  // frames on the output
  task automatic check_paced(input string part, input int g, input int n);
    int read_at = 0;
    for (int b = 0; b < n; b++) begin
      longint key = longint'(g) * 256 + longint'(b);
      if (!arrival_cycle.exists(key)) continue;
      if (b == 0 || arrival_cycle[key] > read_at + PIPE_BUNDLE) read_at = arrival_cycle[key];
      else read_at = read_at + PIPE_BUNDLE;
      check_close(part, g, b, read_at - arrival_cycle[key] + PIPE_BUNDLE + 2 * PIPE_FRAME);
    end
  endtask

  task automatic wait_out(input int frames, input int limit);
    int spent = 0;
    while (frames_out < frames && spent < limit) begin
      @(negedge clk);
      spent++;
    end
    if (frames_out < frames) error($sformatf("only %0d of %0d frames out", frames_out, frames));
  endtask

  task automatic expect_counts(input string part, input int child_to, input int stale,
                               input int cfg_mism);
    repeat (8) @(negedge clk);
    if (n_child_to != child_to || n_stale_cnt != stale || n_cfg_mism != cfg_mism) begin
      error($sformatf(
            "%s: CHILD_TO %0d STALE %0d CFG_MISM %0d, expected %0d %0d %0d",
            part,
            n_child_to,
            n_stale_cnt,
            n_cfg_mism,
            child_to,
            stale,
            cfg_mism
            ));
    end
    if (n_stale_err > n_stale_cnt) error($sformatf("%s: STALE errors without counts", part));
    n_child_to  = 0;
    n_stale_err = 0;
    n_stale_cnt = 0;
    n_cfg_mism  = 0;
  endtask

  // Expected merge of the local frame with the included children
  function automatic frame_t merged(frame_t local_f, bit has_local, frame_t c0, bit inc0,
                                    frame_t c1, bit inc1, bit incomplete, bit cfg_mism);
    frame_t m;
    m.gen = has_local ? local_f.gen : c0.gen;
    m.bundle = has_local ? local_f.bundle : c0.bundle;
    m.snap = has_local ? local_f.snap : c0.snap;
    m.flags  = (has_local ? local_f.flags : 16'd0) | (inc0 ? c0.flags : 16'd0) |
        (inc1 ? c1.flags : 16'd0);
    m.flags[NKR_BF_INCOMPLETE] = m.flags[NKR_BF_INCOMPLETE] || incomplete;
    m.flags[NKR_BF_CFG_MISM] = m.flags[NKR_BF_CFG_MISM] || cfg_mism;
    m.resid = (has_local ? local_f.resid : '0) + (inc0 ? c0.resid : '0) + (inc1 ? c1.resid : '0);
    m.dof = (has_local ? local_f.dof : 16'd0) + (inc0 ? c0.dof : 16'd0) + (inc1 ? c1.dof : 16'd0);
    m.cut = 0;
    if (has_local) m.body = local_f.body;
    else zero_body(m.body);
    if (inc0) body_add(m.body, c0.body);
    if (inc1) body_add(m.body, c1.body);
    return m;
  endfunction

  task automatic reset_unit();
    rst_n = 1'b0;
    run   = 1'b0;
    child_q[0].delete();
    child_q[1].delete();
    expect_q.delete();
    taken_expect.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run = 1'b1;
    frames_out = 0;
    last_out_cycle.delete();
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  int     gen;
  frame_t f;
  frame_t fc0;
  frame_t fc1;
  frame_t locals      [$];
  int     base;
  int     pass_frames;

  initial begin
    done              = 1'b0;
    errors            = 0;
    rst_n             = 1'b1;
    run               = 1'b0;
    cycle             = 0;
    cfg_root          = 1'b1;
    cfg_child_en      = 2'b00;
    cfg_child_timeout = 16'd400;
    che_done_valid    = 1'b0;
    che_done_slot     = '0;
    che_done_gen      = '0;
    che_done_bundle   = '0;
    che_done_snap     = '0;
    che_done_resid    = '0;
    che_done_dof      = '0;
    che_done_flags    = '0;
    gnt_pct           = 100;
    ready_pct         = 100;
    child_gap_pct     = 0;
    next_slot         = 0;
    n_taken           = 0;
    local_count       = 0;
    frames_out        = 0;
    latency_max       = 0;
    latency_sum       = 0;
    latency_n         = 0;
    latency_on        = 0;
    n_child_to        = 0;
    n_stale_err       = 0;
    n_stale_cnt       = 0;
    n_cfg_mism        = 0;
    n_overflow        = 0;
    out_beat          = 0;
    gen               = 32'h12340;
    // Start high so that the first reset is an edge in a two-state simulator
    #1;
    rst_n = 1'b0;
    wait (start);
    rng = 32'hA5A5_1234 ^ (seed * 32'h9E37_79B9) ^ SEED_OFS;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run   = 1'b1;
    repeat (2) @(negedge clk);

    // ------------------------------------------------------------------------
    // A1: back-to-back bundles at full rate, latency and throughput
    // ------------------------------------------------------------------------
    latency_on = 1;
    for (int b = 0; b < 12; b++) begin
      issue_local(gen, b, 0, 7, (b == 3) ? 1 : ((b == 4) ? 2 : 0), f);
      slot_of_key[longint'(gen)*256+longint'(b)] = (next_slot + SLOTS - 1) % SLOTS;
      expect_q.push_back(f);
    end
    wait_out(12, 4000);
    latency_on = 0;
    $display("%s: latency from the last row read to the last Gram beat, max %0d, mean %0d cycles",
             NAME, latency_max, latency_sum / (latency_n > 0 ? latency_n : 1));
    $display("%s: %0d cycles a bundle, back to back", NAME,
             (last_out_cycle[11] - last_out_cycle[1]) / 10);
    if (latency_n != 12) error("latency not measured for every bundle");
    if (latency_max > 80) error($sformatf("latency %0d over 80 cycles", latency_max));
    if (A == 64 && (last_out_cycle[11] - last_out_cycle[1]) / 10 > 64) begin
      error("slower than one bundle per 64 cycles");
    end

    // ------------------------------------------------------------------------
    // A2: random grants, backpressure, invalid bundles, a queue backlog
    // ------------------------------------------------------------------------
    gnt_pct   = 50;
    ready_pct = 70;
    gen++;
    base = frames_out;
    for (int b = 0; b < 40; b++) begin
      automatic int kind = below(100);
      kind = (kind < 8) ? 1 : ((kind < 12) ? 2 : 0);
      issue_local(gen, b, kind, 7, 0, f);
      expect_q.push_back(f);
      repeat (below(3) == 0 ? below(150) : 0) @(negedge clk);
    end
    wait_out(base + 40, 40000);
    expect_counts("A2", 0, 0, 0);

    // ------------------------------------------------------------------------
    // B1: two children, random order of arrival, one bundle at a time
    // ------------------------------------------------------------------------
    cfg_root          = 1'b0;
    cfg_child_en      = 2'b11;
    cfg_child_timeout = 16'd400;
    gnt_pct           = 80;
    ready_pct         = 80;
    child_gap_pct     = 10;
    gen++;
    for (int b = 0; b < 10; b++) begin
      automatic int lag_local = below(150);
      base = frames_out;
      fc0  = child_frame(gen, b, 7);
      fc1  = child_frame(gen, b, 7);
      send_child(0, fc0, below(150), GB);
      send_child(1, fc1, below(150), GB);
      repeat (lag_local) @(negedge clk);
      issue_local(gen, b, 0, 7, 0, f);
      expect_q.push_back(merged(f, 1, fc0, 1, fc1, 1, 0, 0));
      wait_out(base + 1, 3000);
    end
    expect_counts("B1", 0, 0, 0);

    // ------------------------------------------------------------------------
    // B2: pipelined bundles with children a little behind
    // ------------------------------------------------------------------------
    gen++;
    base = frames_out;
    for (int b = 0; b < 16; b++) begin
      issue_local(gen, b, 0, 7, 0, f);
      fc0 = child_frame(gen, b, 7);
      fc1 = child_frame(gen, b, 7);
      send_child(0, fc0, 20 + below(100), GB);
      send_child(1, fc1, 20 + below(100), GB);
      expect_q.push_back(merged(f, 1, fc0, 1, fc1, 1, 0, 0));
      repeat (60 + below(30)) @(negedge clk);
    end
    wait_out(base + 16, 20000);
    expect_counts("B2", 0, 0, 0);

    // ------------------------------------------------------------------------
    // B3: one child late beyond the timeout, then its frame comes stale
    // ------------------------------------------------------------------------
    gen++;
    base = frames_out;
    issue_local(gen, 0, 0, 7, 0, f);
    fc0 = child_frame(gen, 0, 7);
    fc1 = child_frame(gen, 0, 7);
    send_child(0, fc0, 30, GB);
    send_child(1, fc1, 1500, GB);
    expect_q.push_back(merged(f, 1, fc0, 1, fc1, 0, 1, 0));
    wait_out(base + 1, 3000);
    repeat (1600) @(negedge clk);
    expect_counts("B3 late child", 1, 1, 0);

    // ------------------------------------------------------------------------
    // B4: stale frames, a repeat of the last bundle and an old one
    // ------------------------------------------------------------------------
    send_child(0, fc0, 0, GB);
    send_child(1, child_frame(gen - 2, 3, 7), 0, GB);
    repeat (400) @(negedge clk);
    expect_counts("B4 stale", 0, 2, 0);

    // ------------------------------------------------------------------------
    // B5: a child of another configuration
    // ------------------------------------------------------------------------
    gen++;
    base = frames_out;
    issue_local(gen, 0, 0, 7, 0, f);
    fc0 = child_frame(gen, 0, 9);
    fc1 = child_frame(gen, 0, 7);
    send_child(0, fc0, 10, GB);
    send_child(1, fc1, 40, GB);
    expect_q.push_back(merged(f, 1, fc0, 0, fc1, 1, 1, 1));
    wait_out(base + 1, 3000);
    expect_counts("B5 configuration", 0, 0, 1);

    // ------------------------------------------------------------------------
    // B6: merge buffer full, children silent
    // ------------------------------------------------------------------------
    // Seven bundles at once: four open entries, the fifth waits unread
    // until the first entry times out.
    cfg_child_timeout = 16'd800;
    gnt_pct           = 100;
    ready_pct         = 100;
    gen++;
    base = frames_out;
    first_grant_cycle.delete();
    locals.delete();
    for (int b = 0; b < 7; b++) begin
      issue_local(gen, b, 0, 7, 0, f);
      locals.push_back(f);
      expect_q.push_back(merged(f, 1, f, 0, f, 0, 1, 0));
    end
    begin
      automatic int fifth_slot = (next_slot + SLOTS - 3) % SLOTS;
      automatic bit open_seen = 0;
      automatic int spent = 0;
      while (frames_out < base + 1 && spent < 3000) begin
        @(negedge clk);
        spent++;
        if (u_dut.u_merge.gram_open_q == 4'hF) open_seen = 1;
      end
      if (!open_seen) error("B6: merge buffer never full");
      if (first_grant_cycle.exists(
              fifth_slot
          ) && first_grant_cycle[fifth_slot] <
              last_out_cycle[last_out_cycle.size()-1] - GB - 4) begin
        error("B6: fifth bundle read before an entry was freed");
      end
    end
    wait_out(base + 7, 12000);
    expect_counts("B6 merge full", 7, 0, 0);

    // ------------------------------------------------------------------------
    // B7: children without a local bundle, and a short child frame
    // ------------------------------------------------------------------------
    cfg_child_timeout = 16'd300;
    gen++;
    base = frames_out;
    fc0  = child_frame(gen, 0, 7);
    fc1  = child_frame(gen, 0, 7);
    send_child(0, fc0, 0, GB);
    send_child(1, fc1, 10, GB);
    expect_q.push_back(merged(f, 0, fc0, 1, fc1, 1, 1, 0));
    wait_out(base + 1, 3000);
    // The short frame has ended before the other child's tag lets the
    // entry stream, so it is left out and the entry waits for its timer
    issue_local(gen, 1, 0, 7, 0, f);
    fc0 = child_frame(gen, 1, 7);
    fc1 = child_frame(gen, 1, 7);
    send_child(0, fc0, 0, GB - 1);
    send_child(1, fc1, 150, GB);
    expect_q.push_back(merged(f, 1, fc0, 0, fc1, 1, 1, 0));
    wait_out(base + 2, 3000);
    expect_counts("B7", 1, 0, 0);

    // ------------------------------------------------------------------------
    // B8: a disabled child's frames are consumed and ignored
    // ------------------------------------------------------------------------
    cfg_child_en = 2'b01;
    gen++;
    base = frames_out;
    issue_local(gen, 0, 0, 7, 0, f);
    fc0 = child_frame(gen, 0, 7);
    fc1 = child_frame(gen, 0, 7);
    send_child(1, fc1, 0, GB);
    send_child(0, fc0, 60, GB);
    expect_q.push_back(merged(f, 1, fc0, 1, fc1, 0, 0, 0));
    wait_out(base + 1, 3000);
    repeat (100) @(negedge clk);
    if (child_q[1].size() != 0 || lnk_gram_valid[1]) error("B8: disabled child stuck");
    expect_counts("B8", 0, 0, 0);

    // ------------------------------------------------------------------------
    // B9: a child frame abandoned while it is streamed out
    // ------------------------------------------------------------------------
    // The local sum is in, so both tags start the stream. Child 0's frame
    // then ends short, as a link cut delivers it, and the merged frame
    // must end short too. The next bundle streams whole.
    cfg_child_en      = 2'b11;
    cfg_child_timeout = 16'd2000;
    gen++;
    base = frames_out;
    issue_local(gen, 0, 0, 7, 0, f);
    repeat (A + 120) @(negedge clk);
    fc0 = child_frame(gen, 0, 7);
    fc1 = child_frame(gen, 0, 7);
    send_child(1, fc1, 0, GB);
    send_child(0, fc0, 8, GB / 2);
    f.cut = 1;
    expect_q.push_back(f);
    wait_out(base + 1, 3000);
    expect_counts("B9 abandoned", 1, 0, 0);
    issue_local(gen, 1, 0, 7, 0, f);
    fc0 = child_frame(gen, 1, 7);
    fc1 = child_frame(gen, 1, 7);
    send_child(0, fc0, 20, GB);
    send_child(1, fc1, 0, GB);
    expect_q.push_back(merged(f, 1, fc0, 1, fc1, 1, 0, 0));
    wait_out(base + 2, 3000);
    expect_counts("B9 next", 0, 0, 0);

    // ------------------------------------------------------------------------
    // B10: streaming latency of a middle chip
    // ------------------------------------------------------------------------
    // With the local sum in, the merged frame follows the children's beats,
    // so its last beat leaves a few cycles after the later child's.
    child_gap_pct = 0;
    gen++;
    base = frames_out;
    issue_local(gen, 0, 0, 7, 0, f);
    repeat (A + 120) @(negedge clk);
    fc0 = child_frame(gen, 0, 7);
    fc1 = child_frame(gen, 0, 7);
    send_child(0, fc0, 0, GB);
    send_child(1, fc1, 2, GB);
    expect_q.push_back(merged(f, 1, fc0, 1, fc1, 1, 0, 0));
    wait_out(base + 1, 3000);
    begin
      automatic int later = child_last_cycle[0] > child_last_cycle[1] ? child_last_cycle[0] :
          child_last_cycle[1];
      automatic int lat = last_out_cycle[last_out_cycle.size()-1] - later;
      $display("%s: merged frame of %0d beats ends %0d cycles after the later child's", NAME,
               GB + 1, lat);
      if (lat > 12) error($sformatf("merged frame ends %0d cycles after the later child's", lat));
    end
    expect_counts("B10", 0, 0, 0);
    child_gap_pct = 10;

    // ------------------------------------------------------------------------
    // B11: a streamed child that stalls past the timeout
    // ------------------------------------------------------------------------
    // Child 1 stops in the middle of its frame until after the entry's
    // timer has run out. The merged frame is cut, and the rest of the
    // child's frame is consumed without effect.
    cfg_child_timeout = 16'd600;
    gen++;
    base = frames_out;
    issue_local(gen, 0, 0, 7, 0, f);
    fc0 = child_frame(gen, 0, 7);
    fc1 = child_frame(gen, 0, 7);
    send_child(0, fc0, 0, GB);
    send_child_stall(1, fc1, GB / 2, 900);
    f.cut = 1;
    expect_q.push_back(f);
    wait_out(base + 1, 3000);
    expect_counts("B11 stalled", 1, 0, 0);
    repeat (800) @(negedge clk);
    if (child_q[1].size() != 0 || lnk_gram_valid[1]) error("B11: stalled child stuck");
    issue_local(gen, 1, 0, 7, 0, f);
    fc0 = child_frame(gen, 1, 7);
    fc1 = child_frame(gen, 1, 7);
    send_child(0, fc0, 0, GB);
    send_child(1, fc1, 0, GB);
    expect_q.push_back(merged(f, 1, fc0, 1, fc1, 1, 0, 0));
    wait_out(base + 2, 3000);
    expect_counts("B11 next", 0, 0, 0);

    // ------------------------------------------------------------------------
    // C: reset in mid-traffic, then traffic from the first cycle
    // ------------------------------------------------------------------------
    cfg_child_en = 2'b11;
    cfg_child_timeout = 16'd400;
    gnt_pct = 70;
    ready_pct = 80;
    gen++;
    base = frames_out;
    for (int b = 0; b < 10; b++) begin
      issue_local(gen, b, 0, 7, 0, f);
      fc0 = child_frame(gen, b, 7);
      fc1 = child_frame(gen, b, 7);
      send_child(0, fc0, below(60), GB);
      send_child(1, fc1, below(60), GB);
      expect_q.push_back(merged(f, 1, fc0, 1, fc1, 1, 0, 0));
    end
    repeat (100 + below(400)) @(negedge clk);
    reset_unit();
    n_child_to  = 0;
    n_stale_err = 0;
    n_stale_cnt = 0;
    n_cfg_mism  = 0;
    // The children's frames follow the local bundle at once, the earliest
    // that a child taking its input with its parent can send them
    gen++;
    @(negedge clk);
    issue_local(gen, 0, 0, 7, 0, f);
    fc0 = child_frame(gen, 0, 7);
    fc1 = child_frame(gen, 0, 7);
    send_child(0, fc0, 0, GB);
    send_child(1, fc1, 0, GB);
    expect_q.push_back(merged(f, 1, fc0, 1, fc1, 1, 0, 0));
    for (int b = 1; b < 4; b++) begin
      issue_local(gen, b, 0, 7, 0, f);
      fc0 = child_frame(gen, b, 7);
      fc1 = child_frame(gen, b, 7);
      send_child(0, fc0, below(80), GB);
      send_child(1, fc1, below(80), GB);
      expect_q.push_back(merged(f, 1, fc0, 1, fc1, 1, 0, 0));
    end
    wait_out(4, 8000);
    expect_counts("C reset", 0, 0, 0);

    // ------------------------------------------------------------------------
    // D1: child frames from before a reset
    // ------------------------------------------------------------------------
    // Both children still send a backlog of the generation from before the
    // reset. Before che has finished a bundle, each tag is dropped as stale
    // when it arrives, so the backlog drains at the pace of the frames and
    // nothing is held for the first local bundle.
    cfg_child_timeout = 16'd3000;
    child_gap_pct     = 0;
    reset_unit();
    n_child_to  = 0;
    n_stale_err = 0;
    n_stale_cnt = 0;
    n_cfg_mism  = 0;
    for (int b = 0; b < 6; b++) send_child(0, child_frame(gen, 10 + b, 7), 0, GB);
    for (int b = 0; b < 4; b++) send_child(1, child_frame(gen, 20 + b, 7), 0, GB);
    begin
      automatic int spent = 0;
      automatic int limit = 6 * (GB + 4) + 50;
      while ((child_q[0].size() != 0 || child_q[1].size() != 0 || lnk_gram_valid[0] ||
              lnk_gram_valid[1]) && spent < limit) begin
        @(negedge clk);
        spent++;
      end
      if (spent >= limit) error("D1: child frames held before the first local bundle");
    end
    if (u_dut.u_merge.gram_open_q != '0 || frames_out != 0) begin
      error("D1: a child frame was taken before the first local bundle");
    end
    expect_counts("D1 before the first bundle", 0, 10, 0);

    // ------------------------------------------------------------------------
    // D2: the first bundle after a reset
    // ------------------------------------------------------------------------
    // Until the first bundle is sent, a child tag of a generation older
    // than that of the first local bundle is stale, as is the one of child
    // 1 here. The new bundle must leave well before its child timer could
    // run out.
    gen++;
    issue_local(gen, 0, 0, 7, 0, f);
    fc0 = child_frame(gen, 0, 7);
    fc1 = child_frame(gen, 0, 7);
    send_child(0, fc0, 0, GB);
    send_child(1, child_frame(gen - 1, 7, 7), 0, GB);
    send_child(1, fc1, 0, GB);
    expect_q.push_back(merged(f, 1, fc0, 1, fc1, 1, 0, 0));
    wait_out(1, 1500);
    expect_counts("D2 first bundle", 0, 1, 0);

    // ------------------------------------------------------------------------
    // E1: a child misses the pilot
    // ------------------------------------------------------------------------
    // Twelve bundles come at once and child 0 sends nothing. Each bundle
    // must leave INCOMPLETE no sooner than CFG_CTO after its own arrival,
    // and no later than that plus the time the pipeline holds it.
    cfg_root          = 1'b1;
    cfg_child_en      = 2'b01;
    cfg_child_timeout = 16'(CTO_E);
    gnt_pct           = 100;
    ready_pct         = 100;
    child_gap_pct     = 0;
    gen++;
    base = frames_out;
    for (int b = 0; b < 12; b++) begin
      issue_local(gen, b, 0, 7, 0, f);
      expect_q.push_back(merged(f, 1, f, 0, f, 0, 1, 0));
    end
    wait_out(base + 12, 4 * CTO_E);
    check_paced("E1", gen, 12);
    expect_counts("E1 missed pilot", 12, 0, 0);

    // ------------------------------------------------------------------------
    // E2: this chip misses the pilot, its child does not
    // ------------------------------------------------------------------------
    // Child 0's frames come 200 cycles apart and no local bundle joins them.
    // A child frame is taken whole once its tag is, so the fifth waits at
    // the port for an entry, and each bundle must leave within CFG_CTO of
    // its tag's arrival, plus two frames on the output.
    gen++;
    base = frames_out;
    for (int b = 0; b < 12; b++) begin
      fc0 = child_frame(gen, b, 7);
      send_child(0, fc0, 200 * b, GB);
      expect_q.push_back(merged(f, 0, fc0, 1, fc0, 0, 1, 0));
    end
    wait_out(base + 12, 4 * CTO_E + 2400);
    for (int b = 0; b < 12; b++) check_close("E2", gen, b, 2 * PIPE_FRAME);
    expect_counts("E2 missed local", 0, 0, 0);

    // ------------------------------------------------------------------------
    // E3: a child's tag older than its local bundle
    // ------------------------------------------------------------------------
    // Child 1 misses the pilot. Child 0's tag of bundle 4 comes while every
    // entry waits for child 1, and the local bundle 4 only later, so the
    // bundle's time runs from the child's tag.
    cfg_child_en = 2'b11;
    gen++;
    base = frames_out;
    locals.delete();
    for (int b = 0; b < 4; b++) begin
      issue_local(gen, b, 0, 7, 0, f);
      locals.push_back(f);
    end
    for (int b = 0; b < 5; b++) begin
      fc0 = child_frame(gen, b, 7);
      send_child(0, fc0, (b < 4) ? 20 : 600, GB);
      if (b < 4) expect_q.push_back(merged(locals[b], 1, fc0, 1, fc0, 0, 1, 0));
      else fc1 = fc0;
    end
    repeat (1000) @(negedge clk);
    issue_local(gen, 4, 0, 7, 0, f);
    expect_q.push_back(merged(f, 1, fc1, 1, fc1, 0, 1, 0));
    wait_out(base + 5, 3 * CTO_E);
    for (int b = 0; b < 4; b++) check_close("E3", gen, b, (b + 1) * PIPE_BUNDLE + 2 * PIPE_FRAME);
    check_close("E3", gen, 4, 2 * PIPE_FRAME);
    expect_counts("E3 early child", 5, 0, 0);

    // ------------------------------------------------------------------------
    // E4: bundles queued behind a slow output
    // ------------------------------------------------------------------------
    // Twenty bundles come at once and the output takes a beat in three
    // cycles in four, so the last ones wait in the queue far longer than
    // CFG_CTO. The children are as far behind, sending each frame at the
    // pace of a chip of this size. Time behind the pipeline counts nothing,
    // so every bundle must leave whole.
    cfg_child_timeout = 16'd600;
    ready_pct         = 40;
    child_gap_pct     = 10;
    gen++;
    base = frames_out;
    for (int b = 0; b < 20; b++) begin
      issue_local(gen, b, 0, 7, 0, f);
      fc0 = child_frame(gen, b, 7);
      fc1 = child_frame(gen, b, 7);
      send_child(0, fc0, 100 + b * PIPE_BUNDLE + below(40), GB);
      send_child(1, fc1, 100 + b * PIPE_BUNDLE + below(40), GB);
      expect_q.push_back(merged(f, 1, fc0, 1, fc1, 1, 0, 0));
    end
    wait_out(base + 20, 40 * PIPE_BUNDLE + 20 * 4 * PIPE_FRAME);
    begin
      automatic longint key = longint'(gen) * 256 + 19;
      if (close_cycle.exists(key) && close_cycle[key] - arrival_cycle[key] <= 600) begin
        error("E4: the last bundle did not queue longer than CFG_CTO");
      end
    end
    expect_counts("E4 slow output", 0, 0, 0);

    // ------------------------------------------------------------------------
    // E5: a child misses a long pilot
    // ------------------------------------------------------------------------
    // Forty bundles come one every 48 cycles, faster than they are read, and
    // child 0 sends nothing. Once the first ones time out, the rest must
    // follow at the pace of the reads, each within CFG_CTO of the time the
    // pipeline would have started it.
    cfg_child_en      = 2'b01;
    cfg_child_timeout = 16'(CTO_E);
    ready_pct         = 100;
    gen++;
    base = frames_out;
    for (int b = 0; b < 40; b++) begin
      issue_local(gen, b, 0, 7, 0, f);
      expect_q.push_back(merged(f, 1, f, 0, f, 0, 1, 0));
      repeat (47) @(negedge clk);
    end
    wait_out(base + 40, 3 * CTO_E + 40 * 4 * PIPE_BUNDLE);
    check_paced("E5", gen, 40);
    expect_counts("E5 long pilot", 40, 0, 0);

    // ------------------------------------------------------------------------
    // Result
    // ------------------------------------------------------------------------
    repeat (50) @(negedge clk);
    if (expect_q.size() != 0) error($sformatf("%0d frames never came", expect_q.size()));
    if (taken_expect.size() != 0) error("bundles read but not reported taken");
    if (n_overflow != 0) error("queue overflow");
    $display("%s: %0d local bundles, %0d taken", NAME, local_count, n_taken);
    done = 1'b1;
  end

  /* verilator lint_on BLKSEQ */

endmodule

// ============================================================================
// Test top
// ============================================================================
module tb_gram;

  logic clk;
  int   seed;
  logic start;
  logic done  [5];
  int   errors[5];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tb_gram_h #(
      .NKR_ANTENNAS(64),
      .NKR_LAYERS  (16),
      .SEED_OFS    (1),
      .NAME        ("A64 K16")
  ) u_k16 (
      .clk   (clk),
      .start (start),
      .seed  (seed),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_gram_h #(
      .NKR_ANTENNAS(64),
      .NKR_LAYERS  (8),
      .SEED_OFS    (2),
      .NAME        ("A64 K8")
  ) u_k8 (
      .clk   (clk),
      .start (start),
      .seed  (seed),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_gram_h #(
      .NKR_ANTENNAS(64),
      .NKR_LAYERS  (4),
      .SEED_OFS    (3),
      .NAME        ("A64 K4")
  ) u_k4 (
      .clk   (clk),
      .start (start),
      .seed  (seed),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_gram_h #(
      .NKR_ANTENNAS(16),
      .NKR_LAYERS  (16),
      .SEED_OFS    (4),
      .NAME        ("A16 K16")
  ) u_a16 (
      .clk   (clk),
      .start (start),
      .seed  (seed),
      .done  (done[3]),
      .errors(errors[3])
  );

  // The single-chip reference build of the two-chip tree
  tb_gram_h #(
      .NKR_ANTENNAS(128),
      .NKR_LAYERS  (16),
      .SEED_OFS    (5),
      .NAME        ("A128 K16")
  ) u_a128 (
      .clk   (clk),
      .start (start),
      .seed  (seed),
      .done  (done[4]),
      .errors(errors[4])
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    start = 1'b0;
    #20;
    start = 1'b1;
    wait (done[0] && done[1] && done[2] && done[3] && done[4]);
    if (errors[0] + errors[1] + errors[2] + errors[3] + errors[4] == 0) begin
      $display("PASS tb_gram");
    end else begin
      $display("FAIL tb_gram: errors %0d %0d %0d %0d %0d (K16, K8, K4, A16, A128)", errors[0],
               errors[1], errors[2], errors[3], errors[4]);
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $display("FAIL tb_gram: watchdog");
    $finish;
  end

endmodule
