// ============================================================================
// tb_ram_1r1w_check.sv  Random access check of one 1R1W RAM
// ============================================================================

module tb_ram_1r1w_check #(
    parameter int          WIDTH  = 32,
    parameter int          DEPTH  = 256,
    parameter int          ADDR_W = 8,
    parameter int          MACRO  = 0,
    parameter int          OPS    = 4000,
    parameter int unsigned SEED   = 1,
    parameter string       NAME   = "ram_1r1w"
) (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    output logic done,
    output int   errors
);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  nkr_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .MACRO (MACRO)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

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

  // Half of the accesses go to four words, so reads often meet a write in
  // the same or the previous cycle
  function automatic logic [ADDR_W-1:0] random_addr();
    int unsigned pick = next_random();
    int          hot                  [4] = '{0, 1, DEPTH / 2, DEPTH - 1};
    if (pick[0]) begin
      return ADDR_W'(hot[(pick>>1)%4]);
    end
    return ADDR_W'((pick >> 1) % DEPTH);
  endfunction

  task automatic error(string message);
    if (errors < 10) begin
      $display("ERROR %s at %0t: %s", NAME, $time, message);
    end
    errors++;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] model          [DEPTH];
  bit               written        [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known;
  int               collisions;

  initial begin
    done           = 1'b0;
    errors         = 0;
    wr_en          = 1'b0;
    rd_en          = 1'b0;
    wr_addr        = '0;
    rd_addr        = '0;
    wr_data        = '0;
    expected_known = 1'b0;
    collisions     = 0;
    wait (start);

    // Fill every word once
    for (int word = 0; word < DEPTH; word++) begin
      @(negedge clk);
      wr_en         = 1'b1;
      wr_addr       = ADDR_W'(word);
      wr_data       = random_word();
      model[word]   = wr_data;
      written[word] = 1'b1;
    end

    // A read returns the word as it was before a write in the same cycle
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (expected_known && rd_data !== expected) begin
        error($sformatf("rd_data %h, expected %h", rd_data, expected));
      end
      wr_en   = 1'(next_random());
      wr_addr = random_addr();
      wr_data = random_word();
      rd_en   = (next_random() % 4) != 0;
      rd_addr = random_addr();
      if (rd_en) begin
        expected       = model[rd_addr];
        expected_known = written[rd_addr];
        if (wr_en && wr_addr == rd_addr) begin
          collisions++;
        end
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end

    @(negedge clk);
    if (expected_known && rd_data !== expected) begin
      error($sformatf("rd_data %h, expected %h", rd_data, expected));
    end
    wr_en = 1'b0;
    rd_en = 1'b0;
    if (collisions < OPS / 64) begin
      error($sformatf("only %0d same-address collisions", collisions));
    end
    done = 1'b1;
  end

endmodule
