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
localparam integer BMCD_LENGTH_FRAMES = 4;
localparam integer BMCD_LENGTH_INDEX_W = 2;
localparam integer BMCD_LENGTHS_W = BMCD_LENGTH_FRAMES * BMCD_TICK_W;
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

// DC loop shift range
// Shifts below 18 cost a 1.024 Msymbol/s carrier in slot 0 more than 0.1 dB.
localparam integer BMCD_DC_SHIFT_MIN = 18;
localparam integer BMCD_DC_SHIFT_MAX = 20;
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

// Timing monitors and reports
localparam integer BMCD_CONTEXTS = 8;
localparam integer BMCD_CONTEXT_W = 3;
localparam integer BMCD_MEASURED_W = BMCD_LEN_W;
localparam integer BMCD_UW_LEN = 32;
localparam [31:0] BMCD_UNIQUE_WORD = 32'h2D766F08;
localparam integer BMCD_UW_REACH = 10;
localparam integer BMCD_UW_WINDOW = 8;
localparam integer BMCD_UW_CANDIDATES = 2 * BMCD_UW_REACH + 1;
localparam integer BMCD_JOB_W = 5;
localparam integer BMCD_ANGLE_W = 16;
localparam integer BMCD_OFFSET_W = 5;
localparam integer BMCD_FRACTION_W = 16;
localparam integer BMCD_MEAS_FREQ_W = 16;
localparam integer BMCD_SIGNAL_LEVEL_W = 16;
localparam integer BMCD_UW_THRESHOLD_W = 6;
localparam integer BMCD_PERIOD_W = 8;
localparam integer BMCD_STAT_W = 32;
localparam integer BMCD_REPORT_W = 64;
localparam integer BMCD_RECORD_W = 2 * BMCD_REPORT_W;
localparam [1:0] BMCD_RECORD_REPORT = 2'd1;
localparam [1:0] BMCD_RECORD_ACQ = 2'd2;

// Measurement beat, packed LSB first in this order
localparam integer BMCD_MEAS_FREQ_LSB = 0;
localparam integer BMCD_MEAS_FRACTION_LSB = BMCD_MEAS_FREQ_LSB + BMCD_MEAS_FREQ_W;
localparam integer BMCD_MEAS_OFFSET_LSB = BMCD_MEAS_FRACTION_LSB + BMCD_FRACTION_W;
localparam integer BMCD_MEAS_TS_LSB = BMCD_MEAS_OFFSET_LSB + BMCD_OFFSET_W;
localparam integer BMCD_MEAS_SLOT_LSB = BMCD_MEAS_TS_LSB + BMCD_TS_W;
localparam integer BMCD_MEAS_FRAME_LSB = BMCD_MEAS_SLOT_LSB + BMCD_SLOT_W;
localparam integer BMCD_MEAS_TERMINAL_LSB = BMCD_MEAS_FRAME_LSB + BMCD_FRAME_W;
localparam integer BMCD_MEAS_OUTSIDE_LSB = BMCD_MEAS_TERMINAL_LSB + BMCD_TERMINAL_W;
localparam integer BMCD_MEAS_CAUSE_LSB = BMCD_MEAS_OUTSIDE_LSB + 1;
localparam integer BMCD_MEAS_TYPE_LSB = BMCD_MEAS_CAUSE_LSB + BMCD_CAUSE_W;
localparam integer BMCD_MEAS_W = BMCD_MEAS_TYPE_LSB + BMCD_TYPE_W;

// Miss record, packed LSB first in this order
localparam integer BMCD_MISS_TS_LSB = 0;
localparam integer BMCD_MISS_SLOT_LSB = BMCD_MISS_TS_LSB + BMCD_TS_W;
localparam integer BMCD_MISS_FRAME_LSB = BMCD_MISS_SLOT_LSB + BMCD_SLOT_W;
localparam integer BMCD_MISS_TERMINAL_LSB = BMCD_MISS_FRAME_LSB + BMCD_FRAME_W;
localparam integer BMCD_MISS_CAUSE_LSB = BMCD_MISS_TERMINAL_LSB + BMCD_TERMINAL_W;
localparam integer BMCD_MISS_TYPE_LSB = BMCD_MISS_CAUSE_LSB + BMCD_CAUSE_W;
localparam integer BMCD_MISS_W = BMCD_MISS_TYPE_LSB + BMCD_TYPE_W;

// Report accumulator entry, packed LSB first in this order
localparam integer BMCD_SUM_W = 24;
localparam integer BMCD_COUNT_W = 8;
localparam integer BMCD_ENTRY_FIRST_LSB = 0;
localparam integer BMCD_ENTRY_DIFF_LSB = BMCD_ENTRY_FIRST_LSB + BMCD_FRACTION_W;
localparam integer BMCD_ENTRY_FREQ_LSB = BMCD_ENTRY_DIFF_LSB + BMCD_SUM_W;
localparam integer BMCD_ENTRY_COUNT_LSB = BMCD_ENTRY_FREQ_LSB + BMCD_SUM_W;
localparam integer BMCD_ENTRY_MISSED_LSB = BMCD_ENTRY_COUNT_LSB + BMCD_COUNT_W;
localparam integer BMCD_ENTRY_CAUSE_LSB = BMCD_ENTRY_MISSED_LSB + BMCD_COUNT_W;
localparam integer BMCD_ENTRY_W = BMCD_ENTRY_CAUSE_LSB + BMCD_CAUSE_W;

// Report record fields, beat 0 in bits 63:0 and beat 1 in bits 127:64
localparam integer BMCD_REC_KIND_LSB = 0;
localparam integer BMCD_REC_TERMINAL_LSB = 2;
localparam integer BMCD_REC_FRAME_LSB = 14;
localparam integer BMCD_REC_CAUSE_LSB = 22;
localparam integer BMCD_REC_OUTSIDE_LSB = 25;
localparam integer BMCD_REC_COUNT_LSB = 32;
localparam integer BMCD_REC_SLOT_LSB = 32;
localparam integer BMCD_REC_MISSED_LSB = 40;
localparam integer BMCD_REC_TS_LSB = 40;
localparam integer BMCD_REC_FRACTION_LSB = 48;
localparam integer BMCD_REC_FREQ_LSB = 64;
localparam integer BMCD_REC_OFFSET_LSB = 80;

// Soft LLR buffer, 2^BMCD_SOFT_OFFSET_W words per slot
localparam integer BMCD_SOFT_OFFSET_W = 8;
localparam integer BMCD_SOFT_POINTER_W = BMCD_SOFT_OFFSET_W + 1;
localparam integer BMCD_SOFT_ADDRESS_W = BMCD_SLOT_W + BMCD_SOFT_OFFSET_W;
localparam integer BMCD_SOFT_RECORD_W = BMCD_SOFT_POINTER_W + 128;

/* verilator lint_on UNUSEDPARAM */
