// ============================================================================
// nkr_tb_if.sv  Testbench view of one chip's ports
// ============================================================================

interface nkr_chip_if (
    input logic clk,
    input logic pclk
);

  // Resets
  logic           rst_n;
  logic           presetn;

  // Uplink input
  logic           ul_in_tvalid;
  logic           ul_in_tready;
  logic   [511:0] ul_in_tdata;
  logic   [ 95:0] ul_in_tuser;
  logic           ul_in_tlast;

  // Uplink output
  logic           ul_out_tvalid;
  logic           ul_out_tready;
  logic   [511:0] ul_out_tdata;
  logic   [323:0] ul_out_tuser;
  logic           ul_out_tlast;

  // Downlink
  logic           dl_in_tvalid;
  logic           dl_in_tready;
  logic   [511:0] dl_in_tdata;
  logic   [ 31:0] dl_in_tuser;
  logic           dl_in_tlast;
  logic           dl_out_tvalid;
  logic           dl_out_tready;
  logic   [511:0] dl_out_tdata;
  logic   [ 47:0] dl_out_tuser;
  logic           dl_out_tlast;

  // APB
  logic           psel;
  logic           penable;
  logic           pwrite;
  logic   [ 15:0] paddr;
  logic   [ 31:0] pwdata;
  logic   [ 31:0] prdata;
  logic           pready;
  logic           pslverr;
  logic           irq;

  // Core clock cycles since time zero
  longint         cycle;

  // Weight-ready events of the bound monitor, by bundle: the cycle of the
  // write that made the bundle valid, and of its last pilot beat at ul_in
  longint         ready_at        [256];
  longint         ready_from      [256];

  initial begin
    cycle = 0;
    foreach (ready_at[b]) begin
      ready_at[b]   = -1;
      ready_from[b] = -1;
    end
  end
  always @(posedge clk) cycle <= cycle + 1;

  // Idle inputs from time zero. The resets start high and the environment
  // asserts them after a few clock edges, so the reset synchronizers hold
  // ones and every asynchronous reset in the design sees a falling edge;
  // with random initial values a reset net that starts low would clear its
  // flops only at the first clock edge.
  initial begin
    rst_n         = 1'b1;
    presetn       = 1'b1;
    ul_in_tvalid  = 1'b0;
    ul_in_tdata   = '0;
    ul_in_tuser   = '0;
    ul_in_tlast   = 1'b0;
    ul_out_tready = 1'b1;
    dl_in_tvalid  = 1'b0;
    dl_in_tdata   = '0;
    dl_in_tuser   = '0;
    dl_in_tlast   = 1'b0;
    dl_out_tready = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
  end

endinterface
