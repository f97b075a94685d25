// ============================================================================
// nkr_fifo.v  First-word fall-through FIFO in flops
// ============================================================================

module nkr_fifo #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 8,
    parameter ADDR_W = 3
) (
    input               clk,
    input               rst_n,
    input               wr_valid,
    output              wr_ready,
    input  [ WIDTH-1:0] wr_data,
    output              rd_valid,
    input               rd_ready,
    output [ WIDTH-1:0] rd_data,
    output [ADDR_W : 0] count
);

  localparam [ADDR_W:0] FIFO_FULL = {1'b1, {ADDR_W{1'b0}}};
  localparam [ADDR_W:0] FIFO_ONE = 1;
  localparam [ADDR_W-1:0] FIFO_PTR_ONE = 1;

  // Parameter check
  generate
    if (ADDR_W < 1 || DEPTH != (1 << ADDR_W)) begin : g_bad_depth
      nkr_fifo_depth_not_two_to_addr_w u_bad_depth ();
    end
  endgenerate

  // Handshakes
  reg               fifo_wr_ready_q;
  reg               fifo_rd_valid_q;
  wire              fifo_push = wr_valid && fifo_wr_ready_q;
  wire              fifo_pop = fifo_rd_valid_q && rd_ready;

  // Occupancy
  reg  [ADDR_W-1:0] fifo_wr_ptr_q;
  reg  [ADDR_W-1:0] fifo_rd_ptr_q;
  reg  [  ADDR_W:0] fifo_count_q;
  reg  [  ADDR_W:0] fifo_count_d;

  always @(*) begin
    case ({
      fifo_push, fifo_pop
    })
      2'b10:   fifo_count_d = fifo_count_q + FIFO_ONE;
      2'b01:   fifo_count_d = fifo_count_q - FIFO_ONE;
      default: fifo_count_d = fifo_count_q;
    endcase
  end

  // Both flags are registered from the next count, so wr_ready does not
  // depend on rd_ready. A write into a full FIFO waits even when a read
  // leaves in the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q   <= {ADDR_W{1'b0}};
      fifo_rd_ptr_q   <= {ADDR_W{1'b0}};
      fifo_count_q    <= {(ADDR_W + 1) {1'b0}};
      fifo_wr_ready_q <= 1'b0;
      fifo_rd_valid_q <= 1'b0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + FIFO_PTR_ONE;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + FIFO_PTR_ONE;
      end
      fifo_count_q    <= fifo_count_d;
      fifo_wr_ready_q <= fifo_count_d != FIFO_FULL;
      fifo_rd_valid_q <= fifo_count_d != {(ADDR_W + 1) {1'b0}};
    end
  end

  // Storage
  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr_q] <= wr_data;
    end
  end

  assign wr_ready = fifo_wr_ready_q;
  assign rd_valid = fifo_rd_valid_q;
  assign rd_data  = fifo_mem[fifo_rd_ptr_q];
  assign count    = fifo_count_q;

endmodule
