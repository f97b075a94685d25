// ============================================================================
// nkr_post_unpack.v  Child detector frames to one RE a word
// ============================================================================

module nkr_post_unpack #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,

    // Detector stream from the link
    input                   lnk_det_valid,
    output                  post_det_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits above the RE count of the tag beat carry no field
    input  [NKR_TREE_W-1:0] lnk_det_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input                   lnk_det_last,

    // Child REs {flags, tag, partials}
    output              post_crec_valid,
    input               post_crec_ready,
    output [CREC_W-1:0] post_crec_data
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Detector frame layout
  // --------------------------------------------------------------------------
  // Tag beat: RE i word {flags[46:31], tag[30:0]} at [48i+47:48i], RE count
  // at [242:240]. Then the REs, RE_BEATS beats each, layer l of an RE at
  // [48l+47:48l] of its beats taken as one little-endian vector.
  localparam PART_W = NKR_PART_CW * NKR_LAYERS;
  localparam DET_RES = 5;
  localparam DET_WORD_W = 48;
  localparam DET_COUNT_LSB = 240;
  localparam RE_BEATS = (PART_W + NKR_TREE_W - 1) / NKR_TREE_W;
  localparam RE_PAD_W = RE_BEATS * NKR_TREE_W;
  localparam CREC_W = PART_W + NKR_TAG_W + NKR_FLAG_W;
  localparam WORD_USED_W = NKR_TAG_W + NKR_FLAG_W;

  // --------------------------------------------------------------------------
  // Frame position
  // --------------------------------------------------------------------------
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_TAG = 2'd0;
  localparam [STATE_W-1:0] ST_BODY = 2'd1;
  localparam [STATE_W-1:0] ST_SKIP = 2'd2;

  localparam [2:0] RES_MAX = 3'd5;
  localparam integer BEAT_LAST_INT = RE_BEATS - 1;
  localparam [1:0] BEAT_LAST = BEAT_LAST_INT[1:0];

  reg  [            STATE_W-1:0] post_state_q;
  reg  [                    2:0] post_count_q;
  reg  [                    2:0] post_re_q;
  reg  [                    1:0] post_beat_q;
  reg  [DET_RES*WORD_USED_W-1:0] post_words_q;

  wire                           post_take = lnk_det_valid && post_det_ready;
  wire                           post_re_end = post_state_q == ST_BODY && post_beat_q == BEAT_LAST;
  wire [                    2:0] post_tag_count = lnk_det_data[DET_COUNT_LSB+:3];
  wire [                    2:0] post_re_next = post_re_q + 3'd1;

  // A frame that ends early drops its open RE, one that runs long is skipped
  // to its last beat, so the next frame starts in step.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_state_q <= ST_TAG;
      post_count_q <= 3'd0;
      post_re_q    <= 3'd0;
      post_beat_q  <= 2'd0;
    end else if (post_take) begin
      case (post_state_q)
        ST_TAG: begin
          post_count_q <= (post_tag_count > RES_MAX) ? RES_MAX : post_tag_count;
          post_re_q    <= 3'd0;
          post_beat_q  <= 2'd0;
          if (!lnk_det_last && post_tag_count != 3'd0) begin
            post_state_q <= ST_BODY;
          end else if (!lnk_det_last) begin
            post_state_q <= ST_SKIP;
          end
        end
        ST_BODY: begin
          if (lnk_det_last) begin
            post_state_q <= ST_TAG;
          end else if (post_re_end) begin
            post_beat_q <= 2'd0;
            post_re_q   <= post_re_next;
            if (post_re_next == post_count_q) begin
              post_state_q <= ST_SKIP;
            end
          end else begin
            post_beat_q <= post_beat_q + 2'd1;
          end
        end
        default: begin
          if (lnk_det_last) begin
            post_state_q <= ST_TAG;
          end
        end
      endcase
    end
  end

  // Bit 47 of each word is spare
  genvar word;
  generate
    for (word = 0; word < DET_RES; word = word + 1) begin : g_word
      always @(posedge clk) begin
        if (post_take && post_state_q == ST_TAG) begin
          post_words_q[WORD_USED_W*word+:WORD_USED_W] <= lnk_det_data[DET_WORD_W*word+:WORD_USED_W];
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // RE assembly
  // --------------------------------------------------------------------------
  // The beats of an RE before its last are held here.
  /* verilator lint_off UNUSEDSIGNAL */
  // Pad bits above the partials of the last beat are not stored
  wire [RE_PAD_W-1:0] post_re_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (RE_BEATS > 1) begin : g_held
      reg [RE_PAD_W-NKR_TREE_W-1:0] post_held_q;

      genvar beat;
      for (beat = 0; beat < RE_BEATS - 1; beat = beat + 1) begin : g_beat
        localparam [1:0] BEAT_ID = beat;

        always @(posedge clk) begin
          if (post_take && post_state_q == ST_BODY && post_beat_q == BEAT_ID) begin
            post_held_q[NKR_TREE_W*beat+:NKR_TREE_W] <= lnk_det_data;
          end
        end
      end
      assign post_re_bits = {lnk_det_data, post_held_q};
    end else begin : g_single
      assign post_re_bits = lnk_det_data;
    end
  endgenerate

  wire [WORD_USED_W-1:0] post_word_array[0:DET_RES-1];

  generate
    for (word = 0; word < DET_RES; word = word + 1) begin : g_word_array
      assign post_word_array[word] = post_words_q[WORD_USED_W*word+:WORD_USED_W];
    end
  endgenerate

  wire [WORD_USED_W-1:0] post_word = post_word_array[post_re_q];

  // The port accepts nothing in reset and from the second cycle after it.
  reg post_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_run_q <= 1'b0;
    end else begin
      post_run_q <= 1'b1;
    end
  end

  // A frame whose last flag comes on an RE's final beat still completes it.
  assign post_crec_valid = lnk_det_valid && post_run_q && post_re_end;
  assign post_crec_data  = {post_word, post_re_bits[PART_W-1:0]};
  assign post_det_ready  = post_run_q && (!post_re_end || post_crec_ready);

endmodule
