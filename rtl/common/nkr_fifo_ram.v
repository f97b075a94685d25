// ============================================================================
// nkr_fifo_ram.v  First-word fall-through FIFO in a RAM
// ============================================================================

module nkr_fifo_ram #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 8,
    parameter ADDR_W = 3
) (
    input               clk,
    input               rst_n,
    input               wr_valid,
    output              wr_ready,
    input  [ WIDTH-1:0] wr_data,
    output              rd_valid,
    input               rd_ready,
    output [ WIDTH-1:0] rd_data,
    output [ADDR_W : 0] count
);

  localparam [ADDR_W:0] FIFO_FULL = {1'b1, {ADDR_W{1'b0}}};
  localparam [ADDR_W:0] FIFO_EMPTY = {(ADDR_W + 1) {1'b0}};
  localparam [ADDR_W:0] FIFO_ONE = 1;
  localparam [ADDR_W-1:0] FIFO_PTR_ONE = 1;

  // A word takes three cycles from the write to rd_valid and is counted all
  // that time, so DEPTH must be at least 4 to take a word every cycle.
  generate
    if (ADDR_W < 2 || DEPTH != (1 << ADDR_W)) begin : g_bad_depth
      nkr_fifo_ram_depth_not_power_of_two_from_4 u_bad_depth ();
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Write side
  // --------------------------------------------------------------------------
  // count covers the RAM, the read in flight and the output stage. wr_ready
  // is registered from the next count, so a write into a full FIFO waits even
  // when a read leaves in the same cycle.
  reg               fifo_wr_ready_q;
  reg  [  ADDR_W:0] fifo_count_q;
  reg  [  ADDR_W:0] fifo_count_d;
  reg  [ADDR_W-1:0] fifo_wr_ptr_q;
  wire              fifo_push = wr_valid && fifo_wr_ready_q;
  wire              fifo_pop;

  always @(*) begin
    case ({
      fifo_push, fifo_pop
    })
      2'b10:   fifo_count_d = fifo_count_q + FIFO_ONE;
      2'b01:   fifo_count_d = fifo_count_q - FIFO_ONE;
      default: fifo_count_d = fifo_count_q;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q    <= FIFO_EMPTY;
      fifo_wr_ready_q <= 1'b0;
      fifo_wr_ptr_q   <= {ADDR_W{1'b0}};
    end else begin
      fifo_count_q    <= fifo_count_d;
      fifo_wr_ready_q <= fifo_count_d != FIFO_FULL;
      if (fifo_push) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + FIFO_PTR_ONE;
      end
    end
  end

  // --------------------------------------------------------------------------
  // RAM reads
  // --------------------------------------------------------------------------
  // A read is started while the output stage has a free place once the read
  // in flight has landed, counting the word that leaves in this cycle.
  reg  [  ADDR_W:0] fifo_ram_count_q;
  reg  [ADDR_W-1:0] fifo_rd_ptr_q;
  reg               fifo_read_s1;
  reg  [       1:0] fifo_out_count_q;
  reg               fifo_out_room;
  wire              fifo_ram_rd = fifo_ram_count_q != FIFO_EMPTY && fifo_out_room;

  always @(*) begin
    case ({
      fifo_out_count_q, fifo_read_s1
    })
      3'b000, 3'b001, 3'b010: fifo_out_room = 1'b1;
      default:                fifo_out_room = fifo_pop;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_ram_count_q <= FIFO_EMPTY;
      fifo_rd_ptr_q    <= {ADDR_W{1'b0}};
      fifo_read_s1     <= 1'b0;
    end else begin
      case ({
        fifo_push, fifo_ram_rd
      })
        2'b10:   fifo_ram_count_q <= fifo_ram_count_q + FIFO_ONE;
        2'b01:   fifo_ram_count_q <= fifo_ram_count_q - FIFO_ONE;
        default: fifo_ram_count_q <= fifo_ram_count_q;
      endcase
      if (fifo_ram_rd) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + FIFO_PTR_ONE;
      end
      fifo_read_s1 <= fifo_ram_rd;
    end
  end

  wire [WIDTH-1:0] fifo_ram_rd_data;

  nkr_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (fifo_push),
      .wr_addr(fifo_wr_ptr_q),
      .wr_data(wr_data),
      .rd_en  (fifo_ram_rd),
      .rd_addr(fifo_rd_ptr_q),
      .rd_data(fifo_ram_rd_data)
  );

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------
  // Two places keep a word a cycle flowing with one read in flight. They are
  // two registers, not an array, so that synthesis does not take a wide pair
  // for a memory.
  reg [WIDTH-1:0] fifo_out_data0_q;
  reg [WIDTH-1:0] fifo_out_data1_q;
  reg             fifo_out_head_q;
  reg             fifo_out_tail_q;

  assign fifo_pop = fifo_out_count_q != 2'd0 && rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_out_count_q <= 2'd0;
      fifo_out_head_q  <= 1'b0;
      fifo_out_tail_q  <= 1'b0;
    end else begin
      case ({
        fifo_read_s1, fifo_pop
      })
        2'b10:   fifo_out_count_q <= fifo_out_count_q + 2'd1;
        2'b01:   fifo_out_count_q <= fifo_out_count_q - 2'd1;
        default: fifo_out_count_q <= fifo_out_count_q;
      endcase
      if (fifo_read_s1) begin
        fifo_out_tail_q <= !fifo_out_tail_q;
      end
      if (fifo_pop) begin
        fifo_out_head_q <= !fifo_out_head_q;
      end
    end
  end

  always @(posedge clk) begin
    if (fifo_read_s1 && !fifo_out_tail_q) begin
      fifo_out_data0_q <= fifo_ram_rd_data;
    end
    if (fifo_read_s1 && fifo_out_tail_q) begin
      fifo_out_data1_q <= fifo_ram_rd_data;
    end
  end

  assign wr_ready = fifo_wr_ready_q;
  assign rd_valid = fifo_out_count_q != 2'd0;
  assign rd_data  = fifo_out_head_q ? fifo_out_data1_q : fifo_out_data0_q;
  assign count    = fifo_count_q;

endmodule
