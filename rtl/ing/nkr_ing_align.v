// ============================================================================
// nkr_ing_align.v  Per-antenna gain alignment of one beat
// ============================================================================

module nkr_ing_align #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input [NKR_GAIN_W-1:0] cfg_gain_ref,
    input [NKR_BEAT_W-1:0] aln_data_s2,
    input [NKR_LANES*NKR_GAIN_W-1:0] aln_gain_s2,
    output [NKR_BEAT_W-1:0] aln_data_s6,
    output [NKR_LANES-1:0] aln_sat_s6
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam COMPONENTS = 2 * NKR_LANES;
  localparam SHIFT_W = NKR_GAIN_W + 1;
  localparam WIDE_W = 2 * NKR_SAMPLE_W - 1;
  localparam signed [WIDE_W-1:0] WIDE_MAX = NKR_SAMPLE_MAX;
  localparam signed [WIDE_W-1:0] WIDE_MIN = -NKR_SAMPLE_MAX;
  localparam signed [NKR_SAMPLE_W-1:0] SAMPLE_MAX = NKR_SAMPLE_MAX;
  localparam signed [NKR_SAMPLE_W-1:0] SAMPLE_MIN = -NKR_SAMPLE_MAX;
  localparam signed [NKR_SAMPLE_W-1:0] SAMPLE_LOW = {1'b1, {(NKR_SAMPLE_W - 1) {1'b0}}};
  localparam signed [NKR_SAMPLE_W:0] ROUND_ONE = 1;

  // s3: beat held while the configuration of its slot settles
  reg [          NKR_BEAT_W-1:0] aln_data_s3;
  reg [NKR_LANES*NKR_GAIN_W-1:0] aln_gain_s3;

  always @(posedge clk) begin
    aln_data_s3 <= aln_data_s2;
    aln_gain_s3 <= aln_gain_s2;
  end

  wire [COMPONENTS-1:0] aln_sat_comp_s6;

  genvar comp;
  genvar lane;
  generate
    for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin : g_comp
      localparam LANE = comp / 2;

      // ----------------------------------------------------------------------
      // s4: shift amount and raw clamp check
      // ----------------------------------------------------------------------
      wire signed [NKR_SAMPLE_W-1:0] aln_raw_s3 = aln_data_s3[comp*NKR_SAMPLE_W+:NKR_SAMPLE_W];
      wire [SHIFT_W-1:0] aln_diff_s3 = {1'b0, aln_gain_s3[LANE*NKR_GAIN_W+:NKR_GAIN_W]} -
                                       {1'b0, cfg_gain_ref};

      reg signed [NKR_SAMPLE_W-1:0] aln_raw_s4;
      reg [SHIFT_W-1:0] aln_diff_s4;
      reg aln_edge_s4;

      always @(posedge clk) begin
        aln_raw_s4  <= aln_raw_s3;
        aln_diff_s4 <= aln_diff_s3;
        aln_edge_s4 <= aln_raw_s3 == SAMPLE_LOW || aln_raw_s3 == SAMPLE_MAX;
      end

      // ----------------------------------------------------------------------
      // s5: left shift, or right shift by one less than the rounding shift
      // ----------------------------------------------------------------------
      wire aln_right_s4 = aln_diff_s4[SHIFT_W-1];
      wire [NKR_GAIN_W-1:0] aln_right_amount_s4 = ~aln_diff_s4[NKR_GAIN_W-1:0];
      wire [WIDE_W-1:0] aln_wide_s4 = {
        {(WIDE_W - NKR_SAMPLE_W) {aln_raw_s4[NKR_SAMPLE_W-1]}}, aln_raw_s4
      };

      reg signed [WIDE_W-1:0] aln_left_s5;
      reg signed [NKR_SAMPLE_W-1:0] aln_half_s5;
      reg aln_right_s5;
      reg aln_edge_s5;

      always @(posedge clk) begin
        aln_left_s5  <= aln_wide_s4 << aln_diff_s4[NKR_GAIN_W-1:0];
        aln_half_s5  <= aln_raw_s4 >>> aln_right_amount_s4;
        aln_right_s5 <= aln_right_s4;
        aln_edge_s5  <= aln_edge_s4;
      end

      // ----------------------------------------------------------------------
      // s6: round half up or saturate
      // ----------------------------------------------------------------------
      // Bit 0 of the rounded value is shifted out
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [NKR_SAMPLE_W:0] aln_round_s5 = $signed(
          {aln_half_s5[NKR_SAMPLE_W-1], aln_half_s5}
      ) + ROUND_ONE;
      /* verilator lint_on UNUSEDSIGNAL */
      wire aln_high_s5 = aln_left_s5 > WIDE_MAX;
      wire aln_low_s5 = aln_left_s5 < WIDE_MIN;

      reg [NKR_SAMPLE_W-1:0] aln_out_s6;
      reg aln_clamp_s6;

      always @(posedge clk) begin
        if (aln_right_s5) begin
          aln_out_s6 <= aln_round_s5[NKR_SAMPLE_W:1];
        end else if (aln_high_s5) begin
          aln_out_s6 <= SAMPLE_MAX;
        end else if (aln_low_s5) begin
          aln_out_s6 <= SAMPLE_MIN;
        end else begin
          aln_out_s6 <= aln_left_s5[NKR_SAMPLE_W-1:0];
        end
        aln_clamp_s6 <= aln_edge_s5 || (!aln_right_s5 && (aln_high_s5 || aln_low_s5));
      end

      assign aln_data_s6[comp*NKR_SAMPLE_W+:NKR_SAMPLE_W] = aln_out_s6;
      assign aln_sat_comp_s6[comp] = aln_clamp_s6;
    end

    for (lane = 0; lane < NKR_LANES; lane = lane + 1) begin : g_lane
      assign aln_sat_s6[lane] = aln_sat_comp_s6[2*lane] || aln_sat_comp_s6[2*lane+1];
    end
  endgenerate

endmodule
