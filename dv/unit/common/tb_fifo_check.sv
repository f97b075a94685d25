// ============================================================================
// tb_fifo_check.sv  Traffic and scoreboard for one FIFO instance
// ============================================================================

module tb_fifo_check #(
    parameter int          WIDTH     = 16,
    parameter int          DEPTH     = 8,
    parameter int          ADDR_W    = 3,
    parameter bit          RAM_BASED = 0,
    parameter int unsigned SEED      = 1,
    parameter string       NAME      = "fifo"
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  // Words from write to rd_valid when the FIFO was empty
  localparam int FILL_CYCLES = RAM_BASED ? 3 : 1;

  logic              rst_n;
  logic              wr_valid;
  logic              wr_ready;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_valid;
  logic              rd_ready;
  logic [ WIDTH-1:0] rd_data;
  logic [ADDR_W : 0] count;

  generate
    if (RAM_BASED) begin : g_ram
      nkr_fifo_ram #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_dut (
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
    end else begin : g_flop
      nkr_fifo #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_dut (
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
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Random numbers and errors
  // --------------------------------------------------------------------------
  int unsigned rng = SEED;

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [   31:0] chunk = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) begin
        chunk = next_random();
      end
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  function automatic bit chance(int percent);
    return (next_random() % 100) < percent;
  endfunction

  task automatic error(string message);
    if (errors < 10) begin
      $display("ERROR %s at %0t: %s", NAME, $time, message);
    end
    errors++;
  endtask

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] expected    [$];
  int               empty_wait;
  int               reads;
  bit               reset_cycle;

  // Called at the falling edge with the inputs of the coming rising edge set
  task automatic check_and_step();
    if (int'(count) != expected.size()) begin
      error($sformatf("count %0d, expected %0d", count, expected.size()));
    end
    // wr_ready is registered, so it is low in the first cycle after reset
    if (wr_ready != (expected.size() != DEPTH && !reset_cycle)) begin
      error($sformatf("wr_ready %0b with %0d words", wr_ready, expected.size()));
    end
    if (!RAM_BASED && rd_valid != (expected.size() != 0)) begin
      error($sformatf("rd_valid %0b with %0d words", rd_valid, expected.size()));
    end
    if (rd_valid && expected.size() == 0) begin
      error("rd_valid while empty");
    end
    if (rd_valid && expected.size() != 0 && rd_data != expected[0]) begin
      error($sformatf("rd_data %h, expected %h", rd_data, expected[0]));
    end
    empty_wait = (expected.size() != 0 && !rd_valid) ? empty_wait + 1 : 0;
    if (empty_wait >= FILL_CYCLES) begin
      error($sformatf("no rd_valid %0d cycles after a write", empty_wait));
    end
    if (rd_valid && rd_ready) begin
      void'(expected.pop_front());
      reads++;
    end
    if (wr_valid && wr_ready) begin
      expected.push_back(wr_data);
    end
    reset_cycle = 1'b0;
  endtask

  task automatic cycle(int write_percent, int read_percent);
    @(negedge clk);
    wr_valid = chance(write_percent);
    wr_data  = random_word();
    rd_ready = chance(read_percent);
    check_and_step();
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    done     = 1'b0;
    errors   = 0;
    rst_n    = 1'b1;
    wr_valid = 1'b0;
    rd_ready = 1'b0;
    wr_data  = '0;
    reads    = 0;

    // A real falling edge, so that the reset does not depend on time zero
    #1 rst_n = 1'b0;
    wait (start);
    repeat (3) @(negedge clk);

    // Closed during reset
    if (wr_ready || rd_valid || count != '0) begin
      error("ports open during reset");
    end

    // Release between edges, then an access in the first cycle
    #1 rst_n = 1'b1;
    reset_cycle = 1'b1;
    wr_valid = 1'b1;
    wr_data = random_word();
    rd_ready = 1'b1;
    check_and_step();
    @(negedge clk);
    if (!wr_ready) begin
      error("wr_ready low one cycle after reset");
    end
    check_and_step();

    // Random traffic at several loads
    repeat (2000) cycle(50, 50);
    repeat (1000) cycle(90, 30);
    repeat (1000) cycle(30, 90);

    // Fill, then write and read together while full
    repeat (DEPTH + 8) cycle(100, 0);
    if (int'(count) != DEPTH || wr_ready) begin
      error("not full after filling");
    end
    cycle(100, 100);
    cycle(100, 100);

    // Streaming must move one word every cycle
    repeat (20) cycle(100, 100);
    reads = 0;
    repeat (200) cycle(100, 100);
    if (reads != 200) begin
      error($sformatf("%0d words in 200 streaming cycles", reads));
    end

    // Drain, then reset in the middle of traffic
    repeat (DEPTH + 8) cycle(0, 100);
    repeat (500) cycle(70, 60);
    #2 rst_n = 1'b0;
    #1;
    if (wr_ready || rd_valid || count != '0) begin
      error("ports open after reset assertion");
    end
    expected.delete();
    empty_wait = 0;
    repeat (2) @(negedge clk);
    if (wr_ready || rd_valid || count != '0) begin
      error("ports open during reset");
    end
    #1 rst_n = 1'b1;
    reset_cycle = 1'b1;
    wr_valid = 1'b1;
    rd_ready = 1'b1;
    check_and_step();
    repeat (1000) cycle(60, 60);
    repeat (DEPTH + 8) cycle(0, 100);
    if (expected.size() != 0) begin
      error("not drained at the end");
    end

    done = 1'b1;
  end

endmodule
