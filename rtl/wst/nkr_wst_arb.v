// ============================================================================
// nkr_wst_arb.v  Single-port arbitration and access pipeline
// ============================================================================

module nkr_wst_arb #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input che_wr_valid,
    input [NKR_WST_SLOT_W-1:0] che_wr_slot,
    input [NKR_QUAD_IDX_W-1:0] che_wr_quad,
    input [NKR_QUAD_W-1:0] che_wr_data,
    input ld0_rd_req,
    input [NKR_WST_SLOT_W-1:0] ld0_rd_slot,
    input [NKR_QUAD_IDX_W-1:0] ld0_rd_quad,
    output wst_ld0_rd_gnt,
    output wst_ld0_rd_valid,
    input ld1_rd_req,
    input [NKR_WST_SLOT_W-1:0] ld1_rd_slot,
    input [NKR_QUAD_IDX_W-1:0] ld1_rd_quad,
    output wst_ld1_rd_gnt,
    output wst_ld1_rd_valid,
    input wgen_wr_req,
    input [NKR_WST_SLOT_W-1:0] wgen_wr_slot,
    input [NKR_QUAD_IDX_W-1:0] wgen_wr_quad,
    input [NKR_QUAD_W-1:0] wgen_wr_data,
    output wst_wgen_wr_gnt,
    input wgen_rd_req,
    input [NKR_WST_SLOT_W-1:0] wgen_rd_slot,
    input [NKR_QUAD_IDX_W-1:0] wgen_rd_quad,
    output wst_wgen_rd_gnt,
    output wst_wgen_rd_valid,
    input gram_rd_req,
    input [NKR_WST_SLOT_W-1:0] gram_rd_slot,
    input [NKR_QUAD_IDX_W-1:0] gram_rd_quad,
    output wst_gram_rd_gnt,
    output wst_gram_rd_valid,
    output ram_en,
    output ram_we,
    output [WST_ADDR_W-1:0] ram_addr,
    output [NKR_QUAD_W-1:0] ram_wdata
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam WST_ADDR_W = NKR_WST_SLOT_W + NKR_QUAD_IDX_W;

  // Read clients, in the order of the read valid pipeline
  localparam WST_RD_CLIENTS = 4;
  localparam WST_RD_LD0 = 0;
  localparam WST_RD_LD1 = 1;
  localparam WST_RD_WGEN = 2;
  localparam WST_RD_GRAM = 3;

  // Rotation below the uplink load port, in this order
  localparam WST_RR_N = 4;
  localparam WST_RR_W = 2;
  localparam WST_RR_LD1 = 0;
  localparam WST_RR_WGEN_WR = 1;
  localparam WST_RR_WGEN_RD = 2;
  localparam WST_RR_GRAM = 3;

  // Parameter check
  generate
    if (NKR_WST_RD_LAT != 2) begin : g_bad_latency
      nkr_wst_arb_read_latency_is_two u_bad_latency ();
    end
  endgenerate

  // ==========================================================================
  // Grant
  // ==========================================================================
  // che writes win every cycle, and the uplink load port comes next because
  // data REs run at line rate behind it. The downlink load port, wgen
  // writes, wgen reads and gram reads share the rest in rotation: the array
  // serves weight generation before downlink precoding, so the downlink
  // port takes no precedence here, and the rotation bounds every wait to
  // three free cycles.
  reg                    wst_run_q;
  reg     [WST_RR_W-1:0] wst_rr_q;
  wire                   wst_upper_busy = che_wr_valid || ld0_rd_req;
  wire    [WST_RR_N-1:0] wst_rr_req = {gram_rd_req, wgen_rd_req, wgen_wr_req, ld1_rd_req};
  reg     [WST_RR_N-1:0] wst_rr_gnt;
  reg     [WST_RR_N-1:0] wst_rr_order;
  reg     [WST_RR_W-1:0] wst_rr_last;
  integer                k;

  // Request vector rotated so that the client at the pointer comes first
  always @(*) begin
    case (wst_rr_q)
      2'd0:    wst_rr_order = wst_rr_req;
      2'd1:    wst_rr_order = {wst_rr_req[0], wst_rr_req[3:1]};
      2'd2:    wst_rr_order = {wst_rr_req[1:0], wst_rr_req[3:2]};
      default: wst_rr_order = {wst_rr_req[2:0], wst_rr_req[3]};
    endcase
  end

  always @(*) begin
    wst_rr_last = wst_rr_q;
    for (k = WST_RR_N - 1; k >= 0; k = k - 1) begin
      if (wst_rr_order[k]) begin
        wst_rr_last = wst_rr_q + k[WST_RR_W-1:0];
      end
    end
    wst_rr_gnt = {WST_RR_N{1'b0}};
    wst_rr_gnt[wst_rr_last] = wst_run_q && !wst_upper_busy && |wst_rr_order;
  end

  wire wst_gnt_che = wst_run_q && che_wr_valid;
  wire wst_gnt_ld0 = wst_run_q && !che_wr_valid && ld0_rd_req;
  wire wst_gnt_ld1 = wst_rr_gnt[WST_RR_LD1];
  wire wst_gnt_wgen_wr = wst_rr_gnt[WST_RR_WGEN_WR];
  wire wst_gnt_wgen_rd = wst_rr_gnt[WST_RR_WGEN_RD];
  wire wst_gnt_gram = wst_rr_gnt[WST_RR_GRAM];

  // No access is taken in reset or in the first cycle after it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_run_q <= 1'b0;
    end else begin
      wst_run_q <= 1'b1;
    end
  end

  // The granted client goes to the back of the rotation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_rr_q <= {WST_RR_W{1'b0}};
    end else if (|wst_rr_gnt) begin
      wst_rr_q <= wst_rr_last + {{(WST_RR_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ==========================================================================
  // Access register
  // ==========================================================================
  // The winner's access is registered before it reaches the array, which
  // with the array's own cycle gives NKR_WST_RD_LAT from grant to data.
  reg wst_cmd_en_s1;
  reg wst_cmd_we_s1;
  reg [WST_ADDR_W-1:0] wst_cmd_addr_s1;
  reg [NKR_QUAD_W-1:0] wst_cmd_wdata_s1;
  reg [WST_RD_CLIENTS-1:0] wst_rd_s1;
  reg [WST_RD_CLIENTS-1:0] wst_rd_s2;
  reg [WST_ADDR_W-1:0] wst_addr_d;
  wire wst_write = wst_gnt_che || wst_gnt_wgen_wr;
  wire wst_read = wst_gnt_ld0 || wst_gnt_ld1 || wst_gnt_wgen_rd || wst_gnt_gram;

  always @(*) begin
    if (wst_gnt_che) begin
      wst_addr_d = {che_wr_slot, che_wr_quad};
    end else if (wst_gnt_ld0) begin
      wst_addr_d = {ld0_rd_slot, ld0_rd_quad};
    end else if (wst_gnt_ld1) begin
      wst_addr_d = {ld1_rd_slot, ld1_rd_quad};
    end else if (wst_gnt_wgen_wr) begin
      wst_addr_d = {wgen_wr_slot, wgen_wr_quad};
    end else if (wst_gnt_wgen_rd) begin
      wst_addr_d = {wgen_rd_slot, wgen_rd_quad};
    end else begin
      wst_addr_d = {gram_rd_slot, gram_rd_quad};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wst_cmd_en_s1   <= 1'b0;
      wst_cmd_we_s1   <= 1'b0;
      wst_cmd_addr_s1 <= {WST_ADDR_W{1'b0}};
      wst_rd_s1       <= {WST_RD_CLIENTS{1'b0}};
      wst_rd_s2       <= {WST_RD_CLIENTS{1'b0}};
    end else begin
      wst_cmd_en_s1 <= wst_write || wst_read;
      wst_cmd_we_s1 <= wst_write;
      if (wst_write || wst_read) begin
        wst_cmd_addr_s1 <= wst_addr_d;
      end
      wst_rd_s1[WST_RD_LD0]  <= wst_gnt_ld0;
      wst_rd_s1[WST_RD_LD1]  <= wst_gnt_ld1;
      wst_rd_s1[WST_RD_WGEN] <= wst_gnt_wgen_rd;
      wst_rd_s1[WST_RD_GRAM] <= wst_gnt_gram;
      wst_rd_s2              <= wst_rd_s1;
    end
  end

  // Write data is a datapath register without reset
  always @(posedge clk) begin
    if (wst_gnt_che) begin
      wst_cmd_wdata_s1 <= che_wr_data;
    end else if (wst_gnt_wgen_wr) begin
      wst_cmd_wdata_s1 <= wgen_wr_data;
    end
  end

  assign wst_ld0_rd_gnt    = wst_gnt_ld0;
  assign wst_ld1_rd_gnt    = wst_gnt_ld1;
  assign wst_wgen_wr_gnt   = wst_gnt_wgen_wr;
  assign wst_wgen_rd_gnt   = wst_gnt_wgen_rd;
  assign wst_gram_rd_gnt   = wst_gnt_gram;
  assign wst_ld0_rd_valid  = wst_rd_s2[WST_RD_LD0];
  assign wst_ld1_rd_valid  = wst_rd_s2[WST_RD_LD1];
  assign wst_wgen_rd_valid = wst_rd_s2[WST_RD_WGEN];
  assign wst_gram_rd_valid = wst_rd_s2[WST_RD_GRAM];
  assign ram_en            = wst_cmd_en_s1;
  assign ram_we            = wst_cmd_we_s1;
  assign ram_addr          = wst_cmd_addr_s1;
  assign ram_wdata         = wst_cmd_wdata_s1;

endmodule
