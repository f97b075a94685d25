// ============================================================================
// nkr_ram_1r1w.v  One-read one-write RAM wrapper
// ============================================================================

module nkr_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8,
    parameter MACRO  = 0
) (
    input               clk,
    input               rst_n,
    input               wr_en,
    input  [ADDR_W-1:0] wr_addr,
    input  [ WIDTH-1:0] wr_data,
    input               rd_en,
    input  [ADDR_W-1:0] rd_addr,
    output [ WIDTH-1:0] rd_data
);

  // --------------------------------------------------------------------------
  // Macro table
  // --------------------------------------------------------------------------
  // MACRO = 0 picks the register file with the least placed area over the
  // whole array, each macro charged its outline with a 2 um halo on every
  // side plus 500 um^2.
  localparam MACRO_AUTO = 0;
  localparam MACRO_128X64 = 1;
  localparam MACRO_64X64 = 2;
  localparam MACRO_32X46 = 3;
  localparam MACRO_LAST = 3;
  localparam MACRO_OVERHEAD = 500;

  // Run at elaboration only, so kept out of coverage
  // verilator coverage_off
  function integer macro_words;
    input integer macro;
    case (macro)
      MACRO_128X64: macro_words = 128;
      MACRO_64X64:  macro_words = 64;
      MACRO_32X46:  macro_words = 32;
      default:      macro_words = 1;
    endcase
  endfunction

  function integer macro_bits;
    input integer macro;
    case (macro)
      MACRO_128X64: macro_bits = 64;
      MACRO_64X64:  macro_bits = 64;
      MACRO_32X46:  macro_bits = 46;
      default:      macro_bits = 1;
    endcase
  endfunction

  // um^2, outline from the LEF grown by the halo
  function integer macro_area;
    input integer macro;
    case (macro)
      MACRO_128X64: macro_area = 465;
      MACRO_64X64:  macro_area = 396;
      MACRO_32X46:  macro_area = 210;
      default:      macro_area = 1;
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
      // Write buffer
      // ----------------------------------------------------------------------
      // Writes reach the macros one cycle late. A read in the same cycle as
      // its write then sees the old word, and a read that meets the buffered
      // write is served from the buffer and not started in the macro, so the
      // macros never see a read and a write of one word together.
      reg              ram_wr_en_s1;
      reg [ADDR_W-1:0] ram_wr_addr_s1;
      reg [ WIDTH-1:0] ram_wr_data_s1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_wr_en_s1 <= 1'b0;
        end else begin
          ram_wr_en_s1 <= wr_en;
        end
      end

      always @(posedge clk) begin
        if (wr_en) begin
          ram_wr_addr_s1 <= wr_addr;
          ram_wr_data_s1 <= wr_data;
        end
      end

      wire ram_forward = rd_en && ram_wr_en_s1 && rd_addr == ram_wr_addr_s1;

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
      wire [FULL_AW-1:0] ram_wr_addr_full = {{(FULL_AW - ADDR_W) {1'b0}}, ram_wr_addr_s1};
      wire [FULL_AW-1:0] ram_rd_addr_full = {{(FULL_AW - ADDR_W) {1'b0}}, rd_addr};
      wire [TILE_AW-1:0] ram_wr_tile_addr = ram_wr_addr_full[TILE_AW-1:0];
      wire [TILE_AW-1:0] ram_rd_tile_addr = ram_rd_addr_full[TILE_AW-1:0];
      wire [  ROW_W-1:0] ram_wr_row = ram_wr_addr_full[FULL_AW-1:TILE_AW];
      wire [  ROW_W-1:0] ram_rd_row = ram_rd_addr_full[FULL_AW-1:TILE_AW];

      // Write data padded to whole tiles. The macro write mask is taken as
      // active high and kept fully set.
      wire [  PAD_W-1:0] ram_wr_data_pad;
      if (PAD_W > WIDTH) begin : g_pad
        assign ram_wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wr_data_s1};
      end else begin : g_no_pad
        assign ram_wr_data_pad = ram_wr_data_s1;
      end

      wire [ROWS*PAD_W-1:0] ram_tile_rdata;

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row;
        wire ram_row_wr_en = ram_wr_en_s1 && ram_wr_row == ROW_ID;
        wire ram_row_rd_en = rd_en && !ram_forward && ram_rd_row == ROW_ID;

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [TILE_W-1:0] ram_tile_wr_data = ram_wr_data_pad[col*TILE_W+:TILE_W];
          wire [TILE_W-1:0] ram_tile_out;

          assign ram_tile_rdata[row*PAD_W+col*TILE_W+:TILE_W] = ram_tile_out;

          case (TILE_ID)
            MACRO_128X64: begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .wen_in   (ram_row_wr_en),
                  .waddr_in (ram_wr_tile_addr),
                  .wdata_in (ram_tile_wr_data),
                  .wmask_in ({TILE_W{1'b1}}),
                  .ren_in   (ram_row_rd_en),
                  .raddr_in (ram_rd_tile_addr),
                  .rdata_out(ram_tile_out)
              );
            end
            MACRO_64X64: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .wen_in   (ram_row_wr_en),
                  .waddr_in (ram_wr_tile_addr),
                  .wdata_in (ram_tile_wr_data),
                  .wmask_in ({TILE_W{1'b1}}),
                  .ren_in   (ram_row_rd_en),
                  .raddr_in (ram_rd_tile_addr),
                  .rdata_out(ram_tile_out)
              );
            end
            MACRO_32X46: begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .wclk     (clk),
                  .wen_in   (ram_row_wr_en),
                  .waddr_in (ram_wr_tile_addr),
                  .wdata_in (ram_tile_wr_data),
                  .wmask_in ({TILE_W{1'b1}}),
                  .ren_in   (ram_row_rd_en),
                  .raddr_in (ram_rd_tile_addr),
                  .rdata_out(ram_tile_out)
              );
            end
            default:
            begin : g_bad_macro
              nkr_ram_1r1w_macro_unknown u_bad_macro ();
            end
          endcase
        end
      end

      // ----------------------------------------------------------------------
      // Read mux and hold
      // ----------------------------------------------------------------------
      // The macro output is only defined in the cycle after a read, so the
      // wrapper keeps its own copy, which also carries forwarded data.
      reg              ram_from_macro_s1;
      reg  [SEL_W-1:0] ram_row_s1;
      reg  [WIDTH-1:0] ram_hold_q;

      wire [PAD_W-1:0] ram_rows_rdata    [0:ROWS-1];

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
          ram_from_macro_s1 <= 1'b0;
          ram_row_s1        <= {SEL_W{1'b0}};
        end else begin
          ram_from_macro_s1 <= rd_en && !ram_forward;
          if (rd_en) begin
            ram_row_s1 <= ram_rd_row[SEL_W-1:0];
          end
        end
      end

      always @(posedge clk) begin
        if (ram_forward) begin
          ram_hold_q <= ram_wr_data_s1;
        end else if (ram_from_macro_s1) begin
          ram_hold_q <= ram_macro_rdata;
        end
      end

      assign rd_data = ram_from_macro_s1 ? ram_macro_rdata : ram_hold_q;

    end else begin : g_flop

      // ----------------------------------------------------------------------
      // Flop array
      // ----------------------------------------------------------------------
      reg  [WIDTH-1:0] ram_mem              [0:DEPTH-1];
      reg  [WIDTH-1:0] ram_rd_data_s1;

      // The flop array holds no control state
      wire             unused_rst_n = rst_n;

      always @(posedge clk) begin
        if (wr_en) begin
          ram_mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          ram_rd_data_s1 <= ram_mem[rd_addr];
        end
      end

      assign rd_data = ram_rd_data_s1;

    end
  endgenerate

endmodule
