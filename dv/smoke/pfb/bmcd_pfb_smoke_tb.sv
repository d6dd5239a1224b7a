// Polyphase filter bank smoke bench

module bmcd_pfb_smoke_tb;

  `include "bmcd_defs.vh"

  localparam int FRAME_TICKS = 48;
  localparam int WATCHDOG_CYCLES = 400000;

  typedef struct {
    longint unsigned tick_cycle;
    logic [25:0] tag;
    logic saturated;
    logic coef_error;
    logic [17:0] point_i[64];
    logic [17:0] point_q[64];
  } expected_tick_t;

  typedef struct {
    logic [31:0] error_rows;
    int zero_group[32];
  } tick_faults_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_valid = 1'b0;
  logic [23:0] s_data = '0;
  logic s_tick_last = 1'b0;
  logic [25:0] s_tick_tag = '0;
  logic s_tick_saturated = 1'b0;
  logic coef_req;
  logic [4:0] coef_branch;
  logic [255:0] coef_row;
  logic coef_error;
  logic m_valid;
  logic m_first;
  logic [35:0] m_data_a;
  logic [35:0] m_data_b;
  logic [25:0] m_tag;
  logic m_saturated;
  logic m_coef_error;

  bmcd_pfb dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_valid         (s_valid),
      .s_data          (s_data),
      .s_tick_last     (s_tick_last),
      .s_tick_tag      (s_tick_tag),
      .s_tick_saturated(s_tick_saturated),
      .coef_req        (coef_req),
      .coef_branch     (coef_branch),
      .coef_row        (coef_row),
      .coef_error      (coef_error),
      .m_valid         (m_valid),
      .m_first         (m_first),
      .m_data_a        (m_data_a),
      .m_data_b        (m_data_b),
      .m_tag           (m_tag),
      .m_saturated     (m_saturated),
      .m_coef_error    (m_coef_error)
  );

  always #1 clk = ~clk;

  // Settings
  int ticks_wanted = 300;
  int coef_bits = 16;
  int relock_rate = 0;
  int error_rate = 0;
  int mid_reset = 0;
  int no_saturation = 0;
  string proto_file = "";

  // Bench state
  logic signed [15:0] proto[1024];
  int history_i[$];
  int history_q[$];
  expected_tick_t expected[$];
  tick_faults_t faults[$];
  longint unsigned cycle = 0;
  int requests = 0;
  int ticks_sent = 0;
  int ticks_checked = 0;
  int points_saturated = 0;
  int latency = -1;
  int min_spacing = 1 << 30;
  int output_index = 32;
  expected_tick_t current;
  logic [255:0] row_pipe[BMCD_COEF_LATENCY];
  logic error_pipe[BMCD_COEF_LATENCY];

  // Load the designed prototype or a random symmetric one
  task automatic load_prototype();
    logic [15:0] half[512];
    if (proto_file != "") begin
      half = '{default: 'x};
      $readmemh(proto_file, half);
      for (int i = 0; i < 512; i++) begin
        if ($isunknown(half[i])) $fatal(1, "%s: coefficient %0d missing", proto_file, i);
        proto[i] = half[i];
        proto[1023-i] = half[i];
      end
      return;
    end
    for (int i = 0; i < 512; i++) begin
      int value = $signed($urandom) >>> (32 - coef_bits);
      proto[i] = 16'(value);
      proto[1023-i] = 16'(value);
    end
  endtask

  // Round half up and saturate to 18 bits
  function automatic logic [17:0] round_saturate(longint acc);
    longint rounded = (acc + (64'sd1 <<< (BMCD_PFB_SHIFT - 1))) >>> BMCD_PFB_SHIFT;
    if (rounded > 131071) return 18'h1ffff;
    if (rounded < -131072) return 18'h20000;
    return 18'(rounded);
  endfunction

  // Coefficient as delivered for one tick, with faulted groups zeroed
  function automatic longint tap_coef(tick_faults_t fault, int branch, int k);
    int row = branch < 32 ? branch : 63 - branch;
    int element = branch < 32 ? k : 15 - k;
    if (fault.error_rows[row] && (element / 4) == fault.zero_group[row]) return 0;
    return longint'(proto[64*k+branch]);
  endfunction

  // Form the expected FFT input of one tick
  task automatic expect_tick(logic [25:0] tag, logic saturated, tick_faults_t fault);
    expected_tick_t tick;
    int newest = history_i.size() - 1;
    int n = int'(tag[17:0]);
    int shift = (40 * n + 31) % 64;
    logic [17:0] v_i[64];
    logic [17:0] v_q[64];
    for (int p = 0; p < 64; p++) begin
      longint acc_i = 0;
      longint acc_q = 0;
      for (int k = 0; k < 16; k++) begin
        int index = newest - 64 * k - p;
        if (index >= 0) begin
          acc_i += tap_coef(fault, p, k) * history_i[index];
          acc_q += tap_coef(fault, p, k) * history_q[index];
        end
      end
      v_i[p] = round_saturate(acc_i);
      v_q[p] = round_saturate(acc_q);
      if (v_i[p] == 18'h1ffff || v_i[p] == 18'h20000) points_saturated++;
    end
    for (int r = 0; r < 64; r++) begin
      tick.point_i[r] = v_i[((shift-r)%64+64)%64];
      tick.point_q[r] = v_q[((shift-r)%64+64)%64];
    end
    tick.tick_cycle = cycle;
    tick.tag = tag;
    tick.saturated = saturated;
    tick.coef_error = fault.error_rows != 0;
    expected.push_back(tick);
  endtask

  // Draw the coefficient faults of one tick
  function automatic tick_faults_t draw_faults();
    tick_faults_t fault;
    fault.error_rows = '0;
    for (int row = 0; row < 32; row++) begin
      fault.zero_group[row] = $urandom_range(0, 3);
      if (error_rate != 0 && $urandom_range(0, 999) < error_rate) fault.error_rows[row] = 1'b1;
    end
    return fault;
  endfunction

  // Coefficient row port
  always @(posedge clk) begin
    logic [255:0] row_data;
    logic row_fault;
    int tick;
    row_data  = {8{$urandom}};
    row_fault = 1'($urandom);
    if (rst_n && coef_req) begin
      tick = requests / 32;
      if (tick >= faults.size()) $fatal(1, "row request for tick %0d that was never sent", tick);
      for (int k = 0; k < 16; k++) row_data[16*k+:16] = proto[64*k+coef_branch];
      row_fault = faults[tick].error_rows[coef_branch];
      if (row_fault) row_data[64*faults[tick].zero_group[coef_branch]+:64] = '0;
      requests++;
    end
    for (int i = BMCD_COEF_LATENCY - 1; i > 0; i--) begin
      row_pipe[i]   <= row_pipe[i-1];
      error_pipe[i] <= error_pipe[i-1];
    end
    row_pipe[0]   <= row_data;
    error_pipe[0] <= row_fault;
  end

  assign coef_row   = row_pipe[BMCD_COEF_LATENCY-1];
  assign coef_error = error_pipe[BMCD_COEF_LATENCY-1];

  // Check the FFT input stream
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n && m_valid) begin
      if (m_first) begin
        if (output_index != 32) $fatal(1, "tick cut after %0d cycles", output_index);
        if (expected.size() == 0) $fatal(1, "output tick with none expected");
        current = expected.pop_front();
        if (latency < 0) latency = int'(cycle - current.tick_cycle);
        else if (latency != int'(cycle - current.tick_cycle))
          $fatal(1, "latency changed from %0d to %0d", latency, cycle - current.tick_cycle);
        output_index = 0;
      end
      if (output_index >= 32) $fatal(1, "valid outside a tick");
      if (m_tag !== current.tag || m_saturated !== current.saturated ||
          m_coef_error !== current.coef_error)
        $fatal(
            1,
            "tick %h: tag %h sat %b err %b, expected err %b",
            current.tag,
            m_tag,
            m_saturated,
            m_coef_error,
            current.coef_error
        );
      if (m_data_a !== {current.point_q[output_index], current.point_i[output_index]} ||
          m_data_b !== {current.point_q[output_index+32], current.point_i[output_index+32]})
        $fatal(
            1,
            "tick %h cycle %0d: got %h %h expected %h %h",
            current.tag,
            output_index,
            m_data_a,
            m_data_b,
            {
              current.point_q[output_index], current.point_i[output_index]
            },
            {
              current.point_q[output_index+32], current.point_i[output_index+32]
            }
        );
      output_index++;
      if (output_index == 32) begin
        ticks_checked++;
        if (ticks_checked % 50 == 0) $display("checked %0d ticks", ticks_checked);
      end
    end
  end

  // Drive one sample, with the time base
  int frame = 0;
  int frame_index = -1;
  longint unsigned last_tick_cycle = 0;
  bit tick_seen = 0;

  task automatic drive_cycle(bit valid, bit allow_relock);
    @(posedge clk);
    s_valid <= valid;
    s_tick_last <= 1'b0;
    s_tick_saturated <= 1'b0;
    if (!valid) return;
    s_data <= 24'($urandom);
    if (frame_index >= 0) begin
      frame_index++;
      if (frame_index == 40 * FRAME_TICKS) begin
        frame_index = 0;
        frame++;
      end
      // Re-lock, often in the cycle after a tick point
      if (allow_relock && relock_rate != 0 && $urandom_range(
              0, 9999
          ) < (frame_index % 40 == 32 ? 20 * relock_rate : relock_rate)) begin
        frame_index = 0;
        frame++;
      end
    end
    if (frame_index >= 0 && frame_index % 40 == 31) begin
      tick_faults_t fault = draw_faults();
      logic saturated = 1'($urandom);
      logic [25:0] tag = {8'(frame), 18'(frame_index / 40)};
      s_tick_last <= 1'b1;
      s_tick_tag <= tag;
      s_tick_saturated <= saturated;
      faults.push_back(fault);
      ticks_sent++;
      if (tick_seen && int'(cycle - last_tick_cycle) < min_spacing)
        min_spacing = int'(cycle - last_tick_cycle);
      last_tick_cycle = cycle;
      tick_seen = 1;
    end
  endtask

  // The model sees each sample in the cycle the design does
  always @(posedge clk) begin
    if (rst_n && s_valid) begin
      history_i.push_back($signed(s_data[11:0]));
      history_q.push_back($signed(s_data[23:12]));
      if (s_tick_last) expect_tick(s_tick_tag, s_tick_saturated, faults[faults.size()-1]);
    end
  end

  // Reset and restart the time base
  task automatic reset_unit();
    rst_n <= 1'b0;
    s_valid <= 1'b0;
    s_tick_last <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    history_i.delete();
    history_q.delete();
    expected.delete();
    faults.delete();
    requests = 0;
    output_index = 32;
    frame_index = -1;
    frame = 0;
    tick_seen = 0;
  endtask

  initial begin
    int start_delay;
    int target;
    void'($value$plusargs("ticks=%d", ticks_wanted));
    void'($value$plusargs("coef_bits=%d", coef_bits));
    void'($value$plusargs("relock=%d", relock_rate));
    void'($value$plusargs("errors=%d", error_rate));
    void'($value$plusargs("mid_reset=%d", mid_reset));
    void'($value$plusargs("no_saturation=%d", no_saturation));
    void'($value$plusargs("proto=%s", proto_file));
    $display("pfb smoke: %0d ticks, %0d-bit coefficients, relock %0d, errors %0d, mid reset %0d %s",
             ticks_wanted, coef_bits, relock_rate, error_rate, mid_reset, proto_file);
    load_prototype();

    repeat (3) @(posedge clk);
    reset_unit();

    // Run two epochs when a mid-traffic reset is asked for
    for (int epoch = 0; epoch <= mid_reset; epoch++) begin
      target = ticks_sent + ticks_wanted / (mid_reset + 1);
      start_delay = $urandom_range(1, 20);
      repeat (start_delay) drive_cycle(1'b0, 1'b0);
      // Beam valid for a while before the first strobe
      repeat ($urandom_range(0, 1500)) drive_cycle(1'b1, 1'b0);
      frame_index = 40 * FRAME_TICKS - 1;
      frame = -1;
      while (ticks_sent < target) drive_cycle(1'b1, 1'b1);
      if (epoch < mid_reset) begin
        $display("reset in mid-traffic after %0d ticks, %0d checked", ticks_sent, ticks_checked);
        repeat ($urandom_range(0, 60)) drive_cycle(1'b1, 1'b0);
        @(posedge clk);
        reset_unit();
      end
    end

    // Drain with the time base stopped
    frame_index = -1;
    repeat (200) drive_cycle(1'b1, 1'b0);
    @(posedge clk);
    s_valid <= 1'b0;
    s_tick_last <= 1'b0;
    repeat (5) @(posedge clk);
    if (expected.size() != 0) $fatal(1, "%0d ticks never came out", expected.size());
    if (ticks_checked == 0) $fatal(1, "no tick checked");
    if (no_saturation != 0 && points_saturated != 0)
      $fatal(1, "%0d branch outputs saturated with full-scale input", points_saturated);

    $display("MEASURE pfb_latency_cycles %0d", latency);
    $display("MEASURE pfb_ticks_checked %0d", ticks_checked);
    $display("MEASURE pfb_min_tick_spacing_cycles %0d", min_spacing);
    $display("MEASURE pfb_saturated_points %0d of %0d", points_saturated, 64 * ticks_sent);
    $display("TEST PASSED");
    $finish;
  end

endmodule
