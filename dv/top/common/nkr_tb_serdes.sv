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
  int unsigned error_every = 0;
  int unsigned beats_sent;

  logic [257:0] line[HOP_CYCLES];

  always @(posedge clk) begin
    logic [255:0] data;
    data = tx_data;
    if (tx_valid) begin
      beats_sent <= beats_sent + 1;
      if (error_every != 0 && (beats_sent % error_every) == error_every - 1) begin
        data[beats_sent%256] = !data[beats_sent%256];
      end
    end
    line[0] <= {tx_valid, tx_ctrl, data};
    for (int i = 1; i < HOP_CYCLES; i++) line[i] <= line[i-1];
  end

  initial begin
    beats_sent = 0;
    for (int i = 0; i < HOP_CYCLES; i++) line[i] = '0;
  end

  assign rx_valid = line[HOP_CYCLES-1][257];
  assign rx_ctrl  = line[HOP_CYCLES-1][256];
  assign rx_data  = line[HOP_CYCLES-1][255:0];

endmodule
