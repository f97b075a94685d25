// ============================================================================
// nkr_che_despread.v  Despread input, cover position and energy of a beat
// ============================================================================

module nkr_che_despread #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input [NKR_BEAT_W-1:0] dsp_data_s0,
    // The offset in the bundle is below 84, so it is formed modulo 256 and
    // the high bits of the subcarrier and bundle are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input [NKR_SC_W-1:0] dsp_sc_s0,
    input [NKR_BUNDLE_W-1:0] dsp_bundle_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the geometry fields of the snapshot are used
    /* verilator lint_off UNUSEDSIGNAL */
    input [NKR_SNAP_W-1:0] dsp_snap_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input [2*NKR_PILOT_W-1:0] dsp_pilot_s1,
    output reg [1:0] dsp_quad_s4,
    output reg [1:0] dsp_quad_s5,
    output reg [3:0] dsp_enable_s5,
    output reg [3:0] dsp_negate_s5,
    output reg [NKR_LANES*2*NKR_Z_W-1:0] dsp_z_s5,
    output [ENERGY_W-1:0] dsp_energy_s10
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam integer LAYER_QUAD_COUNT = NKR_LAYERS / 4;
  localparam [2:0] LAYER_QUADS = LAYER_QUAD_COUNT[2:0];
  localparam COMPONENTS = 2 * NKR_LANES;
  localparam ENERGY_LEAF_W = 2 * NKR_Z_W - 2;
  localparam LEVELS = 5;
  localparam ENERGY_W = ENERGY_LEAF_W + LEVELS;
  localparam NODES = 2 * COMPONENTS - 1;
  localparam OFFSET_W = 8;
  localparam BASE_W = OFFSET_W - 2;

  // ==========================================================================
  // Despread input z = sat19(rnd(conj(p) * y, 12))
  // ==========================================================================
  reg [NKR_BEAT_W-1:0] dsp_data_s1;

  always @(posedge clk) begin
    dsp_data_s1 <= dsp_data_s0;
  end

  wire signed [NKR_PILOT_W-1:0] dsp_pilot_i_s1 = dsp_pilot_s1[0+:NKR_PILOT_W];
  wire signed [NKR_PILOT_W-1:0] dsp_pilot_q_s1 = dsp_pilot_s1[NKR_PILOT_W+:NKR_PILOT_W];
  wire [NKR_LANES*2*NKR_Z_W-1:0] dsp_z_s4;

  genvar lane;
  generate
    for (lane = 0; lane < NKR_LANES; lane = lane + 1) begin : g_lane
      wire [NKR_Z_W-1:0] dsp_z_re_s4;
      wire [NKR_Z_W-1:0] dsp_z_im_s4;

      nkr_che_dsp_lane u_lane (
          .clk            (clk),
          .lane_pilot_i_s1(dsp_pilot_i_s1),
          .lane_pilot_q_s1(dsp_pilot_q_s1),
          .lane_y_i_s1    (dsp_data_s1[lane*NKR_CSAMPLE_W+:NKR_SAMPLE_W]),
          .lane_y_q_s1    (dsp_data_s1[lane*NKR_CSAMPLE_W+NKR_SAMPLE_W+:NKR_SAMPLE_W]),
          .lane_z_re_s4   (dsp_z_re_s4),
          .lane_z_im_s4   (dsp_z_im_s4)
      );

      assign dsp_z_s4[(2*lane)*NKR_Z_W+:NKR_Z_W]   = dsp_z_re_s4;
      assign dsp_z_s4[(2*lane+1)*NKR_Z_W+:NKR_Z_W] = dsp_z_im_s4;
    end
  endgenerate

  // s5: z waits for the accumulator read
  always @(posedge clk) begin
    dsp_z_s5 <= dsp_z_s4;
  end

  // ==========================================================================
  // Energy sum |z|^2 of the beat, s5 to s10
  // ==========================================================================
  // Node n of level k sits at index 2*COMPONENTS - (2*COMPONENTS >> k) + n.
  wire [COMPONENTS*ENERGY_LEAF_W-1:0] dsp_square_s4;
  reg [NODES*ENERGY_W-1:0] dsp_tree_q;
  integer level;
  integer node;

  genvar comp;
  generate
    for (comp = 0; comp < COMPONENTS; comp = comp + 1) begin : g_square
      wire signed [  NKR_Z_W-1:0] dsp_z_one_s4 = dsp_z_s4[comp*NKR_Z_W+:NKR_Z_W];
      // |z| stays below 2^18, so the two top bits of the square are clear
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [2*NKR_Z_W-1:0] dsp_product_s4 = dsp_z_one_s4 * dsp_z_one_s4;
      /* verilator lint_on UNUSEDSIGNAL */
      assign dsp_square_s4[comp*ENERGY_LEAF_W+:ENERGY_LEAF_W] = dsp_product_s4[ENERGY_LEAF_W-1:0];
    end
  endgenerate

  always @(posedge clk) begin
    for (node = 0; node < COMPONENTS; node = node + 1) begin
      dsp_tree_q[node*ENERGY_W+:ENERGY_W] <= {
        {(ENERGY_W - ENERGY_LEAF_W) {1'b0}}, dsp_square_s4[node*ENERGY_LEAF_W+:ENERGY_LEAF_W]
      };
    end
    for (level = 1; level <= LEVELS; level = level + 1) begin
      for (node = 0; node < (COMPONENTS >> level); node = node + 1) begin
        dsp_tree_q[(2*COMPONENTS-(2*COMPONENTS>>level)+node)*ENERGY_W+:ENERGY_W] <=
            dsp_tree_q[(2*COMPONENTS-(2*COMPONENTS>>(level-1))+2*node)*ENERGY_W+:ENERGY_W] +
            dsp_tree_q[(2*COMPONENTS-(2*COMPONENTS>>(level-1))+2*node+1)*ENERGY_W+:ENERGY_W];
      end
    end
  end

  assign dsp_energy_s10 = dsp_tree_q[(NODES-1)*ENERGY_W+:ENERGY_W];

  // ==========================================================================
  // Cover position of the subcarrier
  // ==========================================================================
  // s1: first PRB of the bundle and group count G = ceil(K / L)
  wire [2:0] dsp_p_s0 = dsp_snap_s0[NKR_SNAP_P_LSB+:3];
  wire [2:0] dsp_l_s0 = dsp_snap_s0[NKR_SNAP_L_LSB+:3];
  wire [NKR_K_W-1:0] dsp_k_s0 = dsp_snap_s0[NKR_SNAP_K_LSB+:NKR_K_W];
  wire dsp_l4_s0 = dsp_l_s0 == 3'd4;
  wire [BASE_W-1:0] dsp_bundle_prb_s0 = (dsp_p_s0 == 3'd4) ? {dsp_bundle_s0[BASE_W-3:0], 2'b00} :
                                        (dsp_p_s0 == 3'd2) ? {dsp_bundle_s0[BASE_W-2:0], 1'b0} :
                                        dsp_bundle_s0[BASE_W-1:0];
  // G = ceil(K / L) drops bit 0 of K + L - 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NKR_K_W:0] dsp_k_up_s0 = {1'b0, dsp_k_s0} + (dsp_l4_s0 ? 6'd3 : 6'd1);
  wire [3:0] dsp_groups_s0 = dsp_l4_s0 ? dsp_k_up_s0[5:2] : dsp_k_up_s0[4:1];
  /* verilator lint_on UNUSEDSIGNAL */

  reg [BASE_W-1:0] dsp_base_s1;
  reg [OFFSET_W-1:0] dsp_sc_s1;
  reg dsp_l4_s1;
  reg [2:0] dsp_divisor_s1;

  always @(posedge clk) begin
    dsp_base_s1    <= dsp_bundle_prb_s0 + dsp_snap_s0[NKR_SNAP_FIRST_LSB+:BASE_W];
    dsp_sc_s1      <= dsp_sc_s0[OFFSET_W-1:0];
    dsp_l4_s1      <= dsp_l4_s0;
    dsp_divisor_s1 <= dsp_groups_s0[2:0] - 3'd1;
  end

  // s2: offset from the first subcarrier of the bundle
  reg [OFFSET_W-1:0] dsp_offset_s2;
  reg dsp_l4_s2;
  reg [2:0] dsp_divisor_s2;

  always @(posedge clk) begin
    dsp_offset_s2  <= dsp_sc_s1 - {dsp_base_s1[OFFSET_W-4:0], 3'b000} - {dsp_base_s1, 2'b00};
    dsp_l4_s2      <= dsp_l4_s1;
    dsp_divisor_s2 <= dsp_divisor_s1;
  end

  // s3: block j and position i, group g = j mod G from the table
  wire [5:0] dsp_block_s2 = dsp_l4_s2 ? dsp_offset_s2[7:2] : dsp_offset_s2[6:1];
  wire [1:0] dsp_pos_s2 = dsp_l4_s2 ? dsp_offset_s2[1:0] : {1'b0, dsp_offset_s2[0]};
  // Only the remainder is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [8:0] dsp_divmod_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  nkr_che_divmod_rom u_group (
      .index({dsp_divisor_s2, dsp_block_s2}),
      .value(dsp_divmod_s2)
  );

  reg [2:0] dsp_group_s3;
  reg [1:0] dsp_pos_s3;
  reg dsp_l4_s3;

  always @(posedge clk) begin
    dsp_group_s3 <= dsp_divmod_s2[2:0];
    dsp_pos_s3   <= dsp_pos_s2;
    dsp_l4_s3    <= dsp_l4_s2;
  end

  // s4: layer quad and the Walsh sign of every layer in it
  wire [1:0] dsp_quad_s3 = dsp_l4_s3 ? dsp_group_s3[1:0] : dsp_group_s3[2:1];
  wire dsp_quad_ok_s3 = {1'b0, dsp_quad_s3} < LAYER_QUADS;
  wire [3:0] dsp_enable_s3;
  wire [3:0] dsp_negate_s3;

  genvar slot;
  generate
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_slot
      localparam [1:0] SLOT_CODE = slot;
      wire [1:0] dsp_code_s3 = dsp_l4_s3 ? SLOT_CODE : {1'b0, SLOT_CODE[0]};
      assign dsp_enable_s3[slot] = dsp_quad_ok_s3 && (dsp_l4_s3 || SLOT_CODE[1] == dsp_group_s3[0]);
      assign dsp_negate_s3[slot] = ^(dsp_code_s3 & dsp_pos_s3);
    end
  endgenerate

  reg [3:0] dsp_enable_s4;
  reg [3:0] dsp_negate_s4;

  always @(posedge clk) begin
    dsp_quad_s4   <= dsp_quad_s3;
    dsp_enable_s4 <= dsp_enable_s3;
    dsp_negate_s4 <= dsp_negate_s3;
    dsp_quad_s5   <= dsp_quad_s4;
    dsp_enable_s5 <= dsp_enable_s4;
    dsp_negate_s5 <= dsp_negate_s4;
  end

endmodule
