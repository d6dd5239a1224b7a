// Lane output monitor

class bmcd_post_monitor;
  virtual bmcd_post_tb_if vif;
  bmcd_post_scoreboard scoreboard;
  int quiet_errors;
  int inject;
  int erase_peak[2];

  function new(virtual bmcd_post_tb_if vif, bmcd_post_scoreboard scoreboard);
    this.vif = vif;
    this.scoreboard = scoreboard;
    quiet_errors = 0;
    inject = 0;
    erase_peak = '{0, 0};
  endfunction

  // Sample both lanes, nothing may leave right after a reset cycle
  function void sample (longint cycle, bit after_reset);
    bmcd_post_beat beat;
    foreach (erase_peak[lane])
    if (int'(vif.erase_count[lane]) > erase_peak[lane])
      erase_peak[lane] = int'(vif.erase_count[lane]);
    if (after_reset) begin
      if (vif.m_valid !== 2'b00 || vif.term_req !== 1'b0 || vif.phase_req !== 1'b0) begin
        $display("ERROR cycle %0d: output during reset or in the cycle after it", cycle);
        quiet_errors++;
      end
      return;
    end
    scoreboard.check_missing(cycle);
    for (int lane = 0; lane < 2; lane++) begin
      if (vif.m_valid[lane] !== 1'b1) continue;
      beat = new();
      beat.marker = vif.m_marker[lane];
      beat.slot = int'(vif.m_slot[lane]);
      beat.tag = vif.m_tag[lane];
      beat.rate = int'(vif.m_rate[lane]);
      beat.on_time = vif.m_on_time[lane];
      beat.data_i = int'(signed'(vif.m_data[lane][15:0]));
      beat.data_q = int'(signed'(vif.m_data[lane][31:16]));
      beat.saturated = vif.m_saturated[lane];
      beat.coef_error = vif.m_coef_error[lane];
      beat.desc = vif.m_desc[lane];

      // Corrupt one chosen beat to prove that the comparison can fail
      if (lane == 0 && inject > 0 && scoreboard.compared[0] + 1 == inject) begin
        beat.data_i ^= 1;
        $display("INFO cycle %0d: lane 0 beat %0d corrupted on purpose", cycle, inject);
      end
      scoreboard.check(lane, beat, cycle);
    end
  endfunction
endclass
