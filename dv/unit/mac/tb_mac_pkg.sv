// ============================================================================
// tb_mac_pkg.sv  Array models, bundle table and random numbers
// ============================================================================

package tb_mac_pkg;

  // ==========================================================================
  // Sizes and codes (restated from the shared headers)
  // ==========================================================================
  localparam int LANES = 16;
  localparam int WORD_W = 36;
  localparam int EST_W = 18;
  localparam int EST_MAX = 131071;
  localparam int MU_W = 20;
  localparam int MU_CW = 40;
  localparam int MU_MAX = 524287;
  localparam int PART_W = 24;
  localparam int SUM_W = 41;
  localparam int MT_LAYER_W = 70;
  localparam int MAX_ANT = 128;
  localparam int MAX_LAYERS = 16;
  localparam int META_MAX_W = MT_LAYER_W * MAX_LAYERS + 32;

  localparam int LD_OK = 0;
  localparam int LD_WAIT = 1;
  localparam int LD_INVALID = 2;
  localparam int LD_MISMATCH = 3;

  localparam int FL_NO_WEIGHTS = 0;
  localparam int FL_INVALID = 1;
  localparam int FL_GEN_MISM = 2;
  localparam int FL_FRAMING = 3;
  localparam int FL_IN_SAT = 4;
  localparam int FL_ILL_COND = 5;
  localparam int FL_NEAR_SING = 6;
  localparam int FL_EST_SAT = 8;
  localparam int FL_WEIGHT_SAT = 9;
  localparam int FL_RANGE = 11;

  localparam int BF_INVALID = 0;
  localparam int BF_EST_SAT = 2;
  localparam int BF_ILL_COND = 3;
  localparam int BF_NEAR_SING = 4;
  localparam int BF_WEIGHT_SAT = 5;

  // ==========================================================================
  // Random numbers (xorshift32 on a fixed seed)
  // ==========================================================================
  int unsigned rng_state = 32'h1234_5678;

  function automatic void rng_seed(int unsigned seed);
    rng_state = seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
    if (rng_state == 0) rng_state = 1;
    repeat (8) void'(rng_next());
  endfunction

  function automatic int unsigned rng_next();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // Uniform in [lo, hi]
  function automatic int rng_range(int lo, int hi);
    longint span = longint'(hi) - longint'(lo) + 1;
    return int'(longint'(lo) + longint'(rng_next()) % span);
  endfunction

  function automatic bit rng_chance(int percent);
    return rng_range(0, 99) < percent;
  endfunction

  // 18-bit value, with the extremes drawn more often than uniform
  function automatic int rng_w18(bit allow_min);
    int pick = rng_range(0, 19);
    if (pick == 0) return EST_MAX;
    if (pick == 1) return allow_min ? -131072 : -EST_MAX;
    if (pick == 2) return 0;
    return rng_range(-EST_MAX, EST_MAX);
  endfunction

  // 20-bit mu, with the extremes drawn more often than uniform
  function automatic int rng_w20(bit allow_min);
    int pick = rng_range(0, 19);
    if (pick == 0) return MU_MAX;
    if (pick == 1) return -MU_MAX;
    if (pick == 2) return 0;
    if (pick == 3) return allow_min ? -MU_MAX - 1 : rng_range(-EST_MAX, EST_MAX);
    return rng_range(-MU_MAX, MU_MAX);
  endfunction

  function automatic int rng_s16();
    int pick = rng_range(0, 19);
    if (pick == 0) return 32767;
    if (pick == 1) return -32768;
    return rng_range(-32768, 32767);
  endfunction

  // ==========================================================================
  // Arithmetic of the architecture, written from its equations
  // ==========================================================================
  // rnd(x, s) = (x + 2^(s-1)) >> s, arithmetic, with rnd(x, 0) = x
  // Every sum here is below 2^45 in magnitude, so any s of 62 or more
  // rounds to zero.
  function automatic longint rnd(longint x, int s);
    if (s == 0) return x;
    if (s >= 62) return 0;
    return (x + (longint'(1) <<< (s - 1))) >>> s;
  endfunction

  function automatic longint sat18(longint x, output bit clamped);
    longint limit = longint'(EST_MAX);
    clamped = 1'b0;
    if (x > limit) begin
      clamped = 1'b1;
      return limit;
    end
    if (x < -limit) begin
      clamped = 1'b1;
      return -limit;
    end
    return x;
  endfunction

  function automatic int sext(longint value, int bits);
    longint m = value & ((longint'(1) <<< bits) - 1);
    if (m >= (longint'(1) <<< (bits - 1))) m = m - (longint'(1) <<< bits);
    return int'(m);
  endfunction

  function automatic logic [WORD_W-1:0] word(int re, int im);
    logic [EST_W-1:0] r = re[EST_W-1:0];
    logic [EST_W-1:0] i = im[EST_W-1:0];
    return {i, r};
  endfunction

  function automatic logic [MU_CW-1:0] mu_word(int re, int im);
    logic [MU_W-1:0] r = re[MU_W-1:0];
    logic [MU_W-1:0] i = im[MU_W-1:0];
    return {i, r};
  endfunction

  // ==========================================================================
  // Bundle table
  // ==========================================================================
  class bundle_c;
    int gen;
    int bundle;
    int status;
    int delay;
    int layers;
    int ants;
    int wre[][];
    int wim[][];
    int wsh[];
    logic [META_MAX_W-1:0] meta;
    int loads;

    function new(int gen_in, int bundle_in, int layers_in, int ants_in);
      gen    = gen_in;
      bundle = bundle_in;
      layers = layers_in;
      ants   = ants_in;
      status = LD_OK;
      delay  = 0;
      loads  = 0;
      wre    = new[layers];
      wim    = new[layers];
      wsh    = new[layers];
      meta   = '0;
      foreach (wre[l]) begin
        wre[l] = new[ants];
        wim[l] = new[ants];
      end
    endfunction

    function void randomize_weights(int wsh_lo, int wsh_hi);
      for (int l = 0; l < layers; l++) begin
        for (int a = 0; a < ants; a++) begin
          wre[l][a] = rng_w18(1'b0);
          wim[l][a] = rng_w18(1'b0);
        end
        wsh[l] = rng_chance(5) ? (rng_chance(50) ? 0 : 63) : rng_range(wsh_lo, wsh_hi);
      end
      meta = '0;
      for (int l = 0; l < layers; l++) begin
        meta[l*MT_LAYER_W+:6] = wsh[l][5:0];
        meta[l*MT_LAYER_W+6+:24] = 24'(rng_next());
        meta[l*MT_LAYER_W+30+:24] = 24'(rng_next());
        meta[l*MT_LAYER_W+54+:16] = 16'(rng_next());
      end
      meta[layers*MT_LAYER_W+:16] = 16'(rng_next());
      meta[layers*MT_LAYER_W+16+:16] = 16'(rng_next()) & 16'h013C;
    endfunction

    function logic [15:0] bundle_flags();
      return meta[layers*MT_LAYER_W+16+:16];
    endfunction

    // Quad q of antennas base + 4q .. base + 4q + 3, row r at [r*layers*36]
    function logic [4*MAX_LAYERS*WORD_W-1:0] quad(int q, int base);
      logic [4*MAX_LAYERS*WORD_W-1:0] data = '0;
      for (int r = 0; r < 4; r++) begin
        for (int l = 0; l < layers; l++) begin
          data[(r*layers+l)*WORD_W+:WORD_W] = word(wre[l][base+4*q+r], wim[l][base+4*q+r]);
        end
      end
      return data;
    endfunction
  endclass

  bundle_c bundles[int];

  function automatic int bundle_key(int gen, int bundle);
    return (gen << 8) | (bundle & 255);
  endfunction

  // ==========================================================================
  // RE records
  // ==========================================================================
  class re_c;
    int gen;
    int bundle;
    logic [30:0] tag;
    logic [15:0] flags;
    logic [15:0] beat_flags[];
    int ants;
    int yre[];
    int yim[];
    int gap;
    longint accept_cycle;

    function new(int ants_in);
      ants = ants_in;
      yre = new[ants];
      yim = new[ants];
      beat_flags = new[(ants + 15) / 16];
      foreach (beat_flags[b]) beat_flags[b] = '0;
    endfunction

    function void randomize_samples();
      for (int a = 0; a < ants; a++) begin
        yre[a] = rng_s16();
        yim[a] = rng_s16();
      end
    endfunction

    function logic [511:0] beat_data(int beat, int base);
      logic [511:0] data;
      for (int i = 0; i < LANES; i++) begin
        data[32*i+:16]    = yre[base+16*beat+i][15:0];
        data[32*i+16+:16] = yim[base+16*beat+i][15:0];
      end
      return data;
    endfunction
  endclass

  // ==========================================================================
  // Detection model (architecture 3.6)
  // ==========================================================================
  // P_l = sum over beats of (rnd(s_lb, wsh_l) mod 2^24), modulo 2^24, with
  // antennas [base, base + ants) of the bundle and of the RE
  function automatic void model_detect(bundle_c b, re_c r, int base, int ants, int layers,
                                       output int part_re[], output int part_im[]);
    part_re = new[layers];
    part_im = new[layers];
    for (int l = 0; l < layers; l++) begin
      longint acc_re = 0;
      longint acc_im = 0;
      for (int beat = 0; beat < ants / 16; beat++) begin
        longint s_re = 0;
        longint s_im = 0;
        for (int i = 0; i < LANES; i++) begin
          int a = base + 16 * beat + i;
          s_re += longint'(b.wre[l][a]) * r.yre[a] - longint'(b.wim[l][a]) * r.yim[a];
          s_im += longint'(b.wre[l][a]) * r.yim[a] + longint'(b.wim[l][a]) * r.yre[a];
        end
        acc_re = (acc_re + rnd(s_re, b.wsh[l])) & 64'hFF_FFFF;
        acc_im = (acc_im + rnd(s_im, b.wsh[l])) & 64'hFF_FFFF;
      end
      part_re[l] = int'(acc_re);
      part_im[l] = int'(acc_im);
    end
  endfunction

  // ==========================================================================
  // Weight generation model (architecture 3.5), u given after the pre-shift
  // ==========================================================================
  function automatic void model_column(int mu_re[][], int mu_im[][], int gsh[], int u_re[],
                                       int u_im[], int layers, output int a_re[], output int a_im[],
                                       output bit sat[]);
    a_re = new[layers];
    a_im = new[layers];
    sat  = new[layers];
    for (int l = 0; l < layers; l++) begin
      longint t_re = 0;
      longint t_im = 0;
      bit c_re;
      bit c_im;
      for (int j = 0; j < layers; j++) begin
        t_re += longint'(mu_re[l][j]) * u_re[j] - longint'(mu_im[l][j]) * u_im[j];
        t_im += longint'(mu_re[l][j]) * u_im[j] + longint'(mu_im[l][j]) * u_re[j];
      end
      a_re[l] = int'(sat18(rnd(t_re, gsh[l]), c_re));
      a_im[l] = int'(sat18(rnd(t_im, gsh[l]), c_im));
      sat[l]  = c_re || c_im;
    end
  endfunction

  // Pre-shift of wgen: u = sat_18(conj(h) << c)
  function automatic void model_preshift(int h_re, int h_im, int c, output int u_re,
                                         output int u_im, output bit clamped);
    bit c1;
    bit c2;
    u_re = int'(sat18(longint'(h_re) <<< c, c1));
    u_im = int'(sat18(-(longint'(h_im) <<< c), c2));
    clamped = c1 || c2;
  endfunction

endpackage
