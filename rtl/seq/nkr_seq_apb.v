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
    input rst_n,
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
    // Response, stable while seq_ack_c is high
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

  // pclk cycles a transfer waits for a core that is leaving reset before it
  // gives up with PSLVERR, covering the lag of the core-up synchronizer
  localparam WAIT_W = 3;
  localparam [WAIT_W-1:0] WAIT_CORE_CYCLES = 3'd7;

  localparam [1:0] SETTLE_CYCLES = 2'd3;

  // --------------------------------------------------------------------------
  // Resets and synchronizers
  // --------------------------------------------------------------------------
  wire seq_prst_n;

  nkr_reset_sync u_preset_sync (
      .clk      (pclk),
      .rst_n_in (presetn),
      .rst_n_out(seq_prst_n)
  );

  // The core reset asserts this at once and releases it through two pclk
  // flops, so the slave never starts a request into a core in reset.
  wire seq_core_up_p;

  nkr_reset_sync u_core_up_sync (
      .clk      (pclk),
      .rst_n_in (rst_n),
      .rst_n_out(seq_core_up_p)
  );

  wire [1:0] seq_hs_p;

  nkr_sync #(
      .WIDTH (2),
      .STAGES(2)
  ) u_hs_sync (
      .clk  (pclk),
      .rst_n(seq_prst_n),
      .d    ({seq_busy_c, seq_ack_c}),
      .q    (seq_hs_p)
  );

  wire               seq_ack_p = seq_hs_p[0];
  wire               seq_busy_p = seq_hs_p[1];

  // --------------------------------------------------------------------------
  // Transfer control
  // --------------------------------------------------------------------------
  reg  [STATE_W-1:0] seq_state_q;
  reg  [ WAIT_W-1:0] seq_wait_q;
  reg  [        1:0] seq_settle_q;
  reg                seq_req_q;
  reg                seq_ready_q;
  reg                seq_err_q;

  always @(posedge pclk or negedge seq_prst_n) begin
    if (!seq_prst_n) begin
      seq_state_q  <= ST_SETTLE;
      seq_wait_q   <= {WAIT_W{1'b0}};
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
            seq_wait_q <= {WAIT_W{1'b0}};
            if (seq_core_up_p) begin
              seq_req_q   <= 1'b1;
              seq_state_q <= ST_REQ;
            end else begin
              seq_state_q <= ST_WAIT_CORE;
            end
          end
        end

        ST_WAIT_CORE: begin
          if (seq_core_up_p) begin
            seq_req_q   <= 1'b1;
            seq_state_q <= ST_REQ;
          end else if (seq_wait_q == WAIT_CORE_CYCLES) begin
            seq_ready_q <= 1'b1;
            seq_err_q   <= 1'b1;
            seq_state_q <= ST_DONE;
          end else begin
            seq_wait_q <= seq_wait_q + {{(WAIT_W - 1) {1'b0}}, 1'b1};
          end
        end

        ST_REQ: begin
          if (!seq_core_up_p) begin
            seq_req_q   <= 1'b0;
            seq_ready_q <= 1'b1;
            seq_err_q   <= 1'b1;
            seq_state_q <= ST_DONE;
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
  assign seq_req_write_p = seq_write_q;
  assign seq_req_addr_p  = seq_addr_q;
  assign seq_req_wdata_p = seq_wdata_q;

endmodule
