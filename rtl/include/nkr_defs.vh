// ============================================================================
// nkr_defs.vh  Shared widths, fields, codes and register map
// ============================================================================
// Included inside a module body. Values that depend on the build parameters
// live in nkr_build.vh.

// ----------------------------------------------------------------------------
// Samples, words and arithmetic widths
// ----------------------------------------------------------------------------
localparam NKR_LANES = 16;  // antennas per beat, array lanes
localparam NKR_MAX_LAYERS = 16;
localparam NKR_SAMPLE_W = 16;  // input and output I or Q
localparam NKR_CSAMPLE_W = 32;  // {Q, I}
localparam NKR_BEAT_W = 512;  // AXI-S data beat
localparam NKR_SAMPLE_MAX = 32767;
localparam NKR_PILOT_W = 16;  // pilot value I or Q, Q1.14
localparam NKR_PILOT_FRAC = 14;
localparam NKR_Z_W = 19;  // despread input z' I or Q
localparam NKR_Z_FRAC = 2;  // z' LSB is 1/4 input LSB
localparam NKR_EST_W = 18;  // estimate and weight mantissa I or Q
localparam NKR_EST_MAX = 131071;
localparam NKR_WORD_W = 36;  // {Q, I} estimate or weight word
localparam NKR_GRAM_W = 44;  // Gram entry I or Q
localparam NKR_GRAM_CW = 88;  // {Q, I}
localparam NKR_PART_W = 24;  // detector partial I or Q
localparam NKR_PART_CW = 48;  // {Q, I}
localparam NKR_PART_FRAC = 18;  // partial LSB is 2^-18 symbol
localparam NKR_RESID_W = 54;  // signed, holds a 4-chip tree of 128 antennas
localparam NKR_DOF_W = 16;
localparam NKR_RECIP_N_W = 24;  // fraction bits of round(2^24/n), one more for n = 1
localparam NKR_RECIP_N_MAX = 84;  // largest L*n_g

// ----------------------------------------------------------------------------
// Unsigned float UF16 {exp[15:11], mant[10:0]}
// ----------------------------------------------------------------------------
// value = (2048 + mant) / 2048 * 2^(exp - bias) for exp > 0
// value = mant / 2048 * 2^(1 - bias)             for exp = 0
localparam NKR_UF16_W = 16;
localparam NKR_UF16_MANT_W = 11;
localparam NKR_UF16_EXP_W = 5;
localparam NKR_NOISE_BIAS = 0;  // noise in input LSB^2
localparam NKR_SINR_BIAS = 15;  // linear SINR

// Bias reciprocal and DL normalization {exp[23:18], mant[17:0]}
// value = mant * 2^-exp, mant normalized to [2^17, 2^18) unless zero
localparam NKR_SCALE_W = 24;
localparam NKR_SCALE_MANT_W = 18;
localparam NKR_SCALE_EXP_W = 6;

// ----------------------------------------------------------------------------
// Symbol tag {sc[30:19], sfn[18:9], slot[8:4], symbol[3:0]}
// ----------------------------------------------------------------------------
localparam NKR_SYM_W = 4;
localparam NKR_SLOT_W = 5;
localparam NKR_SFN_W = 10;
localparam NKR_SC_W = 12;
localparam NKR_GEN_W = 19;  // {sfn, slot, symbol} of a pilot
localparam NKR_TAG_W = 31;  // {sc, sfn, slot, symbol}
localparam NKR_TAG_SYM_LSB = 0;
localparam NKR_TAG_SLOT_LSB = 4;
localparam NKR_TAG_SFN_LSB = 9;
localparam NKR_TAG_SC_LSB = 19;
localparam NKR_SLOTS = 20;  // 30 kHz, 10 ms frame
localparam NKR_SYMBOLS = 14;
localparam NKR_SC_PER_PRB = 12;
localparam NKR_PRB_W = 9;
localparam NKR_BUNDLE_W = 8;

// ----------------------------------------------------------------------------
// UL input TUSER (96 bits)
// ----------------------------------------------------------------------------
localparam NKR_UL_IN_USER_W = 96;
localparam NKR_UIN_TAG_LSB = 0;  // [30:0] tag
localparam NKR_UIN_GAIN_LSB = 32;  // lane i exponent at [35+4i:32+4i]
localparam NKR_GAIN_W = 4;

// ----------------------------------------------------------------------------
// UL output TUSER (324 bits)
// ----------------------------------------------------------------------------
localparam NKR_UL_OUT_USER_W = 324;
localparam NKR_UOUT_TAG_LSB = 0;  // [30:0] tag
localparam NKR_UOUT_EXP_LSB = 32;  // [35:32] block exponent
localparam NKR_UOUT_EXP_W = 4;
localparam NKR_UOUT_FLAG_LSB = 36;  // [51:36] flags
localparam NKR_FLAG_W = 16;
localparam NKR_UOUT_NOISE_LSB = 52;  // [67:52] noise UF16
localparam NKR_UOUT_SINR_LSB = 68;  // layer l at [83+16l:68+16l]

