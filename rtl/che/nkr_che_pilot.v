// ============================================================================
// nkr_che_pilot.v  Pilot value table with the register port
// ============================================================================

module nkr_che_pilot #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    clk,
    rst_n,
    pil_lookup_s0,
    pil_addr_s0,
    pil_value_s1,
    seq_pil_req,
    seq_pil_we,
    seq_pil_addr,
    seq_pil_wdata,
    che_pil_ack,
    che_pil_rdata
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam PILOT_DEPTH = 1 << NKR_SC_W;
  localparam PILOT_WORD_W = 2 * NKR_PILOT_W;
  localparam [NKR_SC_W-1:0] ADDR_ONE = 1;
  localparam [NKR_SC_W-1:0] ADDR_LAST = PILOT_DEPTH - 1;

  input clk;
  input rst_n;
  input pil_lookup_s0;
  input [NKR_SC_W-1:0] pil_addr_s0;
  output [PILOT_WORD_W-1:0] pil_value_s1;
  input seq_pil_req;
  input seq_pil_we;
  input [NKR_SC_W-1:0] seq_pil_addr;
  input [PILOT_WORD_W-1:0] seq_pil_wdata;
  output reg che_pil_ack;
  output [PILOT_WORD_W-1:0] che_pil_rdata;

  // --------------------------------------------------------------------------
  // Port arbitration
  // --------------------------------------------------------------------------
  // The table is cleared after reset, one word in every cycle without a
  // lookup. Lookups win every cycle, and a register access is taken in a
  // free cycle after the clear. The request is still high in the cycle of
  // its acknowledge, so no grant is given then.
  reg                 pil_clear_q;
  reg  [NKR_SC_W-1:0] pil_clear_addr_q;

  wire                pil_clear_wr = pil_clear_q && !pil_lookup_s0;
  wire                pil_grant = seq_pil_req && !pil_lookup_s0 && !pil_clear_q && !che_pil_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_clear_q      <= 1'b1;
      pil_clear_addr_q <= {NKR_SC_W{1'b0}};
      che_pil_ack      <= 1'b0;
    end else begin
      if (pil_clear_wr) begin
        pil_clear_addr_q <= pil_clear_addr_q + ADDR_ONE;
        if (pil_clear_addr_q == ADDR_LAST) begin
          pil_clear_q <= 1'b0;
        end
      end
      che_pil_ack <= pil_grant;
    end
  end

  // --------------------------------------------------------------------------
  // Table
  // --------------------------------------------------------------------------
  wire pil_ram_en = pil_lookup_s0 || pil_clear_wr || pil_grant;
  wire pil_ram_we = !pil_lookup_s0 && (pil_clear_wr || seq_pil_we);
  wire [    NKR_SC_W-1:0] pil_ram_addr = pil_lookup_s0 ? pil_addr_s0 :
                                         pil_clear_q ? pil_clear_addr_q : seq_pil_addr;
  wire [PILOT_WORD_W-1:0] pil_ram_wdata = pil_clear_q ? {PILOT_WORD_W{1'b0}} : seq_pil_wdata;
  wire [PILOT_WORD_W-1:0] pil_ram_rdata;

  nkr_ram_sp #(
      .WIDTH (PILOT_WORD_W),
      .DEPTH (PILOT_DEPTH),
      .ADDR_W(NKR_SC_W)
  ) u_table (
      .clk  (clk),
      .en   (pil_ram_en),
      .we   (pil_ram_we),
      .addr (pil_ram_addr),
      .wdata(pil_ram_wdata),
      .rdata(pil_ram_rdata)
  );

  assign che_pil_rdata = pil_ram_rdata;

  // --------------------------------------------------------------------------
  // Pilot of the RE
  // --------------------------------------------------------------------------
  // A lookup during the clear may meet a word not yet cleared, so it reads
  // as zero.
  reg                    pil_lookup_s1;
  reg                    pil_blank_s1;
  reg [PILOT_WORD_W-1:0] pil_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_lookup_s1 <= 1'b0;
      pil_blank_s1  <= 1'b1;
      pil_hold_q    <= {PILOT_WORD_W{1'b0}};
    end else begin
      pil_lookup_s1 <= pil_lookup_s0;
      pil_blank_s1  <= pil_clear_q;
      if (pil_lookup_s1) begin
        pil_hold_q <= pil_value_s1;
      end
    end
  end

  assign pil_value_s1 = !pil_lookup_s1 ? pil_hold_q :
                        pil_blank_s1 ? {PILOT_WORD_W{1'b0}} : pil_ram_rdata;

endmodule
