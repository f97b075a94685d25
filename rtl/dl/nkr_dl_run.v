// ============================================================================
// nkr_dl_run.v  Bundle runs, weight loads, pins and layer normalization
// ============================================================================

module nkr_dl_run #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273,
    parameter OUT_DEPTH    = 16
) (
    input                                 clk,
    input                                 rst_n,
    input                                 dl_rec_valid,
    output                                dl_rec_ready,
    input      [          NKR_BEAT_W-1:0] dl_rec_data,
    input      [           NKR_TAG_W-1:0] dl_rec_tag,
    input      [       NKR_DL_FLAG_W-1:0] dl_rec_flags,
    input                                 dl_rec_first,
    input                                 dl_rec_last,
    input                                 dl_rec_bound,
    input                                 dl_rec_ctx,
    input      [           NKR_GEN_W-1:0] dl_rec_gen,
    input      [        NKR_BUNDLE_W-1:0] dl_rec_bundle,
    input      [             NKR_K_W-1:0] dl_rec_layers,
    output                                dl_mac_ld_valid,
    input                                 mac_dl_ld_ready,
    output     [           NKR_GEN_W-1:0] dl_mac_ld_gen,
    output     [        NKR_BUNDLE_W-1:0] dl_mac_ld_bundle,
    input                                 mac_dl_ld_set,
    input                                 mac_dl_ld_done,
    input      [            NKR_LD_W-1:0] mac_dl_ld_status,
    input      [          NKR_META_W-1:0] wgen_dl_meta,
    input                                 mac_dl_lost,
    input                                 mac_dl_lost_set,
    output reg                            dl_mac_free,
    output reg                            dl_mac_free_set,
    output reg                            dl_pin_unpin_valid,
    output reg                            dl_pin_unpin_ctx,
    output reg [        NKR_BUNDLE_W-1:0] dl_pin_unpin_bundle,
    output reg                            dl_pin_release_valid,
    output reg                            dl_pin_release_ctx,
    output                                dl_mac_valid,
    input                                 mac_dl_ready,
    output     [      NKR_BEAT_IDX_W-1:0] dl_mac_beat,
    output                                dl_mac_set,
    output                                dl_mac_zero,
    output     [NKR_LANES*NKR_WORD_W-1:0] dl_mac_sym,
    output     [   NKR_DL_OUT_USER_W-1:0] dl_mac_user,
    input                                 dl_out_pop
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================
  // The queue is deep enough that the first RE of the next bundle run is in
  // it a full weight load before the current run has issued its last beat.
  localparam QUEUE_RES = 16;
  localparam QUEUE_ADDR_W = 4;

  // Runs and symbols in flight
  localparam RUNS = 4;
  localparam RUN_W = 2;
  localparam SYMS = 4;
  localparam SYM_W = 2;
  localparam COUNT_W = 5;

  localparam REC_W = NKR_BEAT_W + NKR_TAG_W + NKR_DL_FLAG_W + 1 + RUN_W + SYM_W + NKR_K_W;
  localparam CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDIT_ALL = OUT_DEPTH;
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;

  localparam DL_FL_INVALID = 1;
  localparam DL_FL_GEN_MISM = 2;
  localparam DL_FL_SAT = 3;
  localparam [NKR_DL_FLAG_W-1:0] FLAGS_NONE = {NKR_DL_FLAG_W{1'b0}};

  // Run states, ZERO for a bundle that the store refused
  localparam [1:0] RUN_LOAD = 2'd0;
  localparam [1:0] RUN_WAIT = 2'd1;
  localparam [1:0] RUN_READY = 2'd2;
  localparam [1:0] RUN_ZERO = 2'd3;

  localparam [RUN_W-1:0] RUN_ONE = 1;
  localparam [SYM_W-1:0] SYM_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;

  // A bundle still in weight generation answers WAIT and is asked again
  // after this many cycles, without holding a set meanwhile
  localparam RETRY_W = 4;
  localparam [RETRY_W-1:0] RETRY_CYCLES = 4'd15;
  localparam [RETRY_W-1:0] RETRY_ONE = 1;

  // Normalization widths
  localparam X_W = NKR_SAMPLE_W;
  localparam M_W = NKR_SCALE_MANT_W;
  localparam E_W = NKR_SCALE_EXP_W;
  localparam P_W = X_W + M_W + 1;
  localparam Y_W = P_W + 1;
  localparam V_W = NKR_EST_W;
  localparam BETA_W = NKR_LAYERS * NKR_SCALE_W;
  localparam [E_W-1:0] EXP_BASE = 6'd16;
  localparam [E_W-1:0] SHIFT_MAX = 6'd35;
  localparam [V_W-1:0] V_POS = NKR_EST_MAX;
  localparam [V_W-1:0] V_NEG = {1'b1, {(V_W - 2) {1'b0}}, 1'b1};

  localparam [NKR_BEAT_IDX_W-1:0] BEAT_ZERO = 0;
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_ONE = 1;
  localparam integer BEATS_LESS_ONE = NKR_BEATS - 1;
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_LAST = BEATS_LESS_ONE[NKR_BEAT_IDX_W-1:0];

  // ==========================================================================
  // Run and symbol tables
  // ==========================================================================
  reg                      dl_run_busy_q                          [0:RUNS-1];
  reg                      dl_run_closed_q                        [0:RUNS-1];
  reg  [              1:0] dl_run_state_q                         [0:RUNS-1];
  reg  [      COUNT_W-1:0] dl_run_count_q                         [0:RUNS-1];
  reg                      dl_run_set_q                           [0:RUNS-1];
  reg  [    NKR_GEN_W-1:0] dl_run_gen_q                           [0:RUNS-1];
  reg  [ NKR_BUNDLE_W-1:0] dl_run_bundle_q                        [0:RUNS-1];
  reg                      dl_run_ctx_q                           [0:RUNS-1];
  reg  [        SYM_W-1:0] dl_run_sym_q                           [0:RUNS-1];
  reg  [NKR_DL_FLAG_W-1:0] dl_run_flags_q                         [0:RUNS-1];

  reg                      dl_sym_busy_q                          [0:SYMS-1];
  reg                      dl_sym_closed_q                        [0:SYMS-1];
  reg  [      COUNT_W-1:0] dl_sym_count_q                         [0:SYMS-1];
  reg                      dl_sym_ctx_q                           [0:SYMS-1];
  reg                      dl_sym_bound_q                         [0:SYMS-1];

  // Open run and symbol at intake
  reg                      dl_wr_run_open_q;
  reg  [        RUN_W-1:0] dl_wr_run_q;
  reg  [    NKR_GEN_W-1:0] dl_wr_gen_q;
  reg  [ NKR_BUNDLE_W-1:0] dl_wr_bundle_q;
  reg                      dl_wr_sym_open_q;
  reg  [        SYM_W-1:0] dl_wr_sym_q;

  // Oldest run and symbol
  reg  [        RUN_W-1:0] dl_rd_run_q;
  reg  [        SYM_W-1:0] dl_rd_sym_q;

  // Load in flight
  reg                      dl_ld_busy_q;
  reg  [        RUN_W-1:0] dl_ld_run_q;
  reg                      dl_ld_set_q;
  reg  [      RETRY_W-1:0] dl_retry_q;

  // Normalization of each set
  reg  [       BETA_W-1:0] dl_beta_q                              [     0:1];

  // ==========================================================================
  // Intake into the queue
  // ==========================================================================
  wire                     dl_q_wr_ready;
  wire [        RUN_W-1:0] dl_wr_run_next = dl_wr_run_q + RUN_ONE;
  wire [        SYM_W-1:0] dl_wr_sym_next = dl_wr_sym_q + SYM_ONE;

  // A record may open a run and a symbol, so both next entries must be free.
  // The check does not look at the record, which keeps dl_in_tready short.
  assign dl_rec_ready = dl_q_wr_ready && !dl_run_busy_q[dl_wr_run_next]
      && !dl_sym_busy_q[dl_wr_sym_next];

  wire dl_wr_fire = dl_rec_valid && dl_rec_ready;
  wire dl_wr_need = dl_rec_bound && dl_rec_flags == FLAGS_NONE;
  wire dl_wr_new_sym = dl_rec_first || !dl_wr_sym_open_q;
  wire dl_wr_same_key = dl_rec_gen == dl_wr_gen_q && dl_rec_bundle == dl_wr_bundle_q;
  wire dl_wr_new_run = dl_wr_need && (!dl_wr_run_open_q || dl_wr_new_sym || !dl_wr_same_key);
  wire [RUN_W-1:0] dl_wr_run = dl_wr_new_run ? dl_wr_run_next : dl_wr_run_q;
  wire [SYM_W-1:0] dl_wr_sym = dl_wr_new_sym ? dl_wr_sym_next : dl_wr_sym_q;

  // Close of the open run
  wire dl_wr_close_run = dl_wr_run_open_q && (dl_wr_new_run || dl_wr_new_sym || dl_rec_last);

  // ==========================================================================
  // RE queue
  // ==========================================================================
  wire dl_q_valid;
  wire dl_q_pop;
  wire [REC_W-1:0] dl_q_head;

  // The level is not needed, because the ready flag gates the writer
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_ADDR_W:0] dl_q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  nkr_fifo_ram #(
      .WIDTH (REC_W),
      .DEPTH (QUEUE_RES),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(dl_wr_fire),
      .wr_ready(dl_q_wr_ready),
      .wr_data({
        dl_rec_data, dl_rec_tag, dl_rec_flags, dl_wr_need, dl_wr_run, dl_wr_sym, dl_rec_layers
      }),
      .rd_valid(dl_q_valid),
      .rd_ready(dl_q_pop),
      .rd_data(dl_q_head),
      .count(dl_q_count)
  );

  localparam H_LAYERS_LSB = 0;
  localparam H_SYM_LSB = H_LAYERS_LSB + NKR_K_W;
  localparam H_RUN_LSB = H_SYM_LSB + SYM_W;
  localparam H_NEED = H_RUN_LSB + RUN_W;
  localparam H_FLAGS_LSB = H_NEED + 1;
  localparam H_TAG_LSB = H_FLAGS_LSB + NKR_DL_FLAG_W;
  localparam H_DATA_LSB = H_TAG_LSB + NKR_TAG_W;

  wire [NKR_K_W-1:0] dl_h_layers = dl_q_head[H_LAYERS_LSB+:NKR_K_W];
  wire [SYM_W-1:0] dl_h_sym = dl_q_head[H_SYM_LSB+:SYM_W];
  wire [RUN_W-1:0] dl_h_run = dl_q_head[H_RUN_LSB+:RUN_W];
  wire dl_h_need = dl_q_head[H_NEED];
  wire [NKR_DL_FLAG_W-1:0] dl_h_flags = dl_q_head[H_FLAGS_LSB+:NKR_DL_FLAG_W];
  wire [NKR_TAG_W-1:0] dl_h_tag = dl_q_head[H_TAG_LSB+:NKR_TAG_W];
  // Lanes above NKR_LAYERS carry no layer in the smaller builds
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NKR_BEAT_W-1:0] dl_h_data = dl_q_head[H_DATA_LSB+:NKR_BEAT_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // A record that needs weights leaves the queue once its run holds a set or
  // is known to need none, because normalization needs the set's beta
  wire [1:0] dl_h_state = dl_run_state_q[dl_h_run];
  wire dl_h_go = !dl_h_need || dl_h_state == RUN_READY || dl_h_state == RUN_ZERO;
  wire [BETA_W-1:0] dl_h_beta = dl_beta_q[dl_run_set_q[dl_h_run]];

  wire dl_n1_free;
  assign dl_q_pop = dl_q_valid && dl_h_go && dl_n1_free;

  // ==========================================================================
  // Issue stage state
  // ==========================================================================
  reg dl_is_v_q;
  reg dl_is_need_q;
  reg [RUN_W-1:0] dl_is_run_q;
  reg [SYM_W-1:0] dl_is_symbol_q;
  reg [NKR_BEAT_IDX_W-1:0] dl_is_beat_q;
  reg [CREDIT_W-1:0] dl_credit_q;

  wire [1:0] dl_is_state = dl_run_state_q[dl_is_run_q];
  wire dl_is_zero = !dl_is_need_q || dl_is_state == RUN_ZERO;
  wire dl_is_weights = dl_is_need_q && dl_is_state == RUN_READY;
  wire dl_issue_go = dl_is_v_q && dl_credit_q != {CREDIT_W{1'b0}} && (dl_is_zero || dl_is_weights);
  wire dl_issue_fire = dl_issue_go && mac_dl_ready;
  wire dl_is_end = dl_issue_fire && dl_is_beat_q == BEAT_LAST;

  // ==========================================================================
  // Loads, oldest run without a set first
  // ==========================================================================
  reg dl_cand_found;
  reg [RUN_W-1:0] dl_cand_run;
  reg [RUN_W-1:0] dl_age_run;
  integer age;

  always @(*) begin
    dl_cand_found = 1'b0;
    dl_cand_run   = dl_rd_run_q;
    dl_age_run    = dl_rd_run_q;
    for (age = RUNS - 1; age >= 0; age = age - 1) begin
      dl_age_run = dl_rd_run_q + age[RUN_W-1:0];
      if (dl_run_busy_q[dl_age_run] && dl_run_state_q[dl_age_run] == RUN_LOAD) begin
        dl_cand_found = 1'b1;
        dl_cand_run   = dl_age_run;
      end
    end
  end

  // A run is loaded only while it still has REs to issue
  assign dl_mac_ld_valid = dl_cand_found && !dl_ld_busy_q && dl_retry_q == {RETRY_W{1'b0}}
      && dl_run_count_q[dl_cand_run] != COUNT_ZERO;
  assign dl_mac_ld_gen = dl_run_gen_q[dl_cand_run];
  assign dl_mac_ld_bundle = dl_run_bundle_q[dl_cand_run];

  reg [BETA_W-1:0] dl_meta_beta;
  integer layer_idx;

  always @(*) begin
    for (layer_idx = 0; layer_idx < NKR_LAYERS; layer_idx = layer_idx + 1) begin
      dl_meta_beta[layer_idx*NKR_SCALE_W+:NKR_SCALE_W] =
          wgen_dl_meta[layer_idx*NKR_MT_LAYER_W+NKR_MT_BETA_LSB+:NKR_SCALE_W];
    end
  end

  wire dl_ld_fire = dl_mac_ld_valid && mac_dl_ld_ready;
  wire dl_ld_end = dl_ld_busy_q && mac_dl_ld_done;
  reg [NKR_DL_FLAG_W-1:0] dl_done_flags;

  always @(*) begin
    dl_done_flags = FLAGS_NONE;
    dl_done_flags[DL_FL_INVALID] = mac_dl_ld_status == NKR_LD_INVALID;
    dl_done_flags[DL_FL_GEN_MISM] = mac_dl_ld_status == NKR_LD_MISMATCH;
  end

  // ==========================================================================
  // Run and symbol ends
  // ==========================================================================
  // Runs end in order once closed and issued. A symbol is released after
  // every run of it has ended, and never in the cycle of an unpin.
  wire dl_end_run = dl_run_busy_q[dl_rd_run_q] && dl_run_closed_q[dl_rd_run_q]
      && dl_run_count_q[dl_rd_run_q] == COUNT_ZERO && dl_run_state_q[dl_rd_run_q] != RUN_WAIT;

  reg dl_sym_has_run;
  integer run_idx;

  always @(*) begin
    dl_sym_has_run = 1'b0;
    for (run_idx = 0; run_idx < RUNS; run_idx = run_idx + 1) begin
      if (dl_run_busy_q[run_idx] && dl_run_sym_q[run_idx] == dl_rd_sym_q) begin
        dl_sym_has_run = 1'b1;
      end
    end
  end

  wire dl_end_sym = dl_sym_busy_q[dl_rd_sym_q] && dl_sym_closed_q[dl_rd_sym_q]
      && dl_sym_count_q[dl_rd_sym_q] == COUNT_ZERO && !dl_sym_has_run && !dl_end_run;

  // ==========================================================================
  // Table updates
  // ==========================================================================
  integer entry;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < RUNS; entry = entry + 1) begin
        dl_run_busy_q[entry]   <= 1'b0;
        dl_run_closed_q[entry] <= 1'b0;
        dl_run_state_q[entry]  <= RUN_LOAD;
        dl_run_count_q[entry]  <= COUNT_ZERO;
        dl_run_set_q[entry]    <= 1'b0;
        dl_run_gen_q[entry]    <= {NKR_GEN_W{1'b0}};
        dl_run_bundle_q[entry] <= {NKR_BUNDLE_W{1'b0}};
        dl_run_ctx_q[entry]    <= 1'b0;
        dl_run_sym_q[entry]    <= {SYM_W{1'b0}};
        dl_run_flags_q[entry]  <= FLAGS_NONE;
      end
      for (entry = 0; entry < SYMS; entry = entry + 1) begin
        dl_sym_busy_q[entry]   <= 1'b0;
        dl_sym_closed_q[entry] <= 1'b0;
        dl_sym_count_q[entry]  <= COUNT_ZERO;
        dl_sym_ctx_q[entry]    <= 1'b0;
        dl_sym_bound_q[entry]  <= 1'b0;
      end
      dl_wr_run_open_q     <= 1'b0;
      dl_wr_run_q          <= {RUN_W{1'b0}};
      dl_wr_gen_q          <= {NKR_GEN_W{1'b0}};
      dl_wr_bundle_q       <= {NKR_BUNDLE_W{1'b0}};
      dl_wr_sym_open_q     <= 1'b0;
      dl_wr_sym_q          <= {SYM_W{1'b0}};
      dl_rd_run_q          <= RUN_ONE;
      dl_rd_sym_q          <= SYM_ONE;
      dl_ld_busy_q         <= 1'b0;
      dl_ld_run_q          <= {RUN_W{1'b0}};
      dl_ld_set_q          <= 1'b0;
      dl_retry_q           <= {RETRY_W{1'b0}};
      dl_mac_free          <= 1'b0;
      dl_mac_free_set      <= 1'b0;
      dl_pin_unpin_valid   <= 1'b0;
      dl_pin_unpin_ctx     <= 1'b0;
      dl_pin_unpin_bundle  <= {NKR_BUNDLE_W{1'b0}};
      dl_pin_release_valid <= 1'b0;
      dl_pin_release_ctx   <= 1'b0;
    end else begin
      dl_mac_free          <= 1'b0;
      dl_pin_unpin_valid   <= 1'b0;
      dl_pin_release_valid <= 1'b0;

      // Record counts
      for (entry = 0; entry < RUNS; entry = entry + 1) begin
        case ({
          dl_wr_fire && dl_wr_need && !dl_wr_new_run && dl_wr_run_q == entry[RUN_W-1:0],
          dl_is_end && dl_is_need_q && dl_is_run_q == entry[RUN_W-1:0]
        })
          2'b10:   dl_run_count_q[entry] <= dl_run_count_q[entry] + COUNT_ONE;
          2'b01:   dl_run_count_q[entry] <= dl_run_count_q[entry] - COUNT_ONE;
          default: dl_run_count_q[entry] <= dl_run_count_q[entry];
        endcase
      end
      for (entry = 0; entry < SYMS; entry = entry + 1) begin
        case ({
          dl_wr_fire && !dl_wr_new_sym && dl_wr_sym_q == entry[SYM_W-1:0],
          dl_is_end && dl_is_symbol_q == entry[SYM_W-1:0]
        })
          2'b10:   dl_sym_count_q[entry] <= dl_sym_count_q[entry] + COUNT_ONE;
          2'b01:   dl_sym_count_q[entry] <= dl_sym_count_q[entry] - COUNT_ONE;
          default: dl_sym_count_q[entry] <= dl_sym_count_q[entry];
        endcase
      end

      // Runs and symbols at intake
      if (dl_wr_fire) begin
        if (dl_wr_close_run) begin
          dl_run_closed_q[dl_wr_run_q] <= 1'b1;
        end
        if (dl_wr_new_sym && dl_wr_sym_open_q) begin
          dl_sym_closed_q[dl_wr_sym_q] <= 1'b1;
        end
        if (dl_wr_new_run) begin
          dl_run_busy_q[dl_wr_run_next]   <= 1'b1;
          dl_run_closed_q[dl_wr_run_next] <= dl_rec_last;
          dl_run_state_q[dl_wr_run_next]  <= RUN_LOAD;
          dl_run_count_q[dl_wr_run_next]  <= COUNT_ONE;
          dl_run_gen_q[dl_wr_run_next]    <= dl_rec_gen;
          dl_run_bundle_q[dl_wr_run_next] <= dl_rec_bundle;
          dl_run_ctx_q[dl_wr_run_next]    <= dl_rec_ctx;
          dl_run_sym_q[dl_wr_run_next]    <= dl_wr_sym;
          dl_run_flags_q[dl_wr_run_next]  <= FLAGS_NONE;
          dl_wr_run_q                     <= dl_wr_run_next;
          dl_wr_gen_q                     <= dl_rec_gen;
          dl_wr_bundle_q                  <= dl_rec_bundle;
        end
        if (dl_wr_new_sym) begin
          dl_sym_busy_q[dl_wr_sym_next]   <= 1'b1;
          dl_sym_closed_q[dl_wr_sym_next] <= dl_rec_last;
          dl_sym_count_q[dl_wr_sym_next]  <= COUNT_ONE;
          dl_sym_ctx_q[dl_wr_sym_next]    <= dl_rec_ctx;
          dl_sym_bound_q[dl_wr_sym_next]  <= dl_rec_bound;
          dl_wr_sym_q                     <= dl_wr_sym_next;
        end else if (dl_rec_last) begin
          dl_sym_closed_q[dl_wr_sym_q] <= 1'b1;
        end
        dl_wr_run_open_q <= !dl_rec_last && (dl_wr_new_run
            || (dl_wr_run_open_q && !dl_wr_close_run));
        dl_wr_sym_open_q <= !dl_rec_last;
      end

      // Candidate load
      if (dl_retry_q != {RETRY_W{1'b0}}) begin
        dl_retry_q <= dl_retry_q - RETRY_ONE;
      end
      if (dl_ld_fire) begin
        dl_ld_busy_q                <= 1'b1;
        dl_ld_run_q                 <= dl_cand_run;
        dl_ld_set_q                 <= mac_dl_ld_set;
        dl_run_state_q[dl_cand_run] <= RUN_WAIT;
        dl_run_set_q[dl_cand_run]   <= mac_dl_ld_set;
      end
      if (dl_ld_end) begin
        dl_ld_busy_q <= 1'b0;
        if (mac_dl_ld_status == NKR_LD_WAIT) begin
          dl_run_state_q[dl_ld_run_q] <= RUN_LOAD;
          dl_retry_q                  <= RETRY_CYCLES;
        end else begin
          dl_run_state_q[dl_ld_run_q] <= mac_dl_ld_status == NKR_LD_OK ? RUN_READY : RUN_ZERO;
          dl_run_flags_q[dl_ld_run_q] <= dl_done_flags;
        end
      end

      // Set taken back by the uplink
      if (mac_dl_lost) begin
        for (entry = 0; entry < RUNS; entry = entry + 1) begin
          if (dl_run_busy_q[entry] && dl_run_state_q[entry] == RUN_READY
              && dl_run_set_q[entry] == mac_dl_lost_set) begin
            dl_run_state_q[entry] <= RUN_LOAD;
          end
        end
      end

      // Run end
      if (dl_end_run) begin
        dl_run_busy_q[dl_rd_run_q] <= 1'b0;
        dl_rd_run_q                <= dl_rd_run_q + RUN_ONE;
        dl_pin_unpin_valid         <= 1'b1;
        dl_pin_unpin_ctx           <= dl_run_ctx_q[dl_rd_run_q];
        dl_pin_unpin_bundle        <= dl_run_bundle_q[dl_rd_run_q];
        dl_mac_free                <= dl_run_state_q[dl_rd_run_q] == RUN_READY;
        dl_mac_free_set            <= dl_run_set_q[dl_rd_run_q];
      end

      // Symbol end
      if (dl_end_sym) begin
        dl_sym_busy_q[dl_rd_sym_q] <= 1'b0;
        dl_rd_sym_q                <= dl_rd_sym_q + SYM_ONE;
        dl_pin_release_valid       <= dl_sym_bound_q[dl_rd_sym_q];
        dl_pin_release_ctx         <= dl_sym_ctx_q[dl_rd_sym_q];
      end
    end
  end

  always @(posedge clk) begin
    if (dl_ld_end && mac_dl_ld_status == NKR_LD_OK) begin
      dl_beta_q[dl_ld_set_q] <= dl_meta_beta;
    end
  end

  // ==========================================================================
  // Normalization pipeline
  // ==========================================================================
  // n1 operands, n2 products, n3 shifted, then the issue register
  reg dl_n1_v_q;
  reg dl_n2_v_q;
  reg dl_n3_v_q;
  reg [NKR_DL_OUT_USER_W-1:0] dl_n1_user_q;
  reg [NKR_DL_OUT_USER_W-1:0] dl_n2_user_q;
  reg [NKR_DL_OUT_USER_W-1:0] dl_n3_user_q;
  reg [NKR_DL_OUT_USER_W-1:0] dl_is_user_q;
  reg [1+RUN_W+SYM_W-1:0] dl_n1_rec_q;
  reg [1+RUN_W+SYM_W-1:0] dl_n2_rec_q;
  reg [1+RUN_W+SYM_W-1:0] dl_n3_rec_q;
  reg [NKR_LANES*NKR_WORD_W-1:0] dl_is_sym_q;
  reg dl_is_clamp_q;
  wire [2*NKR_LANES-1:0] dl_n3_clamp;

  wire dl_is_free = !dl_is_v_q || dl_is_end;
  wire dl_n3_free = !dl_n3_v_q || dl_is_free;
  wire dl_n2_free = !dl_n2_v_q || dl_n3_free;

  assign dl_n1_free = !dl_n1_v_q || dl_n2_free;

  wire dl_n1_move = dl_n1_v_q && dl_n2_free;
  wire dl_n2_move = dl_n2_v_q && dl_n3_free;
  wire dl_n3_move = dl_n3_v_q && dl_is_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_n1_v_q    <= 1'b0;
      dl_n2_v_q    <= 1'b0;
      dl_n3_v_q    <= 1'b0;
      dl_is_v_q    <= 1'b0;
      dl_is_need_q <= 1'b0;
      dl_is_run_q  <= {RUN_W{1'b0}};
      dl_is_symbol_q <= {SYM_W{1'b0}};
      dl_is_beat_q <= BEAT_ZERO;
      dl_credit_q  <= CREDIT_ALL;
    end else begin
      if (dl_q_pop) begin
        dl_n1_v_q <= 1'b1;
      end else if (dl_n1_move) begin
        dl_n1_v_q <= 1'b0;
      end
      if (dl_n1_move) begin
        dl_n2_v_q <= 1'b1;
      end else if (dl_n2_move) begin
        dl_n2_v_q <= 1'b0;
      end
      if (dl_n2_move) begin
        dl_n3_v_q <= 1'b1;
      end else if (dl_n3_move) begin
        dl_n3_v_q <= 1'b0;
      end
      if (dl_n3_move) begin
        dl_is_v_q                                   <= 1'b1;
        {dl_is_need_q, dl_is_run_q, dl_is_symbol_q} <= dl_n3_rec_q;
      end else if (dl_is_end) begin
        dl_is_v_q <= 1'b0;
      end
      if (dl_issue_fire) begin
        dl_is_beat_q <= dl_is_end ? BEAT_ZERO : dl_is_beat_q + BEAT_ONE;
      end
      case ({
        dl_issue_fire, dl_out_pop
      })
        2'b10:   dl_credit_q <= dl_credit_q - CREDIT_ONE;
        2'b01:   dl_credit_q <= dl_credit_q + CREDIT_ONE;
        default: dl_credit_q <= dl_credit_q;
      endcase
    end
  end

  always @(posedge clk) begin
    if (dl_q_pop) begin
      dl_n1_user_q <= {
        {(NKR_DL_OUT_USER_W - NKR_DOUT_FLAG_LSB - NKR_DL_FLAG_W) {1'b0}},
        dl_h_flags,
        {(NKR_DOUT_FLAG_LSB - NKR_TAG_W) {1'b0}},
        dl_h_tag
      };
      dl_n1_rec_q <= {dl_h_need, dl_h_run, dl_h_sym};
    end
    if (dl_n1_move) begin
      dl_n2_user_q <= dl_n1_user_q;
      dl_n2_rec_q  <= dl_n1_rec_q;
    end
    if (dl_n2_move) begin
      dl_n3_user_q <= dl_n2_user_q;
      dl_n3_rec_q  <= dl_n2_rec_q;
    end
    if (dl_n3_move) begin
      dl_is_user_q  <= dl_n3_user_q;
      dl_is_clamp_q <= |dl_n3_clamp;
    end
  end

  // v_l = sat_18(rnd(x_l * m_l, max(0, e_l - 16))), so v_l carries x_l * beta_l
  // with 16 fraction bits. Layers at or above K enter as zero.
  genvar layer;
  genvar part;
  generate
    for (layer = 0; layer < NKR_LANES; layer = layer + 1) begin : g_layer
      if (layer < NKR_LAYERS) begin : g_used
        localparam [NKR_K_W-1:0] LAYER_ID = layer;
        wire [NKR_SCALE_W-1:0] dl_beta = dl_h_beta[layer*NKR_SCALE_W+:NKR_SCALE_W];
        wire [E_W-1:0] dl_exp = dl_beta[M_W+:E_W];
        wire [E_W-1:0] dl_shift_raw = (dl_exp > EXP_BASE) ? dl_exp - EXP_BASE : {E_W{1'b0}};
        wire [E_W-1:0] dl_shift = (dl_shift_raw > SHIFT_MAX) ? SHIFT_MAX : dl_shift_raw;
        wire dl_live = LAYER_ID < dl_h_layers;

        reg [M_W-1:0] dl_n1_mant_q;
        reg [E_W-1:0] dl_n1_shift_q;
        reg [E_W-1:0] dl_n2_shift_q;

        always @(posedge clk) begin
          if (dl_q_pop) begin
            dl_n1_mant_q  <= dl_live ? dl_beta[M_W-1:0] : {M_W{1'b0}};
            dl_n1_shift_q <= dl_shift;
          end
          if (dl_n1_move) begin
            dl_n2_shift_q <= dl_n1_shift_q;
          end
        end

        for (part = 0; part < 2; part = part + 1) begin : g_part
          reg signed [X_W-1:0] dl_n1_x_q;
          reg signed [P_W-1:0] dl_n2_p_q;
          reg signed [Y_W-1:0] dl_n3_y_q;
          reg [V_W-1:0] dl_is_v;

          wire signed [M_W:0] dl_mant_signed = {1'b0, dl_n1_mant_q};
          wire signed [Y_W-1:0] dl_n2_p_wide = {dl_n2_p_q[P_W-1], dl_n2_p_q};
          wire signed [Y_W-1:0] dl_n2_y = (dl_n2_shift_q == {E_W{1'b0}})
              ? dl_n2_p_wide <<< 1 : dl_n2_p_wide >>> (dl_n2_shift_q - 6'd1);
          wire signed [Y_W-1:0] dl_n3_r = (dl_n3_y_q + 1) >>> 1;
          wire dl_n3_hi = dl_n3_r > $signed({{(Y_W - V_W) {1'b0}}, V_POS});
          wire dl_n3_lo = dl_n3_r < -$signed({{(Y_W - V_W) {1'b0}}, V_POS});

          assign dl_n3_clamp[2*layer+part] = dl_n3_hi || dl_n3_lo;

          always @(*) begin
            if (dl_n3_hi) begin
              dl_is_v = V_POS;
            end else if (dl_n3_lo) begin
              dl_is_v = V_NEG;
            end else begin
              dl_is_v = dl_n3_r[V_W-1:0];
            end
          end

          always @(posedge clk) begin
            if (dl_q_pop) begin
              dl_n1_x_q <= dl_h_data[layer*NKR_CSAMPLE_W+part*X_W+:X_W];
            end
            if (dl_n1_move) begin
              dl_n2_p_q <= dl_n1_x_q * dl_mant_signed;
            end
            if (dl_n2_move) begin
              dl_n3_y_q <= dl_n2_y;
            end
            if (dl_n3_move) begin
              dl_is_sym_q[layer*NKR_WORD_W+part*V_W+:V_W] <= dl_is_v;
            end
          end
        end
      end else begin : g_idle
        assign dl_n3_clamp[2*layer+:2] = 2'b00;

        always @(posedge clk) begin
          if (dl_n3_move) begin
            dl_is_sym_q[layer*NKR_WORD_W+:NKR_WORD_W] <= {NKR_WORD_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Issue to the array
  // ==========================================================================
  // A run refused by the store after its REs left the queue still zeroes
  // them, so its flags join at issue. A clamped layer symbol counts only
  // when the RE is precoded with weights.
  reg [NKR_DL_FLAG_W-1:0] dl_is_run_flags;

  always @(*) begin
    dl_is_run_flags = dl_is_need_q ? dl_run_flags_q[dl_is_run_q] : FLAGS_NONE;
    dl_is_run_flags[DL_FL_SAT] = dl_is_clamp_q && dl_is_weights;
  end

  assign dl_mac_valid = dl_issue_go;
  assign dl_mac_beat = dl_is_beat_q;
  assign dl_mac_set = dl_run_set_q[dl_is_run_q];
  assign dl_mac_zero = dl_is_zero;
  assign dl_mac_sym = dl_is_sym_q;
  assign dl_mac_user  = dl_is_user_q | ({{(NKR_DL_OUT_USER_W - NKR_DL_FLAG_W) {1'b0}},
      dl_is_run_flags} << NKR_DOUT_FLAG_LSB);

endmodule
