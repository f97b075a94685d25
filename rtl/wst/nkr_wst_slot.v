// ============================================================================
// nkr_wst_slot.v  State, holds and tag of one store slot
// ============================================================================

module nkr_wst_slot #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input [WST_STAMP_W-1:0] now,
    input alloc_hit,
    input [WST_CTX_W-1:0] alloc_ctx,
    input [NKR_BUNDLE_W-1:0] alloc_bundle,
    input [WST_PINS-1:0] alloc_pin,
    input done_hit,
    input done_invalid,
    input taken_hit,
    input find_hit,
    input meta_hit,
    input meta_valid,
    input timeout_hit,
    input [WST_PORTS-1:0] reader_add,
    input [WST_PORTS-1:0] reader_sub,
    input [WST_PINS-1:0] pin_set,
    input [WST_PINS-1:0] pin_clr,
    input [NKR_WST_GENS-1:0] ctx_superseded,
    input [NKR_WST_GENS-1:0] ctx_held,
    output slot_in_use,
    output slot_mapped,
    output slot_freeable,
    output slot_estimating,
    output slot_pending,
    output slot_timeable,
    output slot_wait_d,
    output slot_valid,
    output slot_invalid,
    output [WST_CTX_W-1:0] slot_ctx,
    output [NKR_BUNDLE_W-1:0] slot_bundle,
    output [WST_STAMP_W-1:0] slot_stamp
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam WST_CTX_W = $clog2(NKR_WST_GENS);
  localparam WST_PINS = 2;
  localparam WST_PORTS = 2;
  localparam WST_STAMP_W = 17;
  localparam WST_READER_W = 4;

  // Slot states
  localparam WST_STATE_W = 3;
  localparam [WST_STATE_W-1:0] WST_EMPTY = 3'd0;
  localparam [WST_STATE_W-1:0] WST_ESTIMATING = 3'd1;
  localparam [WST_STATE_W-1:0] WST_ESTIMATED = 3'd2;
  localparam [WST_STATE_W-1:0] WST_WAIT_D = 3'd3;
  localparam [WST_STATE_W-1:0] WST_VALID = 3'd4;
  localparam [WST_STATE_W-1:0] WST_INVALID = 3'd5;

  reg [WST_STATE_W-1:0] wst_state_q;
  reg [WST_STATE_W-1:0] wst_state_d;
  reg [WST_CTX_W-1:0] wst_ctx_q;
  reg [NKR_BUNDLE_W-1:0] wst_bundle_q;
  reg [WST_STAMP_W-1:0] wst_stamp_q;
  reg wst_gram_pend_q;
  reg wst_wgen_hold_q;
  reg [WST_READER_W-1:0] wst_readers_q;
  reg [WST_PINS-1:0] wst_pin_q;

  // --------------------------------------------------------------------------
  // Decoded state
  // --------------------------------------------------------------------------
  wire wst_in_use = wst_state_q != WST_EMPTY;
  wire wst_estimating = wst_state_q == WST_ESTIMATING;
  wire wst_estimated = wst_state_q == WST_ESTIMATED;
  wire wst_wait_d = wst_state_q == WST_WAIT_D;
  wire wst_timeable = wst_estimated || wst_wait_d;
  wire wst_pending = wst_estimating || wst_timeable;

  // A slot of a superseded generation goes back to the free set once nobody
  // holds it. che holds it from allocation to che_done, whatever its state,
  // because a metadata write can close an estimating slot and che_done must
  // still land on the same bundle. gram holds it until it has read the
  // estimates, wgen from its find to its metadata write. A bundle still in
  // progress also holds its slot, because no client holds it between gram's
  // take and wgen's find. This adds a hold only in the timeable states, so
  // the bundle timeout ends it. Data REs of the generation that are still
  // queued hold every slot of it through the context's uplink hold.
  reg wst_che_hold_q;
  wire wst_freeable = wst_in_use && !wst_pending && ctx_superseded[wst_ctx_q] &&
      !wst_che_hold_q && !wst_gram_pend_q && !wst_wgen_hold_q &&
      wst_readers_q == {WST_READER_W{1'b0}} && wst_pin_q == {WST_PINS{1'b0}} &&
      !ctx_held[wst_ctx_q];

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  // The metadata write wins over a timeout in the same cycle, because the
  // weights made it in time.
  always @(*) begin
    wst_state_d = wst_state_q;
    if (done_hit && wst_estimating) begin
      wst_state_d = done_invalid ? WST_INVALID : WST_ESTIMATED;
    end
    if (taken_hit && wst_estimated) begin
      wst_state_d = WST_WAIT_D;
    end
    if (timeout_hit && wst_timeable) begin
      wst_state_d = WST_INVALID;
    end
    if (meta_hit && wst_pending) begin
      wst_state_d = (meta_valid && wst_wait_d) ? WST_VALID : WST_INVALID;
    end
  end

  // Reader count
  wire [WST_READER_W-1:0] wst_add_count = {{(WST_READER_W - 1) {1'b0}}, reader_add[0]} +
      {{(WST_READER_W - 1) {1'b0}}, reader_add[1]};
  wire [WST_READER_W-1:0] wst_sub_count = {{(WST_READER_W - 1) {1'b0}}, reader_sub[0]} +
      {{(WST_READER_W - 1) {1'b0}}, reader_sub[1]};

  // --------------------------------------------------------------------------
  // Slot registers
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_state_q     <= WST_EMPTY;
      wst_ctx_q       <= {WST_CTX_W{1'b0}};
      wst_bundle_q    <= {NKR_BUNDLE_W{1'b0}};
      wst_stamp_q     <= {WST_STAMP_W{1'b0}};
      wst_gram_pend_q <= 1'b0;
      wst_wgen_hold_q <= 1'b0;
      wst_che_hold_q  <= 1'b0;
      wst_readers_q   <= {WST_READER_W{1'b0}};
      wst_pin_q       <= {WST_PINS{1'b0}};
    end else if (alloc_hit) begin
      wst_state_q     <= WST_ESTIMATING;
      wst_ctx_q       <= alloc_ctx;
      wst_bundle_q    <= alloc_bundle;
      wst_che_hold_q  <= 1'b1;
      wst_gram_pend_q <= 1'b0;
      wst_wgen_hold_q <= 1'b0;
      wst_readers_q   <= {WST_READER_W{1'b0}};
      wst_pin_q       <= alloc_pin;
    end else if (wst_freeable) begin
      wst_state_q <= WST_EMPTY;
    end else begin
      wst_state_q   <= wst_state_d;
      wst_readers_q <= wst_readers_q + wst_add_count - wst_sub_count;
      wst_pin_q     <= (wst_pin_q & ~pin_clr) | pin_set;

      // gram reads every bundle che closes valid, whatever its state
      if (done_hit && wst_che_hold_q) begin
        wst_che_hold_q  <= 1'b0;
        wst_gram_pend_q <= !done_invalid;
      end else if (taken_hit) begin
        wst_gram_pend_q <= 1'b0;
      end
      if (done_hit && wst_estimating) begin
        wst_stamp_q <= now;
      end

      if (find_hit) begin
        wst_wgen_hold_q <= 1'b1;
      end else if (meta_hit) begin
        wst_wgen_hold_q <= 1'b0;
      end
    end
  end

  assign slot_in_use     = wst_in_use;
  assign slot_mapped     = wst_in_use && !wst_freeable;
  assign slot_freeable   = wst_freeable;
  assign slot_estimating = wst_estimating;
  assign slot_pending    = wst_pending;
  assign slot_timeable   = wst_timeable;
  assign slot_wait_d     = wst_wait_d;
  assign slot_valid      = wst_state_q == WST_VALID;
  assign slot_invalid    = wst_state_q == WST_INVALID;
  assign slot_ctx        = wst_ctx_q;
  assign slot_bundle     = wst_bundle_q;
  assign slot_stamp      = wst_stamp_q;

endmodule
