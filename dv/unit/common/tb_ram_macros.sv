// ============================================================================
// tb_ram_macros.sv  RAM wrappers on the ASAP7 macro models
// ============================================================================

module tb_ram_macros;

  localparam int PARTS = 12;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  logic             start = 1'b0;
  logic             ram_rst_n = 1'b1;
  logic [PARTS-1:0] done;
  int               part_errors      [PARTS];

  // ==========================================================================
  // Single port, every fakeram7 macro, tiled in width and depth
  // ==========================================================================
  tb_ram_sp_check #(
      .WIDTH (600),
      .DEPTH (600),
      .ADDR_W(10),
      .MACRO (0),
      .SEED  (21),
      .NAME  ("ram_sp_600x600_auto")
  ) u_sp_auto (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .start (start),
      .done  (done[0]),
      .errors(part_errors[0])
  );

  tb_ram_sp_check #(
      .WIDTH (300),
      .DEPTH (300),
      .ADDR_W(9),
      .MACRO (1),
      .SEED  (22),
      .NAME  ("ram_sp_256x256")
  ) u_sp_256x256 (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .start (start),
      .done  (done[1]),
      .errors(part_errors[1])
  );

  tb_ram_sp_check #(
      .WIDTH (300),
      .DEPTH (100),
      .ADDR_W(7),
      .MACRO (2),
      .SEED  (23),
      .NAME  ("ram_sp_64x256")
  ) u_sp_64x256 (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .start (start),
      .done  (done[2]),
      .errors(part_errors[2])
  );

  tb_ram_sp_check #(
      .WIDTH (50),
      .DEPTH (2100),
      .ADDR_W(12),
      .MACRO (3),
      .SEED  (24),
      .NAME  ("ram_sp_2048x39")
  ) u_sp_2048x39 (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .start (start),
      .done  (done[3]),
      .errors(part_errors[3])
  );

  tb_ram_sp_check #(
      .WIDTH (40),
      .DEPTH (300),
      .ADDR_W(9),
      .MACRO (4),
      .SEED  (25),
      .NAME  ("ram_sp_256x32")
  ) u_sp_256x32 (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .start (start),
      .done  (done[4]),
      .errors(part_errors[4])
  );

  tb_ram_sp_check #(
      .WIDTH (40),
      .DEPTH (300),
      .ADDR_W(9),
      .MACRO (5),
      .SEED  (26),
      .NAME  ("ram_sp_256x34")
  ) u_sp_256x34 (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .start (start),
      .done  (done[5]),
      .errors(part_errors[5])
  );

  tb_ram_sp_check #(
      .WIDTH (70),
      .DEPTH (150),
      .ADDR_W(8),
      .MACRO (6),
      .SEED  (27),
      .NAME  ("ram_sp_128x64")
  ) u_sp_128x64 (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .start (start),
      .done  (done[6]),
      .errors(part_errors[6])
  );

  // ==========================================================================
  // One read and one write, every fakeregfile macro
  // ==========================================================================
  tb_ram_1r1w_check #(
      .WIDTH (600),
      .DEPTH (600),
      .ADDR_W(10),
      .MACRO (0),
      .SEED  (31),
      .NAME  ("ram_1r1w_600x600_auto")
  ) u_1r1w_auto (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .start (start),
      .done  (done[7]),
      .errors(part_errors[7])
  );

  tb_ram_1r1w_check #(
      .WIDTH (70),
      .DEPTH (100),
      .ADDR_W(7),
      .MACRO (2),
      .SEED  (32),
      .NAME  ("ram_1r1w_64x64")
  ) u_1r1w_64x64 (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .start (start),
      .done  (done[8]),
      .errors(part_errors[8])
  );

  tb_ram_1r1w_check #(
      .WIDTH (50),
      .DEPTH (40),
      .ADDR_W(6),
      .MACRO (3),
      .SEED  (33),
      .NAME  ("ram_1r1w_32x46")
  ) u_1r1w_32x46 (
      .clk   (clk),
      .rst_n (ram_rst_n),
      .start (start),
      .done  (done[9]),
      .errors(part_errors[9])
  );

  // ==========================================================================
  // Deep FIFO on register files, and a small one that stays in flops
  // ==========================================================================
  tb_fifo_check #(
      .WIDTH    (40),
      .DEPTH    (256),
      .ADDR_W   (8),
      .RAM_BASED(1),
      .SEED     (41),
      .NAME     ("fifo_ram_256")
  ) u_fifo_ram_256 (
      .clk   (clk),
      .start (start),
      .done  (done[10]),
      .errors(part_errors[10])
  );

  tb_fifo_check #(
      .WIDTH    (16),
      .DEPTH    (16),
      .ADDR_W   (4),
      .RAM_BASED(1),
      .SEED     (42),
      .NAME     ("fifo_ram_16")
  ) u_fifo_ram_16 (
      .clk   (clk),
      .start (start),
      .done  (done[11]),
      .errors(part_errors[11])
  );

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int errors = 0;

  initial begin
    // Macro choice and tiling of the automatic picks
    if (u_sp_auto.u_dut.g_macro.TILE_ID != 1 || u_sp_auto.u_dut.g_macro.ROWS != 3 ||
        u_sp_auto.u_dut.g_macro.COLS != 3) begin
      $display("ERROR ram_sp_600x600_auto: not 3 x 3 fakeram7_256x256");
      errors++;
    end
    if (u_1r1w_auto.u_dut.g_macro.TILE_ID != 1 || u_1r1w_auto.u_dut.g_macro.ROWS != 5 ||
        u_1r1w_auto.u_dut.g_macro.COLS != 10) begin
      $display("ERROR ram_1r1w_600x600_auto: not 5 x 10 fakeregfile_128x64");
      errors++;
    end

    // Control flops of the macro path are reset
    #1 ram_rst_n = 1'b0;
    #1;
    if (u_sp_auto.u_dut.g_macro.ram_read_s1 !== 1'b0) begin
      $display("ERROR u_sp_auto: read valid not cleared by reset");
      errors++;
    end
    if (u_sp_256x256.u_dut.g_macro.ram_read_s1 !== 1'b0) begin
      $display("ERROR u_sp_256x256: read valid not cleared by reset");
      errors++;
    end
    if (u_sp_64x256.u_dut.g_macro.ram_read_s1 !== 1'b0) begin
      $display("ERROR u_sp_64x256: read valid not cleared by reset");
      errors++;
    end
    if (u_sp_2048x39.u_dut.g_macro.ram_read_s1 !== 1'b0) begin
      $display("ERROR u_sp_2048x39: read valid not cleared by reset");
      errors++;
    end
    if (u_sp_256x32.u_dut.g_macro.ram_read_s1 !== 1'b0) begin
      $display("ERROR u_sp_256x32: read valid not cleared by reset");
      errors++;
    end
    if (u_sp_256x34.u_dut.g_macro.ram_read_s1 !== 1'b0) begin
      $display("ERROR u_sp_256x34: read valid not cleared by reset");
      errors++;
    end
    if (u_sp_128x64.u_dut.g_macro.ram_read_s1 !== 1'b0) begin
      $display("ERROR u_sp_128x64: read valid not cleared by reset");
      errors++;
    end
    if (u_1r1w_auto.u_dut.g_macro.ram_wr_en_s1 !== 1'b0 ||
        u_1r1w_auto.u_dut.g_macro.ram_from_macro_s1 !== 1'b0) begin
      $display("ERROR u_1r1w_auto: write or read valid not cleared by reset");
      errors++;
    end
    if (u_1r1w_64x64.u_dut.g_macro.ram_wr_en_s1 !== 1'b0 ||
        u_1r1w_64x64.u_dut.g_macro.ram_from_macro_s1 !== 1'b0) begin
      $display("ERROR u_1r1w_64x64: write or read valid not cleared by reset");
      errors++;
    end

    #18 ram_rst_n = 1'b1;
    start = 1'b1;
    fork
      wait (&done);
      #10_000_000;
    join_any
    if (!(&done)) begin
      $display("ERROR timeout: parts %b did not finish", ~done);
      errors++;
    end
    for (int part = 0; part < PARTS; part++) begin
      errors += part_errors[part];
    end

    if (errors == 0) begin
      $display("PASS tb_ram_macros");
    end else begin
      $display("FAIL tb_ram_macros: %0d errors", errors);
    end
    $finish;
  end

endmodule
