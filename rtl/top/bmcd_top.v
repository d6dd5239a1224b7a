// Bluefish-MCD top level

module bmcd_top (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_beam_tvalid,
    input  wire [31:0] s_beam_tdata,
    input  wire        frame_strobe,
    output wire        m_soft_tvalid,
    input  wire        m_soft_tready,
    output wire [63:0] m_soft_tdata,
    output wire        m_soft_tlast,
    output wire        m_report_tvalid,
    input  wire        m_report_tready,
    output wire [63:0] m_report_tdata,
    output wire        m_report_tlast,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,
    output wire        irq
);

  `include "bmcd_defs.vh"

`ifdef BMCD_BUILD_A
  localparam integer BUILD_A = 1;
  localparam integer MARKER_LEAD_DATA = 4;
`else
  localparam integer BUILD_A = 0;
  localparam integer MARKER_LEAD_DATA = 8;
`endif

  // Time base
  wire                       tick_last;
  wire [     BMCD_TAG_W-1:0] tick_tag;
  wire                       frame_relock;
  wire                       frame_start;
  wire [   BMCD_FRAME_W-1:0] frame_number;
  wire                       unit_start;
  wire [    BMCD_TICK_W-1:0] frame_ticks;

  // Input conditioning
  wire                       cfg_dc_enable;
  wire [                4:0] cfg_dc_shift;
  wire [               15:0] cfg_gain;
  wire [                5:0] cfg_sat_threshold;
  wire [                4:0] cfg_power_window;
  wire                       cfg_power_restart;
  wire                       stat_clear_in_saturated;
  wire                       stat_clear_out_saturated;
  wire                       stat_clear_beam_gaps;
  wire [               31:0] stat_in_saturated;
  wire [               31:0] stat_out_saturated;
  wire [               31:0] stat_beam_gaps;
  wire [               22:0] stat_power;
  wire [               22:0] stat_peak;
  wire                       stat_power_update;
  wire                       in_valid;
  wire [               23:0] in_data;
  wire                       in_tick_last;
  wire [     BMCD_TAG_W-1:0] in_tick_tag;
  wire                       in_tick_saturated;

  // Polyphase bank and coefficients
  wire                       coef_req;
  wire [                4:0] coef_branch;
  wire [              255:0] coef_row;
  wire                       coef_error;
  wire                       pfb_valid;
  wire                       pfb_first;
  wire [               35:0] pfb_data_a;
  wire [               35:0] pfb_data_b;
  wire [     BMCD_TAG_W-1:0] pfb_tag;
  wire                       pfb_saturated;
  wire                       pfb_coef_error;

  // FFT
  wire                       fft_valid;
  wire                       fft_first;
  wire [                5:0] fft_bin_a;
  wire [               35:0] fft_data_a;
  wire [                5:0] fft_bin_b;
  wire [               35:0] fft_data_b;
  wire [     BMCD_TAG_W-1:0] fft_tag;
  wire                       fft_saturated;
  wire                       fft_coef_error;

  // Plan and its memories
  wire                       desc_valid;
  wire [    BMCD_DESC_W-1:0] desc;
  wire [               63:0] plan_slot_enable;
  wire [               63:0] plan_slot_enable_early;
  wire [               63:0] slot_idle;
  wire                       fft_hold_a;
  wire                       fft_hold_b;
  wire [               63:0] slot_enable;
  wire [                5:0] cfg_n_ts;
  wire [                9:0] cfg_l_ts;
  wire                       commit_request;
  wire                       shadow_bank;
  wire                       issue_bank;
  wire                       issue_req;
  wire [               10:0] issue_address;
  wire [               31:0] issue_data;
  wire                       issue_error;
  wire                       check_req;
  wire [               10:0] check_address;
  wire                       check_grant;
  wire [               31:0] check_data;
  wire                       check_error;
  wire                       status_pending;
  wire                       status_passed;
  wire                       status_locked;
  wire                       status_taken;
  wire                       status_erasing;
  wire                       status_time_locked;
  wire                       status_missed;
  wire [                7:0] status_frame;
  wire [                4:0] status_ts;
  wire [                5:0] status_n_ts;
  wire [                9:0] status_l_ts;
  wire [                4:0] status_reject_cause;
  wire [               10:0] status_reject_entry;
  wire                       event_missing;
  wire                       event_early;
  wire                       event_late;
  wire                       event_commit_done;
  wire                       event_commit_rejected;
  wire                       event_descriptor;
  wire                       event_erasure;

  // Post lookups
  wire                       term_req;
  wire [               11:0] term_index;
  wire [               15:0] term_freq;
  wire                       term_error;
  wire                       phase_req;
  wire [                5:0] phase_slot;
  wire [               15:0] phase_word;

  // Post lanes
  wire                       post0_valid;
  wire                       post0_marker;
  wire [                5:0] post0_slot;
  wire [     BMCD_TAG_W-1:0] post0_tag;
  wire [                1:0] post0_rate;
  wire                       post0_on_time;
  wire [               31:0] post0_data;
  wire                       post0_saturated;
  wire                       post0_coef_error;
  wire [    BMCD_DESC_W-1:0] post0_desc;
  wire                       post1_valid;
  wire                       post1_marker;
  wire [                5:0] post1_slot;
  wire [     BMCD_TAG_W-1:0] post1_tag;
  wire [                1:0] post1_rate;
  wire                       post1_on_time;
  wire [               31:0] post1_data;
  wire                       post1_saturated;
  wire                       post1_coef_error;
  wire [    BMCD_DESC_W-1:0] post1_desc;

  // Demodulator lanes
  wire                       demod0_valid;
  wire [                1:0] demod0_kind;
  wire [                5:0] demod0_slot;
  wire [                1:0] demod0_modulation;
  wire [               31:0] demod0_current;
  wire [               31:0] demod0_previous;
  wire [                2:0] demod0_decision;
  wire                       demod0_last;
  wire [    BMCD_DESC_W-1:0] demod0_desc;
  wire [                7:0] demod0_esn0;
  wire [                8:0] demod0_marked;
  wire                       demod0_coef_error;
  wire                       demod1_valid;
  wire [                1:0] demod1_kind;
  wire [                5:0] demod1_slot;
  wire [                1:0] demod1_modulation;
  wire [               31:0] demod1_current;
  wire [               31:0] demod1_previous;
  wire [                2:0] demod1_decision;
  wire                       demod1_last;
  wire [    BMCD_DESC_W-1:0] demod1_desc;
  wire [                7:0] demod1_esn0;
  wire [                8:0] demod1_marked;
  wire                       demod1_coef_error;

  // Demodulator and soft output settings and counters
  wire [                4:0] cfg_half_window;
  wire [               11:0] cfg_llr_scale;
  wire [                7:0] cfg_esn0_threshold;
  wire [                8:0] cfg_soft_sat_threshold;
  wire                       stat_clear_demod_bursts;
  wire                       stat_clear_demod_erased;
  wire                       stat_clear_demod_missed;
  wire                       stat_clear_soft_records;
  wire                       stat_clear_soft_overflow;
  wire                       stat_clear_soft_no_signal;
  wire                       stat_clear_soft_saturation;
  wire                       stat_clear_soft_plan_error;
  wire                       stat_clear_soft_relock;
  wire                       stat_clear_soft_dropped;
  wire [               31:0] stat_demod_bursts;
  wire [               31:0] stat_demod_erased;
  wire [               31:0] stat_demod_missed;
  wire [               31:0] stat_soft_records;
  wire [               31:0] stat_soft_overflow;
  wire [               31:0] stat_soft_no_signal;
  wire [               31:0] stat_soft_saturation;
  wire [               31:0] stat_soft_plan_error;
  wire [               31:0] stat_soft_relock;
  wire [               31:0] stat_soft_dropped;
  wire                       stat_soft_drop_event;

  // Monitor measurements
  wire                       meas_valid;
  wire [                1:0] meas_type;
  wire [                2:0] meas_cause;
  wire                       meas_outside;
  wire [BMCD_TERMINAL_W-1:0] meas_terminal;
  wire [   BMCD_FRAME_W-1:0] meas_frame;
  wire [    BMCD_SLOT_W-1:0] meas_slot;
  wire [      BMCD_TS_W-1:0] meas_time_slot;
  wire [                4:0] meas_offset;
  wire [               15:0] meas_fraction;
  wire [               15:0] meas_frequency;

  // Monitor and report settings and counters
  wire [               15:0] cfg_signal_level;
  wire [                5:0] cfg_uw_threshold;
  wire [                7:0] cfg_period_frames;
  wire                       stat_clear_tmon_measured;
  wire                       stat_clear_tmon_no_monitor;
  wire                       stat_clear_tmon_no_signal;
  wire                       stat_clear_tmon_outside;
  wire                       stat_clear_tmon_lost;
  wire                       stat_clear_rpt_dropped;
  wire                       stat_clear_rpt_late;
  wire                       stat_clear_rpt_lost;
  wire [               31:0] stat_tmon_measured;
  wire [               31:0] stat_tmon_no_monitor;
  wire [               31:0] stat_tmon_no_signal;
  wire [               31:0] stat_tmon_outside;
  wire [               31:0] stat_tmon_lost;
  wire [               31:0] stat_rpt_dropped;
  wire [               31:0] stat_rpt_late;
  wire [               31:0] stat_rpt_lost;
  wire                       stat_rpt_drop_event;

  // The power window has no interrupt
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       unused_power_update = stat_power_update;
  /* verilator lint_on UNUSEDSIGNAL */

  // Registers and memories
  bmcd_csr #(
      .BUILD_A(BUILD_A)
  ) csr (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .PSEL                      (s_apb_psel),
      .PENABLE                   (s_apb_penable),
      .PWRITE                    (s_apb_pwrite),
      .PADDR                     (s_apb_paddr),
      .PWDATA                    (s_apb_pwdata),
      .PSTRB                     (s_apb_pstrb),
      .PPROT                     (s_apb_pprot),
      .PREADY                    (s_apb_pready),
      .PRDATA                    (s_apb_prdata),
      .PSLVERR                   (s_apb_pslverr),
      .irq                       (irq),
      .cfg_dc_enable             (cfg_dc_enable),
      .cfg_dc_shift              (cfg_dc_shift),
      .cfg_gain                  (cfg_gain),
      .cfg_sat_threshold         (cfg_sat_threshold),
      .cfg_power_window          (cfg_power_window),
      .cfg_power_restart         (cfg_power_restart),
      .stat_clear_in_saturated   (stat_clear_in_saturated),
      .stat_clear_out_saturated  (stat_clear_out_saturated),
      .stat_clear_beam_gaps      (stat_clear_beam_gaps),
      .stat_in_saturated         (stat_in_saturated),
      .stat_out_saturated        (stat_out_saturated),
      .stat_beam_gaps            (stat_beam_gaps),
      .stat_power                (stat_power),
      .stat_peak                 (stat_peak),
      .plan_slot_enable          (plan_slot_enable),
      .plan_slot_enable_early    (plan_slot_enable_early),
      .slot_enable               (slot_enable),
      .slot_idle                 (slot_idle),
      .coef_req                  (coef_req),
      .coef_branch               (coef_branch),
      .coef_row                  (coef_row),
      .coef_error                (coef_error),
      .term_req                  (term_req),
      .term_index                (term_index),
      .term_freq                 (term_freq),
      .term_error                (term_error),
      .phase_req                 (phase_req),
      .phase_slot                (phase_slot),
      .phase_word                (phase_word),
      .cfg_n_ts                  (cfg_n_ts),
      .cfg_l_ts                  (cfg_l_ts),
      .commit_request            (commit_request),
      .shadow_bank               (shadow_bank),
      .issue_bank                (issue_bank),
      .issue_req                 (issue_req),
      .issue_address             (issue_address),
      .issue_data                (issue_data),
      .issue_error               (issue_error),
      .check_req                 (check_req),
      .check_address             (check_address),
      .check_grant               (check_grant),
      .check_data                (check_data),
      .check_error               (check_error),
      .status_pending            (status_pending),
      .status_passed             (status_passed),
      .status_locked             (status_locked),
      .status_taken              (status_taken),
      .status_erasing            (status_erasing),
      .status_time_locked        (status_time_locked),
      .status_missed             (status_missed),
      .status_frame              (status_frame),
      .status_ts                 (status_ts),
      .status_n_ts               (status_n_ts),
      .status_l_ts               (status_l_ts),
      .status_reject_cause       (status_reject_cause),
      .status_reject_entry       (status_reject_entry),
      .event_missing             (event_missing),
      .event_early               (event_early),
      .event_late                (event_late),
      .event_commit_done         (event_commit_done),
      .event_commit_rejected     (event_commit_rejected),
      .event_descriptor          (event_descriptor),
      .event_erasure             (event_erasure),
      .cfg_half_window           (cfg_half_window),
      .cfg_llr_scale             (cfg_llr_scale),
      .cfg_esn0_threshold        (cfg_esn0_threshold),
      .cfg_soft_sat_threshold    (cfg_soft_sat_threshold),
      .stat_clear_demod_bursts   (stat_clear_demod_bursts),
      .stat_clear_demod_erased   (stat_clear_demod_erased),
      .stat_clear_demod_missed   (stat_clear_demod_missed),
      .stat_clear_soft_records   (stat_clear_soft_records),
      .stat_clear_soft_overflow  (stat_clear_soft_overflow),
      .stat_clear_soft_no_signal (stat_clear_soft_no_signal),
      .stat_clear_soft_saturation(stat_clear_soft_saturation),
      .stat_clear_soft_plan_error(stat_clear_soft_plan_error),
      .stat_clear_soft_relock    (stat_clear_soft_relock),
      .stat_clear_soft_dropped   (stat_clear_soft_dropped),
      .stat_demod_bursts         (stat_demod_bursts),
      .stat_demod_erased         (stat_demod_erased),
      .stat_demod_missed         (stat_demod_missed),
      .stat_soft_records         (stat_soft_records),
      .stat_soft_overflow        (stat_soft_overflow),
      .stat_soft_no_signal       (stat_soft_no_signal),
      .stat_soft_saturation      (stat_soft_saturation),
      .stat_soft_plan_error      (stat_soft_plan_error),
      .stat_soft_relock          (stat_soft_relock),
      .stat_soft_dropped         (stat_soft_dropped),
      .stat_soft_drop_event      (stat_soft_drop_event),
      .cfg_signal_level          (cfg_signal_level),
      .cfg_uw_threshold          (cfg_uw_threshold),
      .cfg_period_frames         (cfg_period_frames),
      .stat_clear_tmon_measured  (stat_clear_tmon_measured),
      .stat_clear_tmon_no_monitor(stat_clear_tmon_no_monitor),
      .stat_clear_tmon_no_signal (stat_clear_tmon_no_signal),
      .stat_clear_tmon_outside   (stat_clear_tmon_outside),
      .stat_clear_tmon_lost      (stat_clear_tmon_lost),
      .stat_clear_rpt_dropped    (stat_clear_rpt_dropped),
      .stat_clear_rpt_late       (stat_clear_rpt_late),
      .stat_clear_rpt_lost       (stat_clear_rpt_lost),
      .stat_tmon_measured        (stat_tmon_measured),
      .stat_tmon_no_monitor      (stat_tmon_no_monitor),
      .stat_tmon_no_signal       (stat_tmon_no_signal),
      .stat_tmon_outside         (stat_tmon_outside),
      .stat_tmon_lost            (stat_tmon_lost),
      .stat_rpt_dropped          (stat_rpt_dropped),
      .stat_rpt_late             (stat_rpt_late),
      .stat_rpt_lost             (stat_rpt_lost),
      .stat_rpt_drop_event       (stat_rpt_drop_event)
  );

  // Time base, plan control and descriptors
  bmcd_plan #(
      .BUILD_A(BUILD_A)
  ) plan (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .frame_strobe          (frame_strobe),
      .tick_last             (tick_last),
      .tick_tag              (tick_tag),
      .desc_valid            (desc_valid),
      .desc                  (desc),
      .frame_relock          (frame_relock),
      .frame_start           (frame_start),
      .frame_number          (frame_number),
      .unit_start            (unit_start),
      .frame_ticks           (frame_ticks),
      .plan_slot_enable      (plan_slot_enable),
      .plan_slot_enable_early(plan_slot_enable_early),
      .cfg_n_ts              (cfg_n_ts),
      .cfg_l_ts              (cfg_l_ts),
      .commit_request        (commit_request),
      .shadow_bank           (shadow_bank),
      .issue_bank            (issue_bank),
      .issue_req             (issue_req),
      .issue_address         (issue_address),
      .issue_data            (issue_data),
      .issue_error           (issue_error),
      .check_req             (check_req),
      .check_address         (check_address),
      .check_grant           (check_grant),
      .check_data            (check_data),
      .check_error           (check_error),
      .status_pending        (status_pending),
      .status_passed         (status_passed),
      .status_locked         (status_locked),
      .status_taken          (status_taken),
      .status_erasing        (status_erasing),
      .status_time_locked    (status_time_locked),
      .status_missed         (status_missed),
      .status_frame          (status_frame),
      .status_ts             (status_ts),
      .status_n_ts           (status_n_ts),
      .status_l_ts           (status_l_ts),
      .status_reject_cause   (status_reject_cause),
      .status_reject_entry   (status_reject_entry),
      .event_missing         (event_missing),
      .event_early           (event_early),
      .event_late            (event_late),
      .event_commit_done     (event_commit_done),
      .event_commit_rejected (event_commit_rejected),
      .event_descriptor      (event_descriptor),
      .event_erasure         (event_erasure)
  );

  // Input conditioning
  bmcd_in in (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_beam_tvalid           (s_beam_tvalid),
      .s_beam_tdata            (s_beam_tdata),
      .tick_last               (tick_last),
      .tick_tag                (tick_tag),
      .cfg_dc_enable           (cfg_dc_enable),
      .cfg_dc_shift            (cfg_dc_shift),
      .cfg_gain                (cfg_gain),
      .cfg_sat_threshold       (cfg_sat_threshold),
      .cfg_power_window        (cfg_power_window),
      .cfg_power_restart       (cfg_power_restart),
      .stat_clear_in_saturated (stat_clear_in_saturated),
      .stat_clear_out_saturated(stat_clear_out_saturated),
      .stat_clear_beam_gaps    (stat_clear_beam_gaps),
      .stat_in_saturated       (stat_in_saturated),
      .stat_out_saturated      (stat_out_saturated),
      .stat_beam_gaps          (stat_beam_gaps),
      .stat_power              (stat_power),
      .stat_peak               (stat_peak),
      .stat_power_update       (stat_power_update),
      .m_valid                 (in_valid),
      .m_data                  (in_data),
      .m_tick_last             (in_tick_last),
      .m_tick_tag              (in_tick_tag),
      .m_tick_saturated        (in_tick_saturated)
  );

  // Polyphase bank
  bmcd_pfb pfb (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_valid         (in_valid),
      .s_data          (in_data),
      .s_tick_last     (in_tick_last),
      .s_tick_tag      (in_tick_tag),
      .s_tick_saturated(in_tick_saturated),
      .coef_req        (coef_req),
      .coef_branch     (coef_branch),
      .coef_row        (coef_row),
      .coef_error      (coef_error),
      .m_valid         (pfb_valid),
      .m_first         (pfb_first),
      .m_data_a        (pfb_data_a),
      .m_data_b        (pfb_data_b),
      .m_tag           (pfb_tag),
      .m_saturated     (pfb_saturated),
      .m_coef_error    (pfb_coef_error)
  );

  // FFT
  bmcd_fft fft (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (pfb_valid),
      .s_first     (pfb_first),
      .s_data_a    (pfb_data_a),
      .s_data_b    (pfb_data_b),
      .s_tag       (pfb_tag),
      .s_saturated (pfb_saturated),
      .s_coef_error(pfb_coef_error),
      .slot_idle   (slot_idle),
      .m_valid     (fft_valid),
      .m_first     (fft_first),
      .m_bin_a     (fft_bin_a),
      .m_data_a    (fft_data_a),
      .m_bin_b     (fft_bin_b),
      .m_data_b    (fft_data_b),
      .m_tag       (fft_tag),
      .m_saturated (fft_saturated),
      .m_coef_error(fft_coef_error),
      .m_hold_a    (fft_hold_a),
      .m_hold_b    (fft_hold_b)
  );

  // Slot processing
  bmcd_post #(
      .MARKER_LEAD_DATA(MARKER_LEAD_DATA),
      .BUILD_A         (BUILD_A)
  ) post (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (fft_valid),
      .s_first        (fft_first),
      .s_bin_a        (fft_bin_a),
      .s_data_a       (fft_data_a),
      .s_bin_b        (fft_bin_b),
      .s_data_b       (fft_data_b),
      .s_tag          (fft_tag),
      .s_saturated    (fft_saturated),
      .s_coef_error   (fft_coef_error),
      .s_hold_a       (fft_hold_a),
      .s_hold_b       (fft_hold_b),
      .desc_valid     (desc_valid),
      .desc           (desc),
      .frame_relock   (frame_relock),
      .slot_enable    (slot_enable),
      .cfg_frame_ticks(frame_ticks),
      .term_req       (term_req),
      .term_index     (term_index),
      .term_freq      (term_freq),
      .term_error     (term_error),
      .phase_req      (phase_req),
      .phase_slot     (phase_slot),
      .phase_word     (phase_word),
      .m0_valid       (post0_valid),
      .m0_marker      (post0_marker),
      .m0_slot        (post0_slot),
      .m0_tag         (post0_tag),
      .m0_rate        (post0_rate),
      .m0_on_time     (post0_on_time),
      .m0_data        (post0_data),
      .m0_saturated   (post0_saturated),
      .m0_coef_error  (post0_coef_error),
      .m0_desc        (post0_desc),
      .m1_valid       (post1_valid),
      .m1_marker      (post1_marker),
      .m1_slot        (post1_slot),
      .m1_tag         (post1_tag),
      .m1_rate        (post1_rate),
      .m1_on_time     (post1_on_time),
      .m1_data        (post1_data),
      .m1_saturated   (post1_saturated),
      .m1_coef_error  (post1_coef_error),
      .m1_desc        (post1_desc)
  );

  // Burst demodulator
