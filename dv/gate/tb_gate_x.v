// ============================================================================
// tb_gate_x.v  Control outputs of the netlist after reset from X
// ============================================================================

`timescale 1ns / 1ps

module tb_gate_x;

  localparam CHECK_CYCLES = 2000;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  reg clk = 1'b0;
  reg pclk = 1'b0;
  reg rst_n = 1'bx;
  reg presetn = 1'bx;

  always #1.0175 clk = !clk;
  always #5.003 pclk = !pclk;

  // ==========================================================================
  // Idle inputs
  // ==========================================================================
  wire         ul_in_tready;
  wire         ul_out_tvalid;
  wire [511:0] ul_out_tdata;
  wire [323:0] ul_out_tuser;
  wire         ul_out_tlast;
  wire         dl_in_tready;
  wire         dl_out_tvalid;
  wire [511:0] dl_out_tdata;
  wire [ 47:0] dl_out_tuser;
  wire         dl_out_tlast;
  wire [ 31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         irq;
  wire         up_tx_valid;
  wire         up_tx_ctrl;
  wire [255:0] up_tx_data;
  wire         dn0_tx_valid;
  wire         dn0_tx_ctrl;
  wire [255:0] dn0_tx_data;
  wire         dn1_tx_valid;
  wire         dn1_tx_ctrl;
  wire [255:0] dn1_tx_data;

  nkr_top u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .ul_in_tvalid (1'b0),
      .ul_in_tready (ul_in_tready),
      .ul_in_tdata  (512'd0),
      .ul_in_tuser  (96'd0),
      .ul_in_tlast  (1'b0),
      .ul_out_tvalid(ul_out_tvalid),
      .ul_out_tready(1'b1),
      .ul_out_tdata (ul_out_tdata),
      .ul_out_tuser (ul_out_tuser),
      .ul_out_tlast (ul_out_tlast),
      .dl_in_tvalid (1'b0),
      .dl_in_tready (dl_in_tready),
      .dl_in_tdata  (512'd0),
      .dl_in_tuser  (32'd0),
      .dl_in_tlast  (1'b0),
      .dl_out_tvalid(dl_out_tvalid),
      .dl_out_tready(1'b1),
      .dl_out_tdata (dl_out_tdata),
      .dl_out_tuser (dl_out_tuser),
      .dl_out_tlast (dl_out_tlast),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        (16'd0),
      .pwdata       (32'd0),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .up_tx_valid  (up_tx_valid),
      .up_tx_ctrl   (up_tx_ctrl),
      .up_tx_data   (up_tx_data),
      .up_rx_valid  (1'b0),
      .up_rx_ctrl   (1'b0),
      .up_rx_data   (256'd0),
      .dn0_tx_valid (dn0_tx_valid),
      .dn0_tx_ctrl  (dn0_tx_ctrl),
      .dn0_tx_data  (dn0_tx_data),
      .dn0_rx_valid (1'b0),
      .dn0_rx_ctrl  (1'b0),
      .dn0_rx_data  (256'd0),
      .dn1_tx_valid (dn1_tx_valid),
      .dn1_tx_ctrl  (dn1_tx_ctrl),
      .dn1_tx_data  (dn1_tx_data),
      .dn1_rx_valid (1'b0),
      .dn1_rx_ctrl  (1'b0),
      .dn1_rx_data  (256'd0)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  localparam CONTROLS = 12;

  wire [CONTROLS-1:0] controls = {
    ul_in_tready,
    ul_out_tvalid,
    ul_out_tlast,
    dl_in_tready,
    dl_out_tvalid,
    dl_out_tlast,
    pready,
    pslverr,
    irq,
    up_tx_valid,
    dn0_tx_valid,
    dn1_tx_valid
  };

  function [8*13-1:0] control_name;
    input integer index;
    case (index)
      11: control_name = "ul_in_tready";
      10: control_name = "ul_out_tvalid";
      9: control_name = "ul_out_tlast";
      8: control_name = "dl_in_tready";
      7: control_name = "dl_out_tvalid";
      6: control_name = "dl_out_tlast";
      5: control_name = "pready";
      4: control_name = "pslverr";
      3: control_name = "irq";
      2: control_name = "up_tx_valid";
      1: control_name = "dn0_tx_valid";
      default: control_name = "dn1_tx_valid";
    endcase
  endfunction

  reg checking = 1'b0;
  reg [CONTROLS-1:0] unknown_seen = {CONTROLS{1'b0}};
  integer first_bad_cycle[0:CONTROLS-1];
  integer cycle = 0;
  integer index;

  initial begin
    for (index = 0; index < CONTROLS; index = index + 1) begin
      first_bad_cycle[index] = -1;
    end
  end

  // Sampled at both clocks, since pready, pslverr and irq come from pclk
  task check_controls;
    begin
      for (index = 0; index < CONTROLS; index = index + 1) begin
        if (controls[index] !== 1'b0 && controls[index] !== 1'b1 && !unknown_seen[index]) begin
          unknown_seen[index] = 1'b1;
          first_bad_cycle[index] = cycle;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (checking) begin
      cycle = cycle + 1;
      check_controls;
    end
  end

  always @(posedge pclk) begin
    if (checking) check_controls;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Both resets start unknown, as the netlist does, and are then asserted
  // and released in the order of the testbench of the RTL.
  initial begin
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (6) @(posedge pclk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge pclk);
    presetn = 1'b1;
    @(posedge clk);
    checking = 1'b1;
    repeat (CHECK_CYCLES) @(posedge clk);

    if (unknown_seen == {CONTROLS{1'b0}}) begin
      $display("PASS gate_x: %0d control outputs known for %0d cycles after both resets",
               CONTROLS, CHECK_CYCLES);
    end else begin
      for (index = CONTROLS - 1; index >= 0; index = index - 1) begin
        if (unknown_seen[index]) begin
          $display("FAIL gate_x: %0s unknown at cycle %0d after the resets",
                   control_name(index), first_bad_cycle[index]);
        end
      end
    end
    $finish;
  end

endmodule
