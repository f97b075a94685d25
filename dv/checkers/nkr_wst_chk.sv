// ============================================================================
// nkr_wst_chk.sv  Bound checker for the weight store
// ============================================================================

module nkr_wst_chk #(
    parameter int NKR_ANTENNAS = 64,
    parameter int NKR_LAYERS   = 16,
    parameter int NKR_PRBS     = 273,
    // Grant bounds, in cycles from the first cycle of a request
    parameter int LD0_BOUND    = 17,
    parameter int LD1_BOUND    = 64,
    parameter int LOW_BOUND    = 64
) (
    input logic clk,
    input logic rst_n,
    input logic che_alloc_valid,
    input logic [18:0] che_alloc_gen,
    input logic [7:0] che_alloc_bundle,
    input logic wst_alloc_done,
    input logic wst_alloc_ok,
    input logic [$clog2(NKR_PRBS/2+8)-1:0] wst_alloc_slot,
    input logic che_wr_valid,
    input logic [$clog2(NKR_PRBS/2+8)-1:0] che_wr_slot,
    input logic che_done_valid,
    input logic [$clog2(NKR_PRBS/2+8)-1:0] che_done_slot,
    input logic [15:0] che_done_flags,
    input logic gram_rd_req,
    input logic [$clog2(NKR_PRBS/2+8)-1:0] gram_rd_slot,
    input logic [$clog2(NKR_ANTENNAS/4)-1:0] gram_rd_quad,
    input logic wst_gram_rd_gnt,
    input logic wst_gram_rd_valid,
    input logic wgen_rd_req,
    input logic [$clog2(NKR_PRBS/2+8)-1:0] wgen_rd_slot,
    input logic [$clog2(NKR_ANTENNAS/4)-1:0] wgen_rd_quad,
    input logic wst_wgen_rd_gnt,
    input logic wst_wgen_rd_valid,
    input logic wgen_wr_req,
    input logic [$clog2(NKR_PRBS/2+8)-1:0] wgen_wr_slot,
    input logic [$clog2(NKR_ANTENNAS/4)-1:0] wgen_wr_quad,
    input logic wst_wgen_wr_gnt,
    input logic wgen_find_valid,
    input logic wst_find_done,
    input logic wgen_meta_valid,
    input logic [$clog2(NKR_PRBS/2+8)-1:0] wgen_meta_slot,
    input logic ld0_req,
    input logic [18:0] ld0_gen,
    input logic [7:0] ld0_bundle,
    input logic wst_ld0_done,
    input logic [1:0] wst_ld0_status,
    input logic [$clog2(NKR_PRBS/2+8)-1:0] wst_ld0_slot,
    input logic ld0_retire,
    input logic ld0_rd_req,
    input logic [$clog2(NKR_PRBS/2+8)-1:0] ld0_rd_slot,
    input logic [$clog2(NKR_ANTENNAS/4)-1:0] ld0_rd_quad,
    input logic wst_ld0_rd_gnt,
    input logic wst_ld0_rd_valid,
    input logic ld1_req,
    input logic [18:0] ld1_gen,
    input logic [7:0] ld1_bundle,
    input logic wst_ld1_done,
    input logic [1:0] wst_ld1_status,
    input logic [$clog2(NKR_PRBS/2+8)-1:0] wst_ld1_slot,
    input logic ld1_retire,
    input logic ld1_rd_req,
    input logic [$clog2(NKR_PRBS/2+8)-1:0] ld1_rd_slot,
    input logic [$clog2(NKR_ANTENNAS/4)-1:0] ld1_rd_quad,
    input logic wst_ld1_rd_gnt,
    input logic wst_ld1_rd_valid,
    input logic dl_pin_bind_valid,
    input logic dl_pin_bind_ctx,
    input logic [18:0] dl_pin_bind_gen,
    input logic wst_pin_bind_done,
    input logic wst_pin_bind_ok,
    input logic dl_pin_unpin_valid,
    input logic dl_pin_unpin_ctx,
    input logic [7:0] dl_pin_unpin_bundle,
    input logic dl_pin_release_valid,
    input logic dl_pin_release_ctx,
    input logic [31:0] wst_err,
    input logic [15:0] wst_cnt,
    input logic [15:0] cfg_bundle_timeout,
    input logic ing_hold_add,
    input logic [18:0] ing_hold_gen,
    input logic mac_hold_sub,
    input logic [18:0] mac_hold_gen,
    input logic [NKR_PRBS/2+7:0] slot_in_use,
    input logic [NKR_PRBS/2+7:0] slot_mapped,
    input logic [NKR_PRBS/2+7:0] slot_timeout,
    input logic bind_ok_s1
);

  localparam int SLOTS = NKR_PRBS / 2 + 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam logic [1:0] LD_OK = 2'd0;
  localparam logic [1:0] LD_MISMATCH = 2'd3;
  localparam int BF_INVALID = 0;
  localparam int BF_NO_SLOT = 6;
  localparam logic [31:0] ERR_USED = (32'd1 << 4) | (32'd1 << 5) | (32'd1 << 12);
  localparam logic [15:0] CNT_USED = (16'd1 << 3) | (16'd1 << 4);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // The checks wait for the first reset, because the state before it is the
  // random power-up state. reset_seen is checker state with its own initial
  // value, so it does not depend on the initial-state randomization.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic in_reset_q;
  logic checks_off;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  assign checks_off = !reset_seen || in_reset_q;

  // --------------------------------------------------------------------------
  // Tracked slot contents
  // --------------------------------------------------------------------------
  // Every slot carries the generation and bundle of its latest allocation,
  // and every (generation, bundle) that ever had a slot keeps its slot until
  // that slot is allocated again.
  typedef logic [26:0] key_t;  // {generation, bundle}

  function automatic logic [18:0] key_gen(key_t key);
    return key[26:8];
  endfunction

  function automatic logic [7:0] key_bundle(key_t key);
    return key[7:0];
  endfunction

  key_t alloc_key_d1;
  key_t alloc_key_d2;
  key_t slot_key     [SLOTS];
  logic slot_known   [SLOTS];
  logic slot_che     [SLOTS];
  int   key_slot     [key_t];
  bit   gen_seen     [logic   [18:0]];

  // The associative arrays are written with blocking assignments, which is
  // safe here because nothing else reads them in the same time step.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_slot.delete();
      gen_seen.delete();
      for (int s = 0; s < SLOTS; s++) begin
        slot_known[s] <= 1'b0;
        slot_che[s]   <= 1'b0;
      end
    end else begin
      alloc_key_d1 <= {che_alloc_gen, che_alloc_bundle};
      alloc_key_d2 <= alloc_key_d1;
      if (wst_alloc_done) begin
        gen_seen[key_gen(alloc_key_d2)] = 1'b1;
      end
      if (wst_alloc_done && wst_alloc_ok) begin
        if (slot_known[wst_alloc_slot]) begin
          key_slot.delete(slot_key[wst_alloc_slot]);
        end
        key_slot[alloc_key_d2] = int'(wst_alloc_slot);
        slot_key[wst_alloc_slot]   <= alloc_key_d2;
        slot_known[wst_alloc_slot] <= 1'b1;
        slot_che[wst_alloc_slot]   <= 1'b1;
      end
      if (che_done_valid && !che_done_flags[BF_NO_SLOT]) begin
        slot_che[che_done_slot] <= 1'b0;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // The store takes an allocation a cycle before its answer, so its view of
  // a slot includes an answer of this cycle.
  function automatic bit key_now_known(int slot);
    return slot_known[slot] || (wst_alloc_done && wst_alloc_ok && int'(wst_alloc_slot) == slot);
  endfunction

  function automatic key_t key_now(int slot);
    if (wst_alloc_done && wst_alloc_ok && int'(wst_alloc_slot) == slot) return alloc_key_d2;
    return slot_key[slot];
  endfunction

  // --------------------------------------------------------------------------
  // Registered readers
  // --------------------------------------------------------------------------
  // A port registers with an OK answer and retires in order. Retires are
  // delayed one cycle to line up with the store's own bookkeeping.
  key_t ld0_key_d1;
  key_t ld0_key_d2;
  key_t ld1_key_d1;
  key_t ld1_key_d2;
  logic ld0_retire_d1;
  logic ld1_retire_d1;
  int   reg0_slot     [$];
  int   reg1_slot     [$];
  key_t reg0_key      [$];
  key_t reg1_key      [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg0_slot.delete();
      reg1_slot.delete();
      reg0_key.delete();
      reg1_key.delete();
      ld0_retire_d1 <= 1'b0;
      ld1_retire_d1 <= 1'b0;
    end else begin
      ld0_key_d1    <= {ld0_gen, ld0_bundle};
      ld0_key_d2    <= ld0_key_d1;
      ld1_key_d1    <= {ld1_gen, ld1_bundle};
      ld1_key_d2    <= ld1_key_d1;
      ld0_retire_d1 <= ld0_retire;
      ld1_retire_d1 <= ld1_retire;
      if (ld0_retire_d1 && reg0_slot.size() != 0) begin
        void'(reg0_slot.pop_front());
        void'(reg0_key.pop_front());
      end
      if (ld1_retire_d1 && reg1_slot.size() != 0) begin
        void'(reg1_slot.pop_front());
        void'(reg1_key.pop_front());
      end
      if (wst_ld0_done && wst_ld0_status == LD_OK) begin
        reg0_slot.push_back(int'(wst_ld0_slot));
        reg0_key.push_back(ld0_key_d2);
      end
      if (wst_ld1_done && wst_ld1_status == LD_OK) begin
        reg1_slot.push_back(int'(wst_ld1_slot));
        reg1_key.push_back(ld1_key_d2);
      end
    end
  end

  function automatic int readers_of(int slot);
    int count = 0;
    foreach (reg0_slot[i]) if (reg0_slot[i] == slot) count++;
    foreach (reg1_slot[i]) if (reg1_slot[i] == slot) count++;
    return count;
  endfunction

  function automatic bit slot_holds(int slot, key_t key);
    return slot_known[slot] && slot_key[slot] == key;
  endfunction

  // A read of a load port must hit one of its own registrations, and the
  // slot must still hold the registered generation and bundle.
  function automatic bit reader_owns(int port, int slot);
    if (port == 0 && wst_ld0_done && wst_ld0_status == LD_OK && int'(wst_ld0_slot) == slot &&
        slot_holds(
            slot, ld0_key_d2
        ))
      return 1'b1;
    if (port == 1 && wst_ld1_done && wst_ld1_status == LD_OK && int'(wst_ld1_slot) == slot &&
        slot_holds(
            slot, ld1_key_d2
        ))
      return 1'b1;
    if (port == 0) begin
      foreach (reg0_slot[i]) begin
        if (reg0_slot[i] == slot && slot_known[slot] && slot_key[slot] == reg0_key[i]) return 1'b1;
      end
    end else begin
      foreach (reg1_slot[i]) begin
        if (reg1_slot[i] == slot && slot_known[slot] && slot_key[slot] == reg1_key[i]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Downlink pins
  // --------------------------------------------------------------------------
  logic [18:0] bind_gen_d1;
  logic        bind_ctx_d1;
  logic        bind_v_d1;
  logic        unpin_v_d1;
  logic        unpin_ctx_d1;
  logic [ 7:0] unpin_bundle_d1;
  logic        release_v_d1;
  logic        release_ctx_d1;
  logic        pin_bound       [2];
  logic [18:0] pin_gen         [2];
  logic        pin_off         [2] [SLOTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < 2; p++) begin
        pin_bound[p] <= 1'b0;
        for (int s = 0; s < SLOTS; s++) pin_off[p][s] <= 1'b0;
      end
      unpin_v_d1   <= 1'b0;
      release_v_d1 <= 1'b0;
      bind_v_d1    <= 1'b0;
    end else begin
      bind_gen_d1     <= dl_pin_bind_gen;
      bind_ctx_d1     <= dl_pin_bind_ctx;
      bind_v_d1       <= dl_pin_bind_valid;
      unpin_v_d1      <= dl_pin_unpin_valid;
      unpin_ctx_d1    <= dl_pin_unpin_ctx;
      unpin_bundle_d1 <= dl_pin_unpin_bundle;
      release_v_d1    <= dl_pin_release_valid;
      release_ctx_d1  <= dl_pin_release_ctx;
      // Pins change in the cycle the store takes the request. The bind
      // answer comes a cycle later, so its outcome is taken from the store.
      // A bind wins over an unpin or release of the same pin context, and it
      // pins only slots that the store still holds in that cycle.
      if (unpin_v_d1 && pin_bound[unpin_ctx_d1]) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (key_now_known(
                  s
              ) && key_gen(
                  key_now(s)
              ) == pin_gen[unpin_ctx_d1] && key_bundle(
                  key_now(s)
              ) == unpin_bundle_d1) begin
            pin_off[unpin_ctx_d1][s] <= 1'b1;
          end
        end
      end
      if (release_v_d1) begin
        pin_bound[release_ctx_d1] <= 1'b0;
      end
      if (bind_v_d1) begin
        pin_bound[bind_ctx_d1] <= bind_ok_s1;
        pin_gen[bind_ctx_d1]   <= bind_gen_d1;
        for (int s = 0; s < SLOTS; s++) pin_off[bind_ctx_d1][s] <= !slot_mapped[s];
      end
      if (wst_alloc_done && wst_alloc_ok) begin
        pin_off[0][wst_alloc_slot] <= 1'b0;
        pin_off[1][wst_alloc_slot] <= 1'b0;
      end
    end
  end

  function automatic bit pinned(int slot);
    for (int p = 0; p < 2; p++) begin
      if (pin_bound[p] && slot_known[slot] && key_gen(
              slot_key[slot]
          ) == pin_gen[p] && !pin_off[p][slot])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A load for a generation never allocated, or for a bundle whose slot was
  // allocated again since, must answer MISMATCH.
  bit slot_ever[key_t];

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ever.delete();
    end else if (wst_alloc_done && wst_alloc_ok) begin
      slot_ever[alloc_key_d2] = 1'b1;
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic bit lookup_lost(key_t key);
    return !gen_seen.exists(key_gen(key));
  endfunction

  function automatic bit lookup_overwritten(key_t key);
    return !key_slot.exists(key) && slot_ever.exists(key);
  endfunction

  // --------------------------------------------------------------------------
  // Unopened bundles
  // --------------------------------------------------------------------------
  // A bundle that its generation never allocated is INVALID for as long as
  // the store holds the generation, superseded or not. A slot of the
  // generation that is mapped in the lookup cycle and still in the answer
  // cycle shows that the store held it. A generation held by pins alone is
  // not seen, so the check is left out there.
  logic [SLOTS-1:0] slot_mapped_q;
  logic [     18:0] newest_gen;

  // Such loads of a generation older than the newest, for the top-level test
  int               unopened_superseded;

  function automatic bit gen_held(logic [18:0] gen);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_mapped[s] && slot_mapped_q[s] && slot_known[s] && key_gen(slot_key[s]) == gen)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit lookup_unopened(key_t key);
    return gen_seen.exists(key_gen(key)) && !slot_ever.exists(key) && gen_held(key_gen(key));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_mapped_q       <= '0;
      newest_gen          <= '0;
      unopened_superseded <= 0;
    end else begin
      slot_mapped_q <= slot_mapped;
      if (wst_alloc_done) newest_gen <= key_gen(alloc_key_d2);
      unopened_superseded <= unopened_superseded +
          int'(wst_ld0_done && lookup_unopened(ld0_key_d2) && key_gen(ld0_key_d2) != newest_gen) +
          int'(wst_ld1_done && lookup_unopened(ld1_key_d2) && key_gen(ld1_key_d2) != newest_gen);
    end
  end

  // --------------------------------------------------------------------------
  // Bundles in progress
  // --------------------------------------------------------------------------
  // A slot is in progress from its allocation until che closes it invalid,
  // wgen writes its metadata or the store times it out. A close is applied
  // a cycle after it is asked for, as in the store, because a metadata write
  // can be asked for before the allocation answer and still close the bundle.
  logic [SLOTS-1:0] slot_progress;
  logic [SLOTS-1:0] slot_close_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_progress <= '0;
      slot_close_d1 <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_close_d1[s] <= (che_done_valid && !che_done_flags[BF_NO_SLOT] &&
                             che_done_flags[BF_INVALID] && int'(che_done_slot) == s) ||
            (wgen_meta_valid && int'(wgen_meta_slot) == s);
        if (wst_alloc_done && wst_alloc_ok && int'(wst_alloc_slot) == s) begin
          slot_progress[s] <= 1'b1;
        end
        if (slot_close_d1[s] || slot_timeout[s]) begin
          slot_progress[s] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Uplink holds
  // --------------------------------------------------------------------------
  // Queued data REs are counted by generation as the store counts them. A
  // generation is superseded by an allocation of another generation, and its
  // hold is live until CFG_BTO cycles after that, as CFG_BTO stood then, less
  // two cycles of slack.
  int     hold_count [logic [18:0]];
  longint hold_since [logic [18:0]];
  longint hold_limit [logic [18:0]];
  logic   hold_newest_valid;
  logic [18:0] hold_newest_gen;
  longint now_cycle;
  logic   hold_add_d1;
  logic [18:0] hold_add_gen_d1;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count.delete();
      hold_since.delete();
      hold_limit.delete();
      hold_newest_valid <= 1'b0;
      now_cycle         <= 0;
      hold_add_d1       <= 1'b0;
    end else begin
      now_cycle       <= now_cycle + 1;
      hold_add_d1     <= ing_hold_add;
      hold_add_gen_d1 <= ing_hold_gen;
      if (hold_add_d1) begin
        if (!hold_count.exists(hold_add_gen_d1)) hold_count[hold_add_gen_d1] = 0;
        hold_count[hold_add_gen_d1] = hold_count[hold_add_gen_d1] + 1;
      end
      if (mac_hold_sub && hold_count.exists(mac_hold_gen) && hold_count[mac_hold_gen] > 0) begin
        hold_count[mac_hold_gen] = hold_count[mac_hold_gen] - 1;
      end
      if (che_alloc_valid && (!hold_newest_valid || che_alloc_gen != hold_newest_gen)) begin
        foreach (hold_count[g]) begin
          if (g != che_alloc_gen && !hold_since.exists(g)) begin
            hold_since[g] = now_cycle;
            hold_limit[g] = longint'(cfg_bundle_timeout);
          end
        end
        hold_newest_valid <= 1'b1;
        hold_newest_gen   <= che_alloc_gen;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic bit hold_live(logic [18:0] gen);
    if (!hold_count.exists(gen) || hold_count[gen] == 0) return 1'b0;
    if (!hold_since.exists(gen)) return 1'b1;
    return now_cycle - hold_since[gen] + 2 < hold_limit[gen];
  endfunction

  // A slot that the store frees in this cycle
  function automatic bit freed_while_owned();
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_in_use[s] && !slot_mapped[s] && slot_known[s] &&
          (readers_of(s) != 0 || pinned(s) || hold_live(key_gen(slot_key[s]))))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Ownership
  // ==========================================================================
  // No slot is freed while a reader, pin or hold of it is live
  a_free_unowned :
  assert property (@(posedge clk) disable iff (checks_off) !freed_while_owned());

  // A slot of a bundle between estimate and weight write stays mapped, held
  // or not, so that wgen's lookup still finds it
  a_progress_held :
  assert property (@(posedge clk) disable iff (checks_off) (slot_progress & ~slot_mapped) == '0);

  a_alloc_no_reader :
  assert property (@(posedge clk) disable iff (checks_off)
      wst_alloc_done && wst_alloc_ok |-> readers_of(
      int'(wst_alloc_slot)
  ) == 0);

  a_alloc_no_pin :
  assert property (@(posedge clk) disable iff (checks_off)
      wst_alloc_done && wst_alloc_ok |-> !pinned(
      int'(wst_alloc_slot)
  ));

  a_che_write_free :
  assert property (@(posedge clk) disable iff (checks_off) che_wr_valid |-> readers_of(
      int'(che_wr_slot)
  ) == 0 && (!pinned(
      int'(che_wr_slot)
  ) || slot_che[che_wr_slot]));

  a_che_write_owned :
  assert property (@(posedge clk) disable iff (checks_off)
      che_wr_valid |-> slot_che[che_wr_slot]);

  a_ld0_reader_generation :
  assert property (@(posedge clk) disable iff (checks_off) wst_ld0_rd_gnt |-> reader_owns(
      0, int'(ld0_rd_slot)
  ));

  a_ld1_reader_generation :
  assert property (@(posedge clk) disable iff (checks_off) wst_ld1_rd_gnt |-> reader_owns(
      1, int'(ld1_rd_slot)
  ));

  // ==========================================================================
  // Load answers
  // ==========================================================================
  a_ld0_unknown :
  assert property (@(posedge clk) disable iff (checks_off) wst_ld0_done && lookup_lost(
      ld0_key_d2
  ) |-> wst_ld0_status == LD_MISMATCH);

  a_ld1_unknown :
  assert property (@(posedge clk) disable iff (checks_off) wst_ld1_done && lookup_lost(
      ld1_key_d2
  ) |-> wst_ld1_status == LD_MISMATCH);

  a_ld0_overwritten :
  assert property (@(posedge clk) disable iff (checks_off) wst_ld0_done && lookup_overwritten(
      ld0_key_d2
  ) |-> wst_ld0_status == LD_MISMATCH);

  a_ld1_overwritten :
  assert property (@(posedge clk) disable iff (checks_off) wst_ld1_done && lookup_overwritten(
      ld1_key_d2
  ) |-> wst_ld1_status == LD_MISMATCH);

  a_ld0_unopened :
  assert property (@(posedge clk) disable iff (checks_off) wst_ld0_done && lookup_unopened(
      ld0_key_d2
  ) |-> wst_ld0_status != LD_MISMATCH);

  a_ld1_unopened :
  assert property (@(posedge clk) disable iff (checks_off) wst_ld1_done && lookup_unopened(
      ld1_key_d2
  ) |-> wst_ld1_status != LD_MISMATCH);

  a_ld0_slot_holds :
  assert property (@(posedge clk) disable iff (checks_off)
      wst_ld0_done && wst_ld0_status == LD_OK |-> slot_holds(
      int'(wst_ld0_slot), ld0_key_d2
  ));

  a_ld1_slot_holds :
  assert property (@(posedge clk) disable iff (checks_off)
      wst_ld1_done && wst_ld1_status == LD_OK |-> slot_holds(
      int'(wst_ld1_slot), ld1_key_d2
  ));

  // ==========================================================================
  // Arbitration
  // ==========================================================================
  a_one_grant :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {
        che_wr_valid,
        wst_ld0_rd_gnt,
        wst_ld1_rd_gnt,
        wst_wgen_wr_gnt,
        wst_wgen_rd_gnt,
        wst_gram_rd_gnt
      }
  ));

  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (checks_off)
      (!wst_ld0_rd_gnt || ld0_rd_req) && (!wst_ld1_rd_gnt || ld1_rd_req) &&
      (!wst_wgen_wr_gnt || wgen_wr_req) && (!wst_wgen_rd_gnt || wgen_rd_req) &&
      (!wst_gram_rd_gnt || gram_rd_req));

  a_ld0_bound :
  assert property (@(posedge clk) disable iff (checks_off) ld0_rd_req && (!$past(
      ld0_rd_req
  ) || $past(
      wst_ld0_rd_gnt
  )) |-> ##[0:LD0_BOUND] wst_ld0_rd_gnt);

  a_ld1_bound :
  assert property (@(posedge clk) disable iff (checks_off) ld1_rd_req && (!$past(
      ld1_rd_req
  ) || $past(
      wst_ld1_rd_gnt
  )) |-> ##[0:LD1_BOUND] wst_ld1_rd_gnt);

  a_wgen_wr_bound :
  assert property (@(posedge clk) disable iff (checks_off) wgen_wr_req && (!$past(
      wgen_wr_req
  ) || $past(
      wst_wgen_wr_gnt
  )) |-> ##[0:LOW_BOUND] wst_wgen_wr_gnt);

  a_wgen_rd_bound :
  assert property (@(posedge clk) disable iff (checks_off) wgen_rd_req && (!$past(
      wgen_rd_req
  ) || $past(
      wst_wgen_rd_gnt
  )) |-> ##[0:LOW_BOUND] wst_wgen_rd_gnt);

  a_gram_bound :
  assert property (@(posedge clk) disable iff (checks_off) gram_rd_req && (!$past(
      gram_rd_req
  ) || $past(
      wst_gram_rd_gnt
  )) |-> ##[0:LOW_BOUND] wst_gram_rd_gnt);

  // Read data two cycles after the grant
  a_gram_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      wst_gram_rd_gnt |-> ##2 wst_gram_rd_valid);

  a_wgen_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      wst_wgen_rd_gnt |-> ##2 wst_wgen_rd_valid);

  a_ld0_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      wst_ld0_rd_gnt |-> ##2 wst_ld0_rd_valid);

  a_ld1_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      wst_ld1_rd_gnt |-> ##2 wst_ld1_rd_valid);

  a_valid_after_grant :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {wst_ld0_rd_valid, wst_ld1_rd_valid, wst_wgen_rd_valid, wst_gram_rd_valid}
  ));

  // ==========================================================================
  // Client handshakes
  // ==========================================================================
  a_gram_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      gram_rd_req && !wst_gram_rd_gnt |=> gram_rd_req && $stable(
      gram_rd_slot
  ) && $stable(
      gram_rd_quad
  ));

  a_wgen_rd_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      wgen_rd_req && !wst_wgen_rd_gnt |=> wgen_rd_req && $stable(
      wgen_rd_slot
  ) && $stable(
      wgen_rd_quad
  ));

  a_wgen_wr_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      wgen_wr_req && !wst_wgen_wr_gnt |=> wgen_wr_req && $stable(
      wgen_wr_slot
  ) && $stable(
      wgen_wr_quad
  ));

  a_ld0_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ld0_rd_req && !wst_ld0_rd_gnt |=> ld0_rd_req && $stable(
      ld0_rd_slot
  ) && $stable(
      ld0_rd_quad
  ));

  a_ld1_req_held :
  assert property (@(posedge clk) disable iff (checks_off)
      ld1_rd_req && !wst_ld1_rd_gnt |=> ld1_rd_req && $stable(
      ld1_rd_slot
  ) && $stable(
      ld1_rd_quad
  ));

  a_retire_registered :
  assert property (@(posedge clk) disable iff (checks_off)
      (!ld0_retire || reg0_slot.size() != 0) && (!ld1_retire || reg1_slot.size() != 0));

  // ==========================================================================
  // Answer timing
  // ==========================================================================
  a_alloc_answer :
  assert property (@(posedge clk) disable iff (checks_off)
      che_alloc_valid |-> ##2 wst_alloc_done);

  a_find_answer :
  assert property (@(posedge clk) disable iff (checks_off) wgen_find_valid |-> ##2 wst_find_done);

  a_ld0_answer :
  assert property (@(posedge clk) disable iff (checks_off) ld0_req |-> ##2 wst_ld0_done);

  a_ld1_answer :
  assert property (@(posedge clk) disable iff (checks_off) ld1_req |-> ##2 wst_ld1_done);

  a_bind_outcome :
  assert property (@(posedge clk) disable iff (checks_off)
      wst_pin_bind_done |-> wst_pin_bind_ok == $past(
      bind_ok_s1
  ));

  a_bind_answer :
  assert property (@(posedge clk) disable iff (checks_off)
      dl_pin_bind_valid |-> ##2 wst_pin_bind_done);

  a_err_bits :
  assert property (@(posedge clk) disable iff (checks_off)
      (wst_err & ~ERR_USED) == '0 && (wst_cnt & ~CNT_USED) == '0);

  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && in_reset_q |-> !wst_alloc_done && !wst_find_done &&
      !wst_ld0_done && !wst_ld1_done && !wst_pin_bind_done && !wst_gram_rd_gnt &&
      !wst_wgen_rd_gnt && !wst_wgen_wr_gnt && !wst_ld0_rd_gnt && !wst_ld1_rd_gnt);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_no_slot :
  cover property (@(posedge clk) disable iff (checks_off) wst_alloc_done && !wst_alloc_ok);

  c_ld_mismatch :
  cover property (@(posedge clk) disable iff (checks_off)
      wst_ld0_done && wst_ld0_status == LD_MISMATCH);

  c_all_wait :
  cover property (@(posedge clk) disable iff (checks_off)
      gram_rd_req && wgen_rd_req && wgen_wr_req && ld0_rd_req && che_wr_valid);

endmodule

bind nkr_wst nkr_wst_chk #(
    .NKR_ANTENNAS(NKR_ANTENNAS),
    .NKR_LAYERS  (NKR_LAYERS),
    .NKR_PRBS    (NKR_PRBS)
) u_wst_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .che_alloc_valid     (che_alloc_valid),
    .che_alloc_gen       (che_alloc_gen),
    .che_alloc_bundle    (che_alloc_bundle),
    .wst_alloc_done      (wst_alloc_done),
    .wst_alloc_ok        (wst_alloc_ok),
    .wst_alloc_slot      (wst_alloc_slot),
    .che_wr_valid        (che_wr_valid),
    .che_wr_slot         (che_wr_slot),
    .che_done_valid      (che_done_valid),
    .che_done_slot       (che_done_slot),
    .che_done_flags      (che_done_flags),
    .gram_rd_req         (gram_rd_req),
    .gram_rd_slot        (gram_rd_slot),
    .gram_rd_quad        (gram_rd_quad),
    .wst_gram_rd_gnt     (wst_gram_rd_gnt),
    .wst_gram_rd_valid   (wst_gram_rd_valid),
    .wgen_rd_req         (wgen_rd_req),
    .wgen_rd_slot        (wgen_rd_slot),
    .wgen_rd_quad        (wgen_rd_quad),
    .wst_wgen_rd_gnt     (wst_wgen_rd_gnt),
    .wst_wgen_rd_valid   (wst_wgen_rd_valid),
    .wgen_wr_req         (wgen_wr_req),
    .wgen_wr_slot        (wgen_wr_slot),
    .wgen_wr_quad        (wgen_wr_quad),
    .wst_wgen_wr_gnt     (wst_wgen_wr_gnt),
    .wgen_find_valid     (wgen_find_valid),
    .wst_find_done       (wst_find_done),
    .wgen_meta_valid     (wgen_meta_valid),
    .wgen_meta_slot      (wgen_meta_slot),
    .ld0_req             (ld0_req),
    .ld0_gen             (ld0_gen),
    .ld0_bundle          (ld0_bundle),
    .wst_ld0_done        (wst_ld0_done),
    .wst_ld0_status      (wst_ld0_status),
    .wst_ld0_slot        (wst_ld0_slot),
    .ld0_retire          (ld0_retire),
    .ld0_rd_req          (ld0_rd_req),
    .ld0_rd_slot         (ld0_rd_slot),
    .ld0_rd_quad         (ld0_rd_quad),
    .wst_ld0_rd_gnt      (wst_ld0_rd_gnt),
    .wst_ld0_rd_valid    (wst_ld0_rd_valid),
    .ld1_req             (ld1_req),
    .ld1_gen             (ld1_gen),
    .ld1_bundle          (ld1_bundle),
    .wst_ld1_done        (wst_ld1_done),
    .wst_ld1_status      (wst_ld1_status),
    .wst_ld1_slot        (wst_ld1_slot),
    .ld1_retire          (ld1_retire),
    .ld1_rd_req          (ld1_rd_req),
    .ld1_rd_slot         (ld1_rd_slot),
    .ld1_rd_quad         (ld1_rd_quad),
    .wst_ld1_rd_gnt      (wst_ld1_rd_gnt),
    .wst_ld1_rd_valid    (wst_ld1_rd_valid),
    .dl_pin_bind_valid   (dl_pin_bind_valid),
    .dl_pin_bind_ctx     (dl_pin_bind_ctx),
    .dl_pin_bind_gen     (dl_pin_bind_gen),
    .wst_pin_bind_done   (wst_pin_bind_done),
    .wst_pin_bind_ok     (wst_pin_bind_ok),
    .dl_pin_unpin_valid  (dl_pin_unpin_valid),
    .dl_pin_unpin_ctx    (dl_pin_unpin_ctx),
    .dl_pin_unpin_bundle (dl_pin_unpin_bundle),
    .dl_pin_release_valid(dl_pin_release_valid),
    .dl_pin_release_ctx  (dl_pin_release_ctx),
    .wst_err             (wst_err),
    .wst_cnt             (wst_cnt),
    .cfg_bundle_timeout  (cfg_bundle_timeout),
    .ing_hold_add        (ing_hold_add),
    .ing_hold_gen        (ing_hold_gen),
    .mac_hold_sub        (mac_hold_sub),
    .mac_hold_gen        (mac_hold_gen),
    .slot_in_use         (u_ctl.wst_slot_in_use),
    .slot_mapped         (u_ctl.wst_slot_mapped),
    .slot_timeout        (u_ctl.wst_timeout_hit),
    .bind_ok_s1          (u_ctl.u_pin.wst_bind_ok)
);
