// Bluefish-MCD shared definitions
//
// Included inside a module body. Not every module uses every name.
/* verilator lint_off UNUSEDPARAM */

// Time base
localparam integer BMCD_SLOTS = 64;
localparam integer BMCD_SLOT_W = 6;
localparam integer BMCD_TICK_CYCLES = 40;
localparam integer BMCD_PHASE_W = 6;
localparam integer BMCD_UNIT_CYCLES = 320;
localparam integer BMCD_UNIT_TICKS = 8;
localparam integer BMCD_TICK_POINT = 31;
localparam integer BMCD_FRAME_W = 8;
localparam integer BMCD_TICK_W = 18;
localparam integer BMCD_TAG_W = BMCD_FRAME_W + BMCD_TICK_W;
localparam integer BMCD_TS_W = 5;
localparam integer BMCD_LTS_W = 10;
localparam integer BMCD_LTS_MIN = 19;
localparam integer BMCD_SHIFT_STATES = 8;
localparam integer BMCD_ISSUE_OFFSET = 1;
localparam integer BMCD_MONITOR_TAIL = 8;

// Tag fields, tag = {frame, tick}
localparam integer BMCD_TAG_TICK_LSB = 0;
localparam integer BMCD_TAG_FRAME_LSB = BMCD_TICK_W;

// Sample widths
localparam integer BMCD_ADC_W = 10;
localparam integer BMCD_IN_W = 12;
localparam integer BMCD_COEF_W = 16;
localparam integer BMCD_PROTO_TAPS = 1024;
localparam integer BMCD_BRANCHES = 64;
localparam integer BMCD_BRANCH_TAPS = 16;
localparam integer BMCD_PFB_ACC_W = 32;
localparam integer BMCD_PFB_W = 18;
localparam integer BMCD_PFB_SHIFT = 10;
localparam integer BMCD_FFT_W = 18;
localparam integer BMCD_FFT_POINTS = 64;
localparam integer BMCD_FFT_STAGES = 6;
localparam integer BMCD_TWIDDLE_W = 16;
localparam integer BMCD_TWIDDLE_FRAC = 14;
localparam integer BMCD_SAMPLE_W = 16;

// Coefficient row port, one branch (16 taps) per read
localparam integer BMCD_COEF_ROWS = 32;
localparam integer BMCD_COEF_ROW_W = BMCD_BRANCH_TAPS * BMCD_COEF_W;
localparam integer BMCD_COEF_ADDR_W = 5;
localparam integer BMCD_COEF_LATENCY = 3;

// Post lookups in csr
localparam integer BMCD_TERM_LATENCY = 4;
localparam integer BMCD_FREQ_W = 16;
localparam integer BMCD_SLOT_PHASE_W = 16;

// Symbol rates
localparam integer BMCD_RATE_W = 2;
localparam [1:0] BMCD_RATE_4096 = 2'd0;
localparam [1:0] BMCD_RATE_2048 = 2'd1;
localparam [1:0] BMCD_RATE_1024 = 2'd2;

// Modulations
localparam integer BMCD_MOD_W = 2;
localparam [1:0] BMCD_MOD_QPSK = 2'd0;
localparam [1:0] BMCD_MOD_8PSK = 2'd1;

// Burst types
localparam integer BMCD_TYPE_W = 2;
localparam [1:0] BMCD_TYPE_EMPTY = 2'd0;
localparam [1:0] BMCD_TYPE_DATA = 2'd1;
localparam [1:0] BMCD_TYPE_SYNC = 2'd2;
localparam [1:0] BMCD_TYPE_ACQ = 2'd3;

// Plan entry fields
localparam integer BMCD_TERMINAL_W = 12;
localparam integer BMCD_LEN_W = 9;
localparam integer BMCD_MAX_BURST = 256;
localparam integer BMCD_PLAN_W = 32;
localparam integer BMCD_PLAN_ECC_W = 7;
localparam integer BMCD_PLAN_TYPE_LSB = 0;
localparam integer BMCD_PLAN_RATE_LSB = 2;
localparam integer BMCD_PLAN_MOD_LSB = 4;
localparam integer BMCD_PLAN_LEN_LSB = 6;
localparam integer BMCD_PLAN_LEN_W = 8;
localparam integer BMCD_PLAN_TERMINAL_LSB = 14;
localparam integer BMCD_PLAN_RSVD_LSB = 26;

// Burst descriptor fields, packed LSB first in this order
localparam integer BMCD_DESC_TYPE_LSB = 0;
localparam integer BMCD_DESC_RATE_LSB = BMCD_DESC_TYPE_LSB + BMCD_TYPE_W;
localparam integer BMCD_DESC_MOD_LSB = BMCD_DESC_RATE_LSB + BMCD_RATE_W;
localparam integer BMCD_DESC_LEN_LSB = BMCD_DESC_MOD_LSB + BMCD_MOD_W;
localparam integer BMCD_DESC_TERMINAL_LSB = BMCD_DESC_LEN_LSB + BMCD_LEN_W;
localparam integer BMCD_DESC_SLOT_LSB = BMCD_DESC_TERMINAL_LSB + BMCD_TERMINAL_W;
localparam integer BMCD_DESC_TS_LSB = BMCD_DESC_SLOT_LSB + BMCD_SLOT_W;
localparam integer BMCD_DESC_FRAME_LSB = BMCD_DESC_TS_LSB + BMCD_TS_W;
localparam integer BMCD_DESC_START_LSB = BMCD_DESC_FRAME_LSB + BMCD_FRAME_W;
localparam integer BMCD_DESC_FLAGS_LSB = BMCD_DESC_START_LSB + BMCD_TICK_W;
localparam integer BMCD_DESC_FLAGS_W = 4;
localparam integer BMCD_DESC_W = BMCD_DESC_FLAGS_LSB + BMCD_DESC_FLAGS_W;

// Descriptor flags
localparam integer BMCD_FLAG_PLAN_ERROR = 0;
localparam integer BMCD_FLAG_RELOCK = 1;
localparam integer BMCD_FLAG_COEF_ERROR = 2;
localparam integer BMCD_FLAG_ERASE = 3;

// Record causes
localparam integer BMCD_CAUSE_W = 3;
localparam [2:0] BMCD_CAUSE_NONE = 3'd0;
localparam [2:0] BMCD_CAUSE_OVERFLOW = 3'd1;
localparam [2:0] BMCD_CAUSE_NO_SIGNAL = 3'd2;
localparam [2:0] BMCD_CAUSE_SATURATION = 3'd3;
localparam [2:0] BMCD_CAUSE_PLAN_ERROR = 3'd4;
localparam [2:0] BMCD_CAUSE_RELOCK = 3'd5;
localparam [2:0] BMCD_CAUSE_NO_MONITOR = 3'd6;

// SECDED
localparam integer BMCD_SECDED32_W = 39;
localparam integer BMCD_SECDED64_W = 72;

// Soft LLR buffer, 2^BMCD_SOFT_OFFSET_W words per slot
localparam integer BMCD_SOFT_OFFSET_W = 8;
localparam integer BMCD_SOFT_POINTER_W = BMCD_SOFT_OFFSET_W + 1;
localparam integer BMCD_SOFT_ADDRESS_W = BMCD_SLOT_W + BMCD_SOFT_OFFSET_W;
localparam integer BMCD_SOFT_RECORD_W = BMCD_SOFT_POINTER_W + 128;

/* verilator lint_on UNUSEDPARAM */
