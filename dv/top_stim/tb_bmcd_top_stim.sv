// Terminal generator check against the channelizer model

package bmcd_top_stim_pkg;

  import bmcd_model_pkg::*;
  import bmcd_top_pkg::*;

  `include "bmcd_defs.vh"
  `include "bmcd_filter_tables.vh"

  localparam real PI = 3.14159265358979323846;
  localparam int RRC_HALF = (BMCD_RRC_TAPS - 1) / 2;

  // One burst under test with the slot samples that carry it
  class stim_probe;
    bmcd_burst burst;
    int x_re[$];
    int x_im[$];
    real v_re[int];
    real v_im[int];
    real y_re[];
    real y_im[];
    real evm;
    real mer_db;
    real gain_re;
    real gain_im;
    real measured_offset;

    function new(bmcd_burst burst);
      this.burst = burst;
    endfunction

    // Halfbands at the kept phases, keyed by represented tick
    function void decimate();
      real h1_re[int];
      real h1_im[int];
      real acc_re;
      real acc_im;
      int ticks;
      int represented;
      ticks = x_re.size();
      for (int n = 0; n < ticks; n++) begin
        represented = n - 12;
        if (burst.rate == BMCD_RATE_4096) begin
          v_re[represented] = x_re[n];
          v_im[represented] = x_im[n];
          continue;
        end
        if (n < BMCD_HB1_TAPS - 1) continue;
        represented = n - 12 - BMCD_HB1_DELAY;
        if (represented % 2 != 0) continue;
        acc_re = 0.0;
        acc_im = 0.0;
        for (int i = 0; i < BMCD_HB1_TAPS; i++) begin
          acc_re += bmcd_hb1_coef(i) * real'(x_re[n-i]);
          acc_im += bmcd_hb1_coef(i) * real'(x_im[n-i]);
        end
        h1_re[represented] = acc_re / 2.0 ** BMCD_HB1_FRAC;
        h1_im[represented] = acc_im / 2.0 ** BMCD_HB1_FRAC;
      end
      if (burst.rate == BMCD_RATE_2048) begin
        v_re = h1_re;
        v_im = h1_im;
        return;
      end

      // Second halfband on the kept outputs of the first, two ticks apart
      foreach (h1_re[t]) begin
        if (!h1_re.exists(t - 2 * (BMCD_HB2_TAPS - 1))) continue;
        represented = t - 2 * BMCD_HB2_DELAY;
        if (((represented % 4) + 4) % 4 != 0) continue;
        acc_re = 0.0;
        acc_im = 0.0;
        for (int i = 0; i < BMCD_HB2_TAPS; i++) begin
          acc_re += bmcd_hb2_coef(i) * h1_re[t-2*i];
          acc_im += bmcd_hb2_coef(i) * h1_im[t-2*i];
        end
        v_re[represented] = acc_re / 2.0 ** BMCD_HB2_FRAC;
        v_im[represented] = acc_im / 2.0 ** BMCD_HB2_FRAC;
      end
    endfunction

    // Matched filter outputs at the on-time ticks, shifted by delay symbols
    function void match(real taps[BMCD_RRC_TAPS]);
      int step;
      int centre;
      int tick;
      step = 1 << burst.rate;
      y_re = new[burst.length];
      y_im = new[burst.length];
      for (int j = 0; j < burst.length; j++) begin
        centre  = burst.start + j * bmcd_burst::symbol_cycles(burst.rate) / BMCD_TICK_CYCLES;
        y_re[j] = 0.0;
        y_im[j] = 0.0;
        for (int i = -RRC_HALF; i <= RRC_HALF; i++) begin
          tick = centre + i * step;
          if (!v_re.exists(tick))
            $fatal(1, "stim: slot %0d has no sample at tick %0d", burst.slot, tick);
          y_re[j] += taps[i+RRC_HALF] * v_re[tick];
          y_im[j] += taps[i+RRC_HALF] * v_im[tick];
        end
      end
    endfunction

    // Error vector magnitude after a least-squares complex gain
    function real error_vector();
      real sent_re;
      real sent_im;
      real norm;
      real error;
      real wanted;
      real e_re;
      real e_im;
      gain_re = 0.0;
      gain_im = 0.0;
      norm = 0.0;
      foreach (y_re[j]) begin
        sent_re = $cos(2.0 * PI * burst.symbols[j] / burst.points());
        sent_im = $sin(2.0 * PI * burst.symbols[j] / burst.points());
        gain_re += sent_re * y_re[j] + sent_im * y_im[j];
        gain_im += sent_re * y_im[j] - sent_im * y_re[j];
        norm += 1.0;
      end
      gain_re /= norm;
      gain_im /= norm;
      error = 0.0;
      foreach (y_re[j]) begin
        sent_re = $cos(2.0 * PI * burst.symbols[j] / burst.points());
        sent_im = $sin(2.0 * PI * burst.symbols[j] / burst.points());
        e_re = y_re[j] - (gain_re * sent_re - gain_im * sent_im);
        e_im = y_im[j] - (gain_re * sent_im + gain_im * sent_re);
        error += e_re * e_re + e_im * e_im;
      end
      wanted = norm * (gain_re * gain_re + gain_im * gain_im);
      return $sqrt(error / wanted);
    endfunction

    // Carrier phase and frequency from a line through the unwrapped symbol phases
    function void carrier_fit(output real phase, output real frequency_hz);
      real angle;
      real previous;
      real unwrapped;
      real sum_x;
      real sum_y;
      real sum_xx;
      real sum_xy;
      real slope;
      real count;
      real c_re;
      real c_im;
      sum_x = 0.0;
      sum_y = 0.0;
      sum_xx = 0.0;
      sum_xy = 0.0;
      previous = 0.0;
      foreach (y_re[j]) begin
        c_re = $cos(2.0 * PI * burst.symbols[j] / burst.points());
        c_im = $sin(2.0 * PI * burst.symbols[j] / burst.points());
        angle = $atan2(y_im[j] * c_re - y_re[j] * c_im, y_re[j] * c_re + y_im[j] * c_im);
        unwrapped = angle + 2.0 * PI * $floor((previous - angle) / (2.0 * PI) + 0.5);
        previous = unwrapped;
        sum_x += j;
        sum_y += unwrapped;
        sum_xx += real'(j) * j;
        sum_xy += j * unwrapped;
      end
      count = y_re.size();
      slope = (count * sum_xy - sum_x * sum_y) / (count * sum_xx - sum_x * sum_x);
      phase = (sum_y - slope * sum_x) / count;
      frequency_hz = slope / (2.0 * PI) * 327.68e6 / bmcd_burst::symbol_cycles(burst.rate);
    endfunction
  endclass

  function automatic real wrap_angle(real angle);
    return angle - 2.0 * PI * $floor(angle / (2.0 * PI) + 0.5);
  endfunction

  // Windowed RRC of the matched filter at any delay, in symbols
  function automatic void shifted_taps(real delay, output real taps[BMCD_RRC_TAPS]);
    real t;
    real sum;
    sum = 0.0;
    for (int i = -RRC_HALF; i <= RRC_HALF; i++) begin
      t = i / 2.0;
      sum += bmcd_pulse_math::rrc(t, 0.25) * bmcd_pulse_math::kaiser(t, BMCD_RRC_SPAN, 2.0);
    end
    for (int i = -RRC_HALF; i <= RRC_HALF; i++) begin
      t = delay - i / 2.0;
      taps[i+RRC_HALF] =
          bmcd_pulse_math::rrc(t, 0.25) * bmcd_pulse_math::kaiser(t, BMCD_RRC_SPAN, 2.0) / sum;
    end
  endfunction

  function automatic void table_taps(output real taps[BMCD_RRC_TAPS]);
    for (int i = 0; i < BMCD_RRC_TAPS; i++) taps[i] = bmcd_rrc_coef(i) / 2.0 ** BMCD_RRC_FRAC;
  endfunction

  function automatic real evm_at(stim_probe probe, real delay);
    real taps[BMCD_RRC_TAPS];
    shifted_taps(delay, taps);
    probe.match(taps);
    return probe.error_vector();
  endfunction

  // Delay of least error, grid then golden section
  function automatic real timing_search(stim_probe probe);
    real best;
    real best_evm;
    real value;
    real low;
    real high;
    real inner_low;
    real inner_high;
    real evm_low;
    real evm_high;
    real ratio;
    best = 0.0;
    best_evm = 1e9;
    for (int g = -20; g <= 20; g++) begin
      value = evm_at(probe, g * 0.01);
      if (value < best_evm) begin
        best_evm = value;
        best = g * 0.01;
      end
    end
    ratio = 0.5 * ($sqrt(5.0) - 1.0);
    low = best - 0.01;
    high = best + 0.01;
    inner_low = high - ratio * (high - low);
    inner_high = low + ratio * (high - low);
    evm_low = evm_at(probe, inner_low);
    evm_high = evm_at(probe, inner_high);
    while (high - low > 1e-5) begin
      if (evm_low < evm_high) begin
        high = inner_high;
        inner_high = inner_low;
        evm_high = evm_low;
        inner_low = high - ratio * (high - low);
        evm_low = evm_at(probe, inner_low);
      end else begin
        low = inner_low;
        inner_low = inner_high;
        evm_low = evm_high;
        inner_high = low + ratio * (high - low);
        evm_high = evm_at(probe, inner_high);
      end
    end
    return 0.5 * (low + high);
  endfunction

