// ============================================================================
// nkr_probe_cmac.v  Complex multiply-accumulate timing probe
// ============================================================================

module nkr_probe_cmac #(
    parameter IN_WIDTH  = 18,
    parameter ACC_WIDTH = 44,
    parameter FOLD      = 0
) (
    input  wire                 clk,
    input  wire                 probe_first_in,
    input  wire [ IN_WIDTH-1:0] probe_a_re_in,
    input  wire [ IN_WIDTH-1:0] probe_a_im_in,
    input  wire [ IN_WIDTH-1:0] probe_b_re_in,
    input  wire [ IN_WIDTH-1:0] probe_b_im_in,
    output wire [ACC_WIDTH-1:0] probe_acc_re_out,
    output wire [ACC_WIDTH-1:0] probe_acc_im_out
);

  localparam PRODUCT_WIDTH = 2 * IN_WIDTH;

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  reg                       probe_first_s0;
  reg signed [IN_WIDTH-1:0] probe_a_re_s0;
  reg signed [IN_WIDTH-1:0] probe_a_im_s0;
  reg signed [IN_WIDTH-1:0] probe_b_re_s0;
  reg signed [IN_WIDTH-1:0] probe_b_im_s0;

  always @(posedge clk) begin
    probe_first_s0 <= probe_first_in;
    probe_a_re_s0  <= probe_a_re_in;
    probe_a_im_s0  <= probe_a_im_in;
    probe_b_re_s0  <= probe_b_re_in;
    probe_b_im_s0  <= probe_b_im_in;
  end

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------
  reg                            probe_first_s1;
  reg signed [PRODUCT_WIDTH-1:0] probe_prod_rr_s1;
  reg signed [PRODUCT_WIDTH-1:0] probe_prod_ii_s1;
  reg signed [PRODUCT_WIDTH-1:0] probe_prod_ri_s1;
  reg signed [PRODUCT_WIDTH-1:0] probe_prod_ir_s1;

  always @(posedge clk) begin
    probe_first_s1   <= probe_first_s0;
    probe_prod_rr_s1 <= probe_a_re_s0 * probe_b_re_s0;
    probe_prod_ii_s1 <= probe_a_im_s0 * probe_b_im_s0;
    probe_prod_ri_s1 <= probe_a_re_s0 * probe_b_im_s0;
    probe_prod_ir_s1 <= probe_a_im_s0 * probe_b_re_s0;
  end

  // Sign-extended partial products
  wire [ACC_WIDTH-1:0] probe_ext_rr_s1;
  wire [ACC_WIDTH-1:0] probe_ext_ii_s1;
  wire [ACC_WIDTH-1:0] probe_ext_ri_s1;
  wire [ACC_WIDTH-1:0] probe_ext_ir_s1;

  assign probe_ext_rr_s1 = {
    {(ACC_WIDTH - PRODUCT_WIDTH) {probe_prod_rr_s1[PRODUCT_WIDTH-1]}}, probe_prod_rr_s1
  };
  assign probe_ext_ii_s1 = {
    {(ACC_WIDTH - PRODUCT_WIDTH) {probe_prod_ii_s1[PRODUCT_WIDTH-1]}}, probe_prod_ii_s1
  };
  assign probe_ext_ri_s1 = {
    {(ACC_WIDTH - PRODUCT_WIDTH) {probe_prod_ri_s1[PRODUCT_WIDTH-1]}}, probe_prod_ri_s1
  };
  assign probe_ext_ir_s1 = {
    {(ACC_WIDTH - PRODUCT_WIDTH) {probe_prod_ir_s1[PRODUCT_WIDTH-1]}}, probe_prod_ir_s1
  };

  // --------------------------------------------------------------------------
  // Accumulation
  // --------------------------------------------------------------------------
  reg [ACC_WIDTH-1:0] probe_acc_re;
  reg [ACC_WIDTH-1:0] probe_acc_im;

  generate
    if (FOLD == 0) begin : g_split

      // Complex product, one carry-propagate add
      reg                 probe_first_s2;
      reg [ACC_WIDTH-1:0] probe_cprod_re_s2;
      reg [ACC_WIDTH-1:0] probe_cprod_im_s2;

      always @(posedge clk) begin
        probe_first_s2    <= probe_first_s1;
        probe_cprod_re_s2 <= probe_ext_rr_s1 - probe_ext_ii_s1;
        probe_cprod_im_s2 <= probe_ext_ri_s1 + probe_ext_ir_s1;
      end

      // Accumulator, one carry-propagate add
      always @(posedge clk) begin
        if (probe_first_s2) begin
          probe_acc_re <= probe_cprod_re_s2;
          probe_acc_im <= probe_cprod_im_s2;
        end else begin
          probe_acc_re <= probe_acc_re + probe_cprod_re_s2;
          probe_acc_im <= probe_acc_im + probe_cprod_im_s2;
        end
      end

    end else begin : g_fold

      // Accumulator and both partial products in one 3:2 row. The
      // subtraction is folded in as the inverted product plus one carry in.
      wire [ACC_WIDTH-1:0] probe_base_re_s1;
      wire [ACC_WIDTH-1:0] probe_base_im_s1;
      wire [ACC_WIDTH-1:0] probe_neg_ii_s1;
      wire [ACC_WIDTH-1:0] probe_save_re_s1;
      wire [ACC_WIDTH-1:0] probe_carry_re_s1;
      wire [ACC_WIDTH-1:0] probe_save_im_s1;
      wire [ACC_WIDTH-1:0] probe_carry_im_s1;

      assign probe_base_re_s1 = probe_first_s1 ? {ACC_WIDTH{1'b0}} : probe_acc_re;
      assign probe_base_im_s1 = probe_first_s1 ? {ACC_WIDTH{1'b0}} : probe_acc_im;
      assign probe_neg_ii_s1 = ~probe_ext_ii_s1;

      assign probe_save_re_s1 = probe_base_re_s1 ^ probe_ext_rr_s1 ^ probe_neg_ii_s1;
      assign probe_carry_re_s1 = {
        (probe_base_re_s1[ACC_WIDTH-2:0] & probe_ext_rr_s1[ACC_WIDTH-2:0])
            | (probe_base_re_s1[ACC_WIDTH-2:0] & probe_neg_ii_s1[ACC_WIDTH-2:0])
            | (probe_ext_rr_s1[ACC_WIDTH-2:0] & probe_neg_ii_s1[ACC_WIDTH-2:0]),
        1'b1
      };

      assign probe_save_im_s1 = probe_base_im_s1 ^ probe_ext_ri_s1 ^ probe_ext_ir_s1;
      assign probe_carry_im_s1 = {
        (probe_base_im_s1[ACC_WIDTH-2:0] & probe_ext_ri_s1[ACC_WIDTH-2:0])
            | (probe_base_im_s1[ACC_WIDTH-2:0] & probe_ext_ir_s1[ACC_WIDTH-2:0])
            | (probe_ext_ri_s1[ACC_WIDTH-2:0] & probe_ext_ir_s1[ACC_WIDTH-2:0]),
        1'b0
      };

      always @(posedge clk) begin
        probe_acc_re <= probe_save_re_s1 + probe_carry_re_s1;
        probe_acc_im <= probe_save_im_s1 + probe_carry_im_s1;
      end

    end
  endgenerate

  assign probe_acc_re_out = probe_acc_re;
  assign probe_acc_im_out = probe_acc_im;

endmodule