`ifdef BMCD_BUILD_A
  bmcd_pre demod (
      .clk              (clk),
      .rst_n            (rst_n),
      .s0_valid         (post0_valid),
      .s0_marker        (post0_marker),
      .s0_slot          (post0_slot),
      .s0_tag           (post0_tag),
      .s0_rate          (post0_rate),
      .s0_on_time       (post0_on_time),
      .s0_data          (post0_data),
      .s0_saturated     (post0_saturated),
      .s0_coef_error    (post0_coef_error),
      .s0_desc          (post0_desc),
      .s1_valid         (post1_valid),
      .s1_marker        (post1_marker),
      .s1_slot          (post1_slot),
      .s1_tag           (post1_tag),
      .s1_rate          (post1_rate),
      .s1_on_time       (post1_on_time),
      .s1_data          (post1_data),
      .s1_saturated     (post1_saturated),
      .s1_coef_error    (post1_coef_error),
      .s1_desc          (post1_desc),
      .cfg_half_window  (cfg_half_window),
      .unit_start       (unit_start),
      .stat_clear_bursts(stat_clear_demod_bursts),
      .stat_clear_erased(stat_clear_demod_erased),
      .stat_clear_missed(stat_clear_demod_missed),
      .stat_bursts      (stat_demod_bursts),
      .stat_erased      (stat_demod_erased),
      .stat_missed      (stat_demod_missed),
      .m0_valid         (demod0_valid),
      .m0_kind          (demod0_kind),
      .m0_slot          (demod0_slot),
      .m0_modulation    (demod0_modulation),
      .m0_current       (demod0_current),
      .m0_previous      (demod0_previous),
      .m0_decision      (demod0_decision),
      .m0_last          (demod0_last),
      .m0_desc          (demod0_desc),
      .m0_esn0          (demod0_esn0),
      .m0_marked        (demod0_marked),
      .m0_coef_error    (demod0_coef_error),
      .m1_valid         (demod1_valid),
      .m1_kind          (demod1_kind),
      .m1_slot          (demod1_slot),
      .m1_modulation    (demod1_modulation),
      .m1_current       (demod1_current),
      .m1_previous      (demod1_previous),
      .m1_decision      (demod1_decision),
      .m1_last          (demod1_last),
      .m1_desc          (demod1_desc),
      .m1_esn0          (demod1_esn0),
      .m1_marked        (demod1_marked),
      .m1_coef_error    (demod1_coef_error)
  );
`else
  bmcd_vv demod (
      .clk              (clk),
      .rst_n            (rst_n),
      .s0_valid         (post0_valid),
      .s0_marker        (post0_marker),
      .s0_slot          (post0_slot),
      .s0_tag           (post0_tag),
      .s0_rate          (post0_rate),
      .s0_on_time       (post0_on_time),
      .s0_data          (post0_data),
      .s0_saturated     (post0_saturated),
      .s0_coef_error    (post0_coef_error),
      .s0_desc          (post0_desc),
      .s1_valid         (post1_valid),
      .s1_marker        (post1_marker),
      .s1_slot          (post1_slot),
      .s1_tag           (post1_tag),
      .s1_rate          (post1_rate),
      .s1_on_time       (post1_on_time),
      .s1_data          (post1_data),
      .s1_saturated     (post1_saturated),
      .s1_coef_error    (post1_coef_error),
      .s1_desc          (post1_desc),
      .cfg_half_window  (cfg_half_window),
      .unit_start       (unit_start),
      .stat_clear_bursts(stat_clear_demod_bursts),
      .stat_clear_erased(stat_clear_demod_erased),
      .stat_clear_missed(stat_clear_demod_missed),
      .stat_bursts      (stat_demod_bursts),
      .stat_erased      (stat_demod_erased),
      .stat_missed      (stat_demod_missed),
      .m0_valid         (demod0_valid),
      .m0_kind          (demod0_kind),
      .m0_slot          (demod0_slot),
      .m0_modulation    (demod0_modulation),
      .m0_current       (demod0_current),
      .m0_previous      (demod0_previous),
      .m0_decision      (demod0_decision),
      .m0_last          (demod0_last),
      .m0_desc          (demod0_desc),
      .m0_esn0          (demod0_esn0),
      .m0_marked        (demod0_marked),
      .m0_coef_error    (demod0_coef_error),
      .m1_valid         (demod1_valid),
      .m1_kind          (demod1_kind),
      .m1_slot          (demod1_slot),
      .m1_modulation    (demod1_modulation),
      .m1_current       (demod1_current),
      .m1_previous      (demod1_previous),
      .m1_decision      (demod1_decision),
      .m1_last          (demod1_last),
      .m1_desc          (demod1_desc),
      .m1_esn0          (demod1_esn0),
      .m1_marked        (demod1_marked),
      .m1_coef_error    (demod1_coef_error)
  );
