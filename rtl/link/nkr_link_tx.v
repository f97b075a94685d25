// ============================================================================
// nkr_link_tx.v  Tree port transmit datapath and replay buffer
// ============================================================================

module nkr_link_tx (
    input              clk,
    input              rst_n,
    input              clear,
    // Unit start from the port control
    input              go,
    input              go_frame,
    input              go_replay,
    input              go_vc,
    input      [  7:0] go_seq,
    input      [ 47:0] go_common,
    output             busy,
    // Staged frames of VC0 and VC1
    input      [  7:0] stage_len,
    input      [ 29:0] stage_last,
    input      [  1:0] stage_start,
    input      [ 63:0] stage_crc,
    output     [  1:0] stage_take,
    output     [  1:0] stage_read,
    input      [511:0] stage_data,
    // Line
    output reg         line_valid,
    output reg         line_ctrl,
    output reg [255:0] line_data
);

  `include "nkr_link_defs.vh"

  localparam integer SLOT_AW = $clog2(NKR_LINK_REPLAY_SLOTS);
  localparam integer BEAT_AW = $clog2(NKR_LINK_SLOT_BEATS);
  localparam integer DESC_W = NKR_LINK_LEN_W + 1 + NKR_LINK_LAST_W + 1 + NKR_LINK_CRC_W;
  localparam integer COMMON_W = NKR_LINK_SEQ_LSB;

  // ==========================================================================
  // Unit start
  // ==========================================================================
  reg [DESC_W-1:0] tx_desc_q[0:NKR_LINK_REPLAY_SLOTS-1];
  wire [SLOT_AW-1:0] tx_slot = go_seq[SLOT_AW-1:0];
  wire [DESC_W-1:0] tx_replay_desc = tx_desc_q[tx_slot];

  // Descriptor as {len, vc, last, start, crc}
  wire [DESC_W-1:0] tx_new_desc = {
    stage_len[go_vc*NKR_LINK_LEN_W+:NKR_LINK_LEN_W],
    go_vc,
    stage_last[go_vc*NKR_LINK_LAST_W+:NKR_LINK_LAST_W],
    stage_start[go_vc],
    stage_crc[go_vc*NKR_LINK_CRC_W+:NKR_LINK_CRC_W]
  };
  wire [DESC_W-1:0] tx_desc = go_replay ? tx_replay_desc : tx_new_desc;
  wire [NKR_LINK_LEN_W-1:0] tx_len = tx_desc[DESC_W-1-:NKR_LINK_LEN_W];
  wire tx_vc = tx_desc[DESC_W-1-NKR_LINK_LEN_W];
  wire [NKR_LINK_LAST_W-1:0] tx_last = tx_desc[NKR_LINK_CRC_W+1+:NKR_LINK_LAST_W];
  wire tx_start = tx_desc[NKR_LINK_CRC_W];
  wire [NKR_LINK_CRC_W-1:0] tx_payload_crc = tx_desc[NKR_LINK_CRC_W-1:0];
  wire tx_new = go && go_frame && !go_replay;

  assign stage_take = {tx_new && go_vc, tx_new && !go_vc};

  always @(posedge clk) begin
    if (tx_new) begin
      tx_desc_q[tx_slot] <= tx_new_desc;
    end
  end

  wire [NKR_LINK_DATA_W-1:0] tx_header_d;

  assign tx_header_d[COMMON_W-1:0] = go_common;
  assign tx_header_d[NKR_LINK_SEQ_LSB+:NKR_LINK_SEQ_W] = go_frame ? go_seq : {NKR_LINK_SEQ_W{1'b0}};
  assign tx_header_d[NKR_LINK_VC_BIT] = go_frame && tx_vc;
  assign tx_header_d[NKR_LINK_START_BIT] = go_frame && tx_start;
  assign tx_header_d[NKR_LINK_LEN_LSB-1:NKR_LINK_START_BIT+1] = 2'b00;
  assign tx_header_d[NKR_LINK_LEN_LSB+:NKR_LINK_LEN_W] = go_frame ? tx_len : {NKR_LINK_LEN_W{1'b0}};
  assign tx_header_d[NKR_LINK_LAST_LSB+:NKR_LINK_LAST_W] = go_frame ? tx_last :
      {NKR_LINK_LAST_W{1'b0}};
  assign tx_header_d[NKR_LINK_DATA_W-1:NKR_LINK_LAST_LSB+NKR_LINK_LAST_W] =
      {(NKR_LINK_DATA_W - NKR_LINK_LAST_LSB - NKR_LINK_LAST_W) {1'b0}};

  // ==========================================================================
  // Payload reads
  // ==========================================================================
  reg  [                4:0] tx_remain_q;
  reg                        tx_pay_new_q;
  reg                        tx_pay_vc_q;
  reg  [        SLOT_AW-1:0] tx_pay_slot_q;
  reg  [        BEAT_AW-1:0] tx_pay_beat_q;
  reg                        tx_header_valid_q;
  reg  [NKR_LINK_DATA_W-1:0] tx_header_q;
  reg  [ NKR_LINK_CRC_W-1:0] tx_base_crc_q;
  reg                        tx_read_valid_q;
  reg                        tx_read_new_q;
  reg                        tx_read_vc_q;
  reg  [        BEAT_AW-1:0] tx_read_beat_q;

  wire                       tx_reading = tx_remain_q != 5'd0;

  assign busy = tx_reading;
  assign stage_read = {
    tx_reading && tx_pay_new_q && tx_pay_vc_q, tx_reading && tx_pay_new_q && !tx_pay_vc_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_remain_q       <= 5'd0;
      tx_header_valid_q <= 1'b0;
      tx_read_valid_q   <= 1'b0;
    end else if (clear) begin
      tx_remain_q       <= 5'd0;
      tx_header_valid_q <= 1'b0;
      tx_read_valid_q   <= 1'b0;
    end else begin
      tx_header_valid_q <= go;
      tx_read_valid_q   <= tx_reading;
      if (go) begin
        tx_remain_q <= go_frame ? {1'b0, tx_len} + 5'd1 : 5'd0;
      end else if (tx_reading) begin
        tx_remain_q <= tx_remain_q - 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (go) begin
      tx_header_q   <= tx_header_d;
      tx_base_crc_q <= go_frame ? tx_payload_crc : NKR_LINK_CRC_INIT;
      tx_pay_new_q  <= !go_replay;
      tx_pay_vc_q   <= tx_vc;
      tx_pay_slot_q <= tx_slot;
      tx_pay_beat_q <= {BEAT_AW{1'b0}};
    end else if (tx_reading) begin
      tx_pay_beat_q <= tx_pay_beat_q + 1'b1;
    end
    tx_read_new_q  <= tx_pay_new_q;
    tx_read_vc_q   <= tx_pay_vc_q;
    tx_read_beat_q <= tx_pay_beat_q;
  end

  // ==========================================================================
  // Replay buffer
  // ==========================================================================
  wire [NKR_LINK_DATA_W-1:0] tx_replay_data;
  wire [NKR_LINK_DATA_W-1:0] tx_stage_beat = tx_read_vc_q ?
      stage_data[NKR_LINK_DATA_W+:NKR_LINK_DATA_W] : stage_data[NKR_LINK_DATA_W-1:0];

  nkr_ram_1r1w #(
      .WIDTH (NKR_LINK_DATA_W),
      .DEPTH (NKR_LINK_REPLAY_BEATS),
      .ADDR_W(SLOT_AW + BEAT_AW)
  ) u_replay_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (tx_read_valid_q && tx_read_new_q),
      .wr_addr({tx_pay_slot_q, tx_read_beat_q}),
      .wr_data(tx_stage_beat),
      .rd_en  (tx_reading && !tx_pay_new_q),
      .rd_addr({tx_pay_slot_q, tx_pay_beat_q}),
      .rd_data(tx_replay_data)
  );

  // ==========================================================================
  // Beat and CRC stages
  // ==========================================================================
  wire tx_valid_b0 = tx_header_valid_q || tx_read_valid_q;
  wire [NKR_LINK_DATA_W-1:0] tx_data_b0 = tx_header_valid_q ? tx_header_q :
      tx_read_new_q ? tx_stage_beat : tx_replay_data;

  reg tx_valid_b1;
  reg tx_valid_b2;
  reg tx_ctrl_b1;
  reg tx_ctrl_b2;
  reg [NKR_LINK_DATA_W-1:0] tx_data_b1;
  reg [NKR_LINK_DATA_W-1:0] tx_data_b2;
  reg [NKR_LINK_CRC_W-1:0] tx_base_b1;
  reg [NKR_LINK_CRC_W-1:0] tx_base_b2;
  wire [NKR_LINK_CRC_W-1:0] tx_contribution_b2;
  wire [NKR_LINK_CRC_W-1:0] tx_crc_b2;

  nkr_link_crc_tree u_crc_tree (
      .clk            (clk),
      .data           (tx_data_b0),
      .contribution_s2(tx_contribution_b2)
  );

  // Header beat last
  nkr_link_crc_step u_crc_step (
      .crc_in      (tx_base_b2),
      .contribution(tx_contribution_b2),
      .crc_out     (tx_crc_b2)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_b1 <= 1'b0;
      tx_valid_b2 <= 1'b0;
      line_valid  <= 1'b0;
      line_ctrl   <= 1'b0;
    end else if (clear) begin
      tx_valid_b1 <= 1'b0;
      tx_valid_b2 <= 1'b0;
      line_valid  <= 1'b0;
      line_ctrl   <= 1'b0;
    end else begin
      tx_valid_b1 <= tx_valid_b0;
      tx_valid_b2 <= tx_valid_b1;
      line_valid  <= tx_valid_b2;
      line_ctrl   <= tx_valid_b2 && tx_ctrl_b2;
    end
  end

  always @(posedge clk) begin
    tx_ctrl_b1 <= tx_header_valid_q;
    tx_ctrl_b2 <= tx_ctrl_b1;
    tx_data_b1 <= tx_data_b0;
    tx_data_b2 <= tx_data_b1;
    tx_base_b1 <= tx_base_crc_q;
    tx_base_b2 <= tx_base_b1;
    line_data  <= !tx_valid_b2 ? {NKR_LINK_DATA_W{1'b0}} :
        tx_ctrl_b2 ? {tx_crc_b2, tx_data_b2[NKR_LINK_CRC_LSB-1:0]} : tx_data_b2;
  end

endmodule
