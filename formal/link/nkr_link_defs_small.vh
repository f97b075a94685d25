// ============================================================================
// nkr_link_defs_small.vh  Small tree port sizes and timers for proofs
// ============================================================================

// Keep the values in columns.
// verilog_format: off

// ============================================================================
// Wire and sizes
// ============================================================================

localparam integer NKR_LINK_DATA_W        = 256;
localparam integer NKR_LINK_SEQ_W         = 8;
localparam integer NKR_LINK_EPOCH_W       = 8;
localparam integer NKR_LINK_CRED_W        = 8;
localparam integer NKR_LINK_LEN_W         = 4;
localparam integer NKR_LINK_CRC_W         = 32;
localparam integer NKR_LINK_VCS           = 2;

localparam integer NKR_LINK_PAYLOAD_MAX   = 2;
localparam integer NKR_LINK_FRAME_MAX     = 16;
localparam integer NKR_LINK_SLOT_BEATS    = 16;
localparam integer NKR_LINK_REPLAY_BEATS  = 32;
localparam integer NKR_LINK_REPLAY_SLOTS  = 2;
localparam integer NKR_LINK_RX_BEATS      = 32;
localparam integer NKR_LINK_WINDOW_MAX    = 2;
localparam integer NKR_LINK_CREDITS       = 2;
localparam integer NKR_LINK_STAGE_BEATS   = 4;
localparam integer NKR_LINK_STAGE_FRAMES  = 2;
localparam integer NKR_LINK_SEQ_HALF      = 128;

// ============================================================================
// Beat fields, common to headers and control beats
// ============================================================================

localparam integer NKR_LINK_TYPE_LSB      = 0;
localparam integer NKR_LINK_TYPE_W        = 4;
localparam integer NKR_LINK_SRC_V_BIT     = 4;
localparam integer NKR_LINK_DST_V_BIT     = 5;
localparam integer NKR_LINK_SRC_LSB       = 8;
localparam integer NKR_LINK_DST_LSB       = 16;
localparam integer NKR_LINK_ACK_LSB       = 24;
localparam integer NKR_LINK_LIMIT0_LSB    = 32;
localparam integer NKR_LINK_LIMIT1_LSB    = 40;

// ============================================================================
// Frame header fields
// ============================================================================

localparam integer NKR_LINK_SEQ_LSB       = 48;
localparam integer NKR_LINK_VC_BIT        = 56;
localparam integer NKR_LINK_START_BIT     = 57;
localparam integer NKR_LINK_LEN_LSB       = 60;
localparam integer NKR_LINK_LAST_LSB      = 64;
localparam integer NKR_LINK_LAST_W        = 15;
localparam integer NKR_LINK_CRC_LSB       = 224;

// ============================================================================
// Beat types
// ============================================================================

localparam [3:0] NKR_LINK_T_FRAME         = 4'h1;
localparam [3:0] NKR_LINK_T_HELLO         = 4'h8;
localparam [3:0] NKR_LINK_T_INIT          = 4'h9;
localparam [3:0] NKR_LINK_T_INIT_ACK      = 4'hA;
localparam [3:0] NKR_LINK_T_STATUS        = 4'hB;
localparam [3:0] NKR_LINK_T_NACK          = 4'hC;

// ============================================================================
// Virtual channels
// ============================================================================

localparam integer NKR_LINK_VC_GRAM       = 0;
localparam integer NKR_LINK_VC_DET        = 1;
localparam integer NKR_LINK_VC_INV        = 0;
localparam integer NKR_LINK_VC_DL         = 1;

// ============================================================================
// Port states
// ============================================================================

localparam [1:0] NKR_LINK_S_QUIET         = 2'd0;
localparam [1:0] NKR_LINK_S_LISTEN        = 2'd1;
localparam [1:0] NKR_LINK_S_SYNC          = 2'd2;
localparam [1:0] NKR_LINK_S_UP            = 2'd3;

// ============================================================================
// CRC-32
// ============================================================================

localparam [31:0] NKR_LINK_CRC_POLY       = 32'h04C1_1DB7;
localparam [31:0] NKR_LINK_CRC_INIT       = 32'hFFFF_FFFF;
localparam integer NKR_LINK_CRC_GROUPS    = 8;
localparam integer NKR_LINK_CRC_STAGES    = 3;

// ============================================================================
// Timers in core cycles
// ============================================================================

localparam integer NKR_LINK_QUIET_CYC     = 32;
localparam integer NKR_LINK_HELLO_CYC     = 4;
localparam integer NKR_LINK_INIT_CYC      = 4;
localparam integer NKR_LINK_STATUS_CYC    = 4;
localparam integer NKR_LINK_REPLAY_CYC    = 32;
localparam integer NKR_LINK_DOWN_CYC      = 128;
localparam integer NKR_LINK_FLUSH_CYC     = 3;
localparam integer NKR_LINK_TIMER_W       = 13;

// verilog_format: on
