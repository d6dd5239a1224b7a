// Front-end reference model

package bmcd_model_pkg;

  `include "bmcd_defs.vh"

  localparam int BMCD_IN_DC_W = 34;
  localparam int BMCD_IN_DC_FRAC = 24;
  localparam int BMCD_IN_DC_SHIFT_MIN = 18;
  localparam int BMCD_IN_DC_SHIFT_MAX = 20;
  localparam int BMCD_IN_GAIN_FRAC = 12;
  localparam int BMCD_IN_CLAMP = 2047;
  localparam int BMCD_IN_WINDOW_MIN = 8;
  localparam int BMCD_IN_WINDOW_MAX = 20;
  localparam int BMCD_FFT_TWIDDLE_ONE = 1 << BMCD_TWIDDLE_FRAC;

  // Round half up by an arithmetic shift
  function automatic longint bmcd_rnd(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  // Clamp to a signed width
  function automatic longint bmcd_sat(longint value, int width);
    longint limit;
    limit = longint'(1) <<< (width - 1);
    if (value > limit - 1) return limit - 1;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // Sign-extend a field of a bus
  function automatic int bmcd_sext(longint value, int width);
    longint field;
    field = value & ((longint'(1) <<< width) - 1);
    if (field >= (longint'(1) <<< (width - 1))) field = field - (longint'(1) <<< width);
    return int'(field);
  endfunction

  function automatic int bmcd_bitreverse6(int value);
    int result;
    result = 0;
    for (int b = 0; b < 6; b++) if (value[b]) result |= 1 << (5 - b);
    return result;
  endfunction

  // One beam sample through bmcd_in
  class bmcd_in_sample;
    int y_i;
    int y_q;
    bit in_saturated;
    bit out_saturated;
    bit gap;
    bit tick_last;
    bit [BMCD_TAG_W-1:0] tick_tag;
    bit tick_saturated;
  endclass

  // Power and peak window of bmcd_in
  class bmcd_power_model;
    int window;
    longint count;
    longint sum;
    longint peak;
    longint power_out;
    longint peak_out;

    function new();
      set_window(BMCD_IN_WINDOW_MIN);
    endfunction

    function void set_window(int value);
      if (value < BMCD_IN_WINDOW_MIN) window = BMCD_IN_WINDOW_MIN;
      else if (value > BMCD_IN_WINDOW_MAX) window = BMCD_IN_WINDOW_MAX;
      else window = value;
      restart();
    endfunction

    function void restart();
      count = 0;
      sum   = 0;
      peak  = 0;
    endfunction

    // Add one output sample, return 1 when a window closes
    function bit add(int y_i, int y_q);
      longint energy;
      energy = longint'(y_i) * y_i + longint'(y_q) * y_q;
      sum += energy;
      if (energy > peak) peak = energy;
      count++;
      if (count == (longint'(1) <<< window)) begin
        if (sum >= (longint'(1) <<< 44)) $fatal(1, "model: power accumulator overflow");
        power_out = sum >> window;
        peak_out  = peak;
        restart();
        return 1;
      end
      return 0;
    endfunction
  endclass

  // Beam conditioning of bmcd_in
  class bmcd_in_model;
    bit dc_enable;
    int dc_shift;
    int gain;
    int sat_threshold;
    longint dc_i;
    longint dc_q;
    bit sat_history[$];

    function new();
      dc_enable = 1;
      dc_shift = BMCD_IN_DC_SHIFT_MIN;
      gain = 1 << BMCD_IN_GAIN_FRAC;
      sat_threshold = 0;
      reset();
    endfunction

    function void reset();
      dc_i = 0;
      dc_q = 0;
      sat_history.delete();
    endfunction

    // DC loop, gain and clamp of one rail
    function int rail(int x, ref longint dc, output bit clamped);
      longint scaled;
      longint error;
      longint fine;
      longint product;
      longint y;
      int shift;
      shift = dc_shift < BMCD_IN_DC_SHIFT_MIN ? BMCD_IN_DC_SHIFT_MIN :
              dc_shift > BMCD_IN_DC_SHIFT_MAX ? BMCD_IN_DC_SHIFT_MAX : dc_shift;
      scaled = longint'(x) <<< BMCD_IN_DC_FRAC;
      if (!dc_enable) dc = 0;
      error = scaled - dc;
      if (dc_enable) dc = dc + (error >>> shift);
      if (dc >= (longint'(1) <<< (BMCD_IN_DC_W - 1)) || dc < -(longint'(1) <<< (BMCD_IN_DC_W - 1)))
        $fatal(1, "model: DC estimate left %0d bits", BMCD_IN_DC_W);
      fine = bmcd_rnd(error, BMCD_IN_DC_FRAC - 4);
      product = fine * gain;
      y = bmcd_rnd(product, 14);
      clamped = (y > BMCD_IN_CLAMP) || (y < -BMCD_IN_CLAMP);
      if (y > BMCD_IN_CLAMP) y = BMCD_IN_CLAMP;
      if (y < -BMCD_IN_CLAMP) y = -BMCD_IN_CLAMP;
      return int'(y);
    endfunction

    // Process one beam cycle
    function bmcd_in_sample step(bit valid, bit [31:0] tdata, bit tick_last,
                                 bit [BMCD_TAG_W-1:0] tick_tag);
      bmcd_in_sample sample;
      int x_i;
      int x_q;
      bit clamp_i;
      bit clamp_q;
      int count;
      sample = new();
      x_i = valid ? bmcd_sext(tdata[9:0], BMCD_ADC_W) : 0;
      x_q = valid ? bmcd_sext(tdata[25:16], BMCD_ADC_W) : 0;
      sample.gap = !valid;
      sample.in_saturated = (x_i == -512) || (x_i == 511) || (x_q == -512) || (x_q == 511);
      sample.y_i = rail(x_i, dc_i, clamp_i);
      sample.y_q = rail(x_q, dc_q, clamp_q);
      sample.out_saturated = clamp_i || clamp_q;

      // Count input saturation over the tick window
      sat_history.push_back(sample.in_saturated);
      if (sat_history.size() > BMCD_TICK_CYCLES) void'(sat_history.pop_front());
      count = 0;
      foreach (sat_history[i]) count += sat_history[i];
      sample.tick_last = tick_last;
      sample.tick_tag = tick_tag;
      sample.tick_saturated = tick_last && (count > sat_threshold);
      return sample;
    endfunction
  endclass

  // Polyphase filter of bmcd_pfb
  class bmcd_pfb_model;
    localparam int HISTORY = BMCD_PROTO_TAPS;

    int coef[BMCD_PROTO_TAPS/2];
    int rows[BMCD_COEF_ROWS][BMCD_BRANCH_TAPS];
    int history_i[HISTORY];
    int history_q[HISTORY];
    int head;
    int shift_state;
    int v_i[BMCD_BRANCHES];
    int v_q[BMCD_BRANCHES];
    int u_i[BMCD_BRANCHES];
    int u_q[BMCD_BRANCHES];
    longint acc_i[BMCD_BRANCHES];
    longint acc_q[BMCD_BRANCHES];

    function new();
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < HISTORY; i++) begin
        history_i[i] = 0;
        history_q[i] = 0;
      end
      head = 0;
    endfunction

    // Rebuild the row table from h[0..511]
    function void load_rows();
      for (int p = 0; p < BMCD_COEF_ROWS; p++)
      for (int k = 0; k < BMCD_BRANCH_TAPS; k++) rows[p][k] = tap(BMCD_BRANCHES * k + p);
    endfunction

    function int tap(int index);
      return (index < BMCD_PROTO_TAPS / 2) ? coef[index] : coef[BMCD_PROTO_TAPS-1-index];
    endfunction

    function void push(int y_i, int y_q);
      head = (head + 1) % HISTORY;
      history_i[head] = y_i;
      history_q[head] = y_q;
    endfunction

    // Sample y[m_n - delay], newest is delay 0
    function int past_i(int delay);
      return history_i[(head-delay+HISTORY)%HISTORY];
    endfunction

    function int past_q(int delay);
      return history_q[(head-delay+HISTORY)%HISTORY];
    endfunction

    // Branch p from a 16-tap row of branch p or 63 - p
    function void branch(int p, int row[BMCD_BRANCH_TAPS], output int out_i, output int out_q);
      longint sum_i;
      longint sum_q;
      int taps;
      sum_i = 0;
      sum_q = 0;
      for (int k = 0; k < BMCD_BRANCH_TAPS; k++) begin
        taps = (p < BMCD_COEF_ROWS) ? row[k] : row[BMCD_BRANCH_TAPS-1-k];
        sum_i += longint'(taps) * past_i(BMCD_BRANCHES * k + p);
        sum_q += longint'(taps) * past_q(BMCD_BRANCHES * k + p);
      end
      if (sum_i >= (longint'(1) <<< 31) || sum_i < -(longint'(1) <<< 31) ||
          sum_q >= (longint'(1) <<< 31) || sum_q < -(longint'(1) <<< 31))
        $fatal(1, "model: pfb accumulator left 32 bits");
      acc_i[p] = sum_i;
      acc_q[p] = sum_q;
      out_i = int'(bmcd_sat(bmcd_rnd(sum_i, BMCD_PFB_SHIFT), BMCD_PFB_W));
      out_q = int'(bmcd_sat(bmcd_rnd(sum_q, BMCD_PFB_SHIFT), BMCD_PFB_W));
    endfunction

    // Branch outputs and FFT order for the tick ending at the newest sample
    function void tick(int tick_field);
      int row  [BMCD_BRANCH_TAPS];
      int pair;
      shift_state = (BMCD_TICK_CYCLES * (tick_field % BMCD_SHIFT_STATES) + BMCD_TICK_POINT) %
          BMCD_BRANCHES;
      for (int p = 0; p < BMCD_BRANCHES; p++) begin
        pair = (p < BMCD_COEF_ROWS) ? p : BMCD_BRANCHES - 1 - p;
        for (int k = 0; k < BMCD_BRANCH_TAPS; k++) row[k] = rows[pair][k];
        branch(p, row, v_i[p], v_q[p]);
      end
      reorder();
    endfunction

    function void reorder();
      int p;
      for (int r = 0; r < BMCD_BRANCHES; r++) begin
        p = (shift_state - r + BMCD_BRANCHES) % BMCD_BRANCHES;
        u_i[r] = v_i[p];
        u_q[r] = v_q[p];
      end
    endfunction
  endclass

  // Radix-2^2 pipeline arithmetic of bmcd_fft
  class bmcd_fft_model;
    int twiddle_re[BMCD_FFT_POINTS];
    int twiddle_im[BMCD_FFT_POINTS];
    longint work_re[BMCD_FFT_POINTS];
    longint work_im[BMCD_FFT_POINTS];
    int x_re[BMCD_FFT_POINTS];
    int x_im[BMCD_FFT_POINTS];

    function new();
      real angle;
      for (int e = 0; e < BMCD_FFT_POINTS; e++) begin
        angle = -2.0 * 3.14159265358979323846 * e / BMCD_FFT_POINTS;
        twiddle_re[e] = bmcd_round_real(BMCD_FFT_TWIDDLE_ONE * $cos(angle));
        twiddle_im[e] = bmcd_round_real(BMCD_FFT_TWIDDLE_ONE * $sin(angle));
      end
    endfunction

    static function int bmcd_round_real(real value);
      return (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
    endfunction

    // Sum and difference with the data rounding
    function void butterfly(int top, int bottom, bit rotate);
      longint a_re;
      longint a_im;
      longint c_re;
      longint c_im;
      a_re = work_re[top];
      a_im = work_im[top];
      if (rotate) begin
        c_re = work_im[bottom];
        c_im = -work_re[bottom];
      end else begin
        c_re = work_re[bottom];
        c_im = work_im[bottom];
      end
      work_re[top] = bmcd_sat(bmcd_rnd(a_re + c_re, 1), BMCD_FFT_W);
      work_im[top] = bmcd_sat(bmcd_rnd(a_im + c_im, 1), BMCD_FFT_W);
      work_re[bottom] = bmcd_sat(bmcd_rnd(a_re - c_re, 1), BMCD_FFT_W);
      work_im[bottom] = bmcd_sat(bmcd_rnd(a_im - c_im, 1), BMCD_FFT_W);
    endfunction

    function void rotate(int position, int exponent);
      longint a_re;
      longint a_im;
      longint product_re;
      longint product_im;
      a_re = work_re[position];
      a_im = work_im[position];
      product_re = a_re * twiddle_re[exponent] - a_im * twiddle_im[exponent];
      product_im = a_re * twiddle_im[exponent] + a_im * twiddle_re[exponent];
      work_re[position] = bmcd_sat(bmcd_rnd(product_re, BMCD_TWIDDLE_FRAC), BMCD_FFT_W);
      work_im[position] = bmcd_sat(bmcd_rnd(product_im, BMCD_TWIDDLE_FRAC), BMCD_FFT_W);
    endfunction

    // Transform u[0..63] into x by bin number
    function void run(int u_re[BMCD_FFT_POINTS], int u_im[BMCD_FFT_POINTS]);
      int size;
      int half;
      int quarter;
      for (int r = 0; r < BMCD_FFT_POINTS; r++) begin
        work_re[r] = u_re[r];
        work_im[r] = u_im[r];
      end

      for (int stage = 0; stage < 3; stage++) begin
        size = BMCD_FFT_POINTS >> (2 * stage);
        half = size / 2;
        quarter = size / 4;
        for (int block = 0; block < BMCD_FFT_POINTS; block += size) begin
          // Butterfly I
          for (int i = 0; i < half; i++) butterfly(block + i, block + i + half, 0);

          // Butterfly II, -j on the second half
          for (int j = 0; j < quarter; j++) begin
            butterfly(block + j, block + j + quarter, 0);
            butterfly(block + half + j, block + half + j + quarter, 1);
          end

          // Twiddles after stages 0 and 1
          if (stage < 2)
            for (int k1 = 0; k1 < 2; k1++)
            for (int k2 = 0; k2 < 2; k2++)
            for (int i = 0; i < quarter; i++)
            rotate(block + k1 * half + k2 * quarter + i,
                   (i * (k1 + 2 * k2) * (BMCD_FFT_POINTS / size)) % BMCD_FFT_POINTS);
        end
      end

      for (int k = 0; k < BMCD_FFT_POINTS; k++) begin
        x_re[k] = int'(work_re[bmcd_bitreverse6(k)]);
        x_im[k] = int'(work_im[bmcd_bitreverse6(k)]);
      end
    endfunction
  endclass

endpackage
