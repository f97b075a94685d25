// ============================================================================
// nkr_inv_stage.v  One elimination step of the inverter
// ============================================================================
// The stream holds the upper triangle row by row, three entries a beat, in the
// index order of this step, so the pivot row comes first. Every register
// advances only with en, the stall of the whole inverter pipeline.

// Kept as its own module in synthesis. Flattened, the constant bits of the
// header and lane registers pass through all sixteen steps one register a
// Yosys optimization round, and the unit did not get through synthesis.
(* keep_hierarchy *)
module nkr_inv_stage #(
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

    // Index of this step, a port so that every step is the same module
    input [4:0] step_index,

    // Input stream
    input                                       in_valid,
    input                                       in_first,
    // The last beat is known from the row tables, the flag is for the chain
    /* verilator lint_off UNUSEDSIGNAL */
    /* verilator lint_on UNUSEDSIGNAL */
    input        [                   ROW_W-1:0] in_row,
    input        [                   GRP_W-1:0] in_grp,
    input        [                         2:0] in_lane_valid,
    input        [3*(2*MANT_W+EXP_W+AUX_W)-1:0] in_lanes,
    input                                       in_hd_zf,
    input        [                         4:0] in_hd_keff,
    input        [                   THR_W-1:0] in_hd_clamp_mant,
    input signed [                    HE_W-1:0] in_hd_clamp_exp,
    input                                       in_hd_clamp_pk,
    input        [                         1:0] in_hd_clamp_flag,
    input                                       in_hd_near_en,
    input        [                   THR_W-1:0] in_hd_near_mant,
    input signed [                    HE_W-1:0] in_hd_near_exp,
    input        [                  MANT_W-1:0] in_hd_cinv_mant,
    input signed [                    HE_W-1:0] in_hd_cinv_exp,
    input                                       in_hd_ill,
    input                                       in_hd_near,

    // Output stream
    output                                           out_valid,
    output                                           out_first,
    output                                           out_last,
    output            [                   ROW_W-1:0] out_row,
    output            [                   GRP_W-1:0] out_grp,
    output            [                         2:0] out_lane_valid,
    output            [3*(2*MANT_W+EXP_W+AUX_W)-1:0] out_lanes,
    output reg                                       out_hd_zf,
    output reg        [                         4:0] out_hd_keff,
    output reg        [                   THR_W-1:0] out_hd_clamp_mant,
    output reg signed [                    HE_W-1:0] out_hd_clamp_exp,
    output reg                                       out_hd_clamp_pk,
    output reg        [                         1:0] out_hd_clamp_flag,
    output reg                                       out_hd_near_en,
    output reg        [                   THR_W-1:0] out_hd_near_mant,
    output reg signed [                    HE_W-1:0] out_hd_near_exp,
    output reg        [                  MANT_W-1:0] out_hd_cinv_mant,
    output reg signed [                    HE_W-1:0] out_hd_cinv_exp,
    output reg                                       out_hd_ill,
    output reg                                       out_hd_near
);

  localparam LANE_W = 2 * MANT_W + EXP_W + AUX_W;
  localparam FLT_W = 2 * MANT_W + EXP_W;
  localparam PIVOT_BEATS = (N + 2) / 3;
  localparam HOLD = (PIVOT_BEATS >= 6) ? 0 : 6 - PIVOT_BEATS;
  localparam BEAT_W = 1 + 1 + ROW_W + GRP_W + 3 + 3 * LANE_W;
  localparam HOLD_W = ROW_W + GRP_W + 3 + 3 * LANE_W;
  localparam QUEUE = 8;
  localparam QCNT_W = 4;
  localparam IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam integer N_I = N;
  localparam [IDX_W:0] N_COL = N_I[IDX_W:0];
  localparam integer STEP_I = 3;
  localparam [IDX_W:0] LANE_STEP = STEP_I[IDX_W:0];
  localparam EW = EXP_W + 3;
  localparam signed [MANT_W-1:0] MANT_GUARD = {2'b01, {(MANT_W - 2) {1'b0}}};
  localparam integer LAST_I = N - 1;
  localparam [IDX_W-1:0] LAST_IDX = LAST_I[IDX_W-1:0];
  localparam [ROW_W-1:0] LAST_ROW = LAST_I[ROW_W-1:0];
  localparam integer NORM_ALIGN = THR_W - MANT_W + 2;
  localparam signed [HE_W-1:0] PIV_ALIGN = NORM_ALIGN[HE_W-1:0];
  localparam signed [HE_W-1:0] HE_ZERO = 0;

  // Parameter check
  generate
    if (N < 2 || N > 16) begin : g_bad_n
      nkr_inv_stage_layers_out_of_range u_bad_n ();
    end
  endgenerate

  // Row tables, constants per row index
  wire [GRP_W-1:0] stage_last_grp_tab[0:N-1];
  wire [      1:0] stage_last_cnt_tab[0:N-1];

  genvar gi;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_tab
      localparam integer LAST_GRP = (N - 1 - gi) / 3;
      localparam integer LAST_CNT = (N - gi) - 3 * LAST_GRP;
      assign stage_last_grp_tab[gi] = LAST_GRP[GRP_W-1:0];
      assign stage_last_cnt_tab[gi] = LAST_CNT[1:0];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Bundle header
  // --------------------------------------------------------------------------
  wire stage_take = en && in_valid;
  wire stage_pivot = stage_take && in_first;

  reg hd_zf_q;
  reg [4:0] hd_keff_q;
  reg [THR_W-1:0] hd_clamp_mant_q;
  reg signed [HE_W-1:0] hd_clamp_exp_q;
  reg hd_clamp_pk_q;
  reg [1:0] hd_clamp_flag_q;
  reg hd_near_en_q;
  reg [THR_W-1:0] hd_near_mant_q;
  reg signed [HE_W-1:0] hd_near_exp_q;
  reg [MANT_W-1:0] hd_cinv_mant_q;
  reg signed [HE_W-1:0] hd_cinv_exp_q;
  reg hd_ill_q;
  reg hd_near_q;

  always @(posedge clk) begin
    if (stage_pivot) begin
      hd_zf_q         <= in_hd_zf;
      hd_keff_q       <= in_hd_keff;
      hd_clamp_mant_q <= in_hd_clamp_mant;
      hd_clamp_exp_q  <= in_hd_clamp_exp;
      hd_clamp_pk_q   <= in_hd_clamp_pk;
      hd_clamp_flag_q <= in_hd_clamp_flag;
      hd_near_en_q    <= in_hd_near_en;
      hd_near_mant_q  <= in_hd_near_mant;
      hd_near_exp_q   <= in_hd_near_exp;
      hd_cinv_mant_q  <= in_hd_cinv_mant;
      hd_cinv_exp_q   <= in_hd_cinv_exp;
    end
  end

  // --------------------------------------------------------------------------
  // Pivot thresholds, cycle 0
  // --------------------------------------------------------------------------
  wire signed [MANT_W-1:0] piv_mant = in_lanes[MANT_W-1:0];
  wire signed [EXP_W-1:0] piv_exp = in_lanes[2*MANT_W+:EXP_W];
  wire [AUX_W-1:0] piv_aux = in_lanes[FLT_W+:AUX_W];
  wire piv_pos = !piv_mant[MANT_W-1] && (piv_mant != 0);
  wire piv_top = (piv_mant == MANT_GUARD);
  wire        [ THR_W-1:0] piv_norm = piv_top ? {1'b1, {(THR_W - 1) {1'b0}}} :
      {piv_mant[MANT_W-3:0], {(THR_W - MANT_W + 2) {1'b0}}};
  wire signed [HE_W-1:0] piv_norm_exp = $signed(
      {{(HE_W - EXP_W) {piv_exp[EXP_W-1]}}, piv_exp}
  ) + $signed(
      {{(HE_W - 1) {1'b0}}, piv_top}
  ) - PIV_ALIGN;
  wire signed [HE_W-1:0] piv_two_pk = {{(HE_W - AUX_W - 1) {1'b0}}, piv_aux, 1'b0};
  wire signed [HE_W-1:0] piv_pk_add = in_hd_clamp_pk ? piv_two_pk : HE_ZERO;
  wire signed [HE_W-1:0] piv_clamp_exp = in_hd_clamp_exp + piv_pk_add;
  wire piv_below_clamp = !piv_pos || (piv_norm_exp < piv_clamp_exp) ||
      ((piv_norm_exp == piv_clamp_exp) && (piv_norm < in_hd_clamp_mant));
  wire piv_below_near = !piv_pos || (piv_norm_exp < in_hd_near_exp) ||
      ((piv_norm_exp == in_hd_near_exp) && (piv_norm < in_hd_near_mant));
  wire piv_active = (step_index < in_hd_keff);
  wire piv_clamp = piv_active && piv_below_clamp;
  wire piv_flag_near = piv_active && in_hd_near_en && piv_below_near;

  reg piv_clamp_c1;
  reg piv_clamp_c2;
  reg piv_clamp_c3;
  reg signed [HE_W-1:0] piv_cinv_exp_c1;
  reg signed [HE_W-1:0] piv_cinv_exp_c2;

  // The reciprocal exponent of a clamp value fits EXP_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [HE_W-1:0] piv_cinv_exp_c3;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [AUX_W-1:0] piv_aux_q;

  always @(posedge clk) begin
    if (en) begin
      piv_clamp_c1    <= piv_clamp;
      piv_clamp_c2    <= piv_clamp_c1;
      piv_clamp_c3    <= piv_clamp_c2;
      piv_cinv_exp_c1 <= in_hd_cinv_exp - piv_pk_add;
      piv_cinv_exp_c2 <= piv_cinv_exp_c1;
      piv_cinv_exp_c3 <= piv_cinv_exp_c2;
    end
    if (stage_pivot) begin
      piv_aux_q <= piv_aux;
    end
  end

  // Flags of the bundle, kept until the first output beat carries them
  always @(posedge clk) begin
    if (stage_pivot) begin
      hd_ill_q  <= in_hd_ill || (piv_clamp && in_hd_clamp_flag[0]);
      hd_near_q <= in_hd_near || piv_flag_near || (piv_clamp && in_hd_clamp_flag[1]);
    end
  end

  // --------------------------------------------------------------------------
  // Reciprocal, registered in cycle 3, row factors from cycle 4
  // --------------------------------------------------------------------------
  wire signed [MANT_W-1:0] rcp_mant;
  wire signed [ EXP_W-1:0] rcp_exp;

  nkr_inv_recip #(
      .MANT_W(MANT_W),
      .EXP_W (EXP_W)
  ) u_recip (
      .clk     (clk),
      .en      (en),
      .in_mant (piv_mant),
      .in_exp  (piv_exp),
      .out_mant(rcp_mant),
      .out_exp (rcp_exp)
  );

  reg [3:0] rcp_run;
  reg signed [MANT_W-1:0] inv_mant_q;
  reg signed [MANT_W-1:0] inv_neg_q;
  reg signed [EXP_W-1:0] inv_exp_q;
  wire rcp_load = en && rcp_run[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcp_run <= 4'd0;
    end else if (en) begin
      rcp_run <= {rcp_run[2:0], in_valid && in_first};
    end
  end

  always @(posedge clk) begin
    if (rcp_load) begin
      inv_mant_q <= piv_clamp_c3 ? hd_cinv_mant_q : rcp_mant;
      inv_exp_q  <= piv_clamp_c3 ? piv_cinv_exp_c3[EXP_W-1:0] : rcp_exp;
    end
    if (en && rcp_run[3]) begin
      inv_neg_q <= -inv_mant_q;
    end
  end

  // --------------------------------------------------------------------------
  // Pivot row store
  // --------------------------------------------------------------------------
  reg [FLT_W-1:0] prow_q[0:N-1];
  integer pj;

  always @(posedge clk) begin
    if (stage_take && (in_row == {ROW_W{1'b0}})) begin
      for (pj = 0; pj < 3; pj = pj + 1) begin
        if (in_lane_valid[pj]) begin
          prow_q[3*$signed({1'b0, in_grp})+pj] <= in_lanes[pj*LANE_W+:FLT_W];
        end
      end
    end
  end

  // Pivot row entries received, a row factor waits for its entry
  reg [IDX_W:0] prow_cnt_q;
  wire [1:0] prow_lanes = {1'b0, in_lane_valid[0]} + {1'b0, in_lane_valid[1]} +
      {1'b0, in_lane_valid[2]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prow_cnt_q <= {(IDX_W + 1) {1'b0}};
    end else if (stage_take && (in_row == {ROW_W{1'b0}})) begin
      prow_cnt_q <= LANE_STEP * {{(IDX_W + 1 - GRP_W) {1'b0}}, in_grp} +
          {{(IDX_W - 1) {1'b0}}, prow_lanes};
    end
  end

  // --------------------------------------------------------------------------
  // Row factors r_i = conj(T[0][i]) * inv, one a cycle from cycle 4
  // --------------------------------------------------------------------------
  // The pivot row entry is read and registered one cycle ahead of its
  // multiply, from cycle 3, so the multiply starts from registers and the
  // factors keep their cycles.
  reg              ru_run_q;
  reg  [IDX_W-1:0] ru_idx_q;
  wire             ru_start = en && rcp_run[2];
  wire [IDX_W-1:0] ru_idx = ru_start ? {{(IDX_W - 1) {1'b0}}, 1'b1} : ru_idx_q;
  // Gaps in the pivot row can hold the factors back
  wire             ru_go = (ru_run_q || ru_start) && ({1'b0, ru_idx} < prow_cnt_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ru_run_q <= 1'b0;
      ru_idx_q <= {IDX_W{1'b0}};
    end else if (en && ru_go) begin
      ru_run_q <= (ru_idx != LAST_IDX);
      ru_idx_q <= ru_idx + 1'b1;
    end else if (ru_start) begin
      ru_run_q <= 1'b1;
      ru_idx_q <= ru_idx;
    end
  end

  // Pivot row read, conj taken as a negated imaginary part one bit wider
  wire        [ FLT_W-1:0] ru_q = prow_q[ru_idx];
  wire signed [MANT_W-1:0] ru_q_im = ru_q[MANT_W+:MANT_W];

  reg signed  [MANT_W-1:0] ru_q_re_c0;
  reg signed  [  MANT_W:0] ru_q_neg_im_c0;
  reg signed  [ EXP_W-1:0] ru_q_exp_c0;
  reg         [ IDX_W-1:0] ru_idx_c0;
  reg                      ru_valid_c0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ru_valid_c0 <= 1'b0;
    end else if (en) begin
      ru_valid_c0 <= ru_go;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      ru_q_re_c0     <= ru_q[MANT_W-1:0];
      ru_q_neg_im_c0 <= -$signed({ru_q_im[MANT_W-1], ru_q_im});
      ru_q_exp_c0    <= ru_q[2*MANT_W+:EXP_W];
      ru_idx_c0      <= ru_idx;
    end
  end

  // Multiply, the product of the negated part fits 2*MANT_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [2*MANT_W:0] ru_im_prod = ru_q_neg_im_c0 * $signed(
      {inv_mant_q[MANT_W-1], inv_mant_q}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [2*MANT_W-1:0] ru_re_c1;
  reg signed [2*MANT_W-1:0] ru_im_c1;
  reg signed [EW-1:0] ru_exp_c1;
  reg [IDX_W-1:0] ru_idx_c1;
  reg ru_valid_c1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ru_valid_c1 <= 1'b0;
    end else if (en) begin
      ru_valid_c1 <= ru_valid_c0;
    end
  end

  always @(posedge clk) begin
    if (en) begin
      ru_re_c1 <= ru_q_re_c0 * inv_mant_q;
      ru_im_c1 <= ru_im_prod[2*MANT_W-1:0];
      ru_exp_c1 <= {{(EW - EXP_W) {ru_q_exp_c0[EXP_W-1]}}, ru_q_exp_c0} +
          {{(EW - EXP_W) {inv_exp_q[EXP_W-1]}}, inv_exp_q};
      ru_idx_c1 <= ru_idx_c0;
    end
  end

  wire signed [MANT_W-1:0] ru_r_re;
  wire signed [MANT_W-1:0] ru_r_im;
  wire signed [ EXP_W-1:0] ru_r_exp;

  // A zero float is told by its mantissas
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     ru_r_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  nkr_inv_renorm #(
      .IN_W    (2 * MANT_W),
      .MANT_W  (MANT_W),
      .LEAD_MIN(2),
      .EIN_W   (EW),
      .EXP_W   (EXP_W)
  ) u_ru_renorm (
      .in_re   (ru_re_c1),
      .in_im   (ru_im_c1),
      .in_exp  (ru_exp_c1),
      .out_re  (ru_r_re),
      .out_im  (ru_r_im),
      .out_exp (ru_r_exp),
      .out_zero(ru_r_zero)
  );

  reg [FLT_W-1:0] rfac_q[0:N-1];

  always @(posedge clk) begin
    if (en && ru_valid_c1) begin
      rfac_q[ru_idx_c1] <= {ru_r_exp, ru_r_im, ru_r_re};
    end
  end

  // --------------------------------------------------------------------------
  // Hold for small N, so that row 1 meets its row factor
  // --------------------------------------------------------------------------
  wire                hold_valid;
  wire [   ROW_W-1:0] hold_row;
  wire [   GRP_W-1:0] hold_grp;
  wire [         2:0] hold_lane_valid;
  wire [3*LANE_W-1:0] hold_lanes;

  generate
    if (HOLD == 0) begin : g_no_hold
      assign hold_valid      = in_valid && (in_row != {ROW_W{1'b0}});
      assign hold_row        = in_row;
      assign hold_grp        = in_grp;
      assign hold_lane_valid = in_lane_valid;
      assign hold_lanes      = in_lanes;
    end else begin : g_hold
      reg [HOLD-1:0] hold_valid_q;
      // The oldest bit leaves the shift register
      /* verilator lint_off UNUSEDSIGNAL */
      wire [HOLD:0] hold_valid_next = {hold_valid_q, in_valid && (in_row != {ROW_W{1'b0}})};
      /* verilator lint_on UNUSEDSIGNAL */
      reg [HOLD_W-1:0] hold_beat_q[0:HOLD-1];
      integer hk;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hold_valid_q <= {HOLD{1'b0}};
        end else if (en) begin
          hold_valid_q <= hold_valid_next[HOLD-1:0];
        end
      end

      always @(posedge clk) begin
        if (en) begin
          hold_beat_q[0] <= {in_row, in_grp, in_lane_valid, in_lanes};
          for (hk = 1; hk < HOLD; hk = hk + 1) begin
            hold_beat_q[hk] <= hold_beat_q[hk-1];
          end
        end
      end

      assign hold_valid = hold_valid_q[HOLD-1];
      assign {hold_row, hold_grp, hold_lane_valid, hold_lanes} = hold_beat_q[HOLD-1];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Update lanes, result in cycle 4 after the beat
  // --------------------------------------------------------------------------
  wire        [ FLT_W-1:0] upd_r = rfac_q[hold_row];
  wire signed [MANT_W-1:0] upd_res_re               [0:2];
  wire signed [MANT_W-1:0] upd_res_im               [0:2];
  wire signed [ EXP_W-1:0] upd_res_exp              [0:2];

  // A zero float is told by its mantissas
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     upd_res_zero             [0:2];
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (gi = 0; gi < 3; gi = gi + 1) begin : g_lane
      localparam integer GI_I = gi;
      wire [IDX_W:0] lane_col = {{(IDX_W + 1 - ROW_W) {1'b0}}, hold_row} +
          LANE_STEP * {{(IDX_W + 1 - GRP_W) {1'b0}}, hold_grp} + GI_I[IDX_W:0];
      wire [FLT_W-1:0] lane_q = (lane_col < N_COL) ? prow_q[lane_col[IDX_W-1:0]] : {FLT_W{1'b0}};
      wire [FLT_W-1:0] lane_a = hold_lanes[gi*LANE_W+:FLT_W];

      nkr_inv_upd #(
          .MANT_W(MANT_W),
          .EXP_W (EXP_W)
      ) u_upd (
          .clk     (clk),
          .en      (en),
          .a_re    (lane_a[MANT_W-1:0]),
          .a_im    (lane_a[MANT_W+:MANT_W]),
          .a_exp   (lane_a[2*MANT_W+:EXP_W]),
          .r_re    (upd_r[MANT_W-1:0]),
          .r_im    (upd_r[MANT_W+:MANT_W]),
          .r_exp   (upd_r[2*MANT_W+:EXP_W]),
          .q_re    (lane_q[MANT_W-1:0]),
          .q_im    (lane_q[MANT_W+:MANT_W]),
          .q_exp   (lane_q[2*MANT_W+:EXP_W]),
          .diag    ((gi == 0) && (hold_grp == {GRP_W{1'b0}})),
          .out_re  (upd_res_re[gi]),
          .out_im  (upd_res_im[gi]),
          .out_exp (upd_res_exp[gi]),
          .out_zero(upd_res_zero[gi])
      );
    end
  endgenerate

  // Beat facts travel beside the lanes for the four cycles
  localparam MD_W = ROW_W + GRP_W + 3 + 3 * AUX_W + 1;

  reg [3:0] md_valid_q;
  reg [MD_W-1:0] md_q[0:3];
  integer mk;
  wire md_row_last = (hold_grp == stage_last_grp_tab[hold_row]);
  wire [3*AUX_W-1:0] md_aux_in = {
    hold_lanes[2*LANE_W+FLT_W+:AUX_W], hold_lanes[LANE_W+FLT_W+:AUX_W], hold_lanes[FLT_W+:AUX_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_valid_q <= 4'd0;
    end else if (en) begin
      md_valid_q <= {md_valid_q[2:0], hold_valid};
    end
  end

  always @(posedge clk) begin
    if (en) begin
      md_q[0] <= {hold_row, hold_grp, hold_lane_valid, md_aux_in, md_row_last};
      for (mk = 1; mk < 4; mk = mk + 1) begin
        md_q[mk] <= md_q[mk-1];
      end
    end
  end

  wire [ROW_W-1:0] pk_row;
  wire [GRP_W-1:0] pk_grp;
  wire [2:0] pk_lane_valid;
  wire [3*AUX_W-1:0] pk_aux;
  wire pk_row_last;
  wire pk_valid = md_valid_q[3];

  assign {pk_row, pk_grp, pk_lane_valid, pk_aux, pk_row_last} = md_q[3];

  // --------------------------------------------------------------------------
  // Packer, the row factor joins the end of its row and the pivot goes last
  // --------------------------------------------------------------------------
  wire [1:0] pk_cnt = stage_last_cnt_tab[pk_row];
  wire [FLT_W-1:0] pk_r = rfac_q[pk_row];
  wire pk_append_in = pk_row_last && (pk_cnt != 2'd3);
  wire pk_append_beat = pk_row_last && (pk_cnt == 2'd3);
  wire pk_final = pk_row_last && (pk_row == LAST_ROW);
  wire [ROW_W-1:0] pk_new_row = pk_row - 1'b1;

  reg [3*LANE_W-1:0] pk_lanes;
  reg [2:0] pk_lanes_valid;
  integer pl;

  always @(*) begin
    for (pl = 0; pl < 3; pl = pl + 1) begin
      pk_lanes[pl*LANE_W+:LANE_W] = {
        pk_aux[pl*AUX_W+:AUX_W], upd_res_exp[pl], upd_res_im[pl], upd_res_re[pl]
      };
    end
    pk_lanes_valid = pk_lane_valid;
    if (pk_append_in) begin
      pk_lanes[$signed({30'd0, pk_cnt})*LANE_W+:LANE_W] = {{AUX_W{1'b0}}, pk_r};
      pk_lanes_valid[pk_cnt] = 1'b1;
    end
  end

  wire pk_first = (pk_row == 1) && (pk_grp == {GRP_W{1'b0}});
  wire [BEAT_W-1:0] pk_beat_a = {pk_first, 1'b0, pk_new_row, pk_grp, pk_lanes_valid, pk_lanes};
  wire [LANE_W-1:0] pk_pivot_lane = {piv_aux_q, inv_exp_q, {MANT_W{1'b0}}, inv_neg_q};
  wire [BEAT_W-1:0] pk_beat_b = pk_final ?
      {1'b0, 1'b1, pk_row, {GRP_W{1'b0}}, 3'b001, {(2 * LANE_W) {1'b0}}, pk_pivot_lane} :
      {1'b0, 1'b0, pk_new_row, pk_grp + 1'b1, 3'b001, {(2 * LANE_W) {1'b0}},
       {AUX_W{1'b0}}, pk_r};
  wire pk_write_a = pk_valid;
  wire pk_write_b = pk_valid && (pk_append_beat || pk_final);

  // --------------------------------------------------------------------------
  // Output queue, head in registers, up to two writes a cycle
  // --------------------------------------------------------------------------
  reg [BEAT_W-1:0] oq_q[0:QUEUE-1];
  reg [QCNT_W-1:0] oq_count_q;
  reg oq_valid_q;
  wire oq_pop = oq_valid_q;
  wire [QCNT_W-1:0] oq_keep = oq_count_q - {{(QCNT_W - 1) {1'b0}}, oq_pop};
  wire signed [31:0] oq_keep_w = $signed({{(32 - QCNT_W) {1'b0}}, oq_keep});
  wire [QCNT_W-1:0] oq_count_next = oq_keep + {{(QCNT_W - 1) {1'b0}}, pk_write_a} +
      {{(QCNT_W - 1) {1'b0}}, pk_write_b};
  integer oi;

  // The valid flag is registered beside the count, so out_valid leaves a flop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oq_count_q <= {QCNT_W{1'b0}};
      oq_valid_q <= 1'b0;
    end else if (en) begin
      oq_count_q <= oq_count_next;
      oq_valid_q <= (oq_count_next != {QCNT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (en) begin
      for (oi = 0; oi < QUEUE; oi = oi + 1) begin
        if (oi < oq_keep_w) begin
          oq_q[oi] <= (oq_pop && (oi + 1 < QUEUE)) ? oq_q[oi+1] : oq_q[oi];
        end else if (oi == oq_keep_w) begin
          oq_q[oi] <= pk_beat_a;
        end else if (oi == oq_keep_w + 1) begin
          oq_q[oi] <= pk_beat_b;
        end
      end
    end
  end

  assign out_valid = oq_pop;
  assign {out_first, out_last, out_row, out_grp, out_lane_valid, out_lanes} = oq_q[0];

  // Header of the first output beat
  always @(posedge clk) begin
    if (en && pk_valid && pk_first) begin
      out_hd_zf         <= hd_zf_q;
      out_hd_keff       <= hd_keff_q;
      out_hd_clamp_mant <= hd_clamp_mant_q;
      out_hd_clamp_exp  <= hd_clamp_exp_q;
      out_hd_clamp_pk   <= hd_clamp_pk_q;
      out_hd_clamp_flag <= hd_clamp_flag_q;
      out_hd_near_en    <= hd_near_en_q;
      out_hd_near_mant  <= hd_near_mant_q;
      out_hd_near_exp   <= hd_near_exp_q;
      out_hd_cinv_mant  <= hd_cinv_mant_q;
      out_hd_cinv_exp   <= hd_cinv_exp_q;
      out_hd_ill        <= hd_ill_q;
      out_hd_near       <= hd_near_q;
    end
  end

endmodule
