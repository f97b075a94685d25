// ============================================================================
// nkr_post_merge.v  Local and child partials matched by tag
// ============================================================================

module nkr_post_merge #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273,
    parameter REF_W        = 5
) (
    input               clk,
    input               rst_n,
    input [        1:0] cfg_child_en,
    input [       15:0] cfg_merge_timeout,
    input [STAMP_W-1:0] post_now,

    // Alignment buffer head
    input               post_loc_valid,
    output              post_loc_ready,
    input  [LREC_W-1:0] post_loc_data,
    input               post_loc_full,

    // Child heads, and whether a child queue holds anything at all
    input               post_c0_queued,
    input               post_c0_valid,
    output              post_c0_ready,
    input  [CREC_W-1:0] post_c0_data,
    input               post_c1_queued,
    input               post_c1_valid,
    output              post_c1_ready,
    input  [CREC_W-1:0] post_c1_data,

    // Merged RE
    output                  post_mrg_valid,
    output [    PART_W-1:0] post_mrg_part,
    output [ NKR_TAG_W-1:0] post_mrg_tag,
    output [NKR_FLAG_W-1:0] post_mrg_flags,

    // Side table read, a cycle ahead of the merged RE
    output             post_mrg_ref_valid,
    output [REF_W-1:0] post_mrg_ref,

    output post_stale_err,
    output post_stale_both,
    output post_merge_to_err
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Record layouts
  // --------------------------------------------------------------------------
  // Child record {flags, tag, partials}. Local record {stamp, ref, flags,
  // tag, partials}, where ref points at the bundle's entry in the side table.
  localparam PART_W = NKR_PART_CW * NKR_LAYERS;
  localparam STAMP_W = 16;
  localparam CREC_W = PART_W + NKR_TAG_W + NKR_FLAG_W;
  localparam LREC_W = CREC_W + REF_W + STAMP_W;
  localparam TAG_LSB = PART_W;
  localparam FLAGS_LSB = PART_W + NKR_TAG_W;
  localparam REF_LSB = CREC_W;
  localparam STAMP_LSB = CREC_W + REF_W;

  // --------------------------------------------------------------------------
  // Tag order
  // --------------------------------------------------------------------------
  // Frames compare modulo 1024 over half the range, then slot, symbol and
  // subcarrier inside the frame.
  localparam KEY_W = NKR_SLOT_W + NKR_SYM_W + NKR_SC_W;

  function tag_before;
    input [NKR_TAG_W-1:0] first;
    input [NKR_TAG_W-1:0] second;
    reg [NKR_SFN_W-1:0] ahead;
    reg [KEY_W-1:0] first_key;
    reg [KEY_W-1:0] second_key;
    begin
      ahead = second[NKR_TAG_SFN_LSB+:NKR_SFN_W] - first[NKR_TAG_SFN_LSB+:NKR_SFN_W];
      first_key = {
        first[NKR_TAG_SLOT_LSB+:NKR_SLOT_W],
        first[NKR_TAG_SYM_LSB+:NKR_SYM_W],
        first[NKR_TAG_SC_LSB+:NKR_SC_W]
      };
      second_key = {
        second[NKR_TAG_SLOT_LSB+:NKR_SLOT_W],
        second[NKR_TAG_SYM_LSB+:NKR_SYM_W],
        second[NKR_TAG_SC_LSB+:NKR_SC_W]
      };
      if (ahead != {NKR_SFN_W{1'b0}}) begin
        tag_before = !ahead[NKR_SFN_W-1];
      end else begin
        tag_before = first_key < second_key;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Head decision
  // --------------------------------------------------------------------------
  wire [NKR_TAG_W-1:0] loc_tag = post_loc_data[TAG_LSB+:NKR_TAG_W];
  wire [STAMP_W-1:0] loc_age = post_now - post_loc_data[STAMP_LSB+:STAMP_W];
  wire loc_late = loc_age >= cfg_merge_timeout || post_loc_full;

  wire [NKR_TAG_W-1:0] c0_tag = post_c0_data[TAG_LSB+:NKR_TAG_W];
  wire [NKR_TAG_W-1:0] c1_tag = post_c1_data[TAG_LSB+:NKR_TAG_W];

  // Per child: its head is this RE, an older RE, or a newer one
  wire c0_match = cfg_child_en[0] && post_c0_valid && c0_tag == loc_tag;
  wire c1_match = cfg_child_en[1] && post_c1_valid && c1_tag == loc_tag;
  wire c0_stale = cfg_child_en[0] && post_c0_valid && tag_before(c0_tag, loc_tag);
  wire c1_stale = cfg_child_en[1] && post_c1_valid && tag_before(c1_tag, loc_tag);
  wire c0_ahead = cfg_child_en[0] && post_c0_valid && !c0_match && !c0_stale;
  wire c1_ahead = cfg_child_en[1] && post_c1_valid && !c1_match && !c1_stale;

  // A child whose head is newer never sends this RE, so it is missing at once.
  // On timeout the child is missing only when nothing older is still ahead of
  // the head: a stale head is dropped first, and an entry on its way to the
  // head is waited for, because either may hide this RE's entry.
  wire c0_coming = post_c0_queued && !post_c0_valid;
  wire c1_coming = post_c1_queued && !post_c1_valid;
  wire c0_missing = cfg_child_en[0] && (c0_ahead || (loc_late && !c0_match && !c0_stale &&
      !c0_coming));
  wire c1_missing = cfg_child_en[1] && (c1_ahead || (loc_late && !c1_match && !c1_stale &&
      !c1_coming));
  wire c0_done = !cfg_child_en[0] || c0_match || c0_missing;
  wire c1_done = !cfg_child_en[1] || c1_match || c1_missing;

  wire mrg_take = post_loc_valid && c0_done && c1_done;
  wire mrg_missing = c0_missing || c1_missing;

  // Disabled children are drained, stale entries dropped one a cycle
  wire c0_drop_stale = post_loc_valid && c0_stale;
  wire c1_drop_stale = post_loc_valid && c1_stale;

  assign post_loc_ready = mrg_take;
  assign post_c0_ready  = !cfg_child_en[0] || c0_drop_stale || (mrg_take && c0_match);
  assign post_c1_ready  = !cfg_child_en[1] || c1_drop_stale || (mrg_take && c1_match);

  // --------------------------------------------------------------------------
  // Stage 1: taken heads
  // --------------------------------------------------------------------------
  reg mrg_valid_s1;
  reg mrg_stale_s1;
  reg mrg_stale_both_s1;
  reg mrg_late_s1;
  reg mrg_use_loc_s1;
  reg mrg_use_c0_s1;
  reg mrg_use_c1_s1;
  reg [PART_W-1:0] mrg_loc_part_s1;
  reg [PART_W-1:0] mrg_c0_part_s1;
  reg [PART_W-1:0] mrg_c1_part_s1;
  reg [NKR_TAG_W-1:0] mrg_tag_s1;
  reg [NKR_FLAG_W-1:0] mrg_flags_s1;
  reg [REF_W-1:0] mrg_ref_s1;

  localparam [NKR_FLAG_W-1:0] MERGE_TO_FLAG = 16'd1 << NKR_FL_MERGE_TO;

  localparam [NKR_FLAG_W-1:0] INVALID_FLAG = 16'd1 << NKR_FL_INVALID;
  localparam [NKR_FLAG_W-1:0] WEIGHT_FLAGS = (16'd1 << NKR_FL_NO_WEIGHTS) | INVALID_FLAG |
      (16'd1 << NKR_FL_GEN_MISM);

  wire [NKR_FLAG_W-1:0] mrg_c0_flags = post_c0_data[FLAGS_LSB+:NKR_FLAG_W] & {NKR_FLAG_W{c0_match}};
  wire [NKR_FLAG_W-1:0] mrg_c1_flags = post_c1_data[FLAGS_LSB+:NKR_FLAG_W] & {NKR_FLAG_W{c1_match}};
  wire [NKR_FLAG_W-1:0] mrg_loc_flags = post_loc_data[FLAGS_LSB+:NKR_FLAG_W];

  // The local weight flags describe the RE. A child without usable weights
  // (it may have missed the pilot, or its bundle timed out) makes the RE
  // INVALID, unless the local RE already carries a weight flag.
  wire [NKR_FLAG_W-1:0] mrg_child_flags = mrg_c0_flags | mrg_c1_flags;
  wire mrg_child_weightless = |(mrg_child_flags & WEIGHT_FLAGS) && !(|(mrg_loc_flags & WEIGHT_FLAGS));
  wire [NKR_FLAG_W-1:0] mrg_child_mapped = (mrg_child_flags & ~WEIGHT_FLAGS) |
      (mrg_child_weightless ? INVALID_FLAG : {NKR_FLAG_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_valid_s1 <= 1'b0;
      mrg_stale_s1 <= 1'b0;
      mrg_stale_both_s1 <= 1'b0;
      mrg_late_s1 <= 1'b0;
      mrg_use_loc_s1 <= 1'b0;
      mrg_use_c0_s1 <= 1'b0;
      mrg_use_c1_s1 <= 1'b0;
      mrg_ref_s1 <= {REF_W{1'b0}};
    end else begin
      mrg_valid_s1 <= mrg_take;
      mrg_stale_s1 <= c0_drop_stale || c1_drop_stale;
      mrg_stale_both_s1 <= c0_drop_stale && c1_drop_stale;
      mrg_late_s1 <= mrg_take && mrg_missing;
      mrg_use_loc_s1 <= !mrg_missing;
      mrg_use_c0_s1 <= c0_match && !mrg_missing;
      mrg_use_c1_s1 <= c1_match && !mrg_missing;
      if (mrg_take) begin
        mrg_ref_s1 <= post_loc_data[REF_LSB+:REF_W];
      end
    end
  end

  // The partials are sampled every cycle and masked in stage 2 by the
  // registered decision, so the decision drives no enable of the 2,300
  // partial bits.
  always @(posedge clk) begin
    mrg_loc_part_s1 <= post_loc_data[PART_W-1:0];
    mrg_c0_part_s1  <= post_c0_data[PART_W-1:0];
    mrg_c1_part_s1  <= post_c1_data[PART_W-1:0];
  end

  // An incomplete RE goes on as zeros with its own flags and MERGE_TO, so
  // the result does not depend on which children happened to match.
  always @(posedge clk) begin
    if (mrg_take) begin
      mrg_tag_s1   <= loc_tag;
      mrg_flags_s1 <= mrg_loc_flags | (mrg_missing ? MERGE_TO_FLAG : mrg_child_mapped);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: modulo 2^24 sums
  // --------------------------------------------------------------------------
  reg                   mrg_valid_s2;
  reg  [    PART_W-1:0] mrg_part_s2;
  reg  [ NKR_TAG_W-1:0] mrg_tag_s2;
  reg  [NKR_FLAG_W-1:0] mrg_flags_s2;
  wire [    PART_W-1:0] mrg_sum_s1;

  genvar part;
  generate
    for (part = 0; part < 2 * NKR_LAYERS; part = part + 1) begin : g_sum
      wire [NKR_PART_W-1:0] loc_s1 = mrg_loc_part_s1[NKR_PART_W*part+:NKR_PART_W] &
          {NKR_PART_W{mrg_use_loc_s1}};
      wire [NKR_PART_W-1:0] c0_s1 = mrg_c0_part_s1[NKR_PART_W*part+:NKR_PART_W] &
          {NKR_PART_W{mrg_use_c0_s1}};
      wire [NKR_PART_W-1:0] c1_s1 = mrg_c1_part_s1[NKR_PART_W*part+:NKR_PART_W] &
          {NKR_PART_W{mrg_use_c1_s1}};

      assign mrg_sum_s1[NKR_PART_W*part+:NKR_PART_W] = loc_s1 + c0_s1 + c1_s1;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_valid_s2 <= 1'b0;
    end else begin
      mrg_valid_s2 <= mrg_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (mrg_valid_s1) begin
      mrg_part_s2  <= mrg_sum_s1;
      mrg_tag_s2   <= mrg_tag_s1;
      mrg_flags_s2 <= mrg_flags_s1;
    end
  end

  assign post_mrg_valid     = mrg_valid_s2;
  assign post_mrg_part      = mrg_part_s2;
  assign post_mrg_tag       = mrg_tag_s2;
  assign post_mrg_flags     = mrg_flags_s2;
  assign post_mrg_ref_valid = mrg_valid_s1;
  assign post_mrg_ref       = mrg_ref_s1;
  assign post_stale_err     = mrg_stale_s1;
  assign post_stale_both    = mrg_stale_both_s1;
  assign post_merge_to_err  = mrg_late_s1;

endmodule
