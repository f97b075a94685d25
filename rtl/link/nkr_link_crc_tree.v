// ============================================================================
// nkr_link_crc_tree.v  Two-stage CRC-32 contribution of one beat
// ============================================================================

module nkr_link_crc_tree (
    input              clk,
    input      [255:0] data,
    output reg [ 31:0] contribution_s2
);

  `include "nkr_link_defs.vh"
  `include "nkr_link_crc.vh"

  localparam integer GROUP_W = NKR_LINK_DATA_W / NKR_LINK_CRC_GROUPS;
  localparam [CRC_TABLE_W-1:0] CRC_TABLE = crc_table(NKR_LINK_CRC_POLY);

  // ==========================================================================
  // Stage 1: one XOR tree per group and output bit
  // ==========================================================================
  reg     [NKR_LINK_CRC_GROUPS*NKR_LINK_CRC_W-1:0] partial_s1;
  reg     [NKR_LINK_CRC_GROUPS*NKR_LINK_CRC_W-1:0] partial_d;
  integer                                          group;
  integer                                          out_bit;

  always @(*) begin
    for (group = 0; group < NKR_LINK_CRC_GROUPS; group = group + 1) begin
      for (out_bit = 0; out_bit < NKR_LINK_CRC_W; out_bit = out_bit + 1) begin
        partial_d[group*NKR_LINK_CRC_W+out_bit] =
            ^(data[group*GROUP_W+:GROUP_W] &
              CRC_TABLE[out_bit*CRC_ROW_W+group*GROUP_W+:GROUP_W]);
      end
    end
  end

  always @(posedge clk) begin
    partial_s1 <= partial_d;
  end

  // ==========================================================================
  // Stage 2: groups folded
  // ==========================================================================
  reg     [NKR_LINK_CRC_W-1:0] fold_d;
  integer                      fold;

  always @(*) begin
    fold_d = {NKR_LINK_CRC_W{1'b0}};
    for (fold = 0; fold < NKR_LINK_CRC_GROUPS; fold = fold + 1) begin
      fold_d = fold_d ^ partial_s1[fold*NKR_LINK_CRC_W+:NKR_LINK_CRC_W];
    end
  end

  always @(posedge clk) begin
    contribution_s2 <= fold_d;
  end

endmodule
