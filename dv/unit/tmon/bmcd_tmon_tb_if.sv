// Monitor bench interface

interface bmcd_tmon_tb_if (
    input logic clk
);
  `include "bmcd_defs.vh"

  logic                   rst_n;

  // Post lanes
  logic [            1:0] s_valid;
  logic [            1:0] s_marker;
  logic [            5:0] s_slot           [2];
  logic [           25:0] s_tag            [2];
  logic [            1:0] s_rate           [2];
  logic [            1:0] s_on_time;
  logic [           31:0] s_data           [2];
  logic [            1:0] s_saturated;
  logic [            1:0] s_coef_error;
  logic [BMCD_DESC_W-1:0] s_desc           [2];

  // Configuration and clears
  logic                   frame_relock;
  logic [           17:0] cfg_frame_ticks;
  logic [           15:0] cfg_signal_level;
  logic [            5:0] cfg_uw_threshold;
  logic [            4:0] stat_clear;

  // Measurement stream and counters
  logic                   m_meas_valid;
  logic [            1:0] m_meas_type;
  logic [            2:0] m_meas_cause;
  logic                   m_meas_outside;
  logic [           11:0] m_meas_terminal;
  logic [            7:0] m_meas_frame;
  logic [            5:0] m_meas_slot;
  logic [            4:0] m_meas_time_slot;
  logic [            4:0] m_meas_offset;
  logic [           15:0] m_meas_fraction;
  logic [           15:0] m_meas_frequency;
  logic [           31:0] stat_measured;
  logic [           31:0] stat_no_monitor;
  logic [           31:0] stat_no_signal;
  logic [           31:0] stat_outside;
  logic [           31:0] stat_lost;

  // Miss queue level, watched for the worst case
  logic [            6:0] miss_depth;
endinterface
