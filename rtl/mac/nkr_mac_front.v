// ============================================================================
// nkr_mac_front.v  RE buffer, bundle runs, weight sets and issue
// ============================================================================

module nkr_mac_front #(
    parameter NKR_ANTENNAS = 64,
    parameter NKR_LAYERS   = 16,
    parameter NKR_PRBS     = 273
) (
    input clk,
    input rst_n,
    input ing_dat_valid,
    output mac_dat_ready,
    input [NKR_BEAT_W-1:0] ing_dat_data,
    input [NKR_BEAT_IDX_W-1:0] ing_dat_beat,
    input ing_dat_last,
    input [NKR_TAG_W-1:0] ing_dat_tag,
    input [NKR_BUNDLE_W-1:0] ing_dat_bundle,
    input [NKR_GEN_W-1:0] ing_dat_gen,
    input [NKR_FLAG_W-1:0] ing_dat_flags,
    input [NKR_SNAP_W-1:0] ing_dat_snap,
    output mac_wgen_ld_valid,
    input wgen_mac_ld_ready,
    output [NKR_GEN_W-1:0] mac_wgen_ld_gen,
    output [NKR_BUNDLE_W-1:0] mac_wgen_ld_bundle,
    output mac_wgen_ld_set,
    input wgen_mac_ld_done,
    input wgen_mac_ld_set,
    input [NKR_LD_W-1:0] wgen_mac_ld_status,
    input wgen_mac_row_valid,
    output mac_wgen_row_ready,
    input [MAC_OPS_W-1:0] wgen_mac_row_data,
    input dl_mac_ld_valid,
    output mac_dl_ld_ready,
    input [NKR_GEN_W-1:0] dl_mac_ld_gen,
    input [NKR_BUNDLE_W-1:0] dl_mac_ld_bundle,
    output mac_dl_ld_set,
    output mac_wgen_dl_valid,
    input wgen_mac_dl_ready,
    output [NKR_GEN_W-1:0] mac_wgen_dl_gen,
    output [NKR_BUNDLE_W-1:0] mac_wgen_dl_bundle,
    output mac_wgen_dl_set,
    input wgen_mac_dl_done,
    input wgen_mac_dl_set,
    input [NKR_LD_W-1:0] wgen_mac_dl_status,
    output reg mac_dl_ld_done,
    output reg [NKR_LD_W-1:0] mac_dl_ld_status,
    output reg mac_dl_lost,
    output reg mac_dl_lost_set,
    input dl_mac_free,
    input dl_mac_free_set,
    input dl_mac_valid,
    output reg mac_dl_ready,
    input [NKR_BEAT_IDX_W-1:0] dl_mac_beat,
    input dl_mac_set,
    input dl_mac_zero,
    input [MAC_OPS_W-1:0] dl_mac_sym,
    input [MAC_USER_W-1:0] dl_mac_user,
    input mac_release_valid,
    input [MAC_RUN_W-1:0] mac_release_run,
    output reg mac_det_s0,
    output reg mac_gen_s0,
    output reg mac_dl_s0,
    output reg [NKR_BEAT_IDX_W-1:0] mac_beat_s0,
    output reg mac_set_s0,
    output reg mac_zero_s0,
    output reg mac_first_s0,
    output reg mac_last_s0,
    output reg mac_start_s0,
    output reg [MAC_RUN_W-1:0] mac_run_s0,
    output reg [NKR_LD_W-1:0] mac_status_s0,
    output reg [MAC_INFO_W-1:0] mac_info_s0,
    output reg [MAC_USER_W-1:0] mac_user_s0,
    output reg [MAC_OPS_W-1:0] mac_op_s0
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // The RE buffer holds 16 REs. Its depth is the look-ahead that hides a
  // weight load behind the REs in front of it.
  localparam MAC_BUF_RES = 16;
  localparam MAC_BUF_DEPTH = MAC_BUF_RES * NKR_BEATS;
  localparam MAC_BUF_ADDR_W = $clog2(MAC_BUF_DEPTH);
  localparam MAC_RE_ADDR_W = $clog2(MAC_BUF_RES);
  localparam MAC_RUN_W = 2;
  localparam MAC_INFO_W = NKR_SNAP_W + NKR_TAG_W + NKR_GEN_W + NKR_BUNDLE_W + NKR_FLAG_W;
  localparam MAC_SIDE_W = MAC_INFO_W + 2 + MAC_RUN_W;
  localparam MAC_KEY_W = NKR_GEN_W + NKR_BUNDLE_W;
  localparam MAC_LOAD_W = MAC_KEY_W + MAC_RUN_W;
  localparam MAC_OP_W = NKR_EST_W;
  localparam MAC_OPS_W = NKR_LANES * NKR_WORD_W;
  localparam MAC_USER_W = NKR_DL_OUT_USER_W;

  // Weight set states
  localparam [1:0] SET_FREE = 2'd0;
  localparam [1:0] SET_LOADING = 2'd1;
  localparam [1:0] SET_READY = 2'd2;

  // Flags that leave an RE without weights
  localparam [NKR_FLAG_W-1:0] NOLOAD_MASK = (1 << NKR_FL_NO_WEIGHTS) | (1 << NKR_FL_FRAMING)
      | (1 << NKR_FL_RANGE);

  localparam [NKR_BEAT_IDX_W-1:0] BEAT_ZERO = 0;
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_ONE = 1;
  localparam integer BEATS_LESS_ONE = NKR_BEATS - 1;
  localparam [NKR_BEAT_IDX_W-1:0] BEAT_LAST = BEATS_LESS_ONE[NKR_BEAT_IDX_W-1:0];
  localparam [MAC_RUN_W-1:0] RUN_ONE = 1;

  // --------------------------------------------------------------------------
  // RE intake
  // --------------------------------------------------------------------------
  wire mac_data_wr_ready;
  wire mac_side_wr_ready;
  wire mac_run_wr_ready;
  wire mac_in_fire = ing_dat_valid && mac_dat_ready;
  wire mac_in_first = ing_dat_beat == BEAT_ZERO;

  reg [NKR_SNAP_W-1:0] mac_in_snap_q;
  reg [NKR_TAG_W-1:0] mac_in_tag_q;
  reg [NKR_GEN_W-1:0] mac_in_gen_q;
  reg [NKR_BUNDLE_W-1:0] mac_in_bundle_q;
  reg [NKR_FLAG_W-1:0] mac_in_flags_q;

  // The RE keeps the tag of its first beat and every flag of any beat
  wire [NKR_SNAP_W-1:0] mac_re_snap = mac_in_first ? ing_dat_snap : mac_in_snap_q;
  wire [NKR_TAG_W-1:0] mac_re_tag = mac_in_first ? ing_dat_tag : mac_in_tag_q;
  wire [NKR_GEN_W-1:0] mac_re_gen = mac_in_first ? ing_dat_gen : mac_in_gen_q;
  wire [NKR_BUNDLE_W-1:0] mac_re_bundle = mac_in_first ? ing_dat_bundle : mac_in_bundle_q;
  wire [NKR_FLAG_W-1:0] mac_in_flags = mac_in_first ? {NKR_FLAG_W{1'b0}} : mac_in_flags_q;
  wire [NKR_FLAG_W-1:0] mac_re_flags = mac_in_flags | ing_dat_flags;

  always @(posedge clk) begin
    if (mac_in_fire) begin
      mac_in_snap_q   <= mac_re_snap;
      mac_in_tag_q    <= mac_re_tag;
      mac_in_gen_q    <= mac_re_gen;
      mac_in_bundle_q <= mac_re_bundle;
      mac_in_flags_q  <= mac_re_flags;
    end
  end

  // --------------------------------------------------------------------------
  // Bundle runs
  // --------------------------------------------------------------------------
  // A run is a sequence of REs that need the weights of one (generation,
  // bundle). REs without weights do not break a run. Runs alternate between
  // the two weight sets, set = run[0].
  function [MAC_RUN_W-1:0] mac_new_run_id;
    input [MAC_RUN_W-1:0] run;
    input step;
    begin
      mac_new_run_id = step ? run + RUN_ONE : run;
    end
  endfunction

  reg mac_key_valid_q;
  reg [MAC_KEY_W-1:0] mac_key_q;
  reg [MAC_RUN_W-1:0] mac_run_q;

  wire [MAC_KEY_W-1:0] mac_re_key = {mac_re_gen, mac_re_bundle};
  wire mac_re_noload = |(mac_re_flags & NOLOAD_MASK);
  wire mac_re_new_run = !mac_re_noload && (!mac_key_valid_q || mac_re_key != mac_key_q);
  wire [MAC_RUN_W-1:0] mac_re_run = mac_new_run_id(mac_run_q, mac_re_new_run);
  wire mac_re_done = mac_in_fire && ing_dat_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_key_valid_q <= 1'b0;
      mac_key_q       <= {MAC_KEY_W{1'b0}};
      mac_run_q       <= {MAC_RUN_W{1'b0}};
    end else if (mac_re_done && mac_re_new_run) begin
      mac_key_valid_q <= 1'b1;
      mac_key_q       <= mac_re_key;
      mac_run_q       <= mac_re_run;
    end else if (mac_idle_free) begin
      mac_key_valid_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // RE buffer: beats in a RAM FIFO, one side entry per complete RE
  // --------------------------------------------------------------------------
  wire                    mac_data_rd_valid;
  wire                    mac_data_pop;
  wire [  NKR_BEAT_W-1:0] mac_data_head;

  // The levels are not needed, because the ready flags gate the input
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAC_BUF_ADDR_W:0] mac_data_count;
  wire [ MAC_RE_ADDR_W:0] mac_side_count;
  wire [ MAC_RE_ADDR_W:0] mac_load_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mac_dat_ready = mac_data_wr_ready && mac_side_wr_ready && mac_run_wr_ready;

  nkr_fifo_ram #(
      .WIDTH (NKR_BEAT_W),
      .DEPTH (MAC_BUF_DEPTH),
      .ADDR_W(MAC_BUF_ADDR_W)
  ) u_data_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(mac_in_fire),
      .wr_ready(mac_data_wr_ready),
      .wr_data (ing_dat_data),
      .rd_valid(mac_data_rd_valid),
      .rd_ready(mac_data_pop),
      .rd_data (mac_data_head),
      .count   (mac_data_count)
  );

  wire                  mac_side_rd_valid;
  wire                  mac_side_pop;
  wire [MAC_SIDE_W-1:0] mac_side_head;

  nkr_fifo #(
      .WIDTH (MAC_SIDE_W),
      .DEPTH (MAC_BUF_RES),
      .ADDR_W(MAC_RE_ADDR_W)
  ) u_side_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(mac_re_done),
      .wr_ready(mac_side_wr_ready),
      .wr_data({
        mac_re_snap,
        mac_re_tag,
        mac_re_gen,
        mac_re_bundle,
        mac_re_flags,
        mac_re_noload,
        mac_re_new_run,
        mac_re_run
      }),
      .rd_valid(mac_side_rd_valid),
      .rd_ready(mac_side_pop),
      .rd_data(mac_side_head),
      .count(mac_side_count)
  );

  wire [MAC_INFO_W-1:0] mac_head_info = mac_side_head[MAC_SIDE_W-1:MAC_RUN_W+2];
  wire                  mac_head_noload = mac_side_head[MAC_RUN_W+1];
  wire                  mac_head_start = mac_side_head[MAC_RUN_W];
  wire [ MAC_RUN_W-1:0] mac_head_run = mac_side_head[MAC_RUN_W-1:0];
  wire                  mac_head_set = mac_head_run[0];

  // --------------------------------------------------------------------------
  // Load requests, one per run, in order
  // --------------------------------------------------------------------------
  wire                  mac_load_rd_valid;
  wire [MAC_LOAD_W-1:0] mac_load_head;
  wire                  mac_load_pop;

  nkr_fifo #(
      .WIDTH (MAC_LOAD_W),
      .DEPTH (MAC_BUF_RES),
      .ADDR_W(MAC_RE_ADDR_W)
  ) u_load_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(mac_re_done && mac_re_new_run),
      .wr_ready(mac_run_wr_ready),
      .wr_data ({mac_re_key, mac_re_run}),
      .rd_valid(mac_load_rd_valid),
      .rd_ready(mac_load_pop),
      .rd_data (mac_load_head),
      .count   (mac_load_count)
  );

  wire [MAC_RUN_W-1:0] mac_load_run = mac_load_head[MAC_RUN_W-1:0];
  wire mac_load_set = mac_load_run[0];

  // --------------------------------------------------------------------------
  // Weight set states
  // --------------------------------------------------------------------------
  reg [1:0] mac_state_q[0:1];
  reg [MAC_RUN_W-1:0] mac_owner_q[0:1];
  reg [NKR_LD_W-1:0] mac_status_q[0:1];
  reg [1:0] mac_dl_own_q;

  // A set is loaded once the run before it has left it. A set that holds
  // downlink weights is taken back as soon as its load has finished, so an
  // uplink run never waits for a downlink symbol. It is first dropped by the
  // downlink (below) and then loaded as a free set.
  wire mac_load_set_ready = mac_state_q[mac_load_set] == SET_FREE;

  assign mac_wgen_ld_valid  = mac_load_rd_valid && mac_load_set_ready;
  assign mac_wgen_ld_gen    = mac_load_head[MAC_LOAD_W-1:MAC_RUN_W+NKR_BUNDLE_W];
  assign mac_wgen_ld_bundle = mac_load_head[MAC_RUN_W+NKR_BUNDLE_W-1:MAC_RUN_W];
  assign mac_wgen_ld_set    = mac_load_set;
  assign mac_load_pop       = mac_wgen_ld_valid && wgen_mac_ld_ready;

  // The first RE of run r at the output releases the set of run r-1
  wire mac_release_set = !mac_release_run[0];
  wire [MAC_RUN_W-1:0] mac_release_owner = mac_release_run - RUN_ONE;

  // --------------------------------------------------------------------------
  // Downlink loads
  // --------------------------------------------------------------------------
  // The downlink holds up to two sets, loads one at a time and asks only
  // while no uplink load waits. Holding no set it takes the one the next
  // uplink run will not need, holding one it takes the other.
  wire mac_dl_loading = (mac_dl_own_q[0] && mac_state_q[0] == SET_LOADING)
      || (mac_dl_own_q[1] && mac_state_q[1] == SET_LOADING);
  wire mac_dl_pick = mac_dl_own_q[0] ? 1'b1 : mac_dl_own_q[1] ? 1'b0
      : (mac_state_q[mac_run_q[0]] == SET_FREE ? mac_run_q[0] : !mac_run_q[0]);
  wire mac_dl_can = mac_state_q[mac_dl_pick] == SET_FREE && !mac_dl_own_q[mac_dl_pick]
      && !mac_load_rd_valid && !mac_dl_loading;
  wire mac_dl_take = dl_mac_ld_valid && mac_dl_can;
  wire mac_dl_done_ok = wgen_mac_dl_status == NKR_LD_OK;
  wire mac_dl_free_set = dl_mac_free_set;

  assign mac_dl_ld_ready = mac_dl_can;
  assign mac_dl_ld_set   = mac_dl_pick;

  // Request slice towards wgen. It keeps both handshakes off a path through
  // mac, and it is never full when a load is taken, because the set stays
  // LOADING from the take to the loader's done.
  reg                    mac_dl_req_q;
  reg [   NKR_GEN_W-1:0] mac_dl_req_gen_q;
  reg [NKR_BUNDLE_W-1:0] mac_dl_req_bundle_q;
  reg                    mac_dl_req_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_dl_req_q <= 1'b0;
    end else if (mac_dl_take) begin
      mac_dl_req_q <= 1'b1;
    end else if (wgen_mac_dl_ready) begin
      mac_dl_req_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mac_dl_take) begin
      mac_dl_req_gen_q    <= dl_mac_ld_gen;
      mac_dl_req_bundle_q <= dl_mac_ld_bundle;
      mac_dl_req_set_q    <= mac_dl_pick;
    end
  end

  assign mac_wgen_dl_valid  = mac_dl_req_q;
  assign mac_wgen_dl_gen    = mac_dl_req_gen_q;
  assign mac_wgen_dl_bundle = mac_dl_req_bundle_q;
  assign mac_wgen_dl_set    = mac_dl_req_set_q;

  // --------------------------------------------------------------------------
  // Downlink beats
  // --------------------------------------------------------------------------
  // Two beats wait here for the array, so mac_dl_ready is a register and
  // neither the beat's set nor a weight row reaches it. dl issues a beat
  // only for a set that it holds READY, and mac keeps such a set until no
  // waiting beat uses it. mac_dl_ready stays low in the cycle after a
  // detection beat, so beats seldom wait behind detection, where a set that
  // an uplink load takes back would have to drain them.
  localparam DLB_W = NKR_BEAT_IDX_W + 2 + MAC_OPS_W + MAC_USER_W;
  localparam [1:0] DLB_NONE = 2'd0;
  localparam [1:0] DLB_ONE = 2'd1;
  localparam [1:0] DLB_TWO = 2'd2;

  reg  [      1:0] mac_dlb_count_q;
  reg  [DLB_W-1:0] mac_dlb_head_q;
  reg  [DLB_W-1:0] mac_dlb_tail_q;

  wire             mac_dl_go;

  wire             mac_det_go;
  wire             mac_dlb_push = dl_mac_valid && mac_dl_ready;
  wire [DLB_W-1:0] mac_dlb_in = {dl_mac_beat, dl_mac_set, dl_mac_zero, dl_mac_sym, dl_mac_user};
  wire             mac_dlb_head_valid = mac_dlb_count_q != DLB_NONE;
  wire             mac_dlb_tail_valid = mac_dlb_count_q == DLB_TWO;

  // Fields of a waiting beat
  localparam DLB_USER_LSB = 0;
  localparam DLB_SYM_LSB = DLB_USER_LSB + MAC_USER_W;
  localparam DLB_ZERO_LSB = DLB_SYM_LSB + MAC_OPS_W;
  localparam DLB_SET_LSB = DLB_ZERO_LSB + 1;
  localparam DLB_BEAT_LSB = DLB_SET_LSB + 1;

  wire [NKR_BEAT_IDX_W-1:0] mac_dlb_beat = mac_dlb_head_q[DLB_BEAT_LSB+:NKR_BEAT_IDX_W];
  wire mac_dlb_set = mac_dlb_head_q[DLB_SET_LSB];
  wire mac_dlb_zero = mac_dlb_head_q[DLB_ZERO_LSB];
  wire [MAC_OPS_W-1:0] mac_dlb_sym = mac_dlb_head_q[DLB_SYM_LSB+:MAC_OPS_W];
  wire [MAC_USER_W-1:0] mac_dlb_user = mac_dlb_head_q[DLB_USER_LSB+:MAC_USER_W];
  wire mac_dlb_tail_set = mac_dlb_tail_q[DLB_SET_LSB];
  wire mac_dlb_tail_zero = mac_dlb_tail_q[DLB_ZERO_LSB];

  reg [1:0] mac_dlb_count_d;

  always @(*) begin
    case ({
      mac_dlb_push, mac_dl_go
    })
      2'b10:   mac_dlb_count_d = mac_dlb_count_q + DLB_ONE;
      2'b01:   mac_dlb_count_d = mac_dlb_count_q - DLB_ONE;
      default: mac_dlb_count_d = mac_dlb_count_q;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_dlb_count_q <= DLB_NONE;
      mac_dl_ready    <= 1'b0;
    end else begin
      mac_dlb_count_q <= mac_dlb_count_d;
      mac_dl_ready    <= mac_dlb_count_d != DLB_TWO && !mac_det_go;
    end
  end

  always @(posedge clk) begin
    if (mac_dl_go) begin
      mac_dlb_head_q <= mac_dlb_tail_valid ? mac_dlb_tail_q : mac_dlb_in;
    end else if (mac_dlb_push && !mac_dlb_head_valid) begin
      mac_dlb_head_q <= mac_dlb_in;
    end
    if (mac_dlb_push && mac_dlb_head_valid && !mac_dl_go) begin
      mac_dlb_tail_q <= mac_dlb_in;
    end
  end

  // Sets that a waiting beat reads
  wire [1:0] mac_dlb_uses;

  genvar set;
  generate
    for (set = 0; set < 2; set = set + 1) begin : g_dlb_uses
      assign mac_dlb_uses[set] = (mac_dlb_head_valid && !mac_dlb_zero && mac_dlb_set == set)
          || (mac_dlb_tail_valid && !mac_dlb_tail_zero && mac_dlb_tail_set == set);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Downlink set drops
  // --------------------------------------------------------------------------
  // A downlink set leaves when dl frees it or when the next uplink load needs
  // it. In the second case mac_dl_lost tells dl first, and the set is kept
  // for one more cycle, because a beat that dl issued in the cycle of the
  // notice still arrives. A dropped set turns FREE once no waiting beat uses
  // it.
  reg [1:0] mac_dl_drop_q;

  wire mac_dl_freed = dl_mac_free && mac_dl_own_q[mac_dl_free_set]
      && mac_state_q[mac_dl_free_set] == SET_READY;
  wire mac_dl_revoke = mac_load_rd_valid && mac_dl_own_q[mac_load_set]
      && mac_state_q[mac_load_set] == SET_READY && !mac_dl_drop_q[mac_load_set]
      && !(mac_dl_freed && mac_dl_free_set == mac_load_set);
  wire [1:0] mac_dl_drop_mark;
  wire [1:0] mac_dl_drop_now;

  generate
    for (set = 0; set < 2; set = set + 1) begin : g_drop
      assign mac_dl_drop_mark[set] = (mac_dl_revoke && mac_load_set == set)
          || (mac_dl_freed && mac_dl_free_set == set);
      assign mac_dl_drop_now[set] = (mac_dl_drop_q[set] || (mac_dl_freed && mac_dl_free_set == set))
          && !mac_dlb_uses[set] && !(mac_dl_lost && mac_dl_lost_set == set);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Idle uplink set
  // --------------------------------------------------------------------------
  // The newest uplink run keeps its set until the next run's first RE leaves
  // the array. While the downlink asks for a load and no uplink RE has been
  // seen for IDLE_CYCLES, that set is freed and the run closed, so the next
  // uplink RE of the same bundle opens a new run and loads again.
  localparam IDLE_W = 4;
  localparam [IDLE_W-1:0] IDLE_CYCLES = 4'd8;
  localparam [IDLE_W-1:0] IDLE_ONE = 1;

  reg [IDLE_W-1:0] mac_idle_q;
  reg mac_in_mid_q;

  wire mac_ul_busy = mac_in_fire || mac_in_mid_q || mac_side_rd_valid || mac_load_rd_valid;
  wire mac_idle_set = mac_run_q[0];
  wire mac_idle_free = mac_idle_q == IDLE_CYCLES && !mac_ul_busy && dl_mac_ld_valid
      && mac_key_valid_q && mac_state_q[mac_idle_set] == SET_READY
      && !mac_dl_own_q[mac_idle_set] && mac_owner_q[mac_idle_set] == mac_run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_idle_q   <= {IDLE_W{1'b0}};
      mac_in_mid_q <= 1'b0;
    end else begin
      if (mac_in_fire) begin
        mac_in_mid_q <= !ing_dat_last;
      end
      if (mac_ul_busy) begin
        mac_idle_q <= {IDLE_W{1'b0}};
      end else if (mac_idle_q != IDLE_CYCLES) begin
        mac_idle_q <= mac_idle_q + IDLE_ONE;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Set state updates
  // --------------------------------------------------------------------------
  integer set_idx;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (set_idx = 0; set_idx < 2; set_idx = set_idx + 1) begin
        mac_state_q[set_idx]  <= SET_FREE;
        mac_owner_q[set_idx]  <= {MAC_RUN_W{1'b0}};
        mac_status_q[set_idx] <= NKR_LD_OK;
      end
      mac_dl_own_q     <= 2'b00;
      mac_dl_drop_q    <= 2'b00;
      mac_dl_ld_done   <= 1'b0;
      mac_dl_ld_status <= NKR_LD_OK;
      mac_dl_lost      <= 1'b0;
      mac_dl_lost_set  <= 1'b0;
    end else begin
      mac_dl_ld_done <= wgen_mac_dl_done;
      mac_dl_lost    <= mac_dl_revoke;
      if (mac_dl_revoke) begin
        mac_dl_lost_set <= mac_load_set;
      end
      if (wgen_mac_dl_done) begin
        mac_dl_ld_status <= wgen_mac_dl_status;
      end

      // Uplink
      if (mac_load_pop) begin
        mac_state_q[mac_load_set]  <= SET_LOADING;
        mac_owner_q[mac_load_set]  <= mac_load_run;
        mac_dl_own_q[mac_load_set] <= 1'b0;
      end
      if (wgen_mac_ld_done && mac_state_q[wgen_mac_ld_set] == SET_LOADING
          && !mac_dl_own_q[wgen_mac_ld_set]) begin
        mac_state_q[wgen_mac_ld_set]  <= SET_READY;
        mac_status_q[wgen_mac_ld_set] <= wgen_mac_ld_status;
      end
      if (mac_release_valid && mac_state_q[mac_release_set] == SET_READY
          && !mac_dl_own_q[mac_release_set]
          && mac_owner_q[mac_release_set] == mac_release_owner) begin
        mac_state_q[mac_release_set] <= SET_FREE;
      end
      if (mac_idle_free) begin
        mac_state_q[mac_idle_set] <= SET_FREE;
      end

      // Downlink, which never meets an uplink update of the same set
      if (mac_dl_take) begin
        mac_state_q[mac_dl_pick]  <= SET_LOADING;
        mac_dl_own_q[mac_dl_pick] <= 1'b1;
      end
      if (wgen_mac_dl_done && mac_dl_own_q[wgen_mac_dl_set]
          && mac_state_q[wgen_mac_dl_set] == SET_LOADING) begin
        mac_state_q[wgen_mac_dl_set]  <= mac_dl_done_ok ? SET_READY : SET_FREE;
        mac_dl_own_q[wgen_mac_dl_set] <= mac_dl_done_ok;
      end
      for (set_idx = 0; set_idx < 2; set_idx = set_idx + 1) begin
        if (mac_dl_drop_now[set_idx]) begin
          mac_state_q[set_idx]   <= SET_FREE;
          mac_dl_own_q[set_idx]  <= 1'b0;
          mac_dl_drop_q[set_idx] <= 1'b0;
        end else if (mac_dl_drop_mark[set_idx]) begin
          mac_dl_drop_q[set_idx] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Issue: detection beat, else weight-generation row, else precoding beat
  // --------------------------------------------------------------------------
  // Waiting beats of a set that the next uplink load needs go first. They
  // take at most two cycles from detection, and the load would otherwise
  // wait behind every RE of the running uplink run.
  reg mac_up_q;
  reg [NKR_BEAT_IDX_W-1:0] mac_beat_q;

  wire mac_dl_weights = mac_dlb_zero
      || (mac_state_q[mac_dlb_set] == SET_READY && mac_dl_own_q[mac_dlb_set]);
  wire mac_dl_first = mac_up_q && mac_dlb_head_valid && mac_dl_weights && mac_load_rd_valid
      && mac_dl_drop_q[mac_load_set] && mac_dlb_uses[mac_load_set];
  wire mac_head_weights = mac_head_noload || (mac_state_q[mac_head_set] == SET_READY
      && !mac_dl_own_q[mac_head_set] && mac_owner_q[mac_head_set] == mac_head_run);
  assign mac_det_go = mac_side_rd_valid && mac_data_rd_valid && mac_head_weights && !mac_dl_first;
  wire mac_re_end = mac_beat_q == BEAT_LAST;
  wire mac_gen_go = mac_up_q && !mac_det_go && !mac_dl_first && wgen_mac_row_valid;
  wire [NKR_LD_W-1:0] mac_head_status = mac_head_noload ? NKR_LD_OK : mac_status_q[mac_head_set];

  assign mac_data_pop = mac_det_go;
  assign mac_side_pop = mac_det_go && mac_re_end;
  assign mac_wgen_row_ready = mac_up_q && !mac_det_go && !mac_dl_first;
  assign mac_dl_go          = mac_dl_first || (mac_up_q && !mac_det_go && !wgen_mac_row_valid
      && mac_dlb_head_valid && mac_dl_weights);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_up_q   <= 1'b0;
      mac_beat_q <= BEAT_ZERO;
    end else begin
      mac_up_q <= 1'b1;
      if (mac_det_go) begin
        mac_beat_q <= mac_re_end ? BEAT_ZERO : mac_beat_q + BEAT_ONE;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage s0
  // --------------------------------------------------------------------------
  reg [MAC_OPS_W-1:0] mac_det_ops;
  integer lane_idx;

  always @(*) begin
    for (lane_idx = 0; lane_idx < NKR_LANES; lane_idx = lane_idx + 1) begin
      mac_det_ops[lane_idx*NKR_WORD_W+:NKR_WORD_W] = {
        {(MAC_OP_W - NKR_SAMPLE_W) {mac_data_head[lane_idx*NKR_CSAMPLE_W+NKR_CSAMPLE_W-1]}},
        mac_data_head[lane_idx*NKR_CSAMPLE_W+NKR_SAMPLE_W+:NKR_SAMPLE_W],
        {(MAC_OP_W - NKR_SAMPLE_W) {mac_data_head[lane_idx*NKR_CSAMPLE_W+NKR_SAMPLE_W-1]}},
        mac_data_head[lane_idx*NKR_CSAMPLE_W+:NKR_SAMPLE_W]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_det_s0 <= 1'b0;
      mac_gen_s0 <= 1'b0;
      mac_dl_s0  <= 1'b0;
    end else begin
      mac_det_s0 <= mac_det_go;
      mac_gen_s0 <= mac_gen_go;
      mac_dl_s0  <= mac_dl_go;
    end
  end

  always @(posedge clk) begin
    if (mac_det_go) begin
      mac_op_s0     <= mac_det_ops;
      mac_beat_s0   <= mac_beat_q;
      mac_set_s0    <= mac_head_set;
      mac_zero_s0   <= mac_head_noload || mac_status_q[mac_head_set] != NKR_LD_OK;
      mac_first_s0  <= mac_beat_q == BEAT_ZERO;
      mac_last_s0   <= mac_re_end;
      mac_start_s0  <= mac_head_start;
      mac_run_s0    <= mac_head_run;
      mac_status_s0 <= mac_head_status;
      mac_info_s0   <= mac_head_info;
    end else if (mac_gen_go) begin
      mac_op_s0   <= wgen_mac_row_data;
      mac_zero_s0 <= 1'b0;
    end else if (mac_dl_go) begin
      mac_op_s0   <= mac_dlb_sym;
      mac_beat_s0 <= mac_dlb_beat;
      mac_set_s0  <= mac_dlb_set;
      mac_zero_s0 <= mac_dlb_zero;
      mac_user_s0 <= mac_dlb_user;
    end
  end

endmodule
