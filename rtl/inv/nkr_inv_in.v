// ============================================================================
// nkr_inv_in.v  Gram intake and conversion to the internal float
// ============================================================================

module nkr_inv_in #(
    parameter N      = 16,
    parameter MANT_W = 24,
    parameter EXP_W  = 10,
    parameter AUX_W  = 5,
    parameter ROW_W  = 4,
    parameter GRP_W  = 3,
    parameter THR_W  = 40,
    parameter HE_W   = 12
) (
    input clk,
    input rst_n,
    input en,

    // Gram beat stream
    input          gram_inv_valid,
    output         inv_gram_ready,
    input  [255:0] gram_inv_data,
    input          gram_inv_last,

    // Configuration
    input [15:0] cfg_noise_floor,
    input [15:0] cfg_zf_thresh,
    input [15:0] cfg_mmse_thresh,

    // Bundle records to the tail, in input order
    input                      rec_ready,
    output reg                 rec_valid,
    output reg                 rec_skip,
    output reg                 rec_suppress,
    output        [      18:0] rec_gen,
    output        [       7:0] rec_bundle,
    output        [      43:0] rec_snap,
    output reg    [      15:0] rec_flags,
    output        [      15:0] rec_noise,
    output        [       4:0] rec_keff,
    output        [MANT_W-1:0] rec_s_mant,
    output signed [ EXP_W-1:0] rec_s_exp,
    output                     rec_s_zero,
    output        [MANT_W-1:0] rec_ss_mant,
    output signed [ EXP_W-1:0] rec_ss_exp,
    output                     rec_ss_zero,
    output        [   5*N-1:0] rec_csh,

    // Stream into the first elimination step
    output reg                                   out_valid,
    output reg                                   out_first,
    output reg                                   out_last,
    output reg    [                   ROW_W-1:0] out_row,
    output reg    [                   GRP_W-1:0] out_grp,
    output reg    [                         2:0] out_lane_valid,
    output        [3*(2*MANT_W+EXP_W+AUX_W)-1:0] out_lanes,
    output                                       out_hd_zf,
    output        [                         4:0] out_hd_keff,
    output        [                   THR_W-1:0] out_hd_clamp_mant,
    output signed [                    HE_W-1:0] out_hd_clamp_exp,
    output                                       out_hd_clamp_pk,
    output        [                         1:0] out_hd_clamp_flag,
    output                                       out_hd_near_en,
    output        [                   THR_W-1:0] out_hd_near_mant,
    output signed [                    HE_W-1:0] out_hd_near_exp,
    output        [                  MANT_W-1:0] out_hd_cinv_mant,
    output signed [                    HE_W-1:0] out_hd_cinv_exp,
    output                                       out_hd_ill,
    output                                       out_hd_near
);

  `include "nkr_defs.vh"

  localparam LANE_W = 2 * MANT_W + EXP_W + AUX_W;
  localparam ENTRIES = N * (N + 1) / 2;
  localparam BODY_BEATS = (2 * ENTRIES + 4) / 5;
  localparam BEAT_CNT_W = $clog2(BODY_BEATS + 2);
  localparam integer BODY_LAST_I = BODY_BEATS - 1;
  localparam [BEAT_CNT_W-1:0] BODY_LAST = BODY_LAST_I[BEAT_CNT_W-1:0];
  localparam SQ = 16;
  localparam SQ_CNT_W = 5;
  localparam [SQ_CNT_W-1:0] SQ_ROOM = SQ - 5;
  localparam ADD_W = 58;
  localparam IDX_W = $clog2(N + 1);
  localparam [ADD_W-1:0] ONE_FIX = 1 << 10;
  localparam signed [ADD_W-1:0] ADD_ZERO = 0;
  localparam integer GRAM_W_I = NKR_GRAM_W;
  localparam [5:0] GRAM_BITS = GRAM_W_I[5:0];
  localparam integer N_I = N;
  localparam [4:0] N_K = N_I[4:0];
  localparam integer LAST_I = N - 1;
  localparam [IDX_W-1:0] N_IDX = N_I[IDX_W-1:0];
  localparam [ROW_W-1:0] LAST_ROW = LAST_I[ROW_W-1:0];

  // --------------------------------------------------------------------------
  // Bundle control
  // --------------------------------------------------------------------------
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_BODY = 3'd2;
  localparam [2:0] ST_FLUSH = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;

  reg [2:0] in_state_q;
  reg [NKR_GEN_W-1:0] in_gen_q;
  reg [NKR_BUNDLE_W-1:0] in_bundle_q;
  reg [NKR_SNAP_W-1:0] in_snap_q;
  reg [NKR_BF_W-1:0] in_flags_q;
  reg [4:0] in_keff_q;
  reg in_suppress_q;
  reg in_done_q;
  reg in_extra_q;
  reg [BEAT_CNT_W-1:0] in_beats_q;
  reg [2:0] in_flush_q;

  wire in_take = gram_inv_valid && inv_gram_ready;
  wire [NKR_BF_W-1:0] in_tag_flags = gram_inv_data[NKR_BT_FLAGS_LSB+:NKR_BF_W];
  wire in_tag_bad = in_tag_flags[NKR_BF_INVALID] || in_tag_flags[NKR_BF_INCOMPLETE];
  wire [NKR_SNAP_W-1:0] in_tag_snap = gram_inv_data[NKR_BT_SNAP_LSB+:NKR_SNAP_W];
  wire [4:0] in_tag_k = in_tag_snap[NKR_SNAP_K_LSB+:NKR_K_W];
  wire in_tag_take = (in_state_q == ST_IDLE) && in_take;
  // Body beats queue up while the noise variance is computed
  wire in_body_state = (in_state_q == ST_WAIT) || (in_state_q == ST_BODY);
  wire in_body_take = in_body_state && in_take;
  wire noise_done;

  // Scalar queue state, declared here for the ready term
  reg [SQ_CNT_W-1:0] sq_count_q;
  wire body_room = (sq_count_q <= SQ_ROOM);

  // After the last beat of a bundle nothing is taken until the state is idle
  assign inv_gram_ready = ((in_state_q == ST_IDLE) && rec_ready) ||
      (in_body_state && !in_done_q && (in_extra_q || body_room)) ||
      (in_state_q == ST_DRAIN);

  // Entry position of the next stage beat
  reg [ROW_W-1:0] pos_row_q;
  reg [IDX_W-1:0] pos_col_q;
  reg [GRP_W-1:0] pos_grp_q;
  reg pos_done_q;
  wire [IDX_W-1:0] pos_row_w = {{(IDX_W - ROW_W) {1'b0}}, pos_row_q};
  wire [IDX_W-1:0] pos_left = N_IDX - pos_col_q;
  wire [1:0] pos_take = (pos_left >= 3) ? 2'd3 : pos_left[1:0];
  wire [IDX_W-1:0] pos_take_w = {{(IDX_W - 2) {1'b0}}, pos_take};
  wire [2:0] pos_need = {pos_take, 1'b0};
  wire pos_have = (sq_count_q >= {{(SQ_CNT_W - 3) {1'b0}}, pos_need}) || in_done_q;
  wire pos_emit = en && (in_state_q == ST_BODY) && !pos_done_q && pos_have;
  wire pos_row_end = (pos_col_q + pos_take_w == N_IDX);
  wire pos_last = pos_row_end && (pos_row_q == LAST_ROW);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state_q    <= ST_IDLE;
      in_suppress_q <= 1'b0;
      in_done_q     <= 1'b0;
      in_extra_q    <= 1'b0;
      in_beats_q    <= {BEAT_CNT_W{1'b0}};
      in_flush_q    <= 3'd0;
      pos_row_q     <= {ROW_W{1'b0}};
      pos_col_q     <= {IDX_W{1'b0}};
      pos_grp_q     <= {GRP_W{1'b0}};
      pos_done_q    <= 1'b0;
      rec_valid     <= 1'b0;
      rec_skip      <= 1'b0;
      rec_suppress  <= 1'b0;
    end else begin
      rec_valid <= 1'b0;
      if (in_body_take) begin
        in_beats_q <= in_beats_q + 1'b1;
        if (gram_inv_last) begin
          in_done_q <= 1'b1;
          if (!in_extra_q && (in_beats_q != BODY_LAST)) in_suppress_q <= 1'b1;
        end else if (in_beats_q == BODY_LAST) begin
          in_extra_q    <= 1'b1;
          in_suppress_q <= 1'b1;
        end
      end
      case (in_state_q)
        ST_IDLE: begin
          if (in_take) begin
            in_suppress_q <= 1'b0;
            in_done_q     <= 1'b0;
            in_extra_q    <= 1'b0;
            in_beats_q    <= {BEAT_CNT_W{1'b0}};
            pos_row_q     <= {ROW_W{1'b0}};
            pos_col_q     <= {IDX_W{1'b0}};
            pos_grp_q     <= {GRP_W{1'b0}};
            pos_done_q    <= 1'b0;
            if (in_tag_bad || gram_inv_last) begin
              // Invalid, incomplete or without a body: a tag beat only
              if (gram_inv_last) begin
                rec_valid    <= 1'b1;
                rec_skip     <= 1'b1;
                rec_suppress <= 1'b0;
              end
              in_state_q <= gram_inv_last ? ST_IDLE : ST_DRAIN;
            end else begin
              in_state_q <= ST_WAIT;
            end
          end
        end
        ST_WAIT: if (noise_done) in_state_q <= ST_BODY;
        ST_BODY: begin
          if (pos_emit) begin
            if (pos_row_end) begin
              pos_row_q <= pos_row_q + 1'b1;
              pos_col_q <= pos_row_w + 1'b1;
              pos_grp_q <= {GRP_W{1'b0}};
            end else begin
              pos_col_q <= pos_col_q + pos_take_w;
              pos_grp_q <= pos_grp_q + 1'b1;
            end
            if (pos_last) pos_done_q <= 1'b1;
          end
          if (pos_done_q && in_done_q) begin
            in_state_q <= ST_FLUSH;
            in_flush_q <= 3'd0;
          end
        end
        ST_FLUSH: begin
          // The conversion pipeline empties while en runs
          if (en) in_flush_q <= in_flush_q + 1'b1;
          if (in_flush_q == 3'd3) begin
            rec_valid    <= 1'b1;
            rec_skip     <= 1'b0;
            rec_suppress <= in_suppress_q;
            in_state_q   <= ST_IDLE;
          end
        end
        ST_DRAIN: begin
          if (in_take && gram_inv_last) begin
            rec_valid    <= 1'b1;
            rec_skip     <= 1'b1;
            rec_suppress <= 1'b0;
            in_state_q   <= ST_IDLE;
          end
        end
        default: in_state_q <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (in_tag_take) begin
      in_gen_q    <= gram_inv_data[NKR_BT_GEN_LSB+:NKR_GEN_W];
      in_bundle_q <= gram_inv_data[NKR_BT_BUNDLE_LSB+:NKR_BUNDLE_W];
      in_snap_q   <= in_tag_snap;
      in_flags_q  <= in_tag_flags;
      in_keff_q   <= (in_tag_k > N_K) ? N_K : in_tag_k;
    end
  end

  always @(*) begin
    rec_flags = in_flags_q;
    if (rec_skip) rec_flags[NKR_BF_INVALID] = 1'b1;
  end

  assign rec_gen    = in_gen_q;
  assign rec_bundle = in_bundle_q;
  assign rec_snap   = in_snap_q;
  assign rec_keff   = in_keff_q;

  // --------------------------------------------------------------------------
  // Noise and pivot thresholds of the bundle
  // --------------------------------------------------------------------------
  wire [15:0] noise_code;
  wire [MANT_W-1:0] s_mant;
  wire signed [EXP_W-1:0] s_exp;
  wire s_zero;
  wire [MANT_W-1:0] ss_mant;
  wire signed [EXP_W-1:0] ss_exp;
  wire ss_zero;
  wire [ADD_W-1:0] s_add;

  nkr_inv_noise #(
      .MANT_W(MANT_W),
      .EXP_W (EXP_W),
      .THR_W (THR_W),
      .HE_W  (HE_W),
      .ADD_W (ADD_W),
      .RES_W (NKR_RESID_W)
  ) u_noise (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (in_tag_take && !in_tag_bad && !gram_inv_last),
      .resid          (gram_inv_data[NKR_BT_RESID_LSB+:NKR_RESID_W]),
      .dof            (gram_inv_data[NKR_BT_DOF_LSB+:NKR_DOF_W]),
      .scale_f        (in_tag_snap[NKR_SNAP_F_LSB+:3]),
      .zf             (in_tag_snap[NKR_SNAP_ZF_LSB]),
      .cfg_noise_floor(cfg_noise_floor),
      .cfg_zf_thresh  (cfg_zf_thresh),
      .cfg_mmse_thresh(cfg_mmse_thresh),
      .done           (noise_done),
      .noise          (noise_code),
      .s_mant         (s_mant),
      .s_exp          (s_exp),
      .s_zero         (s_zero),
      .ss_mant        (ss_mant),
      .ss_exp         (ss_exp),
      .ss_zero        (ss_zero),
      .s_add          (s_add),
      .clamp_mant     (out_hd_clamp_mant),
      .clamp_exp      (out_hd_clamp_exp),
      .clamp_pk       (out_hd_clamp_pk),
      .clamp_flag     (out_hd_clamp_flag),
      .near_en        (out_hd_near_en),
      .near_mant      (out_hd_near_mant),
      .near_exp       (out_hd_near_exp),
      .cinv_mant      (out_hd_cinv_mant),
      .cinv_exp       (out_hd_cinv_exp)
  );

  assign rec_noise   = rec_skip ? 16'd0 : noise_code;
  assign rec_s_mant  = s_mant;
  assign rec_s_exp   = s_exp;
  assign rec_s_zero  = s_zero;
  assign rec_ss_mant = ss_mant;
  assign rec_ss_exp  = ss_exp;
  assign rec_ss_zero = ss_zero;
  assign out_hd_zf   = in_snap_q[NKR_SNAP_ZF_LSB];
  assign out_hd_keff = in_keff_q;
  assign out_hd_ill  = 1'b0;
  assign out_hd_near = 1'b0;

  // --------------------------------------------------------------------------
  // Scalar queue, five scalars in per body beat, two per entry out
  // --------------------------------------------------------------------------
  reg signed [NKR_GRAM_W-1:0] sq_q[0:SQ-1];
  wire sq_push = in_body_take && !in_extra_q;
  wire [SQ_CNT_W-1:0] sq_pop = pos_emit ? {{(SQ_CNT_W - 3) {1'b0}}, pos_need} : {SQ_CNT_W{1'b0}};
  wire [SQ_CNT_W-1:0] sq_keep = (sq_pop > sq_count_q) ? {SQ_CNT_W{1'b0}} : sq_count_q - sq_pop;
  wire signed [31:0] sq_keep_w = $signed({{(32 - SQ_CNT_W) {1'b0}}, sq_keep});
  wire signed [31:0] sq_pop_w = $signed({{(32 - SQ_CNT_W) {1'b0}}, sq_pop});
  integer si;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_count_q <= {SQ_CNT_W{1'b0}};
    end else if (in_tag_take) begin
      sq_count_q <= {SQ_CNT_W{1'b0}};
    end else begin
      sq_count_q <= sq_keep + (sq_push ? 5'd5 : 5'd0);
    end
  end

  always @(posedge clk) begin
    for (si = 0; si < SQ; si = si + 1) begin
      if (si < sq_keep_w) begin
        sq_q[si] <= (si + sq_pop_w < SQ) ? sq_q[si+sq_pop_w] : {NKR_GRAM_W{1'b0}};
      end else if (sq_push && (si < sq_keep_w + 5)) begin
        sq_q[si] <= gram_inv_data[(si-sq_keep_w)*NKR_GRAM_W+:NKR_GRAM_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Conversion, cycle 1: regularization on the diagonal, padding
  // --------------------------------------------------------------------------
  reg signed [ADD_W-1:0] cv_re_c1[0:2];
  reg signed [ADD_W-1:0] cv_im_c1[0:2];
  reg [AUX_W-1:0] cv_aux_c1[0:2];
  reg cv_valid_c1;
  reg cv_first_c1;
  reg cv_last_c1;
  reg [ROW_W-1:0] cv_row_c1;
  reg [GRP_W-1:0] cv_grp_c1;
  reg [2:0] cv_lanes_c1;
  reg [5*N-1:0] cv_csh_q;
  wire [AUX_W-1:0] cv_pexp0;
  wire [5:0] cv_keff_w = {1'b0, in_keff_q};
  wire [5:0] cv_row_w = {{(6 - ROW_W) {1'b0}}, pos_row_q};
  wire cv_diag0 = (pos_col_q == pos_row_w);
  wire cv_pad0 = (cv_row_w >= cv_keff_w);

  genvar gl;
  generate
    for (gl = 0; gl < 3; gl = gl + 1) begin : g_cv
      localparam integer GL_I = gl;
      wire [IDX_W:0] lane_col = {1'b0, pos_col_q} + GL_I[IDX_W:0];
      wire signed [NKR_GRAM_W-1:0] lane_g_re = (gl < pos_take) && (2 * gl < $signed(
          {1'b0, sq_count_q}
      )) ? sq_q[2*gl] : {NKR_GRAM_W{1'b0}};
      wire signed [NKR_GRAM_W-1:0] lane_g_im = (gl < pos_take) && (2 * gl + 1 < $signed(
          {1'b0, sq_count_q}
      )) ? sq_q[2*gl+1] : {NKR_GRAM_W{1'b0}};
      wire lane_diag = (gl == 0) && cv_diag0;
      wire lane_pad = cv_pad0 || ({{(5 - IDX_W) {1'b0}}, lane_col} >= cv_keff_w);
      wire [5:0] lane_lead;
      wire lane_zero;

      nkr_lzc #(
          .WIDTH  (NKR_GRAM_W),
          .COUNT_W(6)
      ) u_lzc (
          .value(lane_g_re),
          .count(lane_lead),
          .zero (lane_zero)
      );

      wire [5:0] lane_bits = GRAM_BITS - lane_lead;

      // ceil of half the bit length, at most 22
      /* verilator lint_off UNUSEDSIGNAL */
      wire [5:0] lane_half = lane_bits + 6'd1;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [AUX_W-1:0] lane_pexp = (lane_g_re[NKR_GRAM_W-1] || lane_zero) ? {AUX_W{1'b0}} :
          lane_half[AUX_W:1];

      if (gl == 0) begin : g_pexp
        assign cv_pexp0 = lane_pexp;
      end
      wire signed [ADD_W-1:0] lane_g_fix_re = {
        {(ADD_W - NKR_GRAM_W - 10) {lane_g_re[NKR_GRAM_W-1]}}, lane_g_re, 10'd0
      };
      wire signed [ADD_W-1:0] lane_g_fix_im = {
        {(ADD_W - NKR_GRAM_W - 10) {lane_g_im[NKR_GRAM_W-1]}}, lane_g_im, 10'd0
      };

      always @(posedge clk) begin
        if (en) begin
          if (lane_pad) begin
            cv_re_c1[gl]  <= lane_diag ? $signed(ONE_FIX) : {ADD_W{1'b0}};
            cv_im_c1[gl]  <= {ADD_W{1'b0}};
            cv_aux_c1[gl] <= {AUX_W{1'b0}};
          end else begin
            cv_re_c1[gl]  <= lane_g_fix_re + (lane_diag ? $signed(s_add) : ADD_ZERO);
            cv_im_c1[gl]  <= lane_diag ? {ADD_W{1'b0}} : lane_g_fix_im;
            cv_aux_c1[gl] <= lane_diag ? lane_pexp : {AUX_W{1'b0}};
          end
        end
      end

    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv_valid_c1 <= 1'b0;
    end else if (en) begin
      cv_valid_c1 <= pos_emit;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      cv_first_c1 <= (pos_row_q == {ROW_W{1'b0}}) && (pos_col_q == {IDX_W{1'b0}});
      cv_last_c1  <= pos_last;
      cv_row_c1   <= pos_row_q;
      cv_grp_c1   <= pos_grp_q;
      cv_lanes_c1 <= (pos_take == 2'd3) ? 3'b111 : ((pos_take == 2'd2) ? 3'b011 : 3'b001);
    end
  end

  // Column shifts of the layers below K, from their diagonal entries
  always @(posedge clk) begin
    if (in_tag_take) begin
      cv_csh_q <= {(5 * N) {1'b0}};
    end else if (pos_emit && cv_diag0 && !cv_pad0) begin
      cv_csh_q[5*cv_row_w+:5] <= (cv_pexp0 >= 5'd17) ? 5'd0 : (5'd17 - cv_pexp0);
    end
  end

  assign rec_csh = cv_csh_q;

  // --------------------------------------------------------------------------
  // Conversion, cycles 2 and 3: normalize and round into the stream register
  // --------------------------------------------------------------------------
  wire signed [MANT_W-1:0] cv_re       [0:2];
  wire signed [MANT_W-1:0] cv_im       [0:2];
  wire signed [ EXP_W-1:0] cv_exp      [0:2];

  // A zero float is told by its mantissas
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     cv_zero     [0:2];
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [ AUX_W-1:0] cv_aux_c2   [0:2];
  reg                      cv_valid_c2;
  reg                      cv_first_c2;
  reg                      cv_last_c2;
  reg         [ ROW_W-1:0] cv_row_c2;
  reg         [ GRP_W-1:0] cv_grp_c2;
  reg         [       2:0] cv_lanes_c2;
  reg         [LANE_W-1:0] out_lane_q  [0:2];

  generate
    for (gl = 0; gl < 3; gl = gl + 1) begin : g_norm
      nkr_inv_norm #(
          .IN_W  (ADD_W),
          .MANT_W(MANT_W),
          .EIN_W (EXP_W + 2),
          .EXP_W (EXP_W)
      ) u_norm (
          .clk     (clk),
          .en      (en),
          .in_re   (cv_re_c1[gl]),
          .in_im   (cv_im_c1[gl]),
          .in_exp  (-12'sd10),
          .out_re  (cv_re[gl]),
          .out_im  (cv_im[gl]),
          .out_exp (cv_exp[gl]),
          .out_zero(cv_zero[gl])
      );

      always @(posedge clk) begin
        if (en) begin
          cv_aux_c2[gl]  <= cv_aux_c1[gl];
          out_lane_q[gl] <= {cv_aux_c2[gl], cv_exp[gl], cv_im[gl], cv_re[gl]};
        end
      end

      assign out_lanes[gl*LANE_W+:LANE_W] = out_lane_q[gl];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv_valid_c2 <= 1'b0;
      out_valid   <= 1'b0;
    end else if (en) begin
      cv_valid_c2 <= cv_valid_c1;
      out_valid   <= cv_valid_c2;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      cv_first_c2    <= cv_first_c1;
      cv_last_c2     <= cv_last_c1;
      cv_row_c2      <= cv_row_c1;
      cv_grp_c2      <= cv_grp_c1;
      cv_lanes_c2    <= cv_lanes_c1;
      out_first      <= cv_first_c2;
      out_last       <= cv_last_c2;
      out_row        <= cv_row_c2;
      out_grp        <= cv_grp_c2;
      out_lane_valid <= cv_lanes_c2;
    end
  end

endmodule
