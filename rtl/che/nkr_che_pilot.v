// ============================================================================
// nkr_che_pilot.v  Pilot value table with the register port
// ============================================================================

module nkr_che_pilot #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input pil_lookup_s0,
    input [NKR_SC_W-1:0] pil_addr_s0,
    output [PILOT_WORD_W-1:0] pil_value_s2,
    output pil_unset_s2,
    input seq_pil_req,
    input seq_pil_we,
    input [NKR_SC_W-1:0] seq_pil_addr,
    input [PILOT_WORD_W-1:0] seq_pil_wdata,
    output reg che_pil_ack,
    output [PILOT_WORD_W-1:0] che_pil_rdata
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam PILOT_DEPTH = 1 << NKR_SC_W;
  localparam PILOT_WORD_W = 2 * NKR_PILOT_W;
  localparam [PILOT_DEPTH-1:0] ENTRY_ONE = 1;

  // --------------------------------------------------------------------------
  // Port arbitration
  // --------------------------------------------------------------------------
  // Lookups win every cycle and a register access takes the next free one.
  // The request is still high in the cycle of its acknowledge, so no grant
  // is given then.
  wire                   pil_grant = seq_pil_req && !pil_lookup_s0 && !che_pil_ack;

  // --------------------------------------------------------------------------
  // Written entries
  // --------------------------------------------------------------------------
  // The table is never cleared. One flop an entry records a write since the
  // core reset, and an entry without one reads as zero on both ports.
  reg  [PILOT_DEPTH-1:0] pil_written_q;
  reg                    pil_acc_written_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_written_q     <= {PILOT_DEPTH{1'b0}};
      pil_acc_written_q <= 1'b0;
      che_pil_ack       <= 1'b0;
    end else begin
      if (pil_grant && seq_pil_we) begin
        pil_written_q <= pil_written_q | (ENTRY_ONE << seq_pil_addr);
      end
      if (pil_grant) begin
        pil_acc_written_q <= pil_written_q[seq_pil_addr];
      end
      che_pil_ack <= pil_grant;
    end
  end

  // --------------------------------------------------------------------------
  // Table
  // --------------------------------------------------------------------------
  wire                    pil_ram_en = pil_lookup_s0 || pil_grant;
  wire                    pil_ram_we = !pil_lookup_s0 && seq_pil_we;
  wire [    NKR_SC_W-1:0] pil_ram_addr = pil_lookup_s0 ? pil_addr_s0 : seq_pil_addr;
  wire [PILOT_WORD_W-1:0] pil_ram_rdata;

  nkr_ram_sp #(
      .WIDTH (PILOT_WORD_W),
      .DEPTH (PILOT_DEPTH),
      .ADDR_W(NKR_SC_W)
  ) u_table (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pil_ram_en),
      .we   (pil_ram_we),
      .addr (pil_ram_addr),
      .wdata(seq_pil_wdata),
      .rdata(pil_ram_rdata)
  );

  assign che_pil_rdata = pil_acc_written_q ? pil_ram_rdata : {PILOT_WORD_W{1'b0}};

  // --------------------------------------------------------------------------
  // Pilot of the RE
  // --------------------------------------------------------------------------
  // The value is registered after the read and held for the later beats of
  // the RE, so no arithmetic follows the macro output in the same cycle.
  reg                    pil_lookup_s1;
  reg                    pil_unset_s1;
  reg [PILOT_WORD_W-1:0] pil_value_q;
  reg                    pil_unset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_lookup_s1 <= 1'b0;
      pil_unset_s1  <= 1'b0;
      pil_value_q   <= {PILOT_WORD_W{1'b0}};
      pil_unset_q   <= 1'b0;
    end else begin
      pil_lookup_s1 <= pil_lookup_s0;
      if (pil_lookup_s0) begin
        pil_unset_s1 <= !pil_written_q[pil_addr_s0];
      end
      if (pil_lookup_s1) begin
        pil_value_q <= pil_unset_s1 ? {PILOT_WORD_W{1'b0}} : pil_ram_rdata;
      end
      pil_unset_q <= pil_lookup_s1 && pil_unset_s1;
    end
  end

  assign pil_value_s2 = pil_value_q;
  assign pil_unset_s2 = pil_unset_q;

endmodule
