// ============================================================================
// nkr_crc32.v  Combinational CRC-32 update, Ethernet bit order
// ============================================================================

module nkr_crc32 #(
    parameter DATA_W = 256
) (
    input  [DATA_W-1:0] data,
    input  [      31:0] crc_in,
    output [      31:0] crc_out
);

  // Reflected form of 0x04C11DB7
  localparam [31:0] CRC_POLY_REFLECTED = 32'hEDB88320;

  // Bit 0 of data goes first. Synthesis folds the unrolled loop into one
  // XOR network per output bit.
  reg [31:0] crc_next;
  integer    bit_index;

  always @(*) begin
    crc_next = crc_in;
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
      if (crc_next[0] ^ data[bit_index]) begin
        crc_next = {1'b0, crc_next[31:1]} ^ CRC_POLY_REFLECTED;
      end else begin
        crc_next = {1'b0, crc_next[31:1]};
      end
    end
  end

  assign crc_out = crc_next;

endmodule
