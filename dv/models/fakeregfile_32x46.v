// ============================================================================
// fakeregfile_32x46.v  Simulation model of the ASAP7 fakeregfile_32x46 macro
// ============================================================================

module fakeregfile_32x46 (
    input             rclk,
    input             wclk,
    input             wen_in,
    input      [ 4:0] waddr_in,
    input      [45:0] wdata_in,
    input      [45:0] wmask_in,
    input             ren_in,
    input      [ 4:0] raddr_in,
    output reg [45:0] rdata_out
);

  reg [45:0] mem[0:31];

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
      rdata_out <= {46{1'bx}};
    end
  end

endmodule
