// ============================================================================
// nkr_wgen_row.v  Estimate reads, mu load and row issue to the array
// ============================================================================

module nkr_wgen_row #(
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
    input [CTXS*NKR_WST_SLOT_W-1:0] wgen_ctx_slot,
    // Only the shift fields c_l and gsh_l are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input [CTXS*FIELDS_W-1:0] wgen_ctx_fields,
    /* verilator lint_on UNUSEDSIGNAL */
    input [CTXS*ROW_CNT_W-1:0] wgen_ctx_rows,
    output wgen_stg_rd_en,
    output wgen_stg_rd_ctx,
    output [ROW_IDX_W-1:0] wgen_stg_rd_row,
    input [MU_W-1:0] wgen_stg_rd_data,
    output wgen_rd_req,
    output [NKR_WST_SLOT_W-1:0] wgen_rd_slot,
    output [NKR_QUAD_IDX_W-1:0] wgen_rd_quad,
    input wst_wgen_rd_gnt,
    input wst_wgen_rd_valid,
    input [NKR_QUAD_W-1:0] wst_rd_data,
    output reg wgen_mac_mu_valid,
    output reg [ROW_IDX_W-1:0] wgen_mac_mu_row,
    output [MU_W-1:0] wgen_mac_mu_data,
    output reg [NKR_IR_GSH_W-1:0] wgen_mac_mu_gsh,
    output wgen_mac_row_valid,
    input mac_wgen_row_ready,
    output [LANE_ROW_W-1:0] wgen_mac_row_data,
    input wgen_wb_quad_done
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam CTXS = 2;
  localparam ROW_IDX_W = (NKR_LAYERS > 1) ? $clog2(NKR_LAYERS) : 1;
  localparam ROW_CNT_W = $clog2(NKR_LAYERS + 1);
  localparam FIELDS_W = NKR_LAYERS * NKR_IB_FIELD_W;
  localparam MU_W = NKR_LANES * NKR_MU_CW;
  localparam LANE_ROW_W = NKR_LANES * NKR_WORD_W;
  localparam ANT_CNT_W = $clog2(NKR_ANTENNAS + 1);

  // Estimate quads buffered or in flight
  localparam QBUF_DEPTH = 4;
  localparam QBUF_ADDR_W = 2;
  localparam QBUF_W = NKR_QUAD_W;

  // Rows between issue and the write of their weights: the column assembly
  // and four queued quads, less one so a completed quad always finds room
  localparam WB_QUADS = 4;
  localparam ROW_CREDITS = 4 * WB_QUADS + 3;
  localparam CREDIT_W = $clog2(ROW_CREDITS + 1);

  localparam [QBUF_ADDR_W:0] QBUF_FULL = QBUF_DEPTH;
  localparam [QBUF_ADDR_W:0] QBUF_ONE = 1;
  localparam [NKR_QUAD_IDX_W-1:0] QUAD_ONE = 1;
  localparam integer QUADS_LESS_ONE = NKR_QUADS - 1;
  localparam [NKR_QUAD_IDX_W-1:0] QUAD_LAST = QUADS_LESS_ONE[NKR_QUAD_IDX_W-1:0];
  localparam [ROW_IDX_W-1:0] ROW_IDX_ONE = 1;
  localparam integer LAYERS_LESS_ONE = NKR_LAYERS - 1;
  localparam [ROW_IDX_W-1:0] ROW_IDX_LAST = LAYERS_LESS_ONE[ROW_IDX_W-1:0];
  localparam [ANT_CNT_W-1:0] ANT_CNT_ONE = 1;
  localparam integer ANTENNAS_INT = NKR_ANTENNAS;
  localparam [ANT_CNT_W-1:0] ANT_CNT_ALL = ANTENNAS_INT[ANT_CNT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;
  localparam [CREDIT_W-1:0] CREDIT_QUAD = 4;
  localparam integer CREDITS_INT = ROW_CREDITS;
  localparam [CREDIT_W-1:0] CREDIT_ALL = CREDITS_INT[CREDIT_W-1:0];

  // --------------------------------------------------------------------------
  // Estimate reads, in bundle order
  // --------------------------------------------------------------------------
  reg wgen_rd_ctx_q;
  reg [NKR_QUAD_IDX_W-1:0] wgen_rd_quad_q;
  reg [CTXS-1:0] wgen_rd_done_q;
  reg [QBUF_ADDR_W:0] wgen_qbuf_resv_q;
  wire wgen_qbuf_pop;

  wire wgen_rd_live = wgen_ctx_busy[wgen_rd_ctx_q] && wgen_ctx_found[wgen_rd_ctx_q]
      && !wgen_rd_done_q[wgen_rd_ctx_q];
  wire wgen_rd_skip = wgen_rd_live && wgen_ctx_skip[wgen_rd_ctx_q];
  wire wgen_rd_grant = wgen_rd_req && wst_wgen_rd_gnt;
  wire wgen_rd_end = wgen_rd_skip || (wgen_rd_grant && wgen_rd_quad_q == QUAD_LAST);

  // A read holds its request until granted, and is asked for only when its
  // quad has a place waiting
  assign wgen_rd_req  = wgen_rd_live && !wgen_ctx_skip[wgen_rd_ctx_q]
      && wgen_qbuf_resv_q != QBUF_FULL;
  assign wgen_rd_slot = wgen_ctx_slot[wgen_rd_ctx_q*NKR_WST_SLOT_W+:NKR_WST_SLOT_W];
  assign wgen_rd_quad = wgen_rd_quad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgen_rd_ctx_q    <= 1'b0;
      wgen_rd_quad_q   <= {NKR_QUAD_IDX_W{1'b0}};
      wgen_rd_done_q   <= {CTXS{1'b0}};
      wgen_qbuf_resv_q <= {(QBUF_ADDR_W + 1) {1'b0}};
    end else begin
      if (wgen_alloc_valid) begin
        wgen_rd_done_q[wgen_alloc_ctx] <= 1'b0;
      end
      if (wgen_rd_grant) begin
        wgen_rd_quad_q <= wgen_rd_end ? {NKR_QUAD_IDX_W{1'b0}} : wgen_rd_quad_q + QUAD_ONE;
      end
      if (wgen_rd_end) begin
        wgen_rd_done_q[wgen_rd_ctx_q] <= 1'b1;
        wgen_rd_ctx_q                 <= !wgen_rd_ctx_q;
      end
      case ({
        wgen_rd_grant, wgen_qbuf_pop
      })
        2'b10:   wgen_qbuf_resv_q <= wgen_qbuf_resv_q + QBUF_ONE;
        2'b01:   wgen_qbuf_resv_q <= wgen_qbuf_resv_q - QBUF_ONE;
        default: wgen_qbuf_resv_q <= wgen_qbuf_resv_q;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Estimate quad buffer
  // --------------------------------------------------------------------------
  wire                 wgen_qbuf_valid;
  wire [   QBUF_W-1:0] wgen_qbuf_head;

  // Reads are only asked for with a place reserved, so the buffer is never
  // full when a quad arrives. Its flags are watched by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 wgen_qbuf_wr_ready;
  wire [QBUF_ADDR_W:0] wgen_qbuf_count;
  /* verilator lint_on UNUSEDSIGNAL */

  nkr_fifo_ram #(
      .WIDTH (QBUF_W),
      .DEPTH (QBUF_DEPTH),
      .ADDR_W(QBUF_ADDR_W)
  ) u_quad_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wst_wgen_rd_valid),
      .wr_ready(wgen_qbuf_wr_ready),
      .wr_data (wst_rd_data),
      .rd_valid(wgen_qbuf_valid),
      .rd_ready(wgen_qbuf_pop),
      .rd_data (wgen_qbuf_head),
      .count   (wgen_qbuf_count)
  );

  // --------------------------------------------------------------------------
  // Array stage: mu rows of a bundle, then its estimate rows
  // --------------------------------------------------------------------------
  reg wgen_arr_ctx_q;
  reg wgen_arr_rows_q;
  reg [CTXS-1:0] wgen_arr_done_q;
  reg [ROW_IDX_W-1:0] wgen_mu_row_q;
  reg [1:0] wgen_quad_row_q;
  reg [ANT_CNT_W-1:0] wgen_rows_loaded_q;
  reg [ANT_CNT_W-1:0] wgen_rows_taken_q;
  reg [CREDIT_W-1:0] wgen_credit_used_q;
  reg wgen_row_valid_q;
  reg [LANE_ROW_W-1:0] wgen_row_data_q;

  wire [FIELDS_W-1:0] wgen_arr_fields = wgen_ctx_fields[wgen_arr_ctx_q*FIELDS_W+:FIELDS_W];
  wire [ROW_CNT_W-1:0] wgen_arr_rows_in = wgen_ctx_rows[wgen_arr_ctx_q*ROW_CNT_W+:ROW_CNT_W];
  wire wgen_arr_live = wgen_ctx_busy[wgen_arr_ctx_q] && wgen_ctx_found[wgen_arr_ctx_q]
      && !wgen_arr_done_q[wgen_arr_ctx_q];
  wire wgen_arr_skip = wgen_arr_live && wgen_ctx_skip[wgen_arr_ctx_q];

  // mu row r is read once its last beat is in the staging RAM
  wire wgen_mu_read = wgen_arr_live && !wgen_ctx_skip[wgen_arr_ctx_q] && !wgen_arr_rows_q
      && {1'b0, wgen_mu_row_q} < wgen_arr_rows_in;
  wire wgen_mu_end = wgen_mu_read && wgen_mu_row_q == ROW_IDX_LAST;

  assign wgen_stg_rd_en  = wgen_mu_read;
  assign wgen_stg_rd_ctx = wgen_arr_ctx_q;
  assign wgen_stg_rd_row = wgen_mu_row_q;

  wire [NKR_IR_GSH_W-1:0] wgen_mu_gsh =
      wgen_arr_fields[wgen_mu_row_q*NKR_IB_FIELD_W+NKR_IR_GSH_LSB+:NKR_IR_GSH_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgen_mac_mu_valid <= 1'b0;
    end else begin
      wgen_mac_mu_valid <= wgen_mu_read;
    end
  end

  always @(posedge clk) begin
    if (wgen_mu_read) begin
      wgen_mac_mu_row <= wgen_mu_row_q;
      wgen_mac_mu_gsh <= wgen_mu_gsh;
    end
  end

  assign wgen_mac_mu_data = wgen_stg_rd_data;

  // Row issue, one row of the head quad at a time
  wire wgen_row_take = wgen_row_valid_q && mac_wgen_row_ready;
  wire wgen_row_load = wgen_arr_live && wgen_arr_rows_q && wgen_qbuf_valid
      && wgen_rows_loaded_q != ANT_CNT_ALL && wgen_credit_used_q != CREDIT_ALL
      && (!wgen_row_valid_q || mac_wgen_row_ready);
  wire wgen_rows_end = wgen_row_take && wgen_rows_taken_q == ANT_CNT_ALL - ANT_CNT_ONE;
  wire wgen_arr_end = wgen_arr_skip || wgen_rows_end;

  assign wgen_qbuf_pop = wgen_row_load && wgen_quad_row_q == 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgen_arr_ctx_q     <= 1'b0;
      wgen_arr_rows_q    <= 1'b0;
      wgen_arr_done_q    <= {CTXS{1'b0}};
      wgen_mu_row_q      <= {ROW_IDX_W{1'b0}};
      wgen_quad_row_q    <= 2'd0;
      wgen_rows_loaded_q <= {ANT_CNT_W{1'b0}};
      wgen_rows_taken_q  <= {ANT_CNT_W{1'b0}};
      wgen_credit_used_q <= {CREDIT_W{1'b0}};
      wgen_row_valid_q   <= 1'b0;
    end else begin
      if (wgen_alloc_valid) begin
        wgen_arr_done_q[wgen_alloc_ctx] <= 1'b0;
      end
      if (wgen_mu_read) begin
        wgen_mu_row_q <= wgen_mu_end ? {ROW_IDX_W{1'b0}} : wgen_mu_row_q + ROW_IDX_ONE;
      end
      if (wgen_mu_end) begin
        wgen_arr_rows_q <= 1'b1;
      end
      if (wgen_row_load) begin
        wgen_quad_row_q    <= wgen_quad_row_q + 2'd1;
        wgen_rows_loaded_q <= wgen_rows_loaded_q + ANT_CNT_ONE;
      end
      if (wgen_row_take) begin
        wgen_rows_taken_q <= wgen_rows_taken_q + ANT_CNT_ONE;
      end
      if (wgen_row_load) begin
        wgen_row_valid_q <= 1'b1;
      end else if (wgen_row_take) begin
        wgen_row_valid_q <= 1'b0;
      end
      if (wgen_arr_end) begin
        wgen_arr_done_q[wgen_arr_ctx_q] <= 1'b1;
        wgen_arr_ctx_q                  <= !wgen_arr_ctx_q;
        wgen_arr_rows_q                 <= 1'b0;
        wgen_rows_loaded_q              <= {ANT_CNT_W{1'b0}};
        wgen_rows_taken_q               <= {ANT_CNT_W{1'b0}};
      end
      case ({
        wgen_row_load, wgen_wb_quad_done
      })
        2'b10:   wgen_credit_used_q <= wgen_credit_used_q + CREDIT_ONE;
        2'b01:   wgen_credit_used_q <= wgen_credit_used_q - CREDIT_QUAD;
        2'b11:   wgen_credit_used_q <= wgen_credit_used_q + CREDIT_ONE - CREDIT_QUAD;
        default: wgen_credit_used_q <= wgen_credit_used_q;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Pre-shift of the row, u_j = sat_18(conj(h_j) << c_j)
  // --------------------------------------------------------------------------
  wire [ NKR_ROW_W-1:0] wgen_head_row = wgen_qbuf_head[wgen_quad_row_q*NKR_ROW_W+:NKR_ROW_W];
  wire [LANE_ROW_W-1:0] wgen_row_u;

  genvar lane;
  generate
    for (lane = 0; lane < NKR_LANES; lane = lane + 1) begin : g_lane
      if (lane < NKR_LAYERS) begin : g_used
        nkr_wgen_pre u_pre (
            .pre_h    (wgen_head_row[lane*NKR_WORD_W+:NKR_WORD_W]),
            .pre_shift(wgen_arr_fields[lane*NKR_IB_FIELD_W+NKR_IR_CSH_LSB+:NKR_IR_CSH_W]),
            .pre_u    (wgen_row_u[lane*NKR_WORD_W+:NKR_WORD_W])
        );
      end else begin : g_idle
        assign wgen_row_u[lane*NKR_WORD_W+:NKR_WORD_W] = {NKR_WORD_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (wgen_row_load) begin
      wgen_row_data_q <= wgen_row_u;
    end
  end

  assign wgen_mac_row_valid = wgen_row_valid_q;
  assign wgen_mac_row_data  = wgen_row_data_q;

endmodule
