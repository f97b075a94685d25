// ============================================================================
// nkr_ing_bundle.v  Bundle index and markers of a subcarrier
// ============================================================================

module nkr_ing_bundle #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input [NKR_SNAP_W-1:0] cfg_snap,
    input [NKR_SC_W-1:0] bnd_sc_s2,
    output reg [NKR_SNAP_W-1:0] bnd_snap_s6,
    output reg [NKR_BUNDLE_W-1:0] bnd_index_s6,
    output reg bnd_first_s6,
    output reg bnd_last_s6,
    output reg bnd_range_s6
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // floor(sc / 12) = (sc * 2731) >> 15, exact for every 12-bit sc
  localparam [NKR_SC_W+11:0] DIV12_MUL = 2731;
  localparam DIV12_SHIFT = 15;
  localparam DIV12_W = NKR_SC_W + 12;
  localparam REL_W = NKR_PRB_W + 1;
  localparam [NKR_SC_W-1:0] SC_LAST_IN_PRB = NKR_SC_PER_PRB - 1;
  localparam [NKR_PRB_W-1:0] PRB_ONE = 1;

  // --------------------------------------------------------------------------
  // s3: PRB of the subcarrier
  // --------------------------------------------------------------------------
  // The fraction bits of the scaled subcarrier are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  DIV12_W-1:0] bnd_scaled_s2 = {12'd0, bnd_sc_s2} * DIV12_MUL;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [ NKR_SC_W-1:0] bnd_sc_s3;
  reg  [NKR_PRB_W-1:0] bnd_prb_s3;

  always @(posedge clk) begin
    bnd_sc_s3  <= bnd_sc_s2;
    bnd_prb_s3 <= bnd_scaled_s2[DIV12_SHIFT+:NKR_PRB_W];
  end

  // --------------------------------------------------------------------------
  // s4: offset in the PRB and PRB relative to the active range
  // --------------------------------------------------------------------------
  // The slot's configuration is valid from this stage on (one cycle after
  // ing_slot_start), so it is sampled here and carried along.
  wire [NKR_SC_W-1:0] bnd_prb12_s3 = {bnd_prb_s3, 3'b000} + {1'b0, bnd_prb_s3, 2'b00};
  wire [NKR_PRB_W-1:0] bnd_first_prb_s3 = cfg_snap[NKR_SNAP_FIRST_LSB+:NKR_PRB_W];

  reg [NKR_SNAP_W-1:0] bnd_snap_s4;
  reg [NKR_SC_W-1:0] bnd_offset_s4;
  reg [REL_W-1:0] bnd_rel_s4;

  always @(posedge clk) begin
    bnd_snap_s4   <= cfg_snap;
    bnd_offset_s4 <= bnd_sc_s3 - bnd_prb12_s3;
    bnd_rel_s4    <= {1'b0, bnd_prb_s3} - {1'b0, bnd_first_prb_s3};
  end

  // --------------------------------------------------------------------------
  // s5: range check, raw bundle and last bundle index
  // --------------------------------------------------------------------------
  wire [NKR_PRB_W-1:0] bnd_count_s4 = bnd_snap_s4[NKR_SNAP_COUNT_LSB+:NKR_PRB_W];
  wire [2:0] bnd_p_s4 = bnd_snap_s4[NKR_SNAP_P_LSB+:3];
  wire bnd_p4_s4 = bnd_p_s4 == 3'd4;
  wire bnd_p2_s4 = bnd_p_s4 == 3'd2;
  wire [NKR_PRB_W-1:0] bnd_rel_prb_s4 = bnd_rel_s4[NKR_PRB_W-1:0];
  wire [NKR_PRB_W-1:0] bnd_raw_s4 = bnd_p4_s4 ? {2'b00, bnd_rel_prb_s4[NKR_PRB_W-1:2]} :
                                    bnd_p2_s4 ? {1'b0, bnd_rel_prb_s4[NKR_PRB_W-1:1]} :
                                    bnd_rel_prb_s4;
  wire [NKR_PRB_W-1:0] bnd_count_div_s4 = bnd_p4_s4 ? {2'b00, bnd_count_s4[NKR_PRB_W-1:2]} :
                                          bnd_p2_s4 ? {1'b0, bnd_count_s4[NKR_PRB_W-1:1]} :
                                          bnd_count_s4;
  wire [1:0] bnd_rel_low_s4 = bnd_p4_s4 ? bnd_rel_prb_s4[1:0] :
                              bnd_p2_s4 ? {1'b0, bnd_rel_prb_s4[0]} : 2'b00;
  wire [1:0] bnd_p_mask_s4 = bnd_p4_s4 ? 2'b11 : bnd_p2_s4 ? 2'b01 : 2'b00;

  reg [NKR_SNAP_W-1:0] bnd_snap_s5;
  reg bnd_range_s5;
  reg [NKR_PRB_W-1:0] bnd_raw_s5;
  reg [NKR_PRB_W-1:0] bnd_last_index_s5;
  reg bnd_prb_first_s5;
  reg bnd_prb_last_s5;
  reg bnd_sc_first_s5;
  reg bnd_sc_last_s5;
  reg bnd_range_end_s5;

  always @(posedge clk) begin
    bnd_snap_s5 <= bnd_snap_s4;
    bnd_range_s5 <= bnd_rel_s4[REL_W-1] || bnd_rel_prb_s4 >= bnd_count_s4;
    bnd_raw_s5 <= bnd_raw_s4;
    bnd_last_index_s5 <= (bnd_count_div_s4 == {NKR_PRB_W{1'b0}}) ? {NKR_PRB_W{1'b0}} :
                         bnd_count_div_s4 - PRB_ONE;
    bnd_prb_first_s5 <= bnd_rel_low_s4 == 2'b00;
    bnd_prb_last_s5 <= bnd_rel_low_s4 == bnd_p_mask_s4;
    bnd_sc_first_s5 <= bnd_offset_s4 == {NKR_SC_W{1'b0}};
    bnd_sc_last_s5 <= bnd_offset_s4 == SC_LAST_IN_PRB;
    bnd_range_end_s5 <= bnd_rel_prb_s4 + PRB_ONE == bnd_count_s4;
  end

  // --------------------------------------------------------------------------
  // s6: bundle index with the remainder in the last bundle, markers
  // --------------------------------------------------------------------------
  // Markers are positional, the first and last subcarrier of the bundle.
  wire bnd_inner_s5 = bnd_raw_s5 < bnd_last_index_s5;
  wire bnd_beyond_s5 = bnd_raw_s5 > bnd_last_index_s5;

  always @(posedge clk) begin
    bnd_snap_s6  <= bnd_snap_s5;
    bnd_range_s6 <= bnd_range_s5;
    if (bnd_range_s5) begin
      bnd_index_s6 <= {NKR_BUNDLE_W{1'b0}};
      bnd_first_s6 <= 1'b0;
      bnd_last_s6  <= 1'b0;
    end else begin
      bnd_index_s6 <= bnd_beyond_s5 ? bnd_last_index_s5[NKR_BUNDLE_W-1:0] :
                                      bnd_raw_s5[NKR_BUNDLE_W-1:0];
      bnd_first_s6 <= bnd_sc_first_s5 && bnd_prb_first_s5 && !bnd_beyond_s5;
      bnd_last_s6 <= bnd_sc_last_s5 && (bnd_inner_s5 ? bnd_prb_last_s5 : bnd_range_end_s5);
    end
  end

endmodule