`endif

  // Soft decisions and records
  bmcd_soft soft_output (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s0_valid             (demod0_valid),
      .s0_kind              (demod0_kind),
      .s0_slot              (demod0_slot),
      .s0_modulation        (demod0_modulation),
      .s0_current           (demod0_current),
      .s0_previous          (demod0_previous),
      .s0_decision          (demod0_decision),
      .s0_last              (demod0_last),
      .s0_desc              (demod0_desc),
      .s0_esn0              (demod0_esn0),
      .s0_marked            (demod0_marked),
      .s0_coef_error        (demod0_coef_error),
      .s1_valid             (demod1_valid),
      .s1_kind              (demod1_kind),
      .s1_slot              (demod1_slot),
      .s1_modulation        (demod1_modulation),
      .s1_current           (demod1_current),
      .s1_previous          (demod1_previous),
      .s1_decision          (demod1_decision),
      .s1_last              (demod1_last),
      .s1_desc              (demod1_desc),
      .s1_esn0              (demod1_esn0),
      .s1_marked            (demod1_marked),
      .s1_coef_error        (demod1_coef_error),
      .cfg_llr_scale        (cfg_llr_scale),
      .cfg_esn0_threshold   (cfg_esn0_threshold),
      .cfg_sat_threshold    (cfg_soft_sat_threshold),
      .stat_clear_records   (stat_clear_soft_records),
      .stat_clear_overflow  (stat_clear_soft_overflow),
      .stat_clear_no_signal (stat_clear_soft_no_signal),
      .stat_clear_saturation(stat_clear_soft_saturation),
      .stat_clear_plan_error(stat_clear_soft_plan_error),
      .stat_clear_relock    (stat_clear_soft_relock),
      .stat_clear_dropped   (stat_clear_soft_dropped),
      .stat_records         (stat_soft_records),
      .stat_overflow        (stat_soft_overflow),
      .stat_no_signal       (stat_soft_no_signal),
      .stat_saturation      (stat_soft_saturation),
      .stat_plan_error      (stat_soft_plan_error),
      .stat_relock          (stat_soft_relock),
      .stat_dropped         (stat_soft_dropped),
      .stat_drop_event      (stat_soft_drop_event),
      .m_soft_tvalid        (m_soft_tvalid),
      .m_soft_tready        (m_soft_tready),
      .m_soft_tdata         (m_soft_tdata),
      .m_soft_tlast         (m_soft_tlast)
  );

  // Timing monitors
  bmcd_tmon #(
      .DESC_W(BMCD_DESC_W)
  ) tmon (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s0_valid             (post0_valid),
      .s0_marker            (post0_marker),
      .s0_slot              (post0_slot),
      .s0_tag               (post0_tag),
      .s0_rate              (post0_rate),
      .s0_on_time           (post0_on_time),
      .s0_data              (post0_data),
      .s0_saturated         (post0_saturated),
      .s0_coef_error        (post0_coef_error),
      .s0_desc              (post0_desc),
      .s1_valid             (post1_valid),
      .s1_marker            (post1_marker),
      .s1_slot              (post1_slot),
      .s1_tag               (post1_tag),
      .s1_rate              (post1_rate),
      .s1_on_time           (post1_on_time),
      .s1_data              (post1_data),
      .s1_saturated         (post1_saturated),
      .s1_coef_error        (post1_coef_error),
      .s1_desc              (post1_desc),
      .frame_relock         (frame_relock),
      .cfg_frame_ticks      (frame_ticks),
      .cfg_signal_level     (cfg_signal_level),
      .cfg_uw_threshold     (cfg_uw_threshold),
      .m_meas_valid         (meas_valid),
      .m_meas_type          (meas_type),
      .m_meas_cause         (meas_cause),
      .m_meas_outside       (meas_outside),
      .m_meas_terminal      (meas_terminal),
      .m_meas_frame         (meas_frame),
      .m_meas_slot          (meas_slot),
      .m_meas_time_slot     (meas_time_slot),
      .m_meas_offset        (meas_offset),
      .m_meas_fraction      (meas_fraction),
      .m_meas_frequency     (meas_frequency),
      .stat_clear_measured  (stat_clear_tmon_measured),
      .stat_clear_no_monitor(stat_clear_tmon_no_monitor),
      .stat_clear_no_signal (stat_clear_tmon_no_signal),
      .stat_clear_outside   (stat_clear_tmon_outside),
      .stat_clear_lost      (stat_clear_tmon_lost),
      .stat_measured        (stat_tmon_measured),
      .stat_no_monitor      (stat_tmon_no_monitor),
      .stat_no_signal       (stat_tmon_no_signal),
      .stat_outside         (stat_tmon_outside),
      .stat_lost            (stat_tmon_lost)
  );

  // Timing reports
  bmcd_rpt rpt (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_meas_valid      (meas_valid),
      .s_meas_type       (meas_type),
      .s_meas_cause      (meas_cause),
      .s_meas_outside    (meas_outside),
      .s_meas_terminal   (meas_terminal),
      .s_meas_frame      (meas_frame),
      .s_meas_slot       (meas_slot),
      .s_meas_time_slot  (meas_time_slot),
      .s_meas_offset     (meas_offset),
      .s_meas_fraction   (meas_fraction),
      .s_meas_frequency  (meas_frequency),
      .frame_start       (frame_start),
      .frame_number      (frame_number),
      .cfg_period_frames (cfg_period_frames),
      .plan_erasing      (status_erasing),
      .m_report_tvalid   (m_report_tvalid),
      .m_report_tready   (m_report_tready),
      .m_report_tdata    (m_report_tdata),
      .m_report_tlast    (m_report_tlast),
      .stat_clear_dropped(stat_clear_rpt_dropped),
      .stat_clear_late   (stat_clear_rpt_late),
      .stat_clear_lost   (stat_clear_rpt_lost),
      .stat_dropped      (stat_rpt_dropped),
      .stat_late         (stat_rpt_late),
      .stat_lost         (stat_rpt_lost),
      .stat_drop_event   (stat_rpt_drop_event)
  );

endmodule
