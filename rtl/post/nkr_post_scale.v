// ============================================================================
// nkr_post_scale.v  Bias removal, block exponent and output beat
// ============================================================================

module nkr_post_scale #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,

    // Merged RE
    input                  post_mrg_valid,
    input [    PART_W-1:0] post_mrg_part,
    input [ NKR_TAG_W-1:0] post_mrg_tag,
    input [NKR_FLAG_W-1:0] post_mrg_flags,
    input [    SIDE_W-1:0] post_mrg_side,

    // Output beat
    output                         post_out_valid,
    output [       NKR_BEAT_W-1:0] post_out_data,
    output [NKR_UL_OUT_USER_W-1:0] post_out_user,
    output                         post_out_last
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Widths and side fields
  // --------------------------------------------------------------------------
  localparam PART_W = NKR_PART_CW * NKR_LAYERS;
  localparam SIDE_W = NKR_K_W + 2 * NKR_PRB_W + (NKR_SCALE_W + NKR_UF16_W) * NKR_LAYERS +
      NKR_UF16_W;
  localparam SIDE_FIRST_LSB = NKR_K_W;
  localparam SIDE_COUNT_LSB = NKR_K_W + NKR_PRB_W;
  localparam SIDE_BIAS_LSB = NKR_K_W + 2 * NKR_PRB_W;
  localparam SIDE_SINR_LSB = SIDE_BIAS_LSB + NKR_SCALE_W * NKR_LAYERS;
  localparam SIDE_NOISE_LSB = SIDE_SINR_LSB + NKR_UF16_W * NKR_LAYERS;

  localparam COMPS = 2 * NKR_LAYERS;
  localparam MAG_W = 41;  // |q| = |P| * m < 2^41
  localparam BITLEN_W = 6;
  localparam EXP_W = 5;  // a layer exponent before the clamp to 15
  localparam SHIFT_W = 7;  // E + 2 + e, at most 80
  localparam GROUPS = NKR_LAYERS / 4;
  localparam SINR_W = NKR_UF16_W * NKR_LAYERS;
  localparam OUT_SINR_W = NKR_UL_OUT_USER_W - NKR_UOUT_SINR_LSB;

  // An RE without usable partials is output as zeros with E = 0.
  localparam [NKR_FLAG_W-1:0] ZERO_MASK = (16'd1 << NKR_FL_NO_WEIGHTS) |
      (16'd1 << NKR_FL_INVALID) | (16'd1 << NKR_FL_GEN_MISM) | (16'd1 << NKR_FL_FRAMING) |
      (16'd1 << NKR_FL_MERGE_TO) | (16'd1 << NKR_FL_RANGE);
  localparam [NKR_FLAG_W-1:0] OUT_SAT_FLAG = 16'd1 << NKR_FL_OUT_SAT;

  // --------------------------------------------------------------------------
  // Valid pipe
  // --------------------------------------------------------------------------
  // Stage 1 takes |P| and the sign, stage 2 the product |q| = |P| * m, stage 3
  // the bit length and the rounding input, stages 4 and 5 the block exponent,
  // stage 6 the shift, stage 7 shifts, stage 8 rounds and clamps, stage 9
  // restores the sign.
  localparam STAGES = 9;

  reg [STAGES:1] scl_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scl_valid_q <= {STAGES{1'b0}};
    end else begin
      scl_valid_q <= {scl_valid_q[STAGES-1:1], post_mrg_valid};
    end
  end

  wire scl_v0 = post_mrg_valid;
  wire scl_v1 = scl_valid_q[1];
  wire scl_v2 = scl_valid_q[2];
  wire scl_v3 = scl_valid_q[3];
  wire scl_v4 = scl_valid_q[4];
  wire scl_v5 = scl_valid_q[5];
  wire scl_v6 = scl_valid_q[6];
  wire scl_v7 = scl_valid_q[7];
  wire scl_v8 = scl_valid_q[8];

  // --------------------------------------------------------------------------
  // RE fields along the pipe
  // --------------------------------------------------------------------------
  localparam CARRY_W = NKR_TAG_W + NKR_FLAG_W + NKR_UF16_W + SINR_W;

  wire [NKR_K_W-1:0] scl_k_s0 = post_mrg_side[NKR_K_W-1:0];
  wire scl_zero_s0 = |(post_mrg_flags & ZERO_MASK);

  // Layers at or above K and zeroed REs take no part; their SINR reads zero.
  wire [NKR_LAYERS-1:0] scl_active_s0;
  wire [SINR_W-1:0] scl_sinr_s0;

  genvar layer;
  generate
    for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_active
      localparam [NKR_K_W-1:0] LAYER_ID = layer;
      assign scl_active_s0[layer] = LAYER_ID < scl_k_s0 && !scl_zero_s0;
      assign scl_sinr_s0[NKR_UF16_W*layer+:NKR_UF16_W] = (LAYER_ID < scl_k_s0) ?
          post_mrg_side[SIDE_SINR_LSB+NKR_UF16_W*layer+:NKR_UF16_W] : {NKR_UF16_W{1'b0}};
    end
  endgenerate

  // Tag, flags, noise and SINR ride along unchanged, stage s at slice s - 1.
  reg [CARRY_W*STAGES-1:0] scl_carry_q;
  integer carry_index;

  always @(posedge clk) begin
    if (scl_v0) begin
      scl_carry_q[CARRY_W-1:0] <= {
        scl_sinr_s0, post_mrg_side[SIDE_NOISE_LSB+:NKR_UF16_W], post_mrg_flags, post_mrg_tag
      };
    end
    for (carry_index = 1; carry_index < STAGES; carry_index = carry_index + 1) begin
      if (scl_valid_q[carry_index]) begin
        scl_carry_q[CARRY_W*carry_index+:CARRY_W] <= scl_carry_q[CARRY_W*(carry_index-1)+:CARRY_W];
      end
    end
  end

  // Last subcarrier of the active range: sc + 1 == 12 * (first + count)
  reg [NKR_PRB_W:0] scl_range_end_s1;
  reg [NKR_SC_W:0] scl_sc_next_s1;
  reg [NKR_SC_W+1:0] scl_sc_end_s2;
  reg [NKR_SC_W:0] scl_sc_next_s2;
  reg [STAGES:3] scl_last_q;
  integer last_index;

  always @(posedge clk) begin
    if (scl_v0) begin
      scl_range_end_s1 <= {1'b0, post_mrg_side[SIDE_FIRST_LSB+:NKR_PRB_W]} +
          {1'b0, post_mrg_side[SIDE_COUNT_LSB+:NKR_PRB_W]};
      scl_sc_next_s1 <= {1'b0, post_mrg_tag[NKR_TAG_SC_LSB+:NKR_SC_W]} + 1'b1;
    end
    if (scl_v1) begin
      scl_sc_end_s2  <= {scl_range_end_s1, 3'b000} + {1'b0, scl_range_end_s1, 2'b00};
      scl_sc_next_s2 <= scl_sc_next_s1;
    end
    if (scl_v2) begin
      scl_last_q[3] <= {1'b0, scl_sc_next_s2} == scl_sc_end_s2;
    end
    for (last_index = 4; last_index <= STAGES; last_index = last_index + 1) begin
      if (scl_valid_q[last_index-1]) begin
        scl_last_q[last_index] <= scl_last_q[last_index-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Per-layer bias reciprocal m * 2^-e
  // --------------------------------------------------------------------------
  localparam EXP_STAGES = 5;

  wire [NKR_SCALE_MANT_W-1:0] scl_mant_s1[0:NKR_LAYERS-1];
  wire [ NKR_SCALE_EXP_W-1:0] scl_bexp_s3[0:NKR_LAYERS-1];
  wire [ NKR_SCALE_EXP_W-1:0] scl_bexp_s5[0:NKR_LAYERS-1];

  generate
    for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_bias
      wire [NKR_SCALE_W-1:0] bias_s0 = post_mrg_side[SIDE_BIAS_LSB+NKR_SCALE_W*layer+:NKR_SCALE_W];

      reg [NKR_SCALE_MANT_W-1:0] mant_s1;
      reg [NKR_SCALE_EXP_W*EXP_STAGES-1:0] exp_q;
      integer exp_index;

      always @(posedge clk) begin
        if (scl_v0) begin
          mant_s1 <= bias_s0[NKR_SCALE_MANT_W-1:0];
          exp_q[NKR_SCALE_EXP_W-1:0] <= bias_s0[NKR_SCALE_W-1:NKR_SCALE_MANT_W];
        end
        for (exp_index = 1; exp_index < EXP_STAGES; exp_index = exp_index + 1) begin
          if (scl_valid_q[exp_index]) begin
            exp_q[NKR_SCALE_EXP_W*exp_index+:NKR_SCALE_EXP_W] <=
                exp_q[NKR_SCALE_EXP_W*(exp_index-1)+:NKR_SCALE_EXP_W];
          end
        end
      end

      assign scl_mant_s1[layer] = mant_s1;
      assign scl_bexp_s3[layer] = exp_q[NKR_SCALE_EXP_W*2+:NKR_SCALE_EXP_W];
      assign scl_bexp_s5[layer] = exp_q[NKR_SCALE_EXP_W*4+:NKR_SCALE_EXP_W];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Block exponent
  // --------------------------------------------------------------------------
  // n_l is the bit length of the larger of |I| and |Q|, E_l = max(0, n_l -
  // e_l - 18), E = min(15, max E_l). Inactive layers have |q| = 0.
  wire [MAG_W-1:0] scl_mag_s2[0:COMPS-1];
  wire [EXP_W-1:0] scl_layer_exp_s3[0:NKR_LAYERS-1];
  wire [EXP_W-1:0] scl_group_s4[0:GROUPS-1];
  reg [NKR_UOUT_EXP_W*(STAGES-4)-1:0] scl_block_exp_q;

  localparam [BITLEN_W-1:0] MAG_BITS = MAG_W;
  localparam [7:0] EXP_OFFSET = 8'd18;
  localparam [EXP_W-1:0] EXP_LIMIT = 5'd15;

  generate
    for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_bitlen
      wire [BITLEN_W-1:0] zeros_s2;
      wire zero_s2;
      reg [BITLEN_W-1:0] bitlen_s3;

      nkr_lzc #(
          .WIDTH  (MAG_W),
          .COUNT_W(BITLEN_W)
      ) u_lzc (
          .value(scl_mag_s2[2*layer] | scl_mag_s2[2*layer+1]),
          .count(zeros_s2),
          .zero (zero_s2)
      );

      always @(posedge clk) begin
        if (scl_v2) begin
          bitlen_s3 <= zero_s2 ? {BITLEN_W{1'b0}} : MAG_BITS - zeros_s2;
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */
      // Bits 6:5 stay zero for the largest excess, 41 - 18
      wire [7:0] excess_s3 = {2'b00, bitlen_s3} - {2'b00, scl_bexp_s3[layer]} - EXP_OFFSET;
      /* verilator lint_on UNUSEDSIGNAL */
      assign scl_layer_exp_s3[layer] = excess_s3[7] ? {EXP_W{1'b0}} : excess_s3[EXP_W-1:0];
    end

    genvar group;
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      wire [EXP_W-1:0] max01 = (scl_layer_exp_s3[4*group] > scl_layer_exp_s3[4*group+1]) ?
          scl_layer_exp_s3[4*group] : scl_layer_exp_s3[4*group+1];
      wire [EXP_W-1:0] max23 = (scl_layer_exp_s3[4*group+2] > scl_layer_exp_s3[4*group+3]) ?
          scl_layer_exp_s3[4*group+2] : scl_layer_exp_s3[4*group+3];
      reg [EXP_W-1:0] max_s4;

      always @(posedge clk) begin
        if (scl_v3) begin
          max_s4 <= (max01 > max23) ? max01 : max23;
        end
      end

      assign scl_group_s4[group] = max_s4;
    end
  endgenerate

  reg [EXP_W-1:0] scl_max_s4;
  integer group_index;

  always @(*) begin
    scl_max_s4 = {EXP_W{1'b0}};
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      if (scl_group_s4[group_index] > scl_max_s4) begin
        scl_max_s4 = scl_group_s4[group_index];
      end
    end
  end

  // Stage s holds E from stage 5 on, at slice s - 5
  integer exp_stage;

  always @(posedge clk) begin
    if (scl_v4) begin
      scl_block_exp_q[NKR_UOUT_EXP_W-1:0] <= (scl_max_s4 > EXP_LIMIT) ?
          EXP_LIMIT[NKR_UOUT_EXP_W-1:0] : scl_max_s4[NKR_UOUT_EXP_W-1:0];
    end
    for (exp_stage = 6; exp_stage <= STAGES; exp_stage = exp_stage + 1) begin
      if (scl_valid_q[exp_stage-1]) begin
        scl_block_exp_q[NKR_UOUT_EXP_W*(exp_stage-5)+:NKR_UOUT_EXP_W] <=
            scl_block_exp_q[NKR_UOUT_EXP_W*(exp_stage-6)+:NKR_UOUT_EXP_W];
      end
    end
  end

  wire [NKR_UOUT_EXP_W-1:0] scl_block_exp_s5 = scl_block_exp_q[NKR_UOUT_EXP_W-1:0];
  wire [NKR_UOUT_EXP_W-1:0] scl_block_exp_s9 = scl_block_exp_q[NKR_UOUT_EXP_W*(STAGES-5)+:
      NKR_UOUT_EXP_W];

  // --------------------------------------------------------------------------
  // Per-component datapath
  // --------------------------------------------------------------------------
  // Stage 3 takes |q| - 1 of a negative q as the rounding input, which turns
  // round half up of q into round half up of a magnitude. The input waits in
  // stages 4 to 6 while the exponent forms. Shifts of 41 or more give zero.
  localparam [SHIFT_W-1:0] SHIFT_OFFSET = 7'd2;
  localparam [NKR_SAMPLE_W-2:0] MAG_MAX = {(NKR_SAMPLE_W - 1) {1'b1}};

  wire [NKR_SAMPLE_W-1:0] scl_out_s9[0:COMPS-1];
  wire [COMPS-1:0] scl_sat_s9;

  genvar comp;
  generate
    for (comp = 0; comp < COMPS; comp = comp + 1) begin : g_comp
      localparam LAYER = comp / 2;

      wire signed [NKR_PART_W-1:0] part_s0 = post_mrg_part[NKR_PART_W*comp+:NKR_PART_W];
      wire [NKR_SCALE_MANT_W-1:0] mant_s0 = post_mrg_side[SIDE_BIAS_LSB+NKR_SCALE_W*LAYER+:
          NKR_SCALE_MANT_W];

      reg [STAGES:1] sign_q;
      reg [NKR_PART_W-1:0] mag_s1;
      reg [MAG_W-1:0] mag_s2;
      reg [MAG_W-1:0] round_in_s3;
      reg [MAG_W-1:0] round_in_s4;
      reg [MAG_W-1:0] round_in_s5;
      reg [MAG_W-1:0] round_in_s6;
      reg [SHIFT_W-1:0] shift_s6;
      reg [MAG_W-1:0] shifted_s7;
      reg [NKR_SAMPLE_W-2:0] mag_s8;
      reg sat_s8;
      reg [NKR_SAMPLE_W-1:0] out_s9;
      reg sat_s9;
      integer sign_index;

      // |P| <= 2^23, so the product of the 24-bit magnitude and the 18-bit
      // mantissa fits 41 bits.
      wire [MAG_W-1:0] mag_ext_s1 = {{(MAG_W - NKR_PART_W) {1'b0}}, mag_s1};
      wire [MAG_W-1:0] mant_ext_s1 = {{(MAG_W - NKR_SCALE_MANT_W) {1'b0}}, scl_mant_s1[LAYER]};

      always @(posedge clk) begin
        if (scl_v0) begin
          mag_s1 <= !scl_active_s0[LAYER] ? {NKR_PART_W{1'b0}} :
              part_s0[NKR_PART_W-1] ? -part_s0 : part_s0;
          sign_q[1] <= scl_active_s0[LAYER] && part_s0[NKR_PART_W-1] &&
              mant_s0 != {NKR_SCALE_MANT_W{1'b0}};
        end
        for (sign_index = 2; sign_index <= STAGES; sign_index = sign_index + 1) begin
          if (scl_valid_q[sign_index-1]) begin
            sign_q[sign_index] <= sign_q[sign_index-1];
          end
        end
        if (scl_v1) begin
          mag_s2 <= mag_ext_s1 * mant_ext_s1;
        end
        if (scl_v2) begin
          round_in_s3 <= mag_s2 - {{(MAG_W - 1) {1'b0}}, sign_q[2]};
        end
        if (scl_v3) begin
          round_in_s4 <= round_in_s3;
        end
        if (scl_v4) begin
          round_in_s5 <= round_in_s4;
        end
        if (scl_v5) begin
          round_in_s6 <= round_in_s5;
          shift_s6 <= {3'b000, scl_block_exp_s5} + {1'b0, scl_bexp_s5[LAYER]} + SHIFT_OFFSET;
        end
        if (scl_v6) begin
          shifted_s7 <= round_in_s6 >> shift_s6;
        end
        if (scl_v7) begin
          if (shifted_s7[MAG_W-1:NKR_SAMPLE_W] != {(MAG_W - NKR_SAMPLE_W) {1'b0}} ||
              (shifted_s7[NKR_SAMPLE_W-1:1] == MAG_MAX && shifted_s7[0])) begin
            mag_s8 <= MAG_MAX;
            sat_s8 <= 1'b1;
          end else begin
            mag_s8 <= shifted_s7[NKR_SAMPLE_W-1:1] + {{(NKR_SAMPLE_W - 2) {1'b0}}, shifted_s7[0]};
            sat_s8 <= 1'b0;
          end
        end
        if (scl_v8) begin
          out_s9 <= sign_q[8] ? -{1'b0, mag_s8} : {1'b0, mag_s8};
          sat_s9 <= sat_s8;
        end
      end

      assign scl_mag_s2[comp] = mag_s2;
      assign scl_out_s9[comp] = out_s9;
      assign scl_sat_s9[comp] = sat_s9;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Output beat
  // --------------------------------------------------------------------------
  wire [NKR_BEAT_W-1:0] scl_data_s9;
  wire [OUT_SINR_W-1:0] scl_sinr_s9;
  wire [CARRY_W-1:0] scl_carry_s9 = scl_carry_q[CARRY_W*(STAGES-1)+:CARRY_W];
  wire [NKR_TAG_W-1:0] scl_tag_s9 = scl_carry_s9[NKR_TAG_W-1:0];
  wire [NKR_FLAG_W-1:0] scl_in_flags_s9 = scl_carry_s9[NKR_TAG_W+:NKR_FLAG_W];
  wire [NKR_UF16_W-1:0] scl_noise_s9 = scl_carry_s9[NKR_TAG_W+NKR_FLAG_W+:NKR_UF16_W];
  wire [SINR_W-1:0] scl_layer_sinr_s9 = scl_carry_s9[CARRY_W-1-:SINR_W];

  generate
    for (layer = 0; layer < NKR_MAX_LAYERS; layer = layer + 1) begin : g_out
      if (layer < NKR_LAYERS) begin : g_used
        assign scl_data_s9[NKR_CSAMPLE_W*layer+:NKR_CSAMPLE_W] = {
          scl_out_s9[2*layer+1], scl_out_s9[2*layer]
        };
      end else begin : g_spare
        assign scl_data_s9[NKR_CSAMPLE_W*layer+:NKR_CSAMPLE_W] = {NKR_CSAMPLE_W{1'b0}};
      end
    end
    if (OUT_SINR_W > SINR_W) begin : g_sinr_pad
      assign scl_sinr_s9 = {{(OUT_SINR_W - SINR_W) {1'b0}}, scl_layer_sinr_s9};
    end else begin : g_sinr_full
      assign scl_sinr_s9 = scl_layer_sinr_s9;
    end
  endgenerate

  wire [NKR_FLAG_W-1:0] scl_flags_s9 = scl_in_flags_s9 | (|scl_sat_s9 ? OUT_SAT_FLAG :
      {NKR_FLAG_W{1'b0}});

  assign post_out_valid = scl_valid_q[STAGES];
  assign post_out_data = scl_data_s9;
  assign post_out_user = {
    scl_sinr_s9, scl_noise_s9, scl_flags_s9, scl_block_exp_s9, 1'b0, scl_tag_s9
  };
  assign post_out_last = scl_last_q[STAGES];

endmodule
