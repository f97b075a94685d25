// ============================================================================
// nkr_wst_load.v  Load port status and reader registration
// ============================================================================

module nkr_wst_load #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input req_s1,
    input retire_s1,
    input ctx_found_s1,
    input seen_alloc_s1,
    input seen_failed_s1,
    input cam_hit_s1,
    input [NKR_WST_SLOTS-1:0] cam_match_s1,
    input [NKR_WST_SLOT_W-1:0] cam_slot_s1,
    input [NKR_WST_SLOTS-1:0] slot_valid,
    input [NKR_WST_SLOTS-1:0] slot_invalid,
    output [NKR_WST_SLOTS-1:0] register_hit,
    output [NKR_WST_SLOTS-1:0] retire_hit,
    output mismatch_s1,
    output load_done_s2,
    output [NKR_LD_W-1:0] load_status_s2,
    output [NKR_WST_SLOT_W-1:0] load_slot_s2
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // Registrations a port may hold at once
  localparam WST_REG_DEPTH = 4;
  localparam WST_REG_IDX_W = 2;

  localparam [WST_REG_IDX_W:0] WST_REG_FULL = WST_REG_DEPTH;
  localparam [WST_REG_IDX_W:0] WST_REG_ONE = 1;
  localparam [WST_REG_IDX_W-1:0] WST_REG_PTR_ONE = 1;

  // --------------------------------------------------------------------------
  // Registration queue
  // --------------------------------------------------------------------------
  // Readers retire in the order they were registered, so the port names no
  // slot when it retires.
  reg [NKR_WST_SLOT_W-1:0] wst_reg_slot_q[0:WST_REG_DEPTH-1];
  reg [WST_REG_IDX_W-1:0] wst_reg_head_q;
  reg [WST_REG_IDX_W-1:0] wst_reg_tail_q;
  reg [WST_REG_IDX_W:0] wst_reg_count_q;
  wire wst_reg_full = wst_reg_count_q == WST_REG_FULL;
  wire wst_retire = retire_s1 && wst_reg_count_q != {(WST_REG_IDX_W + 1) {1'b0}};
  wire [NKR_WST_SLOT_W-1:0] wst_retire_slot = wst_reg_slot_q[wst_reg_head_q];

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  // A load comes from a symbol after the pilot symbol of its generation, and
  // che allocates only during the pilot symbol, so a bundle that the
  // generation never allocated never will be and is answered INVALID at once.
  // This holds after the generation is superseded as well. MISMATCH is left
  // for a generation the store no longer holds and for a freed slot.
  wire wst_slot_valid = |(cam_match_s1 & slot_valid);
  wire wst_slot_invalid = |(cam_match_s1 & slot_invalid);
  reg [NKR_LD_W-1:0] wst_status;

  always @(*) begin
    if (!ctx_found_s1) begin
      wst_status = NKR_LD_MISMATCH;
    end else if (cam_hit_s1) begin
      if (wst_slot_valid) begin
        wst_status = wst_reg_full ? NKR_LD_WAIT : NKR_LD_OK;
      end else if (wst_slot_invalid) begin
        wst_status = NKR_LD_INVALID;
      end else begin
        wst_status = NKR_LD_WAIT;
      end
    end else if (seen_failed_s1) begin
      wst_status = NKR_LD_INVALID;
    end else if (seen_alloc_s1) begin
      wst_status = NKR_LD_MISMATCH;
    end else begin
      wst_status = NKR_LD_INVALID;
    end
  end

  wire                         wst_register = req_s1 && wst_status == NKR_LD_OK;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg                          wst_done_s2;
  reg     [      NKR_LD_W-1:0] wst_status_s2;
  reg     [NKR_WST_SLOT_W-1:0] wst_slot_s2;
  integer                      i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_reg_head_q  <= {WST_REG_IDX_W{1'b0}};
      wst_reg_tail_q  <= {WST_REG_IDX_W{1'b0}};
      wst_reg_count_q <= {(WST_REG_IDX_W + 1) {1'b0}};
      for (i = 0; i < WST_REG_DEPTH; i = i + 1) begin
        wst_reg_slot_q[i] <= {NKR_WST_SLOT_W{1'b0}};
      end
      wst_done_s2   <= 1'b0;
      wst_status_s2 <= NKR_LD_WAIT;
      wst_slot_s2   <= {NKR_WST_SLOT_W{1'b0}};
    end else begin
      if (wst_register) begin
        wst_reg_slot_q[wst_reg_tail_q] <= cam_slot_s1;
        wst_reg_tail_q                 <= wst_reg_tail_q + WST_REG_PTR_ONE;
      end
      if (wst_retire) begin
        wst_reg_head_q <= wst_reg_head_q + WST_REG_PTR_ONE;
      end
      case ({
        wst_register, wst_retire
      })
        2'b10:   wst_reg_count_q <= wst_reg_count_q + WST_REG_ONE;
        2'b01:   wst_reg_count_q <= wst_reg_count_q - WST_REG_ONE;
        default: wst_reg_count_q <= wst_reg_count_q;
      endcase

      wst_done_s2 <= req_s1;
      if (req_s1) begin
        wst_status_s2 <= wst_status;
        wst_slot_s2   <= cam_slot_s1;
      end
    end
  end

  assign register_hit   = wst_register ? cam_match_s1 : {NKR_WST_SLOTS{1'b0}};
  assign retire_hit     = {{(NKR_WST_SLOTS - 1) {1'b0}}, wst_retire} << wst_retire_slot;
  assign mismatch_s1    = req_s1 && wst_status == NKR_LD_MISMATCH;
  assign load_done_s2   = wst_done_s2;
  assign load_status_s2 = wst_status_s2;
  assign load_slot_s2   = wst_slot_s2;

endmodule
