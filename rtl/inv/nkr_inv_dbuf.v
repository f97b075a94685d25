// ============================================================================
// nkr_inv_dbuf.v  D buffer in skewed one-read one-write banks
// ============================================================================

module nkr_inv_dbuf #(
    parameter N     = 16,
    parameter ROW_W = 4,
    parameter FLT_W = 58
) (
    input clk,
    input rst_n,

    // Capture, up to three entries of one row of the upper triangle
    input [        2:0] wr_lane_valid,
    input [  ROW_W-1:0] wr_row,
    input [    3*5-1:0] wr_col,
    input [3*FLT_W-1:0] wr_entry,

    // Row read, lane j holds entry (row, j) or its mirror (j, row)
    input                rd_en,
    input  [  ROW_W-1:0] rd_row,
    output [N*FLT_W-1:0] rd_data
);

  // Entry (i, j), i <= j, sits in bank (i + j) mod N, so the three entries of
  // a capture beat and the N entries of a row read each touch every bank at
  // most once. Within its bank the entry takes word i when i + j < N and word
  // floor(bank / 2) + N - j otherwise, which keeps a bank to N / 2 + 1 words.
  localparam BANK_D = N / 2 + 1;
  localparam SUM_W = 6;
  localparam integer N_I = N;
  localparam [SUM_W-1:0] N_SUM = N_I[SUM_W-1:0];

  // Bank word of entry (row, col) in either order
  function automatic integer bank_word;
    input integer row;
    input integer col;
    integer low;
    integer high;
    begin
      low  = (row < col) ? row : col;
      high = (row < col) ? col : row;
      if (low + high < N) begin
        bank_word = low;
      end else begin
        bank_word = (low + high - N) / 2 + N - high;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Write lanes
  // --------------------------------------------------------------------------
  wire [ROW_W-1:0] wr_lane_bank[0:2];
  wire [ROW_W-1:0] wr_lane_word[0:2];

  genvar gl;
  generate
    for (gl = 0; gl < 3; gl = gl + 1) begin : g_wr_lane
      wire [4:0] col = wr_col[5*gl+:5];
      wire [SUM_W-1:0] sum = {{(SUM_W - ROW_W) {1'b0}}, wr_row} + {{(SUM_W - 5) {1'b0}}, col};
      wire wrap = sum >= N_SUM;
      wire [SUM_W-1:0] bank = wrap ? sum - N_SUM : sum;
      // Bank words are below N / 2 + 1
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUM_W-1:0] high_word = {1'b0, bank[SUM_W-1:1]} + N_SUM - {{(SUM_W - 5) {1'b0}}, col};
      /* verilator lint_on UNUSEDSIGNAL */

      assign wr_lane_bank[gl] = bank[ROW_W-1:0];
      assign wr_lane_word[gl] = wrap ? high_word[ROW_W-1:0] : wr_row;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  wire [FLT_W-1:0] bank_rdata[0:N-1];

  genvar gb;
  generate
    for (gb = 0; gb < N; gb = gb + 1) begin : g_bank
      localparam integer GB_I = gb;
      localparam [ROW_W-1:0] GB_ID = GB_I[ROW_W-1:0];

      // Lanes of one beat go to distinct banks, so at most one hit
      wire [2:0] hit;
      reg [ROW_W-1:0] wr_word;
      reg [FLT_W-1:0] wr_data;
      reg [ROW_W-1:0] rd_word;
      /* verilator lint_off UNUSEDSIGNAL */
      integer rd_word_i;
      /* verilator lint_on UNUSEDSIGNAL */
      integer wl;
      integer lr;

      assign hit[0] = wr_lane_valid[0] && wr_lane_bank[0] == GB_ID;
      assign hit[1] = wr_lane_valid[1] && wr_lane_bank[1] == GB_ID;
      assign hit[2] = wr_lane_valid[2] && wr_lane_bank[2] == GB_ID;

      always @(*) begin
        wr_word = {ROW_W{1'b0}};
        wr_data = {FLT_W{1'b0}};
        for (wl = 0; wl < 3; wl = wl + 1) begin
          wr_word = wr_word | ({ROW_W{hit[wl]}} & wr_lane_word[wl]);
          wr_data = wr_data | ({FLT_W{hit[wl]}} & wr_entry[FLT_W*wl+:FLT_W]);
        end
      end

      // Fixed word of this bank for every row
      always @(*) begin
        rd_word_i = 0;
        for (lr = 0; lr < N; lr = lr + 1) begin
          if ($signed({{(32 - ROW_W) {1'b0}}, rd_row}) == lr) begin
            rd_word_i = bank_word(lr, (GB_I - lr + N) % N);
          end
        end
        rd_word = rd_word_i[ROW_W-1:0];
      end

      nkr_ram_1r1w #(
          .WIDTH (FLT_W),
          .DEPTH (BANK_D),
          .ADDR_W(ROW_W)
      ) u_bank (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (|hit),
          .wr_addr(wr_word),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_word),
          .rd_data(bank_rdata[gb])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Rotation back to column order
  // --------------------------------------------------------------------------
  reg [ROW_W-1:0] rd_row_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_row_s1 <= {ROW_W{1'b0}};
    end else if (rd_en) begin
      rd_row_s1 <= rd_row;
    end
  end

  genvar gj;
  generate
    for (gj = 0; gj < N; gj = gj + 1) begin : g_lane
      localparam integer GJ_I = gj;
      reg [FLT_W-1:0] lane;
      integer lr;

      always @(*) begin
        lane = {FLT_W{1'b0}};
        for (lr = 0; lr < N; lr = lr + 1) begin
          if ($signed({{(32 - ROW_W) {1'b0}}, rd_row_s1}) == lr) begin
            lane = bank_rdata[(lr+GJ_I)%N];
          end
        end
      end

      assign rd_data[FLT_W*gj+:FLT_W] = lane;
    end
  endgenerate

endmodule
