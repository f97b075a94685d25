// ============================================================================
// nkr_mac_wreg.v  Weight sets, mu holding set and operand select
// ============================================================================

module nkr_mac_wreg #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input wgen_mac_quad_valid,
    input wgen_mac_quad_set,
    input [NKR_QUAD_IDX_W-1:0] wgen_mac_quad_idx,
    input [NKR_QUAD_W-1:0] wgen_mac_quad_data,
    input wgen_mac_meta_valid,
    input wgen_mac_meta_set,
    input [NKR_META_W-1:0] wgen_mac_meta_data,
    input wgen_mac_mu_valid,
    input [MAC_ROW_IDX_W-1:0] wgen_mac_mu_row,
    input [MAC_MU_W-1:0] wgen_mac_mu_data,
    input [MAC_SHIFT_W-1:0] wgen_mac_mu_gsh,
    input mac_gen_s0,
    input mac_set_s0,
    input [NKR_BEAT_IDX_W-1:0] mac_beat_s0,
    output [CMACS*NKR_MU_CW-1:0] mac_wsel_s0,
    output [NKR_LAYERS*MAC_SHIFT_W-1:0] mac_shift_s0,
    input mac_set_s6,
    output [NKR_META_W-1:0] mac_meta_s6
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam MAC_ROW_IDX_W = (NKR_LAYERS > 1) ? $clog2(NKR_LAYERS) : 1;
  localparam MAC_SHIFT_W = NKR_IR_GSH_W;
  localparam MAC_MU_W = NKR_LANES * NKR_MU_CW;
  localparam CMACS = NKR_LAYERS * NKR_LANES;
  localparam SETS = 2;

  // --------------------------------------------------------------------------
  // Weight sets
  // --------------------------------------------------------------------------
  // Each set keeps the weight-store image of one bundle, quad by quad, so a
  // load writes one register per quad.
  wire [SETS*NKR_QUADS*NKR_QUAD_W-1:0] mac_wset;
  wire [          SETS*NKR_META_W-1:0] mac_meta;

  genvar set;
  genvar quad;
  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_set
      for (quad = 0; quad < NKR_QUADS; quad = quad + 1) begin : g_quad
        localparam [NKR_QUAD_IDX_W-1:0] QUAD_ID = quad;
        reg [NKR_QUAD_W-1:0] mac_quad_q;

        always @(posedge clk) begin
          if (wgen_mac_quad_valid && wgen_mac_quad_set == set && wgen_mac_quad_idx == QUAD_ID) begin
            mac_quad_q <= wgen_mac_quad_data;
          end
        end

        assign mac_wset[(set*NKR_QUADS+quad)*NKR_QUAD_W+:NKR_QUAD_W] = mac_quad_q;
      end

      reg [NKR_META_W-1:0] mac_meta_q;

      always @(posedge clk) begin
        if (wgen_mac_meta_valid && wgen_mac_meta_set == set) begin
          mac_meta_q <= wgen_mac_meta_data;
        end
      end

      assign mac_meta[set*NKR_META_W+:NKR_META_W] = mac_meta_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // mu holding set
  // --------------------------------------------------------------------------
  wire [NKR_LAYERS*MAC_MU_W-1:0] mac_mu;
  wire [NKR_LAYERS*MAC_SHIFT_W-1:0] mac_gsh;

  genvar layer;
  generate
    for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_mu
      localparam [MAC_ROW_IDX_W-1:0] ROW_ID = layer;
      reg [   MAC_MU_W-1:0] mac_mu_q;
      reg [MAC_SHIFT_W-1:0] mac_gsh_q;

      always @(posedge clk) begin
        if (wgen_mac_mu_valid && wgen_mac_mu_row == ROW_ID) begin
          mac_mu_q  <= wgen_mac_mu_data;
          mac_gsh_q <= wgen_mac_mu_gsh;
        end
      end

      assign mac_mu[layer*MAC_MU_W+:MAC_MU_W]        = mac_mu_q;
      assign mac_gsh[layer*MAC_SHIFT_W+:MAC_SHIFT_W] = mac_gsh_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Operand select
  // --------------------------------------------------------------------------
  reg [NKR_BEATS-1:0] mac_beat_hot_s0;
  integer beat_idx;

  always @(*) begin
    for (beat_idx = 0; beat_idx < NKR_BEATS; beat_idx = beat_idx + 1) begin
      mac_beat_hot_s0[beat_idx] = mac_beat_s0 == beat_idx[NKR_BEAT_IDX_W-1:0];
    end
  end

  genvar lane;
  generate
    for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_layer
      for (lane = 0; lane < NKR_LANES; lane = lane + 1) begin : g_lane
        localparam ROW_OFS = (lane % 4) * NKR_ROW_W + layer * NKR_WORD_W;
        reg [NKR_WORD_W-1:0] mac_pick;
        integer beat;

        always @(*) begin
          mac_pick = {NKR_WORD_W{1'b0}};
          for (beat = 0; beat < NKR_BEATS; beat = beat + 1) begin
            mac_pick = mac_pick | ({NKR_WORD_W{mac_beat_hot_s0[beat]}} & (mac_set_s0
                ? mac_wset[((NKR_QUADS+4*beat+lane/4)*NKR_QUAD_W+ROW_OFS)+:NKR_WORD_W]
                : mac_wset[((4*beat+lane/4)*NKR_QUAD_W+ROW_OFS)+:NKR_WORD_W]));
          end
        end

        // Weight sign-extended to the mu width
        wire [NKR_MU_CW-1:0] mac_pick_wide = {
          {(NKR_MU_W - NKR_EST_W) {mac_pick[NKR_WORD_W-1]}},
          mac_pick[NKR_WORD_W-1:NKR_EST_W],
          {(NKR_MU_W - NKR_EST_W) {mac_pick[NKR_EST_W-1]}},
          mac_pick[NKR_EST_W-1:0]
        };

        assign mac_wsel_s0[(layer*NKR_LANES+lane)*NKR_MU_CW+:NKR_MU_CW] = mac_gen_s0
            ? mac_mu[layer*MAC_MU_W+lane*NKR_MU_CW+:NKR_MU_CW] : mac_pick_wide;
      end

      localparam WSH_OFS = layer * NKR_MT_LAYER_W + NKR_MT_WSH_LSB;
      wire [NKR_IR_WSH_W-1:0] mac_wsh = mac_set_s0 ? mac_meta[NKR_META_W+WSH_OFS+:NKR_IR_WSH_W]
                                                   : mac_meta[WSH_OFS+:NKR_IR_WSH_W];

      assign mac_shift_s0[layer*MAC_SHIFT_W+:MAC_SHIFT_W] = mac_gen_s0
          ? mac_gsh[layer*MAC_SHIFT_W+:MAC_SHIFT_W] : {1'b0, mac_wsh};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Metadata of the set at the output
  // --------------------------------------------------------------------------
  assign mac_meta_s6 = mac_set_s6 ? mac_meta[NKR_META_W+:NKR_META_W] : mac_meta[0+:NKR_META_W];

endmodule
