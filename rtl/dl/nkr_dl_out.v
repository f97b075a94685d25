// ============================================================================
// nkr_dl_out.v  Calibration, rounding, saturation and antenna output
// ============================================================================

module nkr_dl_out #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273,
    parameter OUT_DEPTH    = 16
) (
    input                                        clk,
    input                                        rst_n,
    input                                        seq_cal_req,
    input                                        seq_cal_we,
    input      [                  NKR_ANT_W-1:0] seq_cal_addr,
    input      [                           31:0] seq_cal_wdata,
    output reg                                   dl_cal_ack,
    output                                       dl_cal_err,
    output reg [                           31:0] dl_cal_rdata,
    input                                        mac_dl_valid,
    input      [             NKR_BEAT_IDX_W-1:0] mac_dl_beat,
    input      [          NKR_DL_OUT_USER_W-1:0] mac_dl_user,
    input      [2*(2*NKR_EST_W+5)*NKR_LANES-1:0] mac_dl_sum,
    output                                       dl_out_tvalid,
    input                                        dl_out_tready,
    output     [                 NKR_BEAT_W-1:0] dl_out_tdata,
    output     [          NKR_DL_OUT_USER_W-1:0] dl_out_tuser,
    output                                       dl_out_tlast,
    output                                       dl_out_pop,
    output reg [               NKR_ANTENNAS-1:0] dl_sat_inc,
    output reg                                   dl_sat_beat,
    output reg                                   dl_re_out,
    output reg [              NKR_DL_FLAG_W-1:0] dl_re_out_flags
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam S_W = 2 * NKR_EST_W + 5;
  localparam C_W = NKR_SAMPLE_W;
  localparam OUT_ADDR_W = $clog2(OUT_DEPTH);
  localparam FIFO_W = NKR_BEAT_W + NKR_DL_OUT_USER_W + 1;
  localparam DL_FL_SAT = 3;

  localparam [31:0] CAL_UNITY = 32'h0000_4000;
  localparam integer BEATS_LESS_ONE = NKR_BEATS - 1;
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_LAST = BEATS_LESS_ONE[NKR_BEAT_IDX_W-1:0];

  // ==========================================================================
  // Calibration table
  // ==========================================================================
  // Flops, because every beat reads 16 entries at once. A write lands in the
  // acknowledge cycle, and a beat whose read is in the same cycle still sees
  // the old coefficient.
  reg [31:0] dl_cal_q[0:NKR_ANTENNAS-1];

  wire dl_cal_write = seq_cal_req && !dl_cal_ack && seq_cal_we;

  integer ant_idx;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (ant_idx = 0; ant_idx < NKR_ANTENNAS; ant_idx = ant_idx + 1) begin
        dl_cal_q[ant_idx] <= CAL_UNITY;
      end
      dl_cal_ack   <= 1'b0;
      dl_cal_rdata <= 32'd0;
    end else begin
      dl_cal_ack <= seq_cal_req && !dl_cal_ack;
      if (dl_cal_write) begin
        dl_cal_q[seq_cal_addr] <= seq_cal_wdata;
      end
      if (seq_cal_req && !dl_cal_ack) begin
        dl_cal_rdata <= seq_cal_we ? 32'd0 : dl_cal_q[seq_cal_addr];
      end
    end
  end

  assign dl_cal_err = 1'b0;

  // ==========================================================================
  // Stage c1: sums and the beat's coefficients
  // ==========================================================================
  reg                         dl_c1_v_q;
  reg                         dl_c2_v_q;
  reg                         dl_c3_v_q;
  reg [NKR_DL_OUT_USER_W-1:0] dl_c1_user_q;
  reg [NKR_DL_OUT_USER_W-1:0] dl_c2_user_q;
  reg [NKR_DL_OUT_USER_W-1:0] dl_c3_user_q;
  reg [   NKR_BEAT_IDX_W-1:0] dl_c1_beat_q;
  reg [   NKR_BEAT_IDX_W-1:0] dl_c2_beat_q;
  reg [   NKR_BEAT_IDX_W-1:0] dl_c3_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_c1_v_q <= 1'b0;
      dl_c2_v_q <= 1'b0;
      dl_c3_v_q <= 1'b0;
    end else begin
      dl_c1_v_q <= mac_dl_valid;
      dl_c2_v_q <= dl_c1_v_q;
      dl_c3_v_q <= dl_c2_v_q;
    end
  end

  always @(posedge clk) begin
    if (mac_dl_valid) begin
      dl_c1_user_q <= mac_dl_user;
      dl_c1_beat_q <= mac_dl_beat;
    end
    if (dl_c1_v_q) begin
      dl_c2_user_q <= dl_c1_user_q;
      dl_c2_beat_q <= dl_c1_beat_q;
    end
    if (dl_c2_v_q) begin
      dl_c3_user_q <= dl_c2_user_q;
      dl_c3_beat_q <= dl_c2_beat_q;
    end
  end

  // ==========================================================================
  // Coefficients of the next beat
  // ==========================================================================
  // The array returns the beats in issue order, and dl issues them 0 to
  // NKR_BEATS - 1 in turn, so the next beat is known a cycle ahead and each
  // lane takes its coefficient from a register. A write that lands at the
  // same edge is passed on, so a beat sees the table of its own cycle.
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_ZERO = 0;
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_ONE = 1;

  reg [NKR_BEAT_IDX_W-1:0] dl_next_beat_q;
  wire [NKR_BEAT_IDX_W-1:0] dl_after_beat = (mac_dl_beat == BEAT_LAST) ? BEAT_ZERO
      : mac_dl_beat + BEAT_ONE;
  wire [NKR_BEAT_IDX_W-1:0] dl_coef_beat = mac_dl_valid ? dl_after_beat : dl_next_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_next_beat_q <= BEAT_ZERO;
    end else begin
      dl_next_beat_q <= dl_coef_beat;
    end
  end

  // ==========================================================================
  // Lanes: c2 products, c3 complex sum with rounding, then clamp
  // ==========================================================================
  wire [NKR_BEAT_W-1:0] dl_out_data;
  wire [ NKR_LANES-1:0] dl_lane_sat;

  genvar lane;
  generate
    for (lane = 0; lane < NKR_LANES; lane = lane + 1) begin : g_lane
      reg     [31:0] dl_coef_next;
      reg     [31:0] dl_coef;
      integer        beat;
      reg     [31:0] dl_coef_index;

      always @(*) begin
        dl_coef_next  = 32'd0;
        dl_coef_index = 32'd0;
        for (beat = 0; beat < NKR_BEATS; beat = beat + 1) begin
          if (dl_coef_beat == beat[NKR_BEAT_IDX_W-1:0]) begin
            dl_coef_index = 16 * beat + lane;
            if (dl_cal_write && {{(32 - NKR_ANT_W) {1'b0}}, seq_cal_addr} == dl_coef_index) begin
              dl_coef_next = seq_cal_wdata;
            end else begin
              dl_coef_next = dl_cal_q[16*beat+lane];
            end
          end
        end
      end

      always @(posedge clk) begin
        dl_coef <= dl_coef_next;
      end

      nkr_dl_lane u_lane (
          .clk         (clk),
          .lane_v_c0   (mac_dl_valid),
          .lane_v_c1   (dl_c1_v_q),
          .lane_v_c2   (dl_c2_v_q),
          .lane_sum_c0 (mac_dl_sum[lane*2*S_W+:2*S_W]),
          .lane_coef_c0(dl_coef[2*C_W-1:0]),
          .lane_data_c3(dl_out_data[lane*NKR_CSAMPLE_W+:NKR_CSAMPLE_W]),
          .lane_sat_c3 (dl_lane_sat[lane])
      );
    end
  endgenerate

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  // SAT arrives set on the beats of an RE with a clamped layer symbol
  wire                         dl_sat = |dl_lane_sat || dl_c3_user_q[NKR_DOUT_FLAG_LSB+DL_FL_SAT];
  wire                         dl_c3_last = dl_c3_beat_q == BEAT_LAST;
  reg  [NKR_DL_OUT_USER_W-1:0] dl_c3_tuser;

  always @(*) begin
    dl_c3_tuser = dl_c3_user_q;
    dl_c3_tuser[NKR_DOUT_FLAG_LSB+DL_FL_SAT] = dl_sat;
  end

  // Credits in the run stage keep a place for every beat in flight, so the
  // FIFO never refuses a write. The bound checker watches both flags.
  wire                dl_fifo_wr_ready;
  wire                dl_fifo_rd_valid;
  wire [  FIFO_W-1:0] dl_fifo_head;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUT_ADDR_W:0] dl_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  nkr_fifo_ram #(
      .WIDTH (FIFO_W),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(OUT_ADDR_W)
  ) u_out_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(dl_c3_v_q),
      .wr_ready(dl_fifo_wr_ready),
      .wr_data ({dl_c3_last, dl_c3_tuser, dl_out_data}),
      .rd_valid(dl_fifo_rd_valid),
      .rd_ready(dl_out_tready),
      .rd_data (dl_fifo_head),
      .count   (dl_fifo_count)
  );

  wire unused_wr_ready = dl_fifo_wr_ready;

  assign dl_out_tvalid = dl_fifo_rd_valid;
  assign dl_out_tdata  = dl_fifo_head[NKR_BEAT_W-1:0];
  assign dl_out_tuser  = dl_fifo_head[NKR_BEAT_W+:NKR_DL_OUT_USER_W];
  // TLAST comes from RAM data that has no reset, so it is held low with
  // TVALID to keep the output known from reset on
  assign dl_out_tlast  = dl_out_tvalid && dl_fifo_head[FIFO_W-1];
  assign dl_out_pop    = dl_out_tvalid && dl_out_tready;

  // ==========================================================================
  // Saturation and RE events
  // ==========================================================================
  reg [NKR_BEATS-1:0] dl_c3_beat_hot;
  integer hot_idx;
  integer sat_idx;

  always @(*) begin
    for (hot_idx = 0; hot_idx < NKR_BEATS; hot_idx = hot_idx + 1) begin
      dl_c3_beat_hot[hot_idx] = dl_c3_beat_q == hot_idx[NKR_BEAT_IDX_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_sat_inc      <= {NKR_ANTENNAS{1'b0}};
      dl_sat_beat     <= 1'b0;
      dl_re_out       <= 1'b0;
      dl_re_out_flags <= {NKR_DL_FLAG_W{1'b0}};
    end else begin
      for (sat_idx = 0; sat_idx < NKR_BEATS; sat_idx = sat_idx + 1) begin
        dl_sat_inc[16*sat_idx+:16] <= (dl_c3_v_q && dl_c3_beat_hot[sat_idx]) ? dl_lane_sat
            : {NKR_LANES{1'b0}};
      end
      dl_sat_beat <= dl_c3_v_q && dl_sat;
      dl_re_out <= dl_out_pop && dl_out_tlast;
      dl_re_out_flags <= (dl_out_pop && dl_out_tlast)
          ? dl_out_tuser[NKR_DOUT_FLAG_LSB+:NKR_DL_FLAG_W] : {NKR_DL_FLAG_W{1'b0}};
    end
  end

endmodule
