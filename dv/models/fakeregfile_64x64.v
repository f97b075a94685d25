// ============================================================================
// fakeregfile_64x64.v  Simulation model of the ASAP7 fakeregfile_64x64 macro
// ============================================================================

module fakeregfile_64x64 (
    input             rclk,
    input             wclk,
    input             wen_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             ren_in,
    input      [ 5:0] raddr_in,
    output reg [63:0] rdata_out
);

  reg [63:0] mem[0:63];

  // Write, with mask bits taken as active high
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read that meets a write to the same word returns X, as does the output
  // in any cycle that does not follow a read.
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
