// ============================================================================
// nkr_wgen_wb.v  Weight column write-back and slot metadata
// ============================================================================

module nkr_wgen_wb #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input wgen_alloc_valid,
    input wgen_alloc_ctx,
    input [CTXS-1:0] wgen_ctx_busy,
    input [CTXS-1:0] wgen_ctx_found,
    input [CTXS-1:0] wgen_ctx_skip,
    input [CTXS-1:0] wgen_ctx_invalid,
    input [CTXS-1:0] wgen_ctx_ok,
    input [CTXS*NKR_WST_SLOT_W-1:0] wgen_ctx_slot,
    // The shifts c_l and gsh_l of a field row are not part of the metadata
    /* verilator lint_off UNUSEDSIGNAL */
    input [CTXS*FIELDS_W-1:0] wgen_ctx_fields,
    /* verilator lint_on UNUSEDSIGNAL */
    input [CTXS*NKR_UF16_W-1:0] wgen_ctx_noise,
    input [CTXS*NKR_BF_W-1:0] wgen_ctx_flags,
    input mac_wgen_col_valid,
    input [NKR_ROW_W-1:0] mac_wgen_col_data,
    input [NKR_LAYERS-1:0] mac_wgen_col_sat,
    output wgen_wr_req,
    output [NKR_WST_SLOT_W-1:0] wgen_wr_slot,
    output [NKR_QUAD_IDX_W-1:0] wgen_wr_quad,
    output [NKR_QUAD_W-1:0] wgen_wr_data,
    input wst_wgen_wr_gnt,
    output wgen_wb_quad_done,
    output reg wgen_meta_valid,
    output reg [NKR_WST_SLOT_W-1:0] wgen_meta_slot,
    output reg [NKR_META_W-1:0] wgen_meta_data,
    output reg wgen_meta_state_valid,
    output reg wgen_free_valid,
    output reg wgen_free_ctx,
    output reg wgen_sat_event
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam CTXS = 2;
  localparam FIELDS_W = NKR_LAYERS * NKR_IB_FIELD_W;
  localparam ANT_CNT_W = $clog2(NKR_ANTENNAS);
  localparam WB_DEPTH = 4;
  localparam WB_ADDR_W = 2;
  localparam WB_W = 1 + NKR_QUAD_IDX_W + NKR_QUAD_W;
  localparam LAYER_META_W = NKR_MT_LAYER_W * NKR_LAYERS;

  // Per-layer metadata is the tail of a field row, wsh to sinr
  localparam FIELD_META_LSB = NKR_IR_WSH_LSB;

  localparam [ANT_CNT_W-1:0] ANT_CNT_ONE = 1;
  localparam integer ANTENNAS_LESS_ONE = NKR_ANTENNAS - 1;
  localparam [ANT_CNT_W-1:0] ANT_CNT_LAST = ANTENNAS_LESS_ONE[ANT_CNT_W-1:0];
  localparam integer QUADS_LESS_ONE = NKR_QUADS - 1;
  localparam [NKR_QUAD_IDX_W-1:0] QUAD_LAST = QUADS_LESS_ONE[NKR_QUAD_IDX_W-1:0];

  // --------------------------------------------------------------------------
  // Column assembly, four antennas a quad
  // --------------------------------------------------------------------------
  reg wgen_col_ctx_q;
  reg [ANT_CNT_W-1:0] wgen_col_ant_q;
  reg [CTXS-1:0] wgen_col_done_q;
  reg [CTXS-1:0] wgen_sat_q;
  reg [3*NKR_ROW_W-1:0] wgen_asm_q;

  wire wgen_col_live = wgen_ctx_busy[wgen_col_ctx_q] && wgen_ctx_found[wgen_col_ctx_q]
      && !wgen_col_done_q[wgen_col_ctx_q];
  wire wgen_col_skip = wgen_col_live && wgen_ctx_skip[wgen_col_ctx_q];
  wire wgen_col_last = mac_wgen_col_valid && wgen_col_ant_q == ANT_CNT_LAST;
  wire wgen_col_end = wgen_col_skip || wgen_col_last;
  wire wgen_quad_push = mac_wgen_col_valid && wgen_col_ant_q[1:0] == 2'b11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgen_col_ctx_q  <= 1'b0;
      wgen_col_ant_q  <= {ANT_CNT_W{1'b0}};
      wgen_col_done_q <= {CTXS{1'b0}};
      wgen_sat_q      <= {CTXS{1'b0}};
    end else begin
      if (wgen_alloc_valid) begin
        wgen_col_done_q[wgen_alloc_ctx] <= 1'b0;
        wgen_sat_q[wgen_alloc_ctx]      <= 1'b0;
      end
      if (mac_wgen_col_valid) begin
        wgen_col_ant_q <= wgen_col_last ? {ANT_CNT_W{1'b0}} : wgen_col_ant_q + ANT_CNT_ONE;
        if (|mac_wgen_col_sat) begin
          wgen_sat_q[wgen_col_ctx_q] <= 1'b1;
        end
      end
      if (wgen_col_end) begin
        wgen_col_done_q[wgen_col_ctx_q] <= 1'b1;
        wgen_col_ctx_q                  <= !wgen_col_ctx_q;
      end
    end
  end

  integer asm_row;
  always @(posedge clk) begin
    for (asm_row = 0; asm_row < 3; asm_row = asm_row + 1) begin
      if (mac_wgen_col_valid && wgen_col_ant_q[1:0] == asm_row[1:0]) begin
        wgen_asm_q[asm_row*NKR_ROW_W+:NKR_ROW_W] <= mac_wgen_col_data;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Weight quad writes, in place of the estimates
  // --------------------------------------------------------------------------
  wire               wgen_wb_valid;
  wire               wgen_wb_pop;
  wire [   WB_W-1:0] wgen_wb_head;

  // The row credits keep a place free for every completed quad. The flags
  // are watched by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               wgen_wb_wr_ready;
  wire [WB_ADDR_W:0] wgen_wb_count;
  /* verilator lint_on UNUSEDSIGNAL */

  nkr_fifo_ram #(
      .WIDTH (WB_W),
      .DEPTH (WB_DEPTH),
      .ADDR_W(WB_ADDR_W)
  ) u_write_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wgen_quad_push),
      .wr_ready(wgen_wb_wr_ready),
      .wr_data ({wgen_col_ctx_q, wgen_col_ant_q[ANT_CNT_W-1:2], mac_wgen_col_data, wgen_asm_q}),
      .rd_valid(wgen_wb_valid),
      .rd_ready(wgen_wb_pop),
      .rd_data (wgen_wb_head),
      .count   (wgen_wb_count)
  );

  wire wgen_wb_ctx = wgen_wb_head[WB_W-1];

  // Quads of a bundle whose inverse frame had the wrong length are dropped,
  // so its slot keeps the estimates and is marked invalid
  wire wgen_wb_drop = wgen_ctx_invalid[wgen_wb_ctx];
  assign wgen_wb_pop       = wgen_wb_valid && (wst_wgen_wr_gnt || wgen_wb_drop);

  assign wgen_wr_req       = wgen_wb_valid && !wgen_wb_drop;
  assign wgen_wr_slot      = wgen_ctx_slot[wgen_wb_ctx*NKR_WST_SLOT_W+:NKR_WST_SLOT_W];
  assign wgen_wr_quad      = wgen_wb_head[NKR_QUAD_W+:NKR_QUAD_IDX_W];
  assign wgen_wr_data      = wgen_wb_head[NKR_QUAD_W-1:0];
  assign wgen_wb_quad_done = wgen_wb_pop;

  // --------------------------------------------------------------------------
  // Metadata, after the last quad of the bundle is written
  // --------------------------------------------------------------------------
  reg [CTXS-1:0] wgen_written_q;
  reg wgen_meta_ctx_q;

  wire wgen_last_write = wgen_wb_pop && wgen_wr_quad == QUAD_LAST;
  wire wgen_meta_live = wgen_ctx_busy[wgen_meta_ctx_q] && wgen_ctx_found[wgen_meta_ctx_q]
      && !wgen_free_valid;
  wire wgen_meta_skip = wgen_ctx_skip[wgen_meta_ctx_q];
  wire wgen_meta_go = wgen_meta_live && (wgen_meta_skip || wgen_written_q[wgen_meta_ctx_q]);

  // A bundle that found no slot has nothing to mark
  wire wgen_meta_write = wgen_meta_go && wgen_ctx_ok[wgen_meta_ctx_q];
  wire wgen_meta_bad = wgen_meta_skip || wgen_ctx_invalid[wgen_meta_ctx_q];
  wire wgen_meta_sat = !wgen_meta_bad && wgen_sat_q[wgen_meta_ctx_q];

  wire [FIELDS_W-1:0] wgen_meta_fields = wgen_ctx_fields[wgen_meta_ctx_q*FIELDS_W+:FIELDS_W];
  reg [LAYER_META_W-1:0] wgen_layer_meta;
  reg [NKR_BF_W-1:0] wgen_meta_flags;
  integer layer_idx;

  always @(*) begin
    for (layer_idx = 0; layer_idx < NKR_LAYERS; layer_idx = layer_idx + 1) begin
      wgen_layer_meta[layer_idx*NKR_MT_LAYER_W+:NKR_MT_LAYER_W] = wgen_meta_bad
          ? {NKR_MT_LAYER_W{1'b0}}
          : wgen_meta_fields[layer_idx*NKR_IB_FIELD_W+FIELD_META_LSB+:NKR_MT_LAYER_W];
    end
    wgen_meta_flags = wgen_ctx_flags[wgen_meta_ctx_q*NKR_BF_W+:NKR_BF_W];
    wgen_meta_flags[NKR_BF_WEIGHT_SAT] = wgen_meta_flags[NKR_BF_WEIGHT_SAT] || wgen_meta_sat;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgen_written_q  <= {CTXS{1'b0}};
      wgen_meta_ctx_q <= 1'b0;
      wgen_meta_valid <= 1'b0;
      wgen_free_valid <= 1'b0;
      wgen_free_ctx   <= 1'b0;
      wgen_sat_event  <= 1'b0;
    end else begin
      if (wgen_alloc_valid) begin
        wgen_written_q[wgen_alloc_ctx] <= 1'b0;
      end
      if (wgen_last_write) begin
        wgen_written_q[wgen_wb_ctx] <= 1'b1;
      end
      wgen_meta_valid <= wgen_meta_write;
      wgen_free_valid <= wgen_meta_go;
      wgen_sat_event  <= wgen_meta_go && wgen_meta_sat;
      if (wgen_meta_go) begin
        wgen_free_ctx   <= wgen_meta_ctx_q;
        wgen_meta_ctx_q <= !wgen_meta_ctx_q;
      end
    end
  end

  always @(posedge clk) begin
    if (wgen_meta_go) begin
      wgen_meta_slot <= wgen_ctx_slot[wgen_meta_ctx_q*NKR_WST_SLOT_W+:NKR_WST_SLOT_W];
      wgen_meta_state_valid <= !wgen_ctx_invalid[wgen_meta_ctx_q];
      wgen_meta_data <= {
        wgen_meta_flags, wgen_ctx_noise[wgen_meta_ctx_q*NKR_UF16_W+:NKR_UF16_W], wgen_layer_meta
      };
    end
  end

endmodule
