// ============================================================================
// nkr_che_resid.v  Projected energy of the despread sums
// ============================================================================

module nkr_che_resid #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input itm_valid_f2,
    input itm_token_f2,
    input [CTX_W-1:0] itm_ctx_f2,
    input itm_first_f2,
    input itm_last_f2,
    input [NKR_LAYERS*RECIP_W-1:0] itm_recip_f2,
    input [TERMS*2*SUM_W-1:0] itm_sums_f2,
    output reg rsd_done_valid,
    output reg [CTX_W-1:0] rsd_done_ctx,
    output reg [NKR_RESID_W-1:0] rsd_done_sum
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // Every term rnd(|S|^2 * RECIP, 24) is summed modulo 2^NKR_RESID_W. The
  // projected energy never exceeds sum |z|^2, which fits that width.
  localparam CTX_W = 2;
  localparam SUM_W = 26;
  localparam HALF_W = 13;
  localparam RECIP_W = NKR_RECIP_N_W + 1;
  localparam TERMS = 2 * NKR_LAYERS;
  localparam SQ_HH_W = 2 * HALF_W;
  localparam SQ_HL_W = 2 * HALF_W + 1;
  localparam SQ_LL_W = 2 * HALF_W + 2;
  localparam ENERGY_W = 2 * SUM_W;
  localparam LEVELS = $clog2(TERMS);
  localparam NODES = 2 * TERMS - 1;
  localparam TAG_STAGES = 7 + LEVELS;

  // ==========================================================================
  // Item tags, r1 to the end of the tree
  // ==========================================================================
  reg [TAG_STAGES-1:0] rsd_valid_q;
  reg [TAG_STAGES-1:0] rsd_token_q;
  reg [TAG_STAGES-1:0] rsd_first_q;
  reg [TAG_STAGES-1:0] rsd_last_q;
  reg [CTX_W-1:0] rsd_ctx_q[0:TAG_STAGES-1];
  reg [NKR_LAYERS*RECIP_W-1:0] rsd_recip_r1;
  reg [NKR_LAYERS*RECIP_W-1:0] rsd_recip_r2;
  reg [NKR_LAYERS*RECIP_W-1:0] rsd_recip_r3;
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsd_valid_q <= {TAG_STAGES{1'b0}};
      rsd_token_q <= {TAG_STAGES{1'b0}};
    end else begin
      rsd_valid_q <= {rsd_valid_q[TAG_STAGES-2:0], itm_valid_f2};
      rsd_token_q <= {rsd_token_q[TAG_STAGES-2:0], itm_token_f2};
    end
  end

  always @(posedge clk) begin
    rsd_first_q  <= {rsd_first_q[TAG_STAGES-2:0], itm_first_f2};
    rsd_last_q   <= {rsd_last_q[TAG_STAGES-2:0], itm_last_f2};
    rsd_ctx_q[0] <= itm_ctx_f2;
    for (stage = 1; stage < TAG_STAGES; stage = stage + 1) begin
      rsd_ctx_q[stage] <= rsd_ctx_q[stage-1];
    end
    rsd_recip_r1 <= itm_recip_f2;
    rsd_recip_r2 <= rsd_recip_r1;
    rsd_recip_r3 <= rsd_recip_r2;
  end

  // ==========================================================================
  // Terms, r1 to r6
  // ==========================================================================
  wire [TERMS*NKR_RESID_W-1:0] rsd_term_r6;

  genvar term;
  generate
    for (term = 0; term < TERMS; term = term + 1) begin : g_term
      localparam LAYER = term % NKR_LAYERS;
      wire signed [SUM_W-1:0] rsd_si_f2 = itm_sums_f2[(2*term)*SUM_W+:SUM_W];
      wire signed [SUM_W-1:0] rsd_sq_f2 = itm_sums_f2[(2*term+1)*SUM_W+:SUM_W];
      // Halves at their own width, so each multiply is at most 14 x 14 and
      // S^2 = S_hi^2 * 2^26 + 2 * S_hi * S_lo * 2^13 + S_lo^2
      wire signed [HALF_W-1:0] rsd_si_hi_f2 = rsd_si_f2[SUM_W-1:HALF_W];
      wire signed [HALF_W:0] rsd_si_lo_f2 = {1'b0, rsd_si_f2[HALF_W-1:0]};
      wire signed [HALF_W-1:0] rsd_sq_hi_f2 = rsd_sq_f2[SUM_W-1:HALF_W];
      wire signed [HALF_W:0] rsd_sq_lo_f2 = {1'b0, rsd_sq_f2[HALF_W-1:0]};

      // r1: partial squares
      reg signed [SQ_HH_W-1:0] rsd_ii_hh_r1;
      reg signed [SQ_HL_W-1:0] rsd_ii_hl_r1;
      reg signed [SQ_LL_W-1:0] rsd_ii_ll_r1;
      reg signed [SQ_HH_W-1:0] rsd_qq_hh_r1;
      reg signed [SQ_HL_W-1:0] rsd_qq_hl_r1;
      reg signed [SQ_LL_W-1:0] rsd_qq_ll_r1;

      always @(posedge clk) begin
        rsd_ii_hh_r1 <= rsd_si_hi_f2 * rsd_si_hi_f2;
        rsd_ii_hl_r1 <= rsd_si_hi_f2 * rsd_si_lo_f2;
        rsd_ii_ll_r1 <= rsd_si_lo_f2 * rsd_si_lo_f2;
        rsd_qq_hh_r1 <= rsd_sq_hi_f2 * rsd_sq_hi_f2;
        rsd_qq_hl_r1 <= rsd_sq_hi_f2 * rsd_sq_lo_f2;
        rsd_qq_ll_r1 <= rsd_sq_lo_f2 * rsd_sq_lo_f2;
      end

      // r2: S_I^2 and S_Q^2, one three-operand add each
      wire signed [ENERGY_W+1:0] rsd_ii_r1 =
          {{(ENERGY_W + 2 - SQ_HH_W - 2 * HALF_W) {rsd_ii_hh_r1[SQ_HH_W-1]}}, rsd_ii_hh_r1,
           {(2 * HALF_W) {1'b0}}} +
          {{(ENERGY_W + 1 - SQ_HL_W - HALF_W) {rsd_ii_hl_r1[SQ_HL_W-1]}}, rsd_ii_hl_r1,
           {(HALF_W + 1) {1'b0}}} +
          {{(ENERGY_W + 2 - SQ_LL_W) {rsd_ii_ll_r1[SQ_LL_W-1]}}, rsd_ii_ll_r1};
      wire signed [ENERGY_W+1:0] rsd_qq_r1 =
          {{(ENERGY_W + 2 - SQ_HH_W - 2 * HALF_W) {rsd_qq_hh_r1[SQ_HH_W-1]}}, rsd_qq_hh_r1,
           {(2 * HALF_W) {1'b0}}} +
          {{(ENERGY_W + 1 - SQ_HL_W - HALF_W) {rsd_qq_hl_r1[SQ_HL_W-1]}}, rsd_qq_hl_r1,
           {(HALF_W + 1) {1'b0}}} +
          {{(ENERGY_W + 2 - SQ_LL_W) {rsd_qq_ll_r1[SQ_LL_W-1]}}, rsd_qq_ll_r1};
      reg signed [ENERGY_W+1:0] rsd_ii_r2;
      reg signed [ENERGY_W+1:0] rsd_qq_r2;

      always @(posedge clk) begin
        rsd_ii_r2 <= rsd_ii_r1;
        rsd_qq_r2 <= rsd_qq_r1;
      end

      // r3: |S|^2, positive and below 2^51, so the two top bits are clear
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ENERGY_W+1:0] rsd_energy_r2 = rsd_ii_r2 + rsd_qq_r2;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [ENERGY_W-1:0] rsd_energy_r3;

      always @(posedge clk) begin
        rsd_energy_r3 <= rsd_energy_r2[ENERGY_W-1:0];
      end

      // r4 to r6: the term
      wire [NKR_RESID_W-1:0] rsd_term_q;

      nkr_che_resid_scale u_scale (
          .clk            (clk),
          .scale_energy_r3(rsd_energy_r3),
          .scale_recip_r3 (rsd_recip_r3[LAYER*RECIP_W+:RECIP_W]),
          .scale_term_r6  (rsd_term_q)
      );

      assign rsd_term_r6[term*NKR_RESID_W+:NKR_RESID_W] = rsd_term_q;
    end
  endgenerate

  // ==========================================================================
  // Item sum, r7 onwards, and bundle sum
  // ==========================================================================
  // Node n of level k sits at index 2*TERMS - (2*TERMS >> k) + n.
  reg [NODES*NKR_RESID_W-1:0] rsd_tree_q;
  integer level;
  integer node;

  always @(posedge clk) begin
    for (node = 0; node < TERMS; node = node + 1) begin
      rsd_tree_q[node*NKR_RESID_W+:NKR_RESID_W] <= rsd_term_r6[node*NKR_RESID_W+:NKR_RESID_W];
    end
    for (level = 1; level <= LEVELS; level = level + 1) begin
      for (node = 0; node < (TERMS >> level); node = node + 1) begin
        rsd_tree_q[(2*TERMS-(2*TERMS>>level)+node)*NKR_RESID_W+:NKR_RESID_W] <=
            rsd_tree_q[(2*TERMS-(2*TERMS>>(level-1))+2*node)*NKR_RESID_W+:NKR_RESID_W] +
            rsd_tree_q[(2*TERMS-(2*TERMS>>(level-1))+2*node+1)*NKR_RESID_W+:NKR_RESID_W];
      end
    end
  end

  wire [NKR_RESID_W-1:0] rsd_item_sum = rsd_tree_q[(NODES-1)*NKR_RESID_W+:NKR_RESID_W];
  wire rsd_end_valid = rsd_valid_q[TAG_STAGES-1];
  wire rsd_end_token = rsd_token_q[TAG_STAGES-1];
  wire rsd_end_first = rsd_first_q[TAG_STAGES-1];
  wire rsd_end_last = rsd_last_q[TAG_STAGES-1];
  reg [NKR_RESID_W-1:0] rsd_bundle_q;
  wire [NKR_RESID_W-1:0] rsd_bundle_next = (rsd_end_first ? {NKR_RESID_W{1'b0}} : rsd_bundle_q) +
                                           rsd_item_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsd_bundle_q   <= {NKR_RESID_W{1'b0}};
      rsd_done_valid <= 1'b0;
      rsd_done_ctx   <= {CTX_W{1'b0}};
      rsd_done_sum   <= {NKR_RESID_W{1'b0}};
    end else begin
      if (rsd_end_valid) begin
        rsd_bundle_q <= rsd_bundle_next;
      end
      rsd_done_valid <= (rsd_end_valid && rsd_end_last) || rsd_end_token;
      if ((rsd_end_valid && rsd_end_last) || rsd_end_token) begin
        rsd_done_ctx <= rsd_ctx_q[TAG_STAGES-1];
        rsd_done_sum <= rsd_end_token ? {NKR_RESID_W{1'b0}} : rsd_bundle_next;
      end
    end
  end

endmodule
