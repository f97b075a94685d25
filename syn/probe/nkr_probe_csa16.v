// ============================================================================
// nkr_probe_csa16.v  Sixteen-operand carry-save adder tree timing probe
// ============================================================================

module nkr_probe_csa16 #(
    parameter IN_WIDTH = 36,
    parameter FUSED    = 0
) (
    input  wire                   clk,
    input  wire [16*IN_WIDTH-1:0] probe_operands_in,
    output wire [   IN_WIDTH+3:0] probe_total_out
);

  localparam OPERANDS = 16;
  localparam SUM_WIDTH = IN_WIDTH + 4;

  // 3:2 compressor row, returns {carry, save}
  function [2*SUM_WIDTH-1:0] compress_3to2;
    input [SUM_WIDTH-1:0] first;
    input [SUM_WIDTH-1:0] second;
    input [SUM_WIDTH-1:0] third;
    reg [SUM_WIDTH-1:0] save;
    reg [SUM_WIDTH-1:0] carry;
    begin
      save          = first ^ second ^ third;
      carry         = ((first & second) | (first & third) | (second & third)) << 1;
      compress_3to2 = {carry, save};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  reg [16*IN_WIDTH-1:0] probe_operands_s0;

  always @(posedge clk) begin
    probe_operands_s0 <= probe_operands_in;
  end

  wire [SUM_WIDTH-1:0] probe_level0_s0[0:OPERANDS-1];

  genvar op;
  generate
    for (op = 0; op < OPERANDS; op = op + 1) begin : g_extend
      wire [IN_WIDTH-1:0] probe_operand_s0;
      assign probe_operand_s0 = probe_operands_s0[op*IN_WIDTH+:IN_WIDTH];
      assign probe_level0_s0[op] = {
        {(SUM_WIDTH - IN_WIDTH) {probe_operand_s0[IN_WIDTH-1]}}, probe_operand_s0
      };
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Three 4:2 levels, each two 3:2 rows
  // --------------------------------------------------------------------------
  wire [SUM_WIDTH-1:0] probe_level1_s0[0:7];
  wire [SUM_WIDTH-1:0] probe_level2_s0[0:3];
  wire [SUM_WIDTH-1:0] probe_level3_s0[0:1];

  genvar grp;
  generate
    for (grp = 0; grp < 4; grp = grp + 1) begin : g_level1
      wire [2*SUM_WIDTH-1:0] probe_row_a_s0;
      wire [2*SUM_WIDTH-1:0] probe_row_b_s0;
      assign probe_row_a_s0 = compress_3to2(
          probe_level0_s0[4*grp], probe_level0_s0[4*grp+1], probe_level0_s0[4*grp+2]
      );
      assign probe_row_b_s0 = compress_3to2(
          probe_row_a_s0[SUM_WIDTH-1:0],
          probe_row_a_s0[2*SUM_WIDTH-1:SUM_WIDTH],
          probe_level0_s0[4*grp+3]
      );
      assign probe_level1_s0[2*grp] = probe_row_b_s0[SUM_WIDTH-1:0];
      assign probe_level1_s0[2*grp+1] = probe_row_b_s0[2*SUM_WIDTH-1:SUM_WIDTH];
    end

    for (grp = 0; grp < 2; grp = grp + 1) begin : g_level2
      wire [2*SUM_WIDTH-1:0] probe_row_a_s0;
      wire [2*SUM_WIDTH-1:0] probe_row_b_s0;
      assign probe_row_a_s0 = compress_3to2(
          probe_level1_s0[4*grp], probe_level1_s0[4*grp+1], probe_level1_s0[4*grp+2]
      );
      assign probe_row_b_s0 = compress_3to2(
          probe_row_a_s0[SUM_WIDTH-1:0],
          probe_row_a_s0[2*SUM_WIDTH-1:SUM_WIDTH],
          probe_level1_s0[4*grp+3]
      );
      assign probe_level2_s0[2*grp] = probe_row_b_s0[SUM_WIDTH-1:0];
      assign probe_level2_s0[2*grp+1] = probe_row_b_s0[2*SUM_WIDTH-1:SUM_WIDTH];
    end

    for (grp = 0; grp < 1; grp = grp + 1) begin : g_level3
      wire [2*SUM_WIDTH-1:0] probe_row_a_s0;
      wire [2*SUM_WIDTH-1:0] probe_row_b_s0;
      assign probe_row_a_s0 = compress_3to2(
          probe_level2_s0[4*grp], probe_level2_s0[4*grp+1], probe_level2_s0[4*grp+2]
      );
      assign probe_row_b_s0 = compress_3to2(
          probe_row_a_s0[SUM_WIDTH-1:0],
          probe_row_a_s0[2*SUM_WIDTH-1:SUM_WIDTH],
          probe_level2_s0[4*grp+3]
      );
      assign probe_level3_s0[2*grp] = probe_row_b_s0[SUM_WIDTH-1:0];
      assign probe_level3_s0[2*grp+1] = probe_row_b_s0[2*SUM_WIDTH-1:SUM_WIDTH];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Final carry-propagate add
  // --------------------------------------------------------------------------
  reg [SUM_WIDTH-1:0] probe_total;

  generate
    if (FUSED == 0) begin : g_split
      reg [SUM_WIDTH-1:0] probe_save_s1;
      reg [SUM_WIDTH-1:0] probe_carry_s1;

      always @(posedge clk) begin
        probe_save_s1  <= probe_level3_s0[0];
        probe_carry_s1 <= probe_level3_s0[1];
      end

      always @(posedge clk) begin
        probe_total <= probe_save_s1 + probe_carry_s1;
      end
    end else begin : g_fused
      always @(posedge clk) begin
        probe_total <= probe_level3_s0[0] + probe_level3_s0[1];
      end
    end
  endgenerate

  assign probe_total_out = probe_total;

endmodule
