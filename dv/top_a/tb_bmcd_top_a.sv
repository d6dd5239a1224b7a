// Top-level bench, build A

module tb_bmcd_top_a;

  import bmcd_top_pkg::*;
  import bmcd_top_a_pkg::*;

  `include "bmcd_defs.vh"

  localparam int N_TS = 2;
  localparam int L_TS = 100;
  localparam longint FRAME_CYCLES = N_TS * L_TS * BMCD_UNIT_CYCLES;
  localparam longint FIRST_STROBE = 64 * BMCD_UNIT_CYCLES;
  localparam int RESET_EDGES = 20;
  localparam bit [31:0] BUILD_A_VALUE = 32'h00000101;

  // Offsets in symbols, cycled over the bursts of each rate and modulation
  localparam int OFFSET_COUNT = 10;
  localparam real OFFSETS[OFFSET_COUNT] = '{
      -4.0, -2.5, 0.0, 1.3, 4.0, -3.35, -0.45, 0.3, 2.6, 3.8
  };

  // Clean runs allow this many symbol errors in one burst
  localparam int CLEAN_BURST_ERRORS = 2;
  // Use case 1 allows 1.0 dB for DE-QPSK, use case 5 a further 1.0 dB
  localparam real SER_LOSS_LIMIT_DB = 2.0;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  bmcd_top_if top_if (.clk(clk));

  bmcd_top dut (
      .clk            (clk),
      .rst_n          (top_if.rst_n),
      .s_beam_tvalid  (top_if.s_beam_tvalid),
      .s_beam_tdata   (top_if.s_beam_tdata),
      .frame_strobe   (top_if.frame_strobe),
      .m_soft_tvalid  (top_if.m_soft_tvalid),
      .m_soft_tready  (top_if.m_soft_tready),
      .m_soft_tdata   (top_if.m_soft_tdata),
      .m_soft_tlast   (top_if.m_soft_tlast),
      .m_report_tvalid(top_if.m_report_tvalid),
      .m_report_tready(top_if.m_report_tready),
      .m_report_tdata (top_if.m_report_tdata),
      .m_report_tlast (top_if.m_report_tlast),
      .s_apb_psel     (top_if.s_apb_psel),
      .s_apb_penable  (top_if.s_apb_penable),
      .s_apb_pwrite   (top_if.s_apb_pwrite),
      .s_apb_paddr    (top_if.s_apb_paddr),
      .s_apb_pwdata   (top_if.s_apb_pwdata),
      .s_apb_pstrb    (top_if.s_apb_pstrb),
      .s_apb_pprot    (top_if.s_apb_pprot),
      .s_apb_pready   (top_if.s_apb_pready),
      .s_apb_prdata   (top_if.s_apb_prdata),
      .s_apb_pslverr  (top_if.s_apb_pslverr),
      .irq            (top_if.irq)
  );

  // Run settings
  string test_name;
  int seed;
  int last_frame;
  real esn0_db;
  real noise_rms;
  real frequency_limit;
  bit force_on;

  bmcd_apb_driver apb;
  bmcd_decoder decoder;
  bmcd_soft_monitor monitor;
  bmcd_beam beam;
  bmcd_pre_burst bursts[string];
  bmcd_pre_burst plan_entries[$];
  int errors = 0;
  int ignored = 0;
  int received = 0;

  function void fail(string text);
    errors++;
    if (errors <= 60) $display("ERROR: %s", text);
  endfunction

  // Beam, strobe and reset for the coming edge
  longint next_edge = 1;
  bit strobe_run = 0;
  longint watchdog;

  task automatic drive_inputs();
    forever begin
      if (beam.now != next_edge) $fatal(1, "beam at %0d for edge %0d", beam.now, next_edge);
      top_if.rst_n <= (next_edge > RESET_EDGES);
      top_if.s_beam_tvalid <= 1'b1;
      top_if.s_beam_tdata <= beam.next_word();
      top_if.frame_strobe <= strobe_run && next_edge >= FIRST_STROBE &&
          (next_edge - FIRST_STROBE) % FRAME_CYCLES == 0;
      @(posedge clk);
      if (next_edge > watchdog) $fatal(1, "watchdog: no finish after %0d cycles", watchdog);
      if (next_edge % FRAME_CYCLES == 0)
        $display("INFO edge %0d, %0d records in, %0d bursts on the beam", next_edge, received,
                 beam.active.size());
      next_edge++;
    end
  endtask

  function longint frame_start(int frame);
    return FIRST_STROBE + longint'(frame) * FRAME_CYCLES;
  endfunction

  // Plan of the clean run: 24 slots over both lanes, every rate and modulation in both time slots
  function void plan_clean();
    bmcd_pre_burst entry;
    int slot;
    int rate;
    int length;
    for (int i = 0; i < 24; i++)
      for (int t = 0; t < N_TS; t++) begin
        slot = (11 * i) % BMCD_SLOTS;
        rate = i % 3;
        case (rate)
          0: length = $urandom_range(64, 256);
          1: length = $urandom_range(32, 136);
          default: length = $urandom_range(8, 36);
        endcase
        entry = new(slot, t, 0, rate, (i / 3) % 2, length, 100 + 2 * i + t);
        plan_entries.push_back(entry);
      end
  endfunction

  // Plan of the SER run: every slot QPSK, the longest burst that fits each rate
  function void plan_ser();
    bmcd_pre_burst entry;
    int rate;
    int length;
    for (int s = 0; s < BMCD_SLOTS; s++)
      for (int t = 0; t < N_TS; t++) begin
        rate = s % 3;
        length = (L_TS << (2 - rate)) - bmcd_pre_burst::HEADER - 8;
        if (length > BMCD_MAX_BURST) length = BMCD_MAX_BURST;
        entry = new(s, t, 0, rate, BMCD_MOD_QPSK, length, 1000 + 2 * s + t);
        plan_entries.push_back(entry);
      end
  endfunction

  // Put every planned burst of frames 1 to last_frame on the beam
  function void place_bursts(bit cycle_offsets);
    bmcd_pre_burst burst;
    bmcd_pre_burst entry;
    int count[int];
    int combination;
    real amplitude;
    longint origin;
    for (int f = 1; f <= last_frame; f++)
      foreach (plan_entries[p]) begin
        entry = plan_entries[p];
        burst = new(entry.slot, entry.time_slot, f, entry.rate, entry.modulation, entry.length,
                    entry.terminal);
        combination = 2 * entry.rate + entry.modulation;
        if (!count.exists(combination)) count[combination] = 0;
        if (cycle_offsets) burst.offset = OFFSETS[count[combination]%OFFSET_COUNT];
        else burst.offset = -4.0 + 8.0 * ($urandom % 10001) / 10000.0;
        count[combination]++;
        burst.frequency_ratio = frequency_limit * (2.0 * ($urandom % 10001) / 10000.0 - 1.0);
        burst.start_tick = 8 * L_TS * entry.time_slot;
        origin = (frame_start(f) + longint'(burst.start_tick) * BMCD_TICK_CYCLES) /
            BMCD_TICK_CYCLES;
        amplitude = bmcd_terminal::amplitude_for(esn0_db, burst.rate, noise_rms);
        burst.build(amplitude, origin);
        beam.add(burst.wave);
        bursts[burst.key()] = burst;
      end
    $display("INFO %0d bursts placed in frames 1 to %0d", bursts.size(), last_frame);
  endfunction

  // Header fields and hard decisions of one record against its burst
  function void score(bmcd_record record);
    bmcd_pre_burst burst;
    string key;
    int bits;
    int wrong;
    int index;
    bit sent;
    byte llr;
    received++;
    if (record.frame > last_frame && record.frame < last_frame + 64) begin
      ignored++;
      return;
    end
    key = $sformatf("%0d/%0d/%0d", record.frame, record.time_slot, record.slot);
    if (!bursts.exists(key)) begin
      fail($sformatf("record of an unplanned burst: %s", record.describe()));
      return;
    end
    burst = bursts[key];
    burst.records++;
    if (burst.records > 1) begin
      fail($sformatf("second record for %s", burst.describe()));
      return;
    end
    burst.esn0 = record.esn0;
    bits = burst.bits_per_symbol();
    if (record.rate != burst.rate || record.modulation != burst.modulation ||
        record.length != burst.length || record.terminal != burst.terminal ||
        record.start != burst.start_tick || record.flags != 0 || record.marked != 0)
      fail($sformatf("header of %s: %s", burst.describe(), record.describe()));
    if (record.cause != BMCD_CAUSE_NONE || record.llr_count != bits * (burst.length - 1)) begin
      fail($sformatf("%s gave %s, expected %0d LLRs", burst.describe(), record.describe(),
                     bits * (burst.length - 1)));
      return;
    end

    // Differential symbol k carries bits B-1 down to 0, a zero LLR decides nothing
    index = 0;
    for (int k = 1; k < burst.length; k++) begin
      wrong = 0;
      for (int j = bits - 1; j >= 0; j--) begin
        sent = (burst.bits[k] >> j) & 1;
        llr = record.llr(index);
        if (llr == 0 || (llr < 0) != sent) begin
          wrong = 1;
          burst.bit_errors++;
        end
        index++;
      end
      burst.symbols++;
      burst.symbol_errors += wrong;
      if (wrong && burst.first_wrong < 0) burst.first_wrong = k;
      if (wrong) burst.last_wrong = k;
    end
  endfunction

  task automatic collect_records();
    bmcd_record record;
    forever begin
      monitor.records.get(record);
      score(record);
    end
  endtask

  // Reset, identity, sweep and prototype
  task automatic bring_up();
    bit [31:0] data;
    logic [15:0] words[BMCD_PROTO_TAPS/2];
    wait (next_edge > RESET_EDGES + 2);
    apb.read(REG_ID, data);
    if (data != BMCD_ID_VALUE) fail($sformatf("ID reads %08h", data));
    apb.read(REG_BUILD, data);
    if (data != BUILD_A_VALUE) fail($sformatf("BUILD reads %08h, expected %08h", data, BUILD_A_VALUE));
    apb.poll(REG_MEM_STATUS, 32'h1, 32'h0, 2000, "reset sweep");
    $display("INFO edge %0d sweep done", next_edge);

    foreach (words[i]) words[i] = 16'hxxxx;
    $readmemh("dv/tests/cases/coef/prototype_h0_511.hex", words);
    foreach (words[i]) begin
      if ($isunknown(words[i])) $fatal(1, "prototype file has no word %0d", i);
      apb.write(TABLE_COEF + 4 * i, {16'd0, words[i]});
    end
    apb.read(TABLE_COEF + 4 * 300, data);
    if (data[15:0] != words[300]) fail($sformatf("coefficient 300 reads %04h", data[15:0]));
    $display("INFO edge %0d prototype loaded", next_edge);
  endtask

  // Shadow plan, frame settings and commit, passed before the first strobe
  task automatic commit_plan();
    bit [31:0] status;
    apb.write(REG_FRAME_CFG, (32'(L_TS) << 16) | 32'(N_TS));
    foreach (plan_entries[p])
      apb.write(TABLE_PLAN + 4 * (64 * plan_entries[p].time_slot + plan_entries[p].slot),
                plan_entries[p].entry());
    if (force_on) begin
      apb.write(REG_SLOT_FORCE_ON, 32'hFFFF_FFFF);
      apb.write(REG_SLOT_FORCE_ON + 4, 32'hFFFF_FFFF);
    end
    apb.write(REG_PLAN_COMMIT, 1);
    do apb.read(REG_PLAN_STATUS, status); while (status[PLAN_PENDING] && !status[PLAN_PASSED]);
    if (!status[PLAN_PASSED])
      $fatal(1, "plan rejected, PLAN_STATUS %08h (causes %05b)", status, status[12:8]);
    if (next_edge >= FIRST_STROBE - 100)
      $fatal(1, "plan passed at edge %0d, too late for the first strobe", next_edge);
    $display("INFO edge %0d plan of %0d entries passed its check", next_edge, plan_entries.size());
  endtask

  // Counters and status after traffic
  task automatic check_counters();
    bit [31:0] data;
    string names[8] = '{
        "DEMOD_ERASED",
        "DEMOD_MISSED",
        "SOFT_OVERFLOW",
        "SOFT_NO_SIGNAL",
        "SOFT_SATURATION",
        "SOFT_PLAN_ERROR",
        "SOFT_RELOCK",
        "SOFT_DROPPED"
    };
    int offsets[8] = '{'h344, 'h348, 'h350, 'h354, 'h358, 'h35C, 'h360, 'h364};
    apb.read('h340, data);
    $display("MEASURE demod_bursts %0d", data);
    if (data < bursts.size()) fail($sformatf("DEMOD_BURSTS %0d below %0d bursts", data, bursts.size()));
    foreach (offsets[i]) begin
      apb.read(offsets[i], data);
      if (data != 0) fail($sformatf("%s reads %0d", names[i], data));
    end
    for (int i = 0; i < 3; i++) begin
      apb.read(REG_CNT_STROBE_MISSING + 4 * i, data);
      if (data != 0) fail($sformatf("strobe counter at %03h reads %0d", REG_CNT_STROBE_MISSING + 4 * i, data));
    end
    apb.read(REG_TIME_STATUS, data);
    if (!data[0]) fail("time base not locked");
    apb.read(REG_IN_SATURATED, data);
    $display("MEASURE in_saturated %0d adc_clipped %0d beam_rms %0.1f", data, beam.clipped,
             beam.rms());
    if (beam.clipped != 0) fail($sformatf("beam model clipped %0d samples", beam.clipped));
  endtask

  // One record per burst, and the symbol errors by rate and modulation
  function void tally(output longint symbols[2], output longint symbol_errors[2]);
    longint cell_symbols[3][2];
    longint cell_errors[3][2];
    longint esn0_sum[2];
    int esn0_count[2];
    int bad_bursts;
    symbols = '{0, 0};
    symbol_errors = '{0, 0};
    esn0_sum = '{0, 0};
    esn0_count = '{0, 0};
    bad_bursts = 0;
    foreach (cell_symbols[r, m]) begin
      cell_symbols[r][m] = 0;
      cell_errors[r][m]  = 0;
    end
    foreach (bursts[k]) begin
      bmcd_pre_burst b;
      b = bursts[k];
      if (b.records != 1) fail($sformatf("%0d records for %s", b.records, b.describe()));
      if (b.records == 0) continue;
      cell_symbols[b.rate][b.modulation] += b.symbols;
      cell_errors[b.rate][b.modulation] += b.symbol_errors;
      symbols[b.modulation] += b.symbols;
      symbol_errors[b.modulation] += b.symbol_errors;
      if (b.esn0 >= 0) begin
        esn0_sum[b.modulation] += b.esn0;
        esn0_count[b.modulation]++;
      end
      if (b.symbol_errors * 10 > b.length) begin
        bad_bursts++;
        if (bad_bursts <= 20)
          $display("INFO %0d of %0d symbols wrong (%0d to %0d) in %s", b.symbol_errors, b.symbols,
                   b.first_wrong, b.last_wrong, b.describe());
      end
    end
    foreach (cell_symbols[r, m])
      if (cell_symbols[r][m] > 0)
        $display("MEASURE rate %0d %s symbols %0d symbol_errors %0d ser %0.5f", r,
                 m ? "8psk" : "qpsk", cell_symbols[r][m], cell_errors[r][m],
                 real'(cell_errors[r][m]) / cell_symbols[r][m]);

    // Loss of each rate alone, for the record only
    if (test_name == "ser")
      for (int r = 0; r < 3; r++)
        if (cell_symbols[r][0] > 0 && cell_errors[r][0] > 0)
          $display("MEASURE rate %0d qpsk_loss_db %0.2f", r,
                   esn0_db - bmcd_de_theory::equivalent(4, real'(cell_errors[r][0]) /
                                                         cell_symbols[r][0]));
    for (int m = 0; m < 2; m++)
      if (esn0_count[m] > 0)
        $display("MEASURE %s mean_esn0_code %0.1f", m ? "8psk" : "qpsk",
                 real'(esn0_sum[m]) / esn0_count[m]);
    $display("MEASURE bursts_over_10pct_errors %0d", bad_bursts);
  endfunction

  task automatic finish_clean();
    longint symbols[2];
    longint symbol_errors[2];
    longint total;
    longint wrong;
    tally(symbols, symbol_errors);
    total = symbols[0] + symbols[1];
    wrong = symbol_errors[0] + symbol_errors[1];
    foreach (bursts[k])
      if (bursts[k].symbol_errors > CLEAN_BURST_ERRORS)
        fail($sformatf("%0d symbol errors in %s", bursts[k].symbol_errors, bursts[k].describe()));
    $display("MEASURE clean_symbols %0d symbol_errors %0d", total, wrong);
    if (total == 0) fail("no symbol scored");
    if (wrong * 1000 > total) fail($sformatf("%0d symbol errors in %0d symbols", wrong, total));
  endtask

  task automatic finish_ser();
    longint symbols[2];
    longint symbol_errors[2];
    real rate;
    real loss;
    tally(symbols, symbol_errors);
    if (symbols[0] == 0) begin
      fail("no QPSK symbol scored");
      return;
    end
    rate = real'(symbol_errors[0]) / symbols[0];
    $display("MEASURE build_a_qpsk symbols %0d symbol_errors %0d ser %0.5f theory %0.5f at %0.2f dB",
             symbols[0], symbol_errors[0], rate, bmcd_de_theory::ser(4, esn0_db), esn0_db);
    if (symbol_errors[0] < 50) begin
      fail($sformatf("only %0d symbol errors, the Es/N0 is too high to measure", symbol_errors[0]));
      return;
    end
    loss = esn0_db - bmcd_de_theory::equivalent(4, rate);
    $display("MEASURE build_a_ser_loss_db %0.2f", loss);
    $display("INFO limit %0.1f dB", SER_LOSS_LIMIT_DB);
    if (loss > SER_LOSS_LIMIT_DB)
      fail($sformatf("DE-QPSK loss %0.2f dB above %0.1f dB", loss, SER_LOSS_LIMIT_DB));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", last_frame)) last_frame = 3;
    if (!$value$plusargs("noise=%f", noise_rms)) noise_rms = (test_name == "ser") ? 40.0 : 10.0;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = (test_name == "ser") ? 9.0 : 20.0;
    if (!$value$plusargs("frequency=%f", frequency_limit)) frequency_limit = 1e-3;
    force_on = $test$plusargs("force_on");
    void'($urandom(seed));
    watchdog = frame_start(last_frame + 2) + 20000;
    $display("INFO build A bench, test %s, seed %0d, Es/N0 %0.1f dB, noise %0.1f, frames 1 to %0d",
             test_name, seed, esn0_db, noise_rms, last_frame);

    apb = new(top_if);
    decoder = new(top_if);
    monitor = new(top_if);
    beam = new(1, noise_rms);
    apb.idle();
    case (test_name)
      "clean": plan_clean();
      "ser": plan_ser();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    place_bursts(test_name == "clean");

    fork
      drive_inputs();
      decoder.run_forever();
      monitor.run_forever();
      collect_records();
    join_none

    bring_up();
    commit_plan();
    strobe_run = 1;

    // Traffic, then half a frame for the last decisions to leave
    wait (next_edge >= frame_start(last_frame + 1) + FRAME_CYCLES / 2);
    check_counters();
    if (test_name == "ser") finish_ser();
    else finish_clean();
    $display("MEASURE records %0d ignored_after_traffic %0d bursts %0d", received, ignored,
             bursts.size());
    errors += apb.errors + monitor.errors;
    if (errors != 0) $fatal(1, "%s: %0d errors", test_name, errors);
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
