// ============================================================================
// nkr_ing_frame.v  Uplink input register and RE framing
// ============================================================================

module nkr_ing_frame #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input ul_in_tvalid,
    output ul_in_tready,
    input [NKR_BEAT_W-1:0] ul_in_tdata,
    // TUSER bit 31 is reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input [NKR_UL_IN_USER_W-1:0] ul_in_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    input ul_in_tlast,
    input [NKR_SLOTS*NKR_SYMBOLS*NKR_CLASS_W-1:0] seq_sched_table,
    output reg ing_slot_start,
    output reg [NKR_SFN_W-1:0] ing_slot_sfn,
    output reg [NKR_SLOT_W-1:0] ing_slot_slot,
    output reg frm_valid_s2,
    output reg [NKR_BEAT_W-1:0] frm_data_s2,
    output reg [GAINS_W-1:0] frm_gain_s2,
    output reg [NKR_TAG_W-1:0] frm_tag_s2,
    output reg [NKR_BEAT_IDX_W-1:0] frm_beat_s2,
    output reg frm_first_s2,
    output reg frm_last_s2,
    output reg frm_bad_s2,
    output reg frm_sym_start_s2,
    output reg [NKR_CLASS_W-1:0] frm_class_s2,
    output reg [NKR_GEN_W-1:0] frm_gen_s2,
    output reg frm_no_weights_s2,
    output reg frm_lost_s2
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam GAINS_W = NKR_LANES * NKR_GAIN_W;
  localparam SYM_ID_W = NKR_GEN_W;
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_ONE = 1;
  localparam integer BEATS_M1 = NKR_BEATS - 1;
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_LAST = BEATS_M1[NKR_BEAT_IDX_W-1:0];

  // ==========================================================================
  // Input register
  // ==========================================================================
  reg                  ing_ready_q;
  reg                  ing_in_valid_s1;
  reg [NKR_BEAT_W-1:0] ing_in_data_s1;
  reg [ NKR_TAG_W-1:0] ing_in_tag_s1;
  reg [   GAINS_W-1:0] ing_in_gain_s1;
  reg                  ing_in_last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_ready_q     <= 1'b0;
      ing_in_valid_s1 <= 1'b0;
    end else begin
      ing_ready_q     <= 1'b1;
      ing_in_valid_s1 <= ul_in_tvalid && ing_ready_q;
    end
  end

  always @(posedge clk) begin
    if (ul_in_tvalid && ing_ready_q) begin
      ing_in_data_s1 <= ul_in_tdata;
      ing_in_tag_s1  <= ul_in_tuser[NKR_UIN_TAG_LSB+:NKR_TAG_W];
      ing_in_gain_s1 <= ul_in_tuser[NKR_UIN_GAIN_LSB+:GAINS_W];
      ing_in_last_s1 <= ul_in_tlast;
    end
  end

  assign ul_in_tready = ing_ready_q;

  wire [SYM_ID_W-1:0] ing_in_sym_s1 = ing_in_tag_s1[SYM_ID_W-1:0];
  wire [NKR_SC_W-1:0] ing_in_sc_s1 = ing_in_tag_s1[NKR_TAG_SC_LSB+:NKR_SC_W];

  // ==========================================================================
  // Schedule lookup
  // ==========================================================================
  // The table comes straight from the seq flops and is looked up here from
  // the s1 tag, so no path runs from a seq input to a seq output. Only first
  // beats use the class.
  localparam SCHED_W = NKR_CLASS_W * NKR_SYMBOLS;
  localparam [NKR_SLOT_W-1:0] SLOT_COUNT = NKR_SLOTS;
  localparam [NKR_SYM_W-1:0] SYMBOL_COUNT = NKR_SYMBOLS;

  wire [SCHED_W-1:0] sched_row[0:NKR_SLOTS-1];

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < NKR_SLOTS; slot_index = slot_index + 1) begin : g_sched
      assign sched_row[slot_index] = seq_sched_table[slot_index*SCHED_W+:SCHED_W];
    end
  endgenerate

  wire [NKR_SLOT_W-1:0] sched_slot = ing_in_tag_s1[NKR_TAG_SLOT_LSB+:NKR_SLOT_W];
  wire [NKR_SYM_W-1:0] sched_symbol = ing_in_tag_s1[NKR_TAG_SYM_LSB+:NKR_SYM_W];
  wire sched_ok = sched_slot < SLOT_COUNT && sched_symbol < SYMBOL_COUNT;
  wire [SCHED_W-1:0] sched_lookup_row = sched_row[sched_slot];
  wire [NKR_CLASS_W-1:0] sched_class = sched_ok ?
      sched_lookup_row[{sched_symbol, 1'b0}+:NKR_CLASS_W] : NKR_CLASS_NONE;

  // ==========================================================================
  // Beat framing
  // ==========================================================================
  // A short RE is completed with zero beats in the cycles after its TLAST. A
  // beat that meets those cycles breaks the input rate, so its RE is dropped
  // up to its TLAST and reported as lost. A long RE ends after NKR_BEATS
  // beats and the rest of it, up to its TLAST, is dropped.
  reg [NKR_BEAT_IDX_W-1:0] frm_count_q;
  reg [NKR_BEAT_IDX_W-1:0] frm_pad_q;
  reg frm_skip_q;
  reg [NKR_TAG_W-1:0] frm_tag_q;
  reg frm_bad_q;

  wire frm_pad_beat = frm_pad_q != {NKR_BEAT_IDX_W{1'b0}};
  wire frm_take = ing_in_valid_s1 && !frm_skip_q && !frm_pad_beat;
  wire frm_lost = ing_in_valid_s1 && !frm_skip_q && frm_pad_beat;
  wire frm_emit = frm_take || frm_pad_beat;
  wire frm_first = frm_take && frm_count_q == {NKR_BEAT_IDX_W{1'b0}};
  wire frm_at_end = frm_count_q == BEAT_LAST;
  wire frm_short = frm_take && ing_in_last_s1 && !frm_at_end;
  wire frm_long = frm_take && !ing_in_last_s1 && frm_at_end;
  // An input beat ends the RE only at beat NKR_BEATS - 1, short or not
  wire frm_last = frm_pad_beat ? frm_pad_q == BEAT_ONE : frm_at_end;

  // ==========================================================================
  // Symbol and slot tracking
  // ==========================================================================
  reg sym_seen_q;
  reg [SYM_ID_W-1:0] sym_id_q;
  reg [NKR_SC_W-1:0] sym_sc_q;
  reg [NKR_CLASS_W-1:0] sym_class_q;
  reg [NKR_GEN_W-1:0] sym_gen_q;
  reg sym_no_weights_q;
  reg pilot_seen_q;
  reg [NKR_GEN_W-1:0] pilot_gen_q;

  wire sym_new = !sym_seen_q || ing_in_sym_s1 != sym_id_q;
  wire                      slot_new = !sym_seen_q ||
                            ing_in_sym_s1[SYM_ID_W-1:NKR_TAG_SLOT_LSB] !=
                            sym_id_q[SYM_ID_W-1:NKR_TAG_SLOT_LSB];
  wire sym_out_of_order = !sym_new && ing_in_sc_s1 <= sym_sc_q;
  wire sym_start = frm_first && sym_new;
  wire pilot_seen_slot = pilot_seen_q && !slot_new;
  wire sym_is_pilot = sched_class == NKR_CLASS_PILOT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_seen_q       <= 1'b0;
      sym_id_q         <= {SYM_ID_W{1'b0}};
      sym_sc_q         <= {NKR_SC_W{1'b0}};
      sym_class_q      <= NKR_CLASS_NONE;
      sym_gen_q        <= {NKR_GEN_W{1'b0}};
      sym_no_weights_q <= 1'b1;
      pilot_seen_q     <= 1'b0;
      pilot_gen_q      <= {NKR_GEN_W{1'b0}};
    end else if (frm_first) begin
      sym_seen_q <= 1'b1;
      sym_id_q   <= ing_in_sym_s1;
      sym_sc_q   <= ing_in_sc_s1;
      if (sym_new) begin
        sym_class_q      <= sched_class;
        sym_gen_q        <= pilot_gen_q;
        sym_no_weights_q <= !pilot_seen_slot;
        pilot_seen_q     <= pilot_seen_slot || sym_is_pilot;
        if (sym_is_pilot) begin
          pilot_gen_q <= ing_in_sym_s1;
        end
      end
    end
  end

  // ==========================================================================
  // Framing state
  // ==========================================================================
  reg frm_bad_d;
  reg frm_skip_d;

  always @(*) begin
    frm_bad_d = frm_bad_q;
    if (frm_first) begin
      frm_bad_d = sym_out_of_order;
    end
    if (frm_short || frm_long) begin
      frm_bad_d = 1'b1;
    end

    frm_skip_d = frm_skip_q;
    if (ing_in_valid_s1 && frm_skip_q && ing_in_last_s1) begin
      frm_skip_d = 1'b0;
    end else if ((frm_lost && !ing_in_last_s1) || frm_long) begin
      frm_skip_d = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_count_q <= {NKR_BEAT_IDX_W{1'b0}};
      frm_pad_q   <= {NKR_BEAT_IDX_W{1'b0}};
      frm_skip_q  <= 1'b0;
      frm_tag_q   <= {NKR_TAG_W{1'b0}};
      frm_bad_q   <= 1'b0;
    end else begin
      frm_skip_q <= frm_skip_d;
      frm_bad_q  <= frm_bad_d;
      if (frm_emit) begin
        frm_count_q <= frm_last ? {NKR_BEAT_IDX_W{1'b0}} : frm_count_q + BEAT_ONE;
      end
      if (frm_pad_beat) begin
        frm_pad_q <= frm_pad_q - BEAT_ONE;
      end else if (frm_short) begin
        frm_pad_q <= BEAT_LAST - frm_count_q;
      end
      if (frm_first) begin
        frm_tag_q <= ing_in_tag_s1;
      end
    end
  end

  // ==========================================================================
  // Framed beat, s2
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_valid_s2      <= 1'b0;
      frm_sym_start_s2  <= 1'b0;
      frm_lost_s2       <= 1'b0;
      ing_slot_start    <= 1'b0;
      ing_slot_sfn      <= {NKR_SFN_W{1'b0}};
      ing_slot_slot     <= {NKR_SLOT_W{1'b0}};
      frm_first_s2      <= 1'b0;
      frm_last_s2       <= 1'b0;
      frm_bad_s2        <= 1'b0;
      frm_class_s2      <= NKR_CLASS_NONE;
      frm_beat_s2       <= {NKR_BEAT_IDX_W{1'b0}};
      frm_tag_s2        <= {NKR_TAG_W{1'b0}};
      frm_gen_s2        <= {NKR_GEN_W{1'b0}};
      frm_no_weights_s2 <= 1'b1;
    end else begin
      frm_valid_s2     <= frm_emit;
      frm_sym_start_s2 <= sym_start;
      frm_lost_s2      <= frm_lost;
      ing_slot_start   <= frm_first && slot_new;
      if (frm_first && slot_new) begin
        ing_slot_sfn  <= ing_in_tag_s1[NKR_TAG_SFN_LSB+:NKR_SFN_W];
        ing_slot_slot <= ing_in_tag_s1[NKR_TAG_SLOT_LSB+:NKR_SLOT_W];
      end
      if (frm_emit) begin
        frm_first_s2      <= frm_first;
        frm_last_s2       <= frm_last;
        frm_bad_s2        <= frm_bad_d;
        frm_beat_s2       <= frm_count_q;
        frm_tag_s2        <= frm_first ? ing_in_tag_s1 : frm_tag_q;
        frm_class_s2      <= sym_start ? sched_class : sym_class_q;
        frm_gen_s2        <= sym_start ? pilot_gen_q : sym_gen_q;
        frm_no_weights_s2 <= sym_start ? !pilot_seen_slot : sym_no_weights_q;
      end
    end
  end

  always @(posedge clk) begin
    if (frm_emit) begin
      frm_data_s2 <= frm_pad_beat ? {NKR_BEAT_W{1'b0}} : ing_in_data_s1;
      frm_gain_s2 <= frm_pad_beat ? {GAINS_W{1'b0}} : ing_in_gain_s1;
    end
  end

endmodule
