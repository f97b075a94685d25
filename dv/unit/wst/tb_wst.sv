// ============================================================================
// tb_wst.sv  Unit test of the weight store
// ============================================================================

module tb_wst #(
    parameter int NKR_ANTENNAS = 64,
    parameter int NKR_LAYERS   = 16,
    parameter int NKR_PRBS     = 273,
    parameter int WAIT_D_ONLY  = 0
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam int SLOTS = NKR_WST_SLOTS;
  localparam int SLOT_W = NKR_WST_SLOT_W;
  localparam int QUADS = NKR_QUADS;
  localparam int QUAD_IDX_W = NKR_QUAD_IDX_W;
  localparam int QUAD_W = NKR_QUAD_W;
  localparam int META_W = NKR_META_W;
  localparam int GENS = NKR_WST_GENS;
  localparam int BUNDLES = NKR_BUNDLES;
  localparam int REG_DEPTH = 4;

  // Model slot states
  localparam int S_EMPTY = 0;
  localparam int S_ESTIMATING = 1;
  localparam int S_ESTIMATED = 2;
  localparam int S_WAIT_D = 3;
  localparam int S_VALID = 4;
  localparam int S_INVALID = 5;

  // ==========================================================================
  // Clock, reset, random numbers, errors
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned rng;
  int          errors = 0;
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

  function automatic logic [QUAD_W-1:0] random_quad();
    logic [QUAD_W-1:0] word = '0;
    for (int i = 0; i < QUAD_W; i += 32) word = (word << 32) | QUAD_W'(next_random());
    return word;
  endfunction

  function automatic logic [META_W-1:0] random_meta();
    logic [META_W-1:0] word = '0;
    for (int i = 0; i < META_W; i += 32) word = (word << 32) | META_W'(next_random());
    return word;
  endfunction

  task automatic error(string message);
    if (errors < 20) $display("ERROR at %0t: %s", $time, message);
    if (errors == 0) first_error = message;
    errors++;
  endtask

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic [15:0] cfg_bundle_timeout;
  logic che_alloc_valid;
  logic [NKR_GEN_W-1:0] che_alloc_gen;
  logic [NKR_BUNDLE_W-1:0] che_alloc_bundle;
  logic [NKR_SNAP_W-1:0] che_alloc_snap;
  logic wst_alloc_done;
  logic wst_alloc_ok;
  logic [SLOT_W-1:0] wst_alloc_slot;
  logic che_wr_valid;
  logic [SLOT_W-1:0] che_wr_slot;
  logic [QUAD_IDX_W-1:0] che_wr_quad;
  logic [QUAD_W-1:0] che_wr_data;
  logic che_done_valid;
  logic [SLOT_W-1:0] che_done_slot;
  logic [NKR_BF_W-1:0] che_done_flags;
  logic gram_rd_req;
  logic [SLOT_W-1:0] gram_rd_slot;
  logic [QUAD_IDX_W-1:0] gram_rd_quad;
  logic wst_gram_rd_gnt;
  logic wst_gram_rd_valid;
  logic gram_taken_valid;
  logic [SLOT_W-1:0] gram_taken_slot;
  logic wgen_rd_req;
  logic [SLOT_W-1:0] wgen_rd_slot;
  logic [QUAD_IDX_W-1:0] wgen_rd_quad;
  logic wst_wgen_rd_gnt;
  logic wst_wgen_rd_valid;
  logic wgen_wr_req;
  logic [SLOT_W-1:0] wgen_wr_slot;
  logic [QUAD_IDX_W-1:0] wgen_wr_quad;
  logic [QUAD_W-1:0] wgen_wr_data;
  logic wst_wgen_wr_gnt;
  logic wgen_find_valid;
  logic [NKR_GEN_W-1:0] wgen_find_gen;
  logic [NKR_BUNDLE_W-1:0] wgen_find_bundle;
  logic wst_find_done;
  logic wst_find_ok;
  logic [SLOT_W-1:0] wst_find_slot;
  logic wgen_meta_valid;
  logic [SLOT_W-1:0] wgen_meta_slot;
  logic [META_W-1:0] wgen_meta_data;
  logic wgen_meta_state_valid;
  logic ld_req[2];
  logic [NKR_GEN_W-1:0] ld_gen[2];
  logic [NKR_BUNDLE_W-1:0] ld_bundle[2];
  logic wst_ld_done[2];
  logic [NKR_LD_W-1:0] wst_ld_status[2];
  logic [SLOT_W-1:0] wst_ld_slot[2];
  logic [META_W-1:0] wst_ld_meta[2];
  logic ld_retire[2];
  logic ld_rd_req[2];
  logic [SLOT_W-1:0] ld_rd_slot[2];
  logic [QUAD_IDX_W-1:0] ld_rd_quad[2];
  logic wst_ld_rd_gnt[2];
  logic wst_ld_rd_valid[2];
  logic dl_pin_bind_valid;
  logic dl_pin_bind_ctx;
  logic [NKR_GEN_W-1:0] dl_pin_bind_gen;
  logic wst_pin_bind_done;
  logic wst_pin_bind_ok;
  logic [NKR_SNAP_W-1:0] wst_pin_bind_snap;
  logic dl_pin_unpin_valid;
  logic dl_pin_unpin_ctx;
  logic [NKR_BUNDLE_W-1:0] dl_pin_unpin_bundle;
  logic dl_pin_release_valid;
  logic dl_pin_release_ctx;
  logic ing_hold_add;
  logic [NKR_GEN_W-1:0] ing_hold_gen;
  logic mac_hold_sub;
  logic [NKR_GEN_W-1:0] mac_hold_gen;
  logic [QUAD_W-1:0] wst_rd_data;
  logic [NKR_ERR_W-1:0] wst_err;
  logic [NKR_CNT_W-1:0] wst_cnt;

  nkr_wst #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_bundle_timeout   (cfg_bundle_timeout),
      .che_alloc_valid      (che_alloc_valid),
      .che_alloc_gen        (che_alloc_gen),
      .che_alloc_bundle     (che_alloc_bundle),
      .che_alloc_snap       (che_alloc_snap),
      .wst_alloc_done       (wst_alloc_done),
      .wst_alloc_ok         (wst_alloc_ok),
      .wst_alloc_slot       (wst_alloc_slot),
      .che_wr_valid         (che_wr_valid),
      .che_wr_slot          (che_wr_slot),
      .che_wr_quad          (che_wr_quad),
      .che_wr_data          (che_wr_data),
      .che_done_valid       (che_done_valid),
      .che_done_slot        (che_done_slot),
      .che_done_flags       (che_done_flags),
      .gram_rd_req          (gram_rd_req),
      .gram_rd_slot         (gram_rd_slot),
      .gram_rd_quad         (gram_rd_quad),
      .wst_gram_rd_gnt      (wst_gram_rd_gnt),
      .wst_gram_rd_valid    (wst_gram_rd_valid),
      .gram_taken_valid     (gram_taken_valid),
      .gram_taken_slot      (gram_taken_slot),
      .wgen_rd_req          (wgen_rd_req),
      .wgen_rd_slot         (wgen_rd_slot),
      .wgen_rd_quad         (wgen_rd_quad),
      .wst_wgen_rd_gnt      (wst_wgen_rd_gnt),
      .wst_wgen_rd_valid    (wst_wgen_rd_valid),
      .wgen_wr_req          (wgen_wr_req),
      .wgen_wr_slot         (wgen_wr_slot),
      .wgen_wr_quad         (wgen_wr_quad),
      .wgen_wr_data         (wgen_wr_data),
      .wst_wgen_wr_gnt      (wst_wgen_wr_gnt),
      .wgen_find_valid      (wgen_find_valid),
      .wgen_find_gen        (wgen_find_gen),
      .wgen_find_bundle     (wgen_find_bundle),
      .wst_find_done        (wst_find_done),
      .wst_find_ok          (wst_find_ok),
      .wst_find_slot        (wst_find_slot),
      .wgen_meta_valid      (wgen_meta_valid),
      .wgen_meta_slot       (wgen_meta_slot),
      .wgen_meta_data       (wgen_meta_data),
      .wgen_meta_state_valid(wgen_meta_state_valid),
      .ld0_req              (ld_req[0]),
      .ld0_gen              (ld_gen[0]),
      .ld0_bundle           (ld_bundle[0]),
      .wst_ld0_done         (wst_ld_done[0]),
      .wst_ld0_status       (wst_ld_status[0]),
      .wst_ld0_slot         (wst_ld_slot[0]),
      .wst_ld0_meta         (wst_ld_meta[0]),
      .ld0_retire           (ld_retire[0]),
      .ld0_rd_req           (ld_rd_req[0]),
      .ld0_rd_slot          (ld_rd_slot[0]),
      .ld0_rd_quad          (ld_rd_quad[0]),
      .wst_ld0_rd_gnt       (wst_ld_rd_gnt[0]),
      .wst_ld0_rd_valid     (wst_ld_rd_valid[0]),
      .ld1_req              (ld_req[1]),
      .ld1_gen              (ld_gen[1]),
      .ld1_bundle           (ld_bundle[1]),
      .wst_ld1_done         (wst_ld_done[1]),
      .wst_ld1_status       (wst_ld_status[1]),
      .wst_ld1_slot         (wst_ld_slot[1]),
      .wst_ld1_meta         (wst_ld_meta[1]),
      .ld1_retire           (ld_retire[1]),
      .ld1_rd_req           (ld_rd_req[1]),
      .ld1_rd_slot          (ld_rd_slot[1]),
      .ld1_rd_quad          (ld_rd_quad[1]),
      .wst_ld1_rd_gnt       (wst_ld_rd_gnt[1]),
      .wst_ld1_rd_valid     (wst_ld_rd_valid[1]),
      .dl_pin_bind_valid    (dl_pin_bind_valid),
      .dl_pin_bind_ctx      (dl_pin_bind_ctx),
      .dl_pin_bind_gen      (dl_pin_bind_gen),
      .wst_pin_bind_done    (wst_pin_bind_done),
      .wst_pin_bind_ok      (wst_pin_bind_ok),
      .wst_pin_bind_snap    (wst_pin_bind_snap),
      .dl_pin_unpin_valid   (dl_pin_unpin_valid),
      .dl_pin_unpin_ctx     (dl_pin_unpin_ctx),
      .dl_pin_unpin_bundle  (dl_pin_unpin_bundle),
      .dl_pin_release_valid (dl_pin_release_valid),
      .dl_pin_release_ctx   (dl_pin_release_ctx),
      .ing_hold_add         (ing_hold_add),
      .ing_hold_gen         (ing_hold_gen),
      .mac_hold_sub         (mac_hold_sub),
      .mac_hold_gen         (mac_hold_gen),
      .wst_rd_data          (wst_rd_data),
      .wst_err              (wst_err),
      .wst_cnt              (wst_cnt)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // A cycle model of the store written from its rules: requests are taken in
  // the cycle after they are presented, answers appear one cycle later, a
  // slot is freed in the cycle after nobody holds it, and allocation takes
  // the lowest free slot and the lowest free context. The timeout scan is
  // the one part not modelled by cycle: the model takes the store's own
  // timeout events, checks that each one falls in its window, and flags a
  // bundle left past the window.
  typedef struct {
    int state;
    int ctx;
    int bundle;
    int stamp;
    bit che_hold;
    bit gram_pend;
    bit wgen_hold;
    int readers;
    bit pin[2];
  } mslot_t;

  typedef struct {
    bit          live;
    bit          superseded;
    int          gen;
    logic [43:0] snap;
    bit          alloc[BUNDLES];
    bit          failed[BUNDLES];
    int          hold;
    int          timer;
  } mctx_t;

  typedef struct {
    bit                alloc_v;
    int                alloc_gen;
    int                alloc_bundle;
    logic [43:0]       alloc_snap;
    bit                done_v;
    int                done_slot;
    bit                done_invalid;
    bit                taken_v;
    int                taken_slot;
    bit                find_v;
    int                find_gen;
    int                find_bundle;
    bit                meta_v;
    int                meta_slot;
    bit                meta_state;
    logic [META_W-1:0] meta_data;
    bit                ld_v[2];
    int                ld_gen[2];
    int                ld_bundle[2];
    bit                ld_retire[2];
    bit                bind_v;
    int                bind_ctx;
    int                bind_gen;
    bit                unpin_v;
    int                unpin_ctx;
    int                unpin_bundle;
    bit                release_v;
    int                release_ctx;
    bit                hold_add;
    int                hold_add_gen;
    bit                hold_sub;
    int                hold_sub_gen;
  } minput_t;

  mslot_t               m_slot        [SLOTS];
  mctx_t                m_ctx         [ GENS];
  logic    [META_W-1:0] m_meta        [SLOTS];
  bit                   m_newest_v;
  int                   m_newest;
  bit                   m_bound       [    2];
  int                   m_bound_ctx   [    2];
  int                   m_reg         [    2] [    $];
  minput_t              m_in;
  int                   m_cycle;
  int                   m_bad_backlog;

  // Expected answers for the next cycle
  bit                   e_alloc_done;
  bit                   e_alloc_ok;
  int                   e_alloc_slot;
  bit                   e_find_done;
  bit                   e_find_ok;
  int                   e_find_slot;
  bit                   e_ld_done     [    2];
  int                   e_ld_status   [    2];
  int                   e_ld_slot     [    2];
  logic    [META_W-1:0] e_ld_meta     [    2];
  bit                   e_bind_done;
  bit                   e_bind_ok;
  logic    [      43:0] e_bind_snap;
  logic    [      31:0] e_err;
  logic    [      15:0] e_cnt;

  // Slot data
  logic    [QUAD_W-1:0] m_mem         [SLOTS] [QUADS];
  bit                   m_mem_known   [SLOTS] [QUADS];

  // Event counts
  int                   n_status      [    4];
  int                   n_alloc_fail;
  int                   n_timeout;
  int                   n_valid;
  int                   n_freed;
  int                   n_supersede;
  int                   n_reads;

  function automatic bit in_use(int s);
    return m_slot[s].state != S_EMPTY;
  endfunction

  function automatic bit pending(int s);
    return m_slot[s].state == S_ESTIMATING || m_slot[s].state == S_ESTIMATED ||
        m_slot[s].state == S_WAIT_D;
  endfunction

  function automatic bit timeable(int s);
    return m_slot[s].state == S_ESTIMATED || m_slot[s].state == S_WAIT_D;
  endfunction

  // Queued data REs hold a generation, for at most CFG_BTO cycles once it is
  // superseded
  function automatic bit held(int c);
    return m_ctx[c].live && m_ctx[c].hold != 0 && (!m_ctx[c].superseded || m_ctx[c].timer != 0);
  endfunction

  function automatic bit freeable(int s);
    return in_use(s) && !pending(s) && m_ctx[m_slot[s].ctx].superseded && !m_slot[s].che_hold &&
        !m_slot[s].gram_pend && !m_slot[s].wgen_hold && m_slot[s].readers == 0 &&
        !m_slot[s].pin[0] && !m_slot[s].pin[1] && !held(m_slot[s].ctx);
  endfunction

  function automatic int ctx_of_gen(int gen);
    for (int c = 0; c < GENS; c++) if (m_ctx[c].live && m_ctx[c].gen == gen) return c;
    return -1;
  endfunction

  function automatic int slot_of(int c, int bundle);
    if (c < 0) return -1;
    for (int s = 0; s < SLOTS; s++) begin
      if (in_use(s) && !freeable(s) && m_slot[s].ctx == c && m_slot[s].bundle == bundle) return s;
    end
    return -1;
  endfunction

  task automatic model_reset();
    for (int s = 0; s < SLOTS; s++) begin
      m_slot[s].state     = S_EMPTY;
      m_slot[s].ctx       = 0;
      m_slot[s].bundle    = 0;
      m_slot[s].stamp     = 0;
      m_slot[s].che_hold  = 0;
      m_slot[s].gram_pend = 0;
      m_slot[s].wgen_hold = 0;
      m_slot[s].readers   = 0;
      m_slot[s].pin[0]    = 0;
      m_slot[s].pin[1]    = 0;
    end
    for (int c = 0; c < GENS; c++) begin
      m_ctx[c].live       = 0;
      m_ctx[c].superseded = 0;
      m_ctx[c].gen        = 0;
      m_ctx[c].snap       = '0;
      m_ctx[c].hold       = 0;
      m_ctx[c].timer      = 0;
      for (int b = 0; b < BUNDLES; b++) begin
        m_ctx[c].alloc[b]  = 0;
        m_ctx[c].failed[b] = 0;
      end
    end
    m_newest_v  = 0;
    m_newest    = 0;
    m_bound     = '{0, 0};
    m_bound_ctx = '{0, 0};
    m_reg[0].delete();
    m_reg[1].delete();
    m_in          = '{default: 0};
    m_cycle       = 0;
    m_bad_backlog = 0;
    e_alloc_done  = 0;
    e_find_done   = 0;
    e_ld_done     = '{0, 0};
    e_bind_done   = 0;
    e_err         = '0;
    e_cnt         = '0;
  endtask

  // --------------------------------------------------------------------------
  // Answer check
  // --------------------------------------------------------------------------
  task automatic model_compare();
    if (wst_alloc_done !== e_alloc_done || (e_alloc_done && wst_alloc_ok !== e_alloc_ok) ||
        (e_alloc_done && e_alloc_ok && int'(wst_alloc_slot) != e_alloc_slot)) begin
      error($sformatf(
            "alloc answer %0b/%0b/%0d, expected %0b/%0b/%0d",
            wst_alloc_done,
            wst_alloc_ok,
            wst_alloc_slot,
            e_alloc_done,
            e_alloc_ok,
            e_alloc_slot
            ));
    end
    if (wst_find_done !== e_find_done || (e_find_done && wst_find_ok !== e_find_ok) ||
        (e_find_done && e_find_ok && int'(wst_find_slot) != e_find_slot)) begin
      error($sformatf(
            "find answer %0b/%0b/%0d, expected %0b/%0b/%0d",
            wst_find_done,
            wst_find_ok,
            wst_find_slot,
            e_find_done,
            e_find_ok,
            e_find_slot
            ));
    end
    for (int p = 0; p < 2; p++) begin
      if (wst_ld_done[p] !== e_ld_done[p] ||
          (e_ld_done[p] && int'(wst_ld_status[p]) != e_ld_status[p]) ||
          (e_ld_done[p] && e_ld_status[p] == int'(NKR_LD_OK) &&
           (int'(wst_ld_slot[p]) != e_ld_slot[p] || wst_ld_meta[p] !== e_ld_meta[p]))) begin
        error($sformatf(
              "ld%0d answer %0b/%0d/%0d, expected %0b/%0d/%0d",
              p,
              wst_ld_done[p],
              wst_ld_status[p],
              wst_ld_slot[p],
              e_ld_done[p],
              e_ld_status[p],
              e_ld_slot[p]
              ));
      end
    end
    if (wst_pin_bind_done !== e_bind_done || (e_bind_done && wst_pin_bind_ok !== e_bind_ok) ||
        (e_bind_done && e_bind_ok && wst_pin_bind_snap !== e_bind_snap)) begin
      error($sformatf(
            "bind answer %0b/%0b, expected %0b/%0b",
            wst_pin_bind_done,
            wst_pin_bind_ok,
            e_bind_done,
            e_bind_ok
            ));
    end
    if (wst_err !== e_err) begin
      error($sformatf("err %08h, expected %08h", wst_err, e_err));
    end
    if (wst_cnt !== e_cnt) begin
      error($sformatf("cnt %04h, expected %04h", wst_cnt, e_cnt));
    end
  endtask

  // --------------------------------------------------------------------------
  // One cycle
  // --------------------------------------------------------------------------
  task automatic model_step();
    bit               fr            [SLOTS];
    bit               ctx_release   [ GENS];
    // slot events
    int               alloc_slot;
    int               alloc_ctx;
    bit               alloc_ok;
    bit               alloc_new;
    bit               alloc_ctx_ok;
    bit               alloc_record;
    int               free_ctx;
    bit               newest_hit;
    int               done_hit;
    int               taken_hit;
    int               find_hit;
    int               meta_hit;
    bit               meta_applied;
    bit               meta_to_valid;
    int               timeout_hit;
    int               reg_hit       [    2];
    int               ret_hit       [    2];
    bit               mismatch      [    2];
    bit               pin_set       [    2] [SLOTS];
    bit               pin_clr       [    2] [SLOTS];
    bit               bind_ok;
    int               bind_c;
    int               bad_events;
    bit               pulse;
    int               unused_slot;
    logic [SLOTS-1:0] timeout_vec;

    model_compare();

    // Free slots and contexts, from the state of this cycle
    for (int s = 0; s < SLOTS; s++) fr[s] = freeable(s);
    for (int c = 0; c < GENS; c++) begin
      bit has = 0;
      bit pinned = 0;
      for (int s = 0; s < SLOTS; s++) if (in_use(s) && m_slot[s].ctx == c) has = 1;
      for (int p = 0; p < 2; p++) if (m_bound[p] && m_bound_ctx[p] == c) pinned = 1;
      ctx_release[c] = m_ctx[c].live && m_ctx[c].superseded && !has && !pinned && !held(c);
    end
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < SLOTS; s++) begin
        pin_set[p][s] = 0;
        pin_clr[p][s] = 0;
      end
    end

    // Allocation
    alloc_slot = -1;
    for (int s = SLOTS - 1; s >= 0; s--) if (!in_use(s)) alloc_slot = s;
    free_ctx = -1;
    for (int c = GENS - 1; c >= 0; c--) if (!m_ctx[c].live) free_ctx = c;
    newest_hit = m_newest_v && m_ctx[m_newest].gen == m_in.alloc_gen;
    alloc_new = m_in.alloc_v && !newest_hit;
    alloc_ctx_ok = newest_hit || free_ctx >= 0;
    alloc_ctx = newest_hit ? m_newest : (free_ctx >= 0 ? free_ctx : 0);
    alloc_record = m_in.alloc_v && alloc_ctx_ok && m_in.alloc_bundle < BUNDLES &&
        !(newest_hit && (m_ctx[alloc_ctx].alloc[m_in.alloc_bundle] ||
                         m_ctx[alloc_ctx].failed[m_in.alloc_bundle]));
    alloc_ok = alloc_record && alloc_slot >= 0;
    e_alloc_done = m_in.alloc_v;
    e_alloc_ok = alloc_ok;
    e_alloc_slot = alloc_slot;

    // Progress events
    done_hit = m_in.done_v ? m_in.done_slot : -1;
    taken_hit = m_in.taken_v ? m_in.taken_slot : -1;
    meta_hit = m_in.meta_v ? m_in.meta_slot : -1;
    meta_applied = meta_hit >= 0 && pending(meta_hit);
    meta_to_valid = meta_applied && m_in.meta_state && m_slot[meta_hit].state == S_WAIT_D;

    // Find
    find_hit = -1;
    e_find_done = m_in.find_v;
    e_find_ok = 0;
    e_find_slot = 0;
    if (m_in.find_v) begin
      int s = slot_of(ctx_of_gen(m_in.find_gen), m_in.find_bundle);
      if (s >= 0 && pending(s)) begin
        e_find_ok   = 1;
        e_find_slot = s;
        find_hit    = s;
      end
    end

    // Timeout, taken from the store and checked against its window
    timeout_vec = u_dut.u_ctl.wst_timeout_hit;
    timeout_hit = -1;
    for (int s = 0; s < SLOTS; s++) begin
      if (timeout_vec[s]) begin
        int elapsed = m_cycle - m_slot[s].stamp;
        if (timeout_hit >= 0) error("two timeouts in one cycle");
        timeout_hit = s;
        if (!timeable(s) || fr[s] || meta_hit == s) begin
          error($sformatf("timeout of slot %0d in state %0d", s, m_slot[s].state));
        end
        if (elapsed - 1 < int'(cfg_bundle_timeout) ||
            elapsed > int'(cfg_bundle_timeout) + SLOTS + 4) begin
          error($sformatf("timeout of slot %0d after %0d cycles", s, elapsed));
        end
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (timeable(
              s
          ) && !fr[s] && s != timeout_hit &&
              m_cycle - m_slot[s].stamp > int'(cfg_bundle_timeout) + SLOTS + 4) begin
        error($sformatf("slot %0d missed its timeout", s));
        m_slot[s].stamp = m_cycle;
      end
    end

    // Load ports
    for (int p = 0; p < 2; p++) begin
      int c = ctx_of_gen(m_in.ld_gen[p]);
      int s = slot_of(c, m_in.ld_bundle[p]);
      int status;
      bit inr = m_in.ld_bundle[p] < BUNDLES;
      if (c < 0) begin
        status = int'(NKR_LD_MISMATCH);
      end else if (s >= 0) begin
        if (m_slot[s].state == S_VALID) begin
          status = (m_reg[p].size() == REG_DEPTH) ? int'(NKR_LD_WAIT) : int'(NKR_LD_OK);
        end else if (m_slot[s].state == S_INVALID) begin
          status = int'(NKR_LD_INVALID);
        end else begin
          status = int'(NKR_LD_WAIT);
        end
      end else if (inr && m_ctx[c].failed[m_in.ld_bundle[p]]) begin
        status = int'(NKR_LD_INVALID);
      end else if (inr && m_ctx[c].alloc[m_in.ld_bundle[p]]) begin
        status = int'(NKR_LD_MISMATCH);
      end else begin
        // Never allocated by a generation whose pilot symbol has ended,
        // superseded or not
        status = int'(NKR_LD_INVALID);
      end
      e_ld_done[p]   = m_in.ld_v[p];
      e_ld_status[p] = status;
      e_ld_slot[p]   = s >= 0 ? s : 0;
      e_ld_meta[p]   = s >= 0 ? m_meta[s] : '0;
      reg_hit[p]     = (m_in.ld_v[p] && status == int'(NKR_LD_OK)) ? s : -1;
      mismatch[p]    = m_in.ld_v[p] && status == int'(NKR_LD_MISMATCH);
      ret_hit[p]     = (m_in.ld_retire[p] && m_reg[p].size() != 0) ? m_reg[p][0] : -1;
      if (m_in.ld_v[p]) n_status[status]++;
    end

    // Pins
    bind_c = -1;
    for (int c = GENS - 1; c >= 0; c--) begin
      if (m_ctx[c].live && !ctx_release[c] && m_ctx[c].gen == m_in.bind_gen) bind_c = c;
    end
    bind_ok     = m_in.bind_v && bind_c >= 0;
    e_bind_done = m_in.bind_v;
    e_bind_ok   = bind_ok;
    e_bind_snap = bind_c >= 0 ? m_ctx[bind_c].snap : '0;
    if (m_in.bind_v) begin
      for (int s = 0; s < SLOTS; s++) begin
        pin_clr[m_in.bind_ctx][s] = 1;
        if (bind_ok && in_use(s) && !fr[s] && m_slot[s].ctx == bind_c) begin
          pin_set[m_in.bind_ctx][s] = 1;
        end
      end
    end
    if (m_in.release_v) begin
      for (int s = 0; s < SLOTS; s++) pin_clr[m_in.release_ctx][s] = 1;
    end
    if (m_in.unpin_v && m_bound[m_in.unpin_ctx]) begin
      int s = slot_of(m_bound_ctx[m_in.unpin_ctx], m_in.unpin_bundle);
      if (s >= 0) pin_clr[m_in.unpin_ctx][s] = 1;
    end

    // Errors and counters
    bad_events = int'(m_in.alloc_v && !alloc_ok) +
        int'(done_hit >= 0 && m_slot[done_hit].state == S_ESTIMATING && m_in.done_invalid) +
        int'(meta_applied && !meta_to_valid) + int'(timeout_hit >= 0);
    pulse = m_bad_backlog != 0;
    m_bad_backlog = m_bad_backlog + bad_events - int'(pulse);
    e_err = '0;
    e_err[NKR_ERR_NO_SLOT] = m_in.alloc_v && !alloc_ok;
    e_err[NKR_ERR_BUNDLE_TO] = timeout_hit >= 0;
    e_err[NKR_ERR_GEN_MISM] = mismatch[0] || mismatch[1];
    e_cnt = '0;
    e_cnt[NKR_CNT_BUNDLE_OK] = meta_to_valid;
    e_cnt[NKR_CNT_BUNDLE_BAD] = pulse;
    if (m_in.alloc_v && !alloc_ok) n_alloc_fail++;
    if (timeout_hit >= 0) n_timeout++;
    if (meta_to_valid) n_valid++;
    if (alloc_new) n_supersede++;

    // Metadata write
    if (meta_applied) m_meta[meta_hit] = m_in.meta_data;

    // ------------------------------------------------------------------------
    // Slot updates
    // ------------------------------------------------------------------------
    for (int s = 0; s < SLOTS; s++) begin
      if (alloc_ok && s == alloc_slot) begin
        m_slot[s].state     = S_ESTIMATING;
        m_slot[s].ctx       = alloc_ctx;
        m_slot[s].bundle    = m_in.alloc_bundle;
        m_slot[s].che_hold  = 1;
        m_slot[s].gram_pend = 0;
        m_slot[s].wgen_hold = 0;
        m_slot[s].readers   = 0;
        for (int p = 0; p < 2; p++) begin
          if (m_in.bind_v && m_in.bind_ctx == p) begin
            m_slot[s].pin[p] = bind_ok && bind_c == alloc_ctx;
          end else if (m_in.release_v && m_in.release_ctx == p) begin
            m_slot[s].pin[p] = 0;
          end else begin
            m_slot[s].pin[p] = m_bound[p] && m_bound_ctx[p] == alloc_ctx;
          end
        end
      end else if (fr[s]) begin
        m_slot[s].state = S_EMPTY;
        n_freed++;
      end else begin
        int next = m_slot[s].state;
        if (done_hit == s && m_slot[s].state == S_ESTIMATING) begin
          next = m_in.done_invalid ? S_INVALID : S_ESTIMATED;
        end
        if (taken_hit == s && m_slot[s].state == S_ESTIMATED) next = S_WAIT_D;
        if (timeout_hit == s && timeable(s)) next = S_INVALID;
        if (meta_hit == s && pending(s)) begin
          next = (m_in.meta_state && m_slot[s].state == S_WAIT_D) ? S_VALID : S_INVALID;
        end
        if (done_hit == s && m_slot[s].che_hold) begin
          m_slot[s].che_hold  = 0;
          m_slot[s].gram_pend = !m_in.done_invalid;
        end else if (taken_hit == s) begin
          m_slot[s].gram_pend = 0;
        end
        // The timeout counts from the bundle's last pilot beat at ul_in
        if (done_hit == s && m_slot[s].state == S_ESTIMATING) begin
          m_slot[s].stamp = m_cycle - NKR_PIL_DONE_LAT;
        end
        if (find_hit == s) m_slot[s].wgen_hold = 1;
        else if (meta_hit == s) m_slot[s].wgen_hold = 0;
        m_slot[s].readers += int'(reg_hit[0] == s) + int'(reg_hit[1] == s) -
            int'(ret_hit[0] == s) - int'(ret_hit[1] == s);
        for (int p = 0; p < 2; p++) begin
          m_slot[s].pin[p] = (m_slot[s].pin[p] && !pin_clr[p][s]) || pin_set[p][s];
        end
        m_slot[s].state = next;
      end
    end

    // ------------------------------------------------------------------------
    // Context updates
    // ------------------------------------------------------------------------
    for (int c = 0; c < GENS; c++) begin
      bit create = alloc_new && free_ctx == c;
      if (create) begin
        m_ctx[c].live       = 1;
        m_ctx[c].superseded = 0;
        m_ctx[c].gen        = m_in.alloc_gen;
        m_ctx[c].snap       = m_in.alloc_snap;
        m_ctx[c].hold       = 0;
        m_ctx[c].timer      = 0;
        for (int b = 0; b < BUNDLES; b++) begin
          m_ctx[c].alloc[b]  = 0;
          m_ctx[c].failed[b] = 0;
        end
      end else begin
        bit add = m_in.hold_add && m_ctx[c].live && m_ctx[c].gen == m_in.hold_add_gen &&
            m_ctx[c].hold != 255;
        bit sub = m_in.hold_sub && m_ctx[c].live && m_ctx[c].gen == m_in.hold_sub_gen &&
            m_ctx[c].hold != 0;
        m_ctx[c].hold += int'(add) - int'(sub);
        if (alloc_new && m_ctx[c].live && !m_ctx[c].superseded) begin
          m_ctx[c].timer = int'(cfg_bundle_timeout);
        end else if (m_ctx[c].superseded && m_ctx[c].timer != 0) begin
          m_ctx[c].timer--;
        end
        if (ctx_release[c]) m_ctx[c].live = 0;
        if (alloc_new && m_ctx[c].live) m_ctx[c].superseded = 1;
      end
      if (alloc_record && alloc_ctx == c) begin
        if (alloc_slot >= 0) m_ctx[c].alloc[m_in.alloc_bundle] = 1;
        else m_ctx[c].failed[m_in.alloc_bundle] = 1;
      end
    end
    if (alloc_new) begin
      m_newest_v = free_ctx >= 0;
      m_newest   = free_ctx >= 0 ? free_ctx : 0;
    end

    // Pin contexts
    for (int p = 0; p < 2; p++) begin
      if (m_in.bind_v && m_in.bind_ctx == p) begin
        m_bound[p]     = bind_ok;
        m_bound_ctx[p] = bind_c >= 0 ? bind_c : 0;
      end else if (m_in.release_v && m_in.release_ctx == p) begin
        m_bound[p] = 0;
      end
    end

    // Registration queues
    for (int p = 0; p < 2; p++) begin
      if (ret_hit[p] >= 0) void'(m_reg[p].pop_front());
      if (reg_hit[p] >= 0) m_reg[p].push_back(reg_hit[p]);
    end

    // Take the inputs of this cycle
    m_in.alloc_v      = che_alloc_valid;
    m_in.alloc_gen    = int'(che_alloc_gen);
    m_in.alloc_bundle = int'(che_alloc_bundle);
    m_in.alloc_snap   = che_alloc_snap;
    m_in.done_v       = che_done_valid && !che_done_flags[NKR_BF_NO_SLOT];
    m_in.done_slot    = int'(che_done_slot);
    m_in.done_invalid = che_done_flags[NKR_BF_INVALID];
    m_in.taken_v      = gram_taken_valid;
    m_in.taken_slot   = int'(gram_taken_slot);
    m_in.find_v       = wgen_find_valid;
    m_in.find_gen     = int'(wgen_find_gen);
    m_in.find_bundle  = int'(wgen_find_bundle);
    m_in.meta_v       = wgen_meta_valid;
    m_in.meta_slot    = int'(wgen_meta_slot);
    m_in.meta_state   = wgen_meta_state_valid;
    m_in.meta_data    = wgen_meta_data;
    for (int p = 0; p < 2; p++) begin
      m_in.ld_v[p]      = ld_req[p];
      m_in.ld_gen[p]    = int'(ld_gen[p]);
      m_in.ld_bundle[p] = int'(ld_bundle[p]);
      m_in.ld_retire[p] = ld_retire[p];
    end
    m_in.bind_v       = dl_pin_bind_valid;
    m_in.bind_ctx     = int'(dl_pin_bind_ctx);
    m_in.bind_gen     = int'(dl_pin_bind_gen);
    m_in.unpin_v      = dl_pin_unpin_valid;
    m_in.unpin_ctx    = int'(dl_pin_unpin_ctx);
    m_in.unpin_bundle = int'(dl_pin_unpin_bundle);
    m_in.release_v    = dl_pin_release_valid;
    m_in.release_ctx  = int'(dl_pin_release_ctx);
    m_in.hold_add     = ing_hold_add;
    m_in.hold_add_gen = int'(ing_hold_gen);
    m_in.hold_sub     = mac_hold_sub;
    m_in.hold_sub_gen = int'(mac_hold_gen);
    m_cycle++;
    unused_slot = 0;
  endtask

  // --------------------------------------------------------------------------
  // Slot data and read checks
  // --------------------------------------------------------------------------
  typedef struct {
    logic [QUAD_W-1:0] data;
    bit                known;
    int                slot;
    int                quad;
  } mread_t;

  mread_t rd_expect[4][$];  // ld0, ld1, wgen, gram

  task automatic data_step();
    logic gnt [4];
    logic vld [4];
    int   slot[4];
    int   quad[4];
    gnt  = '{wst_ld_rd_gnt[0], wst_ld_rd_gnt[1], wst_wgen_rd_gnt, wst_gram_rd_gnt};
    vld  = '{wst_ld_rd_valid[0], wst_ld_rd_valid[1], wst_wgen_rd_valid, wst_gram_rd_valid};
    slot = '{int'(ld_rd_slot[0]), int'(ld_rd_slot[1]), int'(wgen_rd_slot), int'(gram_rd_slot)};
    quad = '{int'(ld_rd_quad[0]), int'(ld_rd_quad[1]), int'(wgen_rd_quad), int'(gram_rd_quad)};
    for (int c = 0; c < 4; c++) begin
      if (vld[c]) begin
        if (rd_expect[c].size() == 0) begin
          error($sformatf("read data for client %0d without a grant", c));
        end else begin
          mread_t r = rd_expect[c].pop_front();
          if (r.known && wst_rd_data !== r.data) begin
            error($sformatf("client %0d read slot %0d quad %0d wrong data", c, r.slot, r.quad));
          end
          n_reads++;
        end
      end
      if (gnt[c]) begin
        rd_expect[c].push_back('{data: m_mem[slot[c]][quad[c]],
                               known: m_mem_known[slot[c]][quad[c]], slot: slot[c], quad: quad[c]
                               });
      end
    end
    if (che_wr_valid) begin
      m_mem[che_wr_slot][che_wr_quad]       = che_wr_data;
      m_mem_known[che_wr_slot][che_wr_quad] = 1;
    end
    if (wst_wgen_wr_gnt) begin
      m_mem[wgen_wr_slot][wgen_wr_quad]       = wgen_wr_data;
      m_mem_known[wgen_wr_slot][wgen_wr_quad] = 1;
    end
  endtask

  // Arbitration measures
  int busy_cycles;
  int window_cycles;
  int burst_cycles;
  int burst_busy;
  bit window_on;
  int wait_now[5];
  int wait_max[5];

  task automatic arb_step();
    logic req[5];
    logic gnt[5];
    req = '{ld_rd_req[0], ld_rd_req[1], wgen_wr_req, wgen_rd_req, gram_rd_req};
    gnt = '{wst_ld_rd_gnt[0], wst_ld_rd_gnt[1], wst_wgen_wr_gnt, wst_wgen_rd_gnt, wst_gram_rd_gnt};
    for (int c = 0; c < 5; c++) begin
      if (req[c]) begin
        wait_now[c]++;
        if (wait_now[c] > wait_max[c]) wait_max[c] = wait_now[c];
      end
      if (gnt[c] || !req[c]) wait_now[c] = 0;
    end
    if (window_on) begin
      window_cycles++;
      if (che_wr_valid || wst_ld_rd_gnt[0] || wst_ld_rd_gnt[1] || wst_wgen_wr_gnt ||
          wst_wgen_rd_gnt || wst_gram_rd_gnt) begin
        busy_cycles++;
      end
    end
  endtask

  // Grants of the cycle that just ended, for the agents
  bit gnt_seen[5];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      for (int c = 0; c < 4; c++) rd_expect[c].delete();
      gnt_seen = '{0, 0, 0, 0, 0};
    end else begin
      model_step();
      data_step();
      arb_step();
      gnt_seen = '{
          wst_ld_rd_gnt[0],
          wst_ld_rd_gnt[1],
          wst_wgen_wr_gnt,
          wst_wgen_rd_gnt,
          wst_gram_rd_gnt
      };
    end
  end

  // ==========================================================================
  // Agents
  // ==========================================================================
  // Agents drive on the falling edge and read answers there. A grant is
  // read from gnt_seen, set on the rising edge that ended the request cycle.
  typedef struct {
    int gen;
    int bundle;
    int slot;
  } bundle_t;

  bundle_t gram_queue      [$];
  bundle_t wgen_queue      [$];
  bit      stop;
  int      gen_next;
  int      done_bundles;
  int      taken_bundles;
  int      wgen_bundles;
  int      che_bundles;
  int      che_bundle_hi;
  int      che_no_slot;

  bit      gram_busy;
  bit      wgen_busy;
  int      gram_gap;
  int      wgen_gap;
  int      wgen_wait_max;
  int      wgen_valid_pct;
  int      che_invalid_pct;

  task automatic tick();
    @(negedge clk);
  endtask

  task automatic idle_inputs();
    che_alloc_valid       = 0;
    che_alloc_gen         = '0;
    che_alloc_bundle      = '0;
    che_alloc_snap        = '0;
    che_wr_valid          = 0;
    che_wr_slot           = '0;
    che_wr_quad           = '0;
    che_wr_data           = '0;
    che_done_valid        = 0;
    che_done_slot         = '0;
    che_done_flags        = '0;
    gram_rd_req           = 0;
    gram_rd_slot          = '0;
    gram_rd_quad          = '0;
    gram_taken_valid      = 0;
    gram_taken_slot       = '0;
    wgen_rd_req           = 0;
    wgen_rd_slot          = '0;
    wgen_rd_quad          = '0;
    wgen_wr_req           = 0;
    wgen_wr_slot          = '0;
    wgen_wr_quad          = '0;
    wgen_wr_data          = '0;
    wgen_find_valid       = 0;
    wgen_find_gen         = '0;
    wgen_find_bundle      = '0;
    wgen_meta_valid       = 0;
    wgen_meta_slot        = '0;
    wgen_meta_data        = '0;
    wgen_meta_state_valid = 0;
    for (int p = 0; p < 2; p++) begin
      ld_req[p]     = 0;
      ld_gen[p]     = '0;
      ld_bundle[p]  = '0;
      ld_retire[p]  = 0;
      ld_rd_req[p]  = 0;
      ld_rd_slot[p] = '0;
      ld_rd_quad[p] = '0;
    end
    dl_pin_bind_valid    = 0;
    dl_pin_bind_ctx      = 0;
    dl_pin_bind_gen      = '0;
    dl_pin_unpin_valid   = 0;
    dl_pin_unpin_ctx     = 0;
    dl_pin_unpin_bundle  = '0;
    dl_pin_release_valid = 0;
    dl_pin_release_ctx   = 0;
    ing_hold_add         = 0;
    ing_hold_gen         = '0;
    mac_hold_sub         = 0;
    mac_hold_gen         = '0;
  endtask

  // --------------------------------------------------------------------------
  // che
  // --------------------------------------------------------------------------
  // One bundle: allocation, the estimate quads in a burst, then che_done.
  task automatic che_bundle(input int gen, input int bundle, input int period, output bit ok,
                            output int slot);
    int start = 0;
    bit invalid;
    che_alloc_valid  = 1;
    che_alloc_gen    = NKR_GEN_W'(gen);
    che_alloc_bundle = NKR_BUNDLE_W'(bundle);
    che_alloc_snap   = NKR_SNAP_W'(gen * 7 + 3);
    tick();
    che_alloc_valid = 0;
    tick();
    ok   = wst_alloc_ok;
    slot = int'(wst_alloc_slot);
    if (!wst_alloc_done && rst_n && !stop) error("alloc not answered");
    che_bundles++;
    start = 2;
    repeat (4) begin
      tick();
      start++;
    end
    if (ok) begin
      for (int q = 0; q < QUADS; q++) begin
        che_wr_valid = 1;
        che_wr_slot  = SLOT_W'(slot);
        che_wr_quad  = QUAD_IDX_W'(q);
        che_wr_data  = random_quad();
        tick();
        start++;
      end
      che_wr_valid = 0;
    end else begin
      che_no_slot++;
    end
    invalid = below(100) < che_invalid_pct;
    che_done_valid = 1;
    che_done_slot = ok ? SLOT_W'(slot) : SLOT_W'(below(SLOTS));
    che_done_flags = '0;
    che_done_flags[NKR_BF_INVALID] = invalid || !ok;
    che_done_flags[NKR_BF_NO_SLOT] = !ok;
    tick();
    start++;
    che_done_valid = 0;
    if (ok && !invalid) gram_queue.push_back('{gen: gen, bundle: bundle, slot: slot});
    done_bundles++;
    while (start < period && !stop) begin
      tick();
      start++;
    end
  endtask

  task automatic che_pilot(input int gen, input int first, input int count, input int period);
    bit ok;
    int slot;
    for (int b = first; b < first + count && !stop; b++) begin
      che_bundle_hi = b;
      che_bundle(gen, b, period, ok, slot);
    end
  endtask

  // --------------------------------------------------------------------------
  // gram
  // --------------------------------------------------------------------------
  // Reads the estimate quads of each estimated bundle, at most one request
  // every gram_gap cycles, then reports the bundle taken.
  task automatic gram_agent();
    while (!stop) begin
      if (gram_queue.size() == 0) begin
        tick();
      end else begin
        bundle_t b = gram_queue.pop_front();
        gram_busy = 1;
        for (int q = 0; q < QUADS && !stop; q++) begin
          int spent = 0;
          gram_rd_req  = 1;
          gram_rd_slot = SLOT_W'(b.slot);
          gram_rd_quad = QUAD_IDX_W'(q);
          do begin
            tick();
            spent++;
          end while (!gnt_seen[4] && rst_n);
          gram_rd_req = 0;
          while (spent < gram_gap && !stop) begin
            tick();
            spent++;
          end
        end
        repeat (2) tick();
        gram_taken_valid = 1;
        gram_taken_slot  = SLOT_W'(b.slot);
        tick();
        gram_taken_valid = 0;
        taken_bundles++;
        wgen_queue.push_back(b);
        gram_busy = 0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // wgen
  // --------------------------------------------------------------------------
  // Finds a bundle after a random wait, reads and rewrites every quad, then
  // completes it valid or invalid.
  task automatic wgen_agent();
    while (!stop) begin
      if (wgen_queue.size() == 0) begin
        tick();
      end else begin
        bundle_t b = wgen_queue.pop_front();
        int delay = below(wgen_wait_max + 1);
        int slot;
        bit ok;
        wgen_busy = 1;
        repeat (delay) if (!stop) tick();
        if (stop) break;
        wgen_find_valid  = 1;
        wgen_find_gen    = NKR_GEN_W'(b.gen);
        wgen_find_bundle = NKR_BUNDLE_W'(b.bundle);
        tick();
        wgen_find_valid = 0;
        tick();
        ok   = wst_find_ok;
        slot = int'(wst_find_slot);
        if (ok && slot != b.slot) error("find returned another slot");
        if (ok) begin
          for (int q = 0; q < QUADS && !stop; q++) begin
            int spent = 0;
            wgen_rd_req  = 1;
            wgen_rd_slot = SLOT_W'(slot);
            wgen_rd_quad = QUAD_IDX_W'(q);
            do begin
              tick();
              spent++;
            end while (!gnt_seen[3] && rst_n);
            wgen_rd_req  = 0;
            wgen_wr_req  = 1;
            wgen_wr_slot = SLOT_W'(slot);
            wgen_wr_quad = QUAD_IDX_W'(q);
            wgen_wr_data = random_quad();
            do begin
              tick();
              spent++;
            end while (!gnt_seen[2] && rst_n);
            wgen_wr_req = 0;
            while (spent < wgen_gap && !stop) begin
              tick();
              spent++;
            end
          end
          wgen_meta_valid       = 1;
          wgen_meta_slot        = SLOT_W'(slot);
          wgen_meta_data        = random_meta();
          wgen_meta_state_valid = below(100) < wgen_valid_pct;
          tick();
          wgen_meta_valid = 0;
          wgen_bundles++;
        end
        wgen_busy = 0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Load ports
  // --------------------------------------------------------------------------
  int ld_held[2];

  task automatic ld_request(input int p, input int gen, input int bundle, output int status,
                            output int slot);
    ld_req[p]    = 1;
    ld_gen[p]    = NKR_GEN_W'(gen);
    ld_bundle[p] = NKR_BUNDLE_W'(bundle);
    tick();
    ld_req[p] = 0;
    tick();
    status = int'(wst_ld_status[p]);
    slot   = int'(wst_ld_slot[p]);
    if (!wst_ld_done[p] && rst_n && !stop) error("load not answered");
    if (status == int'(NKR_LD_OK)) ld_held[p]++;
  endtask

  task automatic ld_read_all(input int p, input int slot, input int gap);
    for (int q = 0; q < QUADS && !stop; q++) begin
      int spent = 0;
      ld_rd_req[p]  = 1;
      ld_rd_slot[p] = SLOT_W'(slot);
      ld_rd_quad[p] = QUAD_IDX_W'(q);
      do begin
        tick();
        spent++;
      end while (!gnt_seen[p] && rst_n);
      ld_rd_req[p] = 0;
      while (spent < gap && !stop) begin
        tick();
        spent++;
      end
    end
  endtask

  task automatic ld_retire_one(input int p);
    ld_retire[p] = 1;
    tick();
    ld_retire[p] = 0;
    ld_held[p]--;
  endtask

  // Random loads of recent generations, each read in full and retired
  task automatic ld_agent(input int p, input int gap);
    while (!stop) begin
      int status;
      int slot;
      int gen = (below(10) < 7) ? gen_next : gen_next - 1 - below(3);
      int bundle = (below(10) < 8) ? below(che_bundle_hi + 1) : below(BUNDLES + 4);
      repeat (below(8)) if (!stop) tick();
      if (stop) break;
      ld_request(p, gen, bundle, status, slot);
      if (status == int'(NKR_LD_OK)) begin
        ld_read_all(p, slot, gap);
        if (stop) break;
        repeat (below(4)) tick();
        ld_retire_one(p);
      end
    end
  endtask

  // Downlink loads of the pinned generation, in bundle order
  int dl_gen;
  int dl_loads;

  task automatic dl_agent();
    int b = 0;
    while (!stop) begin
      int status;
      int slot;
      ld_request(1, dl_gen, b, status, slot);
      if (status != int'(NKR_LD_OK)) begin
        if (!stop) error("downlink load of a pinned bundle not OK");
      end else begin
        ld_read_all(1, slot, 4);
        ld_retire_one(1);
        dl_loads++;
      end
      b = (b + 1) % 8;
    end
  endtask

  // Random binds, unpins and releases
  task automatic pin_agent();
    while (!stop) begin
      int pick = below(16);
      repeat (below(40)) if (!stop) tick();
      if (stop) break;
      if (pick < 3) begin
        dl_pin_bind_valid = 1;
        dl_pin_bind_ctx   = 1'(below(2));
        dl_pin_bind_gen   = NKR_GEN_W'(gen_next - 1 - below(2));
        tick();
        dl_pin_bind_valid = 0;
      end else if (pick < 5) begin
        dl_pin_release_valid = 1;
        dl_pin_release_ctx   = 1'(below(2));
        tick();
        dl_pin_release_valid = 0;
      end else begin
        dl_pin_unpin_valid  = 1;
        dl_pin_unpin_ctx    = 1'(below(2));
        dl_pin_unpin_bundle = NKR_BUNDLE_W'(below(BUNDLES));
        tick();
        dl_pin_unpin_valid = 0;
      end
    end
  endtask

  // Wait until gram and wgen have drained their queues
  task automatic drain(input int limit);
    int spent = 0;
    while ((gram_queue.size() != 0 || wgen_queue.size() != 0 || gram_busy || wgen_busy) &&
           spent < limit) begin
      tick();
      spent++;
    end
    repeat (4) tick();
    if (gram_queue.size() != 0 || wgen_queue.size() != 0) error("queues did not drain");
  endtask

  task automatic reset_pulse();
    rst_n = 0;
    idle_inputs();
    repeat (3) tick();
    rst_n = 1;
    ld_held = '{0, 0};
    gram_busy = 0;
    wgen_busy = 0;
    gram_queue.delete();
    wgen_queue.delete();
  endtask

  // Requests left up by an agent that was stopped
  task automatic idle_requests();
    gram_rd_req  = 0;
    wgen_rd_req  = 0;
    wgen_wr_req  = 0;
    ld_rd_req[0] = 0;
    ld_rd_req[1] = 0;
    che_wr_valid = 0;
  endtask

  function automatic int count_in_state(int state);
    int n = 0;
    for (int s = 0; s < SLOTS; s++) if (m_slot[s].state == state) n++;
    return n;
  endfunction

  // --------------------------------------------------------------------------
  // Hold that is never released
  // --------------------------------------------------------------------------
  // Two REs of a valid generation are queued when the next pilot supersedes
  // it, and only one leaves the array. The bundle must stay loadable until
  // CFG_BTO cycles after the supersession and be freed by then.
  task automatic hold_expiry_step();
    int gen;
    int st;
    int sl;
    int t0;

    gen_next++;
    gen = gen_next;
    che_pilot(gen, 0, 2, 40);
    fork
      gram_agent();
      wgen_agent();
      begin
        drain(4000);
        stop = 1;
      end
    join
    stop = 0;
    hold_add(gen, 2);
    gen_next++;
    t0 = m_cycle;
    che_pilot(gen_next, 0, 1, 40);
    hold_sub(gen, 1);
    repeat (int'(cfg_bundle_timeout) / 2) tick();
    ld_request(0, gen, 1, st, sl);
    if (st != int'(NKR_LD_OK)) begin
      error("hold expiry: held bundle freed early");
    end else begin
      ld_read_all(0, sl, 1);
      ld_retire_one(0);
    end
    while (m_cycle - t0 < int'(cfg_bundle_timeout) + 40) tick();
    ld_request(0, gen, 1, st, sl);
    if (st != int'(NKR_LD_MISMATCH)) error("hold expiry: bundle held past CFG_BTO");
    hold_sub(gen, 1);
  endtask

  task automatic finish_test();
    if (errors == 0) $display("PASS tb_wst");
    else $display("FAIL tb_wst: %0d errors, first: %s", errors, first_error);
    $finish;
  endtask

  // Uplink load that asks again 17 cycles after each WAIT, as wgen does
  task automatic uplink_load(input int gen, input int bundle, output int status, output int slot);
    int tries = 0;
    do begin
      ld_request(0, gen, bundle, status, slot);
      if (status == int'(NKR_LD_WAIT)) repeat (15) tick();
      tries++;
    end while (status == int'(NKR_LD_WAIT) && tries < 400 && !stop);
  endtask

  // Data REs entering the input FIFO and leaving the array
  task automatic hold_add(input int gen, input int count);
    for (int i = 0; i < count; i++) begin
      ing_hold_add = 1;
      ing_hold_gen = NKR_GEN_W'(gen);
      tick();
    end
    ing_hold_add = 0;
  endtask

  task automatic hold_sub(input int gen, input int count);
    for (int i = 0; i < count; i++) begin
      mac_hold_sub = 1;
      mac_hold_gen = NKR_GEN_W'(gen);
      tick();
    end
    mac_hold_sub = 0;
  endtask

  // --------------------------------------------------------------------------
  // Superseded while waiting for D
  // --------------------------------------------------------------------------
  // gram has taken three bundles and wgen has found none of them when the
  // next pilot supersedes their generation. They have no reader and no pin,
  // but three data REs of the generation are queued and hold it. The REs
  // wait on ld0. Bundles 0 and 1 must get their weights, count in BUNDLE_OK
  // and load. Bundle 2 never gets its inverse and must be freed at its
  // timeout once the REs have left the array.
  task automatic wait_d_step();
    int gen;
    int valid_before;
    int found_before;
    int wait_status;
    int wait_slot;
    int late_slot[$];

    gen_next++;
    gen = gen_next;
    wgen_wait_max = 0;
    che_pilot(gen, 0, 3, 40);
    fork
      gram_agent();
      begin
        while (gram_queue.size() != 0 || gram_busy) tick();
        stop = 1;
      end
    join
    stop = 0;
    foreach (wgen_queue[i]) late_slot.push_back(wgen_queue[i].slot);
    void'(wgen_queue.pop_back());
    hold_add(gen, 3);

    gen_next++;
    che_pilot(gen_next, 0, 1, 40);
    repeat (SLOTS + 8) tick();
    for (int b = 0; b < 3; b++) begin
      ld_request(0, gen, b, wait_status, wait_slot);
      if (wait_status != int'(NKR_LD_WAIT)) begin
        error($sformatf("waiting for D: bundle %0d not WAIT (status %0d)", b, wait_status));
      end
    end

    valid_before = n_valid;
    found_before = wgen_bundles;
    fork
      gram_agent();
      wgen_agent();
      begin
        for (int b = 0; b < 2; b++) begin
          uplink_load(gen, b, wait_status, wait_slot);
          if (wait_status != int'(NKR_LD_OK) || wait_slot != late_slot[b]) begin
            error($sformatf("waiting for D: bundle %0d not loaded (status %0d)", b, wait_status));
          end else begin
            ld_read_all(0, wait_slot, 1);
            ld_retire_one(0);
          end
        end
        drain(4000);
        stop = 1;
      end
    join
    stop = 0;
    if (wgen_bundles - found_before != 3) error("waiting for D: wgen did not find every bundle");
    if (n_valid - valid_before != 3) error("waiting for D: bundles not counted valid");

    repeat (4) tick();
    ld_request(0, gen, 0, wait_status, wait_slot);
    if (wait_status != int'(NKR_LD_OK)) error("waiting for D: held bundle freed");
    ld_read_all(0, wait_slot, 1);
    ld_retire_one(0);
    hold_sub(gen, 3);
    repeat (4) tick();
    ld_request(0, gen, 0, wait_status, wait_slot);
    if (wait_status != int'(NKR_LD_MISMATCH)) error("waiting for D: retired bundle not freed");
    ld_request(1, gen, 2, wait_status, wait_slot);
    if (wait_status != int'(NKR_LD_WAIT)) error("waiting for D: bundle without D not held");
    repeat (int'(cfg_bundle_timeout) + SLOTS + 8) tick();
    ld_request(1, gen, 2, wait_status, wait_slot);
    if (wait_status != int'(NKR_LD_MISMATCH)) error("waiting for D: timed-out bundle not freed");
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  int unsigned seed;
  int status;
  int slot;
  bit ok;
  int held_slot[$];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 32'h9E37_79B9 ^ seed;
    n_status = '{0, 0, 0, 0};
    n_alloc_fail = 0;
    n_timeout = 0;
    n_valid = 0;
    n_freed = 0;
    n_supersede = 0;
    n_reads = 0;
    wait_now = '{0, 0, 0, 0, 0};
    wait_max = '{0, 0, 0, 0, 0};
    window_on = 0;
    busy_cycles = 0;
    window_cycles = 0;
    stop = 0;
    gram_busy = 0;
    wgen_busy = 0;
    gen_next = 100;
    che_bundle_hi = 0;
    dl_loads = 0;
    gram_gap = 4;
    wgen_gap = 4;
    wgen_wait_max = 20;
    wgen_valid_pct = 100;
    che_invalid_pct = 0;
    ld_held = '{0, 0};
    cfg_bundle_timeout = 16'd4096;
    for (int s = 0; s < SLOTS; s++) for (int q = 0; q < QUADS; q++) m_mem_known[s][q] = 0;
    idle_inputs();
    // Start high so that the first reset is an edge in a two-state simulator
    rst_n = 1;
    #1;
    rst_n = 0;
    repeat (4) tick();
    rst_n = 1;

    // The first build runs the superseded-generation steps alone, and the
    // other runs them before the rest
    wait_d_step();
    hold_expiry_step();
    if (WAIT_D_ONLY != 0) finish_test();
    reset_pulse();
    n_status = '{0, 0, 0, 0};
    n_alloc_fail = 0;
    n_timeout = 0;
    n_valid = 0;
    n_freed = 0;
    n_supersede = 0;

    // ------------------------------------------------------------------------
    // First cycle after reset: a load and an allocation at once
    // ------------------------------------------------------------------------
    ld_req[0]        = 1;
    ld_gen[0]        = NKR_GEN_W'(gen_next);
    ld_bundle[0]     = 0;
    che_alloc_valid  = 1;
    che_alloc_gen    = NKR_GEN_W'(gen_next);
    che_alloc_bundle = 0;
    tick();
    ld_req[0] = 0;
    che_alloc_valid = 0;
    tick();
    if (wst_ld_status[0] != NKR_LD_MISMATCH) error("first load not MISMATCH");
    if (!wst_alloc_ok || wst_alloc_slot != 0) error("first allocation not slot 0");
    ld_request(0, gen_next, 0, status, slot);
    if (status != int'(NKR_LD_WAIT)) error("load of an estimating bundle not WAIT");
    reset_pulse();

    // ------------------------------------------------------------------------
    // Cases found by the formal proof
    // ------------------------------------------------------------------------
    // The first bundle of a generation asked twice in a row gets one slot
    che_alloc_valid  = 1;
    che_alloc_gen    = NKR_GEN_W'(gen_next);
    che_alloc_bundle = 0;
    tick();
    tick();
    che_alloc_valid = 0;
    if (!wst_alloc_ok) error("repeat: first allocation refused");
    slot = int'(wst_alloc_slot);
    tick();
    if (wst_alloc_ok) error("repeat: second allocation of the bundle accepted");
    wgen_find_valid  = 1;
    wgen_find_gen    = NKR_GEN_W'(gen_next);
    wgen_find_bundle = 0;
    tick();
    wgen_find_valid = 0;
    tick();
    if (!wst_find_ok || int'(wst_find_slot) != slot) error("repeat: find lost the bundle");

    // A metadata write on a slot che still writes closes it, but the slot
    // stays with che until che_done even when its generation is superseded
    wgen_meta_valid       = 1;
    wgen_meta_slot        = SLOT_W'(slot);
    wgen_meta_state_valid = 0;
    tick();
    wgen_meta_valid = 0;
    che_alloc_valid  = 1;
    che_alloc_gen    = NKR_GEN_W'(gen_next + 1);
    che_alloc_bundle = 0;
    tick();
    che_alloc_valid = 0;
    repeat (4) tick();
    ld_request(0, gen_next, 0, status, slot);
    if (status != int'(NKR_LD_INVALID)) error("early metadata: slot lost before che_done");
    che_done_valid = 1;
    che_done_slot  = SLOT_W'(slot);
    che_done_flags = '0;
    tick();
    che_done_valid = 0;
    repeat (4) tick();
    ld_request(0, gen_next, 0, status, slot);
    if (status != int'(NKR_LD_INVALID)) error("early metadata: slot lost before gram read it");
    gram_taken_valid = 1;
    gram_taken_slot  = SLOT_W'(slot);
    tick();
    gram_taken_valid = 0;
    repeat (4) tick();
    ld_request(0, gen_next, 0, status, slot);
    if (status != int'(NKR_LD_MISMATCH)) error("early metadata: slot not freed after gram");

    // A bind in the cycle that allocates a bundle of its generation pins it
    gen_next += 2;
    che_alloc_valid  = 1;
    che_alloc_gen    = NKR_GEN_W'(gen_next);
    che_alloc_bundle = 0;
    tick();
    che_alloc_bundle  = 1;
    dl_pin_bind_valid = 1;
    dl_pin_bind_ctx   = 0;
    dl_pin_bind_gen   = NKR_GEN_W'(gen_next);
    tick();
    che_alloc_valid   = 0;
    dl_pin_bind_valid = 0;
    held_slot.delete();
    held_slot.push_back(int'(wst_alloc_slot));
    if (!wst_alloc_ok) error("bind cycle: first allocation failed");
    tick();
    held_slot.push_back(int'(wst_alloc_slot));
    if (!wst_alloc_ok || !wst_pin_bind_ok) error("bind cycle: allocation or bind failed");
    for (int k = 0; k < 2; k++) begin
      che_done_valid = 1;
      che_done_slot = SLOT_W'(held_slot[k]);
      che_done_flags = '0;
      che_done_flags[NKR_BF_INVALID] = 1'b1;
      tick();
    end
    che_done_valid   = 0;
    che_alloc_valid  = 1;
    che_alloc_gen    = NKR_GEN_W'(gen_next + 1);
    che_alloc_bundle = 0;
    tick();
    che_alloc_valid = 0;
    repeat (4) tick();
    ld_request(1, gen_next, 1, status, slot);
    if (status != int'(NKR_LD_INVALID)) error("bind cycle: bundle allocated with the bind lost");
    gen_next += 2;
    reset_pulse();

    // A bind of the older generation in the cycle that allocates the first
    // bundle of a newer one must leave the new bundle unpinned
    che_alloc_valid  = 1;
    che_alloc_gen    = NKR_GEN_W'(gen_next);
    che_alloc_bundle = 0;
    tick();
    che_alloc_valid = 0;
    tick();
    if (!wst_alloc_ok) error("other bind: first allocation failed");
    held_slot.delete();
    held_slot.push_back(int'(wst_alloc_slot));
    che_alloc_valid   = 1;
    che_alloc_gen     = NKR_GEN_W'(gen_next + 1);
    che_alloc_bundle  = 0;
    dl_pin_bind_valid = 1;
    dl_pin_bind_ctx   = 0;
    dl_pin_bind_gen   = NKR_GEN_W'(gen_next);
    tick();
    che_alloc_valid   = 0;
    dl_pin_bind_valid = 0;
    tick();
    if (!wst_alloc_ok || !wst_pin_bind_ok) error("other bind: allocation or bind failed");
    held_slot.push_back(int'(wst_alloc_slot));
    for (int k = 0; k < 2; k++) begin
      che_done_valid = 1;
      che_done_slot = SLOT_W'(held_slot[k]);
      che_done_flags = '0;
      che_done_flags[NKR_BF_INVALID] = 1'b1;
      tick();
    end
    che_done_valid   = 0;
    che_alloc_valid  = 1;
    che_alloc_gen    = NKR_GEN_W'(gen_next + 2);
    che_alloc_bundle = 0;
    tick();
    che_alloc_valid = 0;
    repeat (4) tick();
    ld_request(1, gen_next + 1, 0, status, slot);
    if (status != int'(NKR_LD_MISMATCH)) error("other bind: newer bundle pinned by the bind");
    ld_request(1, gen_next, 0, status, slot);
    if (status != int'(NKR_LD_INVALID)) error("other bind: bound bundle lost");
    dl_pin_release_valid = 1;
    dl_pin_release_ctx   = 0;
    tick();
    dl_pin_release_valid = 0;
    gen_next += 3;
    reset_pulse();

    // A bind that fails in the cycle that allocates a bundle pins nothing
    che_alloc_valid   = 1;
    che_alloc_gen     = NKR_GEN_W'(gen_next);
    che_alloc_bundle  = 0;
    dl_pin_bind_valid = 1;
    dl_pin_bind_ctx   = 0;
    dl_pin_bind_gen   = NKR_GEN_W'(gen_next + 9);
    tick();
    che_alloc_valid   = 0;
    dl_pin_bind_valid = 0;
    tick();
    if (!wst_alloc_ok || wst_pin_bind_ok) error("failed bind: allocation failed or bind taken");
    slot           = int'(wst_alloc_slot);
    che_done_valid = 1;
    che_done_slot  = SLOT_W'(slot);
    che_done_flags = '0;
    che_done_flags[NKR_BF_INVALID] = 1'b1;
    tick();
    che_done_valid   = 0;
    che_alloc_valid  = 1;
    che_alloc_gen    = NKR_GEN_W'(gen_next + 1);
    che_alloc_bundle = 0;
    tick();
    che_alloc_valid = 0;
    repeat (4) tick();
    ld_request(1, gen_next, 0, status, slot);
    if (status != int'(NKR_LD_MISMATCH)) error("failed bind: bundle pinned by the failed bind");
    gen_next += 2;
    reset_pulse();

    // ------------------------------------------------------------------------
    // Life cycle of a few bundles, every load status
    // ------------------------------------------------------------------------
    che_pilot(gen_next, 0, 6, 40);
    fork
      gram_agent();
      wgen_agent();
      begin
        drain(4000);
        stop = 1;
      end
    join
    stop = 0;
    if (count_in_state(S_VALID) != 6) error("life cycle: bundles not valid");
    ld_request(0, gen_next, 2, status, slot);
    if (status != int'(NKR_LD_OK)) error("life cycle: load not OK");
    ld_read_all(0, slot, 1);
    ld_retire_one(0);
    ld_request(1, gen_next, 40, status, slot);
    if (status != int'(NKR_LD_INVALID)) error("life cycle: unallocated bundle not INVALID");
    ld_request(1, gen_next + 9, 0, status, slot);
    if (status != int'(NKR_LD_MISMATCH)) error("life cycle: unknown generation not MISMATCH");

    // Bundle timeout: three bundles never get their metadata
    cfg_bundle_timeout = 16'd1000;
    gen_next++;
    wgen_wait_max = 0;
    che_pilot(gen_next, 0, 3, 40);
    fork
      gram_agent();
      begin
        while (gram_queue.size() != 0 || gram_busy) tick();
        stop = 1;
      end
    join
    stop = 0;
    wgen_queue.delete();
    ld_request(0, gen_next, 1, status, slot);
    if (status != int'(NKR_LD_WAIT)) error("timeout: waiting bundle not WAIT");
    repeat (1000 + SLOTS + 10) tick();
    ld_request(0, gen_next, 1, status, slot);
    if (status != int'(NKR_LD_INVALID)) error("timeout: bundle not INVALID");
    if (n_timeout != 3) error($sformatf("timeout: %0d timeouts, expected 3", n_timeout));
    cfg_bundle_timeout = 16'd4096;

    // ------------------------------------------------------------------------
    // Supersession, readers and pins
    // ------------------------------------------------------------------------
    gen_next++;
    che_pilot(gen_next, 0, 8, 40);
    fork
      gram_agent();
      wgen_agent();
      begin
        drain(6000);
        stop = 1;
      end
    join
    stop = 0;
    // Reader on bundle 1 and a pin context on the whole generation
    ld_request(0, gen_next, 1, status, slot);
    if (status != int'(NKR_LD_OK)) error("supersede: load not OK");
    held_slot.push_back(slot);
    dl_pin_bind_valid = 1;
    dl_pin_bind_ctx   = 1;
    dl_pin_bind_gen   = NKR_GEN_W'(gen_next);
    tick();
    dl_pin_bind_valid = 0;
    tick();
    if (!wst_pin_bind_ok) error("supersede: bind failed");
    tick();
    dl_pin_unpin_valid  = 1;
    dl_pin_unpin_ctx    = 1;
    dl_pin_unpin_bundle = 3;
    tick();
    dl_pin_unpin_bundle = 1;
    tick();
    dl_pin_unpin_valid = 0;
    // A new generation supersedes it
    gen_next++;
    che_pilot(gen_next, 0, 1, 40);
    repeat (4) tick();
    ld_request(1, gen_next - 1, 3, status, slot);
    if (status != int'(NKR_LD_MISMATCH)) error("supersede: unpinned bundle not freed");

    // Bundle 8 was never opened by the held generation, so it is INVALID on
    // both ports, as it was before the generation was superseded
    ld_request(0, gen_next - 1, 8, status, slot);
    if (status != int'(NKR_LD_INVALID)) error("supersede: unopened bundle not INVALID on ld0");
    ld_request(1, gen_next - 1, 8, status, slot);
    if (status != int'(NKR_LD_INVALID)) error("supersede: unopened bundle not INVALID on ld1");
    ld_request(1, gen_next - 1, 1, status, slot);
    if (status != int'(NKR_LD_OK)) error("supersede: read bundle lost");
    ld_read_all(1, slot, 0);
    ld_retire_one(1);
    ld_request(1, gen_next - 1, 5, status, slot);
    if (status != int'(NKR_LD_OK)) error("supersede: pinned bundle lost");
    ld_read_all(1, slot, 0);
    ld_retire_one(1);
    ld_retire_one(0);
    repeat (4) tick();
    ld_request(1, gen_next - 1, 1, status, slot);
    if (status != int'(NKR_LD_MISMATCH)) error("supersede: retired bundle not freed");
    dl_pin_release_valid = 1;
    dl_pin_release_ctx   = 1;
    tick();
    dl_pin_release_valid = 0;
    repeat (4) tick();
    ld_request(1, gen_next - 1, 5, status, slot);
    if (status != int'(NKR_LD_MISMATCH)) error("supersede: released bundle not freed");
    ld_request(0, gen_next - 1, 8, status, slot);
    if (status != int'(NKR_LD_MISMATCH)) error("supersede: released generation not MISMATCH");
    fork
      gram_agent();
      wgen_agent();
      begin
        drain(4000);
        stop = 1;
      end
    join
    stop = 0;

    // ------------------------------------------------------------------------
    // Free set exhausted
    // ------------------------------------------------------------------------
    // Twenty bundles of one generation stay pinned while the next generation
    // asks for every bundle, so the last twelve find no slot.
    gen_next++;
    che_pilot(gen_next, 0, 20, 24);
    fork
      gram_agent();
      wgen_agent();
      begin
        drain(8000);
        stop = 1;
      end
    join
    stop = 0;
    dl_pin_bind_valid = 1;
    dl_pin_bind_ctx = 0;
    dl_pin_bind_gen = NKR_GEN_W'(gen_next);
    tick();
    dl_pin_bind_valid = 0;
    repeat (2) tick();
    gen_next++;
    che_invalid_pct = 0;
    n_alloc_fail = 0;
    che_pilot(gen_next, 0, BUNDLES, 24);
    if (n_alloc_fail != BUNDLES - (SLOTS - 20)) begin
      error($sformatf(
            "free set: %0d failed allocations, expected %0d", n_alloc_fail, BUNDLES - (SLOTS - 20)
            ));
    end
    ld_request(0, gen_next, BUNDLES - 1, status, slot);
    if (status != int'(NKR_LD_INVALID)) error("free set: failed bundle not INVALID");
    dl_pin_release_valid = 1;
    dl_pin_release_ctx   = 0;
    tick();
    dl_pin_release_valid = 0;
    fork
      gram_agent();
      wgen_agent();
      begin
        drain(40000);
        stop = 1;
      end
    join
    stop = 0;

    // ------------------------------------------------------------------------
    // Full che traffic with 1-PRB bundles
    // ------------------------------------------------------------------------
    // A bundle every 48 cycles, gram at one quad every 4 cycles, wgen at one
    // bundle every 80 cycles, as during a 1-PRB pilot symbol.
    // A downlink symbol keeps loading eight pinned bundles of the generation
    // before at one quad every 4 cycles. The backlog makes the last bundle
    // wait about 50 cycles for every bundle ahead of it, so the bundle
    // timeout is raised to cover it.
    gen_next++;
    gram_gap = 4;
    wgen_gap = 4;
    wgen_wait_max = 0;
    che_pilot(gen_next, 0, 8, 40);
    fork
      gram_agent();
      wgen_agent();
      begin
        drain(4000);
        stop = 1;
      end
    join
    stop = 0;
    dl_pin_bind_valid = 1;
    dl_pin_bind_ctx = 0;
    dl_pin_bind_gen = NKR_GEN_W'(gen_next);
    tick();
    dl_pin_bind_valid = 0;
    repeat (2) tick();
    dl_gen = gen_next;
    gen_next++;
    wgen_gap = 5;
    cfg_bundle_timeout = 16'd30000;
    wait_max = '{0, 0, 0, 0, 0};
    window_on = 1;
    fork
      begin
        che_pilot(gen_next, 0, BUNDLES, 48);
        burst_cycles = window_cycles;
        burst_busy   = busy_cycles;
      end
      gram_agent();
      wgen_agent();
      dl_agent();
      begin
        automatic int start_done = wgen_bundles;
        automatic int spent = 0;
        while (wgen_bundles - start_done < BUNDLES && spent < 40000) begin
          tick();
          spent++;
        end
        window_on = 0;
        stop = 1;
      end
    join
    stop = 0;
    idle_requests();
    $display("wst: 1-PRB pilot burst, %0d bundles in %0d cycles, port busy %0d cycles (%0d%%)",
             BUNDLES, burst_cycles, burst_busy, 100 * burst_busy / burst_cycles);
    $display("wst: 1-PRB until the last weights, %0d cycles, port busy %0d cycles (%0d%%)",
             window_cycles, busy_cycles, 100 * busy_cycles / window_cycles);
    cfg_bundle_timeout = 16'd4096;
    $display("wst: 1-PRB longest wait ld1 %0d, wgen wr %0d, wgen rd %0d, gram %0d cycles",
             wait_max[1], wait_max[2], wait_max[3], wait_max[4]);
    $display("wst: 1-PRB downlink loads %0d", dl_loads);
    if (count_in_state(S_VALID) < BUNDLES + 8) error("1-PRB: bundles lost");
    dl_pin_release_valid = 1;
    dl_pin_release_ctx   = 0;
    tick();
    dl_pin_release_valid = 0;

    // ------------------------------------------------------------------------
    // Random traffic with loads, pins, invalid bundles and timeouts
    // ------------------------------------------------------------------------
    cfg_bundle_timeout = 16'd600;
    wait_max = '{0, 0, 0, 0, 0};
    wgen_wait_max = 450;
    wgen_valid_pct = 85;
    che_invalid_pct = 10;
    gram_gap = 1;
    wgen_gap = 2;
    for (int round = 0; round < 6; round++) begin
      gen_next++;
      fork
        che_pilot(gen_next, 0, 20 + below(BUNDLES - 20), 30 + below(40));
        gram_agent();
        wgen_agent();
        ld_agent(0, 2);
        ld_agent(1, 3);
        pin_agent();
        begin
          repeat (2000 + below(4000)) tick();
          stop = 1;
        end
      join
      stop = 0;
      idle_requests();
      gram_busy = 0;
      wgen_busy = 0;
      while (ld_held[0] > 0) ld_retire_one(0);
      while (ld_held[1] > 0) ld_retire_one(1);
      // Reset in mid-traffic on odd rounds
      if (round % 2 == 1) begin
        fork
          che_pilot(gen_next + 50, 0, BUNDLES, 40);
          gram_agent();
          wgen_agent();
          ld_agent(0, 2);
          begin
            repeat (300 + below(600)) tick();
            rst_n = 0;
            stop  = 1;
          end
        join
        stop = 0;
        reset_pulse();
        gen_next += 60;
      end
    end

    // ------------------------------------------------------------------------
    // Result
    // ------------------------------------------------------------------------
    repeat (20) tick();
    $display(
        "wst: random traffic longest wait ld0 %0d, ld1 %0d, wgen wr %0d, wgen rd %0d, gram %0d",
        wait_max[0], wait_max[1], wait_max[2], wait_max[3], wait_max[4]);
    $display("wst: loads OK %0d, WAIT %0d, INVALID %0d, MISMATCH %0d", n_status[0], n_status[1],
             n_status[2], n_status[3]);
    $display("wst: %0d reads checked, %0d valid, %0d timeouts, %0d failed allocations, %0d freed",
             n_reads, n_valid, n_timeout, n_alloc_fail, n_freed);
    for (int k = 0; k < 4; k++) if (n_status[k] == 0) error($sformatf("load status %0d unseen", k));
    if (n_reads < 1000) error("too few reads");
    finish_test();
  end

  // Watchdog
  initial begin
    #50_000_000;
    $display("FAIL tb_wst: watchdog");
    $finish;
  end

endmodule