// RE flags, UL output and internal RE sideband
localparam NKR_FL_NO_WEIGHTS = 0;  // no pilot of its own slot before it
localparam NKR_FL_INVALID = 1;  // bundle invalid or timed out
localparam NKR_FL_GEN_MISM = 2;  // bundle no longer holds its generation
localparam NKR_FL_FRAMING = 3;  // short, long or out-of-order RE
localparam NKR_FL_IN_SAT = 4;  // an input sample saturated
localparam NKR_FL_ILL_COND = 5;  // ZF pivot clamped in the bundle
localparam NKR_FL_NEAR_SING = 6;  // MMSE pivot near singular
localparam NKR_FL_MERGE_TO = 7;  // a child partial timed out
localparam NKR_FL_EST_SAT = 8;  // an estimate saturated in the bundle
localparam NKR_FL_WEIGHT_SAT = 9;  // a weight saturated in the bundle
localparam NKR_FL_OUT_SAT = 10;  // output mantissa saturated
localparam NKR_FL_RANGE = 11;  // subcarrier outside the active range

// ----------------------------------------------------------------------------
// DL streams
// ----------------------------------------------------------------------------
localparam NKR_DL_IN_USER_W = 32;  // [30:0] tag
localparam NKR_DL_OUT_USER_W = 48;  // [30:0] tag, [39:32] flags
localparam NKR_DOUT_FLAG_LSB = 32;
localparam NKR_DL_FLAG_W = 8;

// ----------------------------------------------------------------------------
// Symbol classes, slot schedule table entries
// ----------------------------------------------------------------------------
localparam NKR_CLASS_W = 2;
localparam NKR_CLASS_NONE = 2'd0;
localparam NKR_CLASS_DATA = 2'd1;
localparam NKR_CLASS_PILOT = 2'd2;
localparam NKR_CLASS_DL = 2'd3;

// ----------------------------------------------------------------------------
// Configuration snapshot {id, prb_count, prb_first, zf, F, P, L, K}
// ----------------------------------------------------------------------------
localparam NKR_K_W = 5;  // 1..16
localparam NKR_SNAP_W = 44;
localparam NKR_SNAP_K_LSB = 0;  // [4:0]   layer count K
localparam NKR_SNAP_L_LSB = 5;  // [7:5]   cover length 2 or 4
localparam NKR_SNAP_P_LSB = 8;  // [10:8]  bundle PRBs 1, 2 or 4
localparam NKR_SNAP_F_LSB = 11;  // [13:11] estimate scale F 1..6
localparam NKR_SNAP_ZF_LSB = 14;  // [14]    1 for ZF
localparam NKR_SNAP_FIRST_LSB = 15;  // [23:15] first active PRB
localparam NKR_SNAP_COUNT_LSB = 24;  // [32:24] active PRB count
localparam NKR_SNAP_ID_LSB = 33;  // [40:33] configuration id
localparam NKR_SNAP_ID_W = 8;

// ----------------------------------------------------------------------------
// Gram and inverse beat streams (256-bit beats)
// ----------------------------------------------------------------------------
localparam NKR_TREE_W = 256;
// Tag beat, first beat of a Gram or inverse bundle
localparam NKR_BT_GEN_LSB = 0;  // [18:0]  generation
localparam NKR_BT_BUNDLE_LSB = 19;  // [26:19] bundle
localparam NKR_BT_SNAP_LSB = 27;  // [70:27] snapshot
localparam NKR_BT_FLAGS_LSB = 71;  // [86:71] bundle flags (NKR_BF_*)
localparam NKR_BT_RESID_LSB = 87;  // [140:87]  Gram: residual energy
localparam NKR_BT_DOF_LSB = 141;  // [156:141] Gram: degrees of freedom
localparam NKR_BT_NOISE_LSB = 87;  // [102:87]  inverse: noise UF16
// Gram body, five 44-bit scalars a beat at [44i+43:44i], scalar 2n is
// Re G_n and 2n+1 is Im G_n, n counting the upper triangle row by row
localparam NKR_GB_PER_BEAT = 5;
// Inverse body: field beats first, three rows a beat at [85r+84:85r], then
// the rows of mu, six 40-bit words {Q, I} a beat at [40w+39:40w]
localparam NKR_IB_FIELDS = 3;
localparam NKR_IB_FIELD_W = 85;
localparam NKR_IB_WORDS = 6;
localparam NKR_MU_W = 20;  // mu mantissa I or Q
localparam NKR_MU_CW = 40;
localparam NKR_IR_CSH_LSB = 0;  // [4:0]   estimate column shift c_l
localparam NKR_IR_CSH_W = 5;
localparam NKR_IR_GSH_LSB = 5;  // [11:5]  weight-gen right shift
localparam NKR_IR_GSH_W = 7;
localparam NKR_IR_WSH_LSB = 12;  // [17:12] detection right shift
localparam NKR_IR_WSH_W = 6;
localparam NKR_IR_BETA_LSB = 18;  // [41:18] DL normalization
localparam NKR_IR_BIAS_LSB = 42;  // [65:42] bias reciprocal 1/mu
localparam NKR_IR_SINR_LSB = 66;  // [81:66] SINR UF16

