// ============================================================================
// nkr_tb_serdes.sv  Tree port link model with delay and faults
// ============================================================================

module nkr_tb_serdes #(
    parameter int HOP_CYCLES = 50  // 101.7 ns, the 100 ns link hop rounded up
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
  // While drop_gram is set, every frame of VC0 (Gram or inverse frames) is
  // removed whole, and control units still pass.
  int unsigned error_every = 0;
  int unsigned beats_sent;
  bit          drop_detector = 1'b0;
  bit          drop_gram = 1'b0;
  bit          corrupt_detector = 1'b0;

  // A cut removes every beat for cut_cycles cycles. Each new cut_request
  // arms one, which lets cut_skip VC0 frames pass and starts at beat
  // cut_beat of the next (the header is beat 0).
  int unsigned cut_request = 0;
  int unsigned cut_cycles = 0;
  int unsigned cut_beat = 0;
  int unsigned cut_skip = 0;
  int unsigned cut_served;
  int unsigned cut_skipped;
  int unsigned cut_left;
  int          cut_pos;
  longint      cut_at;

  // Each new capture_request stores the next whole frame of channel
  // capture_vc. Each new inject_request puts the stored frame on the line
  // again at the next unit boundary, ahead of the live beats, which wait in
  // a queue meanwhile. The stored frame keeps its epochs and CRC.
  int unsigned capture_request = 0;
  bit          capture_vc = 1'b0;
  int unsigned inject_request = 0;
  int unsigned capture_served;
  int unsigned inject_served;
  bit          capturing;
  logic [257:0] stored[$];
  logic [257:0] pending[$];
  longint      injected_at;
  int unsigned stored_beats;
  logic [255:0] stored_header;

  // Epoch fields of the newest control or header beat with both valid bits
  logic [15:0] session;

  localparam logic [3:0] UNIT_FRAME = 4'h1;
  localparam int VC_BIT = 56;
  localparam int SPARE_BIT = 100;

  logic [257:0] line[HOP_CYCLES];
  bit dropping;
  longint cycle;

  always @(posedge clk) begin
    logic [255:0] data;
    logic [257:0] out;
    bit valid;
    bit header;
    bit boundary;
    data     = tx_data;
    valid    = tx_valid;
    header   = tx_valid && tx_ctrl && tx_data[3:0] == UNIT_FRAME;
    boundary = !tx_valid || tx_ctrl;
    cycle <= cycle + 1;

    // Whole frames of one channel
    if (!tx_valid) begin
      dropping <= 1'b0;
    end else if (tx_ctrl) begin
      dropping <= header && (tx_data[VC_BIT] ? drop_detector : drop_gram);
      if (header && (tx_data[VC_BIT] ? drop_detector : drop_gram)) valid = 1'b0;
      if (corrupt_detector && header && tx_data[VC_BIT]) begin
        data[SPARE_BIT] = !data[SPARE_BIT];
      end
    end else if (dropping) begin
      valid = 1'b0;
    end

    // Frame capture
    if (capturing && boundary) capturing <= 1'b0;
    if (capture_request != capture_served && header && tx_data[VC_BIT] == capture_vc) begin
      capture_served <= capture_request;
      capturing <= 1'b1;
      stored.delete();
      stored.push_back({2'b11, tx_data});
      stored_header <= tx_data;
      stored_beats <= 1;
    end else if (capturing && !boundary) begin
      stored.push_back({2'b10, tx_data});
      stored_beats <= stored_beats + 1;
    end
    if (tx_valid && tx_ctrl && tx_data[4] && tx_data[5]) session <= tx_data[23:8];

    // Line cut
    if (cut_left != 0) begin
      valid = 1'b0;
      cut_left <= cut_left - 1;
    end else if (cut_pos >= 0 && tx_valid) begin
      if (cut_pos == int'(cut_beat)) begin
        valid = 1'b0;
        cut_left <= cut_cycles - 1;
        cut_pos <= -1;
        cut_at <= cycle;
      end else begin
        cut_pos <= cut_pos + 1;
      end
    end else if (cut_request != cut_served && header && !tx_data[VC_BIT] &&
                 cut_skipped < cut_skip) begin
      cut_skipped <= cut_skipped + 1;
    end else if (cut_request != cut_served && header && !tx_data[VC_BIT]) begin
      cut_served <= cut_request;
      cut_skipped <= 0;
      if (cut_beat == 0) begin
        valid = 1'b0;
        cut_left <= cut_cycles - 1;
        cut_at <= cycle;
      end else begin
        cut_pos <= 1;
      end
    end

    // Bit errors
    if (valid) begin
      beats_sent <= beats_sent + 1;
      if (error_every != 0 && (beats_sent % error_every) == error_every - 1) begin
        data[beats_sent%256] = !data[beats_sent%256];
      end
    end

    // Stored frame ahead of the live beats
    if (inject_request != inject_served && boundary && !capturing && stored.size() != 0) begin
      inject_served <= inject_served + 1;
      injected_at <= cycle;
      foreach (stored[i]) pending.push_back(stored[i]);
    end
    if (valid) pending.push_back({1'b1, tx_ctrl, data});
    out = '0;
    if (pending.size() != 0) out = pending.pop_front();

    line[0] <= out;
    for (int i = 1; i < HOP_CYCLES; i++) line[i] <= line[i-1];
  end

  initial begin
    beats_sent = 0;
    dropping = 1'b0;
    cycle = 0;
    cut_served = 0;
    cut_skipped = 0;
    cut_left = 0;
    cut_pos = -1;
    cut_at = -1;
    capture_served = 0;
    inject_served = 0;
    capturing = 1'b0;
    injected_at = -1;
    stored_beats = 0;
    stored_header = '0;
    session = '0;
    for (int i = 0; i < HOP_CYCLES; i++) line[i] = '0;
  end

  assign rx_valid = line[HOP_CYCLES-1][257];
  assign rx_ctrl  = line[HOP_CYCLES-1][256];
  assign rx_data  = line[HOP_CYCLES-1][255:0];

endmodule
