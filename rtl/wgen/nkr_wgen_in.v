// ============================================================================
// nkr_wgen_in.v  Inverse stream intake, bundle contexts and slot find
// ============================================================================

module nkr_wgen_in #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input inv_wgen_valid,
    output wgen_inv_ready,
    // The top bits of a beat carry no field
    /* verilator lint_off UNUSEDSIGNAL */
    input [NKR_TREE_W-1:0] inv_wgen_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input inv_wgen_last,
    output reg wgen_find_valid,
    output reg [NKR_GEN_W-1:0] wgen_find_gen,
    output reg [NKR_BUNDLE_W-1:0] wgen_find_bundle,
    input wst_find_done,
    input wst_find_ok,
    input [NKR_WST_SLOT_W-1:0] wst_find_slot,
    output [CTXS-1:0] wgen_ctx_busy,
    output [CTXS-1:0] wgen_ctx_found,
    output [CTXS-1:0] wgen_ctx_skip,
    output [CTXS-1:0] wgen_ctx_invalid,
    output [CTXS-1:0] wgen_ctx_ok,
    output [CTXS*NKR_WST_SLOT_W-1:0] wgen_ctx_slot,
    output [CTXS*FIELDS_W-1:0] wgen_ctx_fields,
    output [CTXS*NKR_UF16_W-1:0] wgen_ctx_noise,
    output [CTXS*NKR_BF_W-1:0] wgen_ctx_flags,
    output [CTXS*ROW_CNT_W-1:0] wgen_ctx_rows,
    output wgen_alloc_valid,
    output wgen_alloc_ctx,
    input wgen_free_valid,
    input wgen_free_ctx,
    input wgen_stg_rd_en,
    input wgen_stg_rd_ctx,
    input [ROW_IDX_W-1:0] wgen_stg_rd_row,
    output [MU_W-1:0] wgen_stg_rd_data
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam CTXS = 2;
  localparam ROW_IDX_W = (NKR_LAYERS > 1) ? $clog2(NKR_LAYERS) : 1;
  localparam ROW_CNT_W = $clog2(NKR_LAYERS + 1);
  localparam FIELD_CNT_W = $clog2(NKR_IB_FIELD_BEATS + 1);
  localparam RBEAT_W = (NKR_IB_ROW_BEATS > 1) ? $clog2(NKR_IB_ROW_BEATS) : 1;
  localparam FIELDS_W = NKR_LAYERS * NKR_IB_FIELD_W;
  localparam STG_W = NKR_IB_WORDS * NKR_MU_CW;
  localparam STG_DEPTH = CTXS * NKR_LAYERS;
  localparam STG_ADDR_W = ROW_IDX_W + 1;
  localparam MU_W = NKR_LANES * NKR_MU_CW;

  localparam [ROW_CNT_W-1:0] ROW_CNT_ONE = 1;
  localparam [FIELD_CNT_W-1:0] FIELD_CNT_ONE = 1;
  localparam integer FIELD_BEATS_INT = NKR_IB_FIELD_BEATS;
  localparam [FIELD_CNT_W-1:0] FIELD_BEATS = FIELD_BEATS_INT[FIELD_CNT_W-1:0];
  localparam [ROW_IDX_W-1:0] ROW_IDX_ONE = 1;
  localparam integer LAYERS_LESS_ONE = NKR_LAYERS - 1;
  localparam [ROW_IDX_W-1:0] ROW_IDX_LAST = LAYERS_LESS_ONE[ROW_IDX_W-1:0];
  localparam integer LAYERS_INT = NKR_LAYERS;
  localparam [ROW_CNT_W-1:0] ROW_CNT_ALL = LAYERS_INT[ROW_CNT_W-1:0];
  localparam [RBEAT_W-1:0] RBEAT_ONE = 1;
  localparam integer ROW_BEATS_LESS_ONE = NKR_IB_ROW_BEATS - 1;
  localparam [RBEAT_W-1:0] RBEAT_LAST = ROW_BEATS_LESS_ONE[RBEAT_W-1:0];

  // --------------------------------------------------------------------------
  // Beat position
  // --------------------------------------------------------------------------
  reg                   wgen_up_q;
  reg                   wgen_in_ctx_q;
  reg                   wgen_in_body_q;
  reg                   wgen_in_drain_q;
  reg [FIELD_CNT_W-1:0] wgen_in_field_q;
  reg [  ROW_IDX_W-1:0] wgen_in_row_q;
  reg [    RBEAT_W-1:0] wgen_in_rbeat_q;
  reg [       CTXS-1:0] wgen_busy_q;

  // A bundle takes a context at its tag beat and keeps it until its metadata
  // is written
  assign wgen_inv_ready = wgen_up_q && (wgen_in_body_q || !wgen_busy_q[wgen_in_ctx_q]);

  wire wgen_in_fire = inv_wgen_valid && wgen_inv_ready;
  wire wgen_in_tag = wgen_in_fire && !wgen_in_body_q;
  wire wgen_in_data = wgen_in_fire && wgen_in_body_q && !wgen_in_drain_q;
  wire wgen_in_field = wgen_in_data && wgen_in_field_q != FIELD_BEATS;
  wire wgen_in_mu = wgen_in_data && wgen_in_field_q == FIELD_BEATS;
  wire wgen_in_row_end = wgen_in_mu && wgen_in_rbeat_q == RBEAT_LAST;

  // Frame length check
  wire wgen_tag_invalid = inv_wgen_data[NKR_BT_FLAGS_LSB+NKR_BF_INVALID];
  wire wgen_in_final = wgen_in_row_end && wgen_in_row_q == ROW_IDX_LAST;
  wire wgen_in_short = wgen_in_data && inv_wgen_last && !wgen_in_final;
  wire wgen_in_long = (wgen_in_data && wgen_in_final && !inv_wgen_last) ||
      (wgen_in_tag && wgen_tag_invalid && !inv_wgen_last);

  assign wgen_alloc_valid = wgen_in_tag;
  assign wgen_alloc_ctx   = wgen_in_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgen_up_q       <= 1'b0;
      wgen_in_ctx_q   <= 1'b0;
      wgen_in_body_q  <= 1'b0;
      wgen_in_drain_q <= 1'b0;
      wgen_in_field_q <= {FIELD_CNT_W{1'b0}};
      wgen_in_row_q   <= {ROW_IDX_W{1'b0}};
      wgen_in_rbeat_q <= {RBEAT_W{1'b0}};
    end else begin
      wgen_up_q <= 1'b1;
      if (wgen_in_long) begin
        wgen_in_drain_q <= 1'b1;
      end
      if (wgen_in_fire) begin
        if (inv_wgen_last) begin
          wgen_in_ctx_q   <= !wgen_in_ctx_q;
          wgen_in_body_q  <= 1'b0;
          wgen_in_drain_q <= 1'b0;
          wgen_in_field_q <= {FIELD_CNT_W{1'b0}};
          wgen_in_row_q   <= {ROW_IDX_W{1'b0}};
          wgen_in_rbeat_q <= {RBEAT_W{1'b0}};
        end else begin
          wgen_in_body_q <= 1'b1;
          if (wgen_in_field) begin
            wgen_in_field_q <= wgen_in_field_q + FIELD_CNT_ONE;
          end
          if (wgen_in_mu) begin
            wgen_in_rbeat_q <= wgen_in_row_end ? {RBEAT_W{1'b0}} : wgen_in_rbeat_q + RBEAT_ONE;
            if (wgen_in_row_end) begin
              wgen_in_row_q <= wgen_in_row_q + ROW_IDX_ONE;
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot find, answered two cycles later
  // --------------------------------------------------------------------------
  reg wgen_find_ctx_q;
  reg wgen_find_d1_q;
  reg wgen_find_ctx_d1_q;
  reg wgen_find_d2_q;
  reg wgen_find_ctx_d2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgen_find_valid    <= 1'b0;
      wgen_find_d1_q     <= 1'b0;
      wgen_find_d2_q     <= 1'b0;
      wgen_find_ctx_q    <= 1'b0;
      wgen_find_ctx_d1_q <= 1'b0;
      wgen_find_ctx_d2_q <= 1'b0;
      wgen_find_gen      <= {NKR_GEN_W{1'b0}};
      wgen_find_bundle   <= {NKR_BUNDLE_W{1'b0}};
    end else begin
      wgen_find_valid    <= wgen_in_tag;
      wgen_find_d1_q     <= wgen_find_valid;
      wgen_find_d2_q     <= wgen_find_d1_q;
      wgen_find_ctx_d1_q <= wgen_find_ctx_q;
      wgen_find_ctx_d2_q <= wgen_find_ctx_d1_q;
      if (wgen_in_tag) begin
        wgen_find_ctx_q  <= wgen_in_ctx_q;
        wgen_find_gen    <= inv_wgen_data[NKR_BT_GEN_LSB+:NKR_GEN_W];
        wgen_find_bundle <= inv_wgen_data[NKR_BT_BUNDLE_LSB+:NKR_BUNDLE_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Contexts
  // --------------------------------------------------------------------------
  reg [CTXS-1:0] wgen_found_q;
  reg [CTXS-1:0] wgen_ok_q;
  reg [CTXS-1:0] wgen_invalid_q;
  reg [CTXS-1:0] wgen_cut_q;
  reg [NKR_WST_SLOT_W-1:0] wgen_slot_q[0:CTXS-1];
  reg [NKR_UF16_W-1:0] wgen_noise_q[0:CTXS-1];
  reg [NKR_BF_W-1:0] wgen_flags_q[0:CTXS-1];
  reg [ROW_CNT_W-1:0] wgen_rows_q[0:CTXS-1];

  wire [NKR_BF_W-1:0] wgen_tag_flags = inv_wgen_data[NKR_BT_FLAGS_LSB+:NKR_BF_W];

  integer ctx_idx;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgen_busy_q    <= {CTXS{1'b0}};
      wgen_found_q   <= {CTXS{1'b0}};
      wgen_ok_q      <= {CTXS{1'b0}};
      wgen_invalid_q <= {CTXS{1'b0}};
      wgen_cut_q     <= {CTXS{1'b0}};
      for (ctx_idx = 0; ctx_idx < CTXS; ctx_idx = ctx_idx + 1) begin
        wgen_rows_q[ctx_idx] <= {ROW_CNT_W{1'b0}};
      end
    end else begin
      if (wgen_free_valid) begin
        wgen_busy_q[wgen_free_ctx] <= 1'b0;
      end
      if (wgen_in_tag) begin
        wgen_busy_q[wgen_in_ctx_q]    <= 1'b1;
        wgen_found_q[wgen_in_ctx_q]   <= 1'b0;
        wgen_invalid_q[wgen_in_ctx_q] <= wgen_tag_flags[NKR_BF_INVALID] || inv_wgen_last;
        wgen_cut_q[wgen_in_ctx_q]     <= 1'b0;
        wgen_rows_q[wgen_in_ctx_q]    <= {ROW_CNT_W{1'b0}};
      end
      if (wst_find_done && wgen_find_d2_q) begin
        wgen_found_q[wgen_find_ctx_d2_q] <= 1'b1;
        wgen_ok_q[wgen_find_ctx_d2_q]    <= wst_find_ok;
      end
      if (wgen_in_row_end) begin
        wgen_rows_q[wgen_in_ctx_q] <= wgen_rows_q[wgen_in_ctx_q] + ROW_CNT_ONE;
      end

      // A frame of the wrong length still runs its bundle to the metadata
      // write, with the rows it lacks taken as present, because the stages
      // below may already be working on it. The write marks the slot invalid.
      if (wgen_in_short || wgen_in_long) begin
        wgen_cut_q[wgen_in_ctx_q] <= 1'b1;
      end
      if (wgen_in_short) begin
        wgen_rows_q[wgen_in_ctx_q] <= ROW_CNT_ALL;
      end
    end
  end

  always @(posedge clk) begin
    if (wgen_in_tag) begin
      wgen_noise_q[wgen_in_ctx_q] <= inv_wgen_data[NKR_BT_NOISE_LSB+:NKR_UF16_W];
      wgen_flags_q[wgen_in_ctx_q] <= wgen_tag_flags;
    end
    if (wst_find_done && wgen_find_d2_q) begin
      wgen_slot_q[wgen_find_ctx_d2_q] <= wst_find_slot;
    end
  end

  // Field rows, three a beat
  genvar ctx;
  genvar layer;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_ctx
      for (layer = 0; layer < NKR_LAYERS; layer = layer + 1) begin : g_field
        localparam integer FIELD_BEAT_INT = layer / NKR_IB_FIELDS;
        localparam [FIELD_CNT_W-1:0] FIELD_BEAT = FIELD_BEAT_INT[FIELD_CNT_W-1:0];
        localparam FIELD_OFS = (layer % NKR_IB_FIELDS) * NKR_IB_FIELD_W;
        reg [NKR_IB_FIELD_W-1:0] wgen_field_q;

        always @(posedge clk) begin
          if (wgen_in_field && wgen_in_ctx_q == ctx && wgen_in_field_q == FIELD_BEAT) begin
            wgen_field_q <= inv_wgen_data[FIELD_OFS+:NKR_IB_FIELD_W];
          end
        end

        assign wgen_ctx_fields[ctx*FIELDS_W+layer*NKR_IB_FIELD_W+:NKR_IB_FIELD_W] = wgen_field_q;
      end

      assign wgen_ctx_slot[ctx*NKR_WST_SLOT_W+:NKR_WST_SLOT_W] = wgen_slot_q[ctx];
      assign wgen_ctx_noise[ctx*NKR_UF16_W+:NKR_UF16_W]        = wgen_noise_q[ctx];
      assign wgen_ctx_flags[ctx*NKR_BF_W+:NKR_BF_W]            = wgen_flags_q[ctx];
      assign wgen_ctx_rows[ctx*ROW_CNT_W+:ROW_CNT_W]           = wgen_rows_q[ctx];
    end
  endgenerate

  assign wgen_ctx_busy    = wgen_busy_q;
  assign wgen_ctx_found   = wgen_found_q;
  assign wgen_ctx_invalid = wgen_invalid_q | wgen_cut_q;
  assign wgen_ctx_ok      = wgen_ok_q;
  assign wgen_ctx_skip    = wgen_invalid_q | ~wgen_ok_q;

  // --------------------------------------------------------------------------
  // mu staging, one RAM per beat of a row
  // --------------------------------------------------------------------------
  // A bundle's mu waits here while the array still holds the previous
  // bundle's mu, then moves into the array one row a cycle.
  // The last beat of a row carries padding words that are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NKR_IB_ROW_BEATS*STG_W-1:0] wgen_stg_row;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar rbeat;
  generate
    for (rbeat = 0; rbeat < NKR_IB_ROW_BEATS; rbeat = rbeat + 1) begin : g_stage
      localparam [RBEAT_W-1:0] RBEAT_ID = rbeat;

      nkr_ram_1r1w #(
          .WIDTH (STG_W),
          .DEPTH (STG_DEPTH),
          .ADDR_W(STG_ADDR_W)
      ) u_stage_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (wgen_in_mu && wgen_in_rbeat_q == RBEAT_ID),
          .wr_addr({wgen_in_ctx_q, wgen_in_row_q}),
          .wr_data(inv_wgen_data[STG_W-1:0]),
          .rd_en  (wgen_stg_rd_en),
          .rd_addr({wgen_stg_rd_ctx, wgen_stg_rd_row}),
          .rd_data(wgen_stg_row[rbeat*STG_W+:STG_W])
      );
    end
  endgenerate

  // Words past the layer count are padding and read as zero lanes
  generate
    if (NKR_LAYERS < NKR_LANES) begin : g_pad
      assign wgen_stg_rd_data = {
        {((NKR_LANES - NKR_LAYERS) * NKR_MU_CW) {1'b0}}, wgen_stg_row[NKR_LAYERS*NKR_MU_CW-1:0]
      };
    end else begin : g_full
      assign wgen_stg_rd_data = wgen_stg_row[MU_W-1:0];
    end
  endgenerate

endmodule
