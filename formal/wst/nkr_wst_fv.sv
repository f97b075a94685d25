// ============================================================================
// nkr_wst_fv.sv  Formal harness for the weight-store reader ordering
// ============================================================================

module nkr_wst_fv #(
    parameter int NKR_ANTENNAS = 8,
    parameter int NKR_LAYERS   = 1,
    parameter int NKR_PRBS     = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cfg_bundle_timeout,
    input logic        che_alloc_valid,
    input logic        che_alloc_step,
    input logic [ 7:0] che_alloc_bundle,
    input logic        che_wr_valid,
    input logic [ 3:0] che_wr_slot,
    input logic        che_done_valid,
    input logic [ 3:0] che_done_slot,
    input logic [15:0] che_done_flags,
    input logic        gram_rd_req,
    input logic [ 3:0] gram_rd_slot,
    input logic        gram_taken_valid,
    input logic [ 3:0] gram_taken_slot,
    input logic        wgen_rd_req,
    input logic        wgen_wr_req,
    input logic [ 3:0] wgen_wr_slot,
    input logic        wgen_find_valid,
    input logic [18:0] wgen_find_gen,
    input logic [ 7:0] wgen_find_bundle,
    input logic        wgen_meta_valid,
    input logic [ 3:0] wgen_meta_slot,
    input logic        wgen_meta_state_valid,
    input logic        ld0_req,
    input logic [18:0] ld0_gen,
    input logic [ 7:0] ld0_bundle,
    input logic        ld0_retire,
    input logic        ld0_rd_req,
    input logic [ 3:0] ld0_rd_slot,
    input logic        ld1_req,
    input logic [18:0] ld1_gen,
    input logic [ 7:0] ld1_bundle,
    input logic        ld1_retire,
    input logic        ld1_rd_req,
    input logic [ 3:0] ld1_rd_slot,
    input logic        dl_pin_bind_valid,
    input logic        dl_pin_bind_ctx,
    input logic [18:0] dl_pin_bind_gen,
    input logic        dl_pin_unpin_valid,
    input logic        dl_pin_unpin_ctx,
    input logic [ 7:0] dl_pin_unpin_bundle,
    input logic        dl_pin_release_valid,
    input logic        dl_pin_release_ctx,
    input logic        ing_hold_add,
    input logic [18:0] ing_hold_gen,
    input logic        mac_hold_sub,
    input logic [18:0] mac_hold_gen,
    input logic [ 3:0] pick_slot,
    input logic [18:0] pick_gen
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam int SLOT_W = NKR_WST_SLOT_W;
  localparam logic [1:0] LD_OK = NKR_LD_OK;
  localparam logic [1:0] LD_MISMATCH = NKR_LD_MISMATCH;

  // ==========================================================================
  // Store
  // ==========================================================================
  // Generations only move forward: an allocation keeps the generation of the
  // one before or takes the next.
  logic [18:0] fv_gen_q;
  wire [18:0] fv_alloc_gen = che_alloc_step ? fv_gen_q + 19'd1 : fv_gen_q;

  logic wst_alloc_done;
  logic wst_alloc_ok;
  logic [SLOT_W-1:0] wst_alloc_slot;
  logic wst_find_done;
  logic wst_find_ok;
  logic [SLOT_W-1:0] wst_find_slot;
  logic wst_ld0_done;
  logic [1:0] wst_ld0_status;
  logic [SLOT_W-1:0] wst_ld0_slot;
  logic wst_ld1_done;
  logic [1:0] wst_ld1_status;
  logic [SLOT_W-1:0] wst_ld1_slot;
  logic wst_pin_bind_done;
  logic wst_pin_bind_ok;
  logic wst_gram_rd_gnt;
  logic wst_wgen_rd_gnt;
  logic wst_wgen_wr_gnt;
  logic wst_ld0_rd_gnt;
  logic wst_ld1_rd_gnt;

  /* verilator lint_off PINCONNECTEMPTY */
  nkr_wst #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_bundle_timeout   (cfg_bundle_timeout),
      .che_alloc_valid      (che_alloc_valid),
      .che_alloc_gen        (fv_alloc_gen),
      .che_alloc_bundle     (che_alloc_bundle),
      .che_alloc_snap       ('0),
      .wst_alloc_done       (wst_alloc_done),
      .wst_alloc_ok         (wst_alloc_ok),
      .wst_alloc_slot       (wst_alloc_slot),
      .che_wr_valid         (che_wr_valid),
      .che_wr_slot          (SLOT_W'(che_wr_slot)),
      .che_wr_quad          ('0),
      .che_wr_data          ('0),
      .che_done_valid       (che_done_valid),
      .che_done_slot        (SLOT_W'(che_done_slot)),
      .che_done_flags       (che_done_flags),
      .gram_rd_req          (gram_rd_req),
      .gram_rd_slot         (SLOT_W'(gram_rd_slot)),
      .gram_rd_quad         ('0),
      .wst_gram_rd_gnt      (wst_gram_rd_gnt),
      .wst_gram_rd_valid    (),
      .gram_taken_valid     (gram_taken_valid),
      .gram_taken_slot      (SLOT_W'(gram_taken_slot)),
      .wgen_rd_req          (wgen_rd_req),
      .wgen_rd_slot         ('0),
      .wgen_rd_quad         ('0),
      .wst_wgen_rd_gnt      (wst_wgen_rd_gnt),
      .wst_wgen_rd_valid    (),
      .wgen_wr_req          (wgen_wr_req),
      .wgen_wr_slot         (SLOT_W'(wgen_wr_slot)),
      .wgen_wr_quad         ('0),
      .wgen_wr_data         ('0),
      .wst_wgen_wr_gnt      (wst_wgen_wr_gnt),
      .wgen_find_valid      (wgen_find_valid),
      .wgen_find_gen        (wgen_find_gen),
      .wgen_find_bundle     (wgen_find_bundle),
      .wst_find_done        (wst_find_done),
      .wst_find_ok          (wst_find_ok),
      .wst_find_slot        (wst_find_slot),
      .wgen_meta_valid      (wgen_meta_valid),
      .wgen_meta_slot       (SLOT_W'(wgen_meta_slot)),
      .wgen_meta_data       ('0),
      .wgen_meta_state_valid(wgen_meta_state_valid),
      .ld0_req              (ld0_req),
      .ld0_gen              (ld0_gen),
      .ld0_bundle           (ld0_bundle),
      .wst_ld0_done         (wst_ld0_done),
      .wst_ld0_status       (wst_ld0_status),
      .wst_ld0_slot         (wst_ld0_slot),
      .wst_ld0_meta         (),
      .ld0_retire           (ld0_retire),
      .ld0_rd_req           (ld0_rd_req),
      .ld0_rd_slot          (SLOT_W'(ld0_rd_slot)),
      .ld0_rd_quad          ('0),
      .wst_ld0_rd_gnt       (wst_ld0_rd_gnt),
      .wst_ld0_rd_valid     (),
      .ld1_req              (ld1_req),
      .ld1_gen              (ld1_gen),
      .ld1_bundle           (ld1_bundle),
      .wst_ld1_done         (wst_ld1_done),
      .wst_ld1_status       (wst_ld1_status),
      .wst_ld1_slot         (wst_ld1_slot),
      .wst_ld1_meta         (),
      .ld1_retire           (ld1_retire),
      .ld1_rd_req           (ld1_rd_req),
      .ld1_rd_slot          (SLOT_W'(ld1_rd_slot)),
      .ld1_rd_quad          ('0),
      .wst_ld1_rd_gnt       (wst_ld1_rd_gnt),
      .wst_ld1_rd_valid     (),
      .dl_pin_bind_valid    (dl_pin_bind_valid),
      .dl_pin_bind_ctx      (dl_pin_bind_ctx),
      .dl_pin_bind_gen      (dl_pin_bind_gen),
      .wst_pin_bind_done    (wst_pin_bind_done),
      .wst_pin_bind_ok      (wst_pin_bind_ok),
      .wst_pin_bind_snap    (),
      .dl_pin_unpin_valid   (dl_pin_unpin_valid),
      .dl_pin_unpin_ctx     (dl_pin_unpin_ctx),
      .dl_pin_unpin_bundle  (dl_pin_unpin_bundle),
      .dl_pin_release_valid (dl_pin_release_valid),
      .dl_pin_release_ctx   (dl_pin_release_ctx),
      .ing_hold_add         (ing_hold_add),
      .ing_hold_gen         (ing_hold_gen),
      .mac_hold_sub         (mac_hold_sub),
      .mac_hold_gen         (mac_hold_gen),
      .wst_rd_data          (),
      .wst_err              (),
      .wst_cnt              ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Start, watched slot and generation
  // ==========================================================================
  // One reset at the start. The watched slot and generation are chosen
  // freely in the first cycle and then held.
  logic              fv_started = 1'b0;
  logic [SLOT_W-1:0] fv_slot;
  logic [      18:0] fv_pick_gen;

  always @(posedge clk) begin
    fv_started <= 1'b1;
    if (!fv_started) begin
      fv_slot     <= SLOT_W'(pick_slot);
      fv_pick_gen <= pick_gen;
    end
  end

  m_reset_first :
  assume property (@(posedge clk) fv_started || !rst_n);
  m_reset_once :
  assume property (@(posedge clk) !fv_started || rst_n);
  m_slot_range :
  assume property (@(posedge clk) int'(pick_slot) < NKR_WST_SLOTS);

  // ==========================================================================
  // Clients
  // ==========================================================================
  // A load port retires only registrations it holds.
  logic [2:0] fv_held0_q;
  logic [2:0] fv_held1_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_gen_q   <= 19'd0;
      fv_held0_q <= 3'd0;
      fv_held1_q <= 3'd0;
    end else begin
      if (che_alloc_valid) fv_gen_q <= fv_alloc_gen;
      fv_held0_q <= fv_held0_q + 3'(wst_ld0_done && wst_ld0_status == LD_OK) - 3'(ld0_retire);
      fv_held1_q <= fv_held1_q + 3'(wst_ld1_done && wst_ld1_status == LD_OK) - 3'(ld1_retire);
    end
  end

  // Small ranges keep the depth reachable: eight generations, bundles up to
  // two past the last of the build, timeouts below eight cycles.
  m_gen_range :
  assume property (@(posedge clk) fv_gen_q < 19'd7);
  m_gen_ports :
  assume property (@(posedge clk) wgen_find_gen < 19'd8 && ld0_gen < 19'd8 && ld1_gen < 19'd8 &&
      dl_pin_bind_gen < 19'd8 && pick_gen < 19'd8 && ing_hold_gen < 19'd8 &&
      mac_hold_gen < 19'd8);
  m_bundles :
  assume property (@(posedge clk) che_alloc_bundle < 8'd4 && wgen_find_bundle < 8'd4 &&
      ld0_bundle < 8'd4 && ld1_bundle < 8'd4 && dl_pin_unpin_bundle < 8'd4);
  m_timeout :
  assume property (@(posedge clk) cfg_bundle_timeout < 16'd8);

  m_retire0 :
  assume property (@(posedge clk) !ld0_retire || fv_held0_q != 3'd0);
  m_retire1 :
  assume property (@(posedge clk) !ld1_retire || fv_held1_q != 3'd0);

  // ==========================================================================
  // Watched slot
  // ==========================================================================
  // Generation and bundle of its latest allocation, its readers from the
  // load answers (retires counted one cycle late to match the store), its
  // pins from the bind answers, and whether che still owns it.
  logic [      18:0] fv_alloc_gen_d1;
  logic [      18:0] fv_alloc_gen_d2;
  logic [       7:0] fv_alloc_bundle_d1;
  logic [       7:0] fv_alloc_bundle_d2;
  logic [      18:0] fv_ld0_gen_d1;
  logic [      18:0] fv_ld0_gen_d2;
  logic [       7:0] fv_ld0_bundle_d1;
  logic [       7:0] fv_ld0_bundle_d2;
  logic [      18:0] fv_ld1_gen_d1;
  logic [      18:0] fv_ld1_gen_d2;
  logic [       7:0] fv_ld1_bundle_d1;
  logic [       7:0] fv_ld1_bundle_d2;
  logic [      18:0] fv_find_gen_d1;
  logic [      18:0] fv_find_gen_d2;
  logic [       7:0] fv_find_bundle_d1;
  logic [       7:0] fv_find_bundle_d2;
  logic [      18:0] fv_bind_gen_d1;
  logic              fv_bind_ctx_d1;
  logic              fv_bind_d1;
  logic              fv_unpin_d1;
  logic              fv_unpin_ctx_d1;
  logic [       7:0] fv_unpin_bundle_d1;
  logic              fv_release_d1;
  logic              fv_release_ctx_d1;
  logic              fv_retire0_d1;
  logic              fv_retire1_d1;

  logic              fv_known;
  logic              fv_progress;
  logic              fv_close_d1;
  logic [      18:0] fv_gen;
  logic [       7:0] fv_bundle;
  logic              fv_che;
  logic              fv_gen_seen;
  logic [SLOT_W-1:0] fv_q0                                                                      [4];
  logic [SLOT_W-1:0] fv_q1                                                                      [4];
  logic [       2:0] fv_q0_n;
  logic [       2:0] fv_q1_n;
  logic [       1:0] fv_q0_head;
  logic [       1:0] fv_q1_head;
  logic              fv_bound                                                                   [2];
  logic [      18:0] fv_pin_gen                                                                 [2];
  logic              fv_unpinned                                                                [2];

  wire               fv_alloc_hit = wst_alloc_done && wst_alloc_ok && wst_alloc_slot == fv_slot;

  // The store has taken an allocation a cycle before its answer, so the
  // contents in the store's view include an answer of this cycle.
  wire               fv_known_now = fv_known || fv_alloc_hit;
  wire  [      18:0] fv_gen_now = fv_alloc_hit ? fv_alloc_gen_d2 : fv_gen;
  wire  [       7:0] fv_bundle_now = fv_alloc_hit ? fv_alloc_bundle_d2 : fv_bundle;

  always @(posedge clk) begin
    fv_alloc_gen_d1    <= fv_alloc_gen;
    fv_alloc_gen_d2    <= fv_alloc_gen_d1;
    fv_alloc_bundle_d1 <= che_alloc_bundle;
    fv_alloc_bundle_d2 <= fv_alloc_bundle_d1;
    fv_ld0_gen_d1      <= ld0_gen;
    fv_ld0_gen_d2      <= fv_ld0_gen_d1;
    fv_ld0_bundle_d1   <= ld0_bundle;
    fv_ld0_bundle_d2   <= fv_ld0_bundle_d1;
    fv_ld1_gen_d1      <= ld1_gen;
    fv_ld1_gen_d2      <= fv_ld1_gen_d1;
    fv_ld1_bundle_d1   <= ld1_bundle;
    fv_ld1_bundle_d2   <= fv_ld1_bundle_d1;
    fv_find_gen_d1     <= wgen_find_gen;
    fv_find_gen_d2     <= fv_find_gen_d1;
    fv_find_bundle_d1  <= wgen_find_bundle;
    fv_find_bundle_d2  <= fv_find_bundle_d1;
    fv_bind_gen_d1     <= dl_pin_bind_gen;
    fv_bind_ctx_d1     <= dl_pin_bind_ctx;
    fv_bind_d1         <= dl_pin_bind_valid;
    fv_unpin_d1        <= dl_pin_unpin_valid;
    fv_unpin_ctx_d1    <= dl_pin_unpin_ctx;
    fv_unpin_bundle_d1 <= dl_pin_unpin_bundle;
    fv_release_d1      <= dl_pin_release_valid;
    fv_release_ctx_d1  <= dl_pin_release_ctx;
    fv_retire0_d1      <= ld0_retire;
    fv_retire1_d1      <= ld1_retire;
    if (!rst_n) begin
      fv_known       <= 1'b0;
      fv_progress    <= 1'b0;
      fv_close_d1    <= 1'b0;
      fv_che         <= 1'b0;
      fv_gen_seen    <= 1'b0;
      fv_q0_n        <= 3'd0;
      fv_q1_n        <= 3'd0;
      fv_q0_head     <= 2'd0;
      fv_q1_head     <= 2'd0;
      fv_bound[0]    <= 1'b0;
      fv_bound[1]    <= 1'b0;
      fv_unpinned[0] <= 1'b0;
      fv_unpinned[1] <= 1'b0;
      fv_retire0_d1  <= 1'b0;
      fv_retire1_d1  <= 1'b0;
      fv_unpin_d1    <= 1'b0;
      fv_release_d1  <= 1'b0;
      fv_bind_d1     <= 1'b0;
    end else begin
      if (wst_alloc_done && fv_alloc_gen_d2 == fv_pick_gen) fv_gen_seen <= 1'b1;

      // Slot contents
      if (fv_alloc_hit) begin
        fv_known       <= 1'b1;
        fv_gen         <= fv_alloc_gen_d2;
        fv_bundle      <= fv_alloc_bundle_d2;
        fv_che         <= 1'b1;
        fv_unpinned[0] <= 1'b0;
        fv_unpinned[1] <= 1'b0;
      end
      if (che_done_valid && !che_done_flags[NKR_BF_NO_SLOT] && SLOT_W'(che_done_slot) == fv_slot)
      begin
        fv_che <= 1'b0;
      end

      // In progress from the allocation answer until che closes the bundle
      // invalid, wgen writes its metadata or the store times it out. A close
      // is applied a cycle after it is asked for, as in the store.
      fv_close_d1 <= (che_done_valid && !che_done_flags[NKR_BF_NO_SLOT] &&
                      che_done_flags[NKR_BF_INVALID] && SLOT_W'(che_done_slot) == fv_slot) ||
          (wgen_meta_valid && SLOT_W'(wgen_meta_slot) == fv_slot);
      if (fv_alloc_hit) fv_progress <= 1'b1;
      if (fv_close_d1 || u_dut.u_ctl.wst_timeout_hit[fv_slot]) fv_progress <= 1'b0;

      // Registration queues, slot numbers of each port in order
      if (fv_retire0_d1 && fv_q0_n != 3'd0) fv_q0_head <= fv_q0_head + 2'd1;
      if (fv_retire1_d1 && fv_q1_n != 3'd0) fv_q1_head <= fv_q1_head + 2'd1;
      if (wst_ld0_done && wst_ld0_status == LD_OK) begin
        fv_q0[fv_q0_head+fv_q0_n[1:0]] <= wst_ld0_slot;
      end
      if (wst_ld1_done && wst_ld1_status == LD_OK) begin
        fv_q1[fv_q1_head+fv_q1_n[1:0]] <= wst_ld1_slot;
      end
      fv_q0_n <= fv_q0_n + 3'(wst_ld0_done && wst_ld0_status == LD_OK) -
          3'(fv_retire0_d1 && fv_q0_n != 3'd0);
      fv_q1_n <= fv_q1_n + 3'(wst_ld1_done && wst_ld1_status == LD_OK) -
          3'(fv_retire1_d1 && fv_q1_n != 3'd0);

      // Pins, in the cycle the store takes the request. The bind answer
      // comes a cycle later, so its outcome is taken from the store. A
      // bind wins over an unpin or release of the same pin context, and it
      // pins only a slot that the store still holds in that cycle.
      if (fv_unpin_d1 && fv_bound[fv_unpin_ctx_d1] && fv_known_now &&
          fv_gen_now == fv_pin_gen[fv_unpin_ctx_d1] && fv_bundle_now == fv_unpin_bundle_d1) begin
        fv_unpinned[fv_unpin_ctx_d1] <= 1'b1;
      end
      if (fv_release_d1) fv_bound[fv_release_ctx_d1] <= 1'b0;
      if (fv_bind_d1) begin
        fv_bound[fv_bind_ctx_d1]    <= u_dut.u_ctl.u_pin.wst_bind_ok;
        fv_pin_gen[fv_bind_ctx_d1]  <= fv_bind_gen_d1;
        fv_unpinned[fv_bind_ctx_d1] <= !u_dut.u_ctl.wst_slot_mapped[fv_slot];
      end
    end
  end

  function automatic logic [3:0] readers(logic [SLOT_W-1:0] slot);
    logic [3:0] n = 4'd0;
    for (int i = 0; i < 4; i++) begin
      if (3'(i) < fv_q0_n && fv_q0[fv_q0_head+2'(i)] == slot) n = n + 4'd1;
      if (3'(i) < fv_q1_n && fv_q1[fv_q1_head+2'(i)] == slot) n = n + 4'd1;
    end
    return n;
  endfunction

  // che closes only a slot it was given and has not closed yet
  m_che_done :
  assume property (@(posedge clk) !(che_done_valid &&
      !che_done_flags[NKR_BF_NO_SLOT] && SLOT_W'(che_done_slot) == fv_slot && !fv_che));

  // --------------------------------------------------------------------------
  // Uplink hold of the watched generation
  // --------------------------------------------------------------------------
  // Data REs of the watched generation enter only once its first allocation
  // has been answered, as data follow their pilot. The count follows the
  // store's one-cycle intake. The hold ends CFG_BTO cycles, as sampled at
  // the supersession, after the store first takes an allocation of a newer
  // generation.
  logic        fv_alloc_v_d1;
  logic        fv_pick_taken;
  logic        fv_hold_add_d1;
  logic        fv_hold_sub_d1;
  logic [ 2:0] fv_hold_n;
  logic        fv_hold_sup;
  logic [15:0] fv_hold_timer;

  m_hold_order :
  assume property (@(posedge clk) !(ing_hold_add && ing_hold_gen == fv_pick_gen && !fv_gen_seen));

  // Only the watched generation is held, which keeps the depth reachable
  m_hold_watched :
  assume property (@(posedge clk) ing_hold_gen == fv_pick_gen && mac_hold_gen == fv_pick_gen);
  m_hold_range :
  assume property (@(posedge clk) fv_hold_n != 3'd7);

  always @(posedge clk) begin
    if (!rst_n) begin
      fv_alloc_v_d1  <= 1'b0;
      fv_pick_taken  <= 1'b0;
      fv_hold_add_d1 <= 1'b0;
      fv_hold_sub_d1 <= 1'b0;
      fv_hold_n      <= 3'd0;
      fv_hold_sup    <= 1'b0;
      fv_hold_timer  <= 16'd0;
    end else begin
      fv_hold_add_d1 <= ing_hold_add && ing_hold_gen == fv_pick_gen;
      fv_hold_sub_d1 <= mac_hold_sub && mac_hold_gen == fv_pick_gen;
      fv_hold_n <= fv_hold_n + 3'(fv_hold_add_d1) - 3'(fv_hold_sub_d1 && fv_hold_n != 3'd0);
      fv_alloc_v_d1 <= che_alloc_valid;
      if (fv_alloc_v_d1 && fv_alloc_gen_d1 == fv_pick_gen) fv_pick_taken <= 1'b1;
      if (fv_pick_taken && !fv_hold_sup && fv_alloc_v_d1 && fv_alloc_gen_d1 != fv_pick_gen) begin
        fv_hold_sup   <= 1'b1;
        fv_hold_timer <= cfg_bundle_timeout;
      end else if (fv_hold_sup && fv_hold_timer != 16'd0) begin
        fv_hold_timer <= fv_hold_timer - 16'd1;
      end
    end
  end

  wire fv_held = fv_hold_n != 3'd0 && (!fv_hold_sup || fv_hold_timer != 16'd0);
  wire fv_readers = readers(fv_slot) != 4'd0;
  wire fv_pinned = fv_known && ((fv_bound[0] && fv_gen == fv_pin_gen[0] && !fv_unpinned[0]) ||
      (fv_bound[1] && fv_gen == fv_pin_gen[1] && !fv_unpinned[1]));
  wire fv_run = fv_started && rst_n;

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A slot with a registered reader or a pin is never handed to che
  a_alloc_no_reader :
  assert property (@(posedge clk) !(fv_run && fv_alloc_hit && fv_readers));
  a_alloc_no_pin :
  assert property (@(posedge clk) !(fv_run && fv_alloc_hit && fv_pinned));

  // No slot is freed while a reader, pin or hold of it is live
  wire fv_freeing = u_dut.u_ctl.wst_slot_in_use[fv_slot] && !u_dut.u_ctl.wst_slot_mapped[fv_slot];

  a_free_unowned :
  assert property (@(posedge clk) !(fv_run && fv_freeing && (fv_readers || fv_pinned ||
      (fv_known && fv_gen == fv_pick_gen && fv_held))));

  // A slot of a bundle in progress stays mapped
  a_progress_held :
  assert property (@(posedge clk) !(fv_run && fv_progress &&
      !u_dut.u_ctl.wst_slot_mapped[fv_slot]));

  // che never owns a slot that has a registered reader
  a_che_no_reader :
  assert property (@(posedge clk) !(fv_run && fv_che && fv_readers));

  // A load or a find that names the watched slot names its generation
  a_ld0_generation :
  assert property (@(posedge clk) !(fv_run && wst_ld0_done &&
      wst_ld0_status == LD_OK && wst_ld0_slot == fv_slot &&
      !(fv_known && fv_gen == fv_ld0_gen_d2 && fv_bundle == fv_ld0_bundle_d2)));
  a_ld1_generation :
  assert property (@(posedge clk) !(fv_run && wst_ld1_done &&
      wst_ld1_status == LD_OK && wst_ld1_slot == fv_slot &&
      !(fv_known && fv_gen == fv_ld1_gen_d2 && fv_bundle == fv_ld1_bundle_d2)));
  a_find_generation :
  assert property (@(posedge clk) !(fv_run && wst_find_done &&
      wst_find_ok && wst_find_slot == fv_slot &&
      !(fv_known && fv_gen == fv_find_gen_d2 && fv_bundle == fv_find_bundle_d2)));

  // A generation that was never allocated is a mismatch
  a_ld0_unknown :
  assert property (@(posedge clk) !(fv_run && wst_ld0_done &&
      fv_ld0_gen_d2 == fv_pick_gen && !fv_gen_seen && wst_ld0_status != LD_MISMATCH));
  a_ld1_unknown :
  assert property (@(posedge clk) !(fv_run && wst_ld1_done &&
      fv_ld1_gen_d2 == fv_pick_gen && !fv_gen_seen && wst_ld1_status != LD_MISMATCH));

  // One access a cycle
  wire [5:0] fv_access = {
    che_wr_valid && u_dut.u_arb.wst_run_q,
    wst_ld0_rd_gnt,
    wst_ld1_rd_gnt,
    wst_wgen_wr_gnt,
    wst_wgen_rd_gnt,
    wst_gram_rd_gnt
  };

  a_one_grant :
  assert property (@(posedge clk) !fv_run || (fv_access & (fv_access - 6'd1)) == 6'd0);

endmodule
