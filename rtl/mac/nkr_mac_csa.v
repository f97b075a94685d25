// ============================================================================
// nkr_mac_csa.v  Carry-save reduction of many operands to two
// ============================================================================

module nkr_mac_csa #(
    parameter TERMS = 33,
    parameter WIDTH = 41
) (
    input  [TERMS*WIDTH-1:0] csa_terms,
    output [      WIDTH-1:0] csa_sum,
    output [      WIDTH-1:0] csa_carry
);

  // --------------------------------------------------------------------------
  // Level sizes
  // --------------------------------------------------------------------------
  localparam CSA_MAX_LEVELS = 32;

  function integer csa_count;
    input integer terms;
    input integer depth;
    integer k;
    begin
      csa_count = terms;
      for (k = 0; k < depth; k = k + 1) begin
        if (csa_count > 2) begin
          csa_count = (csa_count / 3) * 2 + (csa_count % 3);
        end
      end
    end
  endfunction

  function integer csa_levels;
    input integer terms;
    integer k;
    integer n;
    begin
      csa_levels = 0;
      n          = terms;
      for (k = 0; k < CSA_MAX_LEVELS; k = k + 1) begin
        if (n > 2) begin
          n          = (n / 3) * 2 + (n % 3);
          csa_levels = csa_levels + 1;
        end
      end
    end
  endfunction

  localparam LEVELS = csa_levels(TERMS);
  localparam LEVEL_W = TERMS * WIDTH;

  // All levels side by side, level k at [k*LEVEL_W +: LEVEL_W]. Places
  // above the operand count of a level are tied to zero and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(LEVELS+1)*LEVEL_W-1:0] csa_all;
  /* verilator lint_on UNUSEDSIGNAL */

  assign csa_all[LEVEL_W-1:0] = csa_terms;

  // --------------------------------------------------------------------------
  // 3:2 levels
  // --------------------------------------------------------------------------
  genvar level;
  genvar group;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam IN_N = csa_count(TERMS, level);
      localparam GROUPS = IN_N / 3;
      localparam REST = IN_N - 3 * GROUPS;
      localparam OUT_N = 2 * GROUPS + REST;
      localparam IN_BASE = level * LEVEL_W;
      localparam OUT_BASE = (level + 1) * LEVEL_W;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_fa
        wire [WIDTH-1:0] csa_a = csa_all[IN_BASE+(3*group)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] csa_b = csa_all[IN_BASE+(3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] csa_c = csa_all[IN_BASE+(3*group+2)*WIDTH+:WIDTH];
        wire [WIDTH-2:0] csa_major = (csa_a[WIDTH-2:0] & csa_b[WIDTH-2:0])
            | (csa_a[WIDTH-2:0] & csa_c[WIDTH-2:0]) | (csa_b[WIDTH-2:0] & csa_c[WIDTH-2:0]);

        assign csa_all[OUT_BASE+(2*group)*WIDTH+:WIDTH]   = csa_a ^ csa_b ^ csa_c;
        assign csa_all[OUT_BASE+(2*group+1)*WIDTH+:WIDTH] = {csa_major, 1'b0};
      end

      for (group = 0; group < REST; group = group + 1) begin : g_pass
        assign csa_all[OUT_BASE+(2*GROUPS+group)*WIDTH+:WIDTH] =
            csa_all[IN_BASE+(3*GROUPS+group)*WIDTH+:WIDTH];
      end

      if (OUT_N < TERMS) begin : g_unused
        localparam UNUSED_W = (TERMS - OUT_N) * WIDTH;
        assign csa_all[OUT_BASE+OUT_N*WIDTH+:UNUSED_W] = {UNUSED_W{1'b0}};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Result pair
  // --------------------------------------------------------------------------
  generate
    if (TERMS > 1) begin : g_two
      assign csa_sum   = csa_all[LEVELS*LEVEL_W+:WIDTH];
      assign csa_carry = csa_all[LEVELS*LEVEL_W+WIDTH+:WIDTH];
    end else begin : g_one
      assign csa_sum   = csa_all[WIDTH-1:0];
      assign csa_carry = {WIDTH{1'b0}};
    end
  endgenerate

endmodule
