// ============================================================================
// nkr_seq_apb.v  APB3 slave and pclk half of the bridge
// ============================================================================

module nkr_seq_apb #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input pclk,
    input presetn,
    input psel,
    input penable,
    input pwrite,
    input [15:0] paddr,
    input [31:0] pwdata,
    output [31:0] prdata,
    output pready,
    output pslverr,
    // Request, held stable while seq_req_p is high
    output seq_req_p,
    output seq_req_write_p,
    output [15:0] seq_req_addr_p,
    output [31:0] seq_req_wdata_p,
    output seq_halt_p,
    // Response, stable while seq_ack_c is high
    input seq_live_c,
    input seq_up_c,
    input seq_ack_c,
    input seq_busy_c,
    input [31:0] seq_resp_rdata_c,
    input seq_resp_err_c
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_SETTLE = 3'd0;
  localparam [STATE_W-1:0] ST_IDLE = 3'd1;
  localparam [STATE_W-1:0] ST_WAIT_CORE = 3'd2;
  localparam [STATE_W-1:0] ST_REQ = 3'd3;
  localparam [STATE_W-1:0] ST_DONE = 3'd4;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd5;

  localparam [1:0] SETTLE_CYCLES = 2'd3;

  // Age of a transfer in pclk cycles from its setup phase, saturating. From
  // AGE_LATE on, the synchronized core state was sampled after the setup.
  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_LATE = 2'd3;

  // Samples of the core up in a row before a request may rise
  localparam UP_W = 2;
  localparam [UP_W-1:0] UP_TRUSTED = 2'd3;

  // --------------------------------------------------------------------------
  // Resets and synchronizers
  // --------------------------------------------------------------------------
  wire seq_prst_n;

  nkr_reset_sync u_preset_sync (
      .clk      (pclk),
      .rst_n_in (presetn),
      .rst_n_out(seq_prst_n)
  );

  wire [3:0] seq_hs_p;

  nkr_sync #(
      .WIDTH (4),
      .STAGES(2)
  ) u_hs_sync (
      .clk  (pclk),
      .rst_n(seq_prst_n),
      .d    ({seq_live_c, seq_up_c, seq_busy_c, seq_ack_c}),
      .q    (seq_hs_p)
  );

  wire             seq_ack_p = seq_hs_p[0];
  wire             seq_busy_p = seq_hs_p[1];
  wire             seq_live_p = seq_hs_p[3];
  wire             seq_core_up_p = seq_hs_p[2] && seq_live_p;

  // --------------------------------------------------------------------------
  // Core state seen by the transfer
  // --------------------------------------------------------------------------
  // The halt flag is the last core-up sample inverted, and the request drops
  // in the cycle it rises. The core takes the fall of the halt flag as leave
  // to serve. A core reset just before that fall can take it from a stale
  // sample and is back up within two clk cycles of it, so a request rises
  // only once the samples up to one pclk cycle past the fall have all shown
  // the core up. Such a reset is then seen before the request, or never.
  reg              seq_halt_q;
  reg  [ UP_W-1:0] seq_up_count_q;
  reg  [AGE_W-1:0] seq_age_q;
  reg              seq_hit_q;
  reg              seq_ready_q;

  wire             seq_core_ready = seq_core_up_p && seq_up_count_q == UP_TRUSTED;

  // A core in reset, or one that went down, in a sample taken after the
  // setup phase marks the transfer as hit by the reset. One that went down
  // before it leaves the transfer to wait for the core.
  wire             seq_late = seq_age_q == AGE_LATE;
  wire             seq_core_fell = !seq_core_up_p && !seq_halt_q;
  wire             seq_hit = seq_hit_q || (seq_late && (seq_core_fell || !seq_live_p));

  always @(posedge pclk or negedge seq_prst_n) begin
    if (!seq_prst_n) begin
      seq_halt_q     <= 1'b1;
      seq_up_count_q <= {UP_W{1'b0}};
      seq_age_q      <= {AGE_W{1'b0}};
      seq_hit_q      <= 1'b0;
    end else begin
      seq_halt_q <= !seq_core_up_p;
      if (!seq_core_up_p) begin
        seq_up_count_q <= {UP_W{1'b0}};
      end else if (seq_up_count_q != UP_TRUSTED) begin
        seq_up_count_q <= seq_up_count_q + {{(UP_W - 1) {1'b0}}, 1'b1};
      end

      if (!psel || seq_ready_q) begin
        seq_age_q <= {AGE_W{1'b0}};
        seq_hit_q <= 1'b0;
      end else begin
        if (!seq_late) begin
          seq_age_q <= seq_age_q + {{(AGE_W - 1) {1'b0}}, 1'b1};
        end
        seq_hit_q <= seq_hit;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Transfer control
  // --------------------------------------------------------------------------
  reg [STATE_W-1:0] seq_state_q;
  reg [        1:0] seq_settle_q;
  reg               seq_req_q;
  reg               seq_err_q;

  always @(posedge pclk or negedge seq_prst_n) begin
    if (!seq_prst_n) begin
      seq_state_q  <= ST_SETTLE;
      seq_settle_q <= 2'd0;
      seq_req_q    <= 1'b0;
      seq_ready_q  <= 1'b0;
      seq_err_q    <= 1'b0;
    end else begin
      seq_ready_q <= 1'b0;
      seq_err_q   <= 1'b0;
      case (seq_state_q)

        // The handshake synchronizers restart from zero, so the core's busy
        // flag is trusted only once they have filled.
        ST_SETTLE: begin
          if (seq_settle_q != SETTLE_CYCLES) begin
            seq_settle_q <= seq_settle_q + 2'd1;
          end else if (!seq_busy_p && !seq_ack_p) begin
            seq_state_q <= ST_IDLE;
          end
        end

        ST_IDLE: begin
          if (psel) begin
            if (seq_hit) begin
              seq_ready_q <= 1'b1;
              seq_err_q   <= 1'b1;
              seq_state_q <= ST_DONE;
            end else if (seq_core_ready) begin
              seq_req_q   <= 1'b1;
              seq_state_q <= ST_REQ;
            end else begin
              seq_state_q <= ST_WAIT_CORE;
            end
          end
        end

        ST_WAIT_CORE: begin
          if (seq_hit) begin
            seq_ready_q <= 1'b1;
            seq_err_q   <= 1'b1;
            seq_state_q <= ST_DONE;
          end else if (seq_core_ready) begin
            seq_req_q   <= 1'b1;
            seq_state_q <= ST_REQ;
          end
        end

        // A core seen down in a sample from before the setup phase can only
        // have dropped the request unserved, so the transfer waits for the
        // core again.
        ST_REQ: begin
          if (!seq_core_up_p) begin
            seq_req_q <= 1'b0;
            if (seq_hit) begin
              seq_ready_q <= 1'b1;
              seq_err_q   <= 1'b1;
              seq_state_q <= ST_DONE;
            end else begin
              seq_state_q <= ST_WAIT_CORE;
            end
          end else if (seq_ack_p) begin
            seq_req_q   <= 1'b0;
            seq_ready_q <= 1'b1;
            seq_err_q   <= seq_resp_err_c;
            seq_state_q <= ST_DONE;
          end
        end

        ST_DONE: begin
          seq_state_q <= ST_DRAIN;
        end

        ST_DRAIN: begin
          if (!seq_busy_p && !seq_ack_p) begin
            seq_state_q <= ST_IDLE;
          end
        end

        default: begin
          seq_state_q <= ST_SETTLE;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Request and response holding registers
  // --------------------------------------------------------------------------
  // These carry data only and keep their value through an APB reset, so a
  // core that already saw the request still reads a stable address.
  reg        seq_write_q;
  reg [15:0] seq_addr_q;
  reg [31:0] seq_wdata_q;
  reg [31:0] seq_rdata_q;

  always @(posedge pclk) begin
    if (seq_state_q == ST_IDLE && psel) begin
      seq_write_q <= pwrite;
      seq_addr_q  <= paddr;
      seq_wdata_q <= pwdata;
    end
  end

  // The response is stable while the core holds its acknowledge.
  always @(posedge pclk or negedge seq_prst_n) begin
    if (!seq_prst_n) begin
      seq_rdata_q <= 32'd0;
    end else if (seq_state_q == ST_REQ && seq_core_up_p && seq_ack_p && !seq_resp_err_c) begin
      seq_rdata_q <= seq_write_q ? 32'd0 : seq_resp_rdata_c;
    end else if (seq_state_q != ST_DONE) begin
      seq_rdata_q <= 32'd0;
    end
  end

  assign prdata  = seq_rdata_q;
  // Every transfer takes several cycles, so the registered ready always meets
  // an access phase and is not gated with psel, which would make a path from
  // the bus inputs to its outputs.
  assign pready  = seq_ready_q;
  assign pslverr = seq_err_q;

  // The state machine knows the access phase, so penable is not needed
  wire unused_penable = penable;

  assign seq_req_p       = seq_req_q;
  assign seq_halt_p      = seq_halt_q;
  assign seq_req_write_p = seq_write_q;
  assign seq_req_addr_p  = seq_addr_q;
  assign seq_req_wdata_p = seq_wdata_q;

endmodule
