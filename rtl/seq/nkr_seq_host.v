// ============================================================================
// nkr_seq_host.v  Core half of the bridge and table ports
// ============================================================================

module nkr_seq_host #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    // Request from the pclk half, stable while seq_req_p is high
    input seq_req_p,
    input seq_req_write_p,
    input [15:0] seq_req_addr_p,
    input [31:0] seq_req_wdata_p,
    input seq_halt_p,
    // Response to the pclk half
    output seq_live_c,
    output seq_up_c,
    output seq_ack_c,
    output seq_busy_c,
    output [31:0] seq_resp_rdata_c,
    output seq_resp_err_c,
    // Register bus
    output seq_bus_rd,
    output seq_bus_wr,
    output [15:0] seq_bus_addr,
    output [31:0] seq_bus_wdata,
    input [31:0] seq_cfg_rdata,
    input seq_cfg_hit,
    input [31:0] seq_stat_rdata,
    input seq_stat_hit,
    // Pilot table in che
    output seq_pil_req,
    output seq_pil_we,
    output [11:0] seq_pil_addr,
    output [31:0] seq_pil_wdata,
    input che_pil_ack,
    input [31:0] che_pil_rdata,
    // Calibration table in dl
    output seq_cal_req,
    output seq_cal_we,
    output [NKR_ANT_W-1:0] seq_cal_addr,
    output [31:0] seq_cal_wdata,
    input dl_cal_ack,
    input dl_cal_err,
    input [31:0] dl_cal_rdata
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_EXEC = 2'd1;
  localparam [STATE_W-1:0] ST_TABLE = 2'd2;
  localparam [STATE_W-1:0] ST_ACK = 2'd3;

  // --------------------------------------------------------------------------
  // Request synchronizer
  // --------------------------------------------------------------------------
  wire [1:0] seq_hs_c;

  nkr_sync #(
      .WIDTH (2),
      .STAGES(2)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({seq_halt_p, seq_req_p}),
      .q    (seq_hs_c)
  );

  wire seq_req_c = seq_hs_c[0];
  wire seq_halt_c = seq_hs_c[1];

  // --------------------------------------------------------------------------
  // Core up handshake
  // --------------------------------------------------------------------------
  // After a reset the core stays down until it has seen the pclk half halted,
  // which it is only after seeing the core down with its request dropped. A
  // reset shorter than a pclk cycle is therefore still seen there, and a
  // request raised before the reset is gone before the core serves again.
  // The synchronizer resets to not halted, so its first samples prove
  // nothing. The live flag tells the pclk half that the core is out of reset.
  reg  seq_live_q;
  reg  seq_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_live_q <= 1'b0;
      seq_up_q   <= 1'b0;
    end else begin
      seq_live_q <= 1'b1;
      if (seq_halt_c) begin
        seq_up_q <= 1'b1;
      end
    end
  end

  wire               seq_open = seq_up_q && !seq_halt_c;

  // --------------------------------------------------------------------------
  // Request capture
  // --------------------------------------------------------------------------
  // The pclk half holds address and data from before it raises the request
  // until the core acknowledges, so one sample here is stable.
  reg  [STATE_W-1:0] seq_state_q;
  reg                seq_write_q;
  reg  [       15:0] seq_addr_q;
  reg  [       31:0] seq_wdata_q;

  wire               seq_start = seq_state_q == ST_IDLE && seq_req_c && seq_open;

  always @(posedge clk) begin
    if (seq_start) begin
      seq_write_q <= seq_req_write_p;
      seq_addr_q  <= seq_req_addr_p;
      seq_wdata_q <= seq_req_wdata_p;
    end
  end

  // --------------------------------------------------------------------------
  // Table decode
  // --------------------------------------------------------------------------
  localparam integer CAL_SPAN = 4 * NKR_ANTENNAS;
  localparam [15:0] CAL_LIMIT = NKR_REG_CAL_BASE + CAL_SPAN[15:0];

  wire seq_aligned = seq_addr_q[1:0] == 2'b00;
  wire seq_is_pilot = seq_aligned && seq_addr_q[15:14] == 2'b01;
  wire seq_is_cal = seq_aligned && seq_addr_q[15] && seq_addr_q < CAL_LIMIT;
  wire seq_is_table = seq_is_pilot || seq_is_cal;
  wire seq_bus_hit = seq_aligned && (seq_cfg_hit || seq_stat_hit);
  wire [31:0] seq_bus_rdata = seq_cfg_rdata | seq_stat_rdata;

  // --------------------------------------------------------------------------
  // Access sequence
  // --------------------------------------------------------------------------
  reg seq_ack_q;
  reg seq_busy_q;
  reg seq_pil_req_q;
  reg seq_cal_req_q;
  reg seq_resp_err_q;
  reg [31:0] seq_resp_rdata_q;
  reg [STATE_W-1:0] seq_state_d;

  wire seq_table_done = (seq_pil_req_q && che_pil_ack) || (seq_cal_req_q && dl_cal_ack);

  always @(*) begin
    seq_state_d = seq_state_q;
    case (seq_state_q)
      ST_IDLE:  if (seq_req_c && seq_open) seq_state_d = ST_EXEC;
      ST_EXEC:  seq_state_d = seq_is_table ? ST_TABLE : ST_ACK;
      ST_TABLE: if (seq_table_done) seq_state_d = ST_ACK;
      ST_ACK:   if (!seq_req_c) seq_state_d = ST_IDLE;
      default:  seq_state_d = ST_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q   <= ST_IDLE;
      seq_ack_q     <= 1'b0;
      seq_busy_q    <= 1'b0;
      seq_pil_req_q <= 1'b0;
      seq_cal_req_q <= 1'b0;
    end else begin
      seq_state_q <= seq_state_d;
      seq_ack_q   <= seq_state_d == ST_ACK;
      seq_busy_q  <= seq_state_d != ST_IDLE || seq_req_c;

      if (seq_state_q == ST_EXEC && seq_is_pilot) begin
        seq_pil_req_q <= 1'b1;
      end else if (che_pil_ack) begin
        seq_pil_req_q <= 1'b0;
      end

      if (seq_state_q == ST_EXEC && seq_is_cal) begin
        seq_cal_req_q <= 1'b1;
      end else if (dl_cal_ack) begin
        seq_cal_req_q <= 1'b0;
      end
    end
  end

  // Response
  // The response crosses as data under the acknowledge, so a core reset must
  // not change it while the pclk half may still be sampling it.
  always @(posedge clk) begin
    if (seq_state_q == ST_EXEC && !seq_is_table) begin
      seq_resp_err_q   <= !seq_bus_hit;
      seq_resp_rdata_q <= (seq_bus_hit && !seq_write_q) ? seq_bus_rdata : 32'd0;
    end else if (seq_pil_req_q && che_pil_ack) begin
      seq_resp_err_q   <= 1'b0;
      seq_resp_rdata_q <= seq_write_q ? 32'd0 : che_pil_rdata;
    end else if (seq_cal_req_q && dl_cal_ack) begin
      seq_resp_err_q   <= dl_cal_err;
      seq_resp_rdata_q <= (seq_write_q || dl_cal_err) ? 32'd0 : dl_cal_rdata;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire seq_exec_bus = seq_state_q == ST_EXEC && !seq_is_table;

  assign seq_live_c       = seq_live_q;
  assign seq_up_c         = seq_up_q;
  assign seq_ack_c        = seq_ack_q;
  assign seq_busy_c       = seq_busy_q;
  assign seq_resp_rdata_c = seq_resp_rdata_q;
  assign seq_resp_err_c   = seq_resp_err_q;

  assign seq_bus_rd       = seq_exec_bus && !seq_write_q;
  assign seq_bus_wr       = seq_exec_bus && seq_write_q;
  assign seq_bus_addr     = seq_addr_q;
  assign seq_bus_wdata    = seq_wdata_q;

  assign seq_pil_req      = seq_pil_req_q;
  assign seq_pil_we       = seq_write_q;
  assign seq_pil_addr     = seq_addr_q[13:2];
  assign seq_pil_wdata    = seq_wdata_q;

  assign seq_cal_req      = seq_cal_req_q;
  assign seq_cal_we       = seq_write_q;
  assign seq_cal_addr     = seq_addr_q[NKR_ANT_W+1:2];
  assign seq_cal_wdata    = seq_wdata_q;

endmodule
