// ============================================================================
// nkr_tb_harness.sv  Clocks and one, two or four chips in a tree
// ============================================================================

module nkr_tb_harness #(
    parameter int NKR_ANTENNAS = 64,
    parameter int NKR_LAYERS   = 16,
    parameter int NKR_PRBS     = 273,
    parameter int CHIPS        = 1,
    parameter int HOP_CYCLES   = 50
);

  // A half period of clk is 1.01725 ns, which needs a finer precision than
  // the 1 ps of the other files.
  timeunit 1ns;
  timeprecision 10fs;

  // ==========================================================================
  // Clocks
  // ==========================================================================
  // clk is 491.52 MHz. pclk is unrelated to it, its period picked by the
  // seed from a slow, a medium and a fast choice.
  logic clk = 1'b0;
  logic pclk = 1'b0;
  int   seed = 1;
  int   pclk_choice = 0;

  initial begin
    forever begin
      #(nkr_tb_pkg::CLK_PERIOD / 2) clk = 1'b1;
      #(nkr_tb_pkg::CLK_PERIOD / 2) clk = 1'b0;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    pclk_choice = seed % 3;
    #0.37;
    forever begin
      case (pclk_choice)
        0: #5.003;
        1: #3.331;
        default: #1.451;
      endcase
      pclk = !pclk;
    end
  end

  // ==========================================================================
  // Chips
  // ==========================================================================
  nkr_chip_if chip[CHIPS] (
      .clk (clk),
      .pclk(pclk)
  );

  // Handles for the testbench classes
  virtual nkr_chip_if vchip[CHIPS];

  for (genvar c = 0; c < CHIPS; c++) begin : g_vif
    initial vchip[c] = chip[c];
  end

  // Tree port wires of every chip
  logic         up_tx_valid[CHIPS];
  logic         up_tx_ctrl [CHIPS];
  logic [255:0] up_tx_data [CHIPS];
  logic         up_rx_valid[CHIPS];
  logic         up_rx_ctrl [CHIPS];
  logic [255:0] up_rx_data [CHIPS];
  logic         dn_tx_valid[CHIPS] [2];
  logic         dn_tx_ctrl [CHIPS] [2];
  logic [255:0] dn_tx_data [CHIPS] [2];
  logic         dn_rx_valid[CHIPS] [2];
  logic         dn_rx_ctrl [CHIPS] [2];
  logic [255:0] dn_rx_data [CHIPS] [2];

  for (genvar c = 0; c < CHIPS; c++) begin : g_chip
    nkr_top #(
        .NKR_ANTENNAS(NKR_ANTENNAS),
        .NKR_LAYERS  (NKR_LAYERS),
        .NKR_PRBS    (NKR_PRBS)
    ) u_top (
        .clk          (clk),
        .rst_n        (chip[c].rst_n),
        .pclk         (pclk),
        .presetn      (chip[c].presetn),
        .ul_in_tvalid (chip[c].ul_in_tvalid),
        .ul_in_tready (chip[c].ul_in_tready),
        .ul_in_tdata  (chip[c].ul_in_tdata),
        .ul_in_tuser  (chip[c].ul_in_tuser),
        .ul_in_tlast  (chip[c].ul_in_tlast),
        .ul_out_tvalid(chip[c].ul_out_tvalid),
        .ul_out_tready(chip[c].ul_out_tready),
        .ul_out_tdata (chip[c].ul_out_tdata),
        .ul_out_tuser (chip[c].ul_out_tuser),
        .ul_out_tlast (chip[c].ul_out_tlast),
        .dl_in_tvalid (chip[c].dl_in_tvalid),
        .dl_in_tready (chip[c].dl_in_tready),
        .dl_in_tdata  (chip[c].dl_in_tdata),
        .dl_in_tuser  (chip[c].dl_in_tuser),
        .dl_in_tlast  (chip[c].dl_in_tlast),
        .dl_out_tvalid(chip[c].dl_out_tvalid),
        .dl_out_tready(chip[c].dl_out_tready),
        .dl_out_tdata (chip[c].dl_out_tdata),
        .dl_out_tuser (chip[c].dl_out_tuser),
        .dl_out_tlast (chip[c].dl_out_tlast),
        .psel         (chip[c].psel),
        .penable      (chip[c].penable),
        .pwrite       (chip[c].pwrite),
        .paddr        (chip[c].paddr),
        .pwdata       (chip[c].pwdata),
        .prdata       (chip[c].prdata),
        .pready       (chip[c].pready),
        .pslverr      (chip[c].pslverr),
        .irq          (chip[c].irq),
        .up_tx_valid  (up_tx_valid[c]),
        .up_tx_ctrl   (up_tx_ctrl[c]),
        .up_tx_data   (up_tx_data[c]),
        .up_rx_valid  (up_rx_valid[c]),
        .up_rx_ctrl   (up_rx_ctrl[c]),
        .up_rx_data   (up_rx_data[c]),
        .dn0_tx_valid (dn_tx_valid[c][0]),
        .dn0_tx_ctrl  (dn_tx_ctrl[c][0]),
        .dn0_tx_data  (dn_tx_data[c][0]),
        .dn0_rx_valid (dn_rx_valid[c][0]),
        .dn0_rx_ctrl  (dn_rx_ctrl[c][0]),
        .dn0_rx_data  (dn_rx_data[c][0]),
        .dn1_tx_valid (dn_tx_valid[c][1]),
        .dn1_tx_ctrl  (dn_tx_ctrl[c][1]),
        .dn1_tx_data  (dn_tx_data[c][1]),
        .dn1_rx_valid (dn_rx_valid[c][1]),
        .dn1_rx_ctrl  (dn_rx_ctrl[c][1]),
        .dn1_rx_data  (dn_rx_data[c][1])
    );
  end

  // Weight-ready events of each chip's bound monitor
  for (genvar c = 0; c < CHIPS; c++) begin : g_ready
    always @(posedge clk) begin
      if (g_chip[c].u_top.u_wready_mon.ready_valid === 1'b1) begin
        chip[c].ready_at[g_chip[c].u_top.u_wready_mon.ready_bundle] <=
            g_chip[c].u_top.u_wready_mon.ready_at;
        chip[c].ready_from[g_chip[c].u_top.u_wready_mon.ready_bundle] <=
            g_chip[c].u_top.u_wready_mon.ready_from;
      end
    end
  end

  // ==========================================================================
  // Tree links
  // ==========================================================================
  // Chip 0 is the root. With two chips, chip 1 is child 0 of the root. With
  // four, chips 1 and 2 are the root's children and chip 3 is child 0 of
  // chip 1, a tree of depth two.
  function automatic int parent_of(int c);
    return (c == 3) ? 1 : 0;
  endfunction

  function automatic int port_of(int c);
    return (c == 2) ? 1 : 0;
  endfunction

  for (genvar c = 0; c < CHIPS; c++) begin : g_link
    if (c == 0) begin : g_root
      assign up_rx_valid[c] = 1'b0;
      assign up_rx_ctrl[c]  = 1'b0;
      assign up_rx_data[c]  = '0;
    end else begin : g_child
      nkr_tb_serdes #(
          .HOP_CYCLES(HOP_CYCLES)
      ) u_up (
          .clk     (clk),
          .tx_valid(up_tx_valid[c]),
          .tx_ctrl (up_tx_ctrl[c]),
          .tx_data (up_tx_data[c]),
          .rx_valid(dn_rx_valid[parent_of(c)][port_of(c)]),
          .rx_ctrl (dn_rx_ctrl[parent_of(c)][port_of(c)]),
          .rx_data (dn_rx_data[parent_of(c)][port_of(c)])
      );
      nkr_tb_serdes #(
          .HOP_CYCLES(HOP_CYCLES)
      ) u_down (
          .clk     (clk),
          .tx_valid(dn_tx_valid[parent_of(c)][port_of(c)]),
          .tx_ctrl (dn_tx_ctrl[parent_of(c)][port_of(c)]),
          .tx_data (dn_tx_data[parent_of(c)][port_of(c)]),
          .rx_valid(up_rx_valid[c]),
          .rx_ctrl (up_rx_ctrl[c]),
          .rx_data (up_rx_data[c])
      );
    end
  end

  // Downward ports with no child
  for (genvar c = 0; c < CHIPS; c++) begin : g_open
    for (genvar p = 0; p < 2; p++) begin : g_port
      localparam int CHILD = (c == 0) ? (p == 0 ? 1 : 2) : (c == 1 && p == 0 ? 3 : CHIPS);
      if (CHILD >= CHIPS) begin : g_tie
        assign dn_rx_valid[c][p] = 1'b0;
        assign dn_rx_ctrl[c][p]  = 1'b0;
        assign dn_rx_data[c][p]  = '0;
      end
    end
  end

endmodule
