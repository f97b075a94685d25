// ============================================================================
// nkr_gram_mac.v  Gram accumulation, one antenna row a cycle
// ============================================================================

module nkr_gram_mac #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input                    clk,
    input                    rst_n,
    input                    row_valid,
    input  [  NKR_ROW_W-1:0] row_data,
    input                    row_first,
    input                    row_last,
    input  [ GRAM_ENT_W-1:0] row_entry,
    output                   shadow_load,
    output [GRAM_LEFT_W-1:0] shadow_left,
    output                   drain_valid,
    output [ GRAM_ENT_W-1:0] drain_entry,
    output [GRAM_BEAT_W-1:0] drain_beat,
    output [GRAM_BODY_W-1:0] drain_data,
    output                   drain_last
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam GRAM_ENT_W = 2;
  localparam GRAM_BODY_W = NKR_GB_PER_BEAT * NKR_GRAM_W;
  localparam GRAM_BEAT_W = (NKR_GB_BEATS > 1) ? $clog2(NKR_GB_BEATS) : 1;
  localparam GRAM_LEFT_W = GRAM_BEAT_W + 1;
  localparam GRAM_SCALARS = 2 * NKR_ENTRIES;
  localparam GRAM_SHADOW_W = NKR_GB_BEATS * GRAM_BODY_W;

  localparam integer GRAM_LEFT_FULL_I = NKR_GB_BEATS;
  localparam [GRAM_LEFT_W-1:0] GRAM_LEFT_FULL = GRAM_LEFT_FULL_I[GRAM_LEFT_W-1:0];
  localparam [GRAM_LEFT_W-1:0] GRAM_LEFT_ONE = 1;
  localparam [GRAM_BEAT_W-1:0] GRAM_BEAT_ONE = 1;

  // ==========================================================================
  // Row register
  // ==========================================================================
  reg                  gram_v_s1;
  reg                  gram_first_s1;
  reg                  gram_last_s1;
  reg [GRAM_ENT_W-1:0] gram_entry_s1;
  reg [ NKR_ROW_W-1:0] gram_row_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_v_s1     <= 1'b0;
      gram_first_s1 <= 1'b0;
      gram_last_s1  <= 1'b0;
      gram_entry_s1 <= {GRAM_ENT_W{1'b0}};
    end else begin
      gram_v_s1     <= row_valid;
      gram_first_s1 <= row_valid && row_first;
      gram_last_s1  <= row_valid && row_last;
      if (row_valid) begin
        gram_entry_s1 <= row_entry;
      end
    end
  end

  always @(posedge clk) begin
    if (row_valid) begin
      gram_row_s1 <= row_data;
    end
  end

  // Control along the products stage
  reg                  gram_v_s2;
  reg                  gram_first_s2;
  reg                  gram_last_s2;
  reg [GRAM_ENT_W-1:0] gram_entry_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_v_s2     <= 1'b0;
      gram_first_s2 <= 1'b0;
      gram_last_s2  <= 1'b0;
      gram_entry_s2 <= {GRAM_ENT_W{1'b0}};
    end else begin
      gram_v_s2     <= gram_v_s1;
      gram_first_s2 <= gram_first_s1;
      gram_last_s2  <= gram_last_s1;
      if (gram_v_s1) begin
        gram_entry_s2 <= gram_entry_s1;
      end
    end
  end

  // Control along the product sum stage
  reg                  gram_v_s3;
  reg                  gram_first_s3;
  reg                  gram_last_s3;
  reg [GRAM_ENT_W-1:0] gram_entry_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_v_s3     <= 1'b0;
      gram_first_s3 <= 1'b0;
      gram_last_s3  <= 1'b0;
      gram_entry_s3 <= {GRAM_ENT_W{1'b0}};
    end else begin
      gram_v_s3     <= gram_v_s2;
      gram_first_s3 <= gram_first_s2;
      gram_last_s3  <= gram_last_s2;
      if (gram_v_s2) begin
        gram_entry_s3 <= gram_entry_s2;
      end
    end
  end

  // ==========================================================================
  // Complex MACs
  // ==========================================================================
  // Entry n(i,j) of the upper triangle takes conj(h_i) * h_j. The four
  // products are registered, their sums are registered, and each sum is then
  // added to the 44-bit accumulator, one carry-propagate add a stage. The
  // first row of a bundle replaces the sum, so bundles follow each other
  // without a clearing cycle.
  wire [GRAM_SHADOW_W-1:0] gram_sum_next;

  genvar i;
  genvar j;

  generate
    for (i = 0; i < NKR_LAYERS; i = i + 1) begin : g_row
      for (j = i; j < NKR_LAYERS; j = j + 1) begin : g_col
        localparam ENTRY = i * NKR_LAYERS - (i * (i - 1)) / 2 + (j - i);

        nkr_gram_cmac #(
            .DIAG(i == j)
        ) u_cmac (
            .clk          (clk),
            .cmac_v_s1    (gram_v_s1),
            .cmac_v_s2    (gram_v_s2),
            .cmac_v_s3    (gram_v_s3),
            .cmac_first_s3(gram_first_s3),
            .cmac_hi_re_s1(gram_row_s1[NKR_WORD_W*i+:NKR_EST_W]),
            .cmac_hi_im_s1(gram_row_s1[NKR_WORD_W*i+NKR_EST_W+:NKR_EST_W]),
            .cmac_hj_re_s1(gram_row_s1[NKR_WORD_W*j+:NKR_EST_W]),
            .cmac_hj_im_s1(gram_row_s1[NKR_WORD_W*j+NKR_EST_W+:NKR_EST_W]),
            .cmac_re_next (gram_sum_next[(2*ENTRY)*NKR_GRAM_W+:NKR_GRAM_W]),
            .cmac_im_next (gram_sum_next[(2*ENTRY+1)*NKR_GRAM_W+:NKR_GRAM_W])
        );
      end
    end
  endgenerate

  // Scalars past the last entry fill the last body beat with zeros
  generate
    if (GRAM_SHADOW_W > GRAM_SCALARS * NKR_GRAM_W) begin : g_pad
      assign gram_sum_next[GRAM_SHADOW_W-1:GRAM_SCALARS*NKR_GRAM_W] =
          {(GRAM_SHADOW_W - GRAM_SCALARS * NKR_GRAM_W) {1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Shadow and drain
  // ==========================================================================
  // The finished sums are parked in a shift register laid out as body
  // beats and leave one beat a cycle into the merge buffer. The reader only
  // starts a bundle whose last row arrives after the drain ends.
  reg  [GRAM_SHADOW_W-1:0] gram_shadow_q;
  reg  [  GRAM_LEFT_W-1:0] gram_left_q;
  reg  [  GRAM_BEAT_W-1:0] gram_beat_q;
  reg  [   GRAM_ENT_W-1:0] gram_drain_entry_q;
  wire                     gram_load = gram_v_s3 && gram_last_s3;
  wire                     gram_draining = gram_left_q != {GRAM_LEFT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_left_q        <= {GRAM_LEFT_W{1'b0}};
      gram_beat_q        <= {GRAM_BEAT_W{1'b0}};
      gram_drain_entry_q <= {GRAM_ENT_W{1'b0}};
    end else if (gram_load) begin
      gram_left_q        <= GRAM_LEFT_FULL;
      gram_beat_q        <= {GRAM_BEAT_W{1'b0}};
      gram_drain_entry_q <= gram_entry_s3;
    end else if (gram_draining) begin
      gram_left_q <= gram_left_q - GRAM_LEFT_ONE;
      gram_beat_q <= gram_beat_q + GRAM_BEAT_ONE;
    end
  end

  always @(posedge clk) begin
    if (gram_load) begin
      gram_shadow_q <= gram_sum_next;
    end else if (gram_draining) begin
      gram_shadow_q <= {{GRAM_BODY_W{1'b0}}, gram_shadow_q[GRAM_SHADOW_W-1:GRAM_BODY_W]};
    end
  end

  assign shadow_load = gram_load;
  assign shadow_left = gram_left_q;
  assign drain_valid = gram_draining;
  assign drain_entry = gram_drain_entry_q;
  assign drain_beat  = gram_beat_q;
  assign drain_data  = gram_shadow_q[GRAM_BODY_W-1:0];
  assign drain_last  = gram_left_q == GRAM_LEFT_ONE;

endmodule
