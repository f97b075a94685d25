// ============================================================================
// nkr_inv_rows.v  Inverse capture, row exponents and mu rows
// ============================================================================
// Takes D from the last elimination step through an elastic FIFO whose fill
// stalls the whole pipeline, then passes over D once, one row a cycle, for
// the mu rounding and the squared row norms.

module nkr_inv_rows #(
    parameter N      = 16,
    parameter MANT_W = 24,
    parameter EXP_W  = 10,
    parameter AUX_W  = 5,
    parameter ROW_W  = 4,
    parameter GRP_W  = 3,
    parameter MU_W   = 20
) (
    input clk,
    input rst_n,

    // Pipeline advance, registered from the elastic FIFO fill
    output reg en,

    // Stream from the last elimination step
    input                                in_valid,
    input                                in_first,
    input                                in_last,
    input [                   ROW_W-1:0] in_row,
    input [                   GRP_W-1:0] in_grp,
    input [                         2:0] in_lane_valid,
    input [3*(2*MANT_W+EXP_W+AUX_W)-1:0] in_lanes,
    input                                in_hd_ill,
    input                                in_hd_near,

    // Bundle record at the head of the record FIFO
    input                      rec_valid,
    output                     rec_pop,
    input                      rec_skip,
    input                      rec_suppress,
    input         [      18:0] rec_gen,
    input         [       7:0] rec_bundle,
    input         [      43:0] rec_snap,
    input         [      15:0] rec_flags,
    input         [      15:0] rec_noise,
    input         [       4:0] rec_keff,
    input         [MANT_W-1:0] rec_s_mant,
    input  signed [ EXP_W-1:0] rec_s_exp,
    input                      rec_s_zero,
    input         [MANT_W-1:0] rec_ss_mant,
    input  signed [ EXP_W-1:0] rec_ss_exp,
    input                      rec_ss_zero,
    input         [   5*N-1:0] rec_csh,

    // Jobs to the emitter, in bundle order
    input         job_ready,
    output        job_valid,
    output        job_skip,
    output [18:0] job_gen,
    output [ 7:0] job_bundle,
    output [43:0] job_snap,
    output [15:0] job_flags,

    // Output buffer hand-over
    input             [       1:0] buf_free,
    output reg                     pass_start,
    output reg                     pass_buf,
    output reg        [      15:0] pass_flags,
    output reg        [       2:0] pass_inv_flags,
    output reg        [       4:0] pass_keff,
    output reg        [       2:0] pass_f,
    output reg                     pass_zf,
    output reg                     pass_suppress,
    output reg        [      18:0] pass_gen,
    output reg        [       7:0] pass_bundle,
    output reg        [      43:0] pass_snap,
    output reg        [      15:0] pass_noise,
    output reg        [MANT_W-1:0] pass_s_mant,
    output reg signed [ EXP_W-1:0] pass_s_exp,
    output reg                     pass_s_zero,
    output reg        [MANT_W-1:0] pass_ss_mant,
    output reg signed [ EXP_W-1:0] pass_ss_exp,
    output reg                     pass_ss_zero,
    output reg        [   5*N-1:0] pass_csh,

    // mu rows, one a cycle
    output reg                mu_valid,
    output reg [   ROW_W-1:0] mu_row,
    output reg [2*MU_W*N-1:0] mu_data,

    // Row values to the field pipeline, one row a cycle
    output reg                     row_valid,
    output reg        [ ROW_W-1:0] row_index,
    output reg                     row_used,
    output reg        [MANT_W-1:0] row_dll_mant,
    output reg signed [ EXP_W-1:0] row_dll_exp,
    output reg        [      40:0] row_sum,
    output reg signed [ EXP_W+1:0] row_emax,
    output reg        [       7:0] row_tsum
);

  localparam LANE_W = 2 * MANT_W + EXP_W + AUX_W;
  localparam FLT_W = 2 * MANT_W + EXP_W;
  localparam BEAT_W = 1 + 1 + ROW_W + GRP_W + 3 + 3 * LANE_W + 2;
  localparam EF_DEPTH = 8;
  localparam EF_ADDR_W = 3;
  localparam RE_W = EXP_W + 2;
  localparam signed [RE_W-1:0] RE_LOW = -(1 <<< (RE_W - 1));
  localparam SQ_W = 36;
  localparam [6:0] SQ_SH_CLEAR = SQ_W + 2;
  localparam VW = MANT_W + MU_W + 2;
  localparam signed [MU_W-1:0] MU_MAX = (1 <<< (MU_W - 1)) - 1;
  localparam signed [MANT_W+MU_W+1:0] VW_ZERO = 0;
  localparam signed [MANT_W+MU_W+1:0] VW_ONE = 1;
  localparam signed [MANT_W+MU_W+1:0] VW_MU_MAX = (1 <<< (MU_W - 1)) - 1;
  localparam integer LAST_I = N - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_I[ROW_W-1:0];
  localparam integer EF_ROOM_I = EF_DEPTH - 2;
  localparam [EF_ADDR_W+1:0] EF_ROOM = EF_ROOM_I[EF_ADDR_W+1:0];
  localparam integer R_OFS_I = MANT_W - 1 - MU_W;
  localparam signed [RE_W:0] R_OFS = R_OFS_I[RE_W:0];
  localparam signed [RE_W:0] R_EIGHTEEN = 18;

  function automatic signed [RE_W-1:0] sx_e;
    input signed [EXP_W-1:0] value;
    begin
      sx_e = {{(RE_W - EXP_W) {value[EXP_W-1]}}, value};
    end
  endfunction

  // Parameter check
  generate
    if (N < 2 || N > 16) begin : g_bad_n
      nkr_inv_rows_layers_out_of_range u_bad_n ();
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Elastic FIFO and the pipeline stall
  // --------------------------------------------------------------------------
  // The stall keeps two entries free, so a write always finds room
  /* verilator lint_off UNUSEDSIGNAL */
  wire               ef_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               ef_rd_valid;
  wire               ef_rd_ready;
  wire [ BEAT_W-1:0] ef_rd_data;
  wire [EF_ADDR_W:0] ef_count;
  wire               ef_write = en && in_valid;

  nkr_fifo #(
      .WIDTH (BEAT_W),
      .DEPTH (EF_DEPTH),
      .ADDR_W(EF_ADDR_W)
  ) u_elastic (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(ef_write),
      .wr_ready(ef_wr_ready),
      .wr_data({in_first, in_last, in_row, in_grp, in_lane_valid, in_lanes, in_hd_ill, in_hd_near}),
      .rd_valid(ef_rd_valid),
      .rd_ready(ef_rd_ready),
      .rd_data(ef_rd_data),
      .count(ef_count)
  );

  // Two free entries cover the write that a registered enable lets through
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en <= 1'b0;
    end else begin
      en <= ({1'b0, ef_count} + {{(EF_ADDR_W + 1) {1'b0}}, ef_write}) <= EF_ROOM;
    end
  end

  wire cap_first;
  wire cap_last;
  wire [ROW_W-1:0] cap_row;
  wire [GRP_W-1:0] cap_grp;
  wire [2:0] cap_lane_valid;
  wire [3*LANE_W-1:0] cap_lanes;
  wire cap_ill;
  wire cap_near;

  assign {cap_first, cap_last, cap_row, cap_grp, cap_lane_valid, cap_lanes, cap_ill, cap_near} =
      ef_rd_data;

  // --------------------------------------------------------------------------
  // Capture control
  // --------------------------------------------------------------------------
  localparam [2:0] CAP_IDLE = 3'd0;
  localparam [2:0] CAP_RUN = 3'd1;
  localparam [2:0] CAP_FULL = 3'd2;
  localparam [2:0] CAP_WAIT = 3'd3;
  localparam [2:0] CAP_PASS = 3'd4;
  localparam [2:0] CAP_DRAIN = 3'd5;

  reg [2:0] cap_state_q;
  reg [ROW_W-1:0] cap_pass_row_q;
  reg cap_buf_q;

  // Bundle context of the capture
  reg cx_suppress_q;
  reg [18:0] cx_gen_q;
  reg [7:0] cx_bundle_q;
  reg [43:0] cx_snap_q;
  reg [15:0] cx_flags_q;
  reg [15:0] cx_noise_q;
  reg [4:0] cx_keff_q;
  reg [MANT_W-1:0] cx_s_mant_q;
  reg signed [EXP_W-1:0] cx_s_exp_q;
  reg cx_s_zero_q;
  reg [MANT_W-1:0] cx_ss_mant_q;
  reg signed [EXP_W-1:0] cx_ss_exp_q;
  reg cx_ss_zero_q;
  reg [5*N-1:0] cx_csh_q;
  reg cx_ill_q;
  reg cx_near_q;
  reg cx_wsat_q;

  wire cap_start = (cap_state_q == CAP_IDLE) && rec_valid && !rec_skip && ef_rd_valid &&
      cap_first && job_ready;
  wire cap_skip = (cap_state_q == CAP_IDLE) && rec_valid && rec_skip && job_ready;
  wire cap_beat = ef_rd_valid && ((cap_state_q == CAP_RUN) || cap_start);
  wire cap_done = cap_beat && cap_last;

  assign rec_pop     = cap_start || cap_skip;
  assign ef_rd_ready = cap_beat;
  assign job_valid   = cap_start || cap_skip;
  assign job_skip    = rec_skip;
  assign job_gen     = rec_gen;
  assign job_bundle  = rec_bundle;
  assign job_snap    = rec_snap;
  assign job_flags   = rec_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_state_q    <= CAP_IDLE;
      cap_pass_row_q <= {ROW_W{1'b0}};
      cap_buf_q      <= 1'b0;
      pass_start     <= 1'b0;
    end else begin
      pass_start <= 1'b0;
      case (cap_state_q)
        CAP_IDLE:  if (cap_start) cap_state_q <= cap_done ? CAP_DRAIN : CAP_RUN;
        CAP_RUN:   if (cap_done) cap_state_q <= CAP_DRAIN;
        CAP_DRAIN: cap_state_q <= CAP_FULL;
        CAP_FULL:  cap_state_q <= CAP_WAIT;
        CAP_WAIT: begin
          if (buf_free[cap_buf_q]) begin
            cap_state_q    <= CAP_PASS;
            cap_pass_row_q <= {ROW_W{1'b0}};
            pass_start     <= 1'b1;
          end
        end
        CAP_PASS: begin
          cap_pass_row_q <= cap_pass_row_q + 1'b1;
          if (cap_pass_row_q == LAST_ROW) begin
            cap_state_q <= CAP_IDLE;
            cap_buf_q   <= !cap_buf_q;
          end
        end
        default:   cap_state_q <= CAP_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (cap_start) begin
      cx_suppress_q <= rec_suppress;
      cx_gen_q      <= rec_gen;
      cx_bundle_q   <= rec_bundle;
      cx_snap_q     <= rec_snap;
      cx_flags_q    <= rec_flags;
      cx_noise_q    <= rec_noise;
      cx_keff_q     <= rec_keff;
      cx_s_mant_q   <= rec_s_mant;
      cx_s_exp_q    <= rec_s_exp;
      cx_s_zero_q   <= rec_s_zero;
      cx_ss_mant_q  <= rec_ss_mant;
      cx_ss_exp_q   <= rec_ss_exp;
      cx_ss_zero_q  <= rec_ss_zero;
      cx_csh_q      <= rec_csh;
      cx_ill_q      <= cap_ill;
      cx_near_q     <= cap_near;
    end
  end

  // --------------------------------------------------------------------------
  // Capture entries, negated so that the buffer holds D = -T
  // --------------------------------------------------------------------------
  wire [FLT_W-1:0] cap_entry[0:2];
  wire [3*AUX_W-1:0] unused_cap_aux;

  genvar gw;
  generate
    for (gw = 0; gw < 3; gw = gw + 1) begin : g_entry
      assign cap_entry[gw] = {
        cap_lanes[gw*LANE_W+2*MANT_W+:EXP_W],
        -cap_lanes[gw*LANE_W+MANT_W+:MANT_W],
        -cap_lanes[gw*LANE_W+:MANT_W]
      };
      assign unused_cap_aux[gw*AUX_W+:AUX_W] = cap_lanes[gw*LANE_W+FLT_W+:AUX_W];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Row maxima of e - c_j and of e, over the nonzero entries below K
  // --------------------------------------------------------------------------
  reg signed [RE_W-1:0] rmax_q[0:N-1];
  reg signed [RE_W-1:0] emax_q[0:N-1];
  wire [5*N-1:0] cap_csh = cap_start ? rec_csh : cx_csh_q;
  wire [4:0] cap_keff = cap_start ? rec_keff : cx_keff_q;
  wire [4:0] cap_row_w = {{(5 - ROW_W) {1'b0}}, cap_row};
  wire cap_keff_row = (cap_row_w < cap_keff);

  wire signed [RE_W-1:0] cap_e[0:2];
  wire [4:0] cap_col[0:2];
  wire cap_on[0:2];
  wire signed [RE_W-1:0] cap_rc_row[0:2];
  wire signed [RE_W-1:0] cap_rc_col[0:2];

  genvar gl;
  generate
    for (gl = 0; gl < 3; gl = gl + 1) begin : g_lane
      localparam integer GL_I = gl;
      wire [FLT_W-1:0] lane = cap_lanes[gl*LANE_W+:FLT_W];
      wire lane_zero = (lane[MANT_W-1:0] == {MANT_W{1'b0}}) &&
          (lane[MANT_W+:MANT_W] == {MANT_W{1'b0}});
      assign cap_col[gl] = cap_row_w + 5'd3 * {{(5 - GRP_W) {1'b0}}, cap_grp} + GL_I[4:0];
      assign cap_e[gl] = sx_e(lane[2*MANT_W+:EXP_W]);
      assign cap_on[gl] = cap_beat && cap_lane_valid[gl] && !lane_zero && cap_keff_row &&
          (cap_col[gl] < cap_keff);
      assign cap_rc_row[gl] = cap_e[gl] - $signed({{(RE_W - 5) {1'b0}}, cap_csh[5*cap_col[gl]+:5]});
      assign cap_rc_col[gl] = cap_e[gl] - $signed({{(RE_W - 5) {1'b0}}, cap_csh[5*cap_row_w+:5]});
    end
  endgenerate

  // --------------------------------------------------------------------------
  // D buffer
  // --------------------------------------------------------------------------
  // A row is read one cycle ahead of its pass cycle, so the RAM latency
  // leaves the pass timing as it was.
  wire               dbuf_rd_en = ((cap_state_q == CAP_WAIT) && buf_free[cap_buf_q]) ||
      ((cap_state_q == CAP_PASS) && (cap_pass_row_q != LAST_ROW));
  wire [ROW_W-1:0] dbuf_rd_row = (cap_state_q == CAP_PASS) ? cap_pass_row_q + 1'b1 : {ROW_W{1'b0}};
  wire [N*FLT_W-1:0] dbuf_row;

  nkr_inv_dbuf #(
      .N    (N),
      .ROW_W(ROW_W),
      .FLT_W(FLT_W)
  ) u_dbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_lane_valid(cap_lane_valid & {3{cap_beat}}),
      .wr_row       (cap_row),
      .wr_col       ({cap_col[2], cap_col[1], cap_col[0]}),
      .wr_entry     ({cap_entry[2], cap_entry[1], cap_entry[0]}),
      .rd_en        (dbuf_rd_en),
      .rd_row       (dbuf_rd_row),
      .rd_data      (dbuf_row)
  );

  function automatic signed [RE_W-1:0] max2;
    input signed [RE_W-1:0] a;
    input signed [RE_W-1:0] b;
    begin
      max2 = (a > b) ? a : b;
    end
  endfunction

  // The beat's lane values are registered ahead of the compare tree, because
  // the FIFO read and the maxima do not fit one cycle together.
  reg mx_beat_q;
  reg mx_first_q;
  reg [ROW_W-1:0] mx_row_q;
  reg [2:0] mx_on_q;
  reg [4:0] mx_col_q[0:2];
  reg signed [RE_W-1:0] mx_e_q[0:2];
  reg signed [RE_W-1:0] mx_rc_row_q[0:2];
  reg signed [RE_W-1:0] mx_rc_col_q[0:2];
  integer mx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mx_beat_q <= 1'b0;
    end else begin
      mx_beat_q <= cap_beat;
    end
  end

  always @(posedge clk) begin
    if (cap_beat) begin
      mx_first_q <= cap_start;
      mx_row_q   <= cap_row;
      for (mx = 0; mx < 3; mx = mx + 1) begin
        mx_on_q[mx]     <= cap_on[mx];
        mx_col_q[mx]    <= cap_col[mx];
        mx_e_q[mx]      <= cap_e[mx];
        mx_rc_row_q[mx] <= cap_rc_row[mx];
        mx_rc_col_q[mx] <= cap_rc_col[mx];
      end
    end
  end

  genvar gr;

  generate
    for (gr = 0; gr < N; gr = gr + 1) begin : g_rmax
      reg signed [RE_W-1:0] cand_r;
      reg signed [RE_W-1:0] cand_e;
      integer k;

      always @(*) begin
        cand_r = mx_first_q ? RE_LOW : rmax_q[gr];
        cand_e = mx_first_q ? RE_LOW : emax_q[gr];
        for (k = 0; k < 3; k = k + 1) begin
          if (mx_on_q[k] && (mx_row_q == gr)) begin
            cand_r = max2(cand_r, mx_rc_row_q[k]);
            cand_e = max2(cand_e, mx_e_q[k]);
          end else if (mx_on_q[k] && (mx_col_q[k] == gr)) begin
            cand_r = max2(cand_r, mx_rc_col_q[k]);
            cand_e = max2(cand_e, mx_e_q[k]);
          end
        end
      end

      always @(posedge clk) begin
        if (mx_beat_q) begin
          rmax_q[gr] <= cand_r;
          emax_q[gr] <= cand_e;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Row exponents and shift totals, once D is complete
  // --------------------------------------------------------------------------
  reg signed [RE_W:0] rexp_q[0:N-1];
  reg [7:0] tsum_q[0:N-1];
  wire [2:0] cx_f = cx_snap_q[13:11];
  reg [N-1:0] cap_wsat_row;
  integer tr;
  integer tw;

  wire signed [RE_W:0] cx_f_ext = $signed({{(RE_W - 2) {1'b0}}, cx_f});
  wire signed [31:0] cx_keff_w = $signed({27'd0, cx_keff_q});
  reg signed [RE_W:0] cap_rexp[0:N-1];

  // Shift totals are below 256, the row exponent decides them
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [RE_W:0] cap_tsum[0:N-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    for (tr = 0; tr < N; tr = tr + 1) begin
      cap_rexp[tr] = $signed({rmax_q[tr][RE_W-1], rmax_q[tr]}) + R_OFS;
      cap_tsum[tr] = -(cap_rexp[tr] + cx_f_ext + R_EIGHTEEN);
      cap_wsat_row[tr] = (tr < cx_keff_w) && (cap_tsum[tr] < 0);
    end
  end

  always @(posedge clk) begin
    if (cap_state_q == CAP_FULL) begin
      for (tw = 0; tw < N; tw = tw + 1) begin
        if (cap_wsat_row[tw]) begin
          rexp_q[tw] <= -(cx_f_ext + R_EIGHTEEN);
          tsum_q[tw] <= 8'd0;
        end else begin
          rexp_q[tw] <= cap_rexp[tw];
          tsum_q[tw] <= cap_tsum[tw][7:0];
        end
      end
      cx_wsat_q <= |cap_wsat_row;
    end
  end

  // Bundle facts handed to the buffer at the start of the pass
  always @(posedge clk) begin
    if ((cap_state_q == CAP_WAIT) && buf_free[cap_buf_q]) begin
      pass_buf       <= cap_buf_q;
      pass_flags     <= cx_flags_q;
      pass_inv_flags <= {cx_wsat_q, cx_near_q, cx_ill_q};
      pass_keff      <= cx_keff_q;
      pass_f         <= cx_f;
      pass_zf        <= cx_snap_q[14];
      pass_suppress  <= cx_suppress_q;
      pass_gen       <= cx_gen_q;
      pass_bundle    <= cx_bundle_q;
      pass_snap      <= cx_snap_q;
      pass_noise     <= cx_noise_q;
      pass_s_mant    <= cx_s_mant_q;
      pass_s_exp     <= cx_s_exp_q;
      pass_s_zero    <= cx_s_zero_q;
      pass_ss_mant   <= cx_ss_mant_q;
      pass_ss_exp    <= cx_ss_exp_q;
      pass_ss_zero   <= cx_ss_zero_q;
      pass_csh       <= cx_csh_q;
    end
  end

  // --------------------------------------------------------------------------
  // Row pass, cycle 0: gather row l with its mirror, shift amounts
  // --------------------------------------------------------------------------
  wire pass_on = (cap_state_q == CAP_PASS);
  wire [ROW_W-1:0] pr_row = cap_pass_row_q;
  wire [4:0] pr_row_w = {{(5 - ROW_W) {1'b0}}, pr_row};
  wire pr_row_used = (pr_row_w < cx_keff_q);
  wire signed [RE_W:0] pr_rexp = rexp_q[pr_row];
  wire signed [RE_W-1:0] pr_emax = emax_q[pr_row];

  // Per lane: mu in three cycles, the squared magnitude in four
  wire signed [MU_W-1:0] pr_mu_re[0:N-1];
  wire signed [MU_W-1:0] pr_mu_im[0:N-1];
  wire [SQ_W+1:0] pr_sq[0:N-1];

  genvar gj;
  generate
    for (gj = 0; gj < N; gj = gj + 1) begin : g_col
      wire [FLT_W-1:0] col_d = dbuf_row[FLT_W*gj+:FLT_W];

      wire signed [MANT_W-1:0] d_re = col_d[MANT_W-1:0];
      wire signed [MANT_W-1:0] d_im_raw = col_d[MANT_W+:MANT_W];
      wire signed [EXP_W-1:0] d_exp = col_d[2*MANT_W+:EXP_W];
      localparam integer GJ_I = gj;
      wire d_on = pr_row_used && (GJ_I[4:0] < cx_keff_q) && ((|d_re) || (|d_im_raw));
      wire signed [MANT_W-1:0] d_im = (GJ_I[4:0] < pr_row_w) ? -d_im_raw : d_im_raw;
      wire signed [RE_W+1:0] d_exp_w = {{(RE_W + 2 - EXP_W) {d_exp[EXP_W-1]}}, d_exp};
      wire signed [RE_W+1:0] d_sh = $signed(
          {pr_rexp[RE_W], pr_rexp}
      ) + $signed(
          {{(RE_W - 3) {1'b0}}, cx_csh_q[5*gj+:5]}
      ) - d_exp_w;
      wire signed [RE_W+1:0] d_sq_sh = ($signed({{2{pr_emax[RE_W-1]}}, pr_emax}) - d_exp_w) <<< 1;

      // A shift past the width of the sum clears the squares in cycle 1, so
      // the shifter of cycle 2 takes only the even amounts below it
      wire [6:0] d_sq_sat = (d_sq_sh > 63) ? 7'd63 : d_sq_sh[6:0];

      // Cycle 1: shift ahead of the rounding bit, squares of the top 18 bits
      reg signed [VW-1:0] mu_re_c2;
      reg signed [VW-1:0] mu_im_c2;
      reg mu_sat_c2;
      reg [SQ_W-1:0] sq_re_c2;
      reg [SQ_W-1:0] sq_im_c2;
      reg [4:0] sq_half_c2;
      reg signed [MANT_W-1:0] c1_re;
      reg signed [MANT_W-1:0] c1_im;
      reg signed [RE_W+1:0] c1_sh;
      reg c1_on;
      reg [4:0] c1_sq_half;
      reg c1_sq_zero;

      always @(posedge clk) begin
        if (pass_on) begin
          c1_re    <= d_re;
          c1_im    <= d_im;
          c1_sh    <= d_sh;
          c1_on    <= d_on;
          c1_sq_half <= d_sq_sat[5:1];
          c1_sq_zero <= (d_sq_sat >= SQ_SH_CLEAR);
        end
      end

      wire signed [17:0] c1_a = c1_re[MANT_W-1-:18];
      wire signed [17:0] c1_b = c1_im[MANT_W-1-:18];
      wire c1_left = (c1_sh < 1);
      wire signed [RE_W+1:0] c1_lsh = 1 - c1_sh;
      wire signed [RE_W+1:0] c1_rsh = c1_sh - 1;
      wire c1_big = c1_left && (c1_lsh > MU_W + 1);
      wire [6:0] c1_rs = (c1_rsh > MANT_W) ? MANT_W : c1_rsh[6:0];
      wire signed [VW-1:0] c1_re_ext = {{(VW - MANT_W) {c1_re[MANT_W-1]}}, c1_re};
      wire signed [VW-1:0] c1_im_ext = {{(VW - MANT_W) {c1_im[MANT_W-1]}}, c1_im};
      wire signed [SQ_W-1:0] c1_a2 = c1_a * c1_a;
      wire signed [SQ_W-1:0] c1_b2 = c1_b * c1_b;

      always @(posedge clk) begin
        mu_re_c2  <= !c1_on ? VW_ZERO : (c1_big ? c1_re_ext : (c1_left ?
            (c1_re_ext <<< c1_lsh[5:0]) : (c1_re_ext >>> c1_rs)));
        mu_im_c2  <= !c1_on ? VW_ZERO : (c1_big ? c1_im_ext : (c1_left ?
            (c1_im_ext <<< c1_lsh[5:0]) : (c1_im_ext >>> c1_rs)));
        mu_sat_c2 <= c1_on && c1_big;
        sq_re_c2 <= (c1_on && !c1_sq_zero) ? c1_a2 : {SQ_W{1'b0}};
        sq_im_c2 <= (c1_on && !c1_sq_zero) ? c1_b2 : {SQ_W{1'b0}};
        sq_half_c2 <= c1_sq_half;
      end

      // Cycle 2: round half up and saturate, sum of squares shifted
      wire signed [VW-1:0] mu_re_inc = mu_re_c2 + VW_ONE;
      wire signed [VW-1:0] mu_im_inc = mu_im_c2 + VW_ONE;
      wire signed [VW-1:0] mu_re_rnd = mu_re_inc >>> 1;
      wire signed [VW-1:0] mu_im_rnd = mu_im_inc >>> 1;
      wire signed [MU_W-1:0] mu_re_sat = (mu_re_rnd > VW_MU_MAX) ? MU_MAX :
          ((mu_re_rnd < -VW_MU_MAX) ? -MU_MAX : mu_re_rnd[MU_W-1:0]);
      wire signed [MU_W-1:0] mu_im_sat = (mu_im_rnd > VW_MU_MAX) ? MU_MAX :
          ((mu_im_rnd < -VW_MU_MAX) ? -MU_MAX : mu_im_rnd[MU_W-1:0]);

      // A saturated left shift keeps the sign of a nonzero component
      assign pr_mu_re[gj] = !mu_sat_c2 ? mu_re_sat : ((mu_re_c2 == 0) ? {MU_W{1'b0}} :
          (mu_re_c2[VW-1] ? -MU_MAX : MU_MAX));
      assign pr_mu_im[gj] = !mu_sat_c2 ? mu_im_sat : ((mu_im_c2 == 0) ? {MU_W{1'b0}} :
          (mu_im_c2[VW-1] ? -MU_MAX : MU_MAX));

      reg [SQ_W+1:0] sq_c3;

      always @(posedge clk) begin
        sq_c3 <= ({2'b00, sq_re_c2} + {2'b00, sq_im_c2}) >> {sq_half_c2, 1'b0};
      end

      assign pr_sq[gj] = sq_c3;
    end
  endgenerate

  // Row facts beside the lanes
  reg [3:0] pr_valid_q;
  reg [ROW_W-1:0] pr_row_q[0:3];
  reg pr_used_q[0:3];
  reg signed [RE_W-1:0] pr_emax_q[0:3];
  reg [7:0] pr_tsum_q[0:3];
  reg [MANT_W-1:0] pr_dll_mant_q[0:3];
  reg signed [EXP_W-1:0] pr_dll_exp_q[0:3];
  // The diagonal is real
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FLT_W-1:0] pr_dll = dbuf_row[FLT_W*pr_row+:FLT_W];
  /* verilator lint_on UNUSEDSIGNAL */
  integer pk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_valid_q <= 4'd0;
    end else begin
      pr_valid_q <= {pr_valid_q[2:0], pass_on};
    end
  end

  always @(posedge clk) begin
    pr_row_q[0]      <= pr_row;
    pr_used_q[0]     <= pr_row_used;
    pr_emax_q[0]     <= pr_emax;
    pr_tsum_q[0]     <= tsum_q[pr_row];
    pr_dll_mant_q[0] <= pr_dll[MANT_W-1:0];
    pr_dll_exp_q[0]  <= pr_dll[2*MANT_W+:EXP_W];
    for (pk = 1; pk < 4; pk = pk + 1) begin
      pr_row_q[pk]      <= pr_row_q[pk-1];
      pr_used_q[pk]     <= pr_used_q[pk-1];
      pr_emax_q[pk]     <= pr_emax_q[pk-1];
      pr_tsum_q[pk]     <= pr_tsum_q[pk-1];
      pr_dll_mant_q[pk] <= pr_dll_mant_q[pk-1];
      pr_dll_exp_q[pk]  <= pr_dll_exp_q[pk-1];
    end
  end

  // mu row out after cycle 2
  integer mj;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mu_valid <= 1'b0;
    end else begin
      mu_valid <= pr_valid_q[1];
    end
  end

  always @(posedge clk) begin
    mu_row <= pr_row_q[1];
    for (mj = 0; mj < N; mj = mj + 1) begin
      mu_data[2*MU_W*mj+:2*MU_W] <= {pr_mu_im[mj], pr_mu_re[mj]};
    end
  end

  // --------------------------------------------------------------------------
  // Sum of the squares, two halves then the total
  // --------------------------------------------------------------------------
  reg [40:0] ps_lo_c4;
  reg [40:0] ps_hi_c4;
  reg [40:0] ps_lo;
  reg [40:0] ps_hi;
  integer ps;

  always @(*) begin
    ps_lo = 41'd0;
    ps_hi = 41'd0;
    for (ps = 0; ps < N; ps = ps + 1) begin
      if (ps < N / 2) ps_lo = ps_lo + {3'd0, pr_sq[ps]};
      else ps_hi = ps_hi + {3'd0, pr_sq[ps]};
    end
  end

  always @(posedge clk) begin
    ps_lo_c4 <= ps_lo;
    ps_hi_c4 <= ps_hi;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= pr_valid_q[3];
    end
  end

  always @(posedge clk) begin
    row_index    <= pr_row_q[3];
    row_used     <= pr_used_q[3];
    row_dll_mant <= pr_dll_mant_q[3];
    row_dll_exp  <= pr_dll_exp_q[3];
    row_sum      <= ps_lo_c4 + ps_hi_c4;
    row_emax     <= pr_emax_q[3];
    row_tsum     <= pr_tsum_q[3];
  end

endmodule
