// ============================================================================
// nkr_ram_1r1w_keep.sv  RAM wrapper keeping the low data bits
// ============================================================================

// Stands in for the RAM wrapper in the link proofs. The harness sends
// payload beats whose bits above KEEP are zero, so only the low bits are
// stored, and the assertion shows that no write breaks this.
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

  localparam integer KEEP = 2;

  logic [KEEP-1:0] ram_mem[DEPTH];
  logic [KEEP-1:0] ram_rd_data_s1;

  always @(posedge clk) begin
    if (wr_en) ram_mem[wr_addr] <= wr_data[KEEP-1:0];
    if (rd_en) ram_rd_data_s1 <= ram_mem[rd_addr];
  end

  assign rd_data = {{(WIDTH - KEEP) {1'b0}}, ram_rd_data_s1};

  a_kept_bits :
  assert property (@(posedge clk) !(rst_n && wr_en && wr_data[WIDTH-1:KEEP] != '0));

  wire unused_macro = MACRO != 0;

endmodule
