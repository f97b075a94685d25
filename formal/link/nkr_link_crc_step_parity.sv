// ============================================================================
// nkr_link_crc_step_parity.sv  Parity stand-in for the CRC step
// ============================================================================

module nkr_link_crc_step (
    input  [31:0] crc_in,
    input  [31:0] contribution,
    output [31:0] crc_out
);

  assign crc_out = crc_in ^ contribution;

endmodule
