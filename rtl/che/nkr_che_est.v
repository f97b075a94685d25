// ============================================================================
// nkr_che_est.v  Averaged estimates and their row writes
// ============================================================================

module nkr_che_est #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input itm_valid_f2,
    input [CTX_W-1:0] itm_ctx_f2,
    input [NKR_QUAD_IDX_W-1:0] itm_quad_f2,
    input itm_half_f2,
    input [NKR_LAYERS*RECIP_W-1:0] itm_recip_f2,
    input [2:0] itm_scale_f2,
    input [NKR_WST_SLOT_W-1:0] itm_slot_f2,
    input [COMPONENTS*SUM_W-1:0] itm_sums_f2,
    output reg est_sat_valid,
    output reg [CTX_W-1:0] est_sat_ctx,
    output reg che_wr_valid,
    output reg [NKR_WST_SLOT_W-1:0] che_wr_slot,
    output reg [NKR_QUAD_IDX_W-1:0] che_wr_quad,
    output reg [NKR_QUAD_W-1:0] che_wr_data
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam CTX_W = 2;
  localparam SUM_W = 26;
  localparam RECIP_W = NKR_RECIP_N_W + 1;
  localparam RECIP_LO_W = 12;
  localparam RECIP_HI_W = RECIP_W - RECIP_LO_W;
  localparam SUM_LO_W = 13;
  localparam SUM_HI_W = SUM_W - SUM_LO_W;
  localparam HH_PROD_W = SUM_HI_W + RECIP_HI_W + 1;
  localparam HL_PROD_W = SUM_HI_W + RECIP_LO_W + 1;
  localparam LH_PROD_W = SUM_LO_W + RECIP_HI_W + 2;
  localparam LL_PROD_W = SUM_LO_W + RECIP_LO_W + 2;
  localparam FULL_W = SUM_W + RECIP_W + 1;
  localparam COMPONENTS = 2 * NKR_LAYERS * 2;
  localparam SHIFTED_W = FULL_W - 19;
  localparam STAGES = 4;
  localparam signed [SHIFTED_W-1:0] EST_MAX = NKR_EST_MAX;
  localparam signed [SHIFTED_W-1:0] EST_MIN = -NKR_EST_MAX;
  localparam PAIR_W = 2 * NKR_ROW_W;

  // ==========================================================================
  // Item tags, e1 to e4
  // ==========================================================================
  reg [STAGES-1:0] est_valid_q;
  reg [CTX_W-1:0] est_ctx_q[0:STAGES-1];
  reg [NKR_QUAD_IDX_W-1:0] est_quad_q[0:STAGES-1];
  reg [STAGES-1:0] est_half_q;
  reg [2:0] est_scale_q[0:STAGES-1];
  reg [NKR_WST_SLOT_W-1:0] est_slot_q[0:STAGES-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_valid_q <= {STAGES{1'b0}};
    end else begin
      est_valid_q <= {est_valid_q[STAGES-2:0], itm_valid_f2};
    end
  end

  always @(posedge clk) begin
    est_ctx_q[0]   <= itm_ctx_f2;
    est_quad_q[0]  <= itm_quad_f2;
    est_scale_q[0] <= itm_scale_f2;
    est_slot_q[0]  <= itm_slot_f2;
    est_half_q     <= {est_half_q[STAGES-2:0], itm_half_f2};
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      est_ctx_q[stage]   <= est_ctx_q[stage-1];
      est_quad_q[stage]  <= est_quad_q[stage-1];
      est_scale_q[stage] <= est_scale_q[stage-1];
      est_slot_q[stage]  <= est_slot_q[stage-1];
    end
  end

  // ==========================================================================
  // h = sat18(rnd(S * RECIP, 26 - F)), one component a lane
  // ==========================================================================
  // S and RECIP are each split in two, so that every multiply is at most
  // 14 x 14 bits and the four products are summed in the next stage.
  wire [COMPONENTS*NKR_EST_W-1:0] est_h_e4;
  wire [COMPONENTS-1:0] est_clamp_e4;
  wire [2:0] est_scale_e1 = est_scale_q[0];
  wire [2:0] est_scale_e2 = est_scale_q[1];

  // rnd(x, s) with s = 26 - F is floor((x + 2^(s-1)) / 2^s)
  wire signed [FULL_W-1:0] est_round_e1 = $signed(
      {{(FULL_W - 1) {1'b0}}, 1'b1}
  ) <<< (5'd25 - {2'b00, est_scale_e1});

  genvar comp;
  generate
    for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin : g_comp
      localparam LAYER = (comp / 2) % NKR_LAYERS;
      wire signed [SUM_W-1:0] est_sum_f2 = itm_sums_f2[comp*SUM_W+:SUM_W];
      wire [RECIP_W-1:0] est_recip_f2 = itm_recip_f2[LAYER*RECIP_W+:RECIP_W];
      wire signed [SUM_HI_W-1:0] est_sum_hi_f2 = est_sum_f2[SUM_W-1:SUM_LO_W];
      wire signed [SUM_LO_W:0] est_sum_lo_f2 = {1'b0, est_sum_f2[SUM_LO_W-1:0]};
      wire signed [RECIP_HI_W:0] est_recip_hi_f2 = {1'b0, est_recip_f2[RECIP_W-1:RECIP_LO_W]};
      wire signed [RECIP_LO_W:0] est_recip_lo_f2 = {1'b0, est_recip_f2[RECIP_LO_W-1:0]};

      // e1: partial products
      reg signed [HH_PROD_W-1:0] est_hh_e1;
      reg signed [HL_PROD_W-1:0] est_hl_e1;
      reg signed [LH_PROD_W-1:0] est_lh_e1;
      reg signed [LL_PROD_W-1:0] est_ll_e1;

      always @(posedge clk) begin
        est_hh_e1 <= est_sum_hi_f2 * est_recip_hi_f2;
        est_hl_e1 <= est_sum_hi_f2 * est_recip_lo_f2;
        est_lh_e1 <= est_sum_lo_f2 * est_recip_hi_f2;
        est_ll_e1 <= est_sum_lo_f2 * est_recip_lo_f2;
      end

      // e2: full product with the rounding half
      wire signed [FULL_W-1:0] est_hh_wide_e1 = {est_hh_e1, {(SUM_LO_W + RECIP_LO_W) {1'b0}}};
      wire signed [FULL_W-1:0] est_hl_wide_e1 = {
        {(FULL_W - HL_PROD_W - SUM_LO_W) {est_hl_e1[HL_PROD_W-1]}}, est_hl_e1, {SUM_LO_W{1'b0}}
      };
      wire signed [FULL_W-1:0] est_lh_wide_e1 = {
        {(FULL_W - LH_PROD_W - RECIP_LO_W) {est_lh_e1[LH_PROD_W-1]}}, est_lh_e1, {RECIP_LO_W{1'b0}}
      };
      wire signed [FULL_W-1:0] est_ll_wide_e1 = {
        {(FULL_W - LL_PROD_W) {est_ll_e1[LL_PROD_W-1]}}, est_ll_e1
      };
      reg signed [FULL_W-1:0] est_full_e2;

      always @(posedge clk) begin
        est_full_e2 <= est_hh_wide_e1 + est_hl_wide_e1 + est_lh_wide_e1 + est_ll_wide_e1 +
            est_round_e1;
      end

      // e3: shift by s. The low 18 bits are always shifted out, because F
      // is at most 7.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [FULL_W-1:0] est_shifted_e2 = est_full_e2 >>> (5'd26 - {2'b00, est_scale_e2});
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [SHIFTED_W-1:0] est_value_e3;

      always @(posedge clk) begin
        est_value_e3 <= est_shifted_e2[SHIFTED_W-1:0];
      end

      // e4: saturation
      reg [NKR_EST_W-1:0] est_h_q;
      reg est_clamp_q;

      always @(posedge clk) begin
        est_h_q     <= (est_value_e3 > EST_MAX) ? EST_MAX[NKR_EST_W-1:0] :
                       (est_value_e3 < EST_MIN) ? EST_MIN[NKR_EST_W-1:0] :
                       est_value_e3[NKR_EST_W-1:0];
        est_clamp_q <= est_value_e3 > EST_MAX || est_value_e3 < EST_MIN;
      end

      assign est_h_e4[comp*NKR_EST_W+:NKR_EST_W] = est_h_q;
      assign est_clamp_e4[comp] = est_clamp_q;
    end
  endgenerate

  // ==========================================================================
  // Quad assembly and write, e5
  // ==========================================================================
  // Item component (a, l, c) is antenna a of the pair, layer l, I or Q, the
  // same order as a row pair of the write.
  reg [PAIR_W-1:0] est_low_pair_q;

  always @(posedge clk) begin
    if (est_valid_q[3] && !est_half_q[3]) begin
      est_low_pair_q <= est_h_e4;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      che_wr_valid  <= 1'b0;
      che_wr_slot   <= {NKR_WST_SLOT_W{1'b0}};
      che_wr_quad   <= {NKR_QUAD_IDX_W{1'b0}};
      est_sat_valid <= 1'b0;
      est_sat_ctx   <= {CTX_W{1'b0}};
    end else begin
      che_wr_valid  <= est_valid_q[3] && est_half_q[3];
      est_sat_valid <= est_valid_q[3] && est_clamp_e4 != {COMPONENTS{1'b0}};
      est_sat_ctx   <= est_ctx_q[3];
      if (est_valid_q[3] && est_half_q[3]) begin
        che_wr_slot <= est_slot_q[3];
        che_wr_quad <= est_quad_q[3];
      end
    end
  end

  always @(posedge clk) begin
    if (est_valid_q[3] && est_half_q[3]) begin
      che_wr_data <= {est_h_e4, est_low_pair_q};
    end
  end

endmodule
