// ============================================================================
// nkr_link_crc_step.v  CRC-32 advance over one beat
// ============================================================================

module nkr_link_crc_step (
    input  [31:0] crc_in,
    input  [31:0] contribution,
    output [31:0] crc_out
);

  `include "nkr_link_defs.vh"
  `include "nkr_link_crc.vh"

  localparam [CRC_TABLE_W-1:0] CRC_TABLE = crc_table(NKR_LINK_CRC_POLY);

  // One XOR tree of 33 inputs per output bit
  reg     [NKR_LINK_CRC_W-1:0] crc_d;
  integer                      out_bit;

  always @(*) begin
    for (out_bit = 0; out_bit < NKR_LINK_CRC_W; out_bit = out_bit + 1) begin
      crc_d[out_bit] = contribution[out_bit] ^
          ^(crc_in & CRC_TABLE[out_bit*CRC_ROW_W+NKR_LINK_DATA_W+:NKR_LINK_CRC_W]);
    end
  end

  assign crc_out = crc_d;

endmodule
