// ============================================================================
// nkr_ram_sp.v  Single-port RAM wrapper
// ============================================================================

module nkr_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8,
    parameter MACRO  = 0
) (
    input               clk,
    input               rst_n,
    input               en,
    input               we,
    input  [ADDR_W-1:0] addr,
    input  [ WIDTH-1:0] wdata,
    output [ WIDTH-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Macro table
  // --------------------------------------------------------------------------
  // MACRO = 0 picks the macro with the least placed area over the whole
  // array. Each macro is charged its outline with a 2 um halo on every side
  // plus 500 um^2, so fewer and larger macros win a near tie.
  localparam MACRO_AUTO = 0;
  localparam MACRO_256X256 = 1;
  localparam MACRO_64X256 = 2;
  localparam MACRO_2048X39 = 3;
  localparam MACRO_256X32 = 4;
  localparam MACRO_256X34 = 5;
  localparam MACRO_128X64 = 6;
  localparam MACRO_LAST = 6;
  localparam MACRO_OVERHEAD = 500;

  // Run at elaboration only, so kept out of coverage
  // verilator coverage_off
  function integer macro_words;
    input integer macro;
    case (macro)
      MACRO_256X256: macro_words = 256;
      MACRO_64X256:  macro_words = 64;
      MACRO_2048X39: macro_words = 2048;
      MACRO_256X32:  macro_words = 256;
      MACRO_256X34:  macro_words = 256;
      MACRO_128X64:  macro_words = 128;
      default:       macro_words = 1;
    endcase
  endfunction

  function integer macro_bits;
    input integer macro;
    case (macro)
      MACRO_256X256: macro_bits = 256;
      MACRO_64X256:  macro_bits = 256;
      MACRO_2048X39: macro_bits = 39;
      MACRO_256X32:  macro_bits = 32;
      MACRO_256X34:  macro_bits = 34;
      MACRO_128X64:  macro_bits = 64;
      default:       macro_bits = 1;
    endcase
  endfunction

  // um^2, outline from the LEF grown by the halo
  function integer macro_area;
    input integer macro;
    case (macro)
      MACRO_256X256: macro_area = 3278;
      MACRO_64X256:  macro_area = 1892;
      MACRO_2048X39: macro_area = 4151;
      MACRO_256X32:  macro_area = 569;
      MACRO_256X34:  macro_area = 595;
      MACRO_128X64:  macro_area = 530;
      default:       macro_area = 1;
    endcase
  endfunction

  function integer macro_cost;
    input integer macro;
    integer bits;
    integer words;
    begin
      bits       = macro_bits(macro);
      words      = macro_words(macro);
      macro_cost = (WIDTH + bits - 1) / bits * ((DEPTH + words - 1) / words);
      macro_cost = macro_cost * (macro_area(macro) + MACRO_OVERHEAD);
    end
  endfunction

  function integer macro_pick;
    input integer requested;
    integer candidate;
    begin
      macro_pick = requested;
      if (requested == MACRO_AUTO) begin
        macro_pick = 1;
        for (candidate = 2; candidate <= MACRO_LAST; candidate = candidate + 1) begin
          if (macro_cost(candidate) < macro_cost(macro_pick)) begin
            macro_pick = candidate;
          end
        end
      end
    end
  endfunction
  // verilator coverage_on

`ifdef NKR_ASAP7_MACROS
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACROS = WIDTH * DEPTH > FLOP_MAX_BITS;
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro

      // ----------------------------------------------------------------------
      // Macro tiles
      // ----------------------------------------------------------------------
      localparam TILE_ID = macro_pick(MACRO);
      localparam TILE_W = macro_bits(TILE_ID);
      localparam TILE_D = macro_words(TILE_ID);
      localparam TILE_AW = $clog2(TILE_D);
      localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
      localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
      localparam PAD_W = COLS * TILE_W;
      localparam FULL_AW = ((ADDR_W > TILE_AW) ? ADDR_W : TILE_AW) + 1;
      localparam ROW_W = FULL_AW - TILE_AW;
      localparam SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      // Address split
      wire [FULL_AW-1:0] ram_addr_full = {{(FULL_AW - ADDR_W) {1'b0}}, addr};
      wire [TILE_AW-1:0] ram_tile_addr = ram_addr_full[TILE_AW-1:0];
      wire [  ROW_W-1:0] ram_row = ram_addr_full[FULL_AW-1:TILE_AW];

      // Write data padded to whole tiles
      wire [  PAD_W-1:0] ram_wdata_pad;
      if (PAD_W > WIDTH) begin : g_pad
        assign ram_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign ram_wdata_pad = wdata;
      end

      wire [ROWS*PAD_W-1:0] ram_tile_rdata;

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row;
        wire ram_row_ce = en && ram_row == ROW_ID;

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [TILE_W-1:0] ram_tile_wdata = ram_wdata_pad[col*TILE_W+:TILE_W];
          wire [TILE_W-1:0] ram_tile_out;

          assign ram_tile_rdata[row*PAD_W+col*TILE_W+:TILE_W] = ram_tile_out;

          case (TILE_ID)
            MACRO_256X256: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_row_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (ram_tile_wdata),
                  .rd_out (ram_tile_out)
              );
            end
            MACRO_64X256: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_row_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (ram_tile_wdata),
                  .rd_out (ram_tile_out)
              );
            end
            MACRO_2048X39: begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_row_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (ram_tile_wdata),
                  .rd_out (ram_tile_out)
              );
            end
            MACRO_256X32: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_row_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (ram_tile_wdata),
                  .rd_out (ram_tile_out)
              );
            end
            MACRO_256X34: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_row_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (ram_tile_wdata),
                  .rd_out (ram_tile_out)
              );
            end
            MACRO_128X64: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (ram_row_ce),
                  .we_in  (we),
                  .addr_in(ram_tile_addr),
                  .wd_in  (ram_tile_wdata),
                  .rd_out (ram_tile_out)
              );
            end
            default:
            begin : g_bad_macro
              nkr_ram_sp_macro_unknown u_bad_macro ();
            end
          endcase
        end
      end

      // ----------------------------------------------------------------------
      // Read mux and hold
      // ----------------------------------------------------------------------
      // The macro output is only defined in the cycle after a read, so the
      // wrapper keeps its own copy to hold rdata until the next read.
      reg              ram_read_s1;
      reg  [SEL_W-1:0] ram_row_s1;
      reg  [WIDTH-1:0] ram_hold_q;

      wire [PAD_W-1:0] ram_rows_rdata[0:ROWS-1];

      for (row = 0; row < ROWS; row = row + 1) begin : g_row_rdata
        assign ram_rows_rdata[row] = ram_tile_rdata[row*PAD_W+:PAD_W];
      end

      /* verilator lint_off UNUSEDSIGNAL */
      // Pad bits of the last column are never read
      wire [PAD_W-1:0] ram_row_rdata = ram_rows_rdata[ram_row_s1];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [WIDTH-1:0] ram_macro_rdata = ram_row_rdata[WIDTH-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_read_s1 <= 1'b0;
          ram_row_s1  <= {SEL_W{1'b0}};
        end else begin
          ram_read_s1 <= en && !we;
          if (en && !we) begin
            ram_row_s1 <= ram_row[SEL_W-1:0];
          end
        end
      end

      always @(posedge clk) begin
        if (ram_read_s1) begin
          ram_hold_q <= ram_macro_rdata;
        end
      end

      assign rdata = ram_read_s1 ? ram_macro_rdata : ram_hold_q;

    end else begin : g_flop

      // ----------------------------------------------------------------------
      // Flop array
      // ----------------------------------------------------------------------
      reg  [WIDTH-1:0] ram_mem              [0:DEPTH-1];
      reg  [WIDTH-1:0] ram_rdata_s1;

      // The flop array holds no control state
      wire             unused_rst_n = rst_n;

      always @(posedge clk) begin
        if (en && we) begin
          ram_mem[addr] <= wdata;
        end
        if (en && !we) begin
          ram_rdata_s1 <= ram_mem[addr];
        end
      end

      assign rdata = ram_rdata_s1;

    end
  endgenerate

endmodule
