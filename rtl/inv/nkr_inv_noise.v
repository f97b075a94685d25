// ============================================================================
// nkr_inv_noise.v  Noise variance, regularization and pivot thresholds
// ============================================================================
// A fixed-latency pipeline started by the tag beat of a bundle. Its results
// stay in the output registers until the next start.

module nkr_inv_noise #(
    parameter MANT_W = 24,
    parameter EXP_W  = 10,
    parameter THR_W  = 40,
    parameter HE_W   = 12,
    parameter ADD_W  = 58,
    parameter RES_W  = 48
) (
    input clk,
    input rst_n,

    input                          start,
    input  signed     [ RES_W-1:0] resid,
    input             [      15:0] dof,
    input             [       2:0] scale_f,
    input                          zf,
    input             [      15:0] cfg_noise_floor,
    input             [      15:0] cfg_zf_thresh,
    input             [      15:0] cfg_mmse_thresh,
    output reg                     done,
    output reg        [      15:0] noise,
    output reg        [MANT_W-1:0] s_mant,
    output reg signed [ EXP_W-1:0] s_exp,
    output reg                     s_zero,
    output reg        [MANT_W-1:0] ss_mant,
    output reg signed [ EXP_W-1:0] ss_exp,
    output reg                     ss_zero,
    output reg        [ ADD_W-1:0] s_add,
    output reg        [ THR_W-1:0] clamp_mant,
    output reg signed [  HE_W-1:0] clamp_exp,
    output reg                     clamp_pk,
    output reg        [       1:0] clamp_flag,
    output reg                     near_en,
    output reg        [ THR_W-1:0] near_mant,
    output reg signed [  HE_W-1:0] near_exp,
    output reg        [MANT_W-1:0] cinv_mant,
    output reg signed [  HE_W-1:0] cinv_exp
);

  localparam LATENCY = 16;
  localparam integer P_W = RES_W + 20;
  localparam [6:0] P_BITS = P_W[6:0];
  localparam signed [HE_W-1:0] EXP_FLOOR_NORM = -16 - (THR_W - 1);

  reg [LATENCY-1:0] nz_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nz_run <= {LATENCY{1'b0}};
      done   <= 1'b0;
    end else begin
      nz_run <= {nz_run[LATENCY-2:0], start};
      done   <= nz_run[LATENCY-1];
    end
  end

  // --------------------------------------------------------------------------
  // Cycle 1, capture and normalize dof
  // --------------------------------------------------------------------------
  reg  [RES_W-1:0] nz_resid_c1;
  reg  [     15:0] nz_floor_c1;
  reg  [     15:0] nz_zt_c1;
  reg  [     15:0] nz_mth_c1;
  reg  [      2:0] nz_f_c1;
  reg              nz_zf_c1;
  reg  [     15:0] nz_x_c1;
  reg  [      4:0] nz_bd_c1;
  reg              nz_none_c1;
  wire [      4:0] nz_dof_lead;
  wire             nz_dof_zero;

  nkr_lzc #(
      .WIDTH  (16),
      .COUNT_W(5)
  ) u_dof_lzc (
      .value(dof),
      .count(nz_dof_lead),
      .zero (nz_dof_zero)
  );

  always @(posedge clk) begin
    if (start) begin
      nz_resid_c1 <= resid[RES_W-1] ? {RES_W{1'b0}} : resid;
      nz_none_c1  <= nz_dof_zero || resid[RES_W-1] || !(|resid);
      nz_x_c1     <= dof << nz_dof_lead;
      nz_bd_c1    <= 5'd16 - nz_dof_lead;
      nz_floor_c1 <= cfg_noise_floor;
      nz_zt_c1    <= (cfg_zf_thresh == 16'd0) ? 16'd1 : cfg_zf_thresh;
      nz_mth_c1   <= cfg_mmse_thresh;
      nz_f_c1     <= scale_f;
      nz_zf_c1    <= zf;
    end
  end

  wire [11:0] nz_seed;

  nkr_recip_rom #(
      .INDEX_W(8),
      .SEED_W (12)
  ) u_rom (
      .clk  (clk),
      .index(nz_x_c1[14:7]),
      .seed (nz_seed)
  );

  // Bundle values that ride along unchanged
  reg [RES_W-1:0] nz_resid_q;
  reg [     15:0] nz_floor_q;
  reg [     15:0] nz_zt_q;
  reg [     15:0] nz_mth_q;
  reg [      2:0] nz_f_q;
  reg             nz_zf_q;
  reg             nz_none_q;
  reg [      4:0] nz_bd_q;

  always @(posedge clk) begin
    if (nz_run[0]) begin
      nz_resid_q <= nz_resid_c1;
      nz_floor_q <= nz_floor_c1;
      nz_zt_q    <= nz_zt_c1;
      nz_mth_q   <= nz_mth_c1;
      nz_f_q     <= nz_f_c1;
      nz_zf_q    <= nz_zf_c1;
      nz_none_q  <= nz_none_c1;
      nz_bd_q    <= nz_bd_c1;
    end
  end

  // --------------------------------------------------------------------------
  // Cycles 2 to 5, reciprocal of dof and R * q
  // --------------------------------------------------------------------------
  reg [27:0] nz_v_c3;
  reg [11:0] nz_seed_c3;
  reg [15:0] nz_x_c2;
  wire [27:0] nz_v_not = ~nz_v_c3;
  wire [39:0] nz_y_prod = {16'd0, nz_seed_c3} * nz_v_not;
  reg [P_W-1:0] nz_p_c6;

  // R * q does not fit one cycle, so R is split at HALF_W and the two partial
  // products are added in cycle 5
  localparam HALF_W = RES_W / 2;
  reg [HALF_W+19:0] nz_pl_c5;
  reg [RES_W-HALF_W+19:0] nz_ph_c5;

  // q is the top 20 bits of y1
  /* verilator lint_off UNUSEDSIGNAL */
  reg [39:0] nz_y_c4;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (nz_run[0]) nz_x_c2 <= nz_x_c1;
    if (nz_run[1]) begin
      nz_v_c3    <= nz_x_c2 * {4'd0, nz_seed};
      nz_seed_c3 <= nz_seed;
    end
    if (nz_run[2]) nz_y_c4 <= nz_y_prod + {28'd0, nz_seed_c3};
    if (nz_run[3]) begin
      nz_pl_c5 <= nz_resid_q[HALF_W-1:0] * nz_y_c4[39:20];
      nz_ph_c5 <= nz_resid_q[RES_W-1:HALF_W] * nz_y_c4[39:20];
    end
    if (nz_run[4]) nz_p_c6 <= {nz_ph_c5, {HALF_W{1'b0}}} + {{(P_W - HALF_W - 20) {1'b0}}, nz_pl_c5};
  end

  // --------------------------------------------------------------------------
  // Cycles 6 to 8, UF16 of P * 2^(-22 - bd), round half up, floor
  // --------------------------------------------------------------------------
  wire [6:0] nz_p_lead;
  wire       nz_p_zero;

  nkr_lzc #(
      .WIDTH  (P_W),
      .COUNT_W(7)
  ) u_p_lzc (
      .value(nz_p_c6),
      .count(nz_p_lead),
      .zero (nz_p_zero)
  );

  wire        [    6:0] nz_p_bits = P_BITS - nz_p_lead;
  wire signed [    8:0] nz_ex = $signed({2'b00, nz_p_bits}) - 9'sd23 - $signed({4'b0000, nz_bd_q});
  wire        [    6:0] nz_shift = (nz_ex >= 1) ? (nz_p_bits - 7'd13) : (7'd11 + {2'b00, nz_bd_q});
  // Thirteen bits remain after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [P_W-1:0] nz_half = nz_p_c6 >> nz_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  reg         [   12:0] nz_half_c7;
  reg signed  [    8:0] nz_ex_c7;
  reg                   nz_none_c7;

  always @(posedge clk) begin
    if (nz_run[5]) begin
      nz_half_c7 <= nz_half[12:0];
      nz_ex_c7   <= nz_ex;
      nz_none_c7 <= nz_none_q || nz_p_zero;
    end
  end

  // The rounding can carry into bit 12
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] nz_inc = {1'b0, nz_half_c7} + 14'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [12:0] nz_m = nz_inc[13:1];
  wire [17:0] nz_code_full = (nz_ex_c7 >= 1) ? ({nz_ex_c7[6:0], 11'd0} + {5'd0, nz_m} - 18'd2048) :
      {5'd0, nz_m};
  wire [15:0] nz_code = nz_none_c7 ? 16'd0 : ((nz_ex_c7 > 31) || (nz_code_full > 18'hFFFF) ?
      16'hFFFF : nz_code_full[15:0]);

  reg [15:0] nz_code_c8;

  always @(posedge clk) begin
    if (nz_run[6]) nz_code_c8 <= nz_code;
    if (nz_run[7]) noise <= (nz_code_c8 > nz_floor_q) ? nz_code_c8 : nz_floor_q;
  end

  // --------------------------------------------------------------------------
  // Cycle 9, regularization 2^(2F) sigma^2 in float and as an addend
  // --------------------------------------------------------------------------
  wire [4:0] nz_uexp = noise[15:11];
  wire [11:0] nz_umant = (nz_uexp == 5'd0) ? {1'b0, noise[10:0]} : {1'b1, noise[10:0]};
  wire signed [HE_W-1:0] nz_uexp_val = (nz_uexp == 5'd0) ? -12'sd10 : ($signed(
      {7'd0, nz_uexp}
  ) - 12'sd11);
  wire signed [HE_W-1:0] nz_sexp = nz_uexp_val + $signed({8'd0, nz_f_q, 1'b0});
  wire [3:0] nz_ulead;
  wire nz_uzero;

  nkr_lzc #(
      .WIDTH  (12),
      .COUNT_W(4)
  ) u_u_lzc (
      .value(nz_umant),
      .count(nz_ulead),
      .zero (nz_uzero)
  );

  // nf of a 12-bit value: the leading one goes to bit MANT_W - 3
  wire [MANT_W-1:0] nz_snorm = ({{(MANT_W - 12) {1'b0}}, nz_umant} << (MANT_W - 14)) << nz_ulead;
  // The exponent of a regularization fits EXP_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [HE_W-1:0] nz_snorm_exp = nz_sexp - (MANT_W - 14) - $signed({8'd0, nz_ulead});
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (nz_run[8]) begin
      ss_mant <= nz_snorm;
      ss_exp <= nz_snorm_exp[EXP_W-1:0];
      ss_zero <= nz_uzero;
      s_mant <= nz_snorm;
      s_exp <= nz_snorm_exp[EXP_W-1:0];
      s_zero <= nz_uzero || nz_zf_q;
      s_add   <= (nz_uzero || nz_zf_q) ? {ADD_W{1'b0}} :
          ({{(ADD_W - 12) {1'b0}}, nz_umant} << (nz_sexp + 12'sd10));
    end
  end

  // --------------------------------------------------------------------------
  // Cycles 10 and 11, thresholds as THR_W-bit mantissas with the top bit set
  // --------------------------------------------------------------------------
  wire [4:0] nz_zt_lead;

  // The threshold is at least 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire       nz_zt_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  nkr_lzc #(
      .WIDTH  (16),
      .COUNT_W(5)
  ) u_zt_lzc (
      .value(nz_zt_q),
      .count(nz_zt_lead),
      .zero (nz_zt_zero)
  );

  reg [39:0] nz_near_c10;

  always @(posedge clk) begin
    if (nz_run[9]) nz_near_c10 <= {8'd0, nz_mth_q} * s_mant;
  end

  wire [5:0] nz_near_lead;
  wire       nz_near_zero;

  nkr_lzc #(
      .WIDTH  (40),
      .COUNT_W(6)
  ) u_near_lzc (
      .value(nz_near_c10),
      .count(nz_near_lead),
      .zero (nz_near_zero)
  );

  localparam integer S_ALIGN_I = THR_W - MANT_W + 2;
  localparam signed [HE_W-1:0] S_ALIGN = S_ALIGN_I[HE_W-1:0];
  wire signed [HE_W-1:0] s_exp_ext = {{(HE_W - EXP_W) {s_exp[EXP_W-1]}}, s_exp};

  always @(posedge clk) begin
    if (nz_run[10]) begin
      if (nz_zf_q) begin
        clamp_mant <= {nz_zt_q << nz_zt_lead, {(THR_W - 16) {1'b0}}};
        clamp_exp  <= -12'sd16 - (THR_W - 16) - $signed({7'd0, nz_zt_lead});
        clamp_pk   <= 1'b1;
        clamp_flag <= 2'b01;
      end else if (s_zero) begin
        clamp_mant <= {1'b1, {(THR_W - 1) {1'b0}}};
        clamp_exp  <= EXP_FLOOR_NORM;
        clamp_pk   <= 1'b1;
        clamp_flag <= 2'b10;
      end else begin
        clamp_mant <= {s_mant[MANT_W-3:0], {(THR_W - MANT_W + 2) {1'b0}}};
        clamp_exp  <= s_exp_ext - S_ALIGN;
        clamp_pk   <= 1'b0;
        clamp_flag <= 2'b00;
      end
      near_en   <= !nz_zf_q && !s_zero && !nz_near_zero;
      near_mant <= nz_near_c10 << nz_near_lead;
      near_exp  <= s_exp_ext - 12'sd8 - $signed({6'd0, nz_near_lead});
    end
  end

  // --------------------------------------------------------------------------
  // Cycles 12 to 15, reciprocal of the clamp value
  // --------------------------------------------------------------------------
  wire [MANT_W-1:0] nz_cmant = clamp_mant[THR_W-1-:MANT_W] >> 2;
  wire signed [HE_W-1:0] nz_cexp_full = clamp_exp + S_ALIGN;

  // Clamp values are small, their exponent fits EXP_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [HE_W-1:0] nz_cexp_keep = nz_cexp_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [EXP_W-1:0] nz_cexp = nz_cexp_keep[EXP_W-1:0];
  wire signed [MANT_W-1:0] nz_cinv_mant;
  wire signed [EXP_W-1:0] nz_cinv_exp;

  nkr_inv_recip #(
      .MANT_W(MANT_W),
      .EXP_W (EXP_W),
      .SPLIT (1)
  ) u_recip (
      .clk     (clk),
      .en      (1'b1),
      .in_mant (nz_cmant),
      .in_exp  (nz_cexp),
      .out_mant(nz_cinv_mant),
      .out_exp (nz_cinv_exp)
  );

  always @(posedge clk) begin
    if (nz_run[14]) begin
      cinv_mant <= nz_cinv_mant;
      cinv_exp  <= {{(HE_W - EXP_W) {nz_cinv_exp[EXP_W-1]}}, nz_cinv_exp};
    end
  end

endmodule