endpackage

module tb_bmcd_top_stim;

  import bmcd_model_pkg::*;
  import bmcd_top_pkg::*;
  import bmcd_top_stim_pkg::*;

  `include "bmcd_defs.vh"

  localparam int L_TS = 20;
  localparam int N_TS = 32;
  localparam int FRAME_TICKS = BMCD_UNIT_TICKS * N_TS * L_TS;
  localparam int PROBE_START = 128;
  localparam real SLOT_RMS = 20.0;

  // Probe slots by rate (rows) and offset 0, +5%, -5% (columns)
  localparam int PROBE_SLOTS[3][3] = '{'{0, 7, 14}, '{21, 28, 32}, '{39, 46, 57}};
  localparam real PROBE_OFFSETS[3] = '{0.0, 0.05, -0.05};

  // Tolerances
  localparam real TIMING_LIMIT = 0.01;
  localparam real EVM_LIMIT = 0.015;
  // Pooled over three probes of 256, 256 and 220 symbols the MER has a spread of 0.16 dB
  localparam real MER_MARGIN_DB = 0.5;
  localparam real PHASE_LIMIT = 0.01;
  localparam real FREQUENCY_LIMIT = 0.02;
  localparam int FREQUENCY_SLOT = 50;
  localparam real FREQUENCY_OFFSET = 2048.0;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int seed;
  string mode;
  string coef_file;
  int cycles;
  real esn0_db;
  longint watchdog;
  longint cycle_count;
  int errors;

  bmcd_beam beam;
  bmcd_in_model front;
  bmcd_pfb_model pfb;
  bmcd_fft_model fft;
  logic [15:0] prototype[BMCD_PROTO_TAPS/2];
  stim_probe probes[$];
  stim_probe by_slot[int];

  // Read h[0..511] and refuse a short or unreadable file
  task automatic load_prototype(string path);
    for (int i = 0; i < BMCD_PROTO_TAPS / 2; i++) prototype[i] = 16'hxxxx;
    $readmemh(path, prototype);
    for (int i = 0; i < BMCD_PROTO_TAPS / 2; i++) begin
      if ($isunknown(prototype[i])) $fatal(1, "stim: %s has no word %0d", path, i);
      pfb.coef[i] = bmcd_sext(prototype[i], BMCD_COEF_W);
    end
    pfb.load_rows();
    $display("INFO prototype read from %s, h[511] = %0d", path, pfb.coef[511]);
  endtask

  // Fill a slot with back-to-back bursts of random rate and modulation
  task automatic fill_slot(int slot, int frames_needed, bmcd_terminal terminal);
    bmcd_burst burst;
    int rate;
    int length;
    for (int frame = 0; frame < frames_needed; frame++)
      for (int t = 0; t < N_TS; t++) begin
        rate   = $urandom % 3;
        length = (L_TS * 4) >> rate;
        if (length > BMCD_MAX_BURST) length = BMCD_MAX_BURST;
        burst = terminal.make_burst(
            slot,
            rate,
            $urandom % 2,
            BMCD_TYPE_DATA,
            length,
            frame,
            BMCD_UNIT_TICKS * L_TS * t,
            FRAME_TICKS
        );
        beam.add(burst);
      end
  endtask

  task automatic build_probes(real noise_rms);
    bmcd_terminal terminal;
    bmcd_burst burst;
    stim_probe probe;
    int length;
    for (int rate = 0; rate < 3; rate++)
      for (int column = 0; column < 3; column++) begin
        terminal = new(100 + 3 * rate + column);
        terminal.timing_offset = PROBE_OFFSETS[column];
        terminal.amplitude = (noise_rms > 0.0) ?
            bmcd_terminal::amplitude_for(esn0_db, rate, noise_rms) : SLOT_RMS;
        length = (rate == 2) ? 220 : 256;
        burst = terminal.make_burst(
            PROBE_SLOTS[rate][column],
            rate,
            column % 2,
            BMCD_TYPE_DATA,
            length,
            0,
            PROBE_START,
            FRAME_TICKS
        );
        beam.add(burst);
        probe = new(burst);
        probes.push_back(probe);
        by_slot[burst.slot] = probe;
      end

    // Residual frequency of 1e-3 of the symbol rate at 2.048 Msymbol/s
    terminal = new(110);
    terminal.frequency_offset = FREQUENCY_OFFSET;
    terminal.amplitude = (noise_rms > 0.0) ? bmcd_terminal::amplitude_for(esn0_db, 1, noise_rms) :
        SLOT_RMS;
    burst = terminal.make_burst(FREQUENCY_SLOT, 1, BMCD_MOD_QPSK, BMCD_TYPE_DATA, 256, 0,
                                PROBE_START, FRAME_TICKS);
    beam.add(burst);
    probe = new(burst);
    probes.push_back(probe);
    by_slot[burst.slot] = probe;
  endtask

  // Generator alone over a fully loaded beam
  task automatic run_speed();
    bmcd_terminal terminal;
    int adc_i;
    int adc_q;
    real expected;
    beam = new(-16000, 0.0);
    for (int slot = 0; slot < BMCD_SLOTS; slot++) begin
      terminal = new(slot);
      terminal.amplitude = SLOT_RMS;
      fill_slot(slot, (cycles / (FRAME_TICKS * BMCD_TICK_CYCLES)) + 1, terminal);
    end
    $display("INFO %0d bursts queued on 64 slots", beam.pending.size());
    while (beam.now < cycles) begin
      @(posedge clk);
      if (beam.now == 0) beam.clear_statistics();
      beam.next(adc_i, adc_q);
      cycle_count++;
      if (beam.now % 20000 == 0)
        $display(
            "INFO cycle %0d, %0d bursts active, beam RMS %0.1f",
            beam.now,
            beam.active.size(),
            beam.rms()
        );
    end
    expected = SLOT_RMS * $sqrt(64.0);
    $display("MEASURE beam_rms %0.2f expected %0.2f", beam.rms(), expected);
    $display("MEASURE adc_clipped %0d of %0d", beam.clipped, 2 * beam.samples);
    if (beam.rms() < 0.95 * expected || beam.rms() > 1.05 * expected) begin
      $display("ERROR: beam RMS %0.2f, expected %0.2f", beam.rms(), expected);
      errors++;
    end
  endtask

  // Generator through the channelizer model and a float post chain
  task automatic run_chain(bit with_noise);
    bmcd_terminal terminal;
    bmcd_in_sample conditioned;
    int adc_i;
    int adc_q;
    longint end_cycle;
    int tick;
    bit tick_last;
    real noise_rms;
    real offset_error;
    real phase;
    real phase_error;
    real frequency_hz;
    real pooled_error;
    real pooled_mer;
    int pooled_count;
    real taps[BMCD_RRC_TAPS];
    string label;

    noise_rms = with_noise ? SLOT_RMS * 2.0 : 0.0;
    beam = new(-16000, noise_rms);
    build_probes(noise_rms);
    for (int slot = 0; slot < BMCD_SLOTS; slot++)
      if (!by_slot.exists(slot)) begin
        terminal = new(slot);
        terminal.amplitude = SLOT_RMS;
        fill_slot(slot, 1, terminal);
      end

    end_cycle = 0;
    foreach (probes[p])
      if (probes[p].burst.last_cycle > end_cycle) end_cycle = probes[p].burst.last_cycle;
    end_cycle += 3 * BMCD_CHAIN_DELAY_1024 * BMCD_TICK_CYCLES;
    $display("INFO chain run to cycle %0d, noise RMS %0.1f", end_cycle, noise_rms);

    // Beam through bmcd_in, pfb and fft models
    while (beam.now < end_cycle) begin
      @(posedge clk);
      if (beam.now == 0) beam.clear_statistics();
      tick_last = (beam.now >= BMCD_TICK_POINT) &&
          ((beam.now - BMCD_TICK_POINT) % BMCD_TICK_CYCLES == 0);
      tick = int'((beam.now - BMCD_TICK_POINT) / BMCD_TICK_CYCLES);
      beam.next(adc_i, adc_q);
      conditioned = front.step(1'b1, {6'd0, 10'(adc_q), 6'd0, 10'(adc_i)}, tick_last,
                               {8'd0, 18'(tick % FRAME_TICKS)});
      pfb.push(conditioned.y_i, conditioned.y_q);
      cycle_count++;
      if (!tick_last) continue;
      pfb.tick(tick % FRAME_TICKS);
      fft.run(pfb.u_i, pfb.u_q);
      foreach (by_slot[slot]) begin
        by_slot[slot].x_re.push_back(int'(bmcd_sat(bmcd_rnd(fft.x_re[slot], 2), 16)));
        by_slot[slot].x_im.push_back(int'(bmcd_sat(bmcd_rnd(fft.x_im[slot], 2), 16)));
      end
      if (tick % 500 == 0)
        $display(
            "INFO tick %0d, %0d bursts active, beam RMS %0.1f", tick, beam.active.size(), beam.rms()
        );
    end
    $display("MEASURE beam_rms %0.2f", beam.rms());
    $display("MEASURE adc_clipped %0d", beam.clipped);
    // A loaded beam at this level peaks past the ADC range about once in 10^6 samples
    if (beam.clipped > 2 * beam.samples / 100000) begin
      $display("ERROR: %0d ADC samples clipped", beam.clipped);
      errors++;
    end

    // On-time samples and timing of every probe
    pooled_error = 0.0;
    pooled_count = 0;
    table_taps(taps);
    foreach (probes[p]) begin
      probes[p].decimate();
      probes[p].match(taps);
      probes[p].evm = probes[p].error_vector();
      probes[p].mer_db = -20.0 * $log10(probes[p].evm);
      probes[p].measured_offset = timing_search(probes[p]);
      offset_error = probes[p].measured_offset - probes[p].burst.timing_offset;
      label = $sformatf(
          "rate%0d_slot%0d_offset%0d",
          probes[p].burst.rate,
          probes[p].burst.slot,
          $rtoi(
              $floor(probes[p].burst.timing_offset * 100.0 + 0.5)
          )
      );
      $display("MEASURE %s on_time_evm %0.4f mer_db %0.2f timing_set %0.4f timing_measured %0.5f",
               label, probes[p].evm, probes[p].mer_db, probes[p].burst.timing_offset,
               probes[p].measured_offset);
      probes[p].carrier_fit(phase, frequency_hz);
      phase_error = wrap_angle(phase - probes[p].burst.carrier_phase);
      $display("MEASURE %s carrier_phase_error_rad %0.5f frequency_hz %0.1f set %0.1f", label,
               phase_error, frequency_hz, probes[p].burst.frequency_offset);
      if (!with_noise && (phase_error > PHASE_LIMIT || phase_error < -PHASE_LIMIT)) begin
        $display("ERROR: %s carrier phase off by %0.5f rad", label, phase_error);
        errors++;
      end
      if (!with_noise && probes[p].burst.frequency_offset != 0.0 &&
          (frequency_hz > (1.0 + FREQUENCY_LIMIT) * probes[p].burst.frequency_offset ||
           frequency_hz < (1.0 - FREQUENCY_LIMIT) * probes[p].burst.frequency_offset)) begin
        $display("ERROR: %s frequency %0.1f Hz, set %0.1f Hz", label, frequency_hz,
                 probes[p].burst.frequency_offset);
        errors++;
      end
      // A residual frequency turns the gain, so that probe is left out of the timing check
      if (!with_noise && probes[p].burst.frequency_offset == 0.0 &&
          (offset_error > TIMING_LIMIT || offset_error < -TIMING_LIMIT)) begin
        $display("ERROR: %s timing error %0.5f symbol", label, offset_error);
        errors++;
      end
      if (!with_noise && probes[p].burst.timing_offset == 0.0 &&
          probes[p].burst.frequency_offset == 0.0 && probes[p].evm > EVM_LIMIT) begin
        $display("ERROR: %s on-time EVM %0.4f above %0.4f", label, probes[p].evm, EVM_LIMIT);
        errors++;
      end
      if (probes[p].burst.timing_offset == 0.0 && probes[p].burst.frequency_offset == 0.0) begin
        pooled_error += probes[p].evm * probes[p].evm;
        pooled_count++;
      end
    end

    // Noise level against the Es/N0 set on the probes
    if (with_noise) begin
      pooled_mer = -10.0 * $log10(pooled_error / pooled_count);
      $display("MEASURE pooled_mer_db %0.2f esn0_db %0.2f", pooled_mer, esn0_db);
      if (pooled_mer > esn0_db + MER_MARGIN_DB || pooled_mer < esn0_db - MER_MARGIN_DB) begin
        $display("ERROR: pooled MER %0.2f dB, Es/N0 set to %0.2f dB", pooled_mer, esn0_db);
        errors++;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "grid";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 15.0;
    void'($urandom(seed));
    errors = 0;
    cycle_count = 0;
    watchdog = 400000;
    $display("INFO stimulus bench, mode %s, seed %0d", mode, seed);

    front = new();
    front.dc_enable = 0;
    pfb = new();
    fft = new();
    if (!$value$plusargs("coef_file=%s", coef_file))
      coef_file = "dv/tests/cases/coef/prototype_h0_511.hex";
    load_prototype(coef_file);

    case (mode)
      "speed": run_speed();
      "grid":  run_chain(1'b0);
      "noise": run_chain(1'b1);
      default: $fatal(1, "stim: unknown mode %s", mode);
    endcase

    if (errors != 0) $fatal(1, "stim: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk)
    if (cycle_count > watchdog)
      $fatal(1, "stim: watchdog at cycle %0d", cycle_count);

endmodule
