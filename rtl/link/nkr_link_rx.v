// ============================================================================
// nkr_link_rx.v  Tree port receive pipeline and CRC check
// ============================================================================

module nkr_link_rx (
    input              clk,
    input              rst_n,
    input              clear,
    // Line
    input              line_valid,
    input              line_ctrl,
    input      [255:0] line_data,
    // Payload writes into the receive buffers
    output reg         wr_en_s4,
    output reg         wr_vc_s4,
    output reg [  3:0] wr_beat_s4,
    output reg [255:0] wr_data_s4,
    // Units, one a cycle at most
    output reg         unit_valid_s4,
    output reg         unit_good_s4,
    output reg         unit_frame_s4,
    output reg [ 79:0] unit_header_s4
);

  `include "nkr_link_defs.vh"

  localparam integer HEADER_W = NKR_LINK_LAST_LSB + NKR_LINK_LAST_W + 1;

  // ==========================================================================
  // Input and CRC stages
  // ==========================================================================
  reg                        rx_valid_s0;
  reg                        rx_ctrl_s0;
  reg  [NKR_LINK_DATA_W-1:0] rx_data_s0;
  reg                        rx_valid_s1;
  reg                        rx_ctrl_s1;
  reg  [NKR_LINK_DATA_W-1:0] rx_data_s1;
  reg                        rx_valid_s2;
  reg                        rx_ctrl_s2;
  reg  [NKR_LINK_DATA_W-1:0] rx_data_s2;
  wire [ NKR_LINK_CRC_W-1:0] rx_contribution_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid_s0 <= 1'b0;
      rx_valid_s1 <= 1'b0;
      rx_valid_s2 <= 1'b0;
      rx_ctrl_s0  <= 1'b0;
      rx_ctrl_s1  <= 1'b0;
      rx_ctrl_s2  <= 1'b0;
    end else begin
      rx_valid_s0 <= line_valid && !clear;
      rx_valid_s1 <= rx_valid_s0 && !clear;
      rx_valid_s2 <= rx_valid_s1 && !clear;
      rx_ctrl_s0  <= line_ctrl;
      rx_ctrl_s1  <= rx_ctrl_s0;
      rx_ctrl_s2  <= rx_ctrl_s1;
    end
  end

  always @(posedge clk) begin
    rx_data_s0 <= line_data;
    rx_data_s1 <= rx_data_s0;
    rx_data_s2 <= rx_data_s1;
  end

  // The CRC field of a header or control beat counts as zero
  wire [NKR_LINK_DATA_W-1:0] rx_crc_input = rx_ctrl_s0 ?
      {{NKR_LINK_CRC_W{1'b0}}, rx_data_s0[NKR_LINK_CRC_LSB-1:0]} : rx_data_s0;

  nkr_link_crc_tree u_crc_tree (
      .clk            (clk),
      .data           (rx_crc_input),
      .contribution_s2(rx_contribution_s2)
  );

  // ==========================================================================
  // Unit parse
  // ==========================================================================
  // A unit ends at the first beat that is not followed by a valid beat
  // without the control marker, so the next stage gives the end.
  wire                      rx_start_s2 = rx_valid_s2 && rx_ctrl_s2;
  wire                      rx_payload_s2 = rx_valid_s2 && !rx_ctrl_s2;
  wire                      rx_more_s2 = rx_valid_s1 && !rx_ctrl_s1;

  reg  [      HEADER_W-1:0] rx_header_q;
  reg  [NKR_LINK_CRC_W-1:0] rx_header_crc_q;
  reg  [NKR_LINK_CRC_W-1:0] rx_header_part_q;
  reg                       rx_open_q;
  reg  [               4:0] rx_count_q;
  reg  [NKR_LINK_CRC_W-1:0] rx_crc_q;
  wire [NKR_LINK_CRC_W-1:0] rx_crc_next;
  wire [NKR_LINK_CRC_W-1:0] rx_control_crc;

  nkr_link_crc_step u_payload_step (
      .crc_in      (rx_count_q == 5'd0 ? NKR_LINK_CRC_INIT : rx_crc_q),
      .contribution(rx_contribution_s2),
      .crc_out     (rx_crc_next)
  );

  nkr_link_crc_step u_control_step (
      .crc_in      (NKR_LINK_CRC_INIT),
      .contribution(rx_contribution_s2),
      .crc_out     (rx_control_crc)
  );

  wire       rx_header_frame = rx_header_q[NKR_LINK_TYPE_LSB+:NKR_LINK_TYPE_W] == NKR_LINK_T_FRAME;
  wire       rx_header_vc = rx_header_q[NKR_LINK_VC_BIT];
  wire       rx_take_payload = rx_payload_s2 && rx_open_q;
  wire       rx_frame_end = rx_take_payload && !rx_more_s2;
  wire       rx_control_end = rx_start_s2 && !rx_more_s2;
  wire [4:0] rx_count_next = rx_count_q + 5'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_open_q  <= 1'b0;
      rx_count_q <= 5'd0;
    end else if (clear) begin
      rx_open_q  <= 1'b0;
      rx_count_q <= 5'd0;
    end else if (rx_start_s2) begin
      rx_open_q  <= rx_more_s2;
      rx_count_q <= 5'd0;
    end else if (rx_take_payload) begin
      rx_open_q <= rx_more_s2;
      if (rx_count_q != 5'd31) begin
        rx_count_q <= rx_count_next;
      end
    end
  end

  always @(posedge clk) begin
    if (rx_start_s2) begin
      rx_header_q      <= rx_data_s2[HEADER_W-1:0];
      rx_header_crc_q  <= rx_data_s2[NKR_LINK_CRC_LSB+:NKR_LINK_CRC_W];
      rx_header_part_q <= rx_contribution_s2;
    end
    if (rx_take_payload) begin
      rx_crc_q <= rx_crc_next;
    end
  end

  // ==========================================================================
  // Check stage
  // ==========================================================================
  reg rx_done_s3;
  reg rx_frame_s3;
  reg rx_control_good_s3;
  reg rx_length_good_s3;
  reg [HEADER_W-1:0] rx_header_s3;
  reg [NKR_LINK_CRC_W-1:0] rx_header_crc_s3;
  reg [NKR_LINK_CRC_W-1:0] rx_header_part_s3;
  reg [NKR_LINK_CRC_W-1:0] rx_crc_s3;
  wire [NKR_LINK_CRC_W-1:0] rx_frame_crc_s3;

  wire [NKR_LINK_TYPE_W-1:0] rx_control_type = rx_data_s2[NKR_LINK_TYPE_LSB+:NKR_LINK_TYPE_W];
  wire rx_control_known = rx_control_type == NKR_LINK_T_HELLO ||
      rx_control_type == NKR_LINK_T_INIT || rx_control_type == NKR_LINK_T_INIT_ACK ||
      rx_control_type == NKR_LINK_T_STATUS || rx_control_type == NKR_LINK_T_NACK;
  wire [NKR_LINK_LEN_W-1:0] rx_header_len = rx_header_q[NKR_LINK_LEN_LSB+:NKR_LINK_LEN_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_done_s3 <= 1'b0;
    end else begin
      rx_done_s3 <= !clear && (rx_control_end || rx_frame_end);
    end
  end

  always @(posedge clk) begin
    rx_frame_s3 <= rx_frame_end;
    rx_control_good_s3 <= rx_control_known &&
        rx_control_crc == rx_data_s2[NKR_LINK_CRC_LSB+:NKR_LINK_CRC_W];
    rx_length_good_s3  <= rx_header_frame && rx_header_len != 4'hF &&
        rx_count_q == {1'b0, rx_header_len};
    rx_header_s3 <= rx_frame_end ? rx_header_q : rx_data_s2[HEADER_W-1:0];
    rx_header_crc_s3 <= rx_header_crc_q;
    rx_header_part_s3 <= rx_header_part_q;
    rx_crc_s3 <= rx_crc_next;
  end

  // Header beat last
  nkr_link_crc_step u_header_step (
      .crc_in      (rx_crc_s3),
      .contribution(rx_header_part_s3),
      .crc_out     (rx_frame_crc_s3)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_valid_s4 <= 1'b0;
    end else begin
      unit_valid_s4 <= rx_done_s3 && !clear;
    end
  end

  always @(posedge clk) begin
    unit_frame_s4 <= rx_frame_s3;
    unit_good_s4   <= rx_frame_s3 ? rx_length_good_s3 && rx_frame_crc_s3 == rx_header_crc_s3 :
        rx_control_good_s3;
    unit_header_s4 <= rx_header_s3;
  end

  // ==========================================================================
  // Payload writes
  // ==========================================================================
  // Writes trail the check by two stages, so a frame that follows at once
  // writes only after the frame before it has been committed.
  reg                       rx_wr_en_s3;
  reg                       rx_wr_vc_s3;
  reg [                3:0] rx_wr_beat_s3;
  reg [NKR_LINK_DATA_W-1:0] rx_wr_data_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_wr_en_s3 <= 1'b0;
      wr_en_s4    <= 1'b0;
    end else begin
      rx_wr_en_s3 <= !clear && rx_take_payload && rx_header_frame && rx_count_q < 5'd15;
      wr_en_s4    <= !clear && rx_wr_en_s3;
    end
  end

  always @(posedge clk) begin
    rx_wr_vc_s3   <= rx_header_vc;
    rx_wr_beat_s3 <= rx_count_q[3:0];
    rx_wr_data_s3 <= rx_data_s2;
    wr_vc_s4      <= rx_wr_vc_s3;
    wr_beat_s4    <= rx_wr_beat_s3;
    wr_data_s4    <= rx_wr_data_s3;
  end

endmodule
