// ============================================================================
// nkr_link_crc.vh  CRC-32 matrices of one 256-bit beat
// ============================================================================

// Row j gives output bit j as {crc_in mask, data mask}, for bits taken from
// data bit 255 down to bit 0, MSB first, without reflection.
localparam integer CRC_ROW_W = NKR_LINK_DATA_W + NKR_LINK_CRC_W;
localparam integer CRC_TABLE_W = NKR_LINK_CRC_W * CRC_ROW_W;

function [CRC_TABLE_W-1:0] crc_table;
  input [NKR_LINK_CRC_W-1:0] poly;
  reg     [CRC_TABLE_W-1:0] matrix;
  reg     [  CRC_ROW_W-1:0] feedback;
  integer                   row;
  integer                   data_bit;
  begin
    for (row = 0; row < NKR_LINK_CRC_W; row = row + 1) begin
      matrix[row*CRC_ROW_W+:CRC_ROW_W] = {CRC_ROW_W{1'b0}};
      matrix[row*CRC_ROW_W+NKR_LINK_DATA_W+row] = 1'b1;
    end
    for (data_bit = NKR_LINK_DATA_W - 1; data_bit >= 0; data_bit = data_bit - 1) begin
      feedback = matrix[(NKR_LINK_CRC_W-1)*CRC_ROW_W+:CRC_ROW_W];
      feedback[data_bit] = !feedback[data_bit];
      for (row = NKR_LINK_CRC_W - 1; row > 0; row = row - 1) begin
        matrix[row*CRC_ROW_W+:CRC_ROW_W] = matrix[(row-1)*CRC_ROW_W+:CRC_ROW_W] ^
            (poly[row] ? feedback : {CRC_ROW_W{1'b0}});
      end
      matrix[0+:CRC_ROW_W] = poly[0] ? feedback : {CRC_ROW_W{1'b0}};
    end
    crc_table = matrix;
  end
endfunction
