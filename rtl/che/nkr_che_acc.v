// ============================================================================
// nkr_che_acc.v  Double-buffered despread sums of a bundle
// ============================================================================

module nkr_che_acc #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input acc_valid_s4,
    input acc_buf_s4,
    input [NKR_BEAT_IDX_W-1:0] acc_beat_s4,
    input acc_fresh_s4,
    input [1:0] acc_quad_s4,
    input [1:0] acc_quad_s5,
    input [3:0] acc_enable_s5,
    input [3:0] acc_negate_s5,
    input [NKR_LANES*2*NKR_Z_W-1:0] acc_z_s5,
    input fin_read_f0,
    input fin_buf_f0,
    input [NKR_BEAT_IDX_W-1:0] fin_beat_f0,
    input [1:0] fin_antquad_f0,
    input fin_half_f0,
    output reg [ITEM_W-1:0] fin_sums_f2
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // A bank row holds 4 antennas x 4 layers. Block (antenna quad a, layer
  // quad q) of a beat lives in bank (a + q) mod 4 at row beat * LQ + q, so
  // both an update (16 antennas x 4 layers) and a finalization read
  // (4 antennas x 16 layers) touch every bank once.
  localparam LQ = NKR_LAYERS / 4;
  localparam [31:0] LQ_WORD = LQ;
  localparam integer LQ_COUNT = NKR_LAYERS / 4;
  localparam [2:0] LQ_LIMIT = LQ_COUNT[2:0];
  localparam [31:0] ZQUAD_W = 4 * 2 * NKR_Z_W;
  localparam BANKS = 4;
  localparam BUFFERS = 2;
  localparam SUM_W = 26;
  localparam BLOCK_W = 4 * 4 * 2 * SUM_W;
  localparam ROWS = NKR_BEATS * LQ;
  localparam ROW_W = (ROWS > 2) ? $clog2(ROWS) : 1;
  localparam RAM_DEPTH = 1 << ROW_W;
  localparam ITEM_W = 2 * NKR_LAYERS * 2 * SUM_W;

  // Row of a beat and layer quad, beat * LQ + quad
  /* verilator lint_off UNUSEDSIGNAL */
  function [ROW_W-1:0] row_of;
    input [NKR_BEAT_IDX_W-1:0] beat;
    input [1:0] quad;
    reg [31:0] row;
    begin
      row    = {{(32 - NKR_BEAT_IDX_W) {1'b0}}, beat} * LQ_WORD + {30'd0, quad};
      row_of = row[ROW_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Update pipeline control
  // ==========================================================================
  wire acc_read_s4 = acc_valid_s4 && {1'b0, acc_quad_s4} < LQ_LIMIT;
  wire [ROW_W-1:0] acc_row_s4 = row_of(acc_beat_s4, acc_quad_s4);

  reg acc_write_s5;
  reg acc_write_s6;
  reg acc_write_s7;
  reg acc_buf_s5;
  reg acc_buf_s6;
  reg acc_buf_s7;
  reg acc_fresh_s5;
  reg acc_fresh_s6;
  reg [ROW_W-1:0] acc_row_s5;
  reg [ROW_W-1:0] acc_row_s6;
  reg [ROW_W-1:0] acc_row_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_write_s5 <= 1'b0;
      acc_write_s6 <= 1'b0;
      acc_write_s7 <= 1'b0;
    end else begin
      acc_write_s5 <= acc_read_s4;
      acc_write_s6 <= acc_write_s5;
      acc_write_s7 <= acc_write_s6;
    end
  end

  always @(posedge clk) begin
    acc_buf_s5   <= acc_buf_s4;
    acc_buf_s6   <= acc_buf_s5;
    acc_buf_s7   <= acc_buf_s6;
    acc_fresh_s5 <= acc_fresh_s4;
    acc_fresh_s6 <= acc_fresh_s5;
    acc_row_s5   <= acc_row_s4;
    acc_row_s6   <= acc_row_s5;
    acc_row_s7   <= acc_row_s6;
  end

  // ==========================================================================
  // Row valid bits
  // ==========================================================================
  // A row is valid once the bundle has written it. The first beat of a
  // bundle clears the other rows of its buffer when it writes, so a buffer
  // can pass to a new bundle while the old one's last beats are in flight.
  reg [ROWS-1:0] acc_valid_q[0:BUFFERS-1];
  wire [ROWS-1:0] acc_row_bit_s6 = {{(ROWS - 1) {1'b0}}, 1'b1} << acc_row_s6;
  integer buffer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin
        acc_valid_q[buffer] <= {ROWS{1'b0}};
      end
    end else if (acc_write_s6) begin
      acc_valid_q[acc_buf_s6] <= acc_fresh_s6 ? acc_row_bit_s6 :
                                 acc_valid_q[acc_buf_s6] | acc_row_bit_s6;
    end
  end

  // Source of the old sums. A beat one ahead has not reached the RAM yet
  // and a beat two ahead wrote in the cycle of this read, so both are
  // forwarded.
  wire acc_hit_s6 = acc_write_s6 && acc_buf_s6 == acc_buf_s5 && acc_row_s6 == acc_row_s5;
  wire acc_clear_s6 = acc_write_s6 && acc_buf_s6 == acc_buf_s5 && acc_fresh_s6;
  wire acc_hit_s7 = acc_write_s7 && acc_buf_s7 == acc_buf_s5 && acc_row_s7 == acc_row_s5;
  wire acc_stored_s5 = acc_valid_q[acc_buf_s5][acc_row_s5];
  wire [1:0] acc_source_s5 = acc_fresh_s5 ? 2'd0 : acc_hit_s6 ? 2'd1 : acc_clear_s6 ? 2'd0 :
                             acc_hit_s7 ? 2'd2 : acc_stored_s5 ? 2'd3 : 2'd0;

  // ==========================================================================
  // Banks
  // ==========================================================================
  wire [BLOCK_W-1:0] acc_rd_data[0:BUFFERS*BANKS-1];
  reg [BANKS*BLOCK_W-1:0] acc_new_s6;
  reg [BANKS*BLOCK_W-1:0] acc_new_s7;
  reg fin_read_f1;
  reg fin_buf_f1;
  reg [NKR_BEAT_IDX_W-1:0] fin_beat_f1;
  reg [1:0] fin_antquad_f1;
  reg fin_half_f1;

  genvar buf_id;
  genvar bank;
  genvar elem;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [1:0] BANK_ID = bank;

      // Finalization row of this bank: layer quad (bank - antenna quad)
      wire [1:0] fin_quad_f0 = BANK_ID - fin_antquad_f0;
      wire fin_used_f0 = {1'b0, fin_quad_f0} < LQ_LIMIT;
      wire [ROW_W-1:0] fin_row_f0 = row_of(fin_beat_f0, fin_quad_f0);

      for (buf_id = 0; buf_id < BUFFERS; buf_id = buf_id + 1) begin : g_buf
        wire acc_mine_s4 = acc_read_s4 && acc_buf_s4 == buf_id;
        wire fin_mine_f0 = fin_read_f0 && fin_buf_f0 == buf_id && fin_used_f0;

        nkr_ram_1r1w #(
            .WIDTH (BLOCK_W),
            .DEPTH (RAM_DEPTH),
            .ADDR_W(ROW_W)
        ) u_ram (
            .clk    (clk),
            .rst_n  (rst_n),
            .wr_en  (acc_write_s6 && acc_buf_s6 == buf_id),
            .wr_addr(acc_row_s6),
            .wr_data(acc_new_s6[bank*BLOCK_W+:BLOCK_W]),
            .rd_en  (acc_mine_s4 || fin_mine_f0),
            .rd_addr(acc_mine_s4 ? acc_row_s4 : fin_row_f0),
            .rd_data(acc_rd_data[buf_id*BANKS+bank])
        );
      end

      // ----------------------------------------------------------------------
      // Update, s5 to s6
      // ----------------------------------------------------------------------
      // The bank holds antenna quad (bank - layer quad) of the beat.
      wire [1:0] acc_antquad_s5 = BANK_ID - acc_quad_s5;
      wire [4*2*NKR_Z_W-1:0] acc_zquad_s5 = acc_z_s5[{30'd0, acc_antquad_s5}*ZQUAD_W+:4*2*NKR_Z_W];
      wire [BLOCK_W-1:0] acc_old_s5 =
          (acc_source_s5 == 2'd1) ? acc_new_s6[bank*BLOCK_W+:BLOCK_W] :
          (acc_source_s5 == 2'd2) ? acc_new_s7[bank*BLOCK_W+:BLOCK_W] :
          (acc_source_s5 == 2'd3) ? acc_rd_data[{acc_buf_s5, BANK_ID}] :
          {BLOCK_W{1'b0}};

      for (elem = 0; elem < 32; elem = elem + 1) begin : g_elem
        localparam ANT = elem / 8;
        localparam SLOT = (elem / 2) % 4;
        localparam COMP = elem % 2;
        wire signed [SUM_W-1:0] acc_sum_old_s5 = acc_old_s5[elem*SUM_W+:SUM_W];
        wire signed [NKR_Z_W-1:0] acc_zone_s5 = acc_zquad_s5[(2*ANT+COMP)*NKR_Z_W+:NKR_Z_W];
        wire signed [SUM_W-1:0] acc_zwide_s5 = {
          {(SUM_W - NKR_Z_W) {acc_zone_s5[NKR_Z_W-1]}}, acc_zone_s5
        };
        // A negated term is added as its complement with a carry in, so the
        // stage holds one carry chain instead of a negation ahead of the add.
        wire acc_flip_s5 = acc_enable_s5[SLOT] && acc_negate_s5[SLOT];
        wire signed [SUM_W-1:0] acc_mask_s5 = {SUM_W{acc_flip_s5}};
        wire signed [SUM_W-1:0] acc_carry_s5 = {{(SUM_W - 1) {1'b0}}, acc_flip_s5};
        wire signed [SUM_W-1:0] acc_term_s5 = !acc_enable_s5[SLOT] ? {SUM_W{1'b0}} :
                                               (acc_zwide_s5 ^ acc_mask_s5);

        always @(posedge clk) begin
          acc_new_s6[bank*BLOCK_W+elem*SUM_W+:SUM_W] <= acc_sum_old_s5 + acc_term_s5 + acc_carry_s5;
        end
      end

      always @(posedge clk) begin
        acc_new_s7[bank*BLOCK_W+:BLOCK_W] <= acc_new_s6[bank*BLOCK_W+:BLOCK_W];
      end
    end
  endgenerate

  // ==========================================================================
  // Finalization read, f1 to f2
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_read_f1 <= 1'b0;
    end else begin
      fin_read_f1 <= fin_read_f0;
    end
  end

  always @(posedge clk) begin
    fin_buf_f1     <= fin_buf_f0;
    fin_beat_f1    <= fin_beat_f0;
    fin_antquad_f1 <= fin_antquad_f0;
    fin_half_f1    <= fin_half_f0;
  end

  genvar lquad;
  genvar item_elem;
  generate
    for (lquad = 0; lquad < LQ; lquad = lquad + 1) begin : g_quad
      localparam [1:0] QUAD_ID = lquad;
      wire [1:0] fin_bank_f1 = fin_antquad_f1 + QUAD_ID;
      wire [ROW_W-1:0] fin_row_f1 = row_of(fin_beat_f1, QUAD_ID);
      wire fin_stored_f1 = acc_valid_q[fin_buf_f1][fin_row_f1];
      wire [BLOCK_W-1:0] fin_block_f1 = acc_rd_data[{fin_buf_f1, fin_bank_f1}];

      // Two antennas x four layers of this quad
      for (item_elem = 0; item_elem < 16; item_elem = item_elem + 1) begin : g_item
        localparam PAIR_ANT = item_elem / 8;
        localparam SLOT = (item_elem / 2) % 4;
        localparam COMP = item_elem % 2;
        localparam LAYER = 4 * lquad + SLOT;
        localparam OUT_LSB = ((PAIR_ANT * NKR_LAYERS + LAYER) * 2 + COMP) * SUM_W;
        wire [SUM_W-1:0] fin_lo_f1 = fin_block_f1[((PAIR_ANT*4+SLOT)*2+COMP)*SUM_W+:SUM_W];
        wire [SUM_W-1:0] fin_hi_f1 = fin_block_f1[(((PAIR_ANT+2)*4+SLOT)*2+COMP)*SUM_W+:SUM_W];

        always @(posedge clk) begin
          if (fin_read_f1) begin
            fin_sums_f2[OUT_LSB+:SUM_W] <= !fin_stored_f1 ? {SUM_W{1'b0}} :
                                           fin_half_f1 ? fin_hi_f1 : fin_lo_f1;
          end
        end
      end
    end
  endgenerate

endmodule
