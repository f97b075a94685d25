// ============================================================================
// nkr_build.vh  Sizes derived from the build parameters
// ============================================================================
// Included inside a module that has NKR_ANTENNAS, NKR_LAYERS and NKR_PRBS.

localparam NKR_BEATS = NKR_ANTENNAS / 16;
localparam NKR_BEAT_IDX_W = (NKR_BEATS > 1) ? $clog2(NKR_BEATS) : 1;
localparam NKR_ANT_W = $clog2(NKR_ANTENNAS);
localparam NKR_QUADS = NKR_ANTENNAS / 4;  // 4-row accesses a bundle
localparam NKR_QUAD_IDX_W = $clog2(NKR_QUADS);
localparam NKR_BUNDLES = NKR_PRBS / 2;
localparam NKR_WST_SPARE = 8;
localparam NKR_WST_SLOTS = NKR_BUNDLES + NKR_WST_SPARE;
localparam NKR_WST_SLOT_W = $clog2(NKR_WST_SLOTS);
localparam NKR_WST_GENS = 4;  // live generation contexts
localparam NKR_WST_HOLD_W = 8;  // queued data REs a generation
localparam NKR_ENTRIES = NKR_LAYERS * (NKR_LAYERS + 1) / 2;
localparam NKR_SUBCARRIERS = NKR_PRBS * 12;
localparam NKR_ROW_W = NKR_LAYERS * 36;  // one antenna row of words
localparam NKR_QUAD_W = 4 * NKR_ROW_W;  // one weight-store access
localparam NKR_GB_BEATS = (2 * NKR_ENTRIES + 4) / 5;
localparam NKR_IB_FIELD_BEATS = (NKR_LAYERS + 2) / 3;
localparam NKR_IB_ROW_BEATS = (NKR_LAYERS + 5) / 6;
localparam NKR_IB_BEATS = NKR_IB_FIELD_BEATS + NKR_LAYERS * NKR_IB_ROW_BEATS;
localparam NKR_META_W = NKR_MT_LAYER_W * NKR_LAYERS + 32;
localparam NKR_MT_NOISE_LSB = NKR_MT_LAYER_W * NKR_LAYERS;
localparam NKR_MT_FLAGS_LSB = NKR_MT_LAYER_W * NKR_LAYERS + 16;

// Cycles from the last beat of a bundle's last pilot RE to che_done: ing's
// pilot path, then che's closing, finalizer read-out and residual tree.
localparam NKR_ING_PIL_LAT = 7;
localparam NKR_CHE_DONE_LAT = 2 * NKR_QUADS + $clog2(2 * NKR_LAYERS) + 21;
localparam NKR_PIL_DONE_LAT = NKR_ING_PIL_LAT + NKR_CHE_DONE_LAT;
