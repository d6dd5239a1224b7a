// Model self-check against floating point

module tb_bmcd_model_check;

  import bmcd_model_pkg::*;

  localparam real PI = 3.14159265358979323846;

  int seed;
  int errors;

  // Random value in [low, high]
  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // FFT against a double-precision DFT scaled by 1/64
  task automatic check_fft_random(int trials, int amplitude);
    bmcd_fft_model fft;
    int u_re[64];
    int u_im[64];
    real ref_re;
    real ref_im;
    real error;
    real worst;
    real square;
    fft = new();
    worst = 0.0;
    square = 0.0;
    for (int t = 0; t < trials; t++) begin
      for (int r = 0; r < 64; r++) begin
        u_re[r] = pick(-amplitude, amplitude);
        u_im[r] = pick(-amplitude, amplitude);
      end
      fft.run(u_re, u_im);
      for (int k = 0; k < 64; k++) begin
        ref_re = 0.0;
        ref_im = 0.0;
        for (int r = 0; r < 64; r++) begin
          ref_re += u_re[r] * $cos(2.0 * PI * k * r / 64) + u_im[r] * $sin(2.0 * PI * k * r / 64);
          ref_im += u_im[r] * $cos(2.0 * PI * k * r / 64) - u_re[r] * $sin(2.0 * PI * k * r / 64);
        end
        ref_re /= 64.0;
        ref_im /= 64.0;
        error = $sqrt((fft.x_re[k] - ref_re) ** 2 + (fft.x_im[k] - ref_im) ** 2);
        square += error * error;
        if (error > worst) worst = error;
      end
    end
    $display("MEASURE fft_model_max_error_lsb %0.3f", worst);
    $display("MEASURE fft_model_rms_error_lsb %0.3f", $sqrt(square / (trials * 64)));
    if (worst > 4.0 || square / (trials * 64) > 1.44) begin
      $display("ERROR: FFT model error %0.3f LSB above 4 LSB or RMS above 1.2 LSB", worst);
      errors++;
    end
  endtask

  // Tone in every bin lands in that bin
  task automatic check_fft_tones(int amplitude);
    bmcd_fft_model fft;
    int u_re[64];
    int u_im[64];
    int leak;
    fft = new();
    for (int k = 0; k < 64; k++) begin
      for (int r = 0; r < 64; r++) begin
        u_re[r] = bmcd_fft_model::bmcd_round_real(amplitude * $cos(2.0 * PI * k * r / 64));
        u_im[r] = bmcd_fft_model::bmcd_round_real(amplitude * $sin(2.0 * PI * k * r / 64));
      end
      fft.run(u_re, u_im);
      if (fft.x_re[k] < amplitude - 4 || fft.x_re[k] > amplitude + 4 ||
          fft.x_im[k] < -4 || fft.x_im[k] > 4) begin
        $display("ERROR: tone %0d gives (%0d, %0d)", k, fft.x_re[k], fft.x_im[k]);
        errors++;
      end
      leak = 0;
      for (int b = 0; b < 64; b++)
      if (b != k) begin
        if (fft.x_re[b] > leak) leak = fft.x_re[b];
        if (-fft.x_re[b] > leak) leak = -fft.x_re[b];
        if (fft.x_im[b] > leak) leak = fft.x_im[b];
        if (-fft.x_im[b] > leak) leak = -fft.x_im[b];
      end
      if (leak > 4) begin
        $display("ERROR: tone %0d leaks %0d LSB", k, leak);
        errors++;
      end
    end
    $display("INFO tones of amplitude %0d checked in all 64 bins", amplitude);
  endtask

  // Rounding corners worked by hand
  task automatic check_fft_corners();
    bmcd_fft_model fft;
    int u_re[64];
    int u_im[64];
    fft = new();

    // A DC input of -2^17 stays -2^17
    for (int r = 0; r < 64; r++) begin
      u_re[r] = -131072;
      u_im[r] = -131072;
    end
    fft.run(u_re, u_im);
    if (fft.x_re[0] != -131072 || fft.x_im[0] != -131072) begin
      $display("ERROR: DC corner gives (%0d, %0d)", fft.x_re[0], fft.x_im[0]);
      errors++;
    end

    // -2^17 through -j saturates the sum to 2^17 - 1
    for (int r = 0; r < 64; r++) begin
      fft.work_re[r] = 0;
      fft.work_im[r] = 0;
    end
    fft.work_im[32] = 131071;
    fft.work_re[48] = -131072;
    fft.butterfly(32, 48, 1);
    if (fft.work_im[32] != 131071 || fft.work_im[48] != 0 || fft.work_re[32] != 0 ||
        fft.work_re[48] != 0) begin
      $display("ERROR: -j corner gives (%0d, %0d) (%0d, %0d)", fft.work_re[32], fft.work_im[32],
               fft.work_re[48], fft.work_im[48]);
      errors++;
    end

    // Half-LSB sums round up, also when negative
    fft.work_re[0]  = -3;
    fft.work_im[0]  = 3;
    fft.work_re[32] = 0;
    fft.work_im[32] = 0;
    fft.butterfly(0, 32, 0);
    if (fft.work_re[0] != -1 || fft.work_im[0] != 2) begin
      $display("ERROR: rounding corner gives (%0d, %0d)", fft.work_re[0], fft.work_im[0]);
      errors++;
    end
    $display("INFO FFT rounding corners checked");
  endtask

  // Polyphase order against a direct filter-and-mix sum
  task automatic check_pfb(int ticks);
    bmcd_pfb_model pfb;
    int y_i[$];
    int y_q[$];
    int tick_count;
    int m_n;
    real acc_re;
    real acc_im;
    real direct_re;
    real direct_im;
    real angle;
    real error;
    real worst;
    int tap;
    int x;
    pfb = new();
    for (int i = 0; i < 512; i++) pfb.coef[i] = pick(-32768, 32767);
    pfb.load_rows();
    worst = 0.0;
    tick_count = 0;
    for (int m = 0; tick_count < ticks; m++) begin
      y_i.push_back(pick(-2047, 2047));
      y_q.push_back(pick(-2047, 2047));
      pfb.push(y_i[m], y_q[m]);
      if (m % 40 == 31) begin
        m_n = m;
        pfb.tick(tick_count);

        // Direct sum over the whole prototype, samples before 0 are zero
        for (int k = 0; k < 64; k++) begin
          direct_re = 0.0;
          direct_im = 0.0;
          for (int d = 0; d < 1024 && d <= m_n; d++) begin
            tap   = pfb.tap(d);
            angle = -2.0 * PI * k * ((m_n - d) % 64) / 64.0;
            direct_re += tap * (y_i[m_n-d] * $cos(angle) - y_q[m_n-d] * $sin(angle));
            direct_im += tap * (y_i[m_n-d] * $sin(angle) + y_q[m_n-d] * $cos(angle));
          end
          acc_re = 0.0;
          acc_im = 0.0;
          for (int r = 0; r < 64; r++) begin
            x = (pfb.shift_state - r + 64) % 64;
            angle = -2.0 * PI * k * r / 64.0;
            acc_re += pfb.acc_i[x] * $cos(angle) - pfb.acc_q[x] * $sin(angle);
            acc_im += pfb.acc_i[x] * $sin(angle) + pfb.acc_q[x] * $cos(angle);
          end
          error = $sqrt((acc_re - direct_re) ** 2 + (acc_im - direct_im) ** 2);
          if (error > worst) worst = error;
        end

        // Rounded outputs follow the accumulators
        for (int p = 0; p < 64; p++)
        if (pfb.v_i[p] != bmcd_sat(
                bmcd_rnd(pfb.acc_i[p], 10), 18
            ) || pfb.v_q[p] != bmcd_sat(
                bmcd_rnd(pfb.acc_q[p], 10), 18
            )) begin
          $display("ERROR: branch %0d rounding", p);
          errors++;
        end
        tick_count++;
      end
    end
    $display("MEASURE pfb_model_direct_max_error %0.6f", worst);
    if (worst > 1.0e-3) begin
      $display("ERROR: polyphase order differs from the direct sum by %0.6f", worst);
      errors++;
    end
  endtask

  // Conditioning of bmcd_in at unity gain
  task automatic check_in();
    bmcd_in_model in_model;
    bmcd_in_sample sample;
    int x;
    real mean;
    in_model = new();

    // Unity gain without DC removal gives 4 x
    in_model.dc_enable = 0;
    for (int i = 0; i < 1000; i++) begin
      x = pick(-511, 511);
      sample = in_model.step(1, {6'd0, 10'(x), 6'd0, 10'(-x)}, 0, '0);
      if (sample.y_i != 4 * (-x) || sample.y_q != 4 * x) begin
        $display("ERROR: unity gain gives %0d for %0d", sample.y_i, -x);
        errors++;
      end
    end

    // DC loop removes a constant offset
    // Run eight time constants of the reset loop, long enough to show a bias of the floored step.
    in_model = new();
    mean = 0.0;
    for (int i = 0; i < 8 << 18; i++) begin
      x = 100 + pick(-50, 50);
      sample = in_model.step(1, {6'd0, 10'(x), 6'd0, 10'(x)}, 0, '0);
      if (i >= (8 << 18) - 100000) mean += sample.y_i;
    end
    mean /= 100000.0;
    $display("MEASURE in_model_residual_dc %0.3f", mean);
    if (mean > 2.0 || mean < -2.0) begin
      $display("ERROR: residual DC %0.3f", mean);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    $display("INFO model check, seed %0d", seed);
    check_fft_corners();
    check_fft_tones(131071);
    check_fft_random(200, 65535);
    check_pfb(24);
    check_in();
    if (errors != 0) $fatal(1, "model check: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
