// ============================================================================
// nkr_mac_array.v  Complex multipliers with layer and lane trees
// ============================================================================

module nkr_mac_array #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input mac_v_s0,
    input mac_dl_s0,
    input mac_zero_s0,
    input [CMACS*NKR_MU_CW-1:0] mac_wsel_s0,
    input [NKR_LANES*NKR_WORD_W-1:0] mac_op_s0,
    input mac_v_s1,
    input mac_layer_s2,
    input mac_dl_s2,
    input mac_layer_s3,
    input mac_dl_s3,
    output [NKR_LAYERS*MAC_LSUM_W-1:0] mac_layer_re_s4,
    output [NKR_LAYERS*MAC_LSUM_W-1:0] mac_layer_im_s4,
    output [NKR_LANES*MAC_SUM_W-1:0] mac_lane_re_s4,
    output [NKR_LANES*MAC_SUM_W-1:0] mac_lane_im_s4
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam MAC_W_W = NKR_MU_W;
  localparam MAC_OP_W = NKR_EST_W;
  localparam MAC_PROD_W = MAC_W_W + MAC_OP_W;
  localparam MAC_LSUM_W = MAC_PROD_W + 5;

  // Precoding uses 18-bit weights only, so its products fit 36 bits
  localparam MAC_DL_PROD_W = 2 * NKR_EST_W;
  localparam MAC_SUM_W = MAC_DL_PROD_W + 5;
  localparam CMACS = NKR_LAYERS * NKR_LANES;

  // --------------------------------------------------------------------------
  // Operands and products
  // --------------------------------------------------------------------------
  // Every CMAC keeps its own operand pair so the multiply stage starts from
  // local flops with no select in front of it.
  wire [CMACS*MAC_PROD_W-1:0] mac_prod_rr_s2;
  wire [CMACS*MAC_PROD_W-1:0] mac_prod_ii_s2;
  wire [CMACS*MAC_PROD_W-1:0] mac_prod_ri_s2;
  wire [CMACS*MAC_PROD_W-1:0] mac_prod_ir_s2;

  genvar layer;
  genvar lane;
  generate
    for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_layer
      for (lane = 0; lane < NKR_LANES; lane = lane + 1) begin : g_lane
        localparam CMAC = layer * NKR_LANES + lane;

        reg [ NKR_MU_CW-1:0] mac_w_s1;
        reg [NKR_WORD_W-1:0] mac_d_s1;

        always @(posedge clk) begin
          if (mac_v_s0) begin
            mac_w_s1 <= mac_zero_s0 ? {NKR_MU_CW{1'b0}} : mac_wsel_s0[CMAC*NKR_MU_CW+:NKR_MU_CW];
            mac_d_s1 <= mac_dl_s0 ? mac_op_s0[layer*NKR_WORD_W+:NKR_WORD_W]
                                  : mac_op_s0[lane*NKR_WORD_W+:NKR_WORD_W];
          end
        end

        wire [MAC_PROD_W-1:0] mac_rr_s2;
        wire [MAC_PROD_W-1:0] mac_ii_s2;
        wire [MAC_PROD_W-1:0] mac_ri_s2;
        wire [MAC_PROD_W-1:0] mac_ir_s2;

        nkr_mac_cmac u_cmac (
            .clk       (clk),
            .cmac_v_s1 (mac_v_s1),
            .cmac_w_s1 (mac_w_s1),
            .cmac_d_s1 (mac_d_s1),
            .cmac_rr_s2(mac_rr_s2),
            .cmac_ii_s2(mac_ii_s2),
            .cmac_ri_s2(mac_ri_s2),
            .cmac_ir_s2(mac_ir_s2)
        );

        assign mac_prod_rr_s2[CMAC*MAC_PROD_W+:MAC_PROD_W] = mac_rr_s2;
        assign mac_prod_ii_s2[CMAC*MAC_PROD_W+:MAC_PROD_W] = mac_ii_s2;
        assign mac_prod_ri_s2[CMAC*MAC_PROD_W+:MAC_PROD_W] = mac_ri_s2;
        assign mac_prod_ir_s2[CMAC*MAC_PROD_W+:MAC_PROD_W] = mac_ir_s2;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Layer trees, sum over the lanes of a layer
  // --------------------------------------------------------------------------
  // The imaginary products enter the real sum inverted, and the ones that
  // complete their negation enter as one constant term.
  localparam LAYER_RE_TERMS = 2 * NKR_LANES + 1;
  localparam LAYER_IM_TERMS = 2 * NKR_LANES;
  localparam integer LAYER_NEG_COUNT = NKR_LANES;
  localparam [MAC_LSUM_W-1:0] LAYER_NEG_ONES = {{(MAC_LSUM_W - 32) {1'b0}}, LAYER_NEG_COUNT[31:0]};

  generate
    for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_layer_tree
      wire [LAYER_RE_TERMS*MAC_LSUM_W-1:0] mac_re_terms_s2;
      wire [LAYER_IM_TERMS*MAC_LSUM_W-1:0] mac_im_terms_s2;

      for (lane = 0; lane < NKR_LANES; lane = lane + 1) begin : g_term
        localparam CMAC = layer * NKR_LANES + lane;
        wire [MAC_PROD_W-1:0] mac_rr = mac_prod_rr_s2[CMAC*MAC_PROD_W+:MAC_PROD_W];
        wire [MAC_PROD_W-1:0] mac_ii = mac_prod_ii_s2[CMAC*MAC_PROD_W+:MAC_PROD_W];
        wire [MAC_PROD_W-1:0] mac_ri = mac_prod_ri_s2[CMAC*MAC_PROD_W+:MAC_PROD_W];
        wire [MAC_PROD_W-1:0] mac_ir = mac_prod_ir_s2[CMAC*MAC_PROD_W+:MAC_PROD_W];

        assign mac_re_terms_s2[(2*lane)*MAC_LSUM_W+:MAC_LSUM_W] = {
          {(MAC_LSUM_W - MAC_PROD_W) {mac_rr[MAC_PROD_W-1]}}, mac_rr
        };
        assign mac_re_terms_s2[(2*lane+1)*MAC_LSUM_W+:MAC_LSUM_W] = ~{
          {(MAC_LSUM_W - MAC_PROD_W) {mac_ii[MAC_PROD_W-1]}}, mac_ii
        };
        assign mac_im_terms_s2[(2*lane)*MAC_LSUM_W+:MAC_LSUM_W] = {
          {(MAC_LSUM_W - MAC_PROD_W) {mac_ri[MAC_PROD_W-1]}}, mac_ri
        };
        assign mac_im_terms_s2[(2*lane+1)*MAC_LSUM_W+:MAC_LSUM_W] = {
          {(MAC_LSUM_W - MAC_PROD_W) {mac_ir[MAC_PROD_W-1]}}, mac_ir
        };
      end

      assign mac_re_terms_s2[(2*NKR_LANES)*MAC_LSUM_W+:MAC_LSUM_W] = LAYER_NEG_ONES;

      wire [MAC_LSUM_W-1:0] mac_re_save_s2;
      wire [MAC_LSUM_W-1:0] mac_re_carry_s2;
      wire [MAC_LSUM_W-1:0] mac_im_save_s2;
      wire [MAC_LSUM_W-1:0] mac_im_carry_s2;

      nkr_mac_csa #(
          .TERMS(LAYER_RE_TERMS),
          .WIDTH(MAC_LSUM_W)
      ) u_re_csa (
          .csa_terms(mac_re_terms_s2),
          .csa_sum  (mac_re_save_s2),
          .csa_carry(mac_re_carry_s2)
      );

      nkr_mac_csa #(
          .TERMS(LAYER_IM_TERMS),
          .WIDTH(MAC_LSUM_W)
      ) u_im_csa (
          .csa_terms(mac_im_terms_s2),
          .csa_sum  (mac_im_save_s2),
          .csa_carry(mac_im_carry_s2)
      );

      // Carry-save pair
      reg [MAC_LSUM_W-1:0] mac_re_save_s3;
      reg [MAC_LSUM_W-1:0] mac_re_carry_s3;
      reg [MAC_LSUM_W-1:0] mac_im_save_s3;
      reg [MAC_LSUM_W-1:0] mac_im_carry_s3;

      always @(posedge clk) begin
        if (mac_layer_s2) begin
          mac_re_save_s3  <= mac_re_save_s2;
          mac_re_carry_s3 <= mac_re_carry_s2;
          mac_im_save_s3  <= mac_im_save_s2;
          mac_im_carry_s3 <= mac_im_carry_s2;
        end
      end

      // Carry-propagate add
      reg [MAC_LSUM_W-1:0] mac_re_s4;
      reg [MAC_LSUM_W-1:0] mac_im_s4;

      always @(posedge clk) begin
        if (mac_layer_s3) begin
          mac_re_s4 <= mac_re_save_s3 + mac_re_carry_s3;
          mac_im_s4 <= mac_im_save_s3 + mac_im_carry_s3;
        end
      end

      assign mac_layer_re_s4[layer*MAC_LSUM_W+:MAC_LSUM_W] = mac_re_s4;
      assign mac_layer_im_s4[layer*MAC_LSUM_W+:MAC_LSUM_W] = mac_im_s4;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Lane trees, sum over the layers of a lane (precoding)
  // --------------------------------------------------------------------------
  localparam LANE_RE_TERMS = 2 * NKR_LAYERS + 1;
  localparam LANE_IM_TERMS = 2 * NKR_LAYERS;
  localparam integer LANE_NEG_COUNT = NKR_LAYERS;
  localparam [MAC_SUM_W-1:0] LANE_NEG_ONES = {{(MAC_SUM_W - 32) {1'b0}}, LANE_NEG_COUNT[31:0]};

  generate
    for (lane = 0; lane < NKR_LANES; lane = lane + 1) begin : g_lane_tree
      wire [LANE_RE_TERMS*MAC_SUM_W-1:0] mac_re_terms_s2;
      wire [LANE_IM_TERMS*MAC_SUM_W-1:0] mac_im_terms_s2;

      for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_term
        localparam CMAC = layer * NKR_LANES + lane;
        wire [MAC_DL_PROD_W-1:0] mac_rr = mac_prod_rr_s2[CMAC*MAC_PROD_W+:MAC_DL_PROD_W];
        wire [MAC_DL_PROD_W-1:0] mac_ii = mac_prod_ii_s2[CMAC*MAC_PROD_W+:MAC_DL_PROD_W];
        wire [MAC_DL_PROD_W-1:0] mac_ri = mac_prod_ri_s2[CMAC*MAC_PROD_W+:MAC_DL_PROD_W];
        wire [MAC_DL_PROD_W-1:0] mac_ir = mac_prod_ir_s2[CMAC*MAC_PROD_W+:MAC_DL_PROD_W];

        assign mac_re_terms_s2[(2*layer)*MAC_SUM_W+:MAC_SUM_W] = {
          {(MAC_SUM_W - MAC_DL_PROD_W) {mac_rr[MAC_DL_PROD_W-1]}}, mac_rr
        };
        assign mac_re_terms_s2[(2*layer+1)*MAC_SUM_W+:MAC_SUM_W] = ~{
          {(MAC_SUM_W - MAC_DL_PROD_W) {mac_ii[MAC_DL_PROD_W-1]}}, mac_ii
        };
        assign mac_im_terms_s2[(2*layer)*MAC_SUM_W+:MAC_SUM_W] = {
          {(MAC_SUM_W - MAC_DL_PROD_W) {mac_ri[MAC_DL_PROD_W-1]}}, mac_ri
        };
        assign mac_im_terms_s2[(2*layer+1)*MAC_SUM_W+:MAC_SUM_W] = {
          {(MAC_SUM_W - MAC_DL_PROD_W) {mac_ir[MAC_DL_PROD_W-1]}}, mac_ir
        };
      end

      assign mac_re_terms_s2[(2*NKR_LAYERS)*MAC_SUM_W+:MAC_SUM_W] = LANE_NEG_ONES;

      wire [MAC_SUM_W-1:0] mac_re_save_s2;
      wire [MAC_SUM_W-1:0] mac_re_carry_s2;
      wire [MAC_SUM_W-1:0] mac_im_save_s2;
      wire [MAC_SUM_W-1:0] mac_im_carry_s2;

      nkr_mac_csa #(
          .TERMS(LANE_RE_TERMS),
          .WIDTH(MAC_SUM_W)
      ) u_re_csa (
          .csa_terms(mac_re_terms_s2),
          .csa_sum  (mac_re_save_s2),
          .csa_carry(mac_re_carry_s2)
      );

      nkr_mac_csa #(
          .TERMS(LANE_IM_TERMS),
          .WIDTH(MAC_SUM_W)
      ) u_im_csa (
          .csa_terms(mac_im_terms_s2),
          .csa_sum  (mac_im_save_s2),
          .csa_carry(mac_im_carry_s2)
      );

      // Carry-save pair
      reg [MAC_SUM_W-1:0] mac_re_save_s3;
      reg [MAC_SUM_W-1:0] mac_re_carry_s3;
      reg [MAC_SUM_W-1:0] mac_im_save_s3;
      reg [MAC_SUM_W-1:0] mac_im_carry_s3;

      always @(posedge clk) begin
        if (mac_dl_s2) begin
          mac_re_save_s3  <= mac_re_save_s2;
          mac_re_carry_s3 <= mac_re_carry_s2;
          mac_im_save_s3  <= mac_im_save_s2;
          mac_im_carry_s3 <= mac_im_carry_s2;
        end
      end

      // Carry-propagate add
      reg [MAC_SUM_W-1:0] mac_re_s4;
      reg [MAC_SUM_W-1:0] mac_im_s4;

      always @(posedge clk) begin
        if (mac_dl_s3) begin
          mac_re_s4 <= mac_re_save_s3 + mac_re_carry_s3;
          mac_im_s4 <= mac_im_save_s3 + mac_im_carry_s3;
        end
      end

      assign mac_lane_re_s4[lane*MAC_SUM_W+:MAC_SUM_W] = mac_re_s4;
      assign mac_lane_im_s4[lane*MAC_SUM_W+:MAC_SUM_W] = mac_im_s4;
    end
  endgenerate

endmodule
