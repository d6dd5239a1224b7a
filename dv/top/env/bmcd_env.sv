// Top-level environment

// Terminal frequency word of 1 in Hz, 2^-22 turn per tick
localparam real WORD_HZ = 327.68e6 / BMCD_TICK_CYCLES / 4194304.0;

// Model handles for the bound top checker
class bmcd_top_expect;
  static bmcd_schedule schedule;

  // Data burst planned for a record key, -1 when no model is attached
  static function int planned(int epoch, int tag_frame, int t, int s, longint edge_index);
    bmcd_frame frame;
    if (schedule == null) return -1;
    frame = schedule.find(epoch, tag_frame, edge_index);
    if (frame == null) return 0;
    return frame.plan.data_burst(t, s);
  endfunction

  // Frame starts in an interval of edges, and commits that became active there
  static function int swaps_between(int epoch, longint after, longint upto);
    int count;
    if (schedule == null) return -1;
    count = 0;
    foreach (schedule.frames[i])
      if (schedule.frames[i].epoch == epoch && schedule.frames[i].start > after &&
          schedule.frames[i].start <= upto &&
          schedule.frames[i].plan.generation != schedule.frames[i].previous_generation &&
          schedule.frames[i].number > 0)
        count++;
    return count;
  endfunction

  static function int epoch();
    return (schedule == null) ? 0 : schedule.epoch;
  endfunction

  // Entries given an upset of two bits, by epoch and entry address
  static bit upset_entries[string];

  static function bit upset(int epoch, int t, int s);
    return upset_entries.exists($sformatf("%0d:%0d", epoch, 64 * t + s));
  endfunction
endclass

// Stimulus settings of the beam
class bmcd_beam_settings;
  real noise_rms;
  real esn0_db;
  real psk8_extra_db;
  real max_timing_offset;
  real max_frequency_ratio;
  real saturate_gain;
  bit empty_slot[BMCD_SLOTS];
  // Data bursts placed at an ambiguity boundary when the window is above zero (radians)
  real boundary_window;
  real boundary_drift;
  real boundary_offset;
  // Build A data bursts start up to this many symbols off, or cycle through a fixed list
  real preamble_offset;
  real preamble_pattern[$];

  function new();
    noise_rms = 40.0;
    esn0_db = 20.0;
    psk8_extra_db = 0.0;
    max_timing_offset = 0.05;
    max_frequency_ratio = 1e-3;
    saturate_gain = 1.0;
    foreach (empty_slot[s]) empty_slot[s] = 0;
    boundary_window = 0.0;
    boundary_drift = 0.0;
    boundary_offset = 0.0;
    preamble_offset = 4.0;
  endfunction
endclass

// Unit counter read, with its setup cycle
class bmcd_counter_sample;
  string name;
  int address;
  int value;
  longint setup_cycle;
  int epoch;
  int expected;
endclass

