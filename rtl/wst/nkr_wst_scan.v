// ============================================================================
// nkr_wst_scan.v  Bundle timeout scan over the slots
// ============================================================================

module nkr_wst_scan #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input [WST_STAMP_W-1:0] now,
    input [15:0] cfg_bundle_timeout,
    input [WST_SLOTS*WST_STAMP_W-1:0] slot_stamp,
    input [WST_SLOTS-1:0] slot_timeable,
    input [WST_SLOTS-1:0] slot_freeable,
    input meta_valid,
    input [WST_SLOT_W-1:0] meta_slot,
    output [WST_SLOTS-1:0] timeout_hit
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam WST_SLOTS = NKR_WST_SLOTS;
  localparam WST_SLOT_W = NKR_WST_SLOT_W;
  localparam WST_STAMP_W = 17;

  localparam [WST_SLOTS-1:0] WST_SLOT_ONE = 1;
  localparam integer WST_SLOT_LAST_I = WST_SLOTS - 1;
  localparam [WST_SLOT_W-1:0] WST_SLOT_LAST = WST_SLOT_LAST_I[WST_SLOT_W-1:0];
  localparam [WST_SLOT_W-1:0] WST_SLOT_STEP = 1;

  // Stamps as an array for the indexed read
  wire [WST_STAMP_W-1:0] wst_stamp_arr[0:WST_SLOTS-1];

  genvar s;
  generate
    for (s = 0; s < WST_SLOTS; s = s + 1) begin : g_stamp
      assign wst_stamp_arr[s] = slot_stamp[s*WST_STAMP_W+:WST_STAMP_W];
    end
  endgenerate

  // ==========================================================================
  // Scan
  // ==========================================================================
  // One slot a cycle: its stamp is selected, the elapsed time registered, and
  // the compare applied to the live state. A slot that was not timeable when
  // selected is skipped, so a stamp of an earlier life is never used. A slot
  // is reached again after NKR_WST_SLOTS cycles, which bounds the lateness of
  // a timeout.
  reg  [ WST_SLOT_W-1:0] wst_scan_q;
  reg  [ WST_SLOT_W-1:0] wst_scan_slot_s1;
  reg  [WST_STAMP_W-1:0] wst_scan_stamp_s1;
  reg                    wst_scan_armed_s1;
  reg  [ WST_SLOT_W-1:0] wst_scan_slot_s2;
  reg  [WST_STAMP_W-1:0] wst_scan_elapsed_s2;
  reg                    wst_scan_armed_s2;
  wire [WST_STAMP_W-1:0] wst_timeout = {1'b0, cfg_bundle_timeout};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_scan_q          <= {WST_SLOT_W{1'b0}};
      wst_scan_slot_s1    <= {WST_SLOT_W{1'b0}};
      wst_scan_stamp_s1   <= {WST_STAMP_W{1'b0}};
      wst_scan_armed_s1   <= 1'b0;
      wst_scan_slot_s2    <= {WST_SLOT_W{1'b0}};
      wst_scan_elapsed_s2 <= {WST_STAMP_W{1'b0}};
      wst_scan_armed_s2   <= 1'b0;
    end else begin
      wst_scan_q <= (wst_scan_q == WST_SLOT_LAST) ? {WST_SLOT_W{1'b0}} : wst_scan_q + WST_SLOT_STEP;
      wst_scan_slot_s1 <= wst_scan_q;
      wst_scan_stamp_s1 <= wst_stamp_arr[wst_scan_q];
      wst_scan_armed_s1 <= slot_timeable[wst_scan_q];
      wst_scan_slot_s2 <= wst_scan_slot_s1;
      wst_scan_elapsed_s2 <= now - wst_scan_stamp_s1;
      wst_scan_armed_s2 <= wst_scan_armed_s1;
    end
  end

  // A metadata write to the same slot in this cycle wins
  wire [WST_SLOTS-1:0] wst_scan_sel = WST_SLOT_ONE << wst_scan_slot_s2;
  wire wst_scan_expired = wst_scan_armed_s2 && wst_scan_elapsed_s2 >= wst_timeout &&
      !(meta_valid && meta_slot == wst_scan_slot_s2);
  wire [WST_SLOTS-1:0] wst_scan_live = wst_scan_sel & slot_timeable & ~slot_freeable;

  assign timeout_hit = wst_scan_expired ? wst_scan_live : {WST_SLOTS{1'b0}};

endmodule
