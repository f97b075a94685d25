// ============================================================================
// tb_ram_sp_check.sv  Random access check of one single-port RAM
// ============================================================================

module tb_ram_sp_check #(
    parameter int          WIDTH  = 32,
    parameter int          DEPTH  = 256,
    parameter int          ADDR_W = 8,
    parameter int          MACRO  = 0,
    parameter int          OPS    = 4000,
    parameter int unsigned SEED   = 1,
    parameter string       NAME   = "ram_sp"
) (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    output logic done,
    output int   errors
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  nkr_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .MACRO (MACRO)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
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

  // Half of the accesses go to a few words near tile edges
  function automatic logic [ADDR_W-1:0] random_addr();
    int unsigned pick = next_random();
    int          hot                  [6] = '{0, 1, DEPTH / 2, DEPTH / 2 + 1, DEPTH - 2, DEPTH - 1};
    if (pick[0]) begin
      return ADDR_W'(hot[(pick>>1)%6]);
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

  initial begin
    done           = 1'b0;
    errors         = 0;
    en             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    expected_known = 1'b0;
    wait (start);

    // Fill every word once so that most reads have an expected value
    for (int word = 0; word < DEPTH; word++) begin
      @(negedge clk);
      en            = 1'b1;
      we            = 1'b1;
      addr          = ADDR_W'(word);
      wdata         = random_word();
      model[word]   = wdata;
      written[word] = 1'b1;
    end

    // Random reads, writes and idle cycles; rdata must hold between reads
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (expected_known && rdata !== expected) begin
        error($sformatf("rdata %h, expected %h", rdata, expected));
      end
      en    = (next_random() % 4) != 0;
      we    = 1'(next_random());
      addr  = random_addr();
      wdata = random_word();
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (en) begin
        expected       = model[addr];
        expected_known = written[addr];
      end
    end

    @(negedge clk);
    if (expected_known && rdata !== expected) begin
      error($sformatf("rdata %h, expected %h", rdata, expected));
    end
    en   = 1'b0;
    done = 1'b1;
  end

endmodule
