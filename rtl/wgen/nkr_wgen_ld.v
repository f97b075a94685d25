// ============================================================================
// nkr_wgen_ld.v  Uplink weight loads through load port ld0
// ============================================================================

module nkr_wgen_ld #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273,
    parameter WAIT_RETRY   = 1
) (
    input clk,
    input rst_n,
    input mac_wgen_ld_valid,
    output wgen_mac_ld_ready,
    input [NKR_GEN_W-1:0] mac_wgen_ld_gen,
    input [NKR_BUNDLE_W-1:0] mac_wgen_ld_bundle,
    input mac_wgen_ld_set,
    output ld0_req,
    output [NKR_GEN_W-1:0] ld0_gen,
    output [NKR_BUNDLE_W-1:0] ld0_bundle,
    input wst_ld0_done,
    input [NKR_LD_W-1:0] wst_ld0_status,
    input [NKR_WST_SLOT_W-1:0] wst_ld0_slot,
    input [NKR_META_W-1:0] wst_ld0_meta,
    output ld0_rd_req,
    output [NKR_WST_SLOT_W-1:0] ld0_rd_slot,
    output [NKR_QUAD_IDX_W-1:0] ld0_rd_quad,
    input wst_ld0_rd_gnt,
    input wst_ld0_rd_valid,
    input [NKR_QUAD_W-1:0] wst_rd_data,
    output reg ld0_retire,
    output reg [NKR_WST_SLOT_W-1:0] ld0_retire_slot,
    output wgen_mac_quad_valid,
    output wgen_mac_quad_set,
    output [NKR_QUAD_IDX_W-1:0] wgen_mac_quad_idx,
    output [NKR_QUAD_W-1:0] wgen_mac_quad_data,
    output wgen_mac_meta_valid,
    output wgen_mac_meta_set,
    output [NKR_META_W-1:0] wgen_mac_meta_data,
    output reg wgen_mac_ld_done,
    output reg wgen_mac_ld_set,
    output reg [NKR_LD_W-1:0] wgen_mac_ld_status,
    output reg wgen_ld_mismatch
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // States and constants
  // --------------------------------------------------------------------------
  localparam [2:0] LD_IDLE = 3'd0;
  localparam [2:0] LD_ASK = 3'd1;
  localparam [2:0] LD_ANSWER = 3'd2;
  localparam [2:0] LD_READ = 3'd3;
  localparam [2:0] LD_DRAIN = 3'd4;
  localparam [2:0] LD_HOLD = 3'd5;

  // A WAIT answer is asked again after this many cycles
  localparam RETRY_W = 4;
  localparam [RETRY_W-1:0] RETRY_CYCLES = 4'd15;
  localparam [RETRY_W-1:0] RETRY_ONE = 1;

  localparam [NKR_QUAD_IDX_W-1:0] QUAD_ONE = 1;
  localparam integer QUADS_LESS_ONE = NKR_QUADS - 1;
  localparam [NKR_QUAD_IDX_W-1:0] QUAD_LAST = QUADS_LESS_ONE[NKR_QUAD_IDX_W-1:0];

  // --------------------------------------------------------------------------
  // Load sequence
  // --------------------------------------------------------------------------
  reg [2:0] wgen_ld_state_q;
  reg wgen_ld_up_q;
  reg [NKR_GEN_W-1:0] wgen_ld_gen_q;
  reg [NKR_BUNDLE_W-1:0] wgen_ld_bundle_q;
  reg wgen_ld_set_q;
  reg [NKR_WST_SLOT_W-1:0] wgen_ld_slot_q;
  reg [NKR_QUAD_IDX_W-1:0] wgen_ld_quad_q;
  reg [NKR_QUAD_IDX_W-1:0] wgen_ld_back_q;
  reg [RETRY_W-1:0] wgen_ld_retry_q;

  wire wgen_ld_take = mac_wgen_ld_valid && wgen_mac_ld_ready;
  wire wgen_ld_answer = wgen_ld_state_q == LD_ANSWER && wst_ld0_done;
  wire wgen_ld_ok = wgen_ld_answer && wst_ld0_status == NKR_LD_OK;
  // Without WAIT_RETRY a WAIT answer ends the load, so the set is not held
  // while the bundle is still being generated
  wire wgen_ld_wait = wgen_ld_answer && wst_ld0_status == NKR_LD_WAIT && WAIT_RETRY != 0;
  wire wgen_ld_refused = wgen_ld_answer && !wgen_ld_ok && !wgen_ld_wait;
  wire wgen_ld_grant = ld0_rd_req && wst_ld0_rd_gnt;
  wire wgen_ld_last_back = wst_ld0_rd_valid && wgen_ld_back_q == QUAD_LAST;

  assign wgen_mac_ld_ready = wgen_ld_up_q && wgen_ld_state_q == LD_IDLE;
  assign ld0_req           = wgen_ld_state_q == LD_ASK;
  assign ld0_gen           = wgen_ld_gen_q;
  assign ld0_bundle        = wgen_ld_bundle_q;
  assign ld0_rd_req        = wgen_ld_state_q == LD_READ;
  assign ld0_rd_slot       = wgen_ld_slot_q;
  assign ld0_rd_quad       = wgen_ld_quad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgen_ld_state_q  <= LD_IDLE;
      wgen_ld_up_q     <= 1'b0;
      wgen_ld_quad_q   <= {NKR_QUAD_IDX_W{1'b0}};
      wgen_ld_back_q   <= {NKR_QUAD_IDX_W{1'b0}};
      wgen_ld_retry_q  <= {RETRY_W{1'b0}};
      wgen_ld_set_q    <= 1'b0;
      wgen_ld_gen_q    <= {NKR_GEN_W{1'b0}};
      wgen_ld_bundle_q <= {NKR_BUNDLE_W{1'b0}};
      wgen_ld_slot_q   <= {NKR_WST_SLOT_W{1'b0}};
    end else begin
      wgen_ld_up_q <= 1'b1;
      if (wst_ld0_rd_valid) begin
        wgen_ld_back_q <= wgen_ld_last_back ? {NKR_QUAD_IDX_W{1'b0}} : wgen_ld_back_q + QUAD_ONE;
      end
      case (wgen_ld_state_q)
        LD_IDLE: begin
          if (wgen_ld_take) begin
            wgen_ld_gen_q    <= mac_wgen_ld_gen;
            wgen_ld_bundle_q <= mac_wgen_ld_bundle;
            wgen_ld_set_q    <= mac_wgen_ld_set;
            wgen_ld_state_q  <= LD_ASK;
          end
        end
        LD_ASK: begin
          wgen_ld_state_q <= LD_ANSWER;
        end
        LD_ANSWER: begin
          if (wgen_ld_ok) begin
            wgen_ld_slot_q  <= wst_ld0_slot;
            wgen_ld_quad_q  <= {NKR_QUAD_IDX_W{1'b0}};
            wgen_ld_state_q <= LD_READ;
          end else if (wgen_ld_wait) begin
            wgen_ld_retry_q <= RETRY_CYCLES;
            wgen_ld_state_q <= LD_HOLD;
          end else if (wgen_ld_refused) begin
            wgen_ld_state_q <= LD_IDLE;
          end
        end
        LD_READ: begin
          if (wgen_ld_grant) begin
            wgen_ld_quad_q <= wgen_ld_quad_q + QUAD_ONE;
            if (wgen_ld_quad_q == QUAD_LAST) begin
              wgen_ld_state_q <= LD_DRAIN;
            end
          end
        end
        LD_DRAIN: begin
          if (wgen_ld_last_back) begin
            wgen_ld_state_q <= LD_IDLE;
          end
        end
        default: begin
          wgen_ld_retry_q <= wgen_ld_retry_q - RETRY_ONE;
          if (wgen_ld_retry_q == {RETRY_W{1'b0}}) begin
            wgen_ld_state_q <= LD_ASK;
          end
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Weights and metadata into the set
  // --------------------------------------------------------------------------
  assign wgen_mac_meta_valid = wgen_ld_ok;
  assign wgen_mac_meta_set   = wgen_ld_set_q;
  assign wgen_mac_meta_data  = wst_ld0_meta;
  assign wgen_mac_quad_valid = wst_ld0_rd_valid;
  assign wgen_mac_quad_set   = wgen_ld_set_q;
  assign wgen_mac_quad_idx   = wgen_ld_back_q;
  assign wgen_mac_quad_data  = wst_rd_data;

  // Done leaves one cycle after the last quad arrives, which is the cycle in
  // which nkr_wgen writes that quad into the set, and the slot's reader
  // retires in the same cycle
  wire wgen_ld_finish = (wgen_ld_state_q == LD_DRAIN && wgen_ld_last_back) || wgen_ld_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgen_mac_ld_done   <= 1'b0;
      ld0_retire         <= 1'b0;
      wgen_ld_mismatch   <= 1'b0;
      wgen_mac_ld_set    <= 1'b0;
      wgen_mac_ld_status <= NKR_LD_OK;
      ld0_retire_slot    <= {NKR_WST_SLOT_W{1'b0}};
    end else begin
      wgen_mac_ld_done <= wgen_ld_finish;
      ld0_retire       <= wgen_ld_state_q == LD_DRAIN && wgen_ld_last_back;
      wgen_ld_mismatch <= wgen_ld_refused && wst_ld0_status == NKR_LD_MISMATCH;
      if (wgen_ld_finish) begin
        wgen_mac_ld_set    <= wgen_ld_set_q;
        wgen_mac_ld_status <= wgen_ld_refused ? wst_ld0_status : NKR_LD_OK;
        ld0_retire_slot    <= wgen_ld_slot_q;
      end
    end
  end

endmodule
