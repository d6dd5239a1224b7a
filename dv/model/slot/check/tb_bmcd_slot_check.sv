// Slot path model against the sent bursts

module tb_bmcd_slot_check;

  import bmcd_model_pkg::*;
  import bmcd_top_pkg::*;
  import bmcd_slot_pkg::*;
  import bmcd_slot_check_pkg::*;

  `include "bmcd_defs.vh"

  localparam int N_TS = 4;
  localparam real BEAM_RMS = 130.0;
  localparam real PI = 3.14159265358979323846;

  // 8PSK runs this much above QPSK so both land near a symbol error rate of 1e-2
  localparam real PSK8_EXTRA_DB = 5.3;

  // NCO word in Hz, 2^-22 turn per tick
  localparam real WORD_HZ = 327.68e6 / BMCD_TICK_CYCLES / 4194304.0;

  // Loss against theory allowed by the requirements at a symbol error rate of 1e-2
  localparam real LOSS_LIMIT_DB[2] = '{1.0, 1.5};

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int seed;
  string mode;
  int frames;
  real esn0_db;
  int half_window;
  int l_ts;
  int frame_ticks;
  int frame_cycles;
  longint cycle_count;
  longint watchdog;
  int errors;

  bmcd_beam beam;
  bmcd_plan_model plan;
  bmcd_path_model path;
  bmcd_bit_scoreboard scoreboard;
  int coef[BMCD_PROTO_TAPS/2];
  logic [15:0] prototype[BMCD_PROTO_TAPS/2];

  int records_of[string];
  int slot_rate[BMCD_SLOTS];
  int records_seen;
  int reported;
  real code_sum[2];
  int code_count[2];
  string enables;
  bit use_words;
  string pattern;
  bit use_residual;

  task automatic load_prototype(string path_name);
    for (int i = 0; i < BMCD_PROTO_TAPS / 2; i++) prototype[i] = 16'hxxxx;
    $readmemh(path_name, prototype);
    for (int i = 0; i < BMCD_PROTO_TAPS / 2; i++) begin
      if ($isunknown(prototype[i])) $fatal(1, "slot check: %s has no word %0d", path_name, i);
      coef[i] = bmcd_sext(prototype[i], BMCD_COEF_W);
    end
  endtask

  // Data bursts in every slot, one rate per slot so that no rate guard is needed
  task automatic plan_bursts(real noise_rms);
    bmcd_terminal terminals[BMCD_SLOTS];
    bmcd_plan_table table_in;
    bmcd_burst burst;
    int capacity;
    int length;
    int modulation;
    int offset_steps;
    int residual_steps;
    int word;
    real level;
    for (int slot = 0; slot < BMCD_SLOTS; slot++) begin
      path.post.slot_phase[slot] = $urandom % 65536;
      slot_rate[slot] = $urandom % 3;
      terminals[slot] = new(slot * 7);
      word = int'($urandom % 20001) - 10000;
      if (!use_words) word = 0;
      path.post.term_frequency[terminals[slot].number] = word;
      terminals[slot].frequency_offset = word * WORD_HZ;
    end

    // A new plan in every frame, the first time slot of frame 0 left empty
    for (int frame = 0; frame < frames; frame++) begin
      table_in = new(N_TS, l_ts);
      for (int t = 0; t < N_TS; t++)
      for (int slot = 0; slot < BMCD_SLOTS; slot++) begin
        if (frame == 0 && t == 0) continue;
        if (pattern == "sparse" && (frame * N_TS + t + slot) % 3 != 0) continue;
        capacity = (4 * l_ts) >> slot_rate[slot];
        if (capacity > BMCD_MAX_BURST) capacity = BMCD_MAX_BURST;
        length = (mode == "ser") ? capacity : 2 + $urandom % (capacity - 1);
        modulation = $urandom % 2;
        table_in.entry[t][slot] = bmcd_plan_table::pack(BMCD_TYPE_DATA, slot_rate[slot], modulation,
                                                        length, terminals[slot].number);

        // Terminal level, clock offset and residual frequency for this burst
        level = (noise_rms > 0.0) ? bmcd_terminal::amplitude_for(
            esn0_db + ((modulation == BMCD_MOD_8PSK) ? PSK8_EXTRA_DB : 0.0),
            slot_rate[slot],
            noise_rms
        ) : 16.0;
        offset_steps = $urandom % 101;
        residual_steps = use_residual ? $urandom % 2001 : 1000;
        burst = terminals[slot].make_burst(
            slot,
            slot_rate[slot],
            modulation,
            BMCD_TYPE_DATA,
            length,
            frame,
            BMCD_UNIT_TICKS * l_ts * t,
            table_in.frame_ticks()
        );
        burst.amplitude = level;
        burst.timing_offset = (mode == "ser") ? 0.0 : (offset_steps - 50) / 1000.0;
        burst.frequency_offset += (residual_steps - 1000) * 1e-6 * 327.68e6 /
              bmcd_burst::symbol_cycles(
            slot_rate[slot]
        );
        beam.add(burst);
        scoreboard.add_burst(burst, t);
        records_of[bmcd_bit_scoreboard::key(slot, frame, t)] = 0;
      end
      plan.set(frame, table_in);
    end

    // An empty plan afterwards, because a plan repeats until the next one
    table_in = new(N_TS, l_ts);
    plan.set(frames, table_in);
  endtask

  // Header of a record against its planned burst, then its bits
  task automatic score(bmcd_soft_record record);
    bmcd_burst burst;
    string name;
    int bits;
    int llr_count;
    int burst_errors;
    bit [63:0] word0;
    bit [63:0] word1;
    name = bmcd_bit_scoreboard::key(record.slot, record.frame, record.time_slot);
    records_seen++;
    if (!scoreboard.sent.exists(name)) begin
      $display("ERROR: record for unplanned burst %s", name);
      errors++;
      return;
    end
    burst = scoreboard.sent[name];
    records_of[name]++;
    word0 = record.beats[0];
    word1 = record.beats[1];
    code_sum[burst.modulation] += word0[55:48];
    code_count[burst.modulation]++;
    bits = burst.bits_per_symbol();
    llr_count = int'(word1[27:18]);
    if (record.cause != BMCD_CAUSE_NONE || int'(word0[18:10]) != burst.length ||
        int'(word0[43:32]) != burst.terminal || int'(word0[7:6]) != burst.rate ||
        int'(word0[9:8]) != burst.modulation || llr_count != (burst.length - 1) * bits ||
        int'(word1[17:0]) != burst.start || record.beats.size() != 2 + (llr_count + 7) / 8) begin
      $display("ERROR: record %s header %h %h, %0d beats, for %s", name, word0, word1,
               record.beats.size(), burst.describe());
      errors++;
      return;
    end
    burst_errors = scoreboard.score(record);
    if (mode == "clean" && burst_errors != 0 && reported < 10) begin
      $display("ERROR: %0d symbol errors in %s", burst_errors, burst.describe());
      reported++;
    end
  endtask

  // Symbol error rate of differentially encoded M-PSK with coherent detection
  function automatic real mpsk_ser(int points, real esn0);
    real sum;
    real theta;
    real limit;
    int  steps;
    steps = 2000;
    limit = PI * (points - 1) / points;
    sum   = 0.0;
    for (int i = 0; i < steps; i++) begin
      theta = (i + 0.5) * limit / steps;
      sum += $exp(-esn0 * ($sin(PI / points) ** 2) / ($sin(theta) ** 2));
    end
    return sum * limit / steps / PI;
  endfunction

  function automatic real de_ser(int points, real esn0_db);
    real single;
    single = mpsk_ser(points, 10.0 ** (esn0_db / 10.0));
    return 2.0 * single - single * single;
  endfunction

  // Es/N0 at which theory gives the measured rate
  function automatic real equivalent_esn0(int points, real rate);
    real low;
    real high;
    real middle;
    low  = 0.0;
    high = 30.0;
    for (int i = 0; i < 60; i++) begin
      middle = 0.5 * (low + high);
      if (de_ser(points, middle) > rate) low = middle;
      else high = middle;
    end
    return middle;
  endfunction

  task automatic run();
    real noise_rms;
    real rate;
    real equivalent;
    real loss;
    longint end_cycle;
    longint done;

    noise_rms = (mode == "ser") ? BEAM_RMS / 3.0 : 0.0;
    beam = new(-16000, noise_rms);
    plan = new();
    path = new(plan, -16000, half_window);
    path.front.dc_enable = 0;
    path.enable_all = (enables == "all");
    path.soft_out = new(1024, 0, 256);
    path.load_prototype(coef);
    scoreboard = new();
    plan_bursts(noise_rms);
    for (int r = 0; r < 3; r++) begin
      string list;
      list = "";
      foreach (slot_rate[s]) if (slot_rate[s] == r) list = {list, $sformatf(" %0d", s)};
      $display("INFO rate %0d slots%s", r, list);
    end

    // Run a few chain delays past the last planned frame
    end_cycle = longint'(frames) * frame_cycles + 4 * BMCD_CHAIN_DELAY_1024 * BMCD_TICK_CYCLES;
    done = 0;
    while (beam.now < end_cycle) begin
      @(posedge clk);
      cycle_count++;
      if (beam.now == 0) beam.clear_statistics();
      path.step(beam.next_word());
      while (path.records.size() > 0) score(path.records.pop_front());
      if (beam.now % 32000 == 0)
        $display(
            "INFO cycle %0d, %0d records, %0d symbols, %0d symbol errors",
            beam.now,
            records_seen,
            scoreboard.symbols[0] + scoreboard.symbols[1],
            scoreboard.symbol_errors[0] + scoreboard.symbol_errors[1]
        );
    end

    // Exactly one record per planned burst
    foreach (records_of[k])
      if (records_of[k] != 1) begin
        $display("ERROR: burst %s has %0d records", k, records_of[k]);
        errors++;
      end
    $display("MEASURE beam_rms %0.1f clipped %0d", beam.rms(), beam.clipped);
    $display("MEASURE records %0d issued %0d markers %0d post_samples %0d missed %0d",
             records_seen, path.issued, path.post.markers, path.post.samples, path.vv.stat_missed);
    $display("MEASURE slot_occupancy %0.3f", path.occupancy());
    for (int m = 0; m < 2; m++) begin
      rate = (scoreboard.symbols[m] > 0) ?
          real'(scoreboard.symbol_errors[m]) / scoreboard.symbols[m] : 0.0;
      $display("MEASURE %s symbols %0d symbol_errors %0d ser %0.5f", m ? "8psk" : "qpsk",
               scoreboard.symbols[m], scoreboard.symbol_errors[m], rate);
      if (scoreboard.symbols[m] == 0) begin
        $display("ERROR: no %s symbols checked", m ? "8PSK" : "QPSK");
        errors++;
      end
      if (mode == "clean" && scoreboard.symbol_errors[m] != 0) begin
        $display("ERROR: %0d symbol errors without noise", scoreboard.symbol_errors[m]);
        errors++;
      end
      if (code_count[m] > 0)
        $display(
            "MEASURE %s mean_esn0_code %0.1f (%0.2f dB)",
            m ? "8psk" : "qpsk",
            code_sum[m] / code_count[m],
            (code_sum[m] / code_count[m] - 40.0) / 4.0
        );
      if (mode == "ser") begin
        if (scoreboard.symbol_errors[m] == 0) begin
          $display("ERROR: no %s symbol errors to measure", m ? "8PSK" : "QPSK");
          errors++;
          continue;
        end
        equivalent = equivalent_esn0(m ? 8 : 4, rate);
        loss = esn0_db + (m ? PSK8_EXTRA_DB : 0.0) - equivalent;
        $display("MEASURE %s set_esn0_db %0.2f theory_ser %0.5f loss_db %0.2f",
                 m ? "8psk" : "qpsk", esn0_db + (m ? PSK8_EXTRA_DB : 0.0), de_ser(
                 m ? 8 : 4, esn0_db + (m ? PSK8_EXTRA_DB : 0.0)), loss);
        if (loss > LOSS_LIMIT_DB[m]) begin
          $display("ERROR: %s loss %0.2f dB above %0.1f dB", m ? "8PSK" : "QPSK", loss,
                   LOSS_LIMIT_DB[m]);
          errors++;
        end
      end
    end
  endtask

  initial begin
    string coef_file;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "clean";
    if (!$value$plusargs("frames=%d", frames)) frames = 3;
    if (!$value$plusargs("esn0=%f", esn0_db)) esn0_db = 9.0;
    if (!$value$plusargs("half_window=%d", half_window)) half_window = 16;
    if (!$value$plusargs("l_ts=%d", l_ts)) l_ts = 23;
    if (!$value$plusargs("enables=%s", enables)) enables = "plan";
    if (!$value$plusargs("words=%d", use_words)) use_words = 1;
    if (!$value$plusargs("pattern=%s", pattern)) pattern = "full";
    if (!$value$plusargs("residual=%d", use_residual)) use_residual = 1;
    frame_ticks  = BMCD_UNIT_TICKS * N_TS * l_ts;
    frame_cycles = frame_ticks * BMCD_TICK_CYCLES;
    if (!$value$plusargs("coef_file=%s", coef_file))
      coef_file = "dv/tests/cases/coef/prototype_h0_511.hex";
    void'($urandom(seed));
    errors = 0;
    cycle_count = 0;
    records_seen = 0;
    code_sum = '{0.0, 0.0};
    code_count = '{0, 0};
    watchdog = longint'(frames + 2) * frame_cycles + 100000;
    $display("INFO slot model check, mode %s, seed %0d, %0d frames, L = %0d, L_TS = %0d", mode,
             seed, frames, half_window, l_ts);
    $display("INFO enables %s, pattern %s, NCO words %0d, residual frequency %0d", enables,
             pattern, use_words, use_residual);

    load_prototype(coef_file);
    run();

    if (errors != 0) $fatal(1, "slot check: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk)
    if (cycle_count > watchdog)
      $fatal(1, "slot check: watchdog at cycle %0d", cycle_count);

endmodule
