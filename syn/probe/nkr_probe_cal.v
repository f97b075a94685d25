// ============================================================================
// nkr_probe_cal.v  Downlink calibration multiply and rounding probe
// ============================================================================

module nkr_probe_cal #(
    parameter SUM_W  = 41,
    parameter COEF_W = 16,
    parameter LANES  = 1,
    parameter SHIFT  = 30
) (
    input  wire                                      clk,
    input  wire                                      probe_valid_in,
    input  wire [                 LANES*2*SUM_W-1:0] probe_sum_in,
    input  wire [                LANES*2*COEF_W-1:0] probe_coef_in,
    output wire [LANES*2*(SUM_W+COEF_W+1-SHIFT)-1:0] probe_out
);

  localparam PROD_W = SUM_W + COEF_W;
  localparam Z_W = PROD_W + 1;
  localparam R_W = Z_W - SHIFT;
  localparam [Z_W-1:0] ROUND_HALF = {{(Z_W - SHIFT) {1'b0}}, 1'b1, {(SHIFT - 1) {1'b0}}};

  // Valid pipe
  reg probe_v_s1;
  reg probe_v_s2;

  always @(posedge clk) begin
    probe_v_s1 <= probe_valid_in;
    probe_v_s2 <= probe_v_s1;
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg signed [ SUM_W-1:0] probe_sre_s0;
      reg signed [ SUM_W-1:0] probe_sim_s0;
      reg signed [COEF_W-1:0] probe_cre_s0;
      reg signed [COEF_W-1:0] probe_cim_s0;
      reg signed [PROD_W-1:0] probe_prod_rr_s1;
      reg signed [PROD_W-1:0] probe_prod_ii_s1;
      reg signed [PROD_W-1:0] probe_prod_ri_s1;
      reg signed [PROD_W-1:0] probe_prod_ir_s1;
      reg signed [   R_W-1:0] probe_out_re_s2;
      reg signed [   R_W-1:0] probe_out_im_s2;

      always @(posedge clk) begin
        if (probe_valid_in) begin
          probe_sre_s0 <= probe_sum_in[lane*2*SUM_W+:SUM_W];
          probe_sim_s0 <= probe_sum_in[lane*2*SUM_W+SUM_W+:SUM_W];
          probe_cre_s0 <= probe_coef_in[lane*2*COEF_W+:COEF_W];
          probe_cim_s0 <= probe_coef_in[lane*2*COEF_W+COEF_W+:COEF_W];
        end
      end

      // Products
      always @(posedge clk) begin
        if (probe_v_s1) begin
          probe_prod_rr_s1 <= probe_cre_s0 * probe_sre_s0;
          probe_prod_ii_s1 <= probe_cim_s0 * probe_sim_s0;
          probe_prod_ri_s1 <= probe_cre_s0 * probe_sim_s0;
          probe_prod_ir_s1 <= probe_cim_s0 * probe_sre_s0;
        end
      end

      // Rounded complex sum
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [Z_W-1:0] probe_re_s1 = probe_prod_rr_s1 - probe_prod_ii_s1 + $signed(ROUND_HALF);
      wire signed [Z_W-1:0] probe_im_s1 = probe_prod_ri_s1 + probe_prod_ir_s1 + $signed(ROUND_HALF);
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (probe_v_s2) begin
          probe_out_re_s2 <= probe_re_s1[Z_W-1:SHIFT];
          probe_out_im_s2 <= probe_im_s1[Z_W-1:SHIFT];
        end
      end

      assign probe_out[lane*2*R_W+:2*R_W] = {probe_out_im_s2, probe_out_re_s2};
    end
  endgenerate

endmodule
