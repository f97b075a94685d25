// ============================================================================
// tb_post.sv  Unit test of the tree merge and uplink output
// ============================================================================

// The model mixes widths freely, so width warnings are waived here.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_post;

  parameter NKR_ANTENNAS = 64;
  parameter NKR_LAYERS = 16;
  parameter NKR_PRBS = 273;

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam int PART_W = 48 * NKR_LAYERS;
  localparam int RE_BEATS = (PART_W + 255) / 256;
  localparam int MERGE_TIMEOUT = 600;

  // RE flags, from the interface datasheet
  localparam bit [15:0] ZERO_FLAGS = 16'h0001 | 16'h0002 | 16'h0004 | 16'h0008 | 16'h0080 |
      16'h0800;
  localparam bit [15:0] COUNTED_FLAGS = ZERO_FLAGS;
  localparam bit [15:0] FLAG_MERGE_TO = 16'h0080;
  localparam bit [15:0] FLAG_OUT_SAT = 16'h0400;
  localparam bit [15:0] FLAG_INVALID = 16'h0002;
  localparam bit [15:0] WEIGHT_FLAGS = 16'h0007;

  // ==========================================================================
  // Clock, reset and unit under test
  // ==========================================================================
  logic clk;
  logic rst_n;

  // Reset asserts at once, as a power-on reset would
  initial begin
    rst_n = 1'b1;
    #0.1ns rst_n = 1'b0;
  end
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1.0175ns clk = !clk;
  end

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle <= cycle + 1;
  end

  logic                         cfg_root = 1'b1;
  logic                         cfg_parent_en = 1'b0;
  logic [                  1:0] cfg_child_en = 2'b00;
  logic [                 15:0] cfg_merge_timeout = MERGE_TIMEOUT;

  logic                         mac_re_valid = 1'b0;
  logic [           PART_W-1:0] mac_re_part = '0;
  logic [        NKR_TAG_W-1:0] mac_re_tag = '0;
  logic [       NKR_FLAG_W-1:0] mac_re_flags = '0;
  logic [       NKR_META_W-1:0] mac_re_meta = '0;
  logic [       NKR_SNAP_W-1:0] mac_re_snap = '0;

  logic                         det_valid                         [2];
  wire                          det_ready                         [2];
  logic [                255:0] det_data                          [2];
  logic                         det_last                          [2];

  wire                          post_up_valid;
  logic                         lnk_up_det_ready = 1'b1;
  wire  [                255:0] post_up_data;
  wire                          post_up_last;

  wire                          ul_out_tvalid;
  logic                         ul_out_tready = 1'b1;
  wire  [                511:0] ul_out_tdata;
  wire  [NKR_UL_OUT_USER_W-1:0] ul_out_tuser;
  wire                          ul_out_tlast;
  wire  [        NKR_ERR_W-1:0] post_err;
  wire  [        NKR_CNT_W-1:0] post_cnt;

  nkr_post #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_root         (cfg_root),
      .cfg_parent_en    (cfg_parent_en),
      .cfg_child_en     (cfg_child_en),
      .cfg_merge_timeout(cfg_merge_timeout),
      .mac_re_valid     (mac_re_valid),
      .mac_re_part      (mac_re_part),
      .mac_re_tag       (mac_re_tag),
      .mac_re_flags     (mac_re_flags),
      .mac_re_meta      (mac_re_meta),
      .mac_re_snap      (mac_re_snap),
      .lnk_c0_det_valid (det_valid[0]),
      .post_c0_det_ready(det_ready[0]),
      .lnk_c0_det_data  (det_data[0]),
      .lnk_c0_det_last  (det_last[0]),
      .lnk_c1_det_valid (det_valid[1]),
      .post_c1_det_ready(det_ready[1]),
      .lnk_c1_det_data  (det_data[1]),
      .lnk_c1_det_last  (det_last[1]),
      .post_up_valid    (post_up_valid),
      .lnk_up_det_ready (lnk_up_det_ready),
      .post_up_data     (post_up_data),
      .post_up_last     (post_up_last),
      .ul_out_tvalid    (ul_out_tvalid),
      .ul_out_tready    (ul_out_tready),
      .ul_out_tdata     (ul_out_tdata),
      .ul_out_tuser     (ul_out_tuser),
      .ul_out_tlast     (ul_out_tlast),
      .post_err         (post_err),
      .post_cnt         (post_cnt)
  );

  // ==========================================================================
  // Random numbers and errors
  // ==========================================================================
  int unsigned rng;
  bit          debug = 0;
  int          errors = 0;
  string       first_error = "";

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int unsigned pick(int unsigned limit);
    return next_random() % limit;
  endfunction

  function automatic bit chance(int percent);
    return pick(100) < percent;
  endfunction

  task automatic error(string message);
    if (errors < 30) $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors == 0) first_error = message;
    errors++;
  endtask

  // ==========================================================================
  // Transactions
  // ==========================================================================
  typedef struct {
    bit [NKR_TAG_W-1:0]  tag;
    bit [NKR_FLAG_W-1:0] flags;
    bit [PART_W-1:0]     part;
    bit [NKR_META_W-1:0] meta;
    bit [NKR_SNAP_W-1:0] snap;
    longint              time_planned;
  } local_re_t;

  typedef struct {
    bit [NKR_TAG_W-1:0]  tag;
    bit [NKR_FLAG_W-1:0] flags;
    bit [PART_W-1:0]     part;
    longint              time_planned;
  } child_re_t;

  typedef struct {
    bit [NKR_TAG_W-1:0]         tag;
    bit [511:0]                 data;
    bit [NKR_UL_OUT_USER_W-1:0] user;
    bit                         last;
    bit [PART_W-1:0]            part;
    bit [NKR_FLAG_W-1:0]        flags;
    longint                     time_in;
  } expect_t;

  local_re_t       local_plan [$];
  child_re_t       child_plan [2] [$];
  expect_t         expect_root[$];
  expect_t         expect_up  [$];

  // Tag sequence
  bit        [9:0] tag_sfn;
  bit        [4:0] tag_slot;
  bit        [3:0] tag_symbol;
  int              tag_sc;

  function automatic bit [NKR_TAG_W-1:0] make_tag(int sc);
    return {12'(sc), tag_sfn, tag_slot, tag_symbol};
  endfunction

  function automatic void next_symbol();
    tag_sc = pick(64);
    if (tag_symbol == 13) begin
      tag_symbol = 0;
      if (tag_slot == 19) begin
        tag_slot = 0;
        tag_sfn++;
      end else begin
        tag_slot++;
      end
    end else begin
      tag_symbol++;
    end
  endfunction

  // ==========================================================================
  // Reference model of the output, architecture section 3.7
  // ==========================================================================
  function automatic int bitlen(longint value);
    int n = 0;
    while (value > 0) begin
      value = value >> 1;
      n++;
    end
    return n;
  endfunction

  function automatic longint rnd(longint value, int shift);
    if (shift > 42) return 0;
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic expect_t model_root(bit [NKR_TAG_W-1:0] tag, bit [NKR_FLAG_W-1:0] flags,
                                         bit [PART_W-1:0] part, bit [NKR_META_W-1:0] meta,
                                         bit [NKR_SNAP_W-1:0] snap);
    expect_t result;
    int k = snap[4:0];
    int first = snap[23:15];
    int count = snap[32:24];
    bit zero = (flags & ZERO_FLAGS) != 0;
    longint q[NKR_LAYERS][2];
    int e[NKR_LAYERS];
    int block = 0;
    bit saturated = 0;

    result = '{default: 0};
    for (int l = 0; l < NKR_LAYERS; l++) begin
      longint m = meta[70*l+30+:18];
      e[l] = meta[70*l+48+:6];
      for (int c = 0; c < 2; c++) begin
        longint p = signed'(part[48*l+24*c+:24]);
        q[l][c] = p * m;
      end
      if (l < k && !zero) begin
        int n = bitlen(q[l][0] < 0 ? -q[l][0] : q[l][0]);
        int n_q = bitlen(q[l][1] < 0 ? -q[l][1] : q[l][1]);
        if (n_q > n) n = n_q;
        if (n - e[l] - 18 > block) block = n - e[l] - 18;
      end
    end
    if (block > 15) block = 15;
    for (int l = 0; l < NKR_LAYERS; l++) begin
      if (l < k && !zero) begin
        for (int c = 0; c < 2; c++) begin
          longint o = rnd(q[l][c], block + 3 + e[l]);
          if (o > 32767) begin
            o = 32767;
            saturated = 1;
          end
          if (o < -32767) begin
            o = -32767;
            saturated = 1;
          end
          result.data[32*l+16*c+:16] = 16'(o);
        end
      end
      if (l < k) result.user[68+16*l+:16] = meta[70*l+54+:16];
    end
    result.tag = tag;
    result.flags = flags | (saturated ? FLAG_OUT_SAT : 16'h0);
    result.user[30:0] = tag;
    result.user[35:32] = block;
    result.user[51:36] = result.flags;
    result.user[67:52] = meta[NKR_MT_NOISE_LSB+:16];
    result.last = tag[30:19] == 12 * (first + count) - 1;
    return result;
  endfunction

  // Merged partials of the children, modulo 2^24 a component
  function automatic bit [PART_W-1:0] add_parts(bit [PART_W-1:0] a, bit [PART_W-1:0] b);
    bit [PART_W-1:0] sum;
    for (int i = 0; i < 2 * NKR_LAYERS; i++) sum[24*i+:24] = a[24*i+:24] + b[24*i+:24];
    return sum;
  endfunction

  // ==========================================================================
  // Stimulus generation
  // ==========================================================================
  function automatic bit [23:0] random_part_value(int profile);
    case (profile)
      0: return 24'(next_random());
      1: return 24'($signed(pick(4096)) - 2048);
      2: return 24'd0;
      3: return pick(2) ? 24'h80_0000 : 24'h7F_FFFF;
      default: return 24'($signed(pick(1 << 20)) - (1 << 19));
    endcase
  endfunction

  // Metadata and snapshot are per bundle, so they change after a run of
  // 12 to 48 REs.
  int bundle_left = 0;
  bit short_runs = 0;
  bit [NKR_META_W-1:0] bundle_meta;
  bit [NKR_SNAP_W-1:0] bundle_snap;

  function automatic local_re_t random_local(int sc);
    local_re_t re;
    int part_profile = pick(10);
    re = '{default: 0};
    re.tag = make_tag(sc);

    // Partials: random, small, zero, extreme or medium
    for (int i = 0; i < 2 * NKR_LAYERS; i++) begin
      re.part[24*i+:24] = random_part_value(part_profile < 4 ? 0 : part_profile - 3);
    end

    if (bundle_left == 0) begin
      random_bundle(sc);
      bundle_left = short_runs ? 1 : 12 + pick(37);
    end
    bundle_left--;
    re.meta = bundle_meta;
    re.snap = bundle_snap;

    // Flags, sometimes ones that zero the RE
    re.flags = next_random() & 16'h0370;
    if (chance(12)) re.flags |= 16'(1) << ((pick(5) == 4) ? 11 : pick(4));
    return re;
  endfunction

  function automatic void random_bundle(int sc);
    local_re_t re;
    int bias_profile = pick(10);
    int k;
    int count;
    int first;
    re = '{default: 0};

    // Metadata: every field random, the bias by profile
    repeat (NKR_META_W / 32 + 1) re.meta = (re.meta << 32) | next_random();
    for (int l = 0; l < NKR_LAYERS; l++) begin
      bit [17:0] mant;
      bit [ 5:0] exponent;
      case (bias_profile)
        0: begin
          mant = 18'h2_0000;
          exponent = 17;
        end
        1: begin
          mant = 0;
          exponent = pick(64);
        end
        2: begin
          mant = 18'h2_0000 | pick(1 << 17);
          exponent = pick(4);
        end
        3: begin
          mant = 18'h2_0000 | pick(1 << 17);
          exponent = 56 + pick(8);
        end
        4: begin
          mant = 18'h3_FFFF;
          exponent = pick(2) ? 0 : 20;
        end
        default: begin
          mant = 18'h2_0000 | pick(1 << 17);
          exponent = 12 + pick(14);
        end
      endcase
      re.meta[70*l+30+:24] = {exponent, mant};
    end

    // Snapshot: K and a PRB range, often ending in the PRB of this subcarrier
    k = 1 + pick(NKR_LAYERS);
    if (chance(30)) k = NKR_LAYERS;
    count = 1 + pick(NKR_PRBS);
    first = pick(NKR_PRBS - count + 1);
    if (chance(40)) begin
      int end_prb = sc / 12 + 1;
      if (end_prb <= NKR_PRBS) begin
        count = 1 + pick(end_prb);
        first = end_prb - count;
      end
    end
    re.snap = next_random();
    re.snap[4:0] = k;
    re.snap[23:15] = first;
    re.snap[32:24] = count;
    bundle_meta = re.meta;
    bundle_snap = re.snap;
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================
  // Local REs leave at their planned cycle, one a cycle at most.
  int stalled_local = 0;

  initial begin
    forever begin
      @(negedge clk);
      mac_re_valid = 1'b0;
      if (local_plan.size() != 0 && local_plan[0].time_planned <= cycle) begin
        automatic local_re_t re = local_plan.pop_front();
        mac_re_valid = 1'b1;
        mac_re_tag   = re.tag;
        mac_re_flags = re.flags;
        mac_re_part  = re.part;
        mac_re_meta  = re.meta;
        mac_re_snap  = re.snap;
      end
    end
  end

  // Child frames: a tag beat and up to five REs of RE_BEATS beats each,
  // built from the REs that are due.
  int child_gap_percent = 10;

  // Raw beats for malformed frames, sent as they are
  typedef struct {
    bit [255:0] data;
    bit         last;
  } raw_beat_t;
  raw_beat_t child_raw[2][$];
  longint child_sent[2] = '{0, 0};
  bit child_reset = 0;

  for (genvar child = 0; child < 2; child++) begin : g_child
    initial begin
      det_valid[child] = 1'b0;
      det_last[child]  = 1'b0;
      det_data[child]  = '0;
      forever begin
        @(negedge clk);
        if (child_raw[child].size() != 0) begin
          automatic raw_beat_t raw = child_raw[child].pop_front();
          det_valid[child] = 1'b1;
          det_data[child]  = raw.data;
          det_last[child]  = raw.last;
          @(posedge clk);
          while (!det_ready[child]) @(posedge clk);
          @(negedge clk);
          det_valid[child] = 1'b0;
          det_last[child]  = 1'b0;
        end else if (child_plan[child].size() != 0 && child_plan[child][0].time_planned <= cycle &&
            !child_reset) begin
          automatic child_re_t frame[$];
          automatic bit [255:0] beats[$];
          automatic bit [255:0] tag_beat = '0;
          automatic int limit = 1 + pick(5);
          while (child_plan[child].size() != 0 && frame.size() < limit &&
                 child_plan[child][0].time_planned <= cycle) begin
            frame.push_back(child_plan[child].pop_front());
          end
          foreach (frame[i]) tag_beat[48*i+:48] = {1'b0, frame[i].flags, frame[i].tag};
          tag_beat[242:240] = frame.size();
          beats.push_back(tag_beat);
          foreach (frame[i]) begin
            automatic bit [RE_BEATS*256-1:0] bits = '0;
            bits[PART_W-1:0] = frame[i].part;
            for (int b = 0; b < RE_BEATS; b++) beats.push_back(bits[256*b+:256]);
          end
          foreach (beats[b]) begin
            while (chance(
                child_gap_percent
            )) begin
              det_valid[child] = 1'b0;
              @(negedge clk);
            end
            det_valid[child] = 1'b1;
            det_data[child]  = beats[b];
            det_last[child]  = b == beats.size() - 1;
            @(posedge clk);
            while (!det_ready[child] && !child_reset) @(posedge clk);
            @(negedge clk);
            if (child_reset) break;
          end
          det_valid[child] = 1'b0;
          det_last[child]  = 1'b0;
          if (!child_reset) child_sent[child] += frame.size();
        end else begin
          det_valid[child] = 1'b0;
        end
      end
    end
  end

  // Output backpressure
  int tready_percent = 100;
  int up_ready_percent = 100;

  initial begin
    forever begin
      @(negedge clk);
      ul_out_tready = chance(tready_percent);
      lnk_up_det_ready = chance(up_ready_percent);
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  longint outputs = 0;
  longint flagged_outputs = 0;
  longint err_stale = 0;
  longint err_merge_to = 0;
  longint err_ovf = 0;
  longint cnt_out = 0;
  longint cnt_flag = 0;
  longint cnt_ovf = 0;
  longint stale_drops = 0;
  longint cnt_stale = 0;
  bit [1:0] pending_stale_pulse_q = 0;
  longint last_mac_cycle = -1;
  longint last_child0_end = -1;
  longint latency_min = 1 << 30;
  longint latency_max = 0;
  longint ul_first_cycle = -1;
  longint seen_exp_max = 0;
  longint seen_exp_mid = 0;
  longint seen_out_sat = 0;
  longint seen_zeroed = 0;
  longint seen_last = 0;
  longint seen_partial_k = 0;
  longint ul_last_cycle = -1;

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (mac_re_valid) last_mac_cycle = cycle;
        if (det_valid[0] && det_ready[0] && det_last[0]) last_child0_end = cycle;
        err_stale += post_err[NKR_ERR_STALE];
        // The error pulse follows the drop by two cycles
        if (pending_stale_pulse_q[1] != post_err[NKR_ERR_STALE]) begin
          error($sformatf(
                "STALE pulse %0d, stale drop two cycles before %0d",
                post_err[NKR_ERR_STALE],
                pending_stale_pulse_q[1]
                ));
        end
        pending_stale_pulse_q = {pending_stale_pulse_q[0], 1'b0};
        // Two children can drop a stale entry in one cycle under one error pulse,
        // so the drops themselves are counted at the merge.
        stale_drops += u_dut.u_merge.c0_drop_stale + u_dut.u_merge.c1_drop_stale;
        if (debug && u_dut.u_merge.c0_drop_stale)
          $display(
              "debug: c0 stale 0x%08h local 0x%08h at %0d",
              u_dut.u_merge.c0_tag,
              u_dut.u_merge.loc_tag,
              cycle
          );
        if (debug && u_dut.u_merge.c1_drop_stale)
          $display(
              "debug: c1 stale 0x%08h local 0x%08h at %0d",
              u_dut.u_merge.c1_tag,
              u_dut.u_merge.loc_tag,
              cycle
          );
        if (u_dut.u_merge.c0_drop_stale || u_dut.u_merge.c1_drop_stale) begin
          pending_stale_pulse_q[0] = 1;
        end
        err_merge_to += post_err[NKR_ERR_MERGE_TO];
        err_ovf += post_err[NKR_ERR_UL_OVF];
        if (debug && post_err[NKR_ERR_UL_OVF]) $display("debug: UL_OVF at cycle %0d", cycle);
        if (debug && u_dut.scl_valid)
          $display(
              "debug: push 0x%08h ready %0d count %0d at cycle %0d",
              u_dut.scl_user[30:0],
              u_dut.out_wr_ready,
              u_dut.out_count,
              cycle
          );
        if (debug && mac_re_valid) $display("debug: mac RE 0x%08h at cycle %0d", mac_re_tag, cycle);
        cnt_out += post_cnt[NKR_CNT_UL_RE_OUT];
        cnt_flag += post_cnt[NKR_CNT_UL_RE_FLAG];
        cnt_ovf += post_cnt[NKR_CNT_UL_OVF];
        cnt_stale += post_cnt[NKR_CNT_STALE];
        if ((post_err & ~((32'd1 << NKR_ERR_STALE) | (32'd1 << NKR_ERR_MERGE_TO) |
                        (32'd1 << NKR_ERR_UL_OVF))) != 0) begin
          error($sformatf("unexpected error bits 0x%08h", post_err));
        end
      end
    end

  // Root output, in order against the model
  initial
    forever begin
      @(posedge clk);
      if (rst_n && ul_out_tvalid && ul_out_tready) begin
        outputs++;
        if (debug) $display("debug: UL out 0x%08h at cycle %0d", ul_out_tuser[30:0], cycle);
        if (ul_first_cycle < 0) ul_first_cycle = cycle;
        ul_last_cycle = cycle;
        if ((ul_out_tuser[51:36] & COUNTED_FLAGS) != 0) flagged_outputs++;
        if (ul_out_tuser[35:32] == 15) seen_exp_max++;
        if (ul_out_tuser[35:32] > 0 && ul_out_tuser[35:32] < 15) seen_exp_mid++;
        if (ul_out_tuser[46]) seen_out_sat++;
        if ((ul_out_tuser[51:36] & ZERO_FLAGS) != 0) seen_zeroed++;
        if (ul_out_tlast) seen_last++;
        if (ul_out_tdata[511:480] == 0 && ul_out_tuser[323:308] == 0) seen_partial_k++;
        if (expect_root.size() == 0) begin
          error($sformatf("unexpected UL output, tag 0x%08h", ul_out_tuser[30:0]));
        end else begin
          automatic expect_t exp = expect_root.pop_front();
          if (ul_out_tuser[30:0] !== exp.tag) begin
            error($sformatf("UL output tag 0x%08h, expected 0x%08h", ul_out_tuser[30:0], exp.tag));
          end else begin
            if (ul_out_tdata !== exp.data) begin
              for (int l = 0; l < NKR_MAX_LAYERS; l++) begin
                if (ul_out_tdata[32*l+:32] !== exp.data[32*l+:32]) begin
                  error($sformatf(
                        "tag 0x%08h layer %0d: got %0d/%0d, expected %0d/%0d (E %0d/%0d)",
                        exp.tag,
                        l,
                        shortint'(ul_out_tdata[32*l+:16]),
                        shortint'(ul_out_tdata[32*l+16+:16]),
                        shortint'(exp.data[32*l+:16]),
                        shortint'(exp.data[32*l+16+:16]),
                        ul_out_tuser[35:32],
                        exp.user[35:32]
                        ));
                  break;
                end
              end
            end
            if (ul_out_tuser !== exp.user) begin
              error({
                    $sformatf(
                        "tag 0x%08h TUSER: E %0d flags 0x%04h noise 0x%04h",
                        exp.tag,
                        ul_out_tuser[35:32],
                        ul_out_tuser[51:36],
                        ul_out_tuser[67:52]
                    ),
                    $sformatf(
                        ", expected E %0d flags 0x%04h noise 0x%04h",
                        exp.user[35:32],
                        exp.user[51:36],
                        exp.user[67:52]
                    ),
                    (ul_out_tuser[323:68] !== exp.user[323:68]) ? ", SINR differs" : ""
                    });
            end
            if (ul_out_tlast !== exp.last) begin
              error($sformatf("tag 0x%08h TLAST %0d, expected %0d", exp.tag, ul_out_tlast, exp.last
                    ));
            end
            if (exp.time_in >= 0) begin
              automatic longint latency = cycle - exp.time_in;
              if (latency < latency_min) latency_min = latency;
              if (latency > latency_max) latency_max = latency;
            end
          end
        end
      end
    end

  // Parent stream: frame structure and merged records against the model
  int up_state = 0;
  int up_count = 0;
  int up_re = 0;
  int up_beat = 0;
  bit [255:0] up_tag_beat;
  bit [RE_BEATS*256-1:0] up_bits;
  longint up_frames = 0;
  longint up_res = 0;
  bit up_in_frame_valid_gap = 0;

  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        up_state = 0;
      end else begin
        if (up_state == 1 && !post_up_valid) up_in_frame_valid_gap = 1;
        if (post_up_valid && lnk_up_det_ready) begin
          if (up_state == 0) begin
            up_tag_beat = post_up_data;
            up_count = post_up_data[242:240];
            if (up_count < 1 || up_count > 5) error($sformatf("parent frame of %0d REs", up_count));
            if (post_up_data[255:243] != 0) error("parent tag beat spare bits set");
            if (post_up_last) error("parent frame ends on its tag beat");
            for (int i = up_count; i < 5; i++) begin
              if (post_up_data[48*i+:48] != 0) error("parent tag beat unused word set");
            end
            up_state = 1;
            up_re = 0;
            up_beat = 0;
            up_frames++;
          end else begin
            up_bits[256*up_beat+:256] = post_up_data;
            if (up_beat == RE_BEATS - 1) begin
              automatic bit [47:0] word = up_tag_beat[48*up_re+:48];
              up_res++;
              outputs++;
              if ((word[46:31] & COUNTED_FLAGS) != 0) flagged_outputs++;
              if (expect_up.size() == 0) begin
                error($sformatf("unexpected parent RE, tag 0x%08h", word[30:0]));
              end else begin
                automatic expect_t exp = expect_up.pop_front();
                if (word[30:0] !== exp.tag) begin
                  error($sformatf("parent RE tag 0x%08h, expected 0x%08h", word[30:0], exp.tag));
                end else begin
                  if (word[46:31] !== exp.flags) begin
                    error($sformatf(
                          "parent RE 0x%08h flags 0x%04h, expected 0x%04h",
                          exp.tag,
                          word[46:31],
                          exp.flags
                          ));
                  end
                  if (up_bits[PART_W-1:0] !== exp.part) begin
                    error($sformatf("parent RE 0x%08h partials differ", exp.tag));
                  end
                  for (int b = PART_W; b < RE_BEATS * 256; b++) begin
                    if (up_bits[b]) begin
                      error("parent RE pad bits set");
                      break;
                    end
                  end
                end
              end
              if (word[47]) error("parent word spare bit set");
              up_beat = 0;
              up_re++;
              if (post_up_last != (up_re == up_count)) error("parent frame last flag misplaced");
              if (up_re == up_count) up_state = 0;
            end else begin
              up_beat++;
              if (post_up_last) error("parent frame last flag inside an RE");
            end
          end
        end
      end
    end

  // Nothing is accepted or offered while the unit is in reset
  initial
    forever begin
      @(posedge clk);
      if (!rst_n && cycle > 1) begin
        if (ul_out_tvalid) error("ul_out_tvalid in reset");
        if (post_up_valid) error("post_up_valid in reset");
        if (det_ready[0] || det_ready[1]) error("child port ready in reset");
      end
    end

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================
  typedef enum int {
    MODE_ON_TIME,
    MODE_LATE,
    MODE_AHEAD,
    MODE_TOO_LATE
  } child_mode_t;

  longint stale_sure = 0;
  longint merge_to_expected = 0;

  // Child entries that can only leave as stale ones wait for a newer local
  // RE, so the wait between symbols does not count them.
  task automatic wait_idle(int quiet = 200, bit children_too = 1);
    int idle = 0;
    longint started = cycle;
    while (idle < quiet) begin
      @(posedge clk);
      if (debug && (cycle - started) % 5000 == 0)
        $display(
            "debug: waiting, local %0d child %0d %0d expect %0d %0d valid %0d %0d",
            local_plan.size(),
            child_plan[0].size(),
            child_plan[1].size(),
            expect_root.size(),
            expect_up.size(),
            det_valid[0],
            det_valid[1]
        );
      if (local_plan.size() == 0 && !ul_out_tvalid && !post_up_valid &&
          (!children_too || (child_plan[0].size() == 0 && child_plan[1].size() == 0))) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
  endtask

  // One symbol of local REs, with child streams by mode, and the model
  // A child weight flag (NO_WEIGHTS, INVALID, GEN_MISM) makes the RE
  // INVALID, unless the local RE has a weight flag of its own
  function automatic bit [NKR_FLAG_W-1:0] merged_flags(bit [NKR_FLAG_W-1:0] local_flags,
                                                        bit [NKR_FLAG_W-1:0] child_flags);
    bit [NKR_FLAG_W-1:0] flags = local_flags | (child_flags & ~WEIGHT_FLAGS);
    if ((child_flags & WEIGHT_FLAGS) != 0 && (local_flags & WEIGHT_FLAGS) == 0) flags |= FLAG_INVALID;
    return flags;
  endfunction

  task automatic run_symbol(int res, int spacing, bit [1:0] children, child_mode_t mode[2],
                            int skip_percent, int extra_percent, bit root);
    longint start = cycle + 20;
    longint last_time = start;
    for (int i = 0; i < res; i++) begin
      local_re_t re;
      bit missing = 0;
      bit [PART_W-1:0] sum;
      bit [NKR_FLAG_W-1:0] flags;
      bit [NKR_FLAG_W-1:0] child_flags;
      expect_t exp;
      int sc;

      tag_sc += 2 + pick(2);
      sc = tag_sc;
      re = random_local(sc);
      re.time_planned = start + i * spacing + pick(spacing);
      if (re.time_planned <= last_time) re.time_planned = last_time + 1;
      last_time = re.time_planned;
      sum = re.part;
      flags = re.flags;
      child_flags = '0;

      for (int c = 0; c < 2; c++) begin
        child_re_t entry;
        if (!children[c]) continue;

        entry.tag   = re.tag;
        entry.flags = 16'h0010 << pick(2);
        if (chance(8)) entry.flags |= 16'h0001 << pick(3);
        for (int j = 0; j < 2 * NKR_LAYERS; j++) entry.part[24*j+:24] = random_part_value(pick(5));
        case (mode[c])
          MODE_LATE:
          entry.time_planned = re.time_planned + MERGE_TIMEOUT / 4 + pick(MERGE_TIMEOUT / 4);
          MODE_AHEAD: entry.time_planned = re.time_planned - 100;
          MODE_TOO_LATE: entry.time_planned = start + res * spacing + 2 * MERGE_TIMEOUT;
          default: entry.time_planned = re.time_planned - 30 + pick(60);
        endcase
        if (child_plan[c].size() != 0 && child_plan[c][$].time_planned > entry.time_planned) begin
          entry.time_planned = child_plan[c][$].time_planned;
        end

        // A stale entry for a subcarrier the local chip never had, one below
        // this RE's, sent just before it
        if (chance(extra_percent)) begin
          child_re_t extra;
          extra.tag = make_tag(sc - 1);
          extra.flags = next_random();
          extra.part = {PART_W / 32 + 1{next_random()}};
          extra.time_planned = entry.time_planned;
          child_plan[c].push_back(extra);
          stale_sure++;
          if (debug) $display("debug: expect c%0d stale extra 0x%08h", c, extra.tag);
        end

        if (chance(skip_percent)) begin
          missing = 1;
          continue;
        end
        if (mode[c] == MODE_TOO_LATE) begin
          missing = 1;
          stale_sure++;
          if (debug) $display("debug: expect c%0d stale late 0x%08h", c, entry.tag);
        end else begin
          sum = add_parts(sum, entry.part);
          child_flags |= entry.flags;
        end
        child_plan[c].push_back(entry);
      end
      flags = merged_flags(re.flags, child_flags);

      // An incomplete RE waits for its other children, so their entries
      // still match and only the too-late ones go stale
      if (missing) begin
        sum   = '0;
        flags = re.flags | FLAG_MERGE_TO;
        merge_to_expected++;
      end

      local_plan.push_back(re);
      if (root) begin
        exp = model_root(re.tag, flags, sum, re.meta, re.snap);
        exp.time_in = -1;
        expect_root.push_back(exp);
      end else begin
        exp = '{default: 0};
        exp.tag = re.tag;
        exp.flags = flags;
        exp.part = sum;
        expect_up.push_back(exp);
      end
    end
  endtask

  task automatic check_counts(string phase);
    if (cnt_out != outputs)
      error($sformatf("%s: UL_RE_OUT %0d, outputs %0d", phase, cnt_out, outputs));
    if (cnt_flag != flagged_outputs) begin
      error($sformatf("%s: UL_RE_FLAG %0d, flagged outputs %0d", phase, cnt_flag, flagged_outputs));
    end
    if (cnt_stale != stale_drops)
      error($sformatf("%s: STALE counted %0d, %0d stale entries dropped", phase, cnt_stale,
                      stale_drops));
    if (expect_root.size() != 0)
      error($sformatf("%s: %0d UL outputs missing", phase, expect_root.size()));
    if (expect_up.size() != 0)
      error($sformatf("%s: %0d parent REs missing", phase, expect_up.size()));
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  // Root without children: arithmetic, K, flags, metadata, TLAST, order,
  // backpressure inside the buffer, and child frames drained while disabled
  task automatic phase_root();
    child_mode_t mode[2] = '{MODE_ON_TIME, MODE_ON_TIME};
    cfg_root = 1;
    cfg_child_en = 2'b00;
    tready_percent = 70;
    for (int s = 0; s < 12; s++) begin
      run_symbol(40, (s % 3 == 0) ? 1 : 4, 2'b00, mode, 0, 0, 1);
      next_symbol();
      while (local_plan.size() != 0 || expect_root.size() > 20) @(posedge clk);
    end
    if (cnt_ovf != 0) error("drops with backpressure inside the buffer");
    // Junk on the disabled child ports is drained without effect
    for (int i = 0; i < 20; i++) begin
      child_re_t junk;
      junk.tag = next_random();
      junk.flags = next_random();
      junk.part = '1;
      junk.time_planned = cycle + i;
      child_plan[i%2].push_back(junk);
    end
    wait_idle();
    check_counts("root");
    if (err_stale != 0 || err_merge_to != 0) error("merge errors with children disabled");
  endtask

  // Backpressure beyond the 64-RE buffer drops the newest REs and counts
  task automatic phase_overflow();
    child_mode_t mode[2] = '{MODE_ON_TIME, MODE_ON_TIME};
    expect_t kept[$];
    longint ovf_before = cnt_ovf;
    longint err_before = err_ovf;
    cfg_root = 1;
    cfg_child_en = 2'b00;
    tready_percent = 0;
    @(negedge clk);
    run_symbol(64, 2, 2'b00, mode, 0, 0, 1);
    next_symbol();
    repeat (300) @(posedge clk);
    if (cnt_ovf != ovf_before) error("drop with 64 REs in the buffer");
    kept = expect_root;
    run_symbol(40, 2, 2'b00, mode, 0, 0, 1);
    next_symbol();
    repeat (300) @(posedge clk);
    if (cnt_ovf - ovf_before != 40)
      error($sformatf("UL_OVF counted %0d, expected 40", cnt_ovf - ovf_before));
    if (err_ovf - err_before != 40)
      error($sformatf("UL_OVF raised %0d times, expected 40", err_ovf - err_before));
    expect_root = kept;
    tready_percent = 100;
    wait_idle();
    check_counts("overflow");
  endtask

  // Root with two children in every mode, including a wrap of the frame number
  task automatic phase_merge(bit root);
    child_mode_t mode[2];
    longint stale_before = stale_drops;
    longint merge_before = err_merge_to;
    longint sure_before = stale_sure;
    longint expected_before = merge_to_expected;
    cfg_root = root;
    cfg_parent_en = !root;
    tready_percent = 90;
    up_ready_percent = 80;
    tag_sfn = 10'd1023;
    tag_slot = 5'd19;
    tag_symbol = 4'd12;
    for (int s = 0; s < 16; s++) begin
      bit [1:0] children = (s < 2) ? 2'(1 + s) : 2'b11;
      cfg_child_en = children;
      mode[0] = child_mode_t'(pick(4));
      mode[1] = child_mode_t'(pick(4));
      if (s < 4) mode = '{MODE_ON_TIME, MODE_ON_TIME};
      if (debug)
        $display(
            "debug: symbol %0d children %b modes %s %s at cycle %0d",
            s,
            children,
            mode[0].name(),
            mode[1].name(),
            cycle
        );
      run_symbol(30, 5, children, mode, (s < 4) ? 0 : 8, (s < 6) ? 0 : 5, root);
      next_symbol();
      wait_idle(2 * MERGE_TIMEOUT, 0);
    end

    // A last RE with no children makes every leftover child entry stale
    cfg_child_en = 2'b11;
    mode = '{MODE_ON_TIME, MODE_ON_TIME};
    run_symbol(1, 5, 2'b11, mode, 0, 0, root);
    next_symbol();
    wait_idle(2 * MERGE_TIMEOUT);

    if (err_merge_to - merge_before != merge_to_expected - expected_before) begin
      error($sformatf(
            "MERGE_TO raised %0d times, expected %0d",
            err_merge_to - merge_before,
            merge_to_expected - expected_before
            ));
    end
    if (stale_drops - stale_before != stale_sure - sure_before) begin
      error($sformatf(
            "%0d stale entries dropped, expected %0d",
            stale_drops - stale_before,
            stale_sure - sure_before
            ));
    end
    check_counts(root ? "merge at the root" : "merge off the root");
    $display("tb_post: merge %0s: %0d incomplete REs, %0d stale entries dropped",
             root ? "at the root" : "off the root", err_merge_to - merge_before,
             stale_drops - stale_before);
  endtask

  // A child that skipped the last RE of frame 1023 and already sent the first
  // RE of frame 0: its head is newer across the wrap, so the older RE is
  // incomplete at once and the newer one still merges.
  task automatic phase_wrap();
    local_re_t re_a;
    local_re_t re_b;
    child_re_t entry;
    expect_t exp;
    bit [PART_W-1:0] sum;
    bit [NKR_FLAG_W-1:0] flags;
    longint start = cycle + 20;
    longint merge_before = err_merge_to;
    longint stale_before = stale_drops;
    longint resolved;
    cfg_root = 1;
    cfg_child_en = 2'b11;
    tready_percent = 100;
    tag_sfn = 10'd1023;
    tag_slot = 5'd19;
    tag_symbol = 4'd13;
    re_a = random_local(10);
    re_a.flags &= ~ZERO_FLAGS;
    re_a.time_planned = start;
    next_symbol();
    re_b = random_local(20);
    re_b.flags &= ~ZERO_FLAGS;
    re_b.time_planned = start + 100;

    // Child 0 sends only the newer RE, child 1 both
    entry.tag = re_b.tag;
    entry.flags = 0;
    entry.part = {PART_W / 32 + 1{next_random()}};
    entry.time_planned = start - 10;
    child_plan[0].push_back(entry);
    sum = add_parts(re_b.part, entry.part);
    entry.tag = re_a.tag;
    entry.part = {PART_W / 32 + 1{next_random()}};
    child_plan[1].push_back(entry);

    // A stale entry of the old frame between them on child 1
    entry.tag = {12'd30, re_a.tag[18:0]};
    child_plan[1].push_back(entry);

    entry.tag = re_b.tag;
    entry.part = {PART_W / 32 + 1{next_random()}};
    entry.time_planned = start + 90;
    child_plan[1].push_back(entry);
    sum = add_parts(sum, entry.part);

    local_plan.push_back(re_a);
    local_plan.push_back(re_b);
    exp = model_root(re_a.tag, re_a.flags | FLAG_MERGE_TO, '0, re_a.meta, re_a.snap);
    exp.time_in = -1;
    expect_root.push_back(exp);
    exp = model_root(re_b.tag, re_b.flags, sum, re_b.meta, re_b.snap);
    exp.time_in = -1;
    expect_root.push_back(exp);

    // The older RE leaves long before its timeout
    while (expect_root.size() == 2) @(posedge clk);
    resolved = cycle;
    wait_idle();
    if (resolved - start > MERGE_TIMEOUT / 2)
      error("RE before the frame wrap waited for its timeout");
    if (err_merge_to - merge_before != 1) error("frame wrap: MERGE_TO not raised exactly once");
    if (stale_drops != stale_before + 1)
      error("frame wrap: stale entries dropped other than the one of the old frame");
    check_counts("frame wrap");
  endtask

  // Child entries around the merge deadline: an entry whose last beat is
  // taken before the cycle in which the local RE's age reaches the timeout
  // merges, even when it has not reached its queue head yet.
  task automatic phase_deadline();
    int seen_early = 0;
    int seen_edge = 0;
    int seen_late = 0;
    cfg_root = 1;
    cfg_child_en = 2'b01;
    tready_percent = 100;
    child_gap_percent = 0;
    for (int d = -6; d <= 3; d++) begin
      local_re_t re;
      child_re_t entry;
      expect_t exp;
      longint start = cycle + 10;
      longint age;
      bit merged;
      next_symbol();
      re = random_local(40);
      re.flags &= ~ZERO_FLAGS;
      re.time_planned = start;
      entry.tag = re.tag;
      entry.flags = 16'h0010;
      entry.part = {PART_W / 32 + 1{next_random()}};
      entry.time_planned = start + MERGE_TIMEOUT + d - RE_BEATS;
      last_child0_end = -1;
      local_plan.push_back(re);
      child_plan[0].push_back(entry);
      while (last_child0_end < 0) @(posedge clk);
      age = last_child0_end - last_mac_cycle;
      merged = age < MERGE_TIMEOUT;
      if (age == MERGE_TIMEOUT - 1 || age == MERGE_TIMEOUT - 2) seen_edge++;
      if (age < MERGE_TIMEOUT - 2) seen_early++;
      if (age >= MERGE_TIMEOUT) seen_late++;
      if (merged) begin
        exp = model_root(re.tag, re.flags | entry.flags, add_parts(re.part, entry.part), re.meta,
                         re.snap);
      end else begin
        exp = model_root(re.tag, re.flags | FLAG_MERGE_TO, '0, re.meta, re.snap);
      end
      exp.time_in = -1;
      expect_root.push_back(exp);
      wait_idle(50);
    end
    // The entries that missed the deadline leave as stale ones behind this RE
    begin
      child_mode_t mode[2] = '{MODE_ON_TIME, MODE_ON_TIME};
      next_symbol();
      run_symbol(1, 5, 2'b01, mode, 0, 0, 1);
      wait_idle();
    end
    child_gap_percent = 10;
    if (seen_edge == 0 || seen_early == 0 || seen_late == 0) begin
      error($sformatf(
            "deadline sweep missed a case: %0d early, %0d in flight, %0d late",
            seen_early,
            seen_edge,
            seen_late
            ));
    end
    check_counts("deadline");
  endtask

  // A stale entry at a child's head while the local head is already late: the
  // entry behind it still merges. One child has nothing for two REs in a row,
  // the live one sends both with a stale one between them.
  task automatic phase_stale_head(int live);
    local_re_t re[2];
    child_re_t entry;
    bit [PART_W-1:0] part1[2];
    longint start = cycle + 20;
    longint stale_before = stale_drops;
    cfg_root = 1;
    cfg_child_en = 2'b11;
    tready_percent = 100;
    next_symbol();
    for (int i = 0; i < 2; i++) begin
      re[i] = random_local(10 + 10 * i);
      re[i].time_planned = start + i;
      local_plan.push_back(re[i]);
      entry.tag = re[i].tag;
      entry.flags = 0;
      entry.part = {PART_W / 32 + 1{next_random()}};
      entry.time_planned = start;
      child_plan[live].push_back(entry);
      if (i == 0) begin
        entry.tag = make_tag(15);
        child_plan[live].push_back(entry);
      end
    end
    for (int i = 0; i < 2; i++) begin
      expect_t exp = model_root(re[i].tag, re[i].flags | FLAG_MERGE_TO, '0, re[i].meta, re[i].snap);
      exp.time_in = -1;
      expect_root.push_back(exp);
    end
    wait_idle(2 * MERGE_TIMEOUT);

    // A newer RE judges whatever is left at the child heads
    begin
      child_mode_t mode[2] = '{MODE_ON_TIME, MODE_ON_TIME};
      next_symbol();
      run_symbol(1, 5, 2'b11, mode, 0, 0, 1);
      wait_idle();
    end
    if (stale_drops - stale_before != 1) begin
      error(
          $sformatf(
          "stale head: %0d entries dropped, expected the stale one only", stale_drops - stale_before
          ));
    end
    check_counts("stale head");
  endtask

  // Frames that a correct link never sends: an RE beyond the count, an empty
  // frame, a frame that ends after fewer REs, one cut inside an RE. The port
  // keeps its framing, and the REs not delivered are incomplete.
  task automatic phase_malformed();
    local_re_t re[6];
    bit [PART_W-1:0] child_part[6];
    bit delivered[6] = '{1, 0, 1, 0, RE_BEATS == 1, 1};
    longint start = cycle + 20;
    cfg_root = 1;
    cfg_child_en = 2'b01;
    tready_percent = 100;
    next_symbol();
    for (int i = 0; i < 6; i++) begin
      expect_t exp;
      re[i] = random_local(10 + 4 * i);
      re[i].flags &= ~ZERO_FLAGS;
      re[i].time_planned = start + 5 * i;
      child_part[i] = {PART_W / 32 + 1{next_random()}};
      local_plan.push_back(re[i]);
      if (delivered[i]) begin
        exp = model_root(re[i].tag, re[i].flags, add_parts(re[i].part, child_part[i]), re[i].meta,
                         re[i].snap);
      end else begin
        exp = model_root(re[i].tag, re[i].flags | FLAG_MERGE_TO, '0, re[i].meta, re[i].snap);
      end
      exp.time_in = -1;
      expect_root.push_back(exp);
    end
    // count 1 with a second RE; count 0 ending on its tag beat; count 2 ending
    // after one RE; an RE cut after its first beat; a correct frame
    raw_frame(0, '{0, 1}, 1, 2, child_part, re, 0);
    raw_frame(0, '{0, 0}, 0, 0, child_part, re, 0);
    raw_frame(0, '{2, 3}, 2, 1, child_part, re, 0);
    raw_frame(0, '{4, 4}, 1, 1, child_part, re, 1);
    raw_frame(0, '{5, 5}, 1, 1, child_part, re, 0);
    wait_idle(2 * MERGE_TIMEOUT);
    check_counts("malformed frames");
  endtask

  // Tag beat with the given count, then the given number of REs taken from
  // the index list, the last one cut after its first beat when asked
  task automatic raw_frame(int child, int index[2], int count, int res, bit [PART_W-1:0] part[6],
                           local_re_t re[6], bit cut);
    raw_beat_t beat;
    beat.data = '0;
    for (int i = 0; i < 2; i++) beat.data[48*i+:48] = {1'b0, 16'h0000, re[index[i]].tag};
    beat.data[242:240] = count;
    beat.last = res == 0;
    child_raw[child].push_back(beat);
    for (int r = 0; r < res; r++) begin
      bit [RE_BEATS*256-1:0] bits = '0;
      bits[PART_W-1:0] = part[index[r]];
      for (int b = 0; b < RE_BEATS; b++) begin
        beat.data = bits[256*b+:256];
        beat.last = (r == res - 1) && (cut ? b == 0 : b == RE_BEATS - 1);
        child_raw[child].push_back(beat);
        if (beat.last) break;
      end
    end
  endtask

  // A detector frame cut by a link session flush ends with last inside its
  // body. The REs that arrived whole merge, the open RE and the rest of the
  // frame leave with MERGE_TO, and the next frame merges in step.
  task automatic phase_cut_frame();
    local_re_t re[8];
    bit [PART_W-1:0] child_part[8];
    int whole;
    int cut_beats;
    longint merge_before = err_merge_to;
    longint start = cycle + 20;
    raw_beat_t beat;
    cfg_root = 1;
    cfg_child_en = 2'b01;
    tready_percent = 100;
    for (int round = 0; round < 4; round++) begin
      next_symbol();
      whole     = round;
      cut_beats = (RE_BEATS == 1) ? 0 : pick(RE_BEATS);
      start     = cycle + 20;
      for (int i = 0; i < 8; i++) begin
        expect_t exp;
        re[i] = random_local(10 + 3 * i);
        re[i].flags &= ~ZERO_FLAGS;
        re[i].time_planned = start + 5 * i;
        child_part[i] = {PART_W / 32 + 1{next_random()}};
        local_plan.push_back(re[i]);
        if (i < whole || i >= 5) begin
          exp = model_root(re[i].tag, re[i].flags, add_parts(re[i].part, child_part[i]), re[i].meta,
                           re[i].snap);
        end else begin
          exp = model_root(re[i].tag, re[i].flags | FLAG_MERGE_TO, '0, re[i].meta, re[i].snap);
        end
        exp.time_in = -1;
        expect_root.push_back(exp);
      end

      // Frame of REs 0 to 4, cut after the whole REs and cut_beats beats
      beat.data = '0;
      for (int i = 0; i < 5; i++) beat.data[48*i+:48] = {1'b0, 16'h0000, re[i].tag};
      beat.data[242:240] = 5;
      beat.last = whole == 0 && cut_beats == 0;
      child_raw[0].push_back(beat);
      for (int r = 0; r <= whole && !beat.last; r++) begin
        bit [RE_BEATS*256-1:0] bits = '0;
        bits[PART_W-1:0] = child_part[r];
        for (int b = 0; b < RE_BEATS; b++) begin
          if (r == whole && b == cut_beats) break;
          beat.data = bits[256*b+:256];
          beat.last = r == whole ? b == cut_beats - 1 : r == whole - 1 && cut_beats == 0 &&
              b == RE_BEATS - 1;
          child_raw[0].push_back(beat);
        end
      end

      // Next frame, REs 5 to 7
      beat.data = '0;
      for (int i = 0; i < 3; i++) beat.data[48*i+:48] = {1'b0, 16'h0000, re[5+i].tag};
      beat.data[242:240] = 3;
      beat.last = 1'b0;
      child_raw[0].push_back(beat);
      for (int r = 0; r < 3; r++) begin
        bit [RE_BEATS*256-1:0] bits = '0;
        bits[PART_W-1:0] = child_part[5+r];
        for (int b = 0; b < RE_BEATS; b++) begin
          beat.data = bits[256*b+:256];
          beat.last = r == 2 && b == RE_BEATS - 1;
          child_raw[0].push_back(beat);
        end
      end
      wait_idle(2 * MERGE_TIMEOUT);
    end
    if (err_merge_to == merge_before) error("cut frame: MERGE_TO never raised");
    check_counts("cut frame");
  endtask

  // A merge timeout longer than the alignment buffer covers: with a silent
  // child and REs at one a cycle, the head is forced out before the buffer
  // fills, so nothing is lost.
  task automatic phase_force();
    child_mode_t mode[2] = '{MODE_TOO_LATE, MODE_ON_TIME};
    longint ovf_before = cnt_ovf;
    cfg_root = 1;
    cfg_child_en = 2'b01;
    tready_percent = 100;
    cfg_merge_timeout = 16'hFFFF;
    next_symbol();
    run_symbol(400, 1, 2'b01, mode, 100, 0, 1);
    while (local_plan.size() != 0) @(posedge clk);
    repeat (400) @(posedge clk);
    if (expect_root.size() > 256)
      error($sformatf("%0d REs held, more than the buffer", expect_root.size()));
    cfg_merge_timeout = MERGE_TIMEOUT;
    wait_idle(2 * MERGE_TIMEOUT);
    if (cnt_ovf != ovf_before) error("REs dropped while the alignment buffer was forced");
    check_counts("forced merge");
  endtask

  // Side fields that change with every RE, far more often than bundles do:
  // the head is forced out before the side table fills, so nothing is lost.
  bit side_full_seen;

  initial begin
    forever begin
      @(posedge clk);
      if (u_dut.side_full) side_full_seen = 1;
    end
  end

  task automatic phase_side();
    child_mode_t mode[2] = '{MODE_TOO_LATE, MODE_ON_TIME};
    longint ovf_before = cnt_ovf;
    side_full_seen = 0;
    cfg_root = 1;
    cfg_child_en = 2'b01;
    tready_percent = 100;
    cfg_merge_timeout = 16'hFFFF;
    short_runs = 1;
    bundle_left = 0;
    next_symbol();
    run_symbol(150, 1, 2'b01, mode, 100, 0, 1);
    while (local_plan.size() != 0) @(posedge clk);
    short_runs = 0;
    bundle_left = 0;
    repeat (400) @(posedge clk);
    if (expect_root.size() > 32)
      error($sformatf("%0d REs held, more than the side table", expect_root.size()));
    cfg_merge_timeout = MERGE_TIMEOUT;
    wait_idle(2 * MERGE_TIMEOUT);
    if (!side_full_seen) error("side table never ran low");
    if (cnt_ovf != ovf_before) error("REs dropped while the side table was full");
    check_counts("side table");
  endtask

  // Off the root with the parent port disabled the sums are discarded
  task automatic phase_no_parent();
    child_mode_t mode[2] = '{MODE_ON_TIME, MODE_ON_TIME};
    longint res_before = up_res;
    longint ovf_before = cnt_ovf;
    cfg_root = 0;
    cfg_parent_en = 0;
    cfg_child_en = 2'b00;
    run_symbol(20, 4, 2'b00, mode, 0, 0, 0);
    next_symbol();
    expect_up.delete();
    wait_idle();
    if (up_res != res_before) error("parent stream active with the parent port disabled");
    if (cnt_ovf != ovf_before) error("drop counted with the parent port disabled");
  endtask

  // Reset in mid-traffic, then an RE in the first cycle after it
  task automatic phase_reset();
    child_mode_t mode[2] = '{MODE_ON_TIME, MODE_ON_TIME};
    cfg_root = 1;
    cfg_parent_en = 0;
    cfg_child_en = 2'b11;
    tready_percent = 60;
    run_symbol(60, 3, 2'b11, mode, 0, 0, 1);
    repeat (80 + pick(60)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    child_reset = 1;
    repeat (5) @(negedge clk);
    local_plan.delete();
    child_plan[0].delete();
    child_plan[1].delete();
    expect_root.delete();
    child_reset = 0;
    next_symbol();

    // The first cycle after the release carries an RE
    cfg_child_en   = 2'b00;
    tready_percent = 100;
    begin
      local_re_t re = random_local(5);
      expect_t   exp;
      re.time_planned = 0;
      exp = model_root(re.tag, re.flags, re.part, re.meta, re.snap);
      exp.time_in = -1;
      @(posedge clk);
      #0.5ns;
      rst_n = 1'b1;
      local_plan.push_back(re);
      expect_root.push_back(exp);
    end
    outputs = 0;
    flagged_outputs = 0;
    cnt_out = 0;
    cnt_flag = 0;
    cnt_stale = stale_drops;
    wait_idle();
    check_counts("after reset");
    run_symbol(30, 4, 2'b00, mode, 0, 0, 1);
    next_symbol();
    wait_idle();
    check_counts("traffic after reset");
  endtask

  // Latency and throughput at the root, no children, no backpressure
  task automatic phase_measure();
    child_mode_t mode[2] = '{MODE_ON_TIME, MODE_ON_TIME};
    longint first_in;
    longint burst_outputs = outputs;
    cfg_root = 1;
    cfg_child_en = 2'b00;
    tready_percent = 100;
    latency_min = 1 << 30;
    latency_max = 0;
    run_symbol(200, 1, 2'b00, mode, 0, 0, 1);
    next_symbol();
    foreach (expect_root[i]) expect_root[i].time_in = local_plan[i].time_planned;
    first_in = local_plan[0].time_planned;
    ul_first_cycle = -1;
    wait_idle();
    check_counts("throughput");
    $display("tb_post: RE latency %0d to %0d cycles, mac to UL output handshake", latency_min,
             latency_max);
    $display("tb_post: 200 REs at one a cycle left in %0d cycles",
             ul_last_cycle - ul_first_cycle + 1);
    if (ul_last_cycle - ul_first_cycle + 1 != 200) error("UL output did not keep one RE a cycle");
    if (outputs - burst_outputs != 200) error("burst lost REs");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    debug = $test$plusargs("debug");
    rng   = 32'h2545_F491 ^ (seed * 32'h9E37_79B9);
    if (rng == 0) rng = 1;
    $display("tb_post: seed %0d, %0d layers, %0d beats an RE in a detector frame", seed,
             NKR_LAYERS, RE_BEATS);
    tag_sfn = pick(1024);
    tag_slot = pick(20);
    tag_symbol = pick(14);
    tag_sc = 0;

    repeat (5) @(posedge clk);
    #0.5ns;
    rst_n = 1'b1;

    $display("tb_post: phase_root at cycle %0d", cycle);
    phase_root();
    $display("tb_post: phase_overflow at cycle %0d", cycle);
    phase_overflow();
    $display("tb_post: phase_merge at cycle %0d", cycle);
    phase_merge(1);
    $display("tb_post: phase_merge at cycle %0d", cycle);
    phase_merge(0);
    $display("tb_post: phase_deadline at cycle %0d", cycle);
    phase_deadline();
    $display("tb_post: phase_stale_head at cycle %0d", cycle);
    phase_stale_head(1);
    phase_stale_head(0);
    $display("tb_post: phase_malformed at cycle %0d", cycle);
    phase_malformed();
    $display("tb_post: phase_cut_frame at cycle %0d", cycle);
    phase_cut_frame();
    $display("tb_post: phase_force at cycle %0d", cycle);
    phase_force();
    $display("tb_post: phase_side at cycle %0d", cycle);
    phase_side();
    $display("tb_post: phase_wrap at cycle %0d", cycle);
    phase_wrap();
    $display("tb_post: phase_no_parent at cycle %0d", cycle);
    phase_no_parent();
    $display("tb_post: phase_reset at cycle %0d", cycle);
    phase_reset();
    $display("tb_post: phase_measure at cycle %0d", cycle);
    phase_measure();

    if (up_in_frame_valid_gap) error("parent stream dropped valid inside a frame");
    $display("tb_post: outputs with E = 15 %0d, 0 < E < 15 %0d, OUT_SAT %0d, zeroed %0d",
             seen_exp_max, seen_exp_mid, seen_out_sat, seen_zeroed);
    $display("tb_post: outputs with TLAST %0d, with the top layer zero %0d", seen_last,
             seen_partial_k);
    if (seen_exp_max == 0 || seen_exp_mid == 0 || seen_out_sat == 0 || seen_zeroed == 0 ||
        seen_last == 0 || seen_partial_k == 0) begin
      error("an output case was never produced");
    end
    $display("tb_post: %0d UL outputs, %0d parent frames with %0d REs", outputs, up_frames, up_res);
    if (errors == 0) $display("PASS tb_post");
    else $display("FAIL tb_post: %0d errors, first: %s", errors, first_error);
    $finish;
  end

  initial begin
    #20ms;
    $display("FAIL tb_post: timeout");
    $finish;
  end

endmodule
