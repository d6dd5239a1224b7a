// Top-level tests

package bmcd_tests_pkg;

  import bmcd_model_pkg::*;
  import bmcd_top_pkg::*;
  import bmcd_slot_pkg::*;
  import bmcd_mon_pkg::*;
  import bmcd_env_pkg::*;

  `include "bmcd_defs.vh"

  `include "bmcd_test_base.sv"
  `include "bmcd_test_traffic.sv"
  `include "bmcd_test_plans.sv"
  `include "bmcd_test_corners.sv"
  `include "bmcd_test_faults.sv"
  `include "bmcd_test_ambiguity.sv"
  `include "bmcd_test_strobe_faults.sv"
  `include "bmcd_test_forced.sv"
  `include "bmcd_test_soft_margin.sv"
  `include "bmcd_test_force_relock.sv"
  `include "bmcd_test_silence_abort.sv"
  `include "bmcd_test_slot_zero.sv"
  `include "bmcd_test_monitors.sv"
  `include "bmcd_test_report_stall.sv"
  `include "bmcd_test_closed_loop.sv"
  `include "bmcd_test_preamble.sv"
  `include "bmcd_test_plan_upsets.sv"
  `include "bmcd_test_drain_edges.sv"
  `include "bmcd_test_interface.sv"
  `include "bmcd_test_zero_sum.sv"
  `include "bmcd_test_reset_edges.sv"
  `include "bmcd_test_idle_frames.sv"
  `include "bmcd_test_force_marker.sv"
  `include "bmcd_test_frame_length.sv"
  `include "bmcd_test_report_rules.sv"
  `include "bmcd_test_relock_storm.sv"
  `include "bmcd_test_storm_lag.sv"
  `include "bmcd_test_reject_entry.sv"

  // Test by name
  function automatic bmcd_test create(string name, bmcd_env env);
    bmcd_test_full_load full_load;
    bmcd_test_ser ser;
    bmcd_test_min_slot min_slot;
    bmcd_test_plan_rewrite plan_rewrite;
    bmcd_test_checker_rules checker_rules;
    bmcd_test_rate_edge rate_edge;
    bmcd_test_coef_error coef_error;
    bmcd_test_reset_traffic reset_traffic;
    bmcd_test_bad_input bad_input;
    bmcd_test_strobe strobe;
    bmcd_test_ambiguity ambiguity;
    bmcd_test_strobe_faults strobe_faults;
    bmcd_test_relock_long relock_long;
    bmcd_test_silence silence;
    bmcd_test_soft_margin soft_margin;
    bmcd_test_soft_overflow soft_overflow;
    bmcd_test_rate_wrap rate_wrap;
    bmcd_test_replace replace;
    bmcd_test_forced_off forced_off;
    bmcd_test_force_relock force_relock;
    bmcd_test_silence_abort silence_abort;
    bmcd_test_slot_zero slot_zero;
    bmcd_test_timing_sweep timing_sweep;
    bmcd_test_timing_wrap timing_wrap;
    bmcd_test_period_edge period_edge;
    bmcd_test_acquisition acquisition;
    bmcd_test_monitor_count monitor_count;
    bmcd_test_drain_edge drain_edge;
    bmcd_test_drain_edge_ts0 drain_edge_ts0;
    bmcd_test_drain_edge_late drain_edge_late;
    bmcd_test_report_stall report_stall;
    bmcd_test_closed_loop closed_loop;
    bmcd_test_preamble_ser preamble_ser;
    bmcd_test_frequency_release frequency_release;
    bmcd_test_early_late early_late;
    bmcd_test_plan_upset_corrected plan_upset_corrected;
    bmcd_test_plan_upset_erasure plan_upset_erasure;
    bmcd_test_plan_upset_stall plan_upset_stall;
    bmcd_test_plan_upset_dense plan_upset_dense;
    bmcd_test_iface_cutoff iface_cutoff;
    bmcd_test_iface_swap iface_swap;
    bmcd_test_iface_reject iface_reject;
    bmcd_test_iface_force iface_force;
    bmcd_test_iface_terminal iface_terminal;
    bmcd_test_iface_phase iface_phase;
    bmcd_test_plan_upset_triple plan_upset_triple;
    bmcd_test_force_marker force_marker;
    bmcd_test_frame_length frame_length;
    bmcd_test_plan_upset_relock plan_upset_relock;
    bmcd_test_zero_sum zero_sum;
    bmcd_test_reset_edges reset_edges;
    bmcd_test_idle_frames idle_frames;
    bmcd_test_report_plan_error report_plan_error;
    bmcd_test_report_long_run report_long_run;
    bmcd_test_report_relock_edge report_relock_edge;
    bmcd_test_report_wait_past_drain report_wait_past_drain;
    bmcd_test_relock_storm report_relock_storm;
    bmcd_test_relock_storm_slow report_relock_storm_slow;
    bmcd_test_storm_lag relock_storm_lag;
    bmcd_test_reject_entry_edge reject_entry_edge;
    bmcd_test_reject_entry_random reject_entry_random;
    case (name)
      "full_load": begin
        full_load = new(env);
        return full_load;
      end
      "ser": begin
        ser = new(env);
        return ser;
      end
      "min_slot": begin
        min_slot = new(env);
        return min_slot;
      end
      "plan_rewrite": begin
        plan_rewrite = new(env);
        return plan_rewrite;
      end
      "checker_rules": begin
        checker_rules = new(env);
        return checker_rules;
      end
      "rate_edge": begin
        rate_edge = new(env);
        return rate_edge;
      end
      "coef_error": begin
        coef_error = new(env);
        return coef_error;
      end
      "reset_traffic": begin
        reset_traffic = new(env);
        return reset_traffic;
      end
      "bad_input": begin
        bad_input = new(env);
        return bad_input;
      end
      "strobe": begin
        strobe = new(env);
        return strobe;
      end
      "ambiguity": begin
        ambiguity = new(env);
        return ambiguity;
      end
      "strobe_faults": begin
        strobe_faults = new(env);
        return strobe_faults;
      end
      "relock_long": begin
        relock_long = new(env);
        return relock_long;
      end
      "silence": begin
        silence = new(env);
        return silence;
      end
      "silence_abort": begin
        silence_abort = new(env);
        return silence_abort;
      end
      "soft_margin": begin
        soft_margin = new(env);
        return soft_margin;
      end
      "soft_overflow": begin
        soft_overflow = new(env);
        return soft_overflow;
      end
      "rate_wrap": begin
        rate_wrap = new(env);
        return rate_wrap;
      end
      "replace": begin
        replace = new(env);
        return replace;
      end
      "forced_off": begin
        forced_off = new(env);
        return forced_off;
      end
      "force_relock": begin
        force_relock = new(env);
        return force_relock;
      end
      "slot_zero": begin
        slot_zero = new(env);
        return slot_zero;
      end
      "timing_sweep": begin
        timing_sweep = new(env);
        return timing_sweep;
      end
      "timing_wrap": begin
        timing_wrap = new(env);
        return timing_wrap;
      end
      "period_edge": begin
        period_edge = new(env);
        return period_edge;
      end
      "acquisition": begin
        acquisition = new(env);
        return acquisition;
      end
      "monitor_count": begin
        monitor_count = new(env);
        return monitor_count;
      end
      "drain_edge": begin
        drain_edge = new(env);
        return drain_edge;
      end
      "drain_edge_ts0": begin
        drain_edge_ts0 = new(env);
        return drain_edge_ts0;
      end
      "drain_edge_late": begin
        drain_edge_late = new(env);
        return drain_edge_late;
      end
      "report_stall": begin
        report_stall = new(env);
        return report_stall;
      end
      "closed_loop": begin
        closed_loop = new(env);
        return closed_loop;
      end
      "preamble_ser": begin
        preamble_ser = new(env);
        return preamble_ser;
      end
      "frequency_release": begin
        frequency_release = new(env);
        return frequency_release;
      end
      "early_late": begin
        early_late = new(env);
        return early_late;
      end
      "plan_upset_corrected": begin
        plan_upset_corrected = new(env);
        return plan_upset_corrected;
      end
      "plan_upset_erasure": begin
        plan_upset_erasure = new(env);
        return plan_upset_erasure;
      end
      "plan_upset_stall": begin
        plan_upset_stall = new(env);
        return plan_upset_stall;
      end
      "plan_upset_dense": begin
        plan_upset_dense = new(env);
        return plan_upset_dense;
      end
      "iface_cutoff": begin
        iface_cutoff = new(env);
        return iface_cutoff;
      end
      "iface_swap": begin
        iface_swap = new(env);
        return iface_swap;
      end
      "iface_reject": begin
        iface_reject = new(env);
        return iface_reject;
      end
      "iface_force": begin
        iface_force = new(env);
        return iface_force;
      end
      "iface_terminal": begin
        iface_terminal = new(env);
        return iface_terminal;
      end
      "iface_phase": begin
        iface_phase = new(env);
        return iface_phase;
      end
      "plan_upset_triple": begin
        plan_upset_triple = new(env);
        return plan_upset_triple;
      end
      "plan_upset_relock": begin
        plan_upset_relock = new(env);
        return plan_upset_relock;
      end
      "zero_sum": begin
        zero_sum = new(env);
        return zero_sum;
      end
      "reset_edges": begin
        reset_edges = new(env);
        return reset_edges;
      end
      "idle_frames": begin
        idle_frames = new(env);
        return idle_frames;
      end
      "force_marker": begin
        force_marker = new(env);
        return force_marker;
      end
      "frame_length": begin
        frame_length = new(env);
        return frame_length;
      end
      "report_plan_error": begin
        report_plan_error = new(env);
        return report_plan_error;
      end
      "report_long_run": begin
        report_long_run = new(env);
        return report_long_run;
      end
      "report_relock_edge": begin
        report_relock_edge = new(env);
        return report_relock_edge;
      end
      "report_wait_past_drain": begin
        report_wait_past_drain = new(env);
        return report_wait_past_drain;
      end
      "report_relock_storm": begin
        report_relock_storm = new(env);
        return report_relock_storm;
      end
      "report_relock_storm_slow": begin
        report_relock_storm_slow = new(env);
        return report_relock_storm_slow;
      end
      "relock_storm_lag": begin
        relock_storm_lag = new(env);
        return relock_storm_lag;
      end
      "reject_entry_edge": begin
        reject_entry_edge = new(env);
        return reject_entry_edge;
      end
      "reject_entry_random": begin
        reject_entry_random = new(env);
        return reject_entry_random;
      end
      default: $fatal(1, "tests: unknown test %s", name);
    endcase
    return null;
  endfunction

endpackage
