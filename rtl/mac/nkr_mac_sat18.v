// ============================================================================
// nkr_mac_sat18.v  Rounding halve and symmetric 18-bit saturation
// ============================================================================

module nkr_mac_sat18 #(
    parameter IN_W = 42
) (
    input [IN_W-1:0] sat_v,
    output [NKR_EST_W-1:0] sat_value,
    output sat_clamp
);

  `include "nkr_defs.vh"

  localparam Q_W = IN_W - 1;

  localparam [NKR_EST_W-1:0] SAT_POS = NKR_EST_MAX;
  localparam [NKR_EST_W-1:0] SAT_NEG = {1'b1, {(NKR_EST_W - 2) {1'b0}}, 1'b1};

  // The value is q + c with q = v >> 1 and c = v[0]. Whether it fits is
  // decided from q alone, so the add is only 18 bits wide.
  wire [        Q_W-1:0] sat_q = sat_v[IN_W-1:1];
  wire                   sat_c = sat_v[0];
  wire                   sat_neg = sat_q[Q_W-1];
  wire [Q_W-NKR_EST_W:0] sat_upper = sat_q[Q_W-1:NKR_EST_W-1];
  wire                   sat_fits = &sat_upper || ~|sat_upper;
  wire                   sat_at_max = !sat_neg && &sat_q[NKR_EST_W-2:0];
  wire                   sat_at_min = sat_neg && ~|sat_q[NKR_EST_W-2:0];

  assign sat_clamp = !sat_fits || (sat_at_max && sat_c) || (sat_at_min && !sat_c);
  assign sat_value = sat_clamp ? (sat_neg ? SAT_NEG : SAT_POS)
                               : sat_q[NKR_EST_W-1:0] + {{(NKR_EST_W - 1) {1'b0}}, sat_c};

endmodule
