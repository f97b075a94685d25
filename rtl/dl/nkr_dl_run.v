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
    output reg                            dl_mac_free,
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
  localparam QUEUE_RES = 4;
  localparam QUEUE_ADDR_W = 2;
  localparam REC_W = NKR_BEAT_W + NKR_TAG_W + NKR_DL_FLAG_W + 4 + NKR_GEN_W + NKR_BUNDLE_W
      + NKR_K_W;
  localparam CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDIT_ALL = OUT_DEPTH;
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;

  localparam DL_FL_INVALID = 1;
  localparam DL_FL_GEN_MISM = 2;
  localparam [NKR_DL_FLAG_W-1:0] FLAGS_NONE = {NKR_DL_FLAG_W{1'b0}};

  localparam [1:0] RUN_LOAD = 2'd0;
  localparam [1:0] RUN_WAIT = 2'd1;
  localparam [1:0] RUN_READY = 2'd2;
  localparam [1:0] RUN_ZERO = 2'd3;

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
  localparam [E_W-1:0] EXP_BASE = 6'd16;
  localparam [E_W-1:0] SHIFT_MAX = 6'd35;
  localparam [V_W-1:0] V_POS = NKR_EST_MAX;
  localparam [V_W-1:0] V_NEG = {1'b1, {(V_W - 2) {1'b0}}, 1'b1};

  localparam [NKR_BEAT_IDX_W-1:0] BEAT_ZERO = 0;
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_ONE = 1;
  localparam integer BEATS_LESS_ONE = NKR_BEATS - 1;
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_LAST = BEATS_LESS_ONE[NKR_BEAT_IDX_W-1:0];

  // ==========================================================================
  // RE queue
  // ==========================================================================
  wire                  dl_q_valid;
  wire                  dl_q_pop;
  wire [     REC_W-1:0] dl_q_head;

  // The level is not needed, because the ready flag gates the writer
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_ADDR_W:0] dl_q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  nkr_fifo #(
      .WIDTH (REC_W),
      .DEPTH (QUEUE_RES),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(dl_rec_valid),
      .wr_ready(dl_rec_ready),
      .wr_data({
        dl_rec_data,
        dl_rec_tag,
        dl_rec_flags,
        dl_rec_first,
        dl_rec_last,
        dl_rec_bound,
        dl_rec_ctx,
        dl_rec_gen,
        dl_rec_bundle,
        dl_rec_layers
      }),
      .rd_valid(dl_q_valid),
      .rd_ready(dl_q_pop),
      .rd_data(dl_q_head),
      .count(dl_q_count)
  );

  localparam H_LAYERS_LSB = 0;
  localparam H_BUNDLE_LSB = H_LAYERS_LSB + NKR_K_W;
  localparam H_GEN_LSB = H_BUNDLE_LSB + NKR_BUNDLE_W;
  localparam H_CTX = H_GEN_LSB + NKR_GEN_W;
  localparam H_BOUND = H_CTX + 1;
  localparam H_LAST = H_BOUND + 1;
  localparam H_FIRST = H_LAST + 1;
  localparam H_FLAGS_LSB = H_FIRST + 1;
  localparam H_TAG_LSB = H_FLAGS_LSB + NKR_DL_FLAG_W;
  localparam H_DATA_LSB = H_TAG_LSB + NKR_TAG_W;

  wire [NKR_K_W-1:0] dl_h_layers = dl_q_head[H_LAYERS_LSB+:NKR_K_W];
  wire [NKR_BUNDLE_W-1:0] dl_h_bundle = dl_q_head[H_BUNDLE_LSB+:NKR_BUNDLE_W];
  wire [NKR_GEN_W-1:0] dl_h_gen = dl_q_head[H_GEN_LSB+:NKR_GEN_W];
  wire dl_h_ctx = dl_q_head[H_CTX];
  wire dl_h_bound = dl_q_head[H_BOUND];
  wire dl_h_last = dl_q_head[H_LAST];
  wire dl_h_first = dl_q_head[H_FIRST];
  wire [NKR_DL_FLAG_W-1:0] dl_h_flags = dl_q_head[H_FLAGS_LSB+:NKR_DL_FLAG_W];
  wire [NKR_TAG_W-1:0] dl_h_tag = dl_q_head[H_TAG_LSB+:NKR_TAG_W];
  // Lanes above NKR_LAYERS carry no layer in the smaller builds
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NKR_BEAT_W-1:0] dl_h_data = dl_q_head[H_DATA_LSB+:NKR_BEAT_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Symbol and run state
  // ==========================================================================
  reg dl_sym_open_q;
  reg dl_sym_ctx_q;
  reg dl_sym_bound_q;
  reg dl_end_pending_q;
  reg dl_run_valid_q;
  reg [1:0] dl_run_state_q;
  reg [NKR_GEN_W-1:0] dl_run_gen_q;
  reg [NKR_BUNDLE_W-1:0] dl_run_bundle_q;
  reg dl_run_set_q;
  reg [NKR_DL_FLAG_W-1:0] dl_run_flags_q;
  reg [NKR_LAYERS*NKR_SCALE_W-1:0] dl_run_beta_q;
  reg [RETRY_W-1:0] dl_run_retry_q;

  wire dl_drained;
  wire dl_n1_free;

  // A record needs weights when its symbol is bound and it has no flag yet
  wire dl_h_need = dl_h_bound && dl_h_flags == FLAGS_NONE;
  wire dl_h_new_sym = dl_q_valid && dl_h_first && dl_sym_open_q;
  wire dl_h_in_run = dl_q_valid && !dl_h_new_sym && dl_h_need && dl_run_valid_q
      && dl_h_bundle == dl_run_bundle_q;
  wire dl_run_done = dl_run_state_q == RUN_READY || dl_run_state_q == RUN_ZERO;

  // Head actions, at most one a cycle
  wire dl_end_sym = (dl_end_pending_q || dl_h_new_sym) && dl_drained && dl_run_state_q != RUN_WAIT;
  wire dl_end_run = !dl_end_pending_q && dl_q_valid && !dl_h_new_sym && dl_h_need
      && dl_run_valid_q && !dl_h_in_run && dl_drained && dl_run_state_q != RUN_WAIT;
  wire dl_open_run = !dl_end_pending_q && dl_q_valid && !dl_h_new_sym && dl_h_need
      && !dl_run_valid_q;
  wire dl_pop_ok = !dl_end_pending_q && dl_q_valid && !dl_h_new_sym
      && (!dl_h_need || (dl_h_in_run && dl_run_done));

  assign dl_q_pop = dl_pop_ok && dl_n1_free;

  // Loads are asked for only while the run still has REs to issue
  wire dl_run_wanted = dl_h_in_run || !dl_drained;
  wire dl_run_free = dl_run_valid_q && dl_run_state_q == RUN_READY;

  assign dl_mac_ld_valid  = dl_run_valid_q && dl_run_state_q == RUN_LOAD && dl_run_wanted
      && dl_run_retry_q == {RETRY_W{1'b0}};
  assign dl_mac_ld_gen = dl_run_gen_q;
  assign dl_mac_ld_bundle = dl_run_bundle_q;

  wire                     dl_ld_fire = dl_mac_ld_valid && mac_dl_ld_ready;
  reg  [NKR_DL_FLAG_W-1:0] dl_done_flags;

  always @(*) begin
    dl_done_flags = FLAGS_NONE;
    dl_done_flags[DL_FL_INVALID] = mac_dl_ld_status == NKR_LD_INVALID;
    dl_done_flags[DL_FL_GEN_MISM] = mac_dl_ld_status == NKR_LD_MISMATCH;
  end

  integer layer_idx;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_sym_open_q        <= 1'b0;
      dl_sym_ctx_q         <= 1'b0;
      dl_sym_bound_q       <= 1'b0;
      dl_end_pending_q     <= 1'b0;
      dl_run_valid_q       <= 1'b0;
      dl_run_state_q       <= RUN_LOAD;
      dl_run_gen_q         <= {NKR_GEN_W{1'b0}};
      dl_run_bundle_q      <= {NKR_BUNDLE_W{1'b0}};
      dl_run_set_q         <= 1'b0;
      dl_run_flags_q       <= FLAGS_NONE;
      dl_run_retry_q       <= {RETRY_W{1'b0}};
      dl_mac_free          <= 1'b0;
      dl_pin_unpin_valid   <= 1'b0;
      dl_pin_unpin_ctx     <= 1'b0;
      dl_pin_unpin_bundle  <= {NKR_BUNDLE_W{1'b0}};
      dl_pin_release_valid <= 1'b0;
      dl_pin_release_ctx   <= 1'b0;
    end else begin
      dl_mac_free          <= 1'b0;
      dl_pin_unpin_valid   <= 1'b0;
      dl_pin_release_valid <= 1'b0;

      // Symbol end releases every pin of its context
      if (dl_end_sym) begin
        dl_sym_open_q        <= 1'b0;
        dl_end_pending_q     <= 1'b0;
        dl_run_valid_q       <= 1'b0;
        dl_mac_free          <= dl_run_free;
        dl_pin_release_valid <= dl_sym_bound_q;
        dl_pin_release_ctx   <= dl_sym_ctx_q;
      end

      // Run end unpins its bundle
      if (dl_end_run) begin
        dl_run_valid_q      <= 1'b0;
        dl_mac_free         <= dl_run_free;
        dl_pin_unpin_valid  <= dl_sym_bound_q;
        dl_pin_unpin_ctx    <= dl_sym_ctx_q;
        dl_pin_unpin_bundle <= dl_run_bundle_q;
      end

      if (dl_open_run) begin
        dl_run_valid_q  <= 1'b1;
        dl_run_state_q  <= RUN_LOAD;
        dl_run_gen_q    <= dl_h_gen;
        dl_run_bundle_q <= dl_h_bundle;
        dl_run_flags_q  <= FLAGS_NONE;
      end

      if (dl_q_pop && dl_h_first) begin
        dl_sym_open_q  <= 1'b1;
        dl_sym_ctx_q   <= dl_h_ctx;
        dl_sym_bound_q <= dl_h_bound;
      end
      if (dl_q_pop && dl_h_last) begin
        dl_end_pending_q <= 1'b1;
      end

      // Load of the run's set
      if (dl_ld_fire) begin
        dl_run_set_q   <= mac_dl_ld_set;
        dl_run_state_q <= RUN_WAIT;
      end
      if (dl_run_retry_q != {RETRY_W{1'b0}}) begin
        dl_run_retry_q <= dl_run_retry_q - RETRY_ONE;
      end
      if (dl_run_state_q == RUN_WAIT && mac_dl_ld_done) begin
        if (mac_dl_ld_status == NKR_LD_WAIT) begin
          dl_run_state_q <= RUN_LOAD;
          dl_run_retry_q <= RETRY_CYCLES;
        end else begin
          dl_run_state_q <= mac_dl_ld_status == NKR_LD_OK ? RUN_READY : RUN_ZERO;
          dl_run_flags_q <= dl_done_flags;
        end
      end
      if (dl_run_state_q == RUN_READY && mac_dl_lost) begin
        dl_run_state_q <= RUN_LOAD;
      end
    end
  end

  always @(posedge clk) begin
    if (dl_run_state_q == RUN_WAIT && mac_dl_ld_done) begin
      for (layer_idx = 0; layer_idx < NKR_LAYERS; layer_idx = layer_idx + 1) begin
        dl_run_beta_q[layer_idx*NKR_SCALE_W+:NKR_SCALE_W] <=
            wgen_dl_meta[layer_idx*NKR_MT_LAYER_W+NKR_MT_BETA_LSB+:NKR_SCALE_W];
      end
    end
  end

  // ==========================================================================
  // Normalization pipeline
  // ==========================================================================
  // n1 operands, n2 products, n3 shifted, is the issue register. A record
  // without weights passes with its zero flag and no meaningful symbols.
  reg dl_n1_v_q;
  reg dl_n2_v_q;
  reg dl_n3_v_q;
  reg dl_is_v_q;
  reg [NKR_DL_OUT_USER_W-1:0] dl_n1_user_q;
  reg [NKR_DL_OUT_USER_W-1:0] dl_n2_user_q;
  reg [NKR_DL_OUT_USER_W-1:0] dl_n3_user_q;
  reg [NKR_DL_OUT_USER_W-1:0] dl_is_user_q;
  reg dl_n1_zero_q;
  reg dl_n2_zero_q;
  reg dl_n3_zero_q;
  reg dl_is_zero_q;
  reg [NKR_BEAT_IDX_W-1:0] dl_is_beat_q;
  reg [NKR_LANES*NKR_WORD_W-1:0] dl_is_sym_q;
  reg [CREDIT_W-1:0] dl_credit_q;

  wire dl_issue_go = dl_is_v_q && dl_credit_q != {CREDIT_W{1'b0}}
      && (dl_is_zero_q || dl_run_state_q == RUN_READY);
  wire dl_issue_fire = dl_issue_go && mac_dl_ready;
  wire dl_is_end = dl_issue_fire && dl_is_beat_q == BEAT_LAST;
  wire dl_is_free = !dl_is_v_q || dl_is_end;
  wire dl_n3_free = !dl_n3_v_q || dl_is_free;
  wire dl_n2_free = !dl_n2_v_q || dl_n3_free;

  assign dl_n1_free = !dl_n1_v_q || dl_n2_free;
  assign dl_drained = !(dl_n1_v_q || dl_n2_v_q || dl_n3_v_q || dl_is_v_q);

  wire dl_n1_move = dl_n1_v_q && dl_n2_free;
  wire dl_n2_move = dl_n2_v_q && dl_n3_free;
  wire dl_n3_move = dl_n3_v_q && dl_is_free;

  wire dl_pop_zero = !dl_h_need || dl_run_state_q == RUN_ZERO;
  wire [NKR_DL_FLAG_W-1:0] dl_pop_flags = dl_h_flags | (dl_h_need ? dl_run_flags_q : FLAGS_NONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_n1_v_q    <= 1'b0;
      dl_n2_v_q    <= 1'b0;
      dl_n3_v_q    <= 1'b0;
      dl_is_v_q    <= 1'b0;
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
        dl_is_v_q <= 1'b1;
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
        dl_pop_flags,
        {(NKR_DOUT_FLAG_LSB - NKR_TAG_W) {1'b0}},
        dl_h_tag
      };
      dl_n1_zero_q <= dl_pop_zero;
    end
    if (dl_n1_move) begin
      dl_n2_user_q <= dl_n1_user_q;
      dl_n2_zero_q <= dl_n1_zero_q;
    end
    if (dl_n2_move) begin
      dl_n3_user_q <= dl_n2_user_q;
      dl_n3_zero_q <= dl_n2_zero_q;
    end
    if (dl_n3_move) begin
      dl_is_user_q <= dl_n3_user_q;
      dl_is_zero_q <= dl_n3_zero_q;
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
        wire [NKR_SCALE_W-1:0] dl_beta = dl_run_beta_q[layer*NKR_SCALE_W+:NKR_SCALE_W];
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
  assign dl_mac_valid = dl_issue_go;
  assign dl_mac_beat  = dl_is_beat_q;
  assign dl_mac_set   = dl_run_set_q;
  assign dl_mac_zero  = dl_is_zero_q;
  assign dl_mac_sym   = dl_is_sym_q;
  assign dl_mac_user  = dl_is_user_q;

endmodule