// Bundle flags
localparam NKR_BF_W = 16;
localparam NKR_BF_INVALID = 0;  // never use this bundle's weights
localparam NKR_BF_INCOMPLETE = 1;  // a child's Gram missing
localparam NKR_BF_EST_SAT = 2;
localparam NKR_BF_ILL_COND = 3;
localparam NKR_BF_NEAR_SING = 4;
localparam NKR_BF_WEIGHT_SAT = 5;
localparam NKR_BF_NO_SLOT = 6;  // weight store had no free slot
localparam NKR_BF_TIMEOUT = 7;
localparam NKR_BF_CFG_MISM = 8;  // a child's configuration id differs

// ----------------------------------------------------------------------------
// Weight-store load responses
// ----------------------------------------------------------------------------
localparam NKR_LD_W = 2;
localparam NKR_LD_OK = 2'd0;
localparam NKR_LD_WAIT = 2'd1;  // generation in progress, ask again
localparam NKR_LD_INVALID = 2'd2;
localparam NKR_LD_MISMATCH = 2'd3;  // unknown or overwritten generation

// ----------------------------------------------------------------------------
// Error and interrupt bits (ERR, IRQ_EN)
// ----------------------------------------------------------------------------
localparam NKR_ERR_W = 32;
localparam NKR_ERR_FRAMING = 0;
localparam NKR_ERR_IN_SAT = 1;
localparam NKR_ERR_EST_SAT = 2;
localparam NKR_ERR_CFG_ILLEGAL = 3;
localparam NKR_ERR_NO_SLOT = 4;
localparam NKR_ERR_BUNDLE_TO = 5;
localparam NKR_ERR_CHILD_TO = 6;
localparam NKR_ERR_STALE = 7;
localparam NKR_ERR_MERGE_TO = 8;
localparam NKR_ERR_ZF_ILL = 9;
localparam NKR_ERR_MMSE_SING = 10;
localparam NKR_ERR_WEIGHT_SAT = 11;
localparam NKR_ERR_GEN_MISM = 12;
localparam NKR_ERR_LINK_CRC = 13;
localparam NKR_ERR_REPLAY = 14;
localparam NKR_ERR_LINK_DOWN = 15;
localparam NKR_ERR_UL_OVF = 16;
localparam NKR_ERR_FIFO_OVF = 17;
localparam NKR_ERR_DL_SAT = 18;
localparam NKR_ERR_NO_WEIGHTS = 19;
localparam NKR_ERR_COMMIT = 20;  // event, not an error
localparam NKR_ERR_CFG_MISM = 21;
localparam NKR_ERR_CFG_LATE = 22;  // COMMIT named the slot in progress
localparam NKR_ERR_PILOT_UNSET = 23;  // pilot entry not written since reset
localparam NKR_ERR_STALE_EPOCH = 24;  // tree frame of another link session
localparam NKR_ERR_USED = 25;

// ----------------------------------------------------------------------------
// Event counters (one source unit each)
// ----------------------------------------------------------------------------
localparam NKR_CNT_W = 16;  // counter pulses from the units
localparam NKR_CNT_UL_RE_IN = 0;
localparam NKR_CNT_UL_RE_OUT = 1;
localparam NKR_CNT_UL_RE_FLAG = 2;
localparam NKR_CNT_BUNDLE_OK = 3;
localparam NKR_CNT_BUNDLE_BAD = 4;
localparam NKR_CNT_EST_SAT = 5;
localparam NKR_CNT_WEIGHT_SAT = 6;
localparam NKR_CNT_STALE = 7;
localparam NKR_CNT_UL_OVF = 8;
localparam NKR_CNT_CRC = 9;
localparam NKR_CNT_REPLAY = 10;
localparam NKR_CNT_DL_RE_IN = 11;
localparam NKR_CNT_DL_RE_OUT = 12;
localparam NKR_CNT_FRAMING = 13;
localparam NKR_CNT_FIFO_OVF = 14;
localparam NKR_CNT_DL_SAT = 15;
localparam NKR_CNT_STALE_EPOCH = 16;  // counted in seq from lnk_stale_epoch
localparam NKR_CNT_REGS = 17;  // number of counter registers

