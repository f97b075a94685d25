// ============================================================================
// nkr_tb_serdes.sv  Tree port link model with delay and bit errors
// ============================================================================

module nkr_tb_serdes #(
    parameter int HOP_CYCLES = 49
) (
    input  logic         clk,
    input  logic         tx_valid,
    input  logic         tx_ctrl,
    input  logic [255:0] tx_data,
    output logic         rx_valid,
    output logic         rx_ctrl,
    output logic [255:0] rx_data
);

  // One beat a cycle enters a fixed delay line. A beat chosen by the error
  // knob has one data bit flipped, which the receiver's CRC must catch.
  // While drop_detector is set, every frame of VC1 (detector or layer
  // frames) is removed from the line whole, header and payload. While
  // corrupt_detector is set, one header bit of every VC1 frame is flipped.
  int unsigned error_every = 0;
  int unsigned beats_sent;
  bit          drop_detector = 1'b0;
  bit          corrupt_detector = 1'b0;

  localparam logic [3:0] UNIT_FRAME = 4'h1;
  localparam int VC_BIT = 56;
  localparam int SPARE_BIT = 100;

  logic [257:0] line[HOP_CYCLES];
  bit dropping;

  always @(posedge clk) begin
    logic [255:0] data;
    bit valid;
    data  = tx_data;
    valid = tx_valid;

    // Whole VC1 frames
    if (!tx_valid) begin
      dropping <= 1'b0;
    end else if (tx_ctrl) begin
      dropping <= drop_detector && tx_data[3:0] == UNIT_FRAME && tx_data[VC_BIT];
      if (drop_detector && tx_data[3:0] == UNIT_FRAME && tx_data[VC_BIT]) valid = 1'b0;
      if (corrupt_detector && tx_data[3:0] == UNIT_FRAME && tx_data[VC_BIT]) begin
        data[SPARE_BIT] = !data[SPARE_BIT];
      end
    end else if (dropping) begin
      valid = 1'b0;
    end

    // Bit errors
    if (valid) begin
      beats_sent <= beats_sent + 1;
      if (error_every != 0 && (beats_sent % error_every) == error_every - 1) begin
        data[beats_sent%256] = !data[beats_sent%256];
      end
    end

    line[0] <= {valid, valid && tx_ctrl, data};
    for (int i = 1; i < HOP_CYCLES; i++) line[i] <= line[i-1];
  end

  initial begin
    beats_sent = 0;
    dropping = 1'b0;
    for (int i = 0; i < HOP_CYCLES; i++) line[i] = '0;
  end

  assign rx_valid = line[HOP_CYCLES-1][257];
  assign rx_ctrl  = line[HOP_CYCLES-1][256];
  assign rx_data  = line[HOP_CYCLES-1][255:0];

endmodule
