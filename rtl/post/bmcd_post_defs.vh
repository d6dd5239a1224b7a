// Post local definitions
//
// Included inside a module body after bmcd_defs.vh and bmcd_filter_tables.vh.
/* verilator lint_off UNUSEDPARAM */

// Filter sizes
localparam integer POST_HB1_K = (BMCD_HB1_TAPS + 1) / 4;
localparam integer POST_HB2_K = (BMCD_HB2_TAPS + 1) / 4;
localparam integer POST_RRC_S = (BMCD_RRC_TAPS - 1) / 4;

// Filter delays in ticks after the FFT
localparam integer POST_HB1_DELAY = 2 * POST_HB1_K - 1;
localparam integer POST_HB2_DELAY = 2 * (2 * POST_HB2_K - 1);
localparam integer POST_FILTER_DELAY0 = 2 * POST_RRC_S;
localparam integer POST_FILTER_DELAY1 = POST_HB1_DELAY + 4 * POST_RRC_S;
localparam integer POST_FILTER_DELAY2 = POST_HB1_DELAY + POST_HB2_DELAY + 8 * POST_RRC_S;
localparam integer POST_PFB_DELAY = 12;
localparam integer POST_CHAIN_DELAY0 = POST_PFB_DELAY + POST_FILTER_DELAY0;
localparam integer POST_CHAIN_DELAY1 = POST_PFB_DELAY + POST_FILTER_DELAY1;
localparam integer POST_CHAIN_DELAY2 = POST_PFB_DELAY + POST_FILTER_DELAY2;

// Halfband output phases kept, by raw tick
localparam integer POST_HB1_KEEP_OFFSET = POST_PFB_DELAY + POST_HB1_DELAY;
localparam integer POST_HB2_KEEP_OFFSET = POST_PFB_DELAY + POST_HB1_DELAY + POST_HB2_DELAY;

// Lane geometry
localparam integer POST_LANE_SLOTS = 32;
localparam integer POST_LANE_SLOT_W = 5;
localparam integer POST_SAMPLE_W = 2 * BMCD_SAMPLE_W;
localparam integer POST_UNIT_W = BMCD_TICK_W - 3;

// Beat information travelling with every sample in a lane
localparam integer INFO_BEAT = 0;
localparam integer INFO_SAMPLE = 1;
localparam integer INFO_FIRST = 2;
localparam integer INFO_LAST = 3;
localparam integer INFO_MARKER = 4;
localparam integer INFO_SEND = 5;
localparam integer INFO_SATURATED = 6;
localparam integer INFO_COEF_ERROR = 7;
localparam integer INFO_RATE_LSB = 8;
localparam integer INFO_SLOT_LSB = INFO_RATE_LSB + BMCD_RATE_W;
localparam integer INFO_TAG_LSB = INFO_SLOT_LSB + POST_LANE_SLOT_W;
localparam integer INFO_W = INFO_TAG_LSB + BMCD_TAG_W;

// Next-descriptor record, LSB first
localparam integer NEXT_DESC_LSB = 0;
localparam integer NEXT_RATE_LSB = NEXT_DESC_LSB + BMCD_DESC_W;
localparam integer NEXT_FREQ_LSB = NEXT_RATE_LSB + BMCD_RATE_W;
localparam integer NEXT_SWITCH_UNIT_LSB = NEXT_FREQ_LSB + BMCD_FREQ_W;
localparam integer NEXT_SWITCH_FRAME_LSB = NEXT_SWITCH_UNIT_LSB + POST_UNIT_W;
localparam integer NEXT_MARKER_TICK_LSB = NEXT_SWITCH_FRAME_LSB + BMCD_FRAME_W;
localparam integer NEXT_MARKER_FRAME_LSB = NEXT_MARKER_TICK_LSB + BMCD_TICK_W;
localparam integer NEXT_W = NEXT_MARKER_FRAME_LSB + BMCD_FRAME_W;

// Next-descriptor word times, LSB first
localparam integer TIMES_BOUNDARY_TICK_LSB = 0;
localparam integer TIMES_BOUNDARY_FRAME_LSB = TIMES_BOUNDARY_TICK_LSB + BMCD_TICK_W;
localparam integer TIMES_RELEASE_TICK_LSB = TIMES_BOUNDARY_FRAME_LSB + BMCD_FRAME_W;
localparam integer TIMES_RELEASE_FRAME_LSB = TIMES_RELEASE_TICK_LSB + BMCD_TICK_W;
localparam integer TIMES_W = TIMES_RELEASE_FRAME_LSB + BMCD_FRAME_W;

// Frequency word context record, LSB first
localparam integer WORD_PENDING = 0;
localparam integer WORD_FREQ_LSB = WORD_PENDING + 1;
localparam integer WORD_TICK_LSB = WORD_FREQ_LSB + BMCD_FREQ_W;
localparam integer WORD_FRAME_LSB = WORD_TICK_LSB + BMCD_TICK_W;
localparam integer WORD_RELEASE_TICK_LSB = WORD_FRAME_LSB + BMCD_FRAME_W;
localparam integer WORD_RELEASE_FRAME_LSB = WORD_RELEASE_TICK_LSB + BMCD_TICK_W;
localparam integer WORD_W = WORD_RELEASE_FRAME_LSB + BMCD_FRAME_W;

// Control context record, LSB first
localparam integer CONTROL_DESC_LSB = 0;
localparam integer CONTROL_RATE_LSB = CONTROL_DESC_LSB + BMCD_DESC_W;
localparam integer CONTROL_PENDING = CONTROL_RATE_LSB + BMCD_RATE_W;
localparam integer CONTROL_MARKER_TICK_LSB = CONTROL_PENDING + 1;
localparam integer CONTROL_MARKER_FRAME_LSB = CONTROL_MARKER_TICK_LSB + BMCD_TICK_W;
localparam integer CONTROL_W = CONTROL_MARKER_FRAME_LSB + BMCD_FRAME_W;

// Marker record, LSB first
localparam integer MARKER_DESC_LSB = 0;
localparam integer MARKER_RATE_LSB = MARKER_DESC_LSB + BMCD_DESC_W;
localparam integer MARKER_W = MARKER_RATE_LSB + BMCD_RATE_W;

/* verilator lint_on UNUSEDPARAM */
