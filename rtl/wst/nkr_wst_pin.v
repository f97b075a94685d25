// ============================================================================
// nkr_wst_pin.v  Downlink pin contexts
// ============================================================================

module nkr_wst_pin #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input bind_v_s1,
    input bind_sel_s1,
    input [WST_GENS-1:0] bind_ctx_hit,
    input unpin_v_s1,
    input unpin_sel_s1,
    input [WST_SLOTS-1:0] unpin_eq_s1,
    input release_v_s1,
    input release_sel_s1,
    input [WST_CTX_W-1:0] alloc_ctx,
    input [WST_SLOTS-1:0] slot_mapped,
    input [WST_SLOTS*WST_CTX_W-1:0] slot_ctx,
    input [WST_GENS*NKR_SNAP_W-1:0] ctx_snap,
    output [WST_SLOTS-1:0] pin0_set,
    output [WST_SLOTS-1:0] pin1_set,
    output [WST_SLOTS-1:0] pin0_clr,
    output [WST_SLOTS-1:0] pin1_clr,
    output [WST_PINS-1:0] alloc_pin,
    output [WST_GENS-1:0] ctx_pinned,
    output bind_done_s2,
    output bind_ok_s2,
    output [NKR_SNAP_W-1:0] bind_snap_s2
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam WST_CTX_W = $clog2(NKR_WST_GENS);
  localparam WST_GENS = NKR_WST_GENS;
  localparam WST_SLOTS = NKR_WST_SLOTS;
  localparam WST_SLOT_W = NKR_WST_SLOT_W;
  localparam WST_PINS = 2;

  localparam [WST_SLOTS-1:0] WST_SLOTS_ALL = {WST_SLOTS{1'b1}};
  localparam [WST_SLOTS-1:0] WST_SLOTS_NONE = {WST_SLOTS{1'b0}};

  genvar s;
  genvar c;

  // One-hot context to index
  function [WST_CTX_W-1:0] ctx_index;
    input [WST_GENS-1:0] hit;
    integer g;
    begin
      ctx_index = {WST_CTX_W{1'b0}};
      for (g = 0; g < WST_GENS; g = g + 1) begin
        if (hit[g]) begin
          ctx_index = ctx_index | g[WST_CTX_W-1:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Pin contexts
  // ==========================================================================
  // A bound pin context pins every slot of its generation, including slots
  // allocated after the bind, until the bundle is unpinned or the context is
  // released. A bind replaces the earlier binding of the same pin context.
  reg [WST_PINS-1:0] wst_pin_bound_q;
  reg [WST_CTX_W-1:0] wst_pin_ctx_q[0:WST_PINS-1];
  wire wst_bind_ok = bind_v_s1 && |bind_ctx_hit;
  wire [WST_CTX_W-1:0] wst_bind_ctx = ctx_index(bind_ctx_hit);
  wire [WST_SLOTS-1:0] wst_bind_slots;
  wire wst_unpin_bound = wst_pin_bound_q[unpin_sel_s1];
  wire [WST_CTX_W-1:0] wst_unpin_ctx = wst_pin_ctx_q[unpin_sel_s1];
  wire [    WST_GENS-1:0] wst_unpin_ctx_hit =
      {{(WST_GENS - 1) {1'b0}}, unpin_v_s1 && wst_unpin_bound} << wst_unpin_ctx;
  wire [WST_SLOTS-1:0] wst_unpin_match;
  wire wst_unpin_cam_hit;
  wire [WST_SLOT_W-1:0] wst_unpin_cam_slot;
  wire [NKR_SNAP_W-1:0] wst_ctx_snap_arr[0:WST_GENS-1];

  generate
    for (s = 0; s < WST_SLOTS; s = s + 1) begin : g_bind
      assign wst_bind_slots[s] = slot_mapped[s] && slot_ctx[s*WST_CTX_W+:WST_CTX_W] == wst_bind_ctx;
    end
    for (c = 0; c < WST_GENS; c = c + 1) begin : g_ctx
      localparam [WST_CTX_W-1:0] CTX_ID = c;

      assign wst_ctx_snap_arr[c] = ctx_snap[c*NKR_SNAP_W+:NKR_SNAP_W];
      assign ctx_pinned[c] = (wst_pin_bound_q[0] && wst_pin_ctx_q[0] == CTX_ID) ||
          (wst_pin_bound_q[1] && wst_pin_ctx_q[1] == CTX_ID);
    end
  endgenerate

  nkr_wst_cam #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_unpin_cam (
      .ctx_hit    (wst_unpin_ctx_hit),
      .bundle_eq  (unpin_eq_s1),
      .slot_mapped(slot_mapped),
      .slot_ctx   (slot_ctx),
      .match      (wst_unpin_match),
      .hit        (wst_unpin_cam_hit),
      .slot       (wst_unpin_cam_slot)
  );

  // Set and clear per pin context, set wins in the slot
  wire wst_bind0 = bind_v_s1 && !bind_sel_s1;
  wire wst_bind1 = bind_v_s1 && bind_sel_s1;
  wire wst_release0 = release_v_s1 && !release_sel_s1;
  wire wst_release1 = release_v_s1 && release_sel_s1;
  wire wst_unpin0 = unpin_v_s1 && !unpin_sel_s1;
  wire wst_unpin1 = unpin_v_s1 && unpin_sel_s1;

  assign pin0_set = (wst_bind0 && wst_bind_ok) ? wst_bind_slots : WST_SLOTS_NONE;
  assign pin1_set = (wst_bind1 && wst_bind_ok) ? wst_bind_slots : WST_SLOTS_NONE;
  assign pin0_clr = (wst_bind0 || wst_release0) ? WST_SLOTS_ALL :
      (wst_unpin0 ? wst_unpin_match : WST_SLOTS_NONE);
  assign pin1_clr = (wst_bind1 || wst_release1) ? WST_SLOTS_ALL :
      (wst_unpin1 ? wst_unpin_match : WST_SLOTS_NONE);

  // A new slot takes the pins of its context as they stand after this
  // cycle's bind or release, so a bind in the allocation cycle pins it.
  assign alloc_pin = {
    wst_bind1 ? (wst_bind_ok && wst_bind_ctx == alloc_ctx) :
        (!wst_release1 && wst_pin_bound_q[1] && wst_pin_ctx_q[1] == alloc_ctx),
    wst_bind0 ? (wst_bind_ok && wst_bind_ctx == alloc_ctx) :
        (!wst_release0 && wst_pin_bound_q[0] && wst_pin_ctx_q[0] == alloc_ctx)
  };

  // ==========================================================================
  // Registers and bind answer
  // ==========================================================================
  reg                  wst_bind_done_s2;
  reg                  wst_bind_ok_s2;
  reg [NKR_SNAP_W-1:0] wst_bind_snap_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_pin_bound_q  <= {WST_PINS{1'b0}};
      wst_pin_ctx_q[0] <= {WST_CTX_W{1'b0}};
      wst_pin_ctx_q[1] <= {WST_CTX_W{1'b0}};
      wst_bind_done_s2 <= 1'b0;
      wst_bind_ok_s2   <= 1'b0;
      wst_bind_snap_s2 <= {NKR_SNAP_W{1'b0}};
    end else begin
      if (wst_bind0) begin
        wst_pin_bound_q[0] <= wst_bind_ok;
        wst_pin_ctx_q[0]   <= wst_bind_ctx;
      end else if (wst_release0) begin
        wst_pin_bound_q[0] <= 1'b0;
      end
      if (wst_bind1) begin
        wst_pin_bound_q[1] <= wst_bind_ok;
        wst_pin_ctx_q[1]   <= wst_bind_ctx;
      end else if (wst_release1) begin
        wst_pin_bound_q[1] <= 1'b0;
      end
      wst_bind_done_s2 <= bind_v_s1;
      wst_bind_ok_s2   <= wst_bind_ok;
      if (bind_v_s1) begin
        wst_bind_snap_s2 <= wst_ctx_snap_arr[wst_bind_ctx];
      end
    end
  end

  // An unpin clears through the match vector alone
  wire [WST_SLOT_W:0] unused_unpin;

  assign unused_unpin = {wst_unpin_cam_hit, wst_unpin_cam_slot};

  assign bind_done_s2 = wst_bind_done_s2;
  assign bind_ok_s2   = wst_bind_ok_s2;
  assign bind_snap_s2 = wst_bind_snap_s2;

endmodule
