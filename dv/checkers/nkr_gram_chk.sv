// ============================================================================
// nkr_gram_chk.sv  Bound checker for the Gram unit
// ============================================================================

module nkr_gram_chk #(
    parameter int NKR_ANTENNAS = 64,
    parameter int NKR_LAYERS   = 16,
    parameter int NKR_PRBS     = 273
) (
    input logic         clk,
    input logic         rst_n,
    input logic         cfg_root,
    input logic         che_done_valid,
    input logic         queue_wr_ready,
    input logic         gram_rd_req,
    input logic [  7:0] gram_rd_slot,
    input logic [  7:0] gram_rd_quad,
    input logic         wst_gram_rd_gnt,
    input logic         wst_gram_rd_valid,
    input logic         gram_taken_valid,
    input logic         shadow_load,
    input logic         drain_valid,
    input logic         lnk_c0_gram_valid,
    input logic         lnk_c0_gram_last,
    input logic [255:0] lnk_c0_gram_data,
    input logic         gram_c0_ready,
    input logic         lnk_c1_gram_valid,
    input logic         lnk_c1_gram_last,
    input logic [255:0] lnk_c1_gram_data,
    input logic         gram_c1_ready,
    input logic         gram_inv_valid,
    input logic [255:0] gram_inv_data,
    input logic         gram_inv_last,
    input logic         inv_gram_ready,
    input logic         gram_up_valid,
    input logic [255:0] gram_up_data,
    input logic         gram_up_last,
    input logic         lnk_up_gram_ready,
    input logic [  1:0] cfg_child_en,
    input logic [ 15:0] cfg_child_timeout,
    input logic         queue_push,
    input logic         queue_pop,
    input logic         queue_valid,
    input logic         local_gnt,
    input logic [  1:0] local_entry,
    input logic [  3:0] merge_open,
    input logic [ 15:0] merge_timer0,
    input logic [ 15:0] merge_timer1,
    input logic [ 15:0] merge_timer2,
    input logic [ 15:0] merge_timer3,
    input logic         merge_first,
    input logic         l_tick,
    input logic         l_idle,
    input logic         c0_wait,
    input logic         c1_wait,
    input logic         c0_tag_valid,
    input logic         c1_tag_valid,
    input logic         c0_tag_accept,
    input logic         c1_tag_accept,
    input logic         c0_tag_drop,
    input logic         c1_tag_drop,
    input logic [  1:0] c0_tag_entry,
    input logic [  1:0] c1_tag_entry,
    input logic         c0_before_drop,
    input logic         c1_before_drop,
    input logic [ 31:0] gram_err,
    input logic [ 15:0] gram_cnt
);

  localparam int ENTRIES = NKR_LAYERS * (NKR_LAYERS + 1) / 2;
  localparam int GB_BEATS = (2 * ENTRIES + 4) / 5;
  localparam logic [31:0] ERR_USED = (32'd1 << 6) | (32'd1 << 7) | (32'd1 << 17) | (32'd1 << 21);
  localparam logic [15:0] CNT_USED = 16'd1 << 7;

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
  // Output frames
  // --------------------------------------------------------------------------
  // One stream carries a frame at a time: a tag beat, then GB_BEATS body
  // beats with last on the final one. Tags leave in bundle order.
  logic         out_valid;
  logic         out_ready;
  logic [255:0] out_data;
  logic         out_last;
  int           out_beat;
  logic         prev_valid;
  logic [ 26:0] prev_key;

  assign out_valid = cfg_root ? gram_inv_valid : gram_up_valid;
  assign out_ready = cfg_root ? inv_gram_ready : lnk_up_gram_ready;
  assign out_data  = cfg_root ? gram_inv_data : gram_up_data;
  assign out_last  = cfg_root ? gram_inv_last : gram_up_last;

  function automatic bit key_older(logic [26:0] a, logic [26:0] b);
    logic [9:0] sfn_diff = a[26:17] - b[26:17];
    if (sfn_diff != 10'd0) return sfn_diff[9];
    return a[16:0] < b[16:0];
  endfunction

  wire [26:0] out_key = {out_data[18:0], out_data[26:19]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat   <= 0;
      prev_valid <= 1'b0;
    end else if (out_valid && out_ready) begin
      if (out_beat == 0) begin
        prev_valid <= 1'b1;
        prev_key   <= out_key;
      end
      out_beat <= out_last ? 0 : out_beat + 1;
    end
  end

  // A child frame streamed upward is cut short when the child's own frame
  // ends early or stalls past the child timeout, so last may come early.
  a_out_last_place :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid |-> out_beat <= GB_BEATS && (out_beat != GB_BEATS || out_last)
                    && (!out_last || out_beat >= 1));

  cover property (@(posedge clk) disable iff (checks_off)
      out_valid && out_ready && out_last && out_beat < GB_BEATS);

  a_out_order :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && out_beat == 0 && prev_valid |-> key_older(
      prev_key, out_key
  ));

  a_out_held :
  assert property (@(posedge clk) disable iff (checks_off)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_last
  ));

  a_out_one_port :
  assert property (@(posedge clk) disable iff (checks_off) !(gram_inv_valid && gram_up_valid));

  // --------------------------------------------------------------------------
  // Store reads
  // --------------------------------------------------------------------------
  int reads_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out <= 0;
    end else begin
      reads_out <= reads_out + int'(gram_rd_req && wst_gram_rd_gnt) - int'(wst_gram_rd_valid);
    end
  end

  a_read_held :
  assert property (@(posedge clk) disable iff (checks_off)
      gram_rd_req && !wst_gram_rd_gnt |=> gram_rd_req && $stable(
      gram_rd_slot
  ) && $stable(
      gram_rd_quad
  ));

  a_one_read_in_flight :
  assert property (@(posedge clk) disable iff (checks_off) reads_out <= 1 &&
      (!gram_rd_req || reads_out == 0));

  // --------------------------------------------------------------------------
  // Queue and shadow
  // --------------------------------------------------------------------------
  a_queue_room :
  assert property (@(posedge clk) disable iff (checks_off) che_done_valid |-> queue_wr_ready);

  // The reader starts a bundle only if the shadow has drained by the time
  // its last row arrives
  a_shadow_free :
  assert property (@(posedge clk) disable iff (checks_off) shadow_load |-> !drain_valid);

  // --------------------------------------------------------------------------
  // Child streams
  // --------------------------------------------------------------------------
  a_c0_held :
  assert property (@(posedge clk) disable iff (checks_off)
      lnk_c0_gram_valid && !gram_c0_ready |=> lnk_c0_gram_valid && $stable(
      lnk_c0_gram_data
  ) && $stable(
      lnk_c0_gram_last
  ));

  a_c1_held :
  assert property (@(posedge clk) disable iff (checks_off)
      lnk_c1_gram_valid && !gram_c1_ready |=> lnk_c1_gram_valid && $stable(
      lnk_c1_gram_data
  ) && $stable(
      lnk_c1_gram_last
  ));

  // Until che has finished a bundle since the reset, every child tag is
  // dropped as it arrives
  a_child_dropped_first :
  assert property (@(posedge clk) disable iff (checks_off)
      !merge_first |-> !c0_tag_accept && !c1_tag_accept &&
      (!c0_tag_valid || !cfg_child_en[0] || c0_tag_drop) &&
      (!c1_tag_valid || !cfg_child_en[1] || c1_tag_drop));

  a_err_bits :
  assert property (@(posedge clk) disable iff (checks_off)
      (gram_err & ~ERR_USED) == '0 && (gram_cnt & ~CNT_USED) == '0);

  a_reset_quiet :
  assert property (@(posedge clk) reset_seen && in_reset_q |-> !gram_rd_req && !gram_c0_ready &&
      !gram_c1_ready && !gram_inv_valid && !gram_up_valid && !gram_taken_valid);

  // --------------------------------------------------------------------------
  // Child timeout
  // --------------------------------------------------------------------------
  // A source's budget is what is left of CFG_CTO since its time started. A
  // child's time runs while its tag waits for an entry held for another
  // source. A local bundle's time starts at its arrival or when the reader
  // would have been free had no entry been held, whichever is later, and
  // runs on the queue clock, which stops while the head waits for entries
  // held for the output. No open entry's timer may exceed the least budget
  // of its sources, so none waits for a child longer than CFG_CTO after a
  // source's time started. The counts here are unbounded, so a wrap or a
  // lost cycle in the design shows as a longer timer. A head just out of
  // the queue RAM counts as new, and the local sum lowers a joined entry's
  // timer a cycle after the join.
  longint        clock;
  int            floor_left;
  bit            head_seen;
  longint        stamp_q      [$];
  int            stamp_cto_q  [$];
  int            child_charged[2];
  int            child_cto    [2];
  int            budget       [4];
  bit            lj_valid;
  int            lj_entry;
  int            lj_budget;
  logic   [15:0] timer        [4];
  logic   [ 3:0] over_budget;
  logic          opened_short;

  assign timer = '{merge_timer0, merge_timer1, merge_timer2, merge_timer3};

  for (genvar n = 0; n < 4; n++) begin : g_timer
    assign over_budget[n] = merge_open[n] && int'(timer[n]) > budget[n];
  end

  // The model keeps its own state with blocking assignments, read only by
  // itself. The budgets that the assertion reads are registered.
  /* verilator lint_off BLKSEQ */
  function automatic int left(int cto, longint spent);
    return spent >= longint'(cto) ? 0 : cto - int'(spent);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock = 0;
      floor_left = 0;
      head_seen = 1'b0;
      stamp_q.delete();
      stamp_cto_q.delete();
      child_charged = '{0, 0};
      child_cto     = '{0, 0};
      budget <= '{0, 0, 0, 0};
      lj_valid = 1'b0;
      opened_short <= 1'b0;
    end else begin
      automatic int   next_budget      [4];
      automatic int   local_budget = 0;
      automatic int   c_budget         [2];
      automatic logic c_take           [2] = '{c0_tag_accept, c1_tag_accept};
      automatic logic c_valid          [2] = '{c0_tag_valid, c1_tag_valid};
      automatic logic c_drop           [2] = '{c0_tag_drop, c1_tag_drop};
      automatic logic c_wait           [2] = '{c0_wait, c1_wait};
      automatic int   c_entry          [2] = '{int'(c0_tag_entry), int'(c1_tag_entry)};
      automatic logic short = 1'b0;
      if (!head_seen) local_budget = int'(cfg_child_timeout);
      else if (stamp_q.size() != 0) local_budget = left(stamp_cto_q[0], clock - stamp_q[0]);
      if (floor_left > local_budget) local_budget = floor_left;
      for (int c = 0; c < 2; c++) c_budget[c] = left(child_cto[c], longint'(child_charged[c]));

      // Timers run down, a join lowers, an opening loads
      for (int n = 0; n < 4; n++) next_budget[n] = budget[n] > 0 ? budget[n] - 1 : 0;
      if (lj_valid && lj_budget < next_budget[lj_entry]) next_budget[lj_entry] = lj_budget;
      lj_valid = 1'b0;
      if (local_gnt) begin
        if (merge_open[local_entry]) begin
          lj_valid  = 1'b1;
          lj_entry  = int'(local_entry);
          lj_budget = local_budget;
        end else begin
          next_budget[local_entry] = local_budget;
          short = local_budget < int'(cfg_child_timeout);
        end
      end
      for (int c = 0; c < 2; c++) begin
        if (c_take[c] && !merge_open[c_entry[c]]) begin
          next_budget[c_entry[c]] = c_budget[c];
          short = c_budget[c] < int'(cfg_child_timeout);
        end else if (c_take[c] && c_budget[c] < next_budget[c_entry[c]]) begin
          next_budget[c_entry[c]] = c_budget[c];
        end
      end
      budget       <= next_budget;
      opened_short <= short;

      // Clocks
      if (local_gnt) floor_left = local_budget;
      else if (l_idle && floor_left > 0) floor_left--;
      head_seen = queue_valid && !queue_pop;
      clock += longint'(l_tick);
      if (queue_push) begin
        stamp_q.push_back(clock - longint'(l_tick));
        stamp_cto_q.push_back(int'(cfg_child_timeout));
      end
      if (queue_pop && stamp_q.size() != 0) begin
        void'(stamp_q.pop_front());
        void'(stamp_cto_q.pop_front());
      end
      for (int c = 0; c < 2; c++) begin
        if (!c_valid[c] || c_take[c] || c_drop[c]) begin
          child_charged[c] = 0;
          child_cto[c]     = int'(cfg_child_timeout);
        end else begin
          child_charged[c] += int'(c_wait[c]);
        end
      end
    end
  end

  /* verilator lint_on BLKSEQ */

  a_child_wait_bound :
  assert property (@(posedge clk) disable iff (checks_off) over_budget == '0);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_merge_full :
  cover property (@(posedge clk) disable iff (checks_off) merge_open == 4'hF);

  c_child_timeout :
  cover property (@(posedge clk) disable iff (checks_off) gram_err[6]);

  c_stale :
  cover property (@(posedge clk) disable iff (checks_off) gram_cnt[7]);

  c_open_short :
  cover property (@(posedge clk) disable iff (checks_off) opened_short);

  c_stale_before_first :
  cover property (@(posedge clk) disable iff (checks_off) c0_before_drop || c1_before_drop);

endmodule

bind nkr_gram nkr_gram_chk #(
    .NKR_ANTENNAS(NKR_ANTENNAS),
    .NKR_LAYERS  (NKR_LAYERS),
    .NKR_PRBS    (NKR_PRBS)
) u_gram_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_root         (cfg_root),
    .che_done_valid   (che_done_valid),
    .queue_wr_ready   (gram_q_wr_ready),
    .gram_rd_req      (gram_rd_req),
    .gram_rd_slot     (8'(gram_rd_slot)),
    .gram_rd_quad     (8'(gram_rd_quad)),
    .wst_gram_rd_gnt  (wst_gram_rd_gnt),
    .wst_gram_rd_valid(wst_gram_rd_valid),
    .gram_taken_valid (gram_taken_valid),
    .shadow_load      (gram_shadow_load),
    .drain_valid      (gram_drain_valid),
    .lnk_c0_gram_valid(lnk_c0_gram_valid),
    .lnk_c0_gram_last (lnk_c0_gram_last),
    .lnk_c0_gram_data (lnk_c0_gram_data),
    .gram_c0_ready    (gram_c0_ready),
    .lnk_c1_gram_valid(lnk_c1_gram_valid),
    .lnk_c1_gram_last (lnk_c1_gram_last),
    .lnk_c1_gram_data (lnk_c1_gram_data),
    .gram_c1_ready    (gram_c1_ready),
    .gram_inv_valid   (gram_inv_valid),
    .gram_inv_data    (gram_inv_data),
    .gram_inv_last    (gram_inv_last),
    .inv_gram_ready   (inv_gram_ready),
    .gram_up_valid    (gram_up_valid),
    .gram_up_data     (gram_up_data),
    .gram_up_last     (gram_up_last),
    .lnk_up_gram_ready(lnk_up_gram_ready),
    .cfg_child_en     (cfg_child_en),
    .cfg_child_timeout(cfg_child_timeout),
    .queue_push       (gram_q_push),
    .queue_pop        (gram_q_pop),
    .queue_valid      (gram_q_valid),
    .local_gnt        (gram_local_gnt),
    .local_entry      (gram_local_entry),
    .merge_open       (u_merge.gram_open_q),
    .merge_timer0     (u_merge.gram_timer_q[0]),
    .merge_timer1     (u_merge.gram_timer_q[1]),
    .merge_timer2     (u_merge.gram_timer_q[2]),
    .merge_timer3     (u_merge.gram_timer_q[3]),
    .merge_first      (u_merge.gram_first_valid_q),
    .l_tick           (u_merge.gram_tick_q),
    .l_idle           (u_merge.gram_idle_q),
    .c0_wait          (u_merge.gram_c0_wait_q),
    .c1_wait          (u_merge.gram_c1_wait_q),
    .c0_tag_valid     (gram_c0_tag_valid),
    .c1_tag_valid     (gram_c1_tag_valid),
    .c0_tag_accept    (gram_c0_tag_accept),
    .c1_tag_accept    (gram_c1_tag_accept),
    .c0_tag_drop      (gram_c0_tag_drop),
    .c1_tag_drop      (gram_c1_tag_drop),
    .c0_tag_entry     (gram_c0_tag_entry),
    .c1_tag_entry     (gram_c1_tag_entry),
    .c0_before_drop   (u_merge.gram_c0_late && u_merge.gram_c0_before),
    .c1_before_drop   (u_merge.gram_c1_late && u_merge.gram_c1_before),
    .gram_err         (gram_err),
    .gram_cnt         (gram_cnt)
);
