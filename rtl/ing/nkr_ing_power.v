// ============================================================================
// nkr_ing_power.v  Per-symbol input power meter
// ============================================================================

module nkr_ing_power #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input pwr_valid_s6,
    input pwr_sym_start_s6,
    input [NKR_GEN_W-1:0] pwr_sym_s6,
    input [NKR_BEAT_W-1:0] pwr_data_s6,
    output reg ing_pwr_valid,
    output reg [NKR_GEN_W-1:0] ing_pwr_tag,
    output reg [PWR_W-1:0] ing_pwr_sum,
    output reg [COUNT_W-1:0] ing_pwr_count
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam COMPONENTS = 2 * NKR_LANES;
  localparam SQUARE_W = 2 * NKR_SAMPLE_W - 1;
  localparam LEVELS = 5;
  localparam SUM_W = SQUARE_W + LEVELS;
  localparam PWR_W = 48;
  localparam COUNT_W = 32;
  localparam [COUNT_W-1:0] SAMPLES_PER_BEAT = NKR_LANES;
  localparam [PWR_W-1:0] PWR_MAX = {PWR_W{1'b1}};

  // --------------------------------------------------------------------------
  // Control pipeline, s7 to s12
  // --------------------------------------------------------------------------
  reg [LEVELS:0] pwr_valid_q;
  reg [LEVELS:0] pwr_start_q;
  reg [NKR_GEN_W-1:0] pwr_sym_q[0:LEVELS];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_valid_q <= {(LEVELS + 1) {1'b0}};
      pwr_start_q <= {(LEVELS + 1) {1'b0}};
    end else begin
      pwr_valid_q <= {pwr_valid_q[LEVELS-1:0], pwr_valid_s6};
      pwr_start_q <= {pwr_start_q[LEVELS-1:0], pwr_sym_start_s6};
    end
  end

  always @(posedge clk) begin
    pwr_sym_q[0] <= pwr_sym_s6;
    for (stage = 1; stage <= LEVELS; stage = stage + 1) begin
      pwr_sym_q[stage] <= pwr_sym_q[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Squares, s7, and pairwise adder tree, s8 to s12
  // --------------------------------------------------------------------------
  // Node n of level k sits at index 2*COMPONENTS - (2*COMPONENTS >> k) + n.
  localparam NODES = 2 * COMPONENTS - 1;

  wire [COMPONENTS*SQUARE_W-1:0] pwr_square_s6;
  reg [NODES*SUM_W-1:0] pwr_tree_q;
  integer level;
  integer node;

  genvar comp;
  generate
    for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin : g_square
      wire signed [  NKR_SAMPLE_W-1:0] pwr_sample_s6 = pwr_data_s6[comp*NKR_SAMPLE_W+:NKR_SAMPLE_W];
      // Aligned samples never reach -32768, so the sign bit of the square
      // is always clear
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*NKR_SAMPLE_W-1:0] pwr_product_s6 = pwr_sample_s6 * pwr_sample_s6;
      /* verilator lint_on UNUSEDSIGNAL */
      assign pwr_square_s6[comp*SQUARE_W+:SQUARE_W] = pwr_product_s6[SQUARE_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    for (node = 0; node < COMPONENTS; node = node + 1) begin
      pwr_tree_q[node*SUM_W+:SUM_W] <= {
        {(SUM_W - SQUARE_W) {1'b0}}, pwr_square_s6[node*SQUARE_W+:SQUARE_W]
      };
    end
    for (level = 1; level <= LEVELS; level = level + 1) begin
      for (node = 0; node < (COMPONENTS >> level); node = node + 1) begin
        pwr_tree_q[(2*COMPONENTS-(2*COMPONENTS>>level)+node)*SUM_W+:SUM_W] <=
            pwr_tree_q[(2*COMPONENTS-(2*COMPONENTS>>(level-1))+2*node)*SUM_W+:SUM_W] +
            pwr_tree_q[(2*COMPONENTS-(2*COMPONENTS>>(level-1))+2*node+1)*SUM_W+:SUM_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Symbol accumulation, s13
  // --------------------------------------------------------------------------
  // The sum saturates, because a full-scale symbol can pass 2^48.
  reg [PWR_W-1:0] pwr_acc_q;
  wire [SUM_W-1:0] pwr_beat_s12 = pwr_tree_q[(NODES-1)*SUM_W+:SUM_W];
  wire [PWR_W:0] pwr_next_s12 = {1'b0, pwr_acc_q} + {{(PWR_W + 1 - SUM_W) {1'b0}}, pwr_beat_s12};
  reg [COUNT_W-1:0] pwr_count_q;
  reg [NKR_GEN_W-1:0] pwr_tag_q;
  reg pwr_open_q;
  wire pwr_beat = pwr_valid_q[LEVELS];
  wire pwr_start = pwr_start_q[LEVELS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_acc_q     <= {PWR_W{1'b0}};
      pwr_count_q   <= {COUNT_W{1'b0}};
      pwr_tag_q     <= {NKR_GEN_W{1'b0}};
      pwr_open_q    <= 1'b0;
      ing_pwr_valid <= 1'b0;
      ing_pwr_tag   <= {NKR_GEN_W{1'b0}};
      ing_pwr_sum   <= {PWR_W{1'b0}};
      ing_pwr_count <= {COUNT_W{1'b0}};
    end else begin
      ing_pwr_valid <= pwr_beat && pwr_start && pwr_open_q;
      if (pwr_beat && pwr_start) begin
        ing_pwr_tag   <= pwr_tag_q;
        ing_pwr_sum   <= pwr_acc_q;
        ing_pwr_count <= pwr_count_q;
        pwr_open_q    <= 1'b1;
        pwr_tag_q     <= pwr_sym_q[LEVELS];
        pwr_acc_q     <= {{(PWR_W - SUM_W) {1'b0}}, pwr_beat_s12};
        pwr_count_q   <= SAMPLES_PER_BEAT;
      end else if (pwr_beat) begin
        pwr_acc_q   <= pwr_next_s12[PWR_W] ? PWR_MAX : pwr_next_s12[PWR_W-1:0];
        pwr_count_q <= pwr_count_q + SAMPLES_PER_BEAT;
      end
    end
  end

endmodule
