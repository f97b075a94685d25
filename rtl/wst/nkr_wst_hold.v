// ============================================================================
// nkr_wst_hold.v  Uplink holds of generation contexts
// ============================================================================

module nkr_wst_hold #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input [15:0] cfg_bundle_timeout,
    input [WST_GENS-1:0] create_hit,
    input supersede_valid,
    input [WST_GENS-1:0] ctx_live,
    input [WST_GENS-1:0] ctx_superseded,
    input [WST_GENS-1:0] add_hit,
    input [WST_GENS-1:0] sub_hit,
    output [WST_GENS-1:0] ctx_held
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam WST_GENS = NKR_WST_GENS;
  localparam WST_HOLD_W = NKR_WST_HOLD_W;

  localparam [WST_HOLD_W-1:0] WST_HOLD_ONE = 1;
  localparam [WST_HOLD_W-1:0] WST_HOLD_NONE = {WST_HOLD_W{1'b0}};
  localparam [WST_HOLD_W-1:0] WST_HOLD_FULL = {WST_HOLD_W{1'b1}};
  localparam [15:0] WST_TIMER_ONE = 1;

  genvar c;

  // ==========================================================================
  // Queued REs and hold timer of each context
  // ==========================================================================
  // The count is the number of data REs of the generation between the input
  // FIFO and the array output. Once the generation is superseded the hold
  // lasts at most CFG_BTO cycles, so a count that does not return to zero
  // never keeps slots for longer.
  generate
    for (c = 0; c < WST_GENS; c = c + 1) begin : g_ctx
      reg  [WST_HOLD_W-1:0] wst_count_q;
      reg  [          15:0] wst_timer_q;

      wire                  wst_add = add_hit[c] && wst_count_q != WST_HOLD_FULL;
      wire                  wst_sub = sub_hit[c] && wst_count_q != WST_HOLD_NONE;
      wire                  wst_start = supersede_valid && ctx_live[c] && !ctx_superseded[c];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wst_count_q <= WST_HOLD_NONE;
          wst_timer_q <= 16'd0;
        end else if (create_hit[c]) begin
          wst_count_q <= WST_HOLD_NONE;
          wst_timer_q <= 16'd0;
        end else begin
          case ({
            wst_add, wst_sub
          })
            2'b10:   wst_count_q <= wst_count_q + WST_HOLD_ONE;
            2'b01:   wst_count_q <= wst_count_q - WST_HOLD_ONE;
            default: wst_count_q <= wst_count_q;
          endcase

          if (wst_start) begin
            wst_timer_q <= cfg_bundle_timeout;
          end else if (ctx_superseded[c] && wst_timer_q != 16'd0) begin
            wst_timer_q <= wst_timer_q - WST_TIMER_ONE;
          end
        end
      end

      assign ctx_held[c] = ctx_live[c] && wst_count_q != WST_HOLD_NONE &&
          (!ctx_superseded[c] || wst_timer_q != 16'd0);
    end
  endgenerate

endmodule