// ----------------------------------------------------------------------------
// APB register map (byte addresses)
// ----------------------------------------------------------------------------
localparam NKR_APB_ADDR_W = 16;
localparam NKR_REG_ID = 16'h0000;  // RO
localparam NKR_REG_BUILD = 16'h0004;  // RO
localparam NKR_REG_ROLE = 16'h0008;  // RW
localparam NKR_REG_CFG_LAYERS = 16'h0010;  // shadowed
localparam NKR_REG_CFG_PRB = 16'h0014;  // shadowed
localparam NKR_REG_CFG_BUNDLE = 16'h0018;  // shadowed
localparam NKR_REG_CFG_GAIN = 16'h001C;  // shadowed
localparam NKR_REG_CFG_FLOOR = 16'h0020;  // shadowed
localparam NKR_REG_CFG_ZF_TH = 16'h0024;  // shadowed
localparam NKR_REG_CFG_MM_TH = 16'h0028;  // shadowed
localparam NKR_REG_CFG_ID = 16'h002C;  // shadowed
localparam NKR_REG_CFG_BTO = 16'h0030;  // shadowed
localparam NKR_REG_CFG_CTO = 16'h0034;  // shadowed
localparam NKR_REG_CFG_MTO = 16'h0038;  // shadowed
localparam NKR_REG_COMMIT = 16'h003C;  // RW
localparam NKR_REG_STATUS = 16'h0040;  // RO
localparam NKR_REG_ERR = 16'h0044;  // W1C
localparam NKR_REG_IRQ_EN = 16'h0048;  // RW
localparam NKR_REG_IRQ_STATUS = 16'h004C;  // RO
localparam NKR_REG_PWR_SYM = 16'h0050;  // RO, read latches the meter
localparam NKR_REG_PWR_LO = 16'h0054;  // RO
localparam NKR_REG_PWR_HI = 16'h0058;  // RO
localparam NKR_REG_PWR_COUNT = 16'h005C;  // RO
localparam NKR_REG_CNT_BASE = 16'h0080;  // RO, counter n at +4n
localparam NKR_REG_ACTIVE_OFS = 16'h0100;  // RO copy of the active set
localparam NKR_REG_SCHED_BASE = 16'h0400;  // slot s at +4s, s < 20
localparam NKR_REG_SAT_BASE = 16'h0800;  // antenna a at +4a
localparam NKR_REG_DL_SAT_BASE = 16'h0C00;  // antenna a at +4a
localparam NKR_REG_PILOT_BASE = 16'h4000;  // subcarrier k at +4k
localparam NKR_REG_CAL_BASE = 16'h8000;  // antenna a at +4a
localparam NKR_ID_VALUE = 32'h4E4B_5231;

// ROLE fields
localparam NKR_ROLE_ROOT = 0;
localparam NKR_ROLE_PARENT_EN = 1;
localparam NKR_ROLE_CHILD0_EN = 2;
localparam NKR_ROLE_CHILD1_EN = 3;
localparam NKR_ROLE_UL_EN = 8;
localparam NKR_ROLE_DL_EN = 9;

// COMMIT fields: [9:0] target sfn, [14:10] target slot, [31] armed
localparam NKR_COMMIT_ARM = 31;

// Reset values of the active configuration
localparam NKR_RST_LAYERS = 5'd16;
localparam NKR_RST_PRB_FIRST = 9'd0;
localparam NKR_RST_PRB_COUNT = 9'd273;
localparam NKR_RST_P = 3'd2;
localparam NKR_RST_L = 3'd4;
localparam NKR_RST_F = 3'd4;
localparam NKR_RST_GAIN_REF = 4'd0;
localparam NKR_RST_FLOOR = 16'h0400;  // 1.0 input LSB^2
localparam NKR_RST_ZF_TH = 16'h0010;  // 2^-12 of the normalized pivot
localparam NKR_RST_MM_TH = 16'h4000;  // 64.0 times sigma^2
localparam NKR_RST_TIMEOUT = 16'd4096;

// ----------------------------------------------------------------------------
// Weight-store slot metadata, layer l at [70l+69:70l], then bundle fields
// ----------------------------------------------------------------------------
localparam NKR_MT_LAYER_W = 70;
localparam NKR_MT_WSH_LSB = 0;  // [5:0]   detection right shift
localparam NKR_MT_BETA_LSB = 6;  // [29:6]  DL normalization
localparam NKR_MT_BIAS_LSB = 30;  // [53:30] bias reciprocal
localparam NKR_MT_SINR_LSB = 54;  // [69:54] SINR UF16
// bundle fields follow the layers: noise UF16, then bundle flags
localparam NKR_WST_RD_LAT = 2;  // grant to data, every read client
