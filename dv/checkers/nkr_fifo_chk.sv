// ============================================================================
// nkr_fifo_chk.sv  Bound checker for nkr_fifo and nkr_fifo_ram
// ============================================================================

module nkr_fifo_chk #(
    parameter int WIDTH        = 32,
    parameter int DEPTH        = 8,
    parameter int ADDR_W       = 3,
    parameter int FILL_LATENCY = 0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_valid,
    input logic              wr_ready,
    input logic [ WIDTH-1:0] wr_data,
    input logic              rd_valid,
    input logic              rd_ready,
    input logic [ WIDTH-1:0] rd_data,
    input logic [ADDR_W : 0] count
);

  // --------------------------------------------------------------------------
  // Reference queue
  // --------------------------------------------------------------------------
  int               model_size;
  logic [WIDTH-1:0] model_head;
  logic [WIDTH-1:0] model_q    [$];
  wire              wr_fire;
  wire              rd_fire;

  assign wr_fire = wr_valid && wr_ready;
  assign rd_fire = rd_valid && rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
      model_size <= 0;
      model_head <= '0;
    end else begin
      if (rd_fire && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      if (wr_fire) begin
        model_q.push_back(wr_data);
      end
      model_size <= model_q.size();
      model_head <= (model_q.size() != 0) ? model_q[0] : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // The checks wait for the first reset, because the state before it is the
  // random power-up state. reset_seen is checker state with its own initial
  // value, so it does not depend on the initial-state randomization.
  /* verilator lint_off PROCASSINIT */
  bit reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic in_reset_q;
  logic checks_off;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= 1'b0;
    end
  end

  assign checks_off = !reset_seen || in_reset_q;

  default clocking @(posedge clk);
  endclocking

  default disable iff (checks_off);

  // The only property that runs in reset
  a_reset_closed :
  assert property (disable iff (1'b0)
      reset_seen && in_reset_q |-> !wr_ready && !rd_valid && count == '0);

  // --------------------------------------------------------------------------
  // Occupancy and flags
  // --------------------------------------------------------------------------
  a_count_model :
  assert property (int'(count) == model_size);

  a_count_bound :
  assert property (int'(count) <= DEPTH);

  a_ready_not_full :
  assert property (wr_ready == (int'(count) != DEPTH));

  a_empty_not_valid :
  assert property (count == '0 |-> !rd_valid);

  a_fill_latency :
  assert property (count != '0 |-> ##[0:FILL_LATENCY] rd_valid);

  // --------------------------------------------------------------------------
  // Read side
  // --------------------------------------------------------------------------
  a_valid_held :
  assert property (rd_valid && !rd_ready |=> rd_valid);

  a_data_held :
  assert property (rd_valid && !rd_ready |=> $stable(rd_data));

  a_data_order :
  assert property (rd_valid |-> rd_data == model_head);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_full :
  cover property (int'(count) == DEPTH);

  c_push_pop :
  cover property (wr_fire && rd_fire);

  c_full_write_waits :
  cover property (wr_valid && !wr_ready && rd_fire);

endmodule

bind nkr_fifo nkr_fifo_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .ADDR_W      (ADDR_W),
    .FILL_LATENCY(0)
) u_fifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .count   (count)
);

bind nkr_fifo_ram nkr_fifo_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .ADDR_W      (ADDR_W),
    .FILL_LATENCY(2)
) u_fifo_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_valid(wr_valid),
    .wr_ready(wr_ready),
    .wr_data (wr_data),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_data (rd_data),
    .count   (count)
);
