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
  localparam FULL_W = SUM_W + RECIP_W + 1;
  localparam COMPONENTS = 2 * NKR_LAYERS * 2;
  localparam STAGES = 4;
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

      nkr_che_est_comp u_comp (
          .clk          (clk),
          .comp_sum_f2  (itm_sums_f2[comp*SUM_W+:SUM_W]),
          .comp_recip_f2(itm_recip_f2[LAYER*RECIP_W+:RECIP_W]),
          .comp_round_e1(est_round_e1),
          .comp_scale_e2(est_scale_e2),
          .comp_h_e4    (est_h_e4[comp*NKR_EST_W+:NKR_EST_W]),
          .comp_clamp_e4(est_clamp_e4[comp])
      );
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
