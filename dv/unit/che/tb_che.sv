// ============================================================================
// tb_che.sv  Unit test of the channel estimator
// ============================================================================

// The model and checkers update testbench variables with blocking
// assignments at the clock, and the bench reset is sampled at the clock
// while the design uses it asynchronously.
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */

// ============================================================================
// Expected bundle
// ============================================================================
class che_bundle;
  int          gen;
  int          bundle;
  logic [43:0] snap;
  bit          bad;
  int          nsc;
  longint      energy;
  bit          est_sat;
  bit          unset;
  longint      resid;
  int          dof;
  int          last_beat_time;
  // Estimates as {Q, I} words, [antenna][layer]
  logic [35:0] word[][];
endclass

// ============================================================================
// Bench at one antenna count
// ============================================================================
module che_bench #(
    parameter int    NKR_ANTENNAS = 64,
    parameter int    NKR_LAYERS   = 16,
    parameter int    NKR_PRBS     = 273,
    parameter string NAME         = "che"
) (
    input  logic clk,
    input  int   seed,
    output logic finished,
    output int   errors
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam int RE_CYCLES = 4;

  // A table access waits at most for one pilot lookup
  localparam int ACCESS_WAIT_MAX = 3;

  // Bundles that che holds from their first RE to their che_done
  localparam int CONTEXTS = 4;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                      rst_n;
  logic                      ing_pil_valid;
  logic [    NKR_BEAT_W-1:0] ing_pil_data;
  logic [NKR_BEAT_IDX_W-1:0] ing_pil_beat;
  logic                      ing_pil_last;
  logic [     NKR_TAG_W-1:0] ing_pil_tag;
  logic [  NKR_BUNDLE_W-1:0] ing_pil_bundle;
  logic                      ing_pil_bundle_first;
  logic                      ing_pil_bundle_last;
  logic [    NKR_SNAP_W-1:0] ing_pil_snap;
  logic [    NKR_FLAG_W-1:0] ing_pil_flags;
  logic                      ing_sym_start;
  logic                      seq_pil_req;
  logic                      seq_pil_we;
  logic [      NKR_SC_W-1:0] seq_pil_addr;
  logic [              31:0] seq_pil_wdata;
  logic                      che_pil_ack;
  logic [              31:0] che_pil_rdata;
  logic                      che_alloc_valid;
  logic [     NKR_GEN_W-1:0] che_alloc_gen;
  logic [  NKR_BUNDLE_W-1:0] che_alloc_bundle;
  logic [    NKR_SNAP_W-1:0] che_alloc_snap;
  logic                      che_alloc_first;
  logic                      wst_alloc_done;
  logic                      wst_alloc_ok;
  logic [NKR_WST_SLOT_W-1:0] wst_alloc_slot;
  logic                      che_wr_valid;
  logic [NKR_WST_SLOT_W-1:0] che_wr_slot;
  logic [NKR_QUAD_IDX_W-1:0] che_wr_quad;
  logic [    NKR_QUAD_W-1:0] che_wr_data;
  logic                      che_done_valid;
  logic [NKR_WST_SLOT_W-1:0] che_done_slot;
  logic [     NKR_GEN_W-1:0] che_done_gen;
  logic [  NKR_BUNDLE_W-1:0] che_done_bundle;
  logic [    NKR_SNAP_W-1:0] che_done_snap;
  logic [   NKR_RESID_W-1:0] che_done_resid;
  logic [     NKR_DOF_W-1:0] che_done_dof;
  logic [      NKR_BF_W-1:0] che_done_flags;
  logic [     NKR_ERR_W-1:0] che_err;
  logic [     NKR_CNT_W-1:0] che_cnt;

  nkr_che #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ing_pil_valid       (ing_pil_valid),
      .ing_pil_data        (ing_pil_data),
      .ing_pil_beat        (ing_pil_beat),
      .ing_pil_last        (ing_pil_last),
      .ing_pil_tag         (ing_pil_tag),
      .ing_pil_bundle      (ing_pil_bundle),
      .ing_pil_bundle_first(ing_pil_bundle_first),
      .ing_pil_bundle_last (ing_pil_bundle_last),
      .ing_pil_snap        (ing_pil_snap),
      .ing_pil_flags       (ing_pil_flags),
      .ing_sym_start       (ing_sym_start),
      .seq_pil_req         (seq_pil_req),
      .seq_pil_we          (seq_pil_we),
      .seq_pil_addr        (seq_pil_addr),
      .seq_pil_wdata       (seq_pil_wdata),
      .che_pil_ack         (che_pil_ack),
      .che_pil_rdata       (che_pil_rdata),
      .che_alloc_valid     (che_alloc_valid),
      .che_alloc_gen       (che_alloc_gen),
      .che_alloc_bundle    (che_alloc_bundle),
      .che_alloc_snap      (che_alloc_snap),
      .che_alloc_first     (che_alloc_first),
      .wst_alloc_done      (wst_alloc_done),
      .wst_alloc_ok        (wst_alloc_ok),
      .wst_alloc_slot      (wst_alloc_slot),
      .che_wr_valid        (che_wr_valid),
      .che_wr_slot         (che_wr_slot),
      .che_wr_quad         (che_wr_quad),
      .che_wr_data         (che_wr_data),
      .che_done_valid      (che_done_valid),
      .che_done_slot       (che_done_slot),
      .che_done_gen        (che_done_gen),
      .che_done_bundle     (che_done_bundle),
      .che_done_snap       (che_done_snap),
      .che_done_resid      (che_done_resid),
      .che_done_dof        (che_done_dof),
      .che_done_flags      (che_done_flags),
      .che_err             (che_err),
      .che_cnt             (che_cnt)
  );

  // ==========================================================================
  // Utilities
  // ==========================================================================
  int unsigned rng;
  int          cycle;

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  task automatic error(string message);
    if (errors < 20) begin
      $display("ERROR %s at cycle %0d: %s", NAME, cycle, message);
    end
    errors++;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Reference arithmetic, architecture section 3.2
  // ==========================================================================
  function automatic longint rnd(longint value, int shift);
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic longint sat(longint value, int width);
    longint limit = (longint'(1) << (width - 1)) - 1;
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic longint recip(int n);
    if (n < 1 || n > 84) return 0;
    return ((longint'(1) << 25) + longint'(n)) / longint'(2 * n);
  endfunction

  // ==========================================================================
  // Configuration of a pilot symbol
  // ==========================================================================
  int cfg_k;
  int cfg_l;
  int cfg_p;
  int cfg_f;
  int cfg_first;
  int cfg_count;
  int cfg_id;

  function automatic logic [43:0] make_snap();
    logic [43:0] snap = '0;
    snap[NKR_SNAP_K_LSB+:5]     = 5'(cfg_k);
    snap[NKR_SNAP_L_LSB+:3]     = 3'(cfg_l);
    snap[NKR_SNAP_P_LSB+:3]     = 3'(cfg_p);
    snap[NKR_SNAP_F_LSB+:3]     = 3'(cfg_f);
    snap[NKR_SNAP_FIRST_LSB+:9] = 9'(cfg_first);
    snap[NKR_SNAP_COUNT_LSB+:9] = 9'(cfg_count);
    snap[NKR_SNAP_ID_LSB+:8]    = 8'(cfg_id);
    return snap;
  endfunction

  function automatic int bundle_count();
    int nb = cfg_count / cfg_p;
    return (nb < 1) ? 1 : nb;
  endfunction

  // Bundle of a subcarrier and its first and last subcarrier
  function automatic void bundle_of(input int sc, output int bundle, output int first_sc,
                                    output int last_sc, output bit in_range);
    int prb = sc / 12;
    int rel = prb - cfg_first;
    int nb = bundle_count();
    in_range = rel >= 0 && rel < cfg_count;
    bundle   = in_range ? rel / cfg_p : 0;
    if (bundle > nb - 1) bundle = nb - 1;
    first_sc = 12 * (cfg_first + bundle * cfg_p);
    last_sc  = (bundle == nb - 1) ? 12 * (cfg_first + cfg_count) - 1 :
                                    12 * (cfg_first + (bundle + 1) * cfg_p) - 1;
  endfunction

  // ==========================================================================
  // Scenario controls
  // ==========================================================================
  // Sparse burst: the first sparse_bundles bundles send only their first
  // subcarrier, one RE every RE_CYCLES, so each is cut by the next one while
  // its context waits for its che_done.
  int        sparse_bundles;
  int        burst_ctx_used;
  bit        burst_on;
  int        bundles_dropped;

  // Table writes placed in the pilot symbol: the write is requested in slot
  // at_slot of RE at_re and names the entry of RE target_re
  typedef struct {
    int at_re;
    int at_slot;
    int target_re;
  } timed_write_t;

  timed_write_t timed_writes[$];
  int           table_writes_timed;

  // ==========================================================================
  // Pilot table model and register port driver
  // ==========================================================================
  logic [31:0] table_model[4096];
  bit          table_written[4096];
  int          seq_pending;
  int          seq_req_cycle;
  int          seq_wait_max;
  int          seq_reads_checked;
  int          seq_after_reset_ack;

  typedef struct {
    bit          we;
    int          addr;
    logic [31:0] wdata;
  } seq_op_t;

  seq_op_t seq_queue[$];

  initial begin
    seq_pil_req   = 1'b0;
    seq_pil_we    = 1'b0;
    seq_pil_addr  = '0;
    seq_pil_wdata = '0;
    forever begin
      @(negedge clk);
      if (!seq_pil_req && seq_queue.size() != 0 && rst_n) begin
        automatic seq_op_t op = seq_queue.pop_front();
        seq_pil_req   = 1'b1;
        seq_req_cycle = cycle;
        seq_pil_we    = op.we;
        seq_pil_addr  = 12'(op.addr);
        seq_pil_wdata = op.wdata;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && seq_pil_req && che_pil_ack) begin
      if (cycle - seq_req_cycle > seq_wait_max) seq_wait_max = cycle - seq_req_cycle;
      if (seq_pil_we) begin
        table_model[seq_pil_addr]   = seq_pil_wdata;
        table_written[seq_pil_addr] = 1'b1;
      end else begin
        seq_reads_checked++;
        if (che_pil_rdata !== table_model[seq_pil_addr]) begin
          error($sformatf("table read %0d gave %h, expected %h", seq_pil_addr, che_pil_rdata,
                          table_model[seq_pil_addr]));
        end
      end
      seq_pending--;
      #1 seq_pil_req = 1'b0;
    end
  end

  task automatic seq_access(bit we, int addr, logic [31:0] wdata);
    seq_op_t op;
    op.we    = we;
    op.addr  = addr;
    op.wdata = wdata;
    seq_queue.push_back(op);
    seq_pending++;
  endtask

  task automatic timed_write(int at_re, int at_slot, int target_re);
    timed_write_t write;
    write.at_re     = at_re;
    write.at_slot   = at_slot;
    write.target_re = target_re;
    timed_writes.push_back(write);
  endtask

  task automatic seq_wait();
    while (seq_pending != 0) @(posedge clk);
  endtask

  // Unit-modulus pilot of random phase, Q1.14
  function automatic logic [31:0] random_pilot();
    real angle = 6.283185307179586 * real'(next_random() % 65536) / 65536.0;
    int pi = int'($rtoi($floor(16384.0 * $cos(angle) + 0.5)));
    int pq = int'($rtoi($floor(16384.0 * $sin(angle) + 0.5)));
    return {16'(pq), 16'(pi)};
  endfunction

  task automatic load_pilots(int first_sc, int count);
    for (int sc = first_sc; sc < first_sc + count; sc++) begin
      seq_access(1'b1, sc, random_pilot());
    end
    seq_wait();
  endtask

  // ==========================================================================
  // Weight store stand-in
  // ==========================================================================
  typedef struct {
    bit ok;
    int slot;
  } alloc_t;

  alloc_t             alloc_of[int];
  int                 alloc_fail_every;
  int                 alloc_count;
  int                 alloc_fails;
  int                 next_slot;
  logic               alloc_s1;
  logic               alloc_s2;
  bit                 alloc_ok_s1;
  bit                 alloc_ok_s2;
  int                 alloc_slot_s1;
  int                 alloc_slot_s2;
  che_bundle          alloc_expect[$];

  // Row storage of the slots in use
  logic [NKR_QUAD_W-1:0] slot_quad[int][int];
  int                    slot_writes[int];
  int                    slot_first_write[int];
  int                    slot_last_write[int];
  int                    slot_key[int];

  assign wst_alloc_done = alloc_s2;
  assign wst_alloc_ok   = alloc_ok_s2;
  assign wst_alloc_slot = NKR_WST_SLOT_W'(alloc_slot_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_s1 <= 1'b0;
      alloc_s2 <= 1'b0;
    end else begin
      alloc_s2      <= alloc_s1;
      alloc_ok_s2   <= alloc_ok_s1;
      alloc_slot_s2 <= alloc_slot_s1;
      alloc_s1      <= che_alloc_valid;
      if (che_alloc_valid) begin
        alloc_t answer;
        automatic int key = int'(che_alloc_gen) * 256 + int'(che_alloc_bundle);
        alloc_count++;
        answer.ok   = !(alloc_fail_every != 0 && alloc_count % alloc_fail_every == 0);
        answer.slot = next_slot;
        next_slot   = (next_slot + 1) % NKR_WST_SLOTS;
        if (!answer.ok) alloc_fails++;
        alloc_of[key] = answer;
        alloc_ok_s1   <= answer.ok;
        alloc_slot_s1 <= answer.slot;
        if (answer.ok) begin
          slot_writes[answer.slot] = 0;
          slot_key[answer.slot]    = key;
          slot_quad.delete(answer.slot);
        end
        // Request against the expected opening order
        if (alloc_expect.size() == 0) begin
          error($sformatf("unexpected allocation gen %h bundle %0d", che_alloc_gen,
                          che_alloc_bundle));
        end else begin
          automatic che_bundle expect_open = alloc_expect.pop_front();
          if (int'(che_alloc_gen) != expect_open.gen ||
              int'(che_alloc_bundle) != expect_open.bundle ||
              che_alloc_snap !== expect_open.snap) begin
            error($sformatf("allocation gen %h bundle %0d, expected gen %h bundle %0d",
                            che_alloc_gen, che_alloc_bundle, expect_open.gen,
                            expect_open.bundle));
          end
        end
      end
      if (che_wr_valid) begin
        automatic int slot = int'(che_wr_slot);
        automatic int quad = int'(che_wr_quad);
        if (!slot_writes.exists(slot)) begin
          error($sformatf("write to slot %0d that is not allocated", slot));
        end else begin
          if (slot_writes[slot] == 0) slot_first_write[slot] = cycle;
          slot_last_write[slot] = cycle;
          slot_writes[slot]++;
          if (slot_quad.exists(slot) && slot_quad[slot].exists(quad)) begin
            error($sformatf("quad %0d of slot %0d written twice", quad, slot));
          end
          slot_quad[slot][quad] = che_wr_data;
        end
      end
    end
  end

  // ==========================================================================
  // Pilot beat driver
  // ==========================================================================
  typedef struct {
    bit                         valid;
    logic [NKR_BEAT_W-1:0]      data;
    int                         beat;
    bit                         last;
    logic [NKR_TAG_W-1:0]       tag;
    int                         bundle;
    bit                         first_sc;
    bit                         last_sc;
    logic [NKR_SNAP_W-1:0]      snap;
    logic [NKR_FLAG_W-1:0]      flags;
    bit                         sym_start;
    int                         mark;
    bit                         table_we;
    int                         table_addr;
    logic [31:0]                table_data;
    int                         burst;
  } beat_t;

  beat_t beat_queue[$];
  int    beat_time[int];

  initial begin
    ing_pil_valid = 1'b0;
    ing_sym_start = 1'b0;
    forever begin
      @(negedge clk);
      ing_pil_valid = 1'b0;
      ing_sym_start = 1'b0;
      if (beat_queue.size() != 0 && rst_n) begin
        automatic beat_t beat = beat_queue.pop_front();
        ing_pil_valid        = beat.valid;
        ing_pil_data         = beat.data;
        ing_pil_beat         = NKR_BEAT_IDX_W'(beat.beat);
        ing_pil_last         = beat.last;
        ing_pil_tag          = beat.tag;
        ing_pil_bundle       = NKR_BUNDLE_W'(beat.bundle);
        ing_pil_bundle_first = beat.first_sc;
        ing_pil_bundle_last  = beat.last_sc;
        ing_pil_snap         = beat.snap;
        ing_pil_flags        = beat.flags;
        ing_sym_start        = beat.sym_start;
        if (beat.mark >= 0) beat_time[beat.mark] = cycle;

        // Table write at a set cycle of the pilot symbol
        if (beat.table_we) begin
          if (seq_pil_req || seq_queue.size() != 0) begin
            error("table write of the pilot symbol meets another access");
          end
          seq_pil_req   = 1'b1;
          seq_req_cycle = cycle;
          seq_pil_we    = 1'b1;
          seq_pil_addr  = 12'(beat.table_addr);
          seq_pil_wdata = beat.table_data;
          seq_pending++;
          table_writes_timed++;
        end
        if (beat.burst == 1) burst_on = 1;
        if (beat.burst == 2) burst_on = 0;
      end
    end
  end

  task automatic idle(int cycles);
    beat_t beat;
    beat.valid     = 0;
    beat.table_we  = 0;
    beat.burst     = 0;
    beat.sym_start = 0;
    beat.mark      = -1;
    repeat (cycles) beat_queue.push_back(beat);
  endtask

  // A new symbol of another class: only its symbol start reaches che
  task automatic other_symbol_start();
    beat_t beat;
    if (model_open != null) model_close(1);
    model_any_opened = 0;
    beat.valid     = 0;
    beat.table_we  = 0;
    beat.burst     = 0;
    beat.sym_start = 1;
    beat.mark      = -1;
    beat_queue.push_back(beat);
  endtask

  task automatic drain();
    int quiet = 0;
    while (beat_queue.size() != 0) @(posedge clk);
    while (quiet < 200) begin
      @(posedge clk);
      quiet = (che_wr_valid || che_done_valid || che_alloc_valid) ? 0 : quiet + 1;
    end
  endtask

  // ==========================================================================
  // Pilot symbol generator and reference model
  // ==========================================================================
  typedef struct {
    int          sc;
    logic [31:0] y[];
    bit          framing;
    bit          range;
    logic [31:0] pilot;
    bit          pilot_set;
  } re_t;

  che_bundle done_expect[$];
  int        bundles_est_sat;
  int        bundles_no_slot;
  int        bundles_bad;
  int        bundles_unset;
  longint    resid_max;
  int        expect_est_sat;
  int        bundles_checked;
  int        bundles_valid;
  int        latency_first_max;
  int        latency_last_max;
  int        latency_done_max;
  int        antenna_profile[];
  int        amplitude;

  // Received REs of the bundle being built by the model
  re_t       model_res[$];
  che_bundle model_open;
  int        model_last_opened;
  bit        model_any_opened;
  int        model_gen_first;

  function automatic logic [31:0] random_sample(int antenna);
    int i;
    int q;
    case (antenna_profile[antenna])
      1: return 32'h0;
      2: begin
        i = (next_random() % 2 != 0) ? 32767 : -32767;
        q = (next_random() % 2 != 0) ? 32767 : -32768;
      end
      default: begin
        i = random_range(-amplitude, amplitude);
        q = random_range(-amplitude, amplitude);
      end
    endcase
    return {16'(q), 16'(i)};
  endfunction

  // Close the open bundle of the model and compute its expected results
  function automatic void model_close(bit truncated);
    che_bundle b = model_open;
    int nb = bundle_count();
    int prbs = (b.bundle == nb - 1) ? cfg_count - (nb - 1) * cfg_p : cfg_p;
    int blocks = 12 * prbs / cfg_l;
    int groups = (cfg_k + cfg_l - 1) / cfg_l;
    int first_sc = 12 * (cfg_first + b.bundle * cfg_p);
    longint s_i[][];
    longint s_q[][];
    longint energy = 0;
    longint projected = 0;
    if (truncated) b.bad = 1;
    b.nsc = model_res.size();
    s_i = new[NKR_ANTENNAS];
    s_q = new[NKR_ANTENNAS];
    foreach (s_i[a]) begin
      s_i[a] = new[NKR_LAYERS];
      s_q[a] = new[NKR_LAYERS];
      foreach (s_i[a][l]) begin
        s_i[a][l] = 0;
        s_q[a][l] = 0;
      end
    end

    // Despread sums
    foreach (model_res[r]) begin
      int offset = model_res[r].sc - first_sc;
      int block = offset / cfg_l;
      int pos = offset % cfg_l;
      int group = block % groups;
      logic [31:0] p = model_res[r].pilot;
      longint p_i = longint'(signed'(p[15:0]));
      longint p_q = longint'(signed'(p[31:16]));
      if (!model_res[r].pilot_set) b.unset = 1;
      if (model_res[r].framing) b.bad = 1;
      for (int a = 0; a < NKR_ANTENNAS; a++) begin
        longint y_i = longint'(signed'(model_res[r].y[a][15:0]));
        longint y_q = longint'(signed'(model_res[r].y[a][31:16]));
        longint z_i = sat(rnd(p_i * y_i + p_q * y_q, 12), NKR_Z_W);
        longint z_q = sat(rnd(p_i * y_q - p_q * y_i, 12), NKR_Z_W);
        energy += z_i * z_i + z_q * z_q;
        for (int c = 0; c < cfg_l; c++) begin
          int layer = group * cfg_l + c;
          int sign = ($countones(c & pos) % 2 != 0) ? -1 : 1;
          if (layer < NKR_LAYERS) begin
            s_i[a][layer] += sign * z_i;
            s_q[a][layer] += sign * z_q;
          end
        end
      end
    end

    // Estimates and projected energy
    b.word = new[NKR_ANTENNAS];
    b.est_sat = 0;
    for (int a = 0; a < NKR_ANTENNAS; a++) begin
      b.word[a] = new[NKR_LAYERS];
      for (int l = 0; l < NKR_LAYERS; l++) begin
        int group = l / cfg_l;
        int n_g = 0;
        longint r;
        longint h_i = 0;
        longint h_q = 0;
        for (int j = 0; j < blocks; j++) if (j % groups == group) n_g++;
        r = recip(cfg_l * n_g);
        if (l < cfg_k) begin
          logic [127:0] square;
          logic [127:0] product;
          h_i = rnd(s_i[a][l] * r, 26 - cfg_f);
          h_q = rnd(s_q[a][l] * r, 26 - cfg_f);
          if (h_i != sat(h_i, NKR_EST_W) || h_q != sat(h_q, NKR_EST_W)) b.est_sat = 1;
          h_i = sat(h_i, NKR_EST_W);
          h_q = sat(h_q, NKR_EST_W);
          square = 128'(s_i[a][l] * s_i[a][l]) + 128'(s_q[a][l] * s_q[a][l]);
          product = square * 128'(r) + (128'(1) << 23);
          projected += longint'(product >> 24);
        end
        b.word[a][l] = {18'(h_q), 18'(h_i)};
      end
    end
    b.energy = energy;
    b.resid  = energy - projected;
    b.dof    = (b.nsc > cfg_k) ? NKR_ANTENNAS * (b.nsc - cfg_k) : 0;
    if (b.bad || b.unset) b.est_sat = 0;
    done_expect.push_back(b);
    model_open = null;
    model_res.delete();
  endfunction

  // The burst ends at the entry after its last RE's beats, because a
  // che_done up to the clock edge that takes that RE frees a context for it.
  task automatic end_burst(int index);
    if (index == beat_queue.size()) idle(1);
    beat_queue[index].burst = 2;
  endtask

  // Generate one pilot symbol. skip_at skips the subcarrier at that index
  // into the range (-1 for none), stop_after truncates the symbol after that
  // many REs (0 for none), framing_at marks that RE malformed (-1 for none).
  task automatic pilot_symbol(int sfn, int slot, int symbol, int skip_at, int stop_after,
                              int framing_at, bit range_edges);
    logic [43:0] snap = make_snap();
    int gen = (sfn << 9) | (slot << 4) | symbol;
    int first_sc = 12 * cfg_first;
    int last_sc = 12 * (cfg_first + cfg_count) - 1;
    int sent = 0;
    bit first_beat = 1;
    bit in_burst = 0;
    int burst_end = 0;
    int list[$];
    logic [31:0] pending[int];

    if (range_edges && first_sc > 0) list.push_back(first_sc - 1);
    for (int sc = first_sc; sc <= last_sc; sc++) begin
      int bundle;
      int bundle_first_sc;
      int bundle_last_sc;
      bit in_range;
      if (skip_at >= 0 && sc - first_sc == skip_at) continue;
      bundle_of(sc, bundle, bundle_first_sc, bundle_last_sc, in_range);
      if (bundle < sparse_bundles && sc != bundle_first_sc) continue;
      list.push_back(sc);
    end
    if (range_edges && last_sc < 4095) list.push_back(last_sc + 1);

    // Model symbol start
    if (model_open != null) model_close(1);
    model_any_opened = 0;
    burst_ctx_used   = 0;

    foreach (list[n]) begin
      re_t re;
      int bundle;
      int bundle_first_sc;
      int bundle_last_sc;
      bit in_range;
      int mark;
      if (stop_after != 0 && sent == stop_after) break;
      re.sc = list[n];
      bundle_of(re.sc, bundle, bundle_first_sc, bundle_last_sc, in_range);
      re.range     = !in_range;
      re.framing   = (n == framing_at);
      re.y         = new[NKR_ANTENNAS];
      re.pilot     = pending.exists(re.sc) ? pending[re.sc] : table_model[re.sc];
      re.pilot_set = pending.exists(re.sc) || table_written[re.sc];
      foreach (re.y[a]) re.y[a] = random_sample(a);

      // End of the sparse burst, then a gap that lets every context retire
      if (in_burst && bundle >= sparse_bundles) begin
        end_burst(burst_end);
        idle(100);
        in_burst = 0;
      end

      // Model bundle tracking. Within the burst no che_done can come, so
      // every bundle past the fourth context finds none free.
      if (re.range) begin
        if (model_open != null) model_close(1);
      end else begin
        if (model_open != null && model_open.bundle != bundle) model_close(1);
        if (model_open == null && re.sc == bundle_first_sc &&
            (!model_any_opened || bundle > model_last_opened)) begin
          if (bundle < sparse_bundles && burst_ctx_used == CONTEXTS) begin
            bundles_dropped++;
          end else begin
            if (bundle < sparse_bundles) burst_ctx_used++;
            model_open        = new;
            model_open.gen    = gen;
            model_open.bundle = bundle;
            model_open.snap   = snap;
            model_open.bad    = 0;
            model_open.unset  = 0;
            model_last_opened = bundle;
            model_any_opened  = 1;
            alloc_expect.push_back(model_open);
          end
        end
        if (model_open != null) model_res.push_back(re);
      end
      mark = -1;
      if (model_open != null && re.sc == bundle_last_sc) begin
        mark = gen * 256 + bundle;
        model_open.last_beat_time = mark;
        model_close(0);
      end

      // Beats
      for (int b = 0; b < NKR_BEATS; b++) begin
        beat_t beat;
        beat.valid     = 1;
        beat.beat      = b;
        beat.last      = (b == NKR_BEATS - 1);
        beat.tag       = {12'(re.sc), 19'(gen)};
        beat.bundle    = bundle;
        beat.first_sc  = in_range && re.sc == bundle_first_sc;
        beat.last_sc   = in_range && re.sc == bundle_last_sc;
        beat.snap      = snap;
        beat.flags     = '0;
        beat.flags[NKR_FL_RANGE]   = re.range;
        beat.flags[NKR_FL_FRAMING] = re.framing;
        beat.sym_start = first_beat;
        beat.mark      = (b == NKR_BEATS - 1) ? mark : -1;
        beat.table_we  = 0;
        beat.burst     = (b == 0 && in_range && bundle < sparse_bundles && !in_burst) ? 1 : 0;
        for (int lane = 0; lane < NKR_LANES; lane++) begin
          beat.data[32*lane+:32] = re.y[16*b+lane];
        end
        beat_queue.push_back(beat);
        first_beat = 0;
      end
      if (in_range && bundle < sparse_bundles) begin
        in_burst  = 1;
        burst_end = beat_queue.size();
      end
      if (NKR_BEATS < RE_CYCLES) idle(RE_CYCLES - NKR_BEATS);

      // Table writes requested in this RE's cycles. The lookup at the RE's
      // first beat wins a collision, so a write takes effect from the next
      // RE on, and the value is the negated pilot so that every estimate of
      // the target's group changes.
      foreach (timed_writes[w]) begin
        if (timed_writes[w].at_re == n && timed_writes[w].target_re < list.size()) begin
          automatic int target = list[timed_writes[w].target_re];
          automatic int index = beat_queue.size() - RE_CYCLES + timed_writes[w].at_slot;
          automatic logic [31:0] value = table_model[target];
          value = {-value[31:16], -value[15:0]};
          beat_queue[index].table_we   = 1;
          beat_queue[index].table_addr = target;
          beat_queue[index].table_data = value;
          pending[target] = value;
        end
      end
      sent++;
    end
    if (in_burst) end_burst(burst_end);
  endtask

  // ==========================================================================
  // Done checker
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && che_done_valid) begin
      if (burst_on) error("che_done within the sparse burst, so a context was free");
      if (done_expect.size() == 0) begin
        error($sformatf("unexpected che_done gen %h bundle %0d", che_done_gen, che_done_bundle));
      end else begin
        automatic che_bundle b = done_expect.pop_front();
        automatic int key = b.gen * 256 + b.bundle;
        automatic alloc_t answer = alloc_of[key];
        automatic bit valid = !b.bad && !b.unset && answer.ok;
        automatic logic [15:0] flags = '0;
        flags[NKR_BF_INVALID] = !valid;
        flags[NKR_BF_NO_SLOT] = !answer.ok;
        flags[NKR_BF_EST_SAT] = valid && b.est_sat;
        bundles_checked++;
        if (flags[NKR_BF_EST_SAT]) bundles_est_sat++;
        if (flags[NKR_BF_NO_SLOT]) bundles_no_slot++;
        if (b.bad) bundles_bad++;
        if (b.unset) bundles_unset++;
        if (int'(che_done_gen) != b.gen || int'(che_done_bundle) != b.bundle ||
            che_done_snap !== b.snap) begin
          error($sformatf("done gen %h bundle %0d, expected gen %h bundle %0d", che_done_gen,
                          che_done_bundle, b.gen, b.bundle));
        end else if (che_done_flags !== flags) begin
          error($sformatf("bundle %0d flags %h, expected %h", b.bundle, che_done_flags, flags));
        end else if (valid) begin
          automatic int slot = answer.slot;
          bundles_valid++;
          if (int'(che_done_slot) != slot) begin
            error($sformatf("bundle %0d slot %0d, expected %0d", b.bundle, che_done_slot, slot));
          end
          if (longint'(signed'(che_done_resid)) != b.resid) begin
            error($sformatf("bundle %0d residual %0d, expected %0d (%0d-bit port)", b.bundle,
                            longint'(signed'(che_done_resid)), b.resid, NKR_RESID_W));
          end
          if (b.resid > resid_max) resid_max = b.resid;
          if (int'(che_done_dof) != b.dof) begin
            error($sformatf("bundle %0d dof %0d, expected %0d", b.bundle, che_done_dof, b.dof));
          end
          if (!slot_writes.exists(slot) || slot_writes[slot] != NKR_QUADS) begin
            error($sformatf("bundle %0d has %0d quad writes", b.bundle,
                            slot_writes.exists(slot) ? slot_writes[slot] : -1));
          end else begin
            automatic int mismatches = 0;
            for (int q = 0; q < NKR_QUADS; q++) begin
              for (int r = 0; r < 4; r++) begin
                for (int l = 0; l < NKR_LAYERS; l++) begin
                  automatic logic [35:0] got = slot_quad[slot][q][r*NKR_ROW_W+36*l+:36];
                  if (got !== b.word[4*q+r][l]) begin
                    if (mismatches < 4) begin
                      error($sformatf("bundle %0d antenna %0d layer %0d estimate %h, expected %h",
                                      b.bundle, 4 * q + r, l, got, b.word[4*q+r][l]));
                    end
                    mismatches++;
                  end
                end
              end
            end
            if (beat_time.exists(b.last_beat_time)) begin
              automatic int first_latency = slot_first_write[slot] - beat_time[b.last_beat_time];
              automatic int last_latency = slot_last_write[slot] - beat_time[b.last_beat_time];
              if (first_latency > latency_first_max) latency_first_max = first_latency;
              if (last_latency > latency_last_max) latency_last_max = last_latency;
              if (cycle - beat_time[b.last_beat_time] > latency_done_max) begin
                latency_done_max = cycle - beat_time[b.last_beat_time];
              end
              if (cycle - beat_time[b.last_beat_time] != NKR_CHE_DONE_LAT) begin
                error($sformatf("bundle %0d done %0d cycles after its last beat, expected %0d",
                                b.bundle, cycle - beat_time[b.last_beat_time], NKR_CHE_DONE_LAT));
              end
            end
          end
        end else begin
          if (answer.ok && slot_writes.exists(answer.slot) && slot_writes[answer.slot] != 0) begin
            error($sformatf("invalid bundle %0d wrote rows", b.bundle));
          end
        end
        if (answer.ok) begin
          slot_writes.delete(answer.slot);
          slot_quad.delete(answer.slot);
        end
      end
    end
  end

  // Estimate saturation events
  int est_sat_count;
  int est_sat_errs;
  int framing_errs;
  int unset_errs;
  int no_slot_errs;

  always @(posedge clk) begin
    if (rst_n) begin
      if (che_cnt[NKR_CNT_EST_SAT]) est_sat_count++;
      if (che_err[NKR_ERR_EST_SAT]) est_sat_errs++;
      if (che_err[NKR_ERR_FRAMING]) framing_errs++;
      if (che_err[NKR_ERR_PILOT_UNSET]) unset_errs++;
      if (che_err[NKR_ERR_NO_SLOT]) no_slot_errs++;
    end
  end

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    beat_queue.delete();
    seq_queue.delete();
    seq_pending = 0;
    seq_pil_req = 1'b0;
    done_expect.delete();
    alloc_expect.delete();
    model_open = null;
    model_res.delete();
    slot_writes.delete();
    slot_quad.delete();
    foreach (table_model[i]) table_model[i] = '0;
    foreach (table_written[i]) table_written[i] = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_cfg(int k, int l, int p, int f, int first, int count);
    cfg_k     = k;
    cfg_l     = l;
    cfg_p     = p;
    cfg_f     = f;
    cfg_first = first;
    cfg_count = count;
    cfg_id    = (cfg_id + 1) % 256;
  endtask

  task automatic normal_profile();
    foreach (antenna_profile[a]) antenna_profile[a] = 0;
  endtask

  task automatic run_case(string label);
    drain();
    if (done_expect.size() != 0 || alloc_expect.size() != 0) begin
      error($sformatf("%s: %0d bundles and %0d allocations missing", label, done_expect.size(),
                      alloc_expect.size()));
      done_expect.delete();
      alloc_expect.delete();
    end
    $display("%s: %s done, %0d bundles checked, %0d errors", NAME, label, bundles_checked,
             errors);
  endtask

  initial begin
    automatic int sym = 0;
    finished = 0;
    errors = 0;
    cycle = 0;
    cfg_id = 0;
    alloc_fail_every = 0;
    sparse_bundles = 0;
    burst_on = 0;
    bundles_dropped = 0;
    table_writes_timed = 0;
    no_slot_errs = 0;
    amplitude = 2000;
    antenna_profile = new[NKR_ANTENNAS];
    normal_profile();
    // Reset falls before the first clock edge, so every flop sees it
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    #0.5;
    rng = 32'h1234_5678 ^ (seed * 32'h9E37_79B9) ^ NKR_ANTENNAS;
    foreach (table_model[i]) table_model[i] = '0;
    foreach (table_written[i]) table_written[i] = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Access in the first cycle after reset, an unwritten entry reads zero
    seq_access(1'b0, 77, 32'h0);
    seq_wait();
    if (seq_wait_max > ACCESS_WAIT_MAX) begin
      error($sformatf("first table access after reset took %0d cycles", seq_wait_max));
    end
    load_pilots(0, 12 * NKR_PRBS);

    if (NKR_ANTENNAS == 64) begin
      // Full carrier, L = 4, K = 16, P = 2, odd last bundle of 3 PRBs
      set_cfg(16, 4, 2, 4, 0, 273);
      pilot_symbol(1, 2, 3, -1, 0, -1, 0);
      run_case("L4 K16 P2 273 PRBs");

      // 136 back-to-back 1-PRB bundles, L = 2, K = 5
      set_cfg(5, 2, 1, 3, 100, 136);
      pilot_symbol(1, 3, 2, -1, 0, -1, 1);
      run_case("L2 K5 P1 136 bundles");

      // P = 4 with a 6-PRB last bundle, K = 13 not a multiple of L
      set_cfg(13, 4, 4, 2, 7, 30);
      pilot_symbol(1, 4, 2, -1, 0, -1, 1);
      run_case("L4 K13 P4 odd edge");

      // K = 1, L = 2, P = 2 with a 3-PRB last bundle and F = 6
      set_cfg(1, 2, 2, 6, 200, 9);
      pilot_symbol(1, 5, 2, -1, 0, -1, 0);
      run_case("L2 K1 P2");

      // K = 16 at L = 2, and K = 13 at L = 2 with a missing subcarrier
      set_cfg(16, 2, 2, 5, 40, 12);
      pilot_symbol(1, 6, 2, -1, 0, -1, 0);
      set_cfg(13, 2, 4, 4, 60, 13);
      pilot_symbol(1, 6, 3, 29, 0, -1, 0);
      run_case("L2 K16, L2 K13 missing subcarrier");

      // All-zero and saturated antennas, estimates that clamp
      antenna_profile[5]  = 1;
      antenna_profile[17] = 2;
      antenna_profile[40] = 2;
      amplitude = 30000;
      set_cfg(8, 4, 2, 6, 20, 10);
      pilot_symbol(1, 7, 2, -1, 0, -1, 0);
      run_case("zero and saturated antennas");
      normal_profile();
      amplitude = 2000;

      // Truncated pilot symbol followed by a data symbol, then one cut
      // short by the next pilot symbol
      set_cfg(16, 4, 2, 4, 0, 20);
      pilot_symbol(1, 8, 2, -1, 100, -1, 0);
      other_symbol_start();
      idle(40);
      pilot_symbol(1, 8, 4, -1, 55, -1, 0);
      pilot_symbol(1, 8, 5, -1, 0, -1, 0);
      run_case("truncated pilot symbols");

      // Malformed RE and failed allocations
      set_cfg(12, 4, 1, 4, 30, 20);
      alloc_fail_every = 3;
      pilot_symbol(1, 9, 2, -1, 0, 30, 0);
      run_case("framing and no slot");
      alloc_fail_every = 0;

      // Table access during pilot traffic
      set_cfg(16, 4, 2, 4, 0, 100);
      pilot_symbol(1, 10, 2, -1, 0, -1, 0);
      for (int n = 0; n < 200; n++) begin
        if (next_random() % 2 != 0) seq_access(1'b1, random_range(3300, 4095), next_random());
        else seq_access(1'b0, random_range(0, 4095), '0);
      end
      run_case("table access during traffic");
      if (seq_pending != 0) error("table accesses not answered");

      // Reset in mid-traffic, then a table access in the first cycle after
      set_cfg(16, 4, 2, 4, 0, 50);
      pilot_symbol(1, 11, 2, -1, 0, -1, 0);
      repeat (300) @(posedge clk);
      reset_dut(3);
      seq_access(1'b0, 1000, '0);
      seq_wait();
      load_pilots(0, 12 * 60);
      pilot_symbol(1, 12, 2, -1, 0, -1, 0);
      run_case("reset in traffic");

      // Entries from PRB 60 on are not written since the reset, so those
      // bundles and the one across the edge are invalid
      set_cfg(16, 4, 2, 4, 55, 12);
      pilot_symbol(1, 13, 2, -1, 0, -1, 0);
      run_case("unwritten pilot entries");
      if (bundles_unset == 0 || unset_errs != bundles_unset) begin
        error($sformatf("PILOT_UNSET raised %0d times for %0d bundles", unset_errs,
                        bundles_unset));
      end

      // Full-scale input on every antenna, with a 7-PRB last bundle
      load_pilots(0, 12 * NKR_PRBS);
      for (int a = 0; a < NKR_ANTENNAS; a++) antenna_profile[a] = 2;
      set_cfg(1, 2, 4, 1, 100, 11);
      pilot_symbol(1, 14, 2, -1, 0, -1, 0);
      run_case("full-scale 7-PRB bundle");
      normal_profile();
      if (resid_max < (longint'(1) << 47)) begin
        error($sformatf("largest residual %0d does not exceed 2^47", resid_max));
      end
    end else begin
      // Reduced bench: one RE a beat every four cycles
      set_cfg(16, 4, 2, 4, 0, 40);
      pilot_symbol(2, 1, 2, -1, 0, -1, 1);
      run_case("L4 K16 P2");
      set_cfg(5, 2, 1, 2, 3, 30);
      pilot_symbol(2, 2, 2, 7, 0, -1, 0);
      run_case("L2 K5 P1 missing subcarrier");
      set_cfg(13, 4, 4, 3, 10, 11);
      pilot_symbol(2, 3, 2, -1, 70, -1, 0);
      pilot_symbol(2, 3, 3, -1, 0, -1, 0);
      run_case("L4 K13 P4 truncated");

      // Saturated and all-zero antennas, estimates that clamp
      antenna_profile[3]  = 2;
      antenna_profile[10] = 2;
      antenna_profile[12] = 1;
      amplitude = 30000;
      set_cfg(8, 4, 2, 6, 20, 6);
      pilot_symbol(2, 4, 2, -1, 0, -1, 0);
      run_case("saturated antennas");
      normal_profile();
      amplitude = 2000;

      // Every second allocation refused
      set_cfg(12, 4, 1, 4, 30, 6);
      alloc_fail_every = 2;
      pilot_symbol(2, 5, 2, -1, 0, -1, 0);
      run_case("no slot");
      alloc_fail_every = 0;

      // Six bundles of one RE each, two more than the contexts, then two
      // whole bundles after a gap
      set_cfg(4, 2, 1, 3, 50, 8);
      sparse_bundles = 6;
      pilot_symbol(2, 6, 2, -1, 0, -1, 0);
      run_case("no free context");
      sparse_bundles = 0;
      if (bundles_dropped != 6 - CONTEXTS) begin
        error($sformatf("model dropped %0d bundles, expected %0d", bundles_dropped,
                        6 - CONTEXTS));
      end

      // Table writes within the pilot symbol: one meets the lookup of its own
      // entry, one meets the lookup before its entry's, one is served in the
      // cycle before its entry's lookup and one names an entry already read
      set_cfg(16, 4, 2, 4, 30, 4);
      timed_write(5, 0, 5);
      timed_write(9, 0, 10);
      timed_write(14, RE_CYCLES - 1, 15);
      timed_write(19, 1, 2);
      pilot_symbol(2, 7, 2, -1, 0, -1, 0);
      run_case("table writes in the pilot symbol");
      foreach (timed_writes[w]) begin
        seq_access(1'b0, 12 * cfg_first + timed_writes[w].target_re, '0);
      end
      seq_wait();
      if (table_writes_timed != timed_writes.size()) begin
        error($sformatf("%0d of %0d timed table writes issued", table_writes_timed,
                        timed_writes.size()));
      end
      timed_writes.delete();
    end

    $display("%s: %0d bundles, %0d valid, %0d table reads, latency first row %0d, last row %0d",
             NAME, bundles_checked, bundles_valid, seq_reads_checked, latency_first_max,
             latency_last_max);
    $display("%s: last pilot beat to che_done %0d cycles, table access wait %0d cycles", NAME,
             latency_done_max, seq_wait_max);
    $display("%s: largest residual %0d, %0d bundles with unwritten pilots", NAME, resid_max,
             bundles_unset);
    if (seq_wait_max > ACCESS_WAIT_MAX) begin
      error($sformatf("a table access waited %0d cycles", seq_wait_max));
    end
    $display("%s: %0d with EST_SAT, %0d without a slot, %0d truncated or malformed", NAME,
             bundles_est_sat, bundles_no_slot, bundles_bad);
    if (est_sat_count != bundles_est_sat || est_sat_errs != bundles_est_sat) begin
      error($sformatf("EST_SAT counted %0d and raised %0d times for %0d bundles", est_sat_count,
                      est_sat_errs, bundles_est_sat));
    end
    $display("%s: %0d without a free context, %0d table writes within a pilot symbol", NAME,
             bundles_dropped, table_writes_timed);
    if (framing_errs != bundles_dropped) begin
      error($sformatf("FRAMING raised %0d times for %0d bundles without a free context",
                      framing_errs, bundles_dropped));
    end
    if (no_slot_errs != alloc_fails || bundles_no_slot != alloc_fails) begin
      error($sformatf("NO_SLOT raised %0d times and flagged on %0d bundles for %0d refusals",
                      no_slot_errs, bundles_no_slot, alloc_fails));
    end
    if (bundles_est_sat == 0 || bundles_no_slot == 0 || bundles_bad == 0) begin
      error("a bundle outcome was not covered");
    end
    if (NKR_ANTENNAS == 16 && (bundles_dropped == 0 || table_writes_timed == 0)) begin
      error("no bundle without a free context or no table write within a pilot symbol");
    end
    if (latency_first_max > 40) error($sformatf("first row latency %0d", latency_first_max));
    if (latency_last_max > 64) error($sformatf("last row latency %0d", latency_last_max));
    finished = 1;
  end

endmodule

// ============================================================================
// Top
// ============================================================================
module tb_che;

  logic clk;
  int   seed;
  logic finished_64;
  logic finished_16;
  int   errors_64;
  int   errors_16;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  che_bench #(
      .NKR_ANTENNAS(64),
      .NAME        ("che64")
  ) u_bench_64 (
      .clk     (clk),
      .seed    (seed),
      .finished(finished_64),
      .errors  (errors_64)
  );

  che_bench #(
      .NKR_ANTENNAS(16),
      .NAME        ("che16")
  ) u_bench_16 (
      .clk     (clk),
      .seed    (seed),
      .finished(finished_16),
      .errors  (errors_16)
  );

  initial begin
    #2_000_000;
    $display("FAIL tb_che: timeout");
    $finish;
  end

  initial begin
    wait (finished_64 === 1'b1 && finished_16 === 1'b1);
    if (errors_64 + errors_16 == 0) begin
      $display("PASS tb_che");
    end else begin
      $display("FAIL tb_che: %0d errors", errors_64 + errors_16);
    end
    $finish;
  end

endmodule
