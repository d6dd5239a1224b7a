// Post unit bench interface

interface bmcd_post_tb_if (
    input logic clk
);
  logic              rst_n;
  logic              s_valid;
  logic              s_first;
  logic [ 5:0]       s_bin_a;
  logic [35:0]       s_data_a;
  logic [ 5:0]       s_bin_b;
  logic [35:0]       s_data_b;
  logic [25:0]       s_tag;
  logic              s_saturated;
  logic              s_coef_error;
  logic              desc_valid;
  logic [67:0]       desc;
  logic [63:0]       slot_enable;
  logic              term_req;
  logic [11:0]       term_index;
  logic [15:0]       term_freq;
  logic              term_error;
  logic              phase_req;
  logic [ 5:0]       phase_slot;
  logic [15:0]       phase_word;
  logic [ 1:0]       m_valid;
  logic [ 1:0]       m_marker;
  logic [ 1:0][ 5:0] m_slot;
  logic [ 1:0][25:0] m_tag;
  logic [ 1:0][ 1:0] m_rate;
  logic [ 1:0]       m_on_time;
  logic [ 1:0][31:0] m_data;
  logic [ 1:0]       m_saturated;
  logic [ 1:0]       m_coef_error;
  logic [ 1:0][67:0] m_desc;
  logic [ 1:0][ 5:0] erase_count;
endinterface
