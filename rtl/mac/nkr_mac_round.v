// ============================================================================
// nkr_mac_round.v  Layer shifts, beat sums and weight rounding
// ============================================================================

module nkr_mac_round #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input mac_layer_s4,
    input [NKR_LAYERS*MAC_SUM_W-1:0] mac_sum_re_s4,
    input [NKR_LAYERS*MAC_SUM_W-1:0] mac_sum_im_s4,
    input [NKR_LAYERS*MAC_SHIFT_W-1:0] mac_shift_s4,
    input mac_det_s5,
    input mac_gen_s5,
    input mac_first_s5,
    output [NKR_LAYERS*NKR_PART_W-1:0] mac_acc_re_s6,
    output [NKR_LAYERS*NKR_PART_W-1:0] mac_acc_im_s6,
    output [NKR_LAYERS*NKR_EST_W-1:0] mac_wgt_re_s6,
    output [NKR_LAYERS*NKR_EST_W-1:0] mac_wgt_im_s6,
    output [NKR_LAYERS-1:0] mac_sat_s6
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam MAC_SUM_W = NKR_MU_W + NKR_EST_W + 5;
  localparam MAC_SHIFT_W = NKR_IR_GSH_W;
  localparam MAC_V_W = MAC_SUM_W + 1;

  // rnd(x, s) is formed as floor(2x / 2^s), then halved with its low bit as
  // the carry in, so the shift and the rounding add sit in separate stages.
  genvar layer;
  generate
    for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_layer

      // ----------------------------------------------------------------------
      // Shift
      // ----------------------------------------------------------------------
      wire signed [MAC_V_W-1:0] mac_re_x2_s4 = {mac_sum_re_s4[layer*MAC_SUM_W+:MAC_SUM_W], 1'b0};
      wire signed [MAC_V_W-1:0] mac_im_x2_s4 = {mac_sum_im_s4[layer*MAC_SUM_W+:MAC_SUM_W], 1'b0};
      wire [MAC_SHIFT_W-1:0] mac_shift = mac_shift_s4[layer*MAC_SHIFT_W+:MAC_SHIFT_W];

      reg signed [MAC_V_W-1:0] mac_re_v_s5;
      reg signed [MAC_V_W-1:0] mac_im_v_s5;

      always @(posedge clk) begin
        if (mac_layer_s4) begin
          mac_re_v_s5 <= mac_re_x2_s4 >>> mac_shift;
          mac_im_v_s5 <= mac_im_x2_s4 >>> mac_shift;
        end
      end

      // ----------------------------------------------------------------------
      // Detection, rounded beat sums modulo 2^24
      // ----------------------------------------------------------------------
      reg  [NKR_PART_W-1:0] mac_acc_re_q;
      reg  [NKR_PART_W-1:0] mac_acc_im_q;

      wire [NKR_PART_W-1:0] mac_acc_re_base = mac_first_s5 ? {NKR_PART_W{1'b0}} : mac_acc_re_q;
      wire [NKR_PART_W-1:0] mac_acc_im_base = mac_first_s5 ? {NKR_PART_W{1'b0}} : mac_acc_im_q;
      wire [NKR_PART_W-1:0] mac_re_half = mac_re_v_s5[NKR_PART_W:1];
      wire [NKR_PART_W-1:0] mac_im_half = mac_im_v_s5[NKR_PART_W:1];
      wire [NKR_PART_W-1:0] mac_re_carry = {{(NKR_PART_W - 1) {1'b0}}, mac_re_v_s5[0]};
      wire [NKR_PART_W-1:0] mac_im_carry = {{(NKR_PART_W - 1) {1'b0}}, mac_im_v_s5[0]};

      always @(posedge clk) begin
        if (mac_det_s5) begin
          mac_acc_re_q <= mac_acc_re_base + mac_re_half + mac_re_carry;
          mac_acc_im_q <= mac_acc_im_base + mac_im_half + mac_im_carry;
        end
      end

      assign mac_acc_re_s6[layer*NKR_PART_W+:NKR_PART_W] = mac_acc_re_q;
      assign mac_acc_im_s6[layer*NKR_PART_W+:NKR_PART_W] = mac_acc_im_q;

      // ----------------------------------------------------------------------
      // Weight generation, rounded and saturated to 18 bits
      // ----------------------------------------------------------------------
      wire [NKR_EST_W-1:0] mac_re_wgt;
      wire [NKR_EST_W-1:0] mac_im_wgt;
      wire                 mac_re_sat;
      wire                 mac_im_sat;

      nkr_mac_sat18 #(
          .IN_W(MAC_V_W)
      ) u_re_sat (
          .sat_v    (mac_re_v_s5),
          .sat_value(mac_re_wgt),
          .sat_clamp(mac_re_sat)
      );

      nkr_mac_sat18 #(
          .IN_W(MAC_V_W)
      ) u_im_sat (
          .sat_v    (mac_im_v_s5),
          .sat_value(mac_im_wgt),
          .sat_clamp(mac_im_sat)
      );

      reg [NKR_EST_W-1:0] mac_wgt_re_q;
      reg [NKR_EST_W-1:0] mac_wgt_im_q;
      reg                 mac_sat_q;

      always @(posedge clk) begin
        if (mac_gen_s5) begin
          mac_wgt_re_q <= mac_re_wgt;
          mac_wgt_im_q <= mac_im_wgt;
          mac_sat_q    <= mac_re_sat || mac_im_sat;
        end
      end

      assign mac_wgt_re_s6[layer*NKR_EST_W+:NKR_EST_W] = mac_wgt_re_q;
      assign mac_wgt_im_s6[layer*NKR_EST_W+:NKR_EST_W] = mac_wgt_im_q;
      assign mac_sat_s6[layer]                         = mac_sat_q;
    end
  endgenerate

endmodule
