// ============================================================================
// nkr_wready_mon.sv  Bound monitor of exact weight-ready times
// ============================================================================

module nkr_wready_mon #(
    parameter int NKR_ANTENNAS = 64,
    parameter int NKR_LAYERS   = 16,
    parameter int NKR_PRBS     = 273
) (
    input logic         clk,
    input logic         rst_n,
    // Uplink input
    input logic         ul_in_tvalid,
    input logic         ul_in_tready,
    input logic         ul_in_tlast,
    input logic [ 30:0] ul_in_tag,
    // ing pilot beats
    input logic         pil_valid,
    input logic         pil_last,
    input logic         pil_bundle_last,
    input logic [ 30:0] pil_tag,
    input logic [  7:0] pil_bundle,
    // Weight store ports
    input logic         alloc_valid,
    input logic [ 18:0] alloc_gen,
    input logic [  7:0] alloc_bundle,
    input logic         alloc_done,
    input logic         alloc_ok,
    input logic [  7:0] alloc_slot,
    input logic         che_wr_valid,
    input logic [  7:0] che_wr_slot,
    input logic         che_done_valid,
    input logic [  7:0] che_done_slot,
    input logic         taken_valid,
    input logic [  7:0] taken_slot,
    input logic         meta_valid,
    input logic [  7:0] meta_slot,
    input logic         meta_state_valid,
    // Gram streams out of gram
    input logic         up_valid,
    input logic         up_ready,
    input logic         up_last,
    input logic [255:0] up_data,
    input logic         root_valid,
    input logic         root_ready,
    input logic         root_last,
    input logic [255:0] root_data,
    // Inverse stream out of inv and into wgen
    input logic         inv_valid,
    input logic         inv_ready,
    input logic         inv_last,
    input logic [255:0] inv_data,
    input logic         wgen_valid,
    input logic         wgen_ready,
    input logic         wgen_last,
    input logic [255:0] wgen_data
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam int RING = 64;

  // ==========================================================================
  // Cycle count
  // ==========================================================================
  // Counted from time zero like the testbench's chip interface, so that the
  // figures below read as testbench cycles.
  /* verilator lint_off PROCASSINIT */
  longint cycle = 0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Events to the testbench
  // ==========================================================================
  // One pulse a bundle made valid, with the cycle of the metadata write and
  // of the last beat of its last pilot RE at ul_in (-1 when not seen)
  logic           ready_valid;
  logic   [  7:0] ready_bundle;
  logic   [ 18:0] ready_gen;
  longint         ready_at;
  longint         ready_from;

  bit             trace;

  // Totals of the run, kept across resets. Nothing counts before the first
  // reset, because the ports hold the random power-up state until then.
  /* verilator lint_off PROCASSINIT */
  bit             reset_seen = 1'b0;
  longint         ready_count = 0;
  longint         invalid_count = 0;
  longint         unmatched = 0;
  longint         worst = -1;
  longint         stamp_lo = 0;
  longint         stamp_hi = 0;
  longint         stamp_count = 0;
  longint         taken_late = 0;
  /* verilator lint_on PROCASSINIT */

  string          path;

  initial begin
    trace       = $test$plusargs("wready_trace");
    path        = $sformatf("%m");
    ready_valid = 1'b0;
  end

  task automatic note(string event_name, bit [26:0] key, longint at);
    if (trace) begin
      $display("WREADY %s %s gen %05x bundle %0d cycle %0d", path, event_name, key[26:8],
               key[7:0], at);
    end
  endtask

  // ==========================================================================
  // Last beats of the input REs
  // ==========================================================================
  bit     [ 30:0] ring_tag    [RING];
  longint         ring_cycle  [RING];
  /* verilator lint_off PROCASSINIT */
  int             ring_next = 0;
  /* verilator lint_on PROCASSINIT */

  // ==========================================================================
  // Bundle state
  // ==========================================================================
  // Keyed by {generation, bundle}, with each slot mapped to its key at
  // allocation
  longint         pilot_end   [bit [26:0]];
  bit     [ 26:0] slot_key    [256];
  longint         slot_taken  [256];
  bit             slot_wr     [256];
  bit     [ 26:0] alloc_key_q [2];
  bit             alloc_pend_q[2];

  // Frame state of the four streams
  bit             up_body;
  bit             root_body;
  bit             inv_body;
  bit             wgen_body;
  bit     [ 26:0] up_key;
  bit     [ 26:0] root_key;
  bit     [ 26:0] inv_key;
  bit     [ 26:0] wgen_key;

  function automatic bit [26:0] tag_key(logic [255:0] data);
    return {data[NKR_BT_GEN_LSB+:19], data[NKR_BT_BUNDLE_LSB+:8]};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      ready_valid <= 1'b0;
      alloc_pend_q[0] <= 1'b0;
      alloc_pend_q[1] <= 1'b0;
      up_body <= 1'b0;
      root_body <= 1'b0;
      inv_body <= 1'b0;
      wgen_body <= 1'b0;
    end else if (reset_seen) begin
      ready_valid <= 1'b0;

      // Input side
      if (ul_in_tvalid && ul_in_tready && ul_in_tlast) begin
        ring_tag[ring_next]   <= ul_in_tag;
        ring_cycle[ring_next] <= cycle;
        ring_next             <= (ring_next + 1) % RING;
      end

      if (pil_valid && pil_last && pil_bundle_last) begin
        automatic bit [26:0] key = {pil_tag[18:0], pil_bundle};
        automatic longint found = -1;
        for (int i = 1; i <= RING; i++) begin
          automatic int at = (ring_next - i + RING) % RING;
          if (found < 0 && ring_tag[at] == pil_tag) found = ring_cycle[at];
        end
        if (found < 0) unmatched <= unmatched + 1;
        /* verilator lint_off BLKSEQ */
        pilot_end[key] = found;
        /* verilator lint_on BLKSEQ */
        note("pilot_end", key, found);
      end

      // Weight store
      alloc_key_q[0]  <= {alloc_gen, alloc_bundle};
      alloc_pend_q[0] <= alloc_valid;
      alloc_key_q[1]  <= alloc_key_q[0];
      alloc_pend_q[1] <= alloc_pend_q[0];
      if (alloc_done && alloc_ok && alloc_pend_q[1]) begin
        slot_key[alloc_slot]   <= alloc_key_q[1];
        slot_taken[alloc_slot] <= -1;
        slot_wr[alloc_slot]    <= 1'b0;
      end

      if (che_wr_valid && !slot_wr[che_wr_slot]) begin
        slot_wr[che_wr_slot] <= 1'b1;
        note("che_first_row", slot_key[che_wr_slot], cycle);
      end

      // The store stamps the bundle with che_done less NKR_PIL_DONE_LAT
      if (che_done_valid) begin
        automatic bit [26:0] key = slot_key[che_done_slot];
        note("che_done", key, cycle);
        if (pilot_end.exists(key) && pilot_end[key] >= 0) begin
          automatic longint offset = cycle - longint'(NKR_PIL_DONE_LAT) - pilot_end[key];
          if (stamp_count == 0 || offset < stamp_lo) stamp_lo <= offset;
          if (stamp_count == 0 || offset > stamp_hi) stamp_hi <= offset;
          stamp_count <= stamp_count + 1;
        end
      end

      if (taken_valid) begin
        slot_taken[taken_slot] <= cycle;
        note("gram_taken", slot_key[taken_slot], cycle);
      end

      // The metadata write sets valid, and never before gram_taken
      if (meta_valid) begin
        automatic bit [26:0] key = slot_key[meta_slot];
        automatic longint from = pilot_end.exists(key) ? pilot_end[key] : -1;
        if (meta_state_valid) begin
          automatic longint at = cycle;
          if (slot_taken[meta_slot] < 0 || slot_taken[meta_slot] > cycle) taken_late <= taken_late + 1;
          ready_valid  <= 1'b1;
          ready_bundle <= key[7:0];
          ready_gen    <= key[26:8];
          ready_at     <= at;
          ready_from   <= from;
          ready_count  <= ready_count + 1;
          if (from >= 0 && at - from > worst) worst <= at - from;
          note("valid", key, at);
        end else begin
          invalid_count <= invalid_count + 1;
          note("invalid", key, cycle);
        end
        pilot_end.delete(key);
      end

      // Stream frames, the tag beat first
      if (up_valid && up_ready) begin
        automatic bit [26:0] key = up_body ? up_key : tag_key(up_data);
        if (!up_body) note("up_first", key, cycle);
        if (up_last) note("up_last", key, cycle);
        up_key <= key;
        up_body <= !up_last;
      end
      if (root_valid && root_ready) begin
        automatic bit [26:0] key = root_body ? root_key : tag_key(root_data);
        if (!root_body) note("root_first", key, cycle);
        if (root_last) note("root_last", key, cycle);
        root_key <= key;
        root_body <= !root_last;
      end
      if (inv_valid && inv_ready) begin
        automatic bit [26:0] key = inv_body ? inv_key : tag_key(inv_data);
        if (!inv_body) note("inv_first", key, cycle);
        if (inv_last) note("inv_last", key, cycle);
        inv_key <= key;
        inv_body <= !inv_last;
      end
      if (wgen_valid && wgen_ready) begin
        automatic bit [26:0] key = wgen_body ? wgen_key : tag_key(wgen_data);
        if (!wgen_body) note("wgen_first", key, cycle);
        if (wgen_last) note("wgen_last", key, cycle);
        wgen_key <= key;
        wgen_body <= !wgen_last;
      end
    end
  end

  // ==========================================================================
  // Summary
  // ==========================================================================
  final begin
    if (ready_count > 0 || invalid_count > 0) begin
      $display(
          "WREADY %s: %0d bundles valid, worst %0d cycles, %0d invalid, %0d pilot ends unmatched, che_done stamp offset %0d to %0d over %0d bundles, %0d valid before gram_taken",
          path, ready_count, worst, invalid_count, unmatched, stamp_lo, stamp_hi,
          stamp_count, taken_late);
    end
  end

endmodule

bind nkr_top nkr_wready_mon #(
    .NKR_ANTENNAS(NKR_ANTENNAS),
    .NKR_LAYERS  (NKR_LAYERS),
    .NKR_PRBS    (NKR_PRBS)
) u_wready_mon (
    .clk             (clk),
    .rst_n           (u_wst.rst_n),
    .ul_in_tvalid    (ul_in_tvalid),
    .ul_in_tready    (ul_in_tready),
    .ul_in_tlast     (ul_in_tlast),
    .ul_in_tag       (ul_in_tuser[30:0]),
    .pil_valid       (u_ing.ing_pil_valid),
    .pil_last        (u_ing.ing_pil_last),
    .pil_bundle_last (u_ing.ing_pil_bundle_last),
    .pil_tag         (u_ing.ing_pil_tag),
    .pil_bundle      (8'(u_ing.ing_pil_bundle)),
    .alloc_valid     (u_wst.che_alloc_valid),
    .alloc_gen       (u_wst.che_alloc_gen),
    .alloc_bundle    (8'(u_wst.che_alloc_bundle)),
    .alloc_done      (u_wst.wst_alloc_done),
    .alloc_ok        (u_wst.wst_alloc_ok),
    .alloc_slot      (8'(u_wst.wst_alloc_slot)),
    .che_wr_valid    (u_wst.che_wr_valid),
    .che_wr_slot     (8'(u_wst.che_wr_slot)),
    .che_done_valid  (u_wst.che_done_valid),
    .che_done_slot   (8'(u_wst.che_done_slot)),
    .taken_valid     (u_wst.gram_taken_valid),
    .taken_slot      (8'(u_wst.gram_taken_slot)),
    .meta_valid      (u_wst.wgen_meta_valid),
    .meta_slot       (8'(u_wst.wgen_meta_slot)),
    .meta_state_valid(u_wst.wgen_meta_state_valid),
    .up_valid        (u_gram.gram_up_valid),
    .up_ready        (u_gram.lnk_up_gram_ready),
    .up_last         (u_gram.gram_up_last),
    .up_data         (u_gram.gram_up_data),
    .root_valid      (u_gram.gram_inv_valid),
    .root_ready      (u_gram.inv_gram_ready),
    .root_last       (u_gram.gram_inv_last),
    .root_data       (u_gram.gram_inv_data),
    .inv_valid       (u_inv.inv_wgen_valid),
    .inv_ready       (u_inv.wgen_inv_ready),
    .inv_last        (u_inv.inv_wgen_last),
    .inv_data        (u_inv.inv_wgen_data),
    .wgen_valid      (u_wgen.inv_wgen_valid),
    .wgen_ready      (u_wgen.wgen_inv_ready),
    .wgen_last       (u_wgen.inv_wgen_last),
    .wgen_data       (u_wgen.inv_wgen_data)
);
