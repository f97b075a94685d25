// ============================================================================
// nkr_seq_cfg.v  Role, configuration sets, commit and schedule
// ============================================================================

module nkr_seq_cfg #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    // Register bus
    input seq_bus_wr,
    input [15:0] seq_bus_addr,
    input [31:0] seq_bus_wdata,
    output [31:0] seq_cfg_rdata,
    output seq_cfg_hit,
    // Slot boundary from ing
    input ing_slot_start,
    input [NKR_SFN_W-1:0] ing_slot_sfn,
    input [NKR_SLOT_W-1:0] ing_slot_slot,
    // Schedule table for ing
    output [NKR_SLOTS*NKR_SYMBOLS*NKR_CLASS_W-1:0] seq_sched_table,
    // Commit events and state
    output seq_commit_ok,
    output seq_commit_bad,
    output seq_commit_late,
    output seq_commit_armed,
    // Active configuration
    output [NKR_SNAP_W-1:0] cfg_snap,
    output [3:0] cfg_gain_ref,
    output [15:0] cfg_noise_floor,
    output [15:0] cfg_zf_thresh,
    output [15:0] cfg_mmse_thresh,
    output [15:0] cfg_bundle_timeout,
    output [15:0] cfg_child_timeout,
    output [15:0] cfg_merge_timeout,
    output cfg_root,
    output cfg_parent_en,
    output [1:0] cfg_child_en,
    output cfg_ul_en,
    output cfg_dl_en
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Configuration set, one image a register from CFG_LAYERS to CFG_MTO
  // --------------------------------------------------------------------------
  localparam CFG_REGS = 11;
  localparam CFG_IDX_W = 4;

  localparam IDX_LAYERS = 0;
  localparam IDX_PRB = 1;
  localparam IDX_BUNDLE = 2;
  localparam IDX_GAIN = 3;
  localparam IDX_FLOOR = 4;
  localparam IDX_ZF_TH = 5;
  localparam IDX_MM_TH = 6;
  localparam IDX_ID = 7;
  localparam IDX_BTO = 8;
  localparam IDX_CTO = 9;
  localparam IDX_MTO = 10;

  // Field positions inside the images
  localparam PRB_FIRST_LSB = 0;
  localparam PRB_COUNT_LSB = 16;
  localparam BUNDLE_P_LSB = 0;
  localparam BUNDLE_L_LSB = 8;
  localparam BUNDLE_ZF_LSB = 16;
  localparam BUNDLE_F_LSB = 24;

  localparam [31:0] MASK_LAYERS = 32'h0000_001F;
  localparam [31:0] MASK_PRB = 32'h01FF_01FF;
  localparam [31:0] MASK_BUNDLE = 32'h0701_0707;
  localparam [31:0] MASK_GAIN = 32'h0000_000F;
  localparam [31:0] MASK_HALF = 32'h0000_FFFF;
  localparam [31:0] MASK_ID = 32'h0000_00FF;

  // Reduced builds start from the largest legal K and PRB count.
  localparam [4:0] RST_K = (NKR_LAYERS[4:0] < NKR_RST_LAYERS) ? NKR_LAYERS[4:0] : NKR_RST_LAYERS;
  localparam [8:0] RST_COUNT = (NKR_PRBS[8:0] < NKR_RST_PRB_COUNT) ? NKR_PRBS[8:0] :
      NKR_RST_PRB_COUNT;

  localparam [31:0] RST_LAYERS_IMG = {27'd0, RST_K};
  localparam [31:0] RST_PRB_IMG = {7'd0, RST_COUNT, 7'd0, NKR_RST_PRB_FIRST};
  localparam [31:0] RST_BUNDLE_IMG = ({29'd0, NKR_RST_F} << BUNDLE_F_LSB) |
      ({29'd0, NKR_RST_L} << BUNDLE_L_LSB) | ({29'd0, NKR_RST_P} << BUNDLE_P_LSB);

  // The bundle timeout resets well above the weight-store backlog of the most
  // one-PRB bundles at 128 antennas, so that the reset set suits every bundle
  // size.
  localparam [15:0] RST_BTO = 16'd32768;

  function [31:0] cfg_mask;
    input integer index;
    case (index)
      IDX_LAYERS: cfg_mask = MASK_LAYERS;
      IDX_PRB:    cfg_mask = MASK_PRB;
      IDX_BUNDLE: cfg_mask = MASK_BUNDLE;
      IDX_GAIN:   cfg_mask = MASK_GAIN;
      IDX_ID:     cfg_mask = MASK_ID;
      default:    cfg_mask = MASK_HALF;
    endcase
  endfunction

  function [31:0] cfg_reset;
    input integer index;
    case (index)
      IDX_LAYERS: cfg_reset = RST_LAYERS_IMG;
      IDX_PRB:    cfg_reset = RST_PRB_IMG;
      IDX_BUNDLE: cfg_reset = RST_BUNDLE_IMG;
      IDX_GAIN:   cfg_reset = {28'd0, NKR_RST_GAIN_REF};
      IDX_FLOOR:  cfg_reset = {16'd0, NKR_RST_FLOOR};
      IDX_ZF_TH:  cfg_reset = {16'd0, NKR_RST_ZF_TH};
      IDX_MM_TH:  cfg_reset = {16'd0, NKR_RST_MM_TH};
      IDX_ID:     cfg_reset = 32'd0;
      IDX_BTO:    cfg_reset = {16'd0, RST_BTO};
      default:    cfg_reset = {16'd0, NKR_RST_TIMEOUT};
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  localparam [15:0] CFG_FIRST = NKR_REG_CFG_LAYERS;
  localparam [15:0] CFG_LAST = NKR_REG_CFG_MTO;
  localparam [15:0] ACT_FIRST = NKR_REG_CFG_LAYERS + NKR_REG_ACTIVE_OFS;
  localparam [15:0] ACT_LAST = NKR_REG_CFG_MTO + NKR_REG_ACTIVE_OFS;
  localparam integer SCHED_SPAN = 4 * (NKR_SLOTS - 1);
  localparam [15:0] SCHED_LAST = NKR_REG_SCHED_BASE + SCHED_SPAN[15:0];

  wire [15:0] seq_addr = seq_bus_addr;
  wire seq_aligned = seq_addr[1:0] == 2'b00;

  wire seq_hit_id = seq_addr == NKR_REG_ID;
  wire seq_hit_build = seq_addr == NKR_REG_BUILD;
  wire seq_hit_role = seq_addr == NKR_REG_ROLE;
  wire seq_hit_commit = seq_addr == NKR_REG_COMMIT;
  wire seq_hit_shadow = seq_aligned && seq_addr >= CFG_FIRST && seq_addr <= CFG_LAST;
  wire seq_hit_active = seq_aligned && seq_addr >= ACT_FIRST && seq_addr <= ACT_LAST;
  wire seq_hit_sched = seq_aligned && seq_addr >= NKR_REG_SCHED_BASE && seq_addr <= SCHED_LAST;

  // Index within the configuration set or the schedule table
  wire [CFG_IDX_W-1:0] seq_cfg_index = seq_addr[CFG_IDX_W+1:2] - CFG_FIRST[CFG_IDX_W+1:2];
  wire [4:0] seq_sched_index = seq_addr[6:2];

  // --------------------------------------------------------------------------
  // Shadow and active sets
  // --------------------------------------------------------------------------
  wire [31:0] seq_shadow_word[0:CFG_REGS-1];
  wire [31:0] seq_active_word[0:CFG_REGS-1];
  wire seq_commit_take;
  wire seq_commit_legal;

  genvar reg_index;
  generate
    for (reg_index = 0; reg_index < CFG_REGS; reg_index = reg_index + 1) begin : g_cfg
      localparam [CFG_IDX_W-1:0] INDEX = reg_index;
      localparam integer INDEX_INT = reg_index;

      reg [31:0] shadow_q;
      reg [31:0] active_q;

      // A write in the commit cycle lands after the copy below, so the
      // active set takes the value from before the write.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q <= cfg_reset(INDEX_INT);
        end else if (seq_bus_wr && seq_hit_shadow && seq_cfg_index == INDEX) begin
          shadow_q <= seq_bus_wdata & cfg_mask(INDEX_INT);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active_q <= cfg_reset(INDEX_INT);
        end else if (seq_commit_take && seq_commit_legal) begin
          active_q <= shadow_q;
        end
      end

      assign seq_shadow_word[reg_index] = shadow_q;
      assign seq_active_word[reg_index] = active_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Legality of the shadow set
  // --------------------------------------------------------------------------
  wire [4:0] shadow_k = seq_shadow_word[IDX_LAYERS][4:0];
  wire [8:0] shadow_first = seq_shadow_word[IDX_PRB][PRB_FIRST_LSB+:9];
  wire [8:0] shadow_count = seq_shadow_word[IDX_PRB][PRB_COUNT_LSB+:9];
  wire [2:0] shadow_p = seq_shadow_word[IDX_BUNDLE][BUNDLE_P_LSB+:3];
  wire [2:0] shadow_l = seq_shadow_word[IDX_BUNDLE][BUNDLE_L_LSB+:3];
  wire [2:0] shadow_f = seq_shadow_word[IDX_BUNDLE][BUNDLE_F_LSB+:3];

  localparam integer BUNDLES_INT = NKR_BUNDLES;
  localparam [4:0] K_MAX = NKR_LAYERS[4:0];
  localparam [9:0] PRB_LIMIT = NKR_PRBS[9:0];
  localparam [8:0] BUNDLE_LIMIT = BUNDLES_INT[8:0];

  wire [2:0] seq_min_pc = (shadow_count < {6'd0, shadow_p}) ? shadow_count[2:0] : shadow_p;
  wire [5:0] seq_group_room = {seq_min_pc, 3'b000} + {1'b0, seq_min_pc, 2'b00};
  wire [9:0] seq_prb_end = {1'b0, shadow_first} + {1'b0, shadow_count};

  reg  [8:0] seq_bundles;
  always @(*) begin
    case (shadow_p)
      3'd2:    seq_bundles = {1'b0, shadow_count[8:1]};
      3'd4:    seq_bundles = {2'b00, shadow_count[8:2]};
      default: seq_bundles = shadow_count;
    endcase
    if (seq_bundles == 9'd0) begin
      seq_bundles = 9'd1;
    end
  end

  wire seq_k_ok = shadow_k != 5'd0 && shadow_k <= K_MAX && {1'b0, shadow_k} <= seq_group_room;
  wire seq_l_ok = shadow_l == 3'd2 || shadow_l == 3'd4;
  wire seq_p_ok = shadow_p == 3'd1 || shadow_p == 3'd2 || shadow_p == 3'd4;
  wire seq_f_ok = shadow_f >= 3'd1 && shadow_f <= 3'd6;
  wire seq_range_ok = shadow_count != 9'd0 && seq_prb_end <= PRB_LIMIT;
  wire seq_bundle_ok = seq_bundles <= BUNDLE_LIMIT;

  assign seq_commit_legal = seq_k_ok && seq_l_ok && seq_p_ok && seq_f_ok && seq_range_ok &&
      seq_bundle_ok;

  // --------------------------------------------------------------------------
  // Commit
  // --------------------------------------------------------------------------
  reg [NKR_SFN_W-1:0] seq_target_sfn_q;
  reg [NKR_SLOT_W-1:0] seq_target_slot_q;
  reg seq_armed_q;
  reg seq_commit_ok_q;
  reg seq_commit_bad_q;
  reg seq_commit_late_q;

  assign seq_commit_take = ing_slot_start && seq_armed_q && ing_slot_sfn == seq_target_sfn_q &&
      ing_slot_slot == seq_target_slot_q;

  // Slot in progress, including one that starts in this cycle
  reg seq_cur_valid_q;
  reg [NKR_SFN_W-1:0] seq_cur_sfn_q;
  reg [NKR_SLOT_W-1:0] seq_cur_slot_q;

  wire seq_cur_valid = ing_slot_start || seq_cur_valid_q;
  wire [NKR_SFN_W-1:0] seq_cur_sfn = ing_slot_start ? ing_slot_sfn : seq_cur_sfn_q;
  wire [NKR_SLOT_W-1:0] seq_cur_slot = ing_slot_start ? ing_slot_slot : seq_cur_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cur_valid_q <= 1'b0;
      seq_cur_sfn_q   <= {NKR_SFN_W{1'b0}};
      seq_cur_slot_q  <= {NKR_SLOT_W{1'b0}};
    end else if (ing_slot_start) begin
      seq_cur_valid_q <= 1'b1;
      seq_cur_sfn_q   <= ing_slot_sfn;
      seq_cur_slot_q  <= ing_slot_slot;
    end
  end

  // An armed write that names the slot in progress is refused, because that
  // slot has already started with the old set.
  wire seq_commit_write = seq_bus_wr && seq_hit_commit;
  wire seq_commit_late_now = seq_commit_write && seq_bus_wdata[NKR_COMMIT_ARM] && seq_cur_valid &&
      seq_bus_wdata[9:0] == seq_cur_sfn && seq_bus_wdata[14:10] == seq_cur_slot;

  // A COMMIT write in the commit cycle wins and arms the next commit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_target_sfn_q  <= {NKR_SFN_W{1'b0}};
      seq_target_slot_q <= {NKR_SLOT_W{1'b0}};
      seq_armed_q       <= 1'b0;
      seq_commit_ok_q   <= 1'b0;
      seq_commit_bad_q  <= 1'b0;
      seq_commit_late_q <= 1'b0;
    end else begin
      seq_commit_ok_q   <= seq_commit_take && seq_commit_legal;
      seq_commit_bad_q  <= seq_commit_take && !seq_commit_legal;
      seq_commit_late_q <= seq_commit_late_now;
      if (seq_commit_write) begin
        seq_target_sfn_q  <= seq_bus_wdata[9:0];
        seq_target_slot_q <= seq_bus_wdata[14:10];
        seq_armed_q       <= seq_bus_wdata[NKR_COMMIT_ARM] && !seq_commit_late_now;
      end else if (seq_commit_take) begin
        seq_armed_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Role
  // --------------------------------------------------------------------------
  localparam [31:0] MASK_ROLE = 32'h0000_030F;

  reg [31:0] seq_role_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_role_q <= 32'd0;
    end else if (seq_bus_wr && seq_hit_role) begin
      seq_role_q <= seq_bus_wdata & MASK_ROLE;
    end
  end

  // --------------------------------------------------------------------------
  // Slot schedule table
  // --------------------------------------------------------------------------
  localparam SCHED_W = NKR_CLASS_W * NKR_SYMBOLS;

  wire [SCHED_W-1:0] seq_sched_row[0:NKR_SLOTS-1];

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < NKR_SLOTS; slot_index = slot_index + 1) begin : g_sched
      localparam [4:0] SLOT_ID = slot_index;

      reg [SCHED_W-1:0] row_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_q <= {SCHED_W{1'b0}};
        end else if (seq_bus_wr && seq_hit_sched && seq_sched_index == SLOT_ID) begin
          row_q <= seq_bus_wdata[SCHED_W-1:0];
        end
      end

      assign seq_sched_row[slot_index] = row_q;

      // ing looks the table up itself, so the bus carries the flops only.
      assign seq_sched_table[slot_index*SCHED_W+:SCHED_W] = row_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  localparam [31:0] BUILD_VALUE = (NKR_PRBS << 16) | (NKR_LAYERS << 8) | NKR_ANTENNAS;

  reg [31:0] seq_rdata;

  always @(*) begin
    seq_rdata = 32'd0;
    if (seq_hit_id) begin
      seq_rdata = NKR_ID_VALUE;
    end
    if (seq_hit_build) begin
      seq_rdata = BUILD_VALUE;
    end
    if (seq_hit_role) begin
      seq_rdata = seq_role_q;
    end
    if (seq_hit_commit) begin
      seq_rdata = {seq_armed_q, 16'd0, seq_target_slot_q, seq_target_sfn_q};
    end
    if (seq_hit_shadow) begin
      seq_rdata = seq_shadow_word[seq_cfg_index];
    end
    if (seq_hit_active) begin
      seq_rdata = seq_active_word[seq_cfg_index];
    end
    if (seq_hit_sched) begin
      seq_rdata = {{(32 - SCHED_W) {1'b0}}, seq_sched_row[seq_sched_index]};
    end
  end

  assign seq_cfg_rdata = seq_rdata;
  assign seq_cfg_hit = seq_hit_id || seq_hit_build || seq_hit_role || seq_hit_commit ||
      seq_hit_shadow || seq_hit_active || seq_hit_sched;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign cfg_snap = {
    3'd0,
    seq_active_word[IDX_ID][NKR_SNAP_ID_W-1:0],
    seq_active_word[IDX_PRB][PRB_COUNT_LSB+:9],
    seq_active_word[IDX_PRB][PRB_FIRST_LSB+:9],
    seq_active_word[IDX_BUNDLE][BUNDLE_ZF_LSB],
    seq_active_word[IDX_BUNDLE][BUNDLE_F_LSB+:3],
    seq_active_word[IDX_BUNDLE][BUNDLE_P_LSB+:3],
    seq_active_word[IDX_BUNDLE][BUNDLE_L_LSB+:3],
    seq_active_word[IDX_LAYERS][NKR_K_W-1:0]
  };

  assign cfg_gain_ref = seq_active_word[IDX_GAIN][3:0];
  assign cfg_noise_floor = seq_active_word[IDX_FLOOR][15:0];
  assign cfg_zf_thresh = seq_active_word[IDX_ZF_TH][15:0];
  assign cfg_mmse_thresh = seq_active_word[IDX_MM_TH][15:0];
  assign cfg_bundle_timeout = seq_active_word[IDX_BTO][15:0];
  assign cfg_child_timeout = seq_active_word[IDX_CTO][15:0];
  assign cfg_merge_timeout = seq_active_word[IDX_MTO][15:0];

  assign cfg_root = seq_role_q[NKR_ROLE_ROOT];
  assign cfg_parent_en = seq_role_q[NKR_ROLE_PARENT_EN];
  assign cfg_child_en = {seq_role_q[NKR_ROLE_CHILD1_EN], seq_role_q[NKR_ROLE_CHILD0_EN]};
  assign cfg_ul_en = seq_role_q[NKR_ROLE_UL_EN];
  assign cfg_dl_en = seq_role_q[NKR_ROLE_DL_EN];

  assign seq_commit_ok = seq_commit_ok_q;
  assign seq_commit_bad = seq_commit_bad_q;
  assign seq_commit_late = seq_commit_late_q;
  assign seq_commit_armed = seq_armed_q;

endmodule
