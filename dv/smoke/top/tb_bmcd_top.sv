// Top-level smoke bench

module tb_bmcd_top;

  `include "bmcd_defs.vh"

  localparam int N_TS = 2;
  localparam int L_TS = 19;
  localparam int FRAME_CYCLES = N_TS * L_TS * BMCD_UNIT_CYCLES;
  localparam int FRAMES = 5;
  localparam int FIRST_PLANNED = 1;
  localparam int LAST_CHECKED = 3;
  localparam int SPAN = 8;
  localparam real AMPLITUDE = 90.0;
  localparam real PI = 3.14159265358979323846;
  localparam longint WATCHDOG = 200000;
  localparam int PERIOD_FRAMES = 2;
  localparam int DRAIN_DELAY = 8192;
  localparam int FRACTION_LIMIT = 655;

  logic   clk = 0;
  logic   rst_n = 0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  always @(posedge clk)
    if (cycle > WATCHDOG)
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);

  // DUT ports
  logic s_beam_tvalid = 0;
  logic [31:0] s_beam_tdata = 0;
  logic frame_strobe = 0;
  logic m_soft_tvalid;
  logic m_soft_tready = 1;
  logic [63:0] m_soft_tdata;
  logic m_soft_tlast;
  logic m_report_tvalid;
  logic m_report_tready = 1;
  logic [63:0] m_report_tdata;
  logic m_report_tlast;
  logic psel = 0, penable = 0, pwrite = 0;
  logic [15:0] paddr = 0;
  logic [31:0] pwdata = 0;
  logic [3:0] pstrb = 0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  bmcd_top dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_beam_tvalid  (s_beam_tvalid),
      .s_beam_tdata   (s_beam_tdata),
      .frame_strobe   (frame_strobe),
      .m_soft_tvalid  (m_soft_tvalid),
      .m_soft_tready  (m_soft_tready),
      .m_soft_tdata   (m_soft_tdata),
      .m_soft_tlast   (m_soft_tlast),
      .m_report_tvalid(m_report_tvalid),
      .m_report_tready(m_report_tready),
      .m_report_tdata (m_report_tdata),
      .m_report_tlast (m_report_tlast),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_paddr    (paddr),
      .s_apb_pwdata   (pwdata),
      .s_apb_pstrb    (pstrb),
      .s_apb_pprot    (3'd0),
      .s_apb_pready   (pready),
      .s_apb_prdata   (prdata),
      .s_apb_pslverr  (pslverr),
      .irq            (irq)
  );

  // One planned burst with its transmitted symbols
  class burst_t;
    int kind;
    int slot;
    int ts;
    int rate;
    int length;
    int terminal;
    int start_tick;
    int period;
    int symbols[int];

    function new(int slot, int ts, int rate, int length, int terminal, int kind = BMCD_TYPE_DATA);
      this.kind = kind;
      this.slot = slot;
      this.ts = ts;
      this.rate = rate;
      this.length = length;
      this.terminal = terminal;
      start_tick = 8 * L_TS * ts;
      period = 80 << rate;
    endfunction

    function int entry();
      return kind | (rate << 2) | (BMCD_MOD_QPSK << 4) | ((length - 1) << 6) | (terminal << 14);
    endfunction

    // Gray bits of the differential symbol k, bit 1 first
    function int bits(int frame, int k);
      int n;
      n = (symbols[frame*512+k] - symbols[frame*512+k-1]) & 3;
      return n ^ (n >> 1);
    endfunction
  endclass

  burst_t plan[$];

  initial begin
    burst_t b;
    b = new(5, 0, 0, 32, 101);
    plan.push_back(b);
    b = new($test$plusargs("lane0") ? 10 : 40, 0, 0, 40, 102);
    plan.push_back(b);
    b = new(20, 1, 1, 24, 103);
    plan.push_back(b);
    b = new(5, 1, 0, 28, 104);
    plan.push_back(b);
    b = new(12, 1, 0, 64, 200, BMCD_TYPE_SYNC);
    plan.push_back(b);
  end

  // APB access, returns the error flag
  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] data,
                     output logic [31:0] rdata, output logic error);
    @(posedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    pstrb <= write ? 4'hF : 4'h0;
    @(posedge clk);
    penable <= 1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    error = pslverr;
    psel <= 0;
    penable <= 0;
  endtask

  task automatic write_register(logic [15:0] address, logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    apb(1, address, data, rdata, error);
    if (error) $fatal(1, "APB write to 0x%04h refused", address);
  endtask

  task automatic read_register(logic [15:0] address, output logic [31:0] data);
    logic error;
    apb(0, address, 0, data, error);
    if (error) $fatal(1, "APB read of 0x%04h refused", address);
  endtask

  // Beam model: RRC pulses of each burst mixed to its slot
  real pulse[int][int];

  function real rrc(real t);
    real beta;
    beta = 0.25;
    if (t > -1e-9 && t < 1e-9) return 1.0 - beta + 4.0 * beta / PI;
    if ((t * t - 1.0 / (16.0 * beta * beta)) ** 2 < 1e-12)
      return beta / $sqrt(
          2.0
      ) * ((1.0 + 2.0 / PI) * $sin(
          PI / (4.0 * beta)
      ) + (1.0 - 2.0 / PI) * $cos(
          PI / (4.0 * beta)
      ));
    return ($sin(
        PI * t * (1.0 - beta)
    ) + 4.0 * beta * t * $cos(
        PI * t * (1.0 + beta)
    )) / (PI * t * (1.0 - (4.0 * beta * t) ** 2));
  endfunction

  // Pulse at cycle offset d from the symbol's grid cycle, centred half a cycle early
  function void build_pulses();
    int period;
    for (int rate = 0; rate < 2; rate++) begin
      period = 80 << rate;
      for (int d = -SPAN * period; d <= SPAN * period; d++)
      pulse[rate][d] = rrc((real'(d) + 0.5) / period);
    end
  endfunction

  function void beam_sample(longint absolute, int frame, int m, output int adc_i, output int adc_q);
    real sum_i;
    real sum_q;
    real part_i;
    real part_q;
    real angle;
    int  first;
    int  last;
    int  d;
    int  c;
    sum_i = 0.0;
    sum_q = 0.0;
    foreach (plan[p]) begin
      burst_t b;
      b = plan[p];
      if (frame < FIRST_PLANNED || frame >= FRAMES) continue;
      d = m - 40 * b.start_tick;
      first = (d - SPAN * b.period + b.period - 1) / b.period;
      if (d - SPAN * b.period < 0) first = -((SPAN * b.period - d) / b.period);
      last = (d + SPAN * b.period) / b.period;
      if (first < 0) first = 0;
      if (last > b.length - 1) last = b.length - 1;
      part_i = 0.0;
      part_q = 0.0;
      for (int k = first; k <= last; k++) begin
        c = b.symbols[frame*512+k];
        part_i += pulse[b.rate][d-k*b.period] * $cos(PI / 2.0 * c + PI / 4.0);
        part_q += pulse[b.rate][d-k*b.period] * $sin(PI / 2.0 * c + PI / 4.0);
      end
      angle = 2.0 * PI * ((absolute * b.slot) % 64) / 64.0;
      sum_i += part_i * $cos(angle) - part_q * $sin(angle);
      sum_q += part_i * $sin(angle) + part_q * $cos(angle);
    end
    adc_i = int'($floor(AMPLITUDE * sum_i + 0.5));
    adc_q = int'($floor(AMPLITUDE * sum_q + 0.5));
    if (adc_i > 511 || adc_i < -512 || adc_q > 511 || adc_q < -512)
      $fatal(1, "beam model clips at cycle %0d", absolute);
  endfunction

  // Beam and strobe, sample 0 of a frame sits in the strobe cycle
  longint beam_origin = -1;
  int beam_frame = 0;
  int beam_index = 0;
  bit beam_run = 0;

  always @(posedge clk) begin
    int adc_i;
    int adc_q;
    if (beam_run) begin
      if (beam_origin < 0) beam_origin = cycle;
      beam_sample(cycle - beam_origin, beam_frame, beam_index, adc_i, adc_q);
      s_beam_tvalid <= 1;
      s_beam_tdata  <= {6'd0, 10'(adc_q), 6'd0, 10'(adc_i)};
      frame_strobe  <= (beam_index == 0) && (beam_frame < FRAMES);
      if (beam_index == FRAME_CYCLES - 1) begin
        beam_index <= 0;
        beam_frame <= beam_frame + 1;
      end else begin
        beam_index <= beam_index + 1;
      end
    end
  end

  // Cycles from a time-base unit start to post's first bin pair of that unit
  longint strobe_cycle = -1;
  int unit_latency = -1;

  always @(posedge clk) begin
    if (frame_strobe && strobe_cycle < 0 && beam_frame >= 1) strobe_cycle = cycle;
    if (strobe_cycle >= 0 && unit_latency < 0 && dut.fft_valid && dut.fft_first &&
        dut.fft_tag[17:0] == 18'd8)
      unit_latency = int'(cycle - strobe_cycle - BMCD_UNIT_CYCLES);
  end

  // Records from m_soft
  typedef struct {
    int slot;
    int rate;
    int modulation;
    int length;
    int ts;
    int frame;
    int terminal;
    int cause;
    int esn0;
    int flags;
    int start;
    int llrs;
    logic [7:0] llr[$];
  } record_t;

  record_t records[$];
  record_t current;
  int beat = 0;

  always @(posedge clk) begin
    if (rst_n && m_soft_tvalid && m_soft_tready) begin
      if (beat == 0) begin
        current.slot = m_soft_tdata[5:0];
        current.rate = m_soft_tdata[7:6];
        current.modulation = m_soft_tdata[9:8];
        current.length = m_soft_tdata[18:10];
        current.ts = m_soft_tdata[23:19];
        current.frame = m_soft_tdata[31:24];
        current.terminal = m_soft_tdata[43:32];
        current.cause = m_soft_tdata[46:44];
        current.esn0 = m_soft_tdata[55:48];
        current.flags = m_soft_tdata[59:56];
        current.llr = {};
      end else if (beat == 1) begin
        current.start = m_soft_tdata[17:0];
        current.llrs  = m_soft_tdata[27:18];
      end else begin
        for (int i = 0; i < 8; i++) current.llr.push_back(m_soft_tdata[8*i+:8]);
      end
      if (m_soft_tlast) begin
        $display(
            "INFO cycle %0d record slot %0d frame %0d ts %0d length %0d cause %0d esn0 %0d llrs %0d",
            cycle, current.slot, current.frame, current.ts, current.length, current.cause,
            current.esn0, current.llrs);
        records.push_back(current);
        beat <= 0;
      end else begin
        beat <= beat + 1;
      end
    end
  end

  // Progress of bursts through the units
  bit trace;
  int trace_on_time[64];
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (rst_n && trace) begin
      if (dut.desc_valid)
        $display(
            "TRACE %0d descriptor slot %0d frame %0d ts %0d flags %h",
            cycle,
            dut.desc[BMCD_DESC_SLOT_LSB+:6],
            dut.desc[BMCD_DESC_FRAME_LSB+:8],
            dut.desc[BMCD_DESC_TS_LSB+:5],
            dut.desc[BMCD_DESC_FLAGS_LSB+:4]
        );
      if (dut.post0_valid && dut.post0_marker)
        $display("TRACE %0d marker lane 0 slot %0d tag %h", cycle, dut.post0_slot, dut.post0_tag);
      if (dut.post1_valid && dut.post1_marker)
        $display("TRACE %0d marker lane 1 slot %0d tag %h", cycle, dut.post1_slot, dut.post1_tag);
      if (dut.post1_valid && !dut.post1_marker && dut.post1_tag[17:0] < 6)
        $display(
            "TRACE %0d sample lane 1 slot %0d tag %h on_time %0d",
            cycle,
            dut.post1_slot,
            dut.post1_tag,
            dut.post1_on_time
        );
      if (dut.post0_valid && !dut.post0_marker && dut.post0_tag[17:0] < 6)
        $display(
            "TRACE %0d sample lane 0 slot %0d tag %h on_time %0d",
            cycle,
            dut.post0_slot,
            dut.post0_tag,
            dut.post0_on_time
        );
      if (dut.post0_valid && dut.post0_on_time) trace_on_time[dut.post0_slot]++;
      if (dut.post1_valid && dut.post1_on_time) trace_on_time[dut.post1_slot]++;
      if (dut.demod0_valid && dut.demod0_kind != 0)
        $display(
            "TRACE %0d demod lane 0 kind %0d slot %0d esn0 %0d",
            cycle,
            dut.demod0_kind,
            dut.demod0_slot,
            dut.demod0_esn0
        );
      if (dut.demod1_valid && dut.demod1_kind != 0)
        $display(
            "TRACE %0d demod lane 1 kind %0d slot %0d esn0 %0d",
            cycle,
            dut.demod1_kind,
            dut.demod1_slot,
            dut.demod1_esn0
        );
      if (dut.plan_slot_enable != 0 && cycle % 320 == 0)
        $display(
            "TRACE %0d plan_slot_enable %h on-time 5:%0d 20:%0d 40:%0d",
            cycle,
            dut.plan_slot_enable,
            trace_on_time[5],
            trace_on_time[20],
            trace_on_time[40]
        );
    end
  end

  // Monitor measurements inside the block
  typedef struct {
    int cause;
    int terminal;
    int frame;
    int slot;
    int ts;
    int fraction;
    int frequency;
  } measurement_t;

  measurement_t measurements[$];

  always @(posedge clk) begin
    if (rst_n && dut.meas_valid) begin
      measurement_t m;
      m.cause = dut.meas_cause;
      m.terminal = dut.meas_terminal;
      m.frame = dut.meas_frame;
      m.slot = dut.meas_slot;
      m.ts = dut.meas_time_slot;
      m.fraction = $signed(dut.meas_fraction);
      m.frequency = $signed(dut.meas_frequency);
      $display(
          "INFO cycle %0d measurement type %0d slot %0d frame %0d ts %0d cause %0d fraction %0d frequency %0d",
          cycle, dut.meas_type, m.slot, m.frame, m.ts, m.cause, m.fraction, m.frequency);
      measurements.push_back(m);
    end
  end

  // Report records from m_report
  logic [63:0] reports[$];
  int report_beat = 0;
  logic [63:0] report_first;

  always @(posedge clk) begin
    if (rst_n && m_report_tvalid && m_report_tready) begin
      if (report_beat == 0) begin
        report_first = m_report_tdata;
        if (m_report_tlast) $fatal(1, "report record of one beat");
        report_beat <= 1;
      end else begin
        if (!m_report_tlast) $fatal(1, "report record longer than two beats");
        $display("INFO cycle %0d report %h %h", cycle, report_first, m_report_tdata);
        reports.push_back(report_first);
        reports.push_back(m_report_tdata);
        report_beat <= 0;
      end
    end
  end

  function automatic int wrap16(longint x);
    return int'($signed(16'(x)));
  endfunction

  function automatic int sat16(longint x);
    return x > 32767 ? 32767 : x < -32768 ? -32768 : int'(x);
  endfunction

  // Timing report of one period from its measurements, as the monitor description gives it
  function automatic void expected_report(measurement_t period[$], int first_frame,
                                          output logic [63:0] beat0, output logic [63:0] beat1);
    longint sum_d;
    longint sum_f;
    longint reciprocal;
    int count;
    int first;
    count = period.size();
    first = period[0].fraction;
    sum_d = 0;
    sum_f = 0;
    foreach (period[i]) begin
      if (i > 0) sum_d += wrap16(period[i].fraction - first);
      sum_f += period[i].frequency;
    end
    reciprocal = (65536 + count / 2) / count;
    beat0 = {
      16'(wrap16(first + ((sum_d * reciprocal + 32768) >>> 16))),
      8'd0,
      8'(count),
      6'd0,
      1'b0,
      3'd0,
      8'(first_frame),
      12'(period[0].terminal),
      2'd1
    };
    beat1 = {48'd0, 16'(sat16((sum_f * reciprocal + 32768) >>> 16))};
  endfunction

  // Check one record against its planned burst
  int errors = 0;

  function void check_record(record_t r, burst_t b);
    int expected_bits;
    int sign_errors;
    int index;
    bit bit_value;
    if (r.rate != b.rate || r.modulation != BMCD_MOD_QPSK || r.length != b.length ||
        r.terminal != b.terminal || r.start != b.start_tick || r.flags != 0) begin
      $display(
          "ERROR header of slot %0d frame %0d: rate %0d length %0d terminal %0d start %0d flags %0d",
          r.slot, r.frame, r.rate, r.length, r.terminal, r.start, r.flags);
      errors++;
    end
    if (r.cause != BMCD_CAUSE_NONE) begin
      $display("ERROR slot %0d frame %0d ts %0d has cause %0d", r.slot, r.frame, r.ts, r.cause);
      errors++;
      return;
    end
    expected_bits = 2 * (b.length - 1);
    if (r.llrs != expected_bits || r.llr.size() < expected_bits) begin
      $display("ERROR slot %0d frame %0d carries %0d LLRs, expected %0d", r.slot, r.frame, r.llrs,
               expected_bits);
      errors++;
      return;
    end
    sign_errors = 0;
    for (int k = 1; k < b.length; k++) begin
      for (int j = 1; j >= 0; j--) begin
        index = 2 * (k - 1) + (1 - j);
        bit_value = (b.bits(r.frame, k) >> j) & 1;
        if ($signed(r.llr[index]) == 0 || (($signed(r.llr[index]) < 0) != bit_value)) sign_errors++;
      end
    end
    if (sign_errors != 0) begin
      $display("ERROR slot %0d frame %0d ts %0d: %0d of %0d hard decisions differ", r.slot,
               r.frame, r.ts, sign_errors, expected_bits);
      errors++;
    end
  endfunction

  // Measurements, counters and the reports of the first two periods
  task automatic check_monitors();
    logic [31:0] rdata;
    logic [63:0] beat0;
    logic [63:0] beat1;
    measurement_t period[$];
    int sync_bursts;
    sync_bursts = 0;
    foreach (plan[p]) if (plan[p].kind == BMCD_TYPE_SYNC) sync_bursts++;

    // One measurement per synchronization burst, near zero for an on-time terminal
    for (int f = FIRST_PLANNED; f <= LAST_CHECKED; f++) begin
      foreach (plan[p]) begin
        int found;
        if (plan[p].kind != BMCD_TYPE_SYNC) continue;
        found = 0;
        foreach (measurements[i])
        if (measurements[i].frame == f && measurements[i].slot == plan[p].slot) begin
          found++;
          $display("MEASURE timing_fraction frame %0d slot %0d %0.4f symbol", f, plan[p].slot,
                   measurements[i].fraction / 65536.0);
          if (measurements[i].cause != 0 || measurements[i].terminal != plan[p].terminal ||
                measurements[i].ts != plan[p].ts) begin
            $display("ERROR measurement of frame %0d slot %0d: cause %0d terminal %0d ts %0d", f,
                     plan[p].slot, measurements[i].cause, measurements[i].terminal,
                     measurements[i].ts);
            errors++;
          end
          if (measurements[i].fraction > FRACTION_LIMIT ||
                measurements[i].fraction < -FRACTION_LIMIT) begin
            $display("ERROR frame %0d slot %0d timing error %0d beyond %0d", f, plan[p].slot,
                     measurements[i].fraction, FRACTION_LIMIT);
            errors++;
          end
        end
        if (found != 1) begin
          $display("ERROR frame %0d slot %0d has %0d measurements", f, plan[p].slot, found);
          errors++;
        end
      end
    end
    if (measurements.size() != sync_bursts * (LAST_CHECKED - FIRST_PLANNED + 1)) begin
      $display("ERROR %0d measurements, expected %0d", measurements.size(),
               sync_bursts * (LAST_CHECKED - FIRST_PLANNED + 1));
      errors++;
    end
    read_register(16'h0440, rdata);
    $display("MEASURE tmon_measured %0d", rdata);
    if (rdata != measurements.size()) begin
      $display("ERROR TMON_MEASURED reads %0d, %0d measurements seen", rdata, measurements.size());
      errors++;
    end

    // Periods of frames 0-1 and 2-3, one report each for the terminal
    if (reports.size() != 4) begin
      $display("ERROR %0d report beats, expected 4", reports.size());
      errors++;
      return;
    end
    for (int r = 0; r < 2; r++) begin
      period = {};
      foreach (measurements[i])
      if (measurements[i].frame / PERIOD_FRAMES == r) period.push_back(measurements[i]);
      if (period.size() == 0) begin
        $display("ERROR no measurement for the period of report %0d", r);
        errors++;
        continue;
      end
      expected_report(period, r * PERIOD_FRAMES, beat0, beat1);
      if (reports[2*r] !== beat0 || reports[2*r+1] !== beat1) begin
        $display("ERROR report %0d is %h %h, expected %h %h", r, reports[2*r], reports[2*r+1],
                 beat0, beat1);
        errors++;
      end
    end
    read_register(16'h0020, rdata);
    if (rdata[17:16] != 0 || irq) begin
      $display("ERROR drop interrupts set, INT_STATUS 0x%08h", rdata);
      errors++;
    end
    $display("MEASURE reports %0d", reports.size() / 2);
  endtask

  initial begin
    logic [31:0] rdata;
    logic [15:0] coef[512];
    int checked;
    int found;

    $display("INFO top smoke: %0d time slots of %0d units, %0d bursts per frame", N_TS, L_TS,
             plan.size());
    build_pulses();
    foreach (plan[p])
    for (int f = 0; f < FRAMES; f++)
    for (int k = 0; k < plan[p].length; k++)
    plan[p].symbols[f*512+k] = plan[p].kind == BMCD_TYPE_SYNC ? 2 * (k % 2) : $urandom_range(0, 3);

    repeat (4) @(posedge clk);
    rst_n <= 1;

    // Wait for the memory sweep
    do read_register(16'h0084, rdata); while (rdata[0]);
    $display("INFO cycle %0d sweep done", cycle);

    // Unit settings at reset, then a short correction period
    read_register(16'h0300, rdata);
    if (rdata != 16) $fatal(1, "DEMOD_CFG reads 0x%08h after reset", rdata);
    read_register(16'h0400, rdata);
    if (rdata != 64) $fatal(1, "TMON_SIGNAL_LEVEL reads 0x%08h after reset", rdata);
    read_register(16'h0408, rdata);
    if (rdata != 4) $fatal(1, "RPT_PERIOD_FRAMES reads 0x%08h after reset", rdata);
    write_register(16'h0408, PERIOD_FRAMES);
    write_register(16'h0024, 32'h0003_0000);

    // Load the prototype
    $readmemh("dv/tests/cases/coef/prototype_h0_511.hex", coef);
    for (int n = 0; n < 512; n++) write_register(16'h2000 + 16'(4 * n), {16'd0, coef[n]});
    read_register(16'h2000 + 16'(4 * 300), rdata);
    if (rdata[15:0] !== coef[300]) $fatal(1, "coefficient 300 reads back 0x%04h", rdata[15:0]);
    $display("INFO cycle %0d coefficients loaded", cycle);

    // Plan and frame settings
    write_register(16'h0008, (L_TS << 16) | N_TS);
    foreach (plan[p])
    write_register(16'h4000 + 16'(4 * (64 * plan[p].ts + plan[p].slot)), plan[p].entry());
    write_register(16'h0010, 1);
    do read_register(16'h0014, rdata); while (rdata[0] && !rdata[1]);
    if (!rdata[1]) $fatal(1, "plan rejected, PLAN_STATUS 0x%08h", rdata);
    $display("INFO cycle %0d plan passed its check", cycle);

    // Run the beam
    beam_run = 1;
    wait (beam_frame == FRAMES - 1 && beam_index == FRAME_CYCLES / 2);
    read_register(16'h0018, rdata);
    $display("INFO cycle %0d TIME_STATUS 0x%08h", cycle, rdata);
    if (!rdata[0]) $fatal(1, "time base not locked");
    read_register(16'h0014, rdata);
    $display("INFO PLAN_STATUS 0x%08h", rdata);
    read_register(16'h000C, rdata);
    $display("INFO FRAME_ACTIVE 0x%08h", rdata);
    read_register(16'h0054, rdata);
    $display("MEASURE descriptors_issued %0d", rdata);
    read_register(16'h0340, rdata);
    $display("INFO demodulator bursts %0d erased %0d missed %0d", rdata, dut.stat_demod_erased,
             dut.stat_demod_missed);
    if (rdata != dut.stat_demod_bursts) $fatal(1, "DEMOD_BURSTS reads %0d", rdata);

    // Exactly one record per planned burst of the checked frames
    checked = 0;
    for (int f = FIRST_PLANNED; f <= LAST_CHECKED; f++) begin
      foreach (plan[p]) begin
        found = 0;
        foreach (records[r])
        if (records[r].frame == f && records[r].slot == plan[p].slot &&
              records[r].ts == plan[p].ts) begin
          found++;
          check_record(records[r], plan[p]);
        end
        if (plan[p].kind == BMCD_TYPE_SYNC) begin
          if (found != 0) begin
            $display("ERROR synchronization burst in frame %0d slot %0d has a soft record", f,
                     plan[p].slot);
            errors++;
          end
          continue;
        end
        if (found != 1) begin
          $display("ERROR frame %0d ts %0d slot %0d has %0d records", f, plan[p].ts, plan[p].slot,
                   found);
          errors++;
        end
        checked++;
      end
    end
    foreach (records[r])
    if (records[r].frame < FIRST_PLANNED) begin
      $display("ERROR record for unplanned frame %0d slot %0d", records[r].frame, records[r].slot);
      errors++;
    end
    wait (beam_frame == FRAMES - 1 && beam_index >= DRAIN_DELAY + 400);
    check_monitors();
    $display("MEASURE unit_to_post_cycles %0d", unit_latency);
    if (unit_latency < 0) $fatal(1, "no bin pair of unit 1 seen at post");
    $display("MEASURE records %0d planned bursts checked %0d", records.size(), checked);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

bind bmcd_post bmcd_post_checker post_checker (.*);

bind bmcd_csr bmcd_csr_checker csr_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .PSEL   (PSEL),
    .PENABLE(PENABLE),
    .PWRITE (PWRITE),
    .PADDR  (PADDR),
    .PWDATA (PWDATA),
    .PSTRB  (PSTRB),
    .PREADY (PREADY),
    .PRDATA (PRDATA),
    .PSLVERR(PSLVERR)
);

bind bmcd_plan bmcd_plan_checker plan_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_start(frame_start),
    .cutoff     (cutoff),
    .shadow_bank(shadow_bank),
    .issue_bank (issue_bank),
    .pending    (pending_reg),
    .taken      (taken_reg),
    .desc_valid (desc_valid),
    .desc       (desc)
);
