// bmcd_fft smoke bench

module bmcd_fft_smoke_tb;

  localparam int Points = 64;
  localparam int PartMax = (1 << 17) - 1;
  localparam int PartMin = -(1 << 17);

  bit          clk;
  bit          rst_n;

  logic        s_valid;
  logic        s_first;
  logic [35:0] s_data_a;
  logic [35:0] s_data_b;
  logic [25:0] s_tag;
  logic        s_saturated;
  logic        s_coef_error;
  logic        m_valid;
  logic        m_first;
  logic [ 5:0] m_bin_a;
  logic [35:0] m_data_a;
  logic [ 5:0] m_bin_b;
  logic [35:0] m_data_b;
  logic [25:0] m_tag;
  logic        m_saturated;
  logic        m_coef_error;

  bmcd_fft dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (s_valid),
      .s_first     (s_first),
      .s_data_a    (s_data_a),
      .s_data_b    (s_data_b),
      .s_tag       (s_tag),
      .s_saturated (s_saturated),
      .s_coef_error(s_coef_error),
      .slot_idle   (64'd0),
      .m_valid     (m_valid),
      .m_first     (m_first),
      .m_bin_a     (m_bin_a),
      .m_data_a    (m_data_a),
      .m_bin_b     (m_bin_b),
      .m_data_b    (m_data_b),
      .m_tag       (m_tag),
      .m_saturated (m_saturated),
      .m_coef_error(m_coef_error),
      .m_hold_a    (),
      .m_hold_b    ()
  );

  always #1 clk = ~clk;

  // Behavioural radix-2^2 model, positions in natural order
  class fft_model;
    static int clamps = 0;

    static function automatic int sat18(longint value);
      if (value > PartMax || value < PartMin) clamps++;
      if (value > PartMax) return PartMax;
      if (value < PartMin) return PartMin;
      return int'(value);
    endfunction

    static function automatic int half(longint value);
      return sat18((value + 1) >>> 1);
    endfunction

    static function automatic int round_twiddle(real value);
      if (value >= 0.0) return int'($floor(value + 0.5));
      return -int'($floor(-value + 0.5));
    endfunction

    static function automatic int bitreverse6(int value);
      int result = 0;
      for (int b = 0; b < 6; b++) if (value[b]) result |= 1 << (5 - b);
      return result;
    endfunction

    static function automatic void run(input int u_re[Points], input int u_im[Points],
                                       output int x_re[Points], output int x_im[Points]);
      int p_re[Points];
      int p_im[Points];
      p_re = u_re;
      p_im = u_im;
      for (int s = 0; s < 3; s++) begin
        int n = Points >> (2 * s);
        int h = n / 2;
        int q = n / 4;
        for (int base = 0; base < Points; base += n) begin
          // Butterfly I
          for (int i = 0; i < h; i++) begin
            int a_re = p_re[base+i], a_im = p_im[base+i];
            int c_re = p_re[base+i+h], c_im = p_im[base+i+h];
            p_re[base+i]   = half(longint'(a_re) + c_re);
            p_im[base+i]   = half(longint'(a_im) + c_im);
            p_re[base+i+h] = half(longint'(a_re) - c_re);
            p_im[base+i+h] = half(longint'(a_im) - c_im);
          end
          // Butterfly II, lower operand times -j in the second half
          for (int part = 0; part < 2; part++) begin
            int start = base + part * h;
            for (int j = 0; j < q; j++) begin
              int a_re = p_re[start+j], a_im = p_im[start+j];
              longint c_re = p_re[start+j+q], c_im = p_im[start+j+q];
              if (part == 1) begin
                longint t = c_re;
                c_re = c_im;
                c_im = -t;
              end
              p_re[start+j]   = half(a_re + c_re);
              p_im[start+j]   = half(a_im + c_im);
              p_re[start+j+q] = half(a_re - c_re);
              p_im[start+j+q] = half(a_im - c_im);
            end
          end
          // Twiddles after stages 0 and 1
          if (s < 2) begin
            for (int k1 = 0; k1 < 2; k1++)
            for (int k2 = 0; k2 < 2; k2++)
            for (int i = 0; i < q; i++) begin
              int index = base + k1 * h + k2 * q + i;
              real angle = -2.0 * 3.14159265358979323846 * i * (k1 + 2 * k2) / n;
              longint w_re = round_twiddle(16384.0 * $cos(angle));
              longint w_im = round_twiddle(16384.0 * $sin(angle));
              longint re = p_re[index] * w_re - p_im[index] * w_im;
              longint im = p_re[index] * w_im + p_im[index] * w_re;
              p_re[index] = sat18((re + 8192) >>> 14);
              p_im[index] = sat18((im + 8192) >>> 14);
            end
          end
        end
      end
      for (int k = 0; k < Points; k++) begin
        x_re[k] = p_re[bitreverse6(k)];
        x_im[k] = p_im[bitreverse6(k)];
      end
    endfunction
  endclass

  typedef struct {
    int          x_re[Points];
    int          x_im[Points];
    logic [25:0] tag;
    bit          saturated;
    bit          coef_error;
  } tick_t;

  tick_t  expected           [     $];
  int     seed;
  int     ticks;
  int     errors;
  int     ticks_checked;
  int     cycle;
  int     first_in_cycle     [     $];
  int     latency_min;
  int     latency_max;
  int     reset_tick;
  real    float_error_max;
  real    float_error_sum;
  int     float_points;
  longint bank_enable_cycles;
  longint bank_cycles;

  // Collect and compare one tick
  int     got_re             [Points];
  int     got_im             [Points];
  bit     seen               [Points];
  int     beats;
  tick_t  current;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && s_valid && s_first) first_in_cycle.push_back(cycle);
    if (!rst_n) begin
      beats = 0;
    end else if (m_valid) begin
      if (m_first) begin
        if (beats != 0) begin
          $display("ERROR tick ended after %0d beats", beats);
          errors++;
        end
        beats = 0;
        foreach (seen[k]) seen[k] = 0;
        if (first_in_cycle.size() != 0) begin
          int latency;
          latency = cycle - first_in_cycle.pop_front();
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
      end
      if (seen[m_bin_a] || seen[m_bin_b]) begin
        $display("ERROR bin repeated %0d %0d", m_bin_a, m_bin_b);
        errors++;
      end
      seen[m_bin_a]   = 1;
      seen[m_bin_b]   = 1;
      got_re[m_bin_a] = int'($signed(m_data_a[17:0]));
      got_im[m_bin_a] = int'($signed(m_data_a[35:18]));
      got_re[m_bin_b] = int'($signed(m_data_b[17:0]));
      got_im[m_bin_b] = int'($signed(m_data_b[35:18]));
      if ($isunknown({m_data_a, m_data_b})) begin
        $display("ERROR unknown output data");
        errors++;
      end
      beats++;
      if (beats == Points / 2) begin
        beats = 0;
        if (expected.size() == 0) begin
          $display("ERROR output tick with none expected");
          errors++;
        end else begin
          int bad;
          bad = 0;
          current = expected.pop_front();
          for (int k = 0; k < Points; k++) begin
            if (got_re[k] != current.x_re[k] || got_im[k] != current.x_im[k]) begin
              if (bad < 4 && errors < 20)
                $display(
                    "ERROR tick %0d bin %0d got (%0d,%0d) expected (%0d,%0d)",
                    ticks_checked,
                    k,
                    got_re[k],
                    got_im[k],
                    current.x_re[k],
                    current.x_im[k]
                );
              bad++;
            end
          end
          if (m_tag !== current.tag || m_saturated !== current.saturated ||
              m_coef_error !== current.coef_error) begin
            $display("ERROR tick %0d marks %h %b %b expected %h %b %b", ticks_checked, m_tag,
                     m_saturated, m_coef_error, current.tag, current.saturated, current.coef_error);
            bad++;
          end
          if (bad != 0) errors++;
          ticks_checked++;
          if (ticks_checked % 200 == 0) $display("INFO %0d ticks checked", ticks_checked);
        end
      end
    end
  end

  // Count how often the pipeline banks are clocked
  always @(posedge clk) begin
    if (rst_n) begin
      bank_cycles += 6;
      bank_enable_cycles += dut.stage0_bf1.next_valid + dut.stage0_bf2.next_valid +
          dut.stage1_bf1.next_valid + dut.stage1_bf2.next_valid + dut.stage2_bf1.next_valid +
          dut.stage2_bf2.next_valid;
    end
  end

  // Watchdog
  initial begin
    #(2 * 2000000);
    $display("ERROR watchdog expired");
    $fatal(1, "watchdog");
  end

  // Point generators
  function automatic int pick(string kind, int r, int index);
    case (kind)
      "full": return $urandom_range(0, (1 << 18) - 1) - (1 << 17);
      "small": return $urandom_range(0, 2047) - 1024;
      "max": return PartMax;
      "min": return PartMin;
      "alternate": return index[0] ? PartMin : PartMax;
      "impulse": return (index == r % Points) ? PartMax : 0;
      "corner": return (index < Points / 2) ? PartMax : PartMin;
      default: return $urandom_range(0, (1 << 17) - 1) - (1 << 16);
    endcase
  endfunction

  task automatic send_tick(string kind, int index, int gap);
    int u_re[Points];
    int u_im[Points];
    tick_t entry;
    int r = $urandom;
    for (int k = 0; k < Points; k++) begin
      u_re[k] = pick(kind, r, k);
      u_im[k] = pick(kind, r + 7, k);
      if (kind == "tone") begin
        real angle = 2.0 * 3.14159265358979323846 * (r % Points) * k / Points;
        u_re[k] = int'($floor(131000.0 * $cos(angle)));
        u_im[k] = int'($floor(131000.0 * $sin(angle)));
      end
    end
    fft_model::run(u_re, u_im, entry.x_re, entry.x_im);

    // Compare the model with the exact DFT when nothing saturates
    if (kind == "half" || kind == "small") begin
      for (int k = 0; k < Points; k++) begin
        real sum_re = 0.0, sum_im = 0.0, error;
        for (int n = 0; n < Points; n++) begin
          real angle = -2.0 * 3.14159265358979323846 * k * n / Points;
          sum_re += u_re[n] * $cos(angle) - u_im[n] * $sin(angle);
          sum_im += u_re[n] * $sin(angle) + u_im[n] * $cos(angle);
        end
        error = $sqrt((sum_re / 64.0 - entry.x_re[k]) ** 2 + (sum_im / 64.0 - entry.x_im[k]) ** 2);
        if (error > float_error_max) float_error_max = error;
        float_error_sum += error * error;
        float_points++;
      end
    end

    entry.tag = 26'($urandom);
    entry.saturated = 1'($urandom);
    entry.coef_error = 1'($urandom);
    expected.push_back(entry);
    for (int t = 0; t < Points / 2; t++) begin
      s_valid <= 1;
      s_first <= (t == 0);
      s_data_a <= {18'(u_im[t]), 18'(u_re[t])};
      s_data_b <= {18'(u_im[t+32]), 18'(u_re[t+32])};
      s_tag <= entry.tag;
      s_saturated <= entry.saturated;
      s_coef_error <= entry.coef_error;
      @(posedge clk);
      // Reset in the middle of a tick
      if (index == reset_tick && t == 13) begin
        rst_n   <= 0;
        s_valid <= 0;
        repeat (3) @(posedge clk);
        expected.delete();
        first_in_cycle.delete();
        rst_n <= 1;
        $display("INFO reset in the middle of tick %0d", index);
        return;
      end
    end
    s_valid <= 0;
    s_first <= 0;
    s_data_a <= 36'hx;
    s_data_b <= 36'hx;
    s_tag <= 26'hx;
    repeat (gap) @(posedge clk);
  endtask

  initial begin
    string kinds[8] = '{"full", "half", "small", "max", "min", "alternate", "impulse", "corner"};
    int spacing;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ticks=%d", ticks)) ticks = 1000;
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 0;
    if (!$value$plusargs("reset_tick=%d", reset_tick)) reset_tick = -1;
    void'($urandom(seed));
    latency_min = 1 << 30;
    latency_max = 0;
    s_valid = 0;
    s_first = 0;
    s_data_a = 0;
    s_data_b = 0;
    s_tag = 0;
    s_saturated = 0;
    s_coef_error = 0;

    rst_n = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);

    for (int n = 0; n < ticks; n++) begin
      string kind;
      int gap;
      if (n % 10 == 9) kind = "tone";
      else if (n % 3 == 0) kind = kinds[$urandom_range(0, 7)];
      else kind = $urandom_range(0, 1) ? "full" : "half";
      gap = (spacing != 0) ? spacing - 32 : ($urandom_range(0, 3) == 0 ? $urandom_range(9, 60) : 8);
      send_tick(kind, n, gap);
    end
    repeat (100) @(posedge clk);

    $display("MEASURE fft_latency_cycles %0d to %0d", latency_min, latency_max);
    $display("MEASURE fft_ticks_checked %0d model_clamps %0d", ticks_checked, fft_model::clamps);
    $display("MEASURE fft_bank_enable_duty %.3f", real'(bank_enable_cycles) / bank_cycles);
    if (float_points != 0)
      $display(
          "MEASURE model_vs_dft_error_lsb max %.2f rms %.3f",
          float_error_max,
          $sqrt(
              float_error_sum / float_points
          )
      );
    if (float_error_max > 4.0) begin
      $display("ERROR model departs from the DFT by %.2f LSB", float_error_max);
      errors++;
    end
    if (expected.size() != 0) begin
      $display("ERROR %0d ticks never came out", expected.size());
      errors++;
    end
    if (ticks_checked < ticks - (reset_tick >= 0 ? 2 : 0) || latency_min != latency_max) begin
      $display("ERROR ticks checked %0d latency %0d..%0d", ticks_checked, latency_min, latency_max);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
