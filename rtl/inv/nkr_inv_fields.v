// ============================================================================
// nkr_inv_fields.v  Row fields: shifts, DL normalization, bias and SINR
// ============================================================================
// One row a cycle. Row values are registered on entry as cycle 0, beside the
// partial products of the two wide multiplies, and the fields are registered
// at the end of cycle 14. A name ending in _cN is valid in cycle N. The bundle
// values are held by the caller for the whole pass.

module nkr_inv_fields #(
    parameter N      = 16,
    parameter MANT_W = 24,
    parameter EXP_W  = 10,
    parameter ROW_W  = 4
) (
    input clk,
    input rst_n,

    // Bundle values
    input        [       2:0] scale_f,
    input                     zf,
    input        [MANT_W-1:0] s_mant,
    input signed [ EXP_W-1:0] s_exp,
    input                     s_zero,
    input        [MANT_W-1:0] ss_mant,
    input signed [ EXP_W-1:0] ss_exp,
    input                     ss_zero,
    input        [   5*N-1:0] csh,

    // Row values
    input                     row_valid,
    input        [ ROW_W-1:0] row_index,
    input                     row_used,
    input        [MANT_W-1:0] row_dll_mant,
    input signed [ EXP_W-1:0] row_dll_exp,
    input        [      40:0] row_sum,
    input signed [ EXP_W+1:0] row_emax,
    input        [       7:0] row_tsum,

    // Fields of the row
    output reg             fld_valid,
    output reg [ROW_W-1:0] fld_row,
    output reg [      4:0] fld_csh,
    output reg [      6:0] fld_gsh,
    output reg [      5:0] fld_wsh,
    output reg [     23:0] fld_beta,
    output reg [     23:0] fld_bias,
    output reg [     15:0] fld_sinr
);

  localparam DEPTH = 14;
  localparam EW = EXP_W + 4;
  localparam W = MANT_W;
  localparam [W-1:0] MANT_GUARD = {2'b01, {(W - 2) {1'b0}}};
  localparam integer W_I = W;
  localparam integer SQ_OFS_I = W - 18;
  localparam integer LAM_OFS_I = W - 2;
  localparam integer BT_OFS_I = W - 3;
  localparam integer BT_EY_I = -(W + 34) - 18;
  localparam signed [EW-1:0] C_W = W_I[EW-1:0];
  localparam signed [EW-1:0] C_SQ_OFS = SQ_OFS_I[EW-1:0];
  localparam signed [EW-1:0] C_LAM_OFS = LAM_OFS_I[EW-1:0];
  localparam signed [EW-1:0] C_BT_OFS = BT_OFS_I[EW-1:0];
  localparam signed [EW+1:0] C_BT_EY = BT_EY_I[EW+1:0];

  // Sign extension of the exponent fields to the working width
  function automatic signed [EW-1:0] sx;
    input signed [EXP_W-1:0] value;
    begin
      sx = {{(EW - EXP_W) {value[EXP_W-1]}}, value};
    end
  endfunction

  function automatic signed [EW-1:0] sx_row;
    input signed [EXP_W+1:0] value;
    begin
      sx_row = {{(EW - EXP_W - 2) {value[EXP_W+1]}}, value};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Entry register and the partial products of s * sum and sigma^2 * D_ll
  // --------------------------------------------------------------------------
  // Neither 41x24 nor 24x24 fits one cycle, so each multiply is split at
  // HALF_W of its bundle operand and the halves are added in cycle 0.
  localparam HALF_W = W / 2;

  reg row_valid_c0;
  reg [ROW_W-1:0] row_index_c0;
  reg row_used_c0;
  reg [W-1:0] row_dll_mant_c0;
  reg signed [EXP_W-1:0] row_dll_exp_c0;
  reg signed [EXP_W+1:0] row_emax_c0;
  reg [7:0] row_tsum_c0;
  reg [40+HALF_W:0] nl_pl_c0;
  reg [40+W-HALF_W:0] nl_ph_c0;
  reg [W+HALF_W-1:0] tt_pl_c0;
  reg [2*W-HALF_W-1:0] tt_ph_c0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_c0 <= 1'b0;
    end else begin
      row_valid_c0 <= row_valid;
    end
  end

  always @(posedge clk) begin
    row_index_c0    <= row_index;
    row_used_c0     <= row_used;
    row_dll_mant_c0 <= row_dll_mant;
    row_dll_exp_c0  <= row_dll_exp;
    row_emax_c0     <= row_emax;
    row_tsum_c0     <= row_tsum;
    nl_pl_c0        <= row_sum * s_mant[HALF_W-1:0];
    nl_ph_c0        <= row_sum * s_mant[W-1:HALF_W];
    tt_pl_c0        <= row_dll_mant * ss_mant[HALF_W-1:0];
    tt_ph_c0        <= row_dll_mant * ss_mant[W-1:HALF_W];
  end

  // --------------------------------------------------------------------------
  // Row facts down the pipeline, index c holds the row in cycle c
  // --------------------------------------------------------------------------
  reg [DEPTH:0] fp_valid;
  reg [ROW_W-1:0] fp_row[0:DEPTH];
  reg fp_used[0:DEPTH];
  reg [W-1:0] fp_dm[0:DEPTH];
  reg signed [EXP_W-1:0] fp_de[0:DEPTH];
  reg [7:0] fp_tsum[0:DEPTH];
  integer fi;

  always @(*) begin
    fp_valid[0] = row_valid_c0;
    fp_row[0]   = row_index_c0;
    fp_used[0]  = row_used_c0;
    fp_dm[0]    = row_dll_mant_c0;
    fp_de[0]    = row_dll_exp_c0;
    fp_tsum[0]  = row_tsum_c0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_valid[DEPTH:1] <= {DEPTH{1'b0}};
    end else begin
      fp_valid[DEPTH:1] <= fp_valid[DEPTH-1:0];
    end
  end

  always @(posedge clk) begin
    for (fi = 1; fi <= DEPTH; fi = fi + 1) begin
      fp_row[fi]  <= fp_row[fi-1];
      fp_used[fi] <= fp_used[fi-1];
      fp_dm[fi]   <= fp_dm[fi-1];
      fp_de[fi]   <= fp_de[fi-1];
      fp_tsum[fi] <= fp_tsum[fi-1];
    end
  end

  // --------------------------------------------------------------------------
  // n_l = D_ll - s * sum_j |D_lj|^2 for MMSE, D_ll for ZF, in cycle 8
  // --------------------------------------------------------------------------
  reg [65:0] nl_p_c1;
  reg signed [EW-1:0] nl_pe_c1;

  always @(posedge clk) begin
    nl_p_c1  <= {nl_ph_c0, {HALF_W{1'b0}}} + {{(W - HALF_W) {1'b0}}, nl_pl_c0};
    nl_pe_c1 <= sx(s_exp) + ((sx_row(row_emax_c0) + C_SQ_OFS) <<< 1);
  end

  wire signed [W-1:0] nl_s_re;
  wire signed [W-1:0] nl_s_im_unused;
  wire signed [EXP_W-1:0] nl_s_exp;
  wire nl_s_zero;

  nkr_inv_norm #(
      .IN_W  (67),
      .MANT_W(W),
      .EIN_W (EW),
      .EXP_W (EXP_W)
  ) u_norm_s (
      .clk     (clk),
      .en      (1'b1),
      .in_re   ({1'b0, nl_p_c1}),
      .in_im   (67'd0),
      .in_exp  (nl_pe_c1),
      .out_re  (nl_s_re),
      .out_im  (nl_s_im_unused),
      .out_exp (nl_s_exp),
      .out_zero(nl_s_zero)
  );

  reg [W-1:0] nl_sm_c3;
  reg signed [EXP_W-1:0] nl_se_c3;
  reg nl_sz_c3;

  always @(posedge clk) begin
    nl_sm_c3 <= nl_s_re;
    nl_se_c3 <= nl_s_exp;
    nl_sz_c3 <= nl_s_zero || s_zero;
  end

  // s * sum aligned to the grid of D_ll * 2^-W
  wire signed [EW-1:0] nl_k = sx(nl_se_c3) - sx(fp_de[3]) + C_W;
  wire [2*W:0] nl_sm_ext = {{(W + 1) {1'b0}}, nl_sm_c3};
  wire [2*W:0] nl_y = nl_sz_c3 ? {(2 * W + 1) {1'b0}} : ((nl_k >= 0) ?
      (nl_sm_ext << ((nl_k > W) ? W : nl_k)) : (nl_sm_ext >> ((-nl_k > 63) ? 63 : -nl_k)));

  reg [2*W:0] nl_y_c4;
  reg signed [2*W+2:0] nl_x_c5;
  reg signed [2*W+2:0] nl_x_c6;

  always @(posedge clk) begin
    nl_y_c4 <= nl_y;
    nl_x_c5 <= $signed({3'b000, fp_dm[4], {W{1'b0}}}) - $signed({2'b00, nl_y_c4});
  end

  // Floor D_ll * 2^-13 above the rounding of the sum
  wire signed [2*W+2:0] nl_floor = $signed({16'd0, fp_dm[5], {(W - 13) {1'b0}}});

  always @(posedge clk) begin
    nl_x_c6 <= (nl_x_c5 < nl_floor) ? nl_floor : nl_x_c5;
  end

  wire signed [W-1:0] nl_n_re;
  wire signed [W-1:0] nl_n_im_unused;
  wire signed [EXP_W-1:0] nl_n_exp;

  // n_l is never zero, it is floored at D_ll * 2^-13
  /* verilator lint_off UNUSEDSIGNAL */
  wire nl_n_zero;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [EW-1:0] nl_n_exp_in = sx(fp_de[6]) - C_W;

  nkr_inv_norm #(
      .IN_W  (2 * W + 3),
      .MANT_W(W),
      .EIN_W (EW),
      .EXP_W (EXP_W)
  ) u_norm_n (
      .clk     (clk),
      .en      (1'b1),
      .in_re   (nl_x_c6),
      .in_im   ({(2 * W + 3) {1'b0}}),
      .in_exp  (nl_n_exp_in),
      .out_re  (nl_n_re),
      .out_im  (nl_n_im_unused),
      .out_exp (nl_n_exp),
      .out_zero(nl_n_zero)
  );

  reg [W-1:0] nl_nm_c8;
  reg signed [EXP_W-1:0] nl_ne_c8;

  always @(posedge clk) begin
    nl_nm_c8 <= zf ? fp_dm[7] : nl_n_re;
    nl_ne_c8 <= zf ? fp_de[7] : nl_n_exp;
  end

  // --------------------------------------------------------------------------
  // Shifts, computed in cycle 8
  // --------------------------------------------------------------------------
  wire signed [EW-1:0] sh_lam = sx(nl_ne_c8) + C_LAM_OFS;
  wire signed [EW-1:0] sh_two_f = $signed({{(EW - 4) {1'b0}}, scale_f, 1'b0});
  wire signed [EW-1:0] sh_w_raw = (-sh_two_f - sh_lam - 4) >>> 1;
  wire signed [EW-1:0] sh_w_clip = (sh_w_raw < 0) ? 0 : ((sh_w_raw > 63) ? 63 : sh_w_raw);
  wire signed [EW-1:0] sh_tsum = $signed({{(EW - 8) {1'b0}}, fp_tsum[8]});

  // The clipped shift is at most 63
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [EW-1:0] sh_w_full = (sh_w_clip > sh_tsum) ? sh_tsum : sh_w_clip;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] sh_w = sh_w_full[7:0];
  wire [7:0] sh_g = fp_tsum[8] - sh_w;

  reg [5:0] sh_wsh_c9;
  reg [6:0] sh_gsh_c9;

  always @(posedge clk) begin
    sh_wsh_c9 <= sh_w[5:0];
    sh_gsh_c9 <= (sh_g > 127) ? 7'd127 : sh_g[6:0];
  end

  // --------------------------------------------------------------------------
  // DL normalization 2^-(wsh + 18 + F) / sqrt(n), cycles 8 to 14
  // --------------------------------------------------------------------------
  wire bt_top = (nl_nm_c8 == MANT_GUARD);
  wire [W-3:0] bt_x = bt_top ? {1'b1, {(W - 3) {1'b0}}} : nl_nm_c8[W-3:0];
  wire signed [EW-1:0] bt_e = sx(nl_ne_c8) + $signed({{(EW - 1) {1'b0}}, bt_top}) + C_BT_OFS;
  wire bt_par = bt_e[0];
  wire [11:0] bt_seed_c9;

  nkr_rsqrt_rom #(
      .INDEX_W(8),
      .SEED_W (12)
  ) u_rsqrt (
      .clk  (clk),
      .index({bt_par, bt_x[W-4-:8]}),
      .seed (bt_seed_c9)
  );

  reg [W-3:0] bt_x_c9;
  reg bt_par_c9;
  reg signed [EW-1:0] bt_e_c9;
  reg [W+9:0] bt_xs_c10;
  reg [11:0] bt_seed_c10;
  reg bt_par_c10;
  reg signed [EW-1:0] bt_e_c10;
  reg [5:0] bt_wsh_c10;
  reg [W+22:0] bt_u_c11;
  reg [11:0] bt_seed_c11;
  reg signed [EW-1:0] bt_e_c11;
  reg [5:0] bt_wsh_c11;
  reg [W+23:0] bt_d_c12;
  reg [11:0] bt_seed_c12;
  reg signed [EW-1:0] bt_e_c12;
  reg [5:0] bt_wsh_c12;
  reg [W+35:0] bt_y_c13;
  reg signed [EW+1:0] bt_ey_c13;

  always @(posedge clk) begin
    bt_x_c9 <= bt_x;
    bt_par_c9 <= bt_par;
    bt_e_c9 <= bt_e;

    bt_xs_c10 <= bt_x_c9 * bt_seed_c9;
    bt_seed_c10 <= bt_seed_c9;
    bt_par_c10 <= bt_par_c9;
    bt_e_c10 <= bt_e_c9;
    bt_wsh_c10 <= sh_wsh_c9;

    bt_u_c11 <= (bt_xs_c10 * bt_seed_c10) << bt_par_c10;
    bt_seed_c11 <= bt_seed_c10;
    bt_e_c11 <= bt_e_c10 - (bt_par_c10 ? 1 : 0);
    bt_wsh_c11 <= bt_wsh_c10;

    bt_d_c12 <= {2'b11, {(W + 21) {1'b0}}} - bt_u_c11;
    bt_seed_c12 <= bt_seed_c11;
    bt_e_c12 <= bt_e_c11;
    bt_wsh_c12 <= bt_wsh_c11;

    bt_y_c13 <= {{(W + 12) {1'b0}}, bt_seed_c12} * bt_d_c12;
    bt_ey_c13 <= C_BT_EY - $signed(
        {{2{bt_e_c12[EW-1]}}, bt_e_c12 >>> 1}
    ) - $signed(
        {{(EW - 4) {1'b0}}, bt_wsh_c12}
    ) - $signed(
        {{(EW - 1) {1'b0}}, scale_f}
    );
  end

  wire [23:0] bt_code_c14;

  nkr_inv_scale #(
      .IN_W (W + 36),
      .EIN_W(EW + 2)
  ) u_scale_beta (
      .clk     (clk),
      .in_val  (bt_y_c13),
      .in_exp  (bt_ey_c13),
      .out_code(bt_code_c14)
  );

  // --------------------------------------------------------------------------
  // t = 2^(2F) sigma^2 D_ll, cycles 0 to 2
  // --------------------------------------------------------------------------
  reg [2*W-1:0] tt_p_c1;
  reg signed [EW-1:0] tt_e_c1;
  reg tt_z_c1;

  always @(posedge clk) begin
    tt_p_c1 <= {tt_ph_c0, {HALF_W{1'b0}}} + {{(W - HALF_W) {1'b0}}, tt_pl_c0};
    tt_e_c1 <= sx(ss_exp) + sx(row_dll_exp_c0);
    tt_z_c1 <= ss_zero;
  end

  wire signed [W-1:0] tt_re;
  wire signed [W-1:0] tt_im_unused;
  wire signed [EXP_W-1:0] tt_exp;
  wire tt_zero;

  nkr_inv_renorm #(
      .IN_W    (2 * W + 1),
      .MANT_W  (W),
      .LEAD_MIN(3),
      .EIN_W   (EW),
      .EXP_W   (EXP_W)
  ) u_renorm_t (
      .in_re   ({1'b0, tt_p_c1}),
      .in_im   ({(2 * W + 1) {1'b0}}),
      .in_exp  (tt_e_c1),
      .out_re  (tt_re),
      .out_im  (tt_im_unused),
      .out_exp (tt_exp),
      .out_zero(tt_zero)
  );

  reg [W-1:0] tt_m_c2;
  reg signed [EXP_W-1:0] tt_e_c2;
  reg tt_z_c2;

  always @(posedge clk) begin
    tt_m_c2 <= tt_re;
    tt_e_c2 <= tt_exp;
    tt_z_c2 <= tt_zero || tt_z_c1;
  end

  // 1/t in cycle 6
  wire signed [W-1:0] rt_m;
  wire signed [EXP_W-1:0] rt_e;

  nkr_inv_recip #(
      .MANT_W(W),
      .EXP_W (EXP_W),
      .SPLIT (1)
  ) u_recip_t (
      .clk     (clk),
      .en      (1'b1),
      .in_mant (tt_m_c2),
      .in_exp  (tt_e_c2),
      .out_mant(rt_m),
      .out_exp (rt_e)
  );

  reg [W-1:0] rt_m_c6;
  reg signed [EXP_W-1:0] rt_e_c6;
  reg [6:0] tt_z_d;

  always @(posedge clk) begin
    rt_m_c6 <= rt_m;
    rt_e_c6 <= rt_e;
    tt_z_d  <= {tt_z_d[5:0], tt_z_c2};
  end

  // --------------------------------------------------------------------------
  // u = 1 - t on the 2^-30 grid, in cycle 6
  // --------------------------------------------------------------------------
  wire signed [EW-1:0] uq_sh = sx(tt_e_c2) + 30;

  // From a shift of 18 up, t is above 1 and u goes to its floor of 2^-30
  wire [41:0] uq_t = tt_z_c2 ? 42'd0 : ((uq_sh >= 18) ? (42'd1 << 40) : ((uq_sh >= 0) ?
      ({18'd0, tt_m_c2} << uq_sh) : ({18'd0, tt_m_c2} >> ((-uq_sh > 63) ? 63 : -uq_sh))));

  reg [41:0] uq_t_c3;
  reg signed [42:0] uq_c4;

  always @(posedge clk) begin
    uq_t_c3 <= uq_t;
    uq_c4   <= 43'sd1073741824 - $signed({1'b0, uq_t_c3});
  end

  wire signed [42:0] uq_pos = (uq_c4 < 1) ? 43'sd1 : uq_c4;
  wire signed [W-1:0] uq_re;
  wire signed [W-1:0] uq_im_unused;
  wire signed [EXP_W-1:0] uq_exp;

  // u is floored at 2^-30 and never zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire uq_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  nkr_inv_norm #(
      .IN_W  (43),
      .MANT_W(W),
      .EIN_W (EW),
      .EXP_W (EXP_W)
  ) u_norm_u (
      .clk     (clk),
      .en      (1'b1),
      .in_re   (uq_pos),
      .in_im   (43'd0),
      .in_exp  (-14'sd30),
      .out_re  (uq_re),
      .out_im  (uq_im_unused),
      .out_exp (uq_exp),
      .out_zero(uq_zero)
  );

  reg [W-1:0] uq_m_c6;
  reg signed [EXP_W-1:0] uq_e_c6;

  always @(posedge clk) begin
    uq_m_c6 <= uq_re;
    uq_e_c6 <= uq_exp;
  end

  // --------------------------------------------------------------------------
  // Bias 1/u, cycles 6 to 12
  // --------------------------------------------------------------------------
  wire signed [W-1:0] rb_m;
  wire signed [EXP_W-1:0] rb_e;

  nkr_inv_recip #(
      .MANT_W(W),
      .EXP_W (EXP_W),
      .SPLIT (1)
  ) u_recip_u (
      .clk     (clk),
      .en      (1'b1),
      .in_mant (uq_m_c6),
      .in_exp  (uq_e_c6),
      .out_mant(rb_m),
      .out_exp (rb_e)
  );

  reg [W-1:0] rb_m_c10;
  reg signed [EXP_W-1:0] rb_e_c10;

  always @(posedge clk) begin
    rb_m_c10 <= rb_m;
    rb_e_c10 <= rb_e;
  end

  wire [23:0] rb_code;

  nkr_inv_scale #(
      .IN_W (W),
      .EIN_W(EXP_W)
  ) u_scale_bias (
      .clk     (clk),
      .in_val  (rb_m_c10),
      .in_exp  (rb_e_c10),
      .out_code(rb_code)
  );

  reg [23:0] rb_code_c12;

  always @(posedge clk) begin
    rb_code_c12 <= zf ? {6'd17, 18'h20000} : rb_code;
  end

  // --------------------------------------------------------------------------
  // SINR, u/t for MMSE and 1/t for ZF, cycles 6 to 10
  // --------------------------------------------------------------------------
  // The product is split like those of cycle 0 and added in cycle 7
  wire [W-1:0] sn_a = zf ? {{(W - 1) {1'b0}}, 1'b1} : uq_m_c6;
  reg [W+HALF_W-1:0] sn_pl_c7;
  reg [2*W-HALF_W-1:0] sn_ph_c7;
  reg signed [EW-1:0] sn_e_c7;
  reg [2*W-1:0] sn_p_c8;
  reg signed [EW-1:0] sn_e_c8;

  always @(posedge clk) begin
    sn_pl_c7 <= sn_a * rt_m_c6[HALF_W-1:0];
    sn_ph_c7 <= sn_a * rt_m_c6[W-1:HALF_W];
    sn_e_c7  <= zf ? sx(rt_e_c6) : (sx(uq_e_c6) + sx(rt_e_c6));
    sn_p_c8  <= {sn_ph_c7, {HALF_W{1'b0}}} + {{(W - HALF_W) {1'b0}}, sn_pl_c7};
    sn_e_c8  <= sn_e_c7;
  end

  wire [15:0] sn_code;

  nkr_inv_uf16 #(
      .IN_W (2 * W),
      .EIN_W(EW),
      .BIAS (15)
  ) u_uf16 (
      .clk     (clk),
      .in_val  (sn_p_c8),
      .in_exp  (sn_e_c8),
      .out_code(sn_code)
  );

  reg [15:0] sn_code_c10;

  always @(posedge clk) begin
    sn_code_c10 <= tt_z_d[6] ? 16'hFFFF : sn_code;
  end

  // --------------------------------------------------------------------------
  // Alignment to cycle 14
  // --------------------------------------------------------------------------
  reg [6:0] al_gsh[10:14];
  reg [5:0] al_wsh[10:14];
  reg [15:0] al_sinr[11:14];
  reg [23:0] al_bias[13:14];
  integer ai;

  always @(posedge clk) begin
    al_gsh[10]  <= sh_gsh_c9;
    al_wsh[10]  <= sh_wsh_c9;
    al_sinr[11] <= sn_code_c10;
    for (ai = 11; ai <= 14; ai = ai + 1) begin
      al_gsh[ai] <= al_gsh[ai-1];
      al_wsh[ai] <= al_wsh[ai-1];
    end
    for (ai = 12; ai <= 14; ai = ai + 1) begin
      al_sinr[ai] <= al_sinr[ai-1];
    end
    al_bias[13] <= rb_code_c12;
    al_bias[14] <= al_bias[13];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fld_valid <= 1'b0;
    end else begin
      fld_valid <= fp_valid[14];
    end
  end

  always @(posedge clk) begin
    fld_row  <= fp_row[14];
    fld_csh  <= fp_used[14] ? csh[5*{{(5-ROW_W) {1'b0}}, fp_row[14]}+:5] : 5'd0;
    fld_gsh  <= fp_used[14] ? al_gsh[14] : 7'd0;
    fld_wsh  <= fp_used[14] ? al_wsh[14] : 6'd0;
    fld_beta <= fp_used[14] ? bt_code_c14 : 24'd0;
    fld_bias <= fp_used[14] ? al_bias[14] : 24'd0;
    fld_sinr <= fp_used[14] ? al_sinr[14] : 16'd0;
  end

endmodule
