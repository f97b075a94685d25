// ============================================================================
// nkr_gram_read.v  Estimate reads from the weight store, rows out
// ============================================================================

module nkr_gram_read #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input                       clk,
    input                       rst_n,
    input                       queue_valid,
    input  [NKR_WST_SLOT_W-1:0] queue_slot,
    input  [     NKR_GEN_W-1:0] queue_gen,
    input  [  NKR_BUNDLE_W-1:0] queue_bundle,
    input                       queue_read,
    output                      queue_pop,
    output                      read_idle,
    output                      local_req,
    output [     NKR_GEN_W-1:0] local_gen,
    output [  NKR_BUNDLE_W-1:0] local_bundle,
    input                       local_gnt,
    input  [    GRAM_ENT_W-1:0] local_entry,
    input                       local_drop,
    output                      gram_rd_req,
    output [NKR_WST_SLOT_W-1:0] gram_rd_slot,
    output [NKR_QUAD_IDX_W-1:0] gram_rd_quad,
    input                       wst_gram_rd_gnt,
    input                       wst_gram_rd_valid,
    input  [    NKR_QUAD_W-1:0] wst_rd_data,
    output                      gram_taken_valid,
    output [NKR_WST_SLOT_W-1:0] gram_taken_slot,
    input                       shadow_load,
    input  [   GRAM_LEFT_W-1:0] shadow_left,
    output                      row_valid,
    output [     NKR_ROW_W-1:0] row_data,
    output                      row_first,
    output                      row_last,
    output [    GRAM_ENT_W-1:0] row_entry
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam GRAM_ENT_W = 2;
  localparam GRAM_BEAT_W = (NKR_GB_BEATS > 1) ? $clog2(NKR_GB_BEATS) : 1;
  localparam GRAM_LEFT_W = GRAM_BEAT_W + 1;

  // A bundle may start behind another that has not reached the shadow yet
  // when its rows outlast the drain of that one.
  localparam GRAM_OVERLAP = NKR_ANTENNAS >= NKR_GB_BEATS + 2;

  localparam [NKR_QUAD_IDX_W-1:0] GRAM_QUAD_LAST = {NKR_QUAD_IDX_W{1'b1}};
  localparam [NKR_QUAD_IDX_W-1:0] GRAM_QUAD_ONE = 1;
  localparam [GRAM_LEFT_W-1:0] GRAM_ROWS_ONE = 1;
  localparam integer GRAM_ROWS_ALL_I = (NKR_ANTENNAS < NKR_GB_BEATS) ? NKR_ANTENNAS : NKR_GB_BEATS;
  localparam [GRAM_LEFT_W-1:0] GRAM_ROWS_ALL = GRAM_ROWS_ALL_I[GRAM_LEFT_W-1:0];

  // ==========================================================================
  // Bundle start
  // ==========================================================================
  // A bundle starts when the merge buffer has a place for it and the shadow
  // will be free when its last row arrives. A bundle that is not to be read
  // (che closed it invalid) becomes a single zero row.
  reg [1:0] gram_inflight_q;
  reg gram_active_q;
  reg gram_zero_q;
  reg [NKR_WST_SLOT_W-1:0] gram_slot_q;
  reg [NKR_QUAD_IDX_W-1:0] gram_quad_q;
  reg [GRAM_ENT_W-1:0] gram_entry_q;

  // Rows of the new bundle, capped at the drain length for the compare
  wire [GRAM_LEFT_W-1:0] gram_rows_new = queue_read ? GRAM_ROWS_ALL : GRAM_ROWS_ONE;
  wire gram_room = (gram_inflight_q == 2'd0 && shadow_left <= gram_rows_new) ||
      (GRAM_OVERLAP && gram_inflight_q == 2'd1 && queue_read);

  // A stale bundle is dropped without reading, and its slot is released
  // with a taken pulse, so no request is made while the last quad of the
  // bundle ahead arrives and takes the pulse.
  wire gram_last_arrives;
  wire gram_idle = !gram_active_q;

  assign local_req    = queue_valid && gram_idle && gram_room && !gram_last_arrives;
  assign read_idle    = gram_idle && !gram_last_arrives;
  assign local_gen    = queue_gen;
  assign local_bundle = queue_bundle;

  wire gram_start = local_req && local_gnt;
  wire gram_drop = local_req && local_drop;

  assign queue_pop = gram_start || gram_drop;

  // ==========================================================================
  // Quad reads
  // ==========================================================================
  // One read is in flight at a time. The next is asked once the row being
  // presented is the second of its quad or later, so its data lands as the
  // last row leaves.
  reg gram_out_q;
  reg gram_out_first_q;
  reg gram_out_last_q;
  reg [GRAM_ENT_W-1:0] gram_out_entry_q;
  reg [NKR_WST_SLOT_W-1:0] gram_out_slot_q;
  reg gram_buf_valid_q;
  reg gram_buf_zero_q;
  reg gram_buf_first_q;
  reg gram_buf_last_q;
  reg [GRAM_ENT_W-1:0] gram_buf_entry_q;
  reg [1:0] gram_buf_row_q;
  reg [NKR_QUAD_W-1:0] gram_buf_data_q;

  wire gram_buf_free_soon = !gram_buf_valid_q || (!gram_buf_zero_q && gram_buf_row_q != 2'd0);
  wire gram_req = gram_active_q && !gram_zero_q && !gram_out_q && gram_buf_free_soon;
  wire gram_gnt = gram_req && wst_gram_rd_gnt;
  wire gram_quad_last = gram_quad_q == GRAM_QUAD_LAST;
  wire gram_zero_go = gram_active_q && gram_zero_q && !gram_out_q && !gram_buf_valid_q;

  assign gram_last_arrives = wst_gram_rd_valid && gram_out_last_q;

  // Row presented this cycle
  wire gram_row_valid = gram_buf_valid_q;
  wire gram_row_end = gram_buf_zero_q || gram_buf_row_q == 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_inflight_q  <= 2'd0;
      gram_active_q    <= 1'b0;
      gram_zero_q      <= 1'b0;
      gram_slot_q      <= {NKR_WST_SLOT_W{1'b0}};
      gram_quad_q      <= {NKR_QUAD_IDX_W{1'b0}};
      gram_entry_q     <= {GRAM_ENT_W{1'b0}};
      gram_out_q       <= 1'b0;
      gram_out_first_q <= 1'b0;
      gram_out_last_q  <= 1'b0;
      gram_out_entry_q <= {GRAM_ENT_W{1'b0}};
      gram_out_slot_q  <= {NKR_WST_SLOT_W{1'b0}};
      gram_buf_valid_q <= 1'b0;
      gram_buf_zero_q  <= 1'b0;
      gram_buf_first_q <= 1'b0;
      gram_buf_last_q  <= 1'b0;
      gram_buf_entry_q <= {GRAM_ENT_W{1'b0}};
      gram_buf_row_q   <= 2'd0;
    end else begin
      // Bundles between start and shadow
      case ({
        gram_start, shadow_load
      })
        2'b10:   gram_inflight_q <= gram_inflight_q + 2'd1;
        2'b01:   gram_inflight_q <= gram_inflight_q - 2'd1;
        default: gram_inflight_q <= gram_inflight_q;
      endcase

      // Current bundle
      if (gram_start) begin
        gram_active_q <= 1'b1;
        gram_zero_q   <= !queue_read;
        gram_slot_q   <= queue_slot;
        gram_quad_q   <= {NKR_QUAD_IDX_W{1'b0}};
        gram_entry_q  <= local_entry;
      end else if (gram_gnt) begin
        gram_quad_q <= gram_quad_q + GRAM_QUAD_ONE;
        if (gram_quad_last) begin
          gram_active_q <= 1'b0;
        end
      end else if (gram_zero_go) begin
        gram_active_q <= 1'b0;
      end

      // Read in flight
      if (gram_gnt) begin
        gram_out_q       <= 1'b1;
        gram_out_first_q <= gram_quad_q == {NKR_QUAD_IDX_W{1'b0}};
        gram_out_last_q  <= gram_quad_last;
        gram_out_entry_q <= gram_entry_q;
        gram_out_slot_q  <= gram_slot_q;
      end else if (wst_gram_rd_valid) begin
        gram_out_q <= 1'b0;
      end

      // Quad buffer
      if (wst_gram_rd_valid && gram_out_q) begin
        gram_buf_valid_q <= 1'b1;
        gram_buf_zero_q  <= 1'b0;
        gram_buf_first_q <= gram_out_first_q;
        gram_buf_last_q  <= gram_out_last_q;
        gram_buf_entry_q <= gram_out_entry_q;
        gram_buf_row_q   <= 2'd0;
      end else if (gram_zero_go) begin
        gram_buf_valid_q <= 1'b1;
        gram_buf_zero_q  <= 1'b1;
        gram_buf_first_q <= 1'b1;
        gram_buf_last_q  <= 1'b1;
        gram_buf_entry_q <= gram_entry_q;
        gram_buf_row_q   <= 2'd0;
      end else if (gram_row_valid) begin
        gram_buf_row_q <= gram_buf_row_q + 2'd1;
        if (gram_row_end) begin
          gram_buf_valid_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (wst_gram_rd_valid && gram_out_q) begin
      gram_buf_data_q <= wst_rd_data;
    end
  end

  // ==========================================================================
  // Taken pulse
  // ==========================================================================
  // Registered, because a dropped bundle is known only at the end of the
  // merge buffer lookup.
  reg                      gram_taken_q;
  reg [NKR_WST_SLOT_W-1:0] gram_taken_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_taken_q      <= 1'b0;
      gram_taken_slot_q <= {NKR_WST_SLOT_W{1'b0}};
    end else begin
      gram_taken_q <= gram_last_arrives || (gram_drop && queue_read);
      if (gram_last_arrives || gram_drop) begin
        gram_taken_slot_q <= gram_last_arrives ? gram_out_slot_q : queue_slot;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign gram_rd_req      = gram_req;
  assign gram_rd_slot     = gram_slot_q;
  assign gram_rd_quad     = gram_quad_q;
  assign gram_taken_valid = gram_taken_q;
  assign gram_taken_slot  = gram_taken_slot_q;

  assign row_valid        = gram_row_valid;
  reg [NKR_ROW_W-1:0] gram_row_sel;

  always @(*) begin
    case (gram_buf_row_q)
      2'd0:    gram_row_sel = gram_buf_data_q[0*NKR_ROW_W+:NKR_ROW_W];
      2'd1:    gram_row_sel = gram_buf_data_q[1*NKR_ROW_W+:NKR_ROW_W];
      2'd2:    gram_row_sel = gram_buf_data_q[2*NKR_ROW_W+:NKR_ROW_W];
      default: gram_row_sel = gram_buf_data_q[3*NKR_ROW_W+:NKR_ROW_W];
    endcase
  end

  assign row_data  = gram_buf_zero_q ? {NKR_ROW_W{1'b0}} : gram_row_sel;
  assign row_first = gram_buf_first_q && gram_buf_row_q == 2'd0;
  assign row_last  = gram_buf_last_q && gram_row_end;
  assign row_entry = gram_buf_entry_q;

endmodule
