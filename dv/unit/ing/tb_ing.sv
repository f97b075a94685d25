// ============================================================================
// tb_ing.sv  Unit test of the uplink intake
// ============================================================================

// The model and checkers update testbench variables with blocking
// assignments at the clock, and the bench reset is sampled at the clock
// while the design uses it asynchronously.
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */

// ============================================================================
// Expected RE after framing
// ============================================================================
class ing_re;
  int          sc;
  int          gen_tag;
  logic [30:0] tag;
  int          klass;
  int          bundle;
  bit          bundle_first;
  bit          bundle_last;
  logic [43:0] snap;
  logic [15:0] flags;
  int          gen;
  logic [511:0] beat[];
endclass

// ============================================================================
// Bench at one antenna count
// ============================================================================
module ing_bench #(
    parameter int    NKR_ANTENNAS = 64,
    parameter int    NKR_LAYERS   = 16,
    parameter int    NKR_PRBS     = 273,
    parameter string NAME         = "ing"
) (
    input  logic clk,
    input  int   seed,
    output logic finished,
    output int   errors
);

  `include "nkr_defs.vh"
  `include "nkr_build.vh"

  localparam int RE_CYCLES = 4;
  localparam int FIFO_RES = 32;
  localparam int TABLE_W = NKR_SLOTS * NKR_SYMBOLS * NKR_CLASS_W;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                        rst_n;
  logic                        ul_in_tvalid;
  logic                        ul_in_tready;
  logic [      NKR_BEAT_W-1:0] ul_in_tdata;
  logic [NKR_UL_IN_USER_W-1:0] ul_in_tuser;
  logic                        ul_in_tlast;
  logic [      NKR_SNAP_W-1:0] cfg_snap;
  logic [      NKR_GAIN_W-1:0] cfg_gain_ref;
  logic [         TABLE_W-1:0] seq_sched_table;
  logic                        ing_slot_start;
  logic [       NKR_SFN_W-1:0] ing_slot_sfn;
  logic [      NKR_SLOT_W-1:0] ing_slot_slot;
  logic                        ing_pil_valid;
  logic [      NKR_BEAT_W-1:0] ing_pil_data;
  logic [  NKR_BEAT_IDX_W-1:0] ing_pil_beat;
  logic                        ing_pil_last;
  logic [       NKR_TAG_W-1:0] ing_pil_tag;
  logic [    NKR_BUNDLE_W-1:0] ing_pil_bundle;
  logic                        ing_pil_bundle_first;
  logic                        ing_pil_bundle_last;
  logic [      NKR_SNAP_W-1:0] ing_pil_snap;
  logic [      NKR_FLAG_W-1:0] ing_pil_flags;
  logic                        ing_sym_start;
  logic                        ing_dat_valid;
  logic                        mac_dat_ready;
  logic [      NKR_BEAT_W-1:0] ing_dat_data;
  logic [  NKR_BEAT_IDX_W-1:0] ing_dat_beat;
  logic                        ing_dat_last;
  logic [       NKR_TAG_W-1:0] ing_dat_tag;
  logic [    NKR_BUNDLE_W-1:0] ing_dat_bundle;
  logic [       NKR_GEN_W-1:0] ing_dat_gen;
  logic [      NKR_FLAG_W-1:0] ing_dat_flags;
  logic [      NKR_SNAP_W-1:0] ing_dat_snap;
  logic                        ing_hold_add;
  logic [       NKR_GEN_W-1:0] ing_hold_gen;
  logic [    NKR_ANTENNAS-1:0] ing_sat_inc;
  logic                        ing_pwr_valid;
  logic [       NKR_GEN_W-1:0] ing_pwr_tag;
  logic [                47:0] ing_pwr_sum;
  logic [                31:0] ing_pwr_count;
  logic [       NKR_ERR_W-1:0] ing_err;
  logic [       NKR_CNT_W-1:0] ing_cnt;

  nkr_ing #(
      .NKR_ANTENNAS(NKR_ANTENNAS),
      .NKR_LAYERS  (NKR_LAYERS),
      .NKR_PRBS    (NKR_PRBS),
      .FIFO_RES    (FIFO_RES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ul_in_tvalid        (ul_in_tvalid),
      .ul_in_tready        (ul_in_tready),
      .ul_in_tdata         (ul_in_tdata),
      .ul_in_tuser         (ul_in_tuser),
      .ul_in_tlast         (ul_in_tlast),
      .cfg_snap            (cfg_snap),
      .cfg_gain_ref        (cfg_gain_ref),
      .seq_sched_table     (seq_sched_table),
      .ing_slot_start      (ing_slot_start),
      .ing_slot_sfn        (ing_slot_sfn),
      .ing_slot_slot       (ing_slot_slot),
      .ing_pil_valid       (ing_pil_valid),
      .ing_pil_data        (ing_pil_data),
      .ing_pil_beat        (ing_pil_beat),
      .ing_pil_last        (ing_pil_last),
      .ing_pil_tag         (ing_pil_tag),
      .ing_pil_bundle      (ing_pil_bundle),
      .ing_pil_bundle_first(ing_pil_bundle_first),
      .ing_pil_bundle_last (ing_pil_bundle_last),
      .ing_pil_snap        (ing_pil_snap),
      .ing_pil_flags       (ing_pil_flags),
      .ing_sym_start       (ing_sym_start),
      .ing_dat_valid       (ing_dat_valid),
      .mac_dat_ready       (mac_dat_ready),
      .ing_dat_data        (ing_dat_data),
      .ing_dat_beat        (ing_dat_beat),
      .ing_dat_last        (ing_dat_last),
      .ing_dat_tag         (ing_dat_tag),
      .ing_dat_bundle      (ing_dat_bundle),
      .ing_dat_gen         (ing_dat_gen),
      .ing_dat_flags       (ing_dat_flags),
      .ing_dat_snap        (ing_dat_snap),
      .ing_hold_add        (ing_hold_add),
      .ing_hold_gen        (ing_hold_gen),
      .ing_sat_inc         (ing_sat_inc),
      .ing_pwr_valid       (ing_pwr_valid),
      .ing_pwr_tag         (ing_pwr_tag),
      .ing_pwr_sum         (ing_pwr_sum),
      .ing_pwr_count       (ing_pwr_count),
      .ing_err             (ing_err),
      .ing_cnt             (ing_cnt)
  );

  // ==========================================================================
  // Utilities
  // ==========================================================================
  int unsigned rng;
  int          cycle;

  function automatic int unsigned next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'(next_random() % (high - low + 1));
  endfunction

  task automatic error(string message);
    if (errors < 20) begin
      $display("ERROR %s at cycle %0d: %s", NAME, cycle, message);
    end
    errors++;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Schedule and configuration, standing in for seq
  // ==========================================================================
  logic [1:0]  sched[20][14];
  logic [43:0] slot_snap[int];
  logic [3:0]  slot_gref[int];
  int          slot_expect[$];
  int          slot_starts;

  // Table bus, slot-major with two bits a symbol
  always_comb begin
    for (int s = 0; s < NKR_SLOTS; s++) begin
      for (int y = 0; y < NKR_SYMBOLS; y++) begin
        seq_sched_table[(s*NKR_SYMBOLS+y)*NKR_CLASS_W+:NKR_CLASS_W] = sched[s][y];
      end
    end
  end

  // Class of a tag, none outside the table
  function automatic int class_of(int slot, int symbol);
    if (slot >= NKR_SLOTS || symbol >= NKR_SYMBOLS) return int'(NKR_CLASS_NONE);
    return int'(sched[slot][symbol]);
  endfunction

  // The configuration of a slot becomes active in the cycle after its start
  always @(posedge clk) begin
    if (rst_n && ing_slot_start) begin
      automatic int key = int'(ing_slot_sfn) * 32 + int'(ing_slot_slot);
      slot_starts++;
      if (slot_snap.exists(key)) begin
        cfg_snap     <= slot_snap[key];
        cfg_gain_ref <= slot_gref[key];
      end

      // Exactly one start for every slot change of the stimulus
      if (slot_expect.size() == 0) begin
        error($sformatf("slot start of sfn %0d slot %0d not expected", ing_slot_sfn,
                        ing_slot_slot));
      end else if (slot_expect[0] != key) begin
        error($sformatf("slot start of sfn %0d slot %0d, expected sfn %0d slot %0d", ing_slot_sfn,
                        ing_slot_slot, slot_expect[0] / 32, slot_expect[0] % 32));
        void'(slot_expect.pop_front());
      end else begin
        void'(slot_expect.pop_front());
      end
    end
  end

  function automatic logic [43:0] make_snap(int k, int l, int p, int f, int first, int count);
    logic [43:0] snap = '0;
    snap[NKR_SNAP_K_LSB+:5]     = 5'(k);
    snap[NKR_SNAP_L_LSB+:3]     = 3'(l);
    snap[NKR_SNAP_P_LSB+:3]     = 3'(p);
    snap[NKR_SNAP_F_LSB+:3]     = 3'(f);
    snap[NKR_SNAP_FIRST_LSB+:9] = 9'(first);
    snap[NKR_SNAP_COUNT_LSB+:9] = 9'(count);
    snap[NKR_SNAP_ID_LSB+:8]    = 8'(next_random());
    return snap;
  endfunction

  // ==========================================================================
  // Reference model, architecture sections 2 and 3.1
  // ==========================================================================
  function automatic void align(input logic [15:0] raw, input int g, input int gref,
                                output logic [15:0] y, output bit clamped);
    longint value = longint'(signed'(raw));
    longint result;
    if (g >= gref) begin
      result = value <<< (g - gref);
    end else begin
      result = (value + (longint'(1) << (gref - g - 1))) >>> (gref - g);
    end
    clamped = 0;
    if (result > 32767) begin
      result  = 32767;
      clamped = 1;
    end else if (result < -32767) begin
      result  = -32767;
      clamped = 1;
    end
    if (raw == 16'h8000 || raw == 16'h7FFF) clamped = 1;
    y = 16'(result);
  endfunction

  function automatic void bundle_of(input logic [43:0] snap, input int sc, output int bundle,
                                    output bit first, output bit last, output bit range);
    int p = int'(snap[NKR_SNAP_P_LSB+:3]);
    int first_prb = int'(snap[NKR_SNAP_FIRST_LSB+:9]);
    int count = int'(snap[NKR_SNAP_COUNT_LSB+:9]);
    int prb = sc / 12;
    int rel = prb - first_prb;
    int nb = (count / p < 1) ? 1 : count / p;
    int first_sc;
    int last_sc;
    range = !(rel >= 0 && rel < count);
    if (range) begin
      bundle = 0;
      first  = 0;
      last   = 0;
      return;
    end
    bundle   = rel / p;
    if (bundle > nb - 1) bundle = nb - 1;
    first_sc = 12 * (first_prb + bundle * p);
    last_sc  = (bundle == nb - 1) ? 12 * (first_prb + count) - 1 :
                                    12 * (first_prb + (bundle + 1) * p) - 1;
    first    = sc == first_sc;
    last     = sc == last_sc;
  endfunction

  // Model state across REs
  bit     sym_seen;
  int     sym_id;
  int     sym_sc;
  int     sym_class;
  int     sym_gen;
  bit     sym_no_weights;
  bit     pilot_seen;
  int     pilot_gen;
  longint pwr_sum;
  longint pwr_count;
  int     pwr_tag;
  bit     pwr_open;

  // Expectations
  ing_re  pil_expect[$];
  ing_re  dat_expect[$];
  longint pwr_expect_sum[$];
  longint pwr_expect_count[$];
  int     pwr_expect_tag[$];
  int     sat_expect[];
  int     sat_seen[];
  int     expect_re_in;
  int     expect_framing;
  int     expect_in_sat;

  // One framed RE: beats of the input, padded to NKR_BEATS, with its gains
  function automatic void model_re(logic [30:0] tag, logic [511:0] data[], logic [63:0] gain[],
                                   bit malformed);
    ing_re re = new;
    int id = int'(tag[18:0]);
    int sc = int'(tag[30:19]);
    int slot_key = int'(tag[18:9]) * 32 + int'(tag[8:4]);
    bit sym_new = !sym_seen || id != sym_id;
    bit slot_new = !sym_seen || (id >> 4) != (sym_id >> 4);
    bit out_of_order = !sym_new && sc <= sym_sc;
    bit re_sat = 0;
    logic [43:0] snap = slot_snap[slot_key];
    int gref = int'(slot_gref[slot_key]);
    bit range;

    if (slot_new) begin
      slot_expect.push_back(slot_key);
      if (pilot_seen) pilot_seen = 0;
    end
    if (sym_new) begin
      if (pwr_open) begin
        pwr_expect_sum.push_back(pwr_sum);
        pwr_expect_count.push_back(pwr_count);
        pwr_expect_tag.push_back(pwr_tag);
      end
      pwr_open       = 1;
      pwr_sum        = 0;
      pwr_count      = 0;
      pwr_tag        = id;
      sym_class      = class_of(int'(tag[8:4]), int'(tag[3:0]));
      sym_gen        = pilot_gen;
      sym_no_weights = !pilot_seen;
      if (sym_class == int'(NKR_CLASS_PILOT)) begin
        pilot_seen = 1;
        pilot_gen  = id;
      end
    end
    sym_seen = 1;
    sym_id   = id;
    sym_sc   = sc;

    re.tag   = tag;
    re.sc    = sc;
    re.klass = sym_class;
    re.gen   = sym_gen;
    re.snap  = snap;
    re.beat  = new[NKR_BEATS];
    for (int b = 0; b < NKR_BEATS; b++) begin
      for (int lane = 0; lane < 16; lane++) begin
        bit lane_sat = 0;
        for (int c = 0; c < 2; c++) begin
          logic [15:0] y;
          bit clamped;
          align(data[b][32*lane+16*c+:16], int'(gain[b][4*lane+:4]), gref, y, clamped);
          re.beat[b][32*lane+16*c+:16] = y;
          pwr_sum += longint'(signed'(y)) * longint'(signed'(y));
          if (clamped) lane_sat = 1;
        end
        if (lane_sat) begin
          sat_expect[16*b+lane]++;
          re_sat = 1;
        end
      end
      pwr_count += 16;
    end
    if (pwr_sum > 64'hFFFF_FFFF_FFFF) pwr_sum = 64'hFFFF_FFFF_FFFF;
    bundle_of(snap, sc, re.bundle, re.bundle_first, re.bundle_last, range);
    re.flags = '0;
    re.flags[NKR_FL_NO_WEIGHTS] = sym_class == int'(NKR_CLASS_DATA) && sym_no_weights;
    re.flags[NKR_FL_FRAMING]    = malformed || out_of_order;
    re.flags[NKR_FL_IN_SAT]     = re_sat;
    re.flags[NKR_FL_RANGE]      = range;
    expect_re_in++;
    if (re.flags[NKR_FL_FRAMING] || range) expect_framing++;
    if (re_sat) expect_in_sat++;
    if (sym_class == int'(NKR_CLASS_PILOT)) pil_expect.push_back(re);
    if (sym_class == int'(NKR_CLASS_DATA)) dat_expect.push_back(re);
  endfunction

  // ==========================================================================
  // Input driver
  // ==========================================================================
  typedef struct {
    bit           valid;
    logic [511:0] data;
    logic [95:0]  user;
    bit           last;
  } in_beat_t;

  in_beat_t in_queue[$];
  in_beat_t offered;
  int       lost_sent;
  bit       in_mid_re;
  int       first_seen[logic [30:0]];
  int       pil_latency_max;
  int       dat_latency_max;
  int       amplitude;
  bit       edge_samples;
  int       gain_low;
  int       gain_high;

  initial begin
    ul_in_tvalid = 1'b0;
    forever begin
      @(negedge clk);
      if (!(ul_in_tvalid && !ul_in_tready)) begin
        ul_in_tvalid = 1'b0;
        if (in_queue.size() != 0 && rst_n) begin
          automatic in_beat_t beat = in_queue.pop_front();
          ul_in_tvalid = beat.valid;
          ul_in_tdata  = beat.data;
          ul_in_tuser  = beat.user;
          ul_in_tlast  = beat.last;
          offered      = beat;
          if (beat.valid && !in_mid_re) first_seen[beat.user[30:0]] = cycle;
          if (beat.valid) in_mid_re = !beat.last;
        end
      end
    end
  end

  // Input as taken at the clock edge
  bit          in_open;
  logic [30:0] in_tag;
  int          in_run;
  int          in_run_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_open <= 0;
      in_run  <= 0;
    end else if (ul_in_tvalid && ul_in_tready) begin
      if (ul_in_tdata !== offered.data || ul_in_tuser !== offered.user ||
          ul_in_tlast !== offered.last) begin
        error($sformatf("input beat of tag %h taken as tag %h", offered.user[30:0],
                        ul_in_tuser[30:0]));
      end
      if (in_open && ul_in_tuser[30:0] !== in_tag) begin
        error($sformatf("tag %h changes to %h inside an RE", in_tag, ul_in_tuser[30:0]));
      end
      in_open <= !ul_in_tlast;
      in_tag  <= ul_in_tuser[30:0];
      in_run  <= in_run + 1;
      if (in_run + 1 > in_run_max) in_run_max = in_run + 1;
    end else begin
      in_run <= 0;
    end
  end

  task automatic idle(int cycles);
    in_beat_t beat;
    beat.valid = 0;
    repeat (cycles) in_queue.push_back(beat);
  endtask

  function automatic logic [15:0] random_component();
    int choice = int'(next_random() % 64);
    if (edge_samples && choice == 0) return 16'h8000;
    if (edge_samples && choice == 1) return 16'h7FFF;
    return 16'(random_range(-amplitude, amplitude));
  endfunction

  // Send one RE. kind: 0 normal, 1 short (beats_sent < NKR_BEATS), 2 long
  // (beats_sent > NKR_BEATS). The model sees the framed RE.
  task automatic send_re(int sfn, int slot, int symbol, int sc, int kind, int beats_sent,
                         int gap);
    logic [30:0] tag = {12'(sc), 10'(sfn), 5'(slot), 4'(symbol)};
    logic [511:0] data[] = new[NKR_BEATS];
    logic [63:0] gain[] = new[NKR_BEATS];
    int count = (kind == 0) ? NKR_BEATS : beats_sent;
    for (int b = 0; b < count; b++) begin
      in_beat_t beat;
      logic [63:0] lanes;
      for (int i = 0; i < 32; i++) beat.data[16*i+:16] = random_component();
      for (int lane = 0; lane < 16; lane++) lanes[4*lane+:4] = 4'(random_range(gain_low, gain_high));
      beat.valid = 1;
      beat.user  = {lanes, 1'b0, tag};
      beat.last  = (b == count - 1);
      in_queue.push_back(beat);
      if (b < NKR_BEATS) begin
        data[b] = beat.data;
        gain[b] = lanes;
      end
    end
    for (int b = count; b < NKR_BEATS; b++) begin
      data[b] = '0;
      gain[b] = '0;
    end
    model_re(tag, data, gain, kind != 0);
    if (RE_CYCLES > count) idle(RE_CYCLES - count);
    if (gap > 0) idle(gap);
  endtask

  // A short RE with the next RE right behind it: the next RE meets the
  // padding and is lost
  task automatic send_lost_pair(int sfn, int slot, int symbol, int sc);
    int queued = in_queue.size();
    // The lost RE meets the single pad beat, so both end in one cycle
    send_re(sfn, slot, symbol, sc, 1, NKR_BEATS - 1, 0);
    // Drop the idle cycles that kept the rate
    while (in_queue.size() > queued + NKR_BEATS - 1) void'(in_queue.pop_back());
    for (int b = 0; b < NKR_BEATS; b++) begin
      in_beat_t beat;
      beat.valid = 1;
      beat.data  = '0;
      beat.user  = {64'd0, 1'b0, 12'(sc + 1), 10'(sfn), 5'(slot), 4'(symbol)};
      beat.last  = (b == NKR_BEATS - 1);
      in_queue.push_back(beat);
    end
    expect_framing++;
    lost_sent++;
  endtask

  // A symbol of REs over random increasing subcarriers around the range
  task automatic send_symbol(int sfn, int slot, int symbol, int res, int first_sc, int last_sc);
    int sc = first_sc;
    for (int n = 0; n < res && sc <= last_sc; n++) begin
      send_re(sfn, slot, symbol, sc, 0, NKR_BEATS, 0);
      sc += random_range(1, 3);
    end
  endtask

  // Contiguous subcarriers with no idle cycle between REs
  task automatic send_burst(int sfn, int slot, int symbol, int first_sc, int res);
    for (int n = 0; n < res; n++) send_re(sfn, slot, symbol, first_sc + n, 0, NKR_BEATS, 0);
  endtask

  task automatic set_slot(int sfn, int slot, logic [43:0] snap, int gref);
    automatic int key = sfn * 32 + slot;
    slot_snap[key] = snap;
    slot_gref[key] = 4'(gref);
  endtask

  // ==========================================================================
  // Output checkers
  // ==========================================================================
  int pil_beat_index;
  int pil_checked;
  int dat_beat_index;
  int dat_checked;
  int dat_dropped;
  int pwr_checked;
  int sym_starts;
  int count_re_in;
  int count_framing;
  int count_fifo_ovf;
  int count_in_sat;
  int ready_percent;
  bit allow_drops;
  int overflow_seen;
  ing_re dat_current;

  // Every data RE with a generation is announced once to the weight store,
  // in FIFO order and with its generation
  logic [NKR_GEN_W-1:0] hold_gens[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_gens.delete();
    end else begin
      if (ing_hold_add) hold_gens.push_back(ing_hold_gen);
      if (ing_dat_valid && mac_dat_ready && ing_dat_beat == '0 &&
          !ing_dat_flags[NKR_FL_NO_WEIGHTS]) begin
        if (hold_gens.size() == 0) begin
          error($sformatf("data RE %h left the FIFO without a hold", ing_dat_tag));
        end else if (hold_gens.pop_front() !== ing_dat_gen) begin
          error($sformatf("data RE %h held another generation", ing_dat_tag));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pil_beat_index <= 0;
      dat_beat_index <= 0;
    end else begin
      // Pilot beats
      if (ing_pil_valid) begin
        if (pil_expect.size() == 0) begin
          error("unexpected pilot beat");
        end else begin
          automatic ing_re re = pil_expect[0];
          automatic int b = pil_beat_index;
          if (b == 0 && first_seen.exists(re.tag) && cycle - first_seen[re.tag] > pil_latency_max)
            begin
            pil_latency_max = cycle - first_seen[re.tag];
          end
          // The bundle timeout counts on a fixed pilot path
          if (b == 0 && first_seen.exists(re.tag) && cycle - first_seen[re.tag] != NKR_ING_PIL_LAT)
            begin
            error($sformatf("pilot beat of sc %0d after %0d cycles, expected %0d", re.sc,
                            cycle - first_seen[re.tag], NKR_ING_PIL_LAT));
          end
          if (ing_pil_data !== re.beat[b] || int'(ing_pil_beat) != b ||
              ing_pil_last != (b == NKR_BEATS - 1) || ing_pil_tag !== re.tag ||
              ing_pil_snap !== re.snap) begin
            error($sformatf("pilot beat %0d of sc %0d differs", b, re.sc));
          end
          if (!re.flags[NKR_FL_RANGE] &&
              (int'(ing_pil_bundle) != re.bundle || ing_pil_bundle_first != re.bundle_first ||
               ing_pil_bundle_last != re.bundle_last)) begin
            error($sformatf("sc %0d bundle %0d first %0d last %0d, expected %0d %0d %0d", re.sc,
                            ing_pil_bundle, ing_pil_bundle_first, ing_pil_bundle_last, re.bundle,
                            re.bundle_first, re.bundle_last));
          end
          if (b == NKR_BEATS - 1) begin
            if (ing_pil_flags !== re.flags) begin
              error($sformatf("pilot sc %0d flags %h, expected %h", re.sc, ing_pil_flags,
                              re.flags));
            end
            void'(pil_expect.pop_front());
            pil_checked++;
            pil_beat_index <= 0;
          end else begin
            pil_beat_index <= b + 1;
          end
        end
      end
      if (ing_sym_start) sym_starts++;

      // Data beats, matched in order; dropped REs are skipped
      if (ing_dat_valid && mac_dat_ready) begin
        automatic int b = dat_beat_index;
        if (b == 0) begin
          while (dat_expect.size() != 0 && dat_expect[0].tag !== ing_dat_tag) begin
            if (!allow_drops) begin
              error($sformatf("data RE %h missing before %h", dat_expect[0].tag, ing_dat_tag));
            end
            void'(dat_expect.pop_front());
            dat_dropped++;
          end
          if (dat_expect.size() == 0) begin
            error($sformatf("data RE %h not expected", ing_dat_tag));
            dat_current = null;
          end else begin
            dat_current = dat_expect.pop_front();
          end
        end
        if (dat_current != null && b == 0 && first_seen.exists(dat_current.tag) &&
            ready_percent == 100 && cycle - first_seen[dat_current.tag] > dat_latency_max) begin
          dat_latency_max = cycle - first_seen[dat_current.tag];
        end
        if (dat_current != null) begin
          if (ing_dat_data !== dat_current.beat[b] || int'(ing_dat_beat) != b ||
              ing_dat_last != (b == NKR_BEATS - 1) || ing_dat_tag !== dat_current.tag ||
              int'(ing_dat_gen) != dat_current.gen || ing_dat_flags !== dat_current.flags ||
              (!dat_current.flags[NKR_FL_RANGE] && int'(ing_dat_bundle) != dat_current.bundle))
              begin
            error($sformatf("data sc %0d beat %0d: flags %h gen %h bundle %0d, expected %h %h %0d",
                            dat_current.sc, b, ing_dat_flags, ing_dat_gen, ing_dat_bundle,
                            dat_current.flags, dat_current.gen, dat_current.bundle));
          end
          if (b == NKR_BEATS - 1) dat_checked++;
        end
        dat_beat_index <= (b == NKR_BEATS - 1) ? 0 : b + 1;
      end

      // Power meter
      if (ing_pwr_valid) begin
        if (pwr_expect_sum.size() == 0) begin
          error("unexpected power report");
        end else begin
          automatic longint sum = pwr_expect_sum.pop_front();
          automatic longint count = pwr_expect_count.pop_front();
          automatic int tag = pwr_expect_tag.pop_front();
          if (ing_pwr_sum !== 48'(sum) || longint'(ing_pwr_count) != count ||
              int'(ing_pwr_tag) != tag) begin
            error($sformatf("power of %h: %0d over %0d, expected %h: %0d over %0d", ing_pwr_tag,
                            ing_pwr_sum, ing_pwr_count, tag, sum, count));
          end
          pwr_checked++;
        end
      end

      // Saturation, errors and counters
      for (int a = 0; a < NKR_ANTENNAS; a++) begin
        if (ing_sat_inc[a]) sat_seen[a]++;
      end
      if (ing_cnt[NKR_CNT_UL_RE_IN]) count_re_in++;
      if (ing_cnt[NKR_CNT_FRAMING]) count_framing++;
      if (ing_cnt[NKR_CNT_FIFO_OVF]) count_fifo_ovf++;
      if (ing_err[NKR_ERR_IN_SAT]) count_in_sat++;
      if (ing_err[NKR_ERR_FIFO_OVF] != ing_cnt[NKR_CNT_FIFO_OVF]) begin
        error("FIFO_OVF error and counter differ");
      end
    end
  end

  // mac ready
  always @(negedge clk) begin
    mac_dat_ready <= int'(next_random() % 100) < ready_percent;
  end

  // Input is never stalled after reset
  always @(posedge clk) begin
    if (rst_n && cycle > 2 && !ul_in_tready && $past(rst_n)) error("TREADY low out of reset");
  end

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic drain();
    while (in_queue.size() != 0) @(posedge clk);
    repeat (60) @(posedge clk);
    while (ing_dat_valid) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic check_counts(string label);
    if (pil_expect.size() != 0) error($sformatf("%s: %0d pilot REs missing", label,
                                               pil_expect.size()));
    if (slot_expect.size() != 0) error($sformatf("%s: %0d slot starts missing", label,
                                                slot_expect.size()));
    if (dat_expect.size() != 0 && ready_percent != 0) begin
      dat_dropped += dat_expect.size();
      dat_expect.delete();
    end
    $display("%s: %s done, %0d pilot and %0d data REs checked, %0d errors", NAME, label,
             pil_checked, dat_checked, errors);
  endtask

  task automatic model_reset();
    sym_seen   = 0;
    pilot_seen = 0;
    pwr_open   = 0;
    pil_expect.delete();
    dat_expect.delete();
    pwr_expect_sum.delete();
    pwr_expect_count.delete();
    pwr_expect_tag.delete();
    slot_expect.delete();
    in_queue.delete();
  endtask

  initial begin
    finished      = 0;
    errors        = 0;
    cycle         = 0;
    amplitude     = 3000;
    edge_samples  = 1;
    gain_low      = 2;
    gain_high     = 9;
    ready_percent = 90;
    sat_expect    = new[NKR_ANTENNAS];
    sat_seen      = new[NKR_ANTENNAS];
    // Reset falls before the first clock edge, so every flop sees it
    rst_n = 1'b1;
    #0.5;
    rst_n = 1'b0;
    #0.5;
    rng = 32'h8765_4321 ^ (seed * 32'h9E37_79B9) ^ NKR_ANTENNAS;
    foreach (sched[s, y]) sched[s][y] = NKR_CLASS_DATA;
    for (int s = 0; s < 20; s++) begin
      sched[s][0]  = NKR_CLASS_DL;
      sched[s][1]  = NKR_CLASS_NONE;
      sched[s][2]  = NKR_CLASS_PILOT;
      sched[s][9]  = NKR_CLASS_PILOT;
      sched[s][13] = NKR_CLASS_NONE;
    end
    cfg_snap     = '0;
    cfg_gain_ref = '0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Slot with pilots and data, P = 2, full carrier
    set_slot(1, 3, make_snap(16, 4, 2, 4, 0, 273), 5);
    send_symbol(1, 3, 0, 10, 0, 100);
    send_symbol(1, 3, 2, 80, 0, 3275);
    send_symbol(1, 3, 3, 40, 3100, 3275);
    send_symbol(1, 3, 9, 40, 3000, 3275);
    send_symbol(1, 3, 10, 30, 0, 300);
    drain();
    check_counts("pilot and data slot");

    // New slot, new range and P = 4 with odd final bundle: data before the
    // first pilot has no weights
    set_slot(1, 4, make_snap(13, 4, 4, 2, 17, 30), 9);
    send_symbol(1, 4, 1, 10, 200, 400);
    send_symbol(1, 4, 3, 30, 190, 600);
    send_symbol(1, 4, 9, 100, 204, 560);
    send_symbol(1, 4, 11, 40, 400, 560);
    drain();
    check_counts("P4 range edges");

    // P = 1 with all gains below the reference, then above it
    set_slot(1, 5, make_snap(5, 2, 1, 3, 100, 136), 12);
    gain_low  = 0;
    gain_high = 12;
    send_symbol(1, 5, 2, 100, 1190, 2900);
    gain_low  = 8;
    gain_high = 15;
    amplitude = 32767;
    send_symbol(1, 5, 4, 60, 1200, 2831);
    amplitude = 3000;
    gain_low  = 2;
    gain_high = 9;
    drain();
    check_counts("P1 gains and saturation");

    // Framing errors in a data symbol: short, long, out of order, range, and
    // an RE lost to a short RE's padding
    set_slot(2, 0, make_snap(16, 4, 2, 4, 10, 100), 4);
    send_symbol(2, 0, 2, 20, 120, 400);
    send_re(2, 0, 3, 130, 0, NKR_BEATS, 0);
    if (NKR_BEATS > 1) send_re(2, 0, 3, 131, 1, NKR_BEATS - 1, 0);
    send_re(2, 0, 3, 132, 2, NKR_BEATS + 2, 0);
    send_re(2, 0, 3, 140, 0, NKR_BEATS, 0);
    send_re(2, 0, 3, 135, 0, NKR_BEATS, 0);
    send_re(2, 0, 3, 141, 0, NKR_BEATS, 0);
    send_re(2, 0, 3, 5, 0, NKR_BEATS, 0);
    if (NKR_BEATS > 2) send_lost_pair(2, 0, 3, 1200);
    send_re(2, 0, 3, 1300, 0, NKR_BEATS, 0);
    send_re(2, 0, 3, 1301, 0, NKR_BEATS, 0);
    send_symbol(2, 0, 4, 20, 200, 400);
    drain();
    check_counts("framing errors");

    // FIFO overflow: mac stalls through a data symbol
    set_slot(2, 1, make_snap(16, 4, 2, 4, 0, 273), 4);
    send_symbol(2, 1, 2, 10, 0, 100);
    ready_percent = 0;
    allow_drops   = 1;
    send_symbol(2, 1, 3, FIFO_RES + 20, 0, 3275);
    while (in_queue.size() != 0) @(posedge clk);
    repeat (40) @(posedge clk);
    ready_percent = 100;
    drain();
    ready_percent = 90;
    overflow_seen = count_fifo_ovf;
    check_counts("FIFO overflow");
    allow_drops = 0;

    // Reset in mid-traffic, then a beat in the first cycle after reset
    set_slot(2, 2, make_snap(16, 4, 2, 4, 0, 273), 4);
    send_symbol(2, 2, 3, 60, 0, 3275);
    repeat (100) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    // Totals restart with the reset
    foreach (sat_expect[a]) begin
      sat_expect[a] = 0;
      sat_seen[a]   = 0;
    end
    expect_re_in   = 0;
    expect_framing = 0;
    expect_in_sat  = 0;
    count_re_in    = 0;
    count_framing  = 0;
    count_in_sat   = 0;
    count_fifo_ovf = 0;
    dat_dropped    = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    set_slot(2, 3, make_snap(16, 4, 2, 4, 0, 273), 4);
    send_symbol(2, 3, 2, 20, 0, 3275);
    send_symbol(2, 3, 3, 20, 0, 3275);
    send_symbol(2, 3, 4, 1, 0, 3275);
    drain();
    ready_percent   = 100;
    dat_latency_max = 0;
    send_symbol(2, 3, 5, 20, 0, 3275);
    drain();
    check_counts("reset in traffic");

    // Pilot and two data symbols in one burst at line rate, with TVALID high
    // throughout and no sample saturated
    begin
      automatic int framing_before = count_framing;
      automatic int in_sat_before = count_in_sat;
      automatic int starts_before = slot_starts;
      automatic int res = 48;
      automatic int run = (NKR_BEATS >= RE_CYCLES) ? 3 * res * NKR_BEATS : NKR_BEATS;
      set_slot(2, 4, make_snap(16, 4, 2, 4, 40, 4), 4);
      edge_samples = 0;
      gain_low     = 2;
      gain_high    = 6;
      in_run_max   = 0;
      send_burst(2, 4, 2, 480, res);
      send_burst(2, 4, 3, 480, res);
      send_burst(2, 4, 4, 480, res);
      idle(1);
      send_burst(2, 4, 9, 480, res);
      send_burst(2, 4, 10, 480, res);
      drain();
      edge_samples = 1;
      gain_high    = 9;
      if (in_run_max != run) begin
        error($sformatf("longest input burst %0d beats, expected %0d", in_run_max, run));
      end
      if (count_framing != framing_before) begin
        error($sformatf("%0d FRAMING events at line rate", count_framing - framing_before));
      end
      if (count_in_sat != in_sat_before) begin
        error($sformatf("%0d IN_SAT events at line rate", count_in_sat - in_sat_before));
      end
      if (slot_starts != starts_before + 1) begin
        error($sformatf("%0d slot starts at line rate, expected 1", slot_starts - starts_before));
      end
      check_counts("line rate burst");
    end

    // A slot whose schedule differs from the others, then tags outside the
    // table, which must read as no class
    sched[7][2] = NKR_CLASS_DATA;
    sched[7][3] = NKR_CLASS_PILOT;
    sched[7][9] = NKR_CLASS_DATA;
    set_slot(2, 7, make_snap(16, 4, 2, 4, 0, 273), 4);
    send_symbol(2, 7, 2, 10, 0, 3275);
    send_symbol(2, 7, 3, 20, 0, 3275);
    send_symbol(2, 7, 9, 20, 0, 3275);
    send_symbol(2, 7, 14, 10, 0, 3275);
    send_symbol(2, 7, 15, 10, 0, 3275);
    set_slot(2, 22, make_snap(16, 4, 2, 4, 0, 273), 4);
    send_symbol(2, 22, 2, 10, 0, 3275);
    send_symbol(2, 22, 4, 10, 0, 3275);
    drain();
    check_counts("schedule of one slot and tags outside the table");

    // Totals since the reset
    foreach (sat_expect[a]) begin
      if (sat_seen[a] != sat_expect[a]) begin
        error($sformatf("antenna %0d saturated %0d times, expected %0d", a, sat_seen[a],
                        sat_expect[a]));
      end
    end
    if (count_re_in != expect_re_in) error($sformatf("UL_RE_IN %0d, expected %0d", count_re_in,
                                                      expect_re_in));
    if (count_in_sat != expect_in_sat) error($sformatf("IN_SAT %0d, expected %0d", count_in_sat,
                                                        expect_in_sat));
    if (count_framing != expect_framing) begin
      error($sformatf("FRAMING count %0d, expected %0d", count_framing, expect_framing));
    end
    if (count_fifo_ovf != dat_dropped) begin
      error($sformatf("FIFO_OVF count %0d, %0d REs missing", count_fifo_ovf, dat_dropped));
    end
    if (overflow_seen == 0) error("no overflow seen");
    $display("%s: %0d pilot REs, %0d data REs, %0d power reports, %0d symbols, %0d overflows",
             NAME, pil_checked, dat_checked, pwr_checked, sym_starts, overflow_seen);
    $display("%s: %0d REs lost to padding, first beat to pilot output %0d cycles", NAME,
             lost_sent, pil_latency_max);
    $display("%s: %0d slot starts, longest input burst %0d beats", NAME, slot_starts, in_run_max);
    $display("%s: first beat to data output %0d cycles with mac always ready", NAME,
             dat_latency_max);
    finished = 1;
  end

endmodule

// ============================================================================
// Top
// ============================================================================
module tb_ing;

  logic clk;
  int   seed;
  logic finished_64;
  logic finished_16;
  int   errors_64;
  int   errors_16;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  ing_bench #(
      .NKR_ANTENNAS(64),
      .NAME        ("ing64")
  ) u_bench_64 (
      .clk     (clk),
      .seed    (seed),
      .finished(finished_64),
      .errors  (errors_64)
  );

  ing_bench #(
      .NKR_ANTENNAS(16),
      .NAME        ("ing16")
  ) u_bench_16 (
      .clk     (clk),
      .seed    (seed),
      .finished(finished_16),
      .errors  (errors_16)
  );

  initial begin
    #1_000_000;
    $display("FAIL tb_ing: timeout");
    $finish;
  end

  initial begin
    wait (finished_64 === 1'b1 && finished_16 === 1'b1);
    if (errors_64 + errors_16 == 0) begin
      $display("PASS tb_ing");
    end else begin
      $display("FAIL tb_ing: %0d errors", errors_64 + errors_16);
    end
    $finish;
  end

endmodule