class bmcd_env;
  virtual bmcd_top_if vif;
  bmcd_apb_driver apb;
  bmcd_registers regs;
  bmcd_schedule schedule;
  bmcd_strobe_driver strobe;
  bmcd_decoder decoder;
  bmcd_soft_monitor monitor;
  bmcd_chain chain;
  bmcd_scoreboard scoreboard;
  bmcd_monitor_path monitor_path;
  bmcd_report_port report_port;
  bmcd_report_scoreboard report_scoreboard;
  bmcd_plan_upsets upsets;
  int report_period_frames;
  bmcd_plan_generator generator;
  bmcd_beam beam;
  bmcd_beam_settings settings;
  bmcd_terminal terminals[int];
  // Terminal frequency words written to the block, 2^-22 turn per tick
  int terminal_words[int];
  bmcd_frame planned_frames[$];
  int prototype[BMCD_PROTO_TAPS/2];
  // Force words as last written (on low, on high, off low, off high), and whether a slot was
  // ever forced
  bit [31:0] forced_words[4];
  bit forced_any;
  // Monitor and report counter reads, scored once the models have run past them
  bmcd_counter_sample counter_samples[$];
  bit poll_counters;

  longint edge_index;
  longint reset_from;
  longint reset_to;
  bit drove_reset;
  bit drove_strobe;
  bit drove_valid;
  bit [31:0] drove_data;
  bit beam_valid;
  bit in_reset;
  longint watchdog;
  int errors;
  longint bursts_sent;
  longint boundary_bursts;
  longint crossing_bursts;
  // PLAN_STATUS at the end of the last check, and the reject entries compared with the model
  bit [31:0] verdict_status;
  int entries_compared;

  function new(virtual bmcd_top_if vif, int lag, int half_window, int llr_scale,
               int esn0_threshold, int sat_threshold);
    int percent;
    this.vif = vif;
    apb = new(vif);
    regs = new(apb);
    schedule = new();
    strobe = new();
    decoder = new(vif);
    monitor = new(vif);
    chain = new(schedule, lag, half_window, llr_scale, esn0_threshold, sat_threshold);
    scoreboard = new(schedule);
    monitor_path = new(schedule);
    chain.monitors = monitor_path;
    chain.packer.releases = monitor.releases;
    upsets = new();
    chain.upsets = upsets;
    report_port = new(vif);
    report_scoreboard = new(schedule, monitor_path);
    report_scoreboard.port = report_port;
    if (!$value$plusargs("period_frames=%d", report_period_frames)) report_period_frames = 1;
    if ($value$plusargs("soft_ready=%d", percent)) decoder.configure(READY_RANDOM, percent);
    if ($value$plusargs("report_ready=%d", percent)) report_port.configure(READY_RANDOM, percent);
    generator = new();
    settings = new();
    beam = new(2, 0.0);
    bmcd_top_expect::schedule = schedule;
    edge_index = 0;
    reset_from = 0;
    reset_to = 20;
    drove_reset = 1;
    drove_strobe = 0;
    drove_valid = 0;
    drove_data = '0;
    beam_valid = 1;
    in_reset = 0;
    watchdog = 1000000;
    errors = 0;
    bursts_sent = 0;
    boundary_bursts = 0;
    crossing_bursts = 0;
    verdict_status = '0;
    entries_compared = 0;
    forced_words = '{0, 0, 0, 0};
    forced_any = 0;
    if (!$value$plusargs("poll_counters=%d", poll_counters)) poll_counters = 0;
  endfunction

  // Prototype from the committed coefficient file
  function void read_prototype(string path);
    logic [15:0] words[BMCD_PROTO_TAPS/2];
    foreach (words[i]) words[i] = 16'hxxxx;
    $readmemh(path, words);
    foreach (words[i]) begin
      if ($isunknown(words[i])) $fatal(1, "env: %s has no word %0d", path, i);
      prototype[i] = bmcd_sext(words[i], BMCD_COEF_W);
    end
    chain.load_prototype(prototype);
    $display("INFO prototype read from %s", path);
  endfunction

  function bmcd_terminal terminal(int number);
    bmcd_terminal item;
    real symbol_rate;
    if (terminals.exists(number)) return terminals[number];
    item = new(number);
    item.timing_offset = settings.max_timing_offset * (2.0 * ($urandom % 10001) / 10000.0 - 1.0);
    // The residual is set per burst below, since it is a fraction of the burst's symbol rate
    item.frequency_offset = 0.0;
    terminals[number] = item;
    return item;
  endfunction

  // Carrier phase within the window of a boundary, half the bursts drifting across it
  function void place_at_boundary(bmcd_burst burst, int period);
    real pi;
    real step;
    real phase;
    real drift;
    pi = 3.14159265358979323846;
    step = 2.0 * pi / burst.points();
    phase = step * (($urandom % burst.points()) + 0.5) + settings.boundary_offset +
        settings.boundary_window * (2.0 * ($urandom % 10001) / 10000.0 - 1.0);
    burst.frequency_offset = 0.0;
    boundary_bursts++;

    // Drift between half and all of the set amount over the burst, at the boundary mid-burst
    if ($urandom % 2) begin
      drift = settings.boundary_drift * (0.5 + 0.5 * ($urandom % 10001) / 10000.0);
      if ($urandom % 2) drift = -drift;
      burst.frequency_offset = drift / (2.0 * pi * burst.length) * (327.68e6 / period);
      phase -= drift * 0.5 * (burst.length - 1) / burst.length;
      crossing_bursts++;
    end
    burst.carrier_phase = phase;
  endfunction

  // Put the bursts of a frame on the beam at their planned place
  function void place_frame(bmcd_plan_bank plan, int number, longint start);
    bmcd_terminal source;
    bmcd_burst burst;
    bit [31:0] e;
    longint first;
    longint tick;
    int period;
    real level;
    for (int t = 0; t < plan.n_ts; t++)
      for (int s = 0; s < BMCD_SLOTS; s++) begin
        e = plan.entry[t][s];
        if (bmcd_entry::kind(e) == BMCD_TYPE_EMPTY) continue;
        if (bmcd_entry::kind(e) == BMCD_TYPE_ACQ && bmcd_entry::length(e) < 32) continue;
        source = terminal(bmcd_entry::terminal(e));
        period = bmcd_burst::symbol_cycles(bmcd_entry::rate(e));
        level = bmcd_terminal::amplitude_for(
            settings.esn0_db +
                ((bmcd_entry::modulation(e) == BMCD_MOD_8PSK) ? settings.psk8_extra_db : 0.0),
            bmcd_entry::rate(e), settings.noise_rms);
        source.amplitude = settings.empty_slot[s] ? 0.0 : level * settings.saturate_gain;
        first = start + longint'(t) * plan.l_ts * BMCD_UNIT_CYCLES;
        tick = first / BMCD_TICK_CYCLES;
        burst = source.make_burst(s, bmcd_entry::rate(e), bmcd_entry::modulation(e),
                                  bmcd_entry::kind(e), bmcd_entry::length(e), 0, int'(tick), 0);
        burst.timing_offset += real'(first % BMCD_TICK_CYCLES) / period;
        burst.frequency_offset = settings.max_frequency_ratio * (327.68e6 / period) *
            (2.0 * ($urandom % 10001) / 10000.0 - 1.0);
        if (terminal_words.exists(source.number))
          burst.frequency_offset += terminal_words[source.number] * WORD_HZ;
        if (BUILD_A && bmcd_entry::kind(e) == BMCD_TYPE_DATA) begin
          burst.header = PREAMBLE_HEADER;
          burst.timing_offset = (settings.preamble_pattern.size() > 0) ?
              settings.preamble_pattern[t % settings.preamble_pattern.size()] :
              settings.preamble_offset * (2.0 * ($urandom % 10001) / 10000.0 - 1.0);
        end
        if (settings.boundary_window > 0.0 && bmcd_entry::kind(e) == BMCD_TYPE_DATA)
          place_at_boundary(burst, period);
        burst.fill();
        if (bmcd_entry::kind(e) == BMCD_TYPE_DATA)
          scoreboard.add_sent(burst, schedule.epoch, number, t);
        if (burst.amplitude == 0.0) continue;
        beam.add(burst);
        bursts_sent++;
      end
  endfunction

  // Once a frame's cutoff has settled the next plan, place the next frame's bursts
  function void plan_ahead();
    bmcd_frame frame;
    bmcd_strobe_e kind;
    int shift;
    int next;
    longint start;
    frame = schedule.current;
    if (frame == null || edge_index < frame.cutoff() || !frame.next_known) return;
    foreach (planned_frames[i]) if (planned_frames[i] == frame) return;
    planned_frames.push_back(frame);
    next = frame.number + 1;
    kind = strobe.plan_kind.exists(next) ? strobe.plan_kind[next] : STROBE_ON_TIME;
    shift = strobe.plan_shift.exists(next) ? strobe.plan_shift[next] : 0;
    start = frame.expected_end();
    case (kind)
      STROBE_EARLY: place_frame(frame.next_plan, next, start - shift);
      STROBE_LATE: place_frame(frame.next_plan, next + 1, start + shift);
      default: place_frame(frame.next_plan, next, start);
    endcase
  endfunction

  function void collect();
    bmcd_frame frame;
    bmcd_record record;
    bmcd_model_record model;
    bmcd_report report;
    bmcd_plan_error_notice notice;
    while (schedule.new_frames.try_get(frame)) scoreboard.add_frame(frame);
    while (chain.plan_errors.try_get(notice)) scoreboard.add_plan_error(notice);
    while (monitor.records.try_get(record)) scoreboard.put_record(record);
    while (chain.records.try_get(model)) scoreboard.put_model(model);
    while (report_port.records.try_get(report)) report_scoreboard.put_record(report);
  endfunction

  // Clock loop: time base, beam, strobe and reset, in one place so their order is fixed
  task run_clock();
    vif.rst_n <= 1'b0;
    vif.frame_strobe <= 1'b0;
    vif.s_beam_tvalid <= 1'b0;
    vif.s_beam_tdata <= '0;
    apb.idle();
    forever begin
      @(posedge vif.clk);
      edge_index = vif.cycle + 1;
      if (edge_index > watchdog) $fatal(1, "env: watchdog at edge %0d", edge_index);

      // Edge just passed, with what was driven for it
      if (!drove_reset) begin
        if (!in_reset) begin
          scoreboard.epoch_reset(schedule.epoch);
          schedule.apply_reset(edge_index);
          monitor.epoch = schedule.epoch;
          report_port.epoch = schedule.epoch;
        end
        in_reset = 1;
      end else begin
        in_reset = 0;
        schedule.step(edge_index, drove_strobe);
      end
      chain.push('{edge_index: edge_index, reset: !drove_reset, valid: drove_valid, data: drove_data});
      plan_ahead();
      collect();

      // Inputs for the coming edge
      drove_reset = !(edge_index + 1 >= reset_from && edge_index + 1 < reset_to);
      if (beam.now != edge_index + 1) $fatal(1, "env: beam at %0d for edge %0d", beam.now, edge_index + 1);
      drove_strobe = drove_reset && strobe.drive(edge_index + 1, schedule);
      drove_data = beam.next_word();
      drove_valid = beam_valid;
      vif.rst_n <= drove_reset;
      vif.frame_strobe <= drove_strobe;
      vif.s_beam_tvalid <= drove_valid;
      vif.s_beam_tdata <= drove_data;
    end
  endtask

  task start();
    fork
      run_clock();
      decoder.run_forever();
      monitor.run_forever();
      report_port.run_forever();
    join_none
  endtask

  // Reset low on edges from..to-1; returns right before the first edge out of reset
  task reset(longint from, int cycles);
    reset_from = from;
    reset_to = from + cycles;
    wait_until(reset_to);
    forced_words = '{0, 0, 0, 0};
  endtask

  task wait_edges(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  // Return right after the edge before target, so a drive lands on target
  task wait_until(longint target);
    if (vif.cycle + 1 >= target - 1)
      $fatal(1, "env: edge %0d already passed (now %0d)", target, vif.cycle + 1);
    while (vif.cycle + 1 < target - 1) @(posedge vif.clk);
  endtask

  // Load the prototype, check identity, program the beam front end
  task bring_up();
    bit [31:0] data;
    regs.check_identity();
    regs.wait_sweep();
    regs.write_coefficients(prototype);
    apb.read(TABLE_COEF + 4 * 511, data);
    if (bmcd_sext(data[15:0], 16) != prototype[511]) begin
      $display("ERROR: coefficient 511 reads %0d, wrote %0d", bmcd_sext(data[15:0], 16),
               prototype[511]);
      errors++;
    end
    apb.write(REG_INT_ENABLE, 32'h3FF);
    program_slot_path();
    program_reports(report_period_frames);
    $display("INFO bring-up done at edge %0d", vif.cycle + 1);
  endtask

  // SLOT_FORCE_ON and SLOT_FORCE_OFF words that differ from those written, each noted for the
  // model at the edge that ends its access
  task force_slots(bit [BMCD_SLOTS-1:0] on, bit [BMCD_SLOTS-1:0] off);
    bit [31:0] words[4];
    bmcd_apb_result result;
    words = '{on[31:0], on[63:32], off[31:0], off[63:32]};
    if (on != 0 || off != 0) forced_any = 1;
    foreach (words[w]) begin
      if (words[w] == forced_words[w]) continue;
      apb.transfer(1, ((w < 2) ? REG_SLOT_FORCE_ON : REG_SLOT_FORCE_OFF) + 4 * (w % 2), words[w],
                   4'hF, result);
      if (result.slverr) begin
        $display("ERROR: write of %08h to force word %0d refused", words[w], w);
        errors++;
        continue;
      end
      forced_words[w] = words[w];
      chain.set_force(w, words[w], result.access_cycle);
    end
    $display("INFO slots forced on %016h off %016h at edge %0d", on, off, vif.cycle + 1);
  endtask

  // Terminal frequency word in the block and in the model, before its bursts are planned
  task set_terminal_word(int number, int word);
    regs.write_terminal(number, word);
    terminal_words[number] = word;
    chain.post.term_frequency[number] = word;
  endtask

  // Demodulator and soft settings that the model uses, read back
  task program_slot_path();
    apb.write(REG_DEMOD_CFG, 32'(chain.half_window) & 32'h1F);
    apb.write(REG_SOFT_LLR_SCALE, 32'(chain.llr_scale) & 32'hFFF);
    apb.write(REG_SOFT_ESN0_THRESHOLD, 32'(chain.esn0_threshold) & 32'hFF);
    apb.write(REG_SOFT_SAT_THRESHOLD, 32'(chain.sat_threshold) & 32'h1FF);
    apb.read_expect(REG_DEMOD_CFG, 32'(chain.half_window) & 32'h1F, '1, "DEMOD_CFG");
    apb.read_expect(REG_SOFT_LLR_SCALE, 32'(chain.llr_scale) & 32'hFFF, '1, "SOFT_LLR_SCALE");
    apb.read_expect(REG_SOFT_ESN0_THRESHOLD, 32'(chain.esn0_threshold) & 32'hFF, '1,
                    "SOFT_ESN0_THRESHOLD");
    apb.read_expect(REG_SOFT_SAT_THRESHOLD, 32'(chain.sat_threshold) & 32'h1FF, '1,
                    "SOFT_SAT_THRESHOLD");
    $display("INFO half window %0d, LLR scale %0d, Es/N0 threshold %0d, saturation threshold %0d",
             chain.half_window, chain.llr_scale, chain.esn0_threshold, chain.sat_threshold);
  endtask

  // Write a whole shadow plan and its settings; refused writes are counted
  task write_plan(bmcd_plan_bank plan, output int refused);
    bit rejected;
    refused = 0;
    apb.write(REG_FRAME_CFG, bmcd_registers::frame_cfg(plan.n_ts, plan.l_ts));
    for (int t = 0; t < PLAN_TIME_SLOTS; t++)
      for (int s = 0; s < BMCD_SLOTS; s++) begin
        if (plan.broken[t][s]) apb.write(REG_ECC_INJECT, 32'h3);
        regs.write_plan_entry(t, s, plan.entry[t][s], rejected);
        if (plan.broken[t][s]) apb.write(REG_ECC_INJECT, 32'h0);
        if (!rejected) plan_entry_written(t, s);
        refused += rejected;
      end
  endtask

  // Physical bank active as software sees it, which only a frame start changes
  function int active_bank();
    return schedule.commits_done % 2;
  endfunction

  // A shadow entry written afresh loses its upsets
  function void plan_entry_written(int t, int s);
    upsets.written(schedule.epoch, 1 - active_bank(), 64 * t + s, vif.cycle + 1);
  endfunction

  // Inverted bits that a shadow entry still holds from its time in the active bank
  function int shadow_upset(int t, int s);
    return upsets.held(schedule.epoch, 1 - active_bank(), 64 * t + s);
  endfunction

  // Flip bits of one active entry, with the flip's setup on an edge if one is given. The model
  // sees the upset from the first issue read after the transfer.
  task plan_upset(int t, int s, bit [31:0] data_mask, bit [6:0] check_mask,
                  bit expect_refusal = 0, longint setup_edge = -1);
    bmcd_apb_result result;
    bit [31:0] status;
    int bank;
    regs.plan_status(status);
    if (!status[PLAN_LOCKED] && status[PLAN_ACTIVE_BANK] != active_bank()) begin
      $display("ERROR: ACTIVE_BANK %0d before an upset, model has bank %0d", status[PLAN_ACTIVE_BANK],
               active_bank());
      errors++;
    end
    regs.plan_upset_masks(data_mask, check_mask);
    if (setup_edge >= 0) wait_until(setup_edge);
    bank = active_bank();
    regs.plan_upset_flip(t, s, result);
    if (result.slverr != expect_refusal) begin
      $display("ERROR: upset of entry %0d PSLVERR %0d, expected %0d", 64 * t + s, result.slverr,
               expect_refusal);
      errors++;
    end
    if (result.slverr) return;
    if (result.waits < 5) begin
      $display("ERROR: upset of entry %0d took %0d wait states, at least 5 expected", 64 * t + s,
               result.waits);
      errors++;
    end
    upsets.flip(schedule.epoch, bank, 64 * t + s, data_mask, check_mask, result.setup_cycle,
                result.access_cycle);
    if ($countones(data_mask) + $countones(check_mask) >= 2)
      bmcd_top_expect::upset_entries[$sformatf("%0d:%0d", schedule.epoch, 64 * t + s)] = 1;
  endtask

  // Commit, with the check outcome from the model
  task commit(bmcd_plan_bank plan, output bmcd_check_result result);
    bmcd_apb_result access;
    regs.commit(access);
    if (access.slverr) begin
      $display("ERROR: commit of plan %0d refused at edge %0d", plan.generation,
               access.access_cycle);
      errors++;
      result = null;
      return;
    end
    result = schedule.commit(plan, access.access_cycle);
    $display("INFO commit of %s at edge %0d, expected %s", plan.describe(), access.access_cycle,
             result.passed() ? "to pass" : $sformatf("reject causes %02b", result.causes));
  endtask

  // Wait for the check to end and compare the verdict with the model
  task await_verdict(bmcd_check_result result, bmcd_plan_bank plan);
    bit [31:0] status;
    int tries;
    tries = 0;
    forever begin
      regs.plan_status(status);
      if (!status[PLAN_PENDING] || status[PLAN_PASSED] || status[PLAN_TAKEN]) break;
      tries++;
      if (tries > 64 * plan.n_ts + 400) $fatal(1, "env: commit check never ended");
    end
    if (result.passed() && !status[PLAN_PENDING] && !status[PLAN_TAKEN] &&
        status[12:8] != 0) begin
      $display("ERROR: plan %0d rejected with causes %05b, the model passes it", plan.generation,
               status[12:8]);
      errors++;
    end
    if (!result.passed()) begin
      if (status[PLAN_PENDING]) begin
        $display("ERROR: plan %0d still pending after its check, model rejects it",
                 plan.generation);
        errors++;
      end
      if (32'(status[12:8]) != 32'(result.causes)) begin
        $display("ERROR: plan %0d reject causes %05b, model gives %05b", plan.generation,
                 status[12:8], result.causes[4:0]);
        errors++;
      end
      if (!result.doubtful) begin
        entries_compared++;
        if (int'(status[26:16]) != result.first_entry) begin
          $display("ERROR: plan %0d causes %05b REJECT_ENTRY %0d, model gives %0d", plan.generation,
                   status[12:8], status[26:16], result.first_entry);
          errors++;
        end
      end
    end
    verdict_status = status;
  endtask

  // Read PLAN_STATUS after the cutoff and settle the commit decision
  task settle_cutoff();
    bit [31:0] status;
    bmcd_frame frame;
    frame = schedule.current;
    if (vif.cycle + 1 >= frame.cutoff() + 3)
      $fatal(1, "env: cutoff of frame %0d already passed", frame.number);

    // A re-lock can cut the frame before its cutoff, which then never comes
    while (vif.cycle + 1 < frame.cutoff() + 3 && schedule.current == frame) @(posedge vif.clk);
    if (schedule.current != frame) return;
    regs.plan_status(status);
    if (schedule.current != frame) $fatal(1, "env: frame ended before its cutoff was settled");
    schedule.resolve(status[PLAN_TAKEN], $sformatf("frame %0d", frame.number));
  endtask

  // Status registers against the model, away from frame edges
  task check_status();
    bit [31:0] status;
    bit [31:0] active;
    longint start;
    longint finish;
    int commits;
    start = vif.cycle + 1;
    commits = schedule.commits_done;
    regs.plan_status(status);
    apb.read(REG_FRAME_ACTIVE, active);
    finish = vif.cycle + 1;
    if (schedule.current == null || schedule.current.start >= start - 2) return;
    if (commits != schedule.commits_done) return;
    if (status[PLAN_ACTIVE_BANK] != (schedule.commits_done % 2)) begin
      $display("ERROR: active bank %0d after %0d swaps", status[PLAN_ACTIVE_BANK],
               schedule.commits_done);
      errors++;
    end
    if (active != bmcd_registers::frame_cfg(schedule.active.n_ts, schedule.active.l_ts)) begin
      $display("ERROR: FRAME_ACTIVE %08h, model has N_TS %0d L_TS %0d", active,
               schedule.active.n_ts, schedule.active.l_ts);
      errors++;
    end
  endtask

  // Time-base counters against the model
  task check_counters();
    int value;
    regs.read_counter(REG_CNT_STROBE_MISSING, value);
    compare("CNT_STROBE_MISSING", value, schedule.missing);
    regs.read_counter(REG_CNT_STROBE_EARLY, value);
    compare("CNT_STROBE_EARLY", value, schedule.early);
    regs.read_counter(REG_CNT_STROBE_LATE, value);
    compare("CNT_STROBE_LATE", value, schedule.late);
    regs.read_counter(REG_CNT_COMMIT_DONE, value);
    compare("CNT_COMMIT_DONE", value, schedule.commits_done);
    regs.read_counter(REG_CNT_COMMIT_REJECTED, value);
    compare("CNT_COMMIT_REJECTED", value, schedule.commits_rejected);
  endtask

  function void compare(string name, int value, int expected);
    $display("MEASURE %s %0d expected %0d", name, value, expected);
    if (value != expected) begin
      $display("ERROR: %s is %0d, model gives %0d", name, value, expected);
      errors++;
    end
  endfunction

  // Let the pipeline and the model empty, then score
  task finish(longint horizon, bit need_model);
    if (poll_counters) poll_monitor_counters(chain.lag + 20000);
    else wait_edges(chain.lag + 20000);
    // A build A burst can outlast the fixed wait, so wait one more time slot
    if (BUILD_A) wait_edges(schedule.active.l_ts * BMCD_UNIT_CYCLES);
    chain.drain();
    collect();
    scoreboard.final_check(horizon, need_model);

    // Without a forced slot every descriptor switches before the next one and before its start
    $display("MEASURE model_replaced %0d model_expired %0d", chain.post.replaced,
             chain.post.expired);
    if (!forced_any && chain.post.replaced + chain.post.expired != 0) begin
      $display("ERROR: the model replaced %0d and expired %0d descriptors with no slot forced",
               chain.post.replaced, chain.post.expired);
      errors++;
    end
    check_reports();
  endtask

  // Correction period, noted for the model at the edge of the write
  task program_reports(int frames);
    apb.write(REG_RPT_PERIOD_FRAMES, 32'(frames));
    monitor_path.set_period_frames(vif.cycle + 1, frames);
    apb.read_expect(REG_RPT_PERIOD_FRAMES, 32'(frames), '1, "RPT_PERIOD_FRAMES");
    $display("INFO correction period of %0d frames", frames);
  endtask

  static function string counter_name(int address);
    case (address)
      REG_TMON_MEASURED: return "TMON_MEASURED";
      REG_TMON_NO_MONITOR: return "TMON_NO_MONITOR";
      REG_TMON_NO_SIGNAL: return "TMON_NO_SIGNAL";
      REG_TMON_OUTSIDE: return "TMON_OUTSIDE";
      REG_TMON_LOST: return "TMON_LOST";
      REG_RPT_DROPPED: return "RPT_DROPPED";
      REG_RPT_LATE: return "RPT_LATE";
      REG_RPT_LOST: return "RPT_LOST";
      default: return $sformatf("counter %04h", address);
    endcase
  endfunction

  // Read a unit counter and keep the read for scoring. The name is looked up here rather than
  // passed in, because a string argument of this suspending task crashed the Verilator 5.052
  // build with a bad free.
  task sample_counter(int address, output int value);
    bmcd_apb_result result;
    bmcd_counter_sample sample;
    apb.transfer(0, address, 0, 0, result);
    sample = new();
    sample.name = counter_name(address);
    if (result.slverr) begin
      $display("ERROR: apb read of %s refused", sample.name);
      errors++;
    end
    sample.address = address;
    sample.value = int'(result.data);
    sample.setup_cycle = result.setup_cycle;
    sample.epoch = monitor_path.epoch;
    counter_samples.push_back(sample);
    value = sample.value;
  endtask

  // Read the monitor counters back to back while the traffic runs for some edges.
  // TMON_MEASURED takes every other read because it counts most beats. A gap of one cycle after
  // every seventh read moves the reads across the cycles of the lane schedule, whose beats
  // otherwise keep the same phase to the reads.
  task poll_monitor_counters(int edges);
    int others[3] = '{REG_TMON_NO_SIGNAL, REG_TMON_OUTSIDE, REG_TMON_NO_MONITOR};
    longint last_edge;
    int value;
    int reads;
    last_edge = vif.cycle + 1 + edges;
    reads = 0;
    $display("INFO polling the monitor counters from edge %0d to %0d", vif.cycle + 1, last_edge);
    while (vif.cycle + 1 < last_edge) begin
      sample_counter((reads % 2 == 0) ? REG_TMON_MEASURED : others[(reads/2)%3], value);
      reads++;
      if (reads % 7 == 0) wait_edges(1);
    end
    $display("INFO %0d counter reads polled", reads);
  endtask

  // Cycles from which a unit counter holds each of its events since the last reset, in order
  function void counted_from(int address, output longint cycles[$]);
    longint after;
    bmcd_mon_meas meas;
    cycles.delete();
    after = monitor_path.epoch_end.exists(monitor_path.epoch - 1) ?
        monitor_path.epoch_end[monitor_path.epoch-1] : -1;
    case (address)
      REG_TMON_NO_MONITOR: cycles = monitor_path.contexts.no_monitor_cycles;
      REG_TMON_LOST: cycles = monitor_path.contexts.lost_cycles;
      REG_RPT_LATE:
      foreach (report_scoreboard.model.late_cycles[i])
      if (report_scoreboard.model.late_cycles[i] > after)
        cycles.push_back(report_scoreboard.model.late_cycles[i]);
      REG_RPT_DROPPED:
      foreach (report_scoreboard.model.drop_cycles[i])
      if (report_scoreboard.model.drop_cycles[i] > after)
        cycles.push_back(report_scoreboard.model.drop_cycles[i]);
      REG_RPT_LOST:
      foreach (report_scoreboard.model.lost_cycles[i])
      if (report_scoreboard.model.lost_cycles[i] > after)
        cycles.push_back(report_scoreboard.model.lost_cycles[i]);
      default:
      foreach (monitor_path.outcomes[i]) begin
        if (monitor_path.outcomes[i].epoch != monitor_path.epoch) continue;
        meas = monitor_path.outcomes[i].meas;

        // A beat is counted from its own cycle on m_meas_*
        if ((address == REG_TMON_MEASURED && meas.cause == BMCD_CAUSE_NONE && !meas.outside) ||
            (address == REG_TMON_NO_SIGNAL && meas.cause == BMCD_CAUSE_NO_SIGNAL) ||
            (address == REG_TMON_OUTSIDE && meas.outside))
          cycles.push_back(monitor_path.outcomes[i].time_stamp);
      end
    endcase
    cycles.sort();
  endfunction

  // Events held in a cycle, from an ordered list of their first cycles
  static function int held_in(ref longint cycles[$], input longint cycle);
    int low;
    int high;
    int middle;
    low  = 0;
    high = cycles.size();
    while (low < high) begin
      middle = (low + high) / 2;
      if (cycles[middle] <= cycle) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // Every counter read against the model count of its setup cycle. A read is decisive when the
  // model count changes in the cycle before or after, so that a counter one cycle early or late
  // would fail it.
  function void score_counter_samples();
    int addresses[int];
    longint cycles[$];
    longint at;
    int expected;
    int decisive;
    int wrong;
    decisive = 0;
    wrong = 0;
    foreach (counter_samples[i]) addresses[counter_samples[i].address] = 1;
    foreach (addresses[address]) begin
      counted_from(address, cycles);
      foreach (counter_samples[i]) begin
        if (counter_samples[i].address != address) continue;
        if (counter_samples[i].epoch != monitor_path.epoch) begin
          $display("ERROR: %s read at edge %0d before a reset cannot be scored",
                   counter_samples[i].name, counter_samples[i].setup_cycle);
          errors++;
          continue;
        end
        at = counter_samples[i].setup_cycle;
        expected = held_in(cycles, at);
        counter_samples[i].expected = expected;
        if (held_in(cycles, at - 1) != expected || held_in(cycles, at + 1) != expected) decisive++;
        if (counter_samples[i].value == expected) continue;
        wrong++;
        if (wrong <= 10)
          $display("ERROR: %s is %0d in setup cycle %0d, model gives %0d", counter_samples[i].name,
                   counter_samples[i].value, at, expected);
      end
    end
    $display("MEASURE counter_reads %0d decisive %0d wrong %0d", counter_samples.size(), decisive,
             wrong);
    errors += wrong;
    if (poll_counters && decisive == 0) begin
      $display("ERROR: no polled counter read fell next to a counted event");
      errors++;
    end
  endfunction

  task check_reports();
    int value;
    int dropped;
    bit [31:0] status;
    int addresses[8] = '{REG_TMON_MEASURED, REG_TMON_NO_MONITOR, REG_TMON_NO_SIGNAL,
                         REG_TMON_OUTSIDE, REG_TMON_LOST, REG_RPT_LATE, REG_RPT_LOST,
                         REG_RPT_DROPPED};
    bmcd_counter_sample last[$];

    // Read the counters, then score them and every polled read
    foreach (addresses[i]) begin
      sample_counter(addresses[i], value);
      last.push_back(counter_samples[$]);
    end
    dropped = last[$].value;
    report_scoreboard.run_model(vif.cycle + 1);
    score_counter_samples();
    foreach (last[i])
      $display("MEASURE %s %0d expected %0d", last[i].name, last[i].value, last[i].expected);

    // Lost beats stay at zero under accepted plans and long periods
    foreach (last[i])
      if ((last[i].address == REG_TMON_LOST || last[i].address == REG_RPT_LOST) &&
          last[i].value != 0) begin
        $display("ERROR: %s is %0d", last[i].name, last[i].value);
        errors++;
      end

    // Drop interrupts follow the drop counters, both held since reset
    regs.read_counter(REG_SOFT_DROPPED, value);
    apb.read(REG_INT_STATUS, status);
    $display("MEASURE INT_STATUS %08h SOFT_DROPPED %0d", status, value);
    if (status[INT_REPORT_DROPPED] != (dropped > 0) || status[INT_RECORD_DROPPED] != (value > 0))
    begin
      $display("ERROR: INT_STATUS %08h with %0d reports and %0d records dropped", status, dropped,
               value);
      errors++;
    end
    collect();
    report_scoreboard.final_check(vif.cycle + 1, dropped);
  endtask

  function int total_errors();
    return errors + apb.errors + monitor.errors + scoreboard.errors + schedule.errors +
        report_port.errors + report_scoreboard.errors + upsets.errors + chain.errors;
  endfunction
endclass
