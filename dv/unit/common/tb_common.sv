// ============================================================================
// tb_common.sv  Unit test of the common library
// ============================================================================

module tb_common;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned rng = 32'h2545_F491;
  int          errors = 0;
  string       first_part = "";

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  task automatic error(string part, string message);
    if (errors < 20) begin
      $display("ERROR %s at %0t: %s", part, $time, message);
    end
    if (errors == 0) begin
      first_part = part;
    end
    errors++;
  endtask

  // ==========================================================================
  // CRC-32
  // ==========================================================================
  logic [255:0] crc_data_256;
  logic [ 31:0] crc_in_256;
  logic [ 31:0] crc_out_256;
  logic [ 31:0] crc_data_32;
  logic [ 31:0] crc_in_32;
  logic [ 31:0] crc_out_32;
  logic [  7:0] crc_data_8;
  logic [ 31:0] crc_in_8;
  logic [ 31:0] crc_out_8;
  logic [ 71:0] crc_data_72;
  logic [ 31:0] crc_out_72;

  nkr_crc32 #(
      .DATA_W(256)
  ) u_crc_256 (
      .data   (crc_data_256),
      .crc_in (crc_in_256),
      .crc_out(crc_out_256)
  );

  nkr_crc32 #(
      .DATA_W(32)
  ) u_crc_32 (
      .data   (crc_data_32),
      .crc_in (crc_in_32),
      .crc_out(crc_out_32)
  );

  nkr_crc32 #(
      .DATA_W(8)
  ) u_crc_8 (
      .data   (crc_data_8),
      .crc_in (crc_in_8),
      .crc_out(crc_out_8)
  );

  nkr_crc32 #(
      .DATA_W(72)
  ) u_crc_72 (
      .data   (crc_data_72),
      .crc_in (32'hFFFF_FFFF),
      .crc_out(crc_out_72)
  );

  function automatic logic [31:0] reverse32(logic [31:0] value);
    logic [31:0] result;
    for (int i = 0; i < 32; i++) begin
      result[i] = value[31-i];
    end
    return result;
  endfunction

  // Shift-left form of the same CRC on the mirrored register
  function automatic logic [31:0] crc_reference(logic [31:0] crc_in, logic [255:0] data, int bits);
    logic [31:0] shift = reverse32(crc_in);
    logic        feedback;
    for (int i = 0; i < bits; i++) begin
      feedback = shift[31] ^ data[i];
      shift    = {shift[30:0], 1'b0};
      if (feedback) begin
        shift = shift ^ 32'h04C1_1DB7;
      end
    end
    return reverse32(shift);
  endfunction

  task automatic test_crc();
    string        check_text = "123456789";
    logic  [31:0] crc;

    // Reference and design against the published check value
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < check_text.len(); i++) begin
      crc = crc_reference(crc, 256'(check_text[i]), 8);
    end
    if (~crc != 32'hCBF4_3926) begin
      error("crc32", $sformatf("reference check value %h", ~crc));
    end

    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < check_text.len(); i++) begin
      crc_data_8 = check_text[i];
      crc_in_8   = crc;
      #1 crc = crc_out_8;
    end
    if (~crc != 32'hCBF4_3926) begin
      error("crc32", $sformatf("byte-wise check value %h", ~crc));
    end

    for (int i = 0; i < check_text.len(); i++) begin
      crc_data_72[8*i+:8] = check_text[i];
    end
    #1;
    if (~crc_out_72 != 32'hCBF4_3926) begin
      error("crc32", $sformatf("72-bit check value %h", ~crc_out_72));
    end

    // Random words against the reference
    for (int trial = 0; trial < 500; trial++) begin
      for (int i = 0; i < 8; i++) begin
        crc_data_256[32*i+:32] = next_random();
      end
      crc_in_256  = next_random();
      crc_data_32 = next_random();
      crc_in_32   = next_random();
      #1;
      if (crc_out_256 !== crc_reference(crc_in_256, crc_data_256, 256)) begin
        error("crc32", $sformatf("256-bit data %h", crc_data_256));
      end
      if (crc_out_32 !== crc_reference(crc_in_32, 256'(crc_data_32), 32)) begin
        error("crc32", $sformatf("32-bit data %h", crc_data_32));
      end
    end
  endtask

  // ==========================================================================
  // Leading zero count
  // ==========================================================================
  logic [31:0] lzc_value_32;
  logic [ 5:0] lzc_count_32;
  logic        lzc_zero_32;
  logic [19:0] lzc_value_20;
  logic [ 4:0] lzc_count_20;
  logic        lzc_zero_20;
  logic [63:0] lzc_value_64;
  logic [ 6:0] lzc_count_64;
  logic        lzc_zero_64;
  logic [ 2:0] lzc_value_3;
  logic [ 1:0] lzc_count_3;
  logic        lzc_zero_3;
  logic        lzc_value_1;
  logic        lzc_count_1;
  logic        lzc_zero_1;

  nkr_lzc #(
      .WIDTH  (32),
      .COUNT_W(6)
  ) u_lzc_32 (
      .value(lzc_value_32),
      .count(lzc_count_32),
      .zero (lzc_zero_32)
  );

  nkr_lzc #(
      .WIDTH  (20),
      .COUNT_W(5)
  ) u_lzc_20 (
      .value(lzc_value_20),
      .count(lzc_count_20),
      .zero (lzc_zero_20)
  );

  nkr_lzc #(
      .WIDTH  (64),
      .COUNT_W(7)
  ) u_lzc_64 (
      .value(lzc_value_64),
      .count(lzc_count_64),
      .zero (lzc_zero_64)
  );

  nkr_lzc #(
      .WIDTH  (3),
      .COUNT_W(2)
  ) u_lzc_3 (
      .value(lzc_value_3),
      .count(lzc_count_3),
      .zero (lzc_zero_3)
  );

  nkr_lzc #(
      .WIDTH  (1),
      .COUNT_W(1)
  ) u_lzc_1 (
      .value(lzc_value_1),
      .count(lzc_count_1),
      .zero (lzc_zero_1)
  );

  function automatic int leading_zeros(logic [63:0] value, int width);
    for (int i = width - 1; i >= 0; i--) begin
      if (value[i]) begin
        return width - 1 - i;
      end
    end
    return width;
  endfunction

  task automatic check_lzc(logic [63:0] value);
    lzc_value_32 = value[31:0];
    lzc_value_20 = value[19:0];
    lzc_value_64 = value;
    lzc_value_3  = value[2:0];
    lzc_value_1  = value[0];
    #1;
    if (int'(lzc_count_32) != leading_zeros(value, 32) || lzc_zero_32 != (value[31:0] == 0)) begin
      error("lzc", $sformatf("32-bit %h gives %0d", value[31:0], lzc_count_32));
    end
    if (int'(lzc_count_20) != leading_zeros(value, 20) || lzc_zero_20 != (value[19:0] == 0)) begin
      error("lzc", $sformatf("20-bit %h gives %0d", value[19:0], lzc_count_20));
    end
    if (int'(lzc_count_64) != leading_zeros(value, 64) || lzc_zero_64 != (value == 0)) begin
      error("lzc", $sformatf("64-bit %h gives %0d", value, lzc_count_64));
    end
    if (int'(lzc_count_3) != leading_zeros(value, 3) || lzc_zero_3 != (value[2:0] == 0)) begin
      error("lzc", $sformatf("3-bit %h gives %0d", value[2:0], lzc_count_3));
    end
    if (int'(lzc_count_1) != leading_zeros(value, 1) || lzc_zero_1 != !value[0]) begin
      error("lzc", $sformatf("1-bit %h gives %0d", value[0], lzc_count_1));
    end
  endtask

  task automatic test_lzc();
    logic [63:0] below;
    check_lzc(64'd0);
    // Every leading one position, with random bits below it
    for (int position = 0; position < 64; position++) begin
      below = {next_random(), next_random()};
      check_lzc((64'd1 << position) | (below & ((64'd1 << position) - 64'd1)));
      check_lzc(64'd1 << position);
    end
    for (int trial = 0; trial < 2000; trial++) begin
      below = {next_random(), next_random()};
      check_lzc(below >> (next_random() % 64));
    end
  endtask

  // ==========================================================================
  // Seed tables
  // ==========================================================================
  logic [ 7:0] recip_index;
  logic [11:0] recip_seed;
  logic [ 8:0] rsqrt_index;
  logic [11:0] rsqrt_seed;

  nkr_recip_rom u_recip_rom (
      .clk  (clk),
      .index(recip_index),
      .seed (recip_seed)
  );

  nkr_rsqrt_rom u_rsqrt_rom (
      .clk  (clk),
      .index(rsqrt_index),
      .seed (rsqrt_seed)
  );

  function automatic int round_seed(real value);
    int seed = int'($floor(value + 0.5));
    return (seed > 4095) ? 4095 : seed;
  endfunction

  task automatic test_roms();
    real x;
    int  expected;
    for (int index = 0; index < 512; index++) begin
      @(negedge clk);
      recip_index = index[7:0];
      rsqrt_index = index[8:0];
      @(negedge clk);
      x = 1.0 + (index % 256 + 0.5) / 256.0;
      expected = round_seed(4096.0 / x);
      if (index < 256 && int'(recip_seed) != expected) begin
        error("recip_rom", $sformatf(
              "index %0d gives %0d, expected %0d", index, recip_seed, expected));
      end
      if (index >= 256) begin
        x = 2.0 * x;
      end
      expected = round_seed(4096.0 / $sqrt(x));
      if (int'(rsqrt_seed) != expected) begin
        error("rsqrt_rom", $sformatf(
              "index %0d gives %0d, expected %0d", index, rsqrt_seed, expected));
      end
    end
  endtask

  // ==========================================================================
  // Synchronizers
  // ==========================================================================
  logic       sync_rst_n;
  logic [3:0] sync_d;
  logic [3:0] sync_q;
  logic       reset_in_n;
  logic       reset_out_n;

  nkr_sync #(
      .WIDTH (4),
      .STAGES(3)
  ) u_sync (
      .clk  (clk),
      .rst_n(sync_rst_n),
      .d    (sync_d),
      .q    (sync_q)
  );

  nkr_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (reset_in_n),
      .rst_n_out(reset_out_n)
  );

  task automatic test_sync();
    logic [3:0] history[3];

    // Three stages after reset release, zero while in reset
    sync_rst_n = 1'b0;
    sync_d     = 4'hF;
    #1;
    if (sync_q != 4'h0) begin
      error("sync", "q not cleared by reset");
    end
    @(negedge clk);
    sync_rst_n = 1'b1;
    history    = '{4'h0, 4'h0, 4'h0};
    for (int cycle = 0; cycle < 200; cycle++) begin
      sync_d = 4'(next_random());
      @(negedge clk);
      history[2] = history[1];
      history[1] = history[0];
      history[0] = sync_d;
      if (sync_q != history[2]) begin
        error("sync", $sformatf("q %h, expected %h", sync_q, history[2]));
      end
    end
    #2 sync_rst_n = 1'b0;
    #1;
    if (sync_q != 4'h0) begin
      error("sync", "q not cleared by reset in mid-cycle");
    end
    sync_rst_n = 1'b1;

    // Assertion is immediate, release takes two rising edges
    reset_in_n = 1'b0;
    #1;
    if (reset_out_n !== 1'b0) begin
      error("reset_sync", "output not asserted at power-up");
    end
    @(negedge clk);
    reset_in_n = 1'b1;
    @(negedge clk);
    if (reset_out_n !== 1'b0) begin
      error("reset_sync", "released after one edge");
    end
    @(negedge clk);
    if (reset_out_n !== 1'b1) begin
      error("reset_sync", "not released after two edges");
    end
    repeat (3) @(negedge clk);
    #2 reset_in_n = 1'b0;
    #1;
    if (reset_out_n !== 1'b0) begin
      error("reset_sync", "assertion waited for a clock");
    end
    #1 reset_in_n = 1'b1;
    repeat (2) @(negedge clk);
    if (reset_out_n !== 1'b1) begin
      error("reset_sync", "not released after a short pulse");
    end
  endtask

  // ==========================================================================
  // RAMs and FIFOs
  // ==========================================================================
  logic       start = 1'b0;
  logic       ram_rst_n = 1'b1;
  logic [5:0] done;
  int         part_errors      [6];

  tb_ram_sp_check #(
      .WIDTH (36),
      .DEPTH (200),
      .ADDR_W(8),
      .SEED  (11),
      .NAME  ("ram_sp")
  ) u_ram_sp (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .start (start),
      .done  (done[0]),
      .errors(part_errors[0])
  );

  tb_ram_1r1w_check #(
      .WIDTH (20),
      .DEPTH (48),
      .ADDR_W(6),
      .SEED  (12),
      .NAME  ("ram_1r1w")
  ) u_ram_1r1w (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .start (start),
      .done  (done[1]),
      .errors(part_errors[1])
  );

  tb_fifo_check #(
      .WIDTH    (16),
      .DEPTH    (8),
      .ADDR_W   (3),
      .RAM_BASED(0),
      .SEED     (13),
      .NAME     ("fifo_8")
  ) u_fifo_8 (
      .clk   (clk),
      .start (start),
      .done  (done[2]),
      .errors(part_errors[2])
  );

  tb_fifo_check #(
      .WIDTH    (5),
      .DEPTH    (2),
      .ADDR_W   (1),
      .RAM_BASED(0),
      .SEED     (14),
      .NAME     ("fifo_2")
  ) u_fifo_2 (
      .clk   (clk),
      .start (start),
      .done  (done[3]),
      .errors(part_errors[3])
  );

  tb_fifo_check #(
      .WIDTH    (24),
      .DEPTH    (32),
      .ADDR_W   (5),
      .RAM_BASED(1),
      .SEED     (15),
      .NAME     ("fifo_ram_32")
  ) u_fifo_ram_32 (
      .clk   (clk),
      .start (start),
      .done  (done[4]),
      .errors(part_errors[4])
  );

  tb_fifo_check #(
      .WIDTH    (8),
      .DEPTH    (4),
      .ADDR_W   (2),
      .RAM_BASED(1),
      .SEED     (16),
      .NAME     ("fifo_ram_4")
  ) u_fifo_ram_4 (
      .clk   (clk),
      .start (start),
      .done  (done[5]),
      .errors(part_errors[5])
  );

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    #1 ram_rst_n = 1'b0;
    test_crc();
    test_lzc();
    test_roms();
    test_sync();

    ram_rst_n = 1'b1;
    start = 1'b1;
    fork
      wait (&done);
      begin
        #10_000_000;
        error("timeout", "harnesses did not finish");
      end
    join_any
    for (int part = 0; part < 6; part++) begin
      if (part_errors[part] != 0) begin
        error("harness", $sformatf("harness %0d reported %0d errors", part, part_errors[part]));
      end
    end

    if (errors == 0) begin
      $display("PASS tb_common");
    end else begin
      $display("FAIL tb_common: %0d errors, first in %s", errors, first_part);
    end
    $finish;
  end

endmodule
