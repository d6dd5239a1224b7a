// Record scoreboard

// One planned data burst and what it may produce
class bmcd_expect;
  string key;
  bmcd_frame frame;
  int time_slot;
  int slot;
  bit [31:0] entry;
  bmcd_burst burst;
  int allowed;
  bit compare;
  bit optional;
  // Issued with an uncorrectable error, so the entry holds the raw data bits
  bit plan_error;
  // The header differs from the entry, which a misread found later by the model can explain
  bit header_open;
  int count;
  bmcd_record record;
  bmcd_model_record model;
  bit compared;

  function bit allows(int cause);
    return allowed[cause];
  endfunction
endclass

// An interval of beam edges whose bursts are relaxed
class bmcd_relax_window;
  longint from_edge;
  longint to_edge;
  int causes;
  bit stop_compare;
  bit may_miss;
endclass

class bmcd_scoreboard;
  bmcd_schedule schedule;
  bmcd_expect expects[string];
  bmcd_model_record orphans[string];
  bmcd_burst sent[string];
  // Entries the model issued with a plan error, and plan-error records that came before it
  bmcd_plan_error_notice plan_errors[string];
  bit plan_error_tags[string];
  // Entries the model's issue read with other data bits than those written
  bmcd_plan_error_notice misreads[string];
  bmcd_record parked[$];
  bmcd_relax_window windows[$];
  int errors;
  int records;
  int erasures[8];
  int compared;
  int model_only;
  // Records whose overflow the model left open, records the model drops at the full record
  // queue and finds missing, and those it may or may not drop
  int overflow_undecided;
  int drops_matched;
  int drops_open;
  longint symbols[2];
  longint symbol_errors[2];
  longint bit_errors;
  // The same split by rate code
  longint rate_symbols[2][3];
  longint rate_symbol_errors[2][3];
  // Worst burst by symbol errors and by longest run of them, per modulation
  int burst_errors_max[2];
  int burst_run_max[2];
  // Bursts with more symbol errors than this are listed, off below zero
  int burst_error_limit;
  int bursts_over_limit;
  // Causes every burst may also end with, beyond none
  int extra_causes;
  bit compare_enabled;
  int max_errors_shown;

  function new(bmcd_schedule schedule);
    this.schedule = schedule;
    errors = 0;
    records = 0;
    compared = 0;
    model_only = 0;
    overflow_undecided = 0;
    drops_matched = 0;
    drops_open = 0;
    foreach (erasures[c]) erasures[c] = 0;
    symbols = '{0, 0};
    symbol_errors = '{0, 0};
    bit_errors = 0;
    foreach (rate_symbols[m, r]) begin
      rate_symbols[m][r] = 0;
      rate_symbol_errors[m][r] = 0;
    end
    burst_errors_max = '{0, 0};
    burst_run_max = '{0, 0};
    burst_error_limit = -1;
    bursts_over_limit = 0;
    extra_causes = 0;
    compare_enabled = 1;
    if (!$value$plusargs("errors_shown=%d", max_errors_shown)) max_errors_shown = 40;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= max_errors_shown) $display("ERROR: scoreboard: %s", text);
  endfunction

  static function string key_of(int epoch, int frame_number, int t, int s);
    return $sformatf("%0d:%0d/%0d/%0d", epoch, frame_number, t, s);
  endfunction

  function void add_sent(bmcd_burst burst, int epoch, int frame_number, int t);
    sent[key_of(epoch, frame_number, t, burst.slot)] = burst;
  endfunction

  // Expectations of a frame once its plan is fixed
  function void add_frame(bmcd_frame frame);
    bmcd_expect item;
    bmcd_plan_bank plan;
    plan = frame.plan;
    for (int t = 0; t < plan.n_ts; t++)
      for (int s = 0; s < BMCD_SLOTS; s++) begin
        if (!plan.data_burst(t, s)) continue;
        item = new();
        item.key = key_of(frame.epoch, frame.number, t, s);
        item.frame = frame;
        item.time_slot = t;
        item.slot = s;
        item.entry = plan.entry[t][s];
        item.burst = sent.exists(item.key) ? sent[item.key] : null;
        item.allowed = 1 << BMCD_CAUSE_NONE;
        item.allowed |= extra_causes;
        item.compare = compare_enabled;
        item.optional = 0;
        item.plan_error = 0;
        item.count = 0;
        item.compared = 0;
        foreach (windows[w]) apply_window(item, windows[w]);
        expects[item.key] = item;
      end

    // Plan errors the model issued ahead of this frame's start
    for (int t = 0; t < plan.n_ts; t++)
      for (int s = 0; s < BMCD_SLOTS; s++) begin
        if (plan_errors.exists(key_of(frame.epoch, frame.number, t, s)))
          expect_plan_error(frame, plan_errors[key_of(frame.epoch, frame.number, t, s)]);
        if (misreads.exists(key_of(frame.epoch, frame.number, t, s)))
          expect_misread(frame, misreads[key_of(frame.epoch, frame.number, t, s)]);
      end
    retry_parked();
  endfunction

  // An entry that the model's issue read as uncorrectable or with other data bits
  function void add_plan_error(bmcd_plan_error_notice notice);
    string key;
    string tag;
    bmcd_frame frame;
    key = key_of(notice.epoch, notice.frame_number, notice.time_slot, notice.slot);
    tag = key_of(notice.epoch, notice.frame_number % 256, notice.time_slot, notice.slot);
    frame = null;
    foreach (schedule.frames[i])
      if (schedule.frames[i].epoch == notice.epoch && schedule.frames[i].number == notice.frame_number)
        frame = schedule.frames[i];
    if (!notice.uncorrectable) begin
      misreads[key] = notice;
      if (frame != null) expect_misread(frame, notice);
      return;
    end
    plan_errors[key] = notice;
    plan_error_tags[tag] = 1;
    if (frame != null) expect_plan_error(frame, notice);
    retry_parked();
  endfunction

  // A miscorrected entry, or one whose upset leaves a valid codeword, is issued as it reads. The
  // header is then judged against that word. Only data bursts that stay data bursts are followed.
  function void expect_misread(bmcd_frame frame, bmcd_plan_error_notice notice);
    bmcd_expect item;
    string key;
    key = key_of(frame.epoch, frame.number, notice.time_slot, notice.slot);
    if (!expects.exists(key) || bmcd_entry::kind(notice.word) != BMCD_TYPE_DATA) begin
      error($sformatf("entry %s reads as %08h, a misread the scoreboard does not follow", key,
                      notice.word));
      return;
    end
    item = expects[key];
    if (item.plan_error || item.entry == notice.word) return;
    item.entry = notice.word;
    if (item.record != null) item.header_open = !header_matches(item);
  endfunction

  // The burst's record becomes a header-only erasure with the raw fields of the entry
  function void expect_plan_error(bmcd_frame frame, bmcd_plan_error_notice notice);
    bmcd_expect item;
    string key;
    string tag;
    key = key_of(frame.epoch, frame.number, notice.time_slot, notice.slot);
    tag = key_of(frame.epoch, frame.tag_frame(), notice.time_slot, notice.slot);
    if (expects.exists(key)) item = expects[key];
    else begin
      item = new();
      item.key = key;
      item.frame = frame;
      item.time_slot = notice.time_slot;
      item.slot = notice.slot;
      item.burst = null;
      item.compare = compare_enabled;
      item.optional = 0;
      item.count = 0;
      item.compared = 0;
      expects[key] = item;
    end
    if (item.plan_error) return;
    item.plan_error = 1;
    item.entry = notice.word;
    item.allowed = 1 << BMCD_CAUSE_PLAN_ERROR;
    if (item.model == null && orphans.exists(tag)) begin
      item.model = orphans[tag];
      orphans.delete(tag);
      try_compare(item);
    end
  endfunction

  // Plan-error records wait for the model's issue, which runs behind the block
  function void retry_parked();
    bmcd_record waiting[$];
    waiting = parked;
    parked.delete();
    foreach (waiting[i]) put_record(waiting[i]);
  endfunction

  // Bursts open at a reset never give a record after it
  function void epoch_reset(int epoch);
    foreach (expects[k])
      if (expects[k].frame.epoch == epoch && expects[k].count == 0) expects[k].optional = 1;
  endfunction

  // Relax the expectations of bursts that overlap an interval of beam edges, frames planned later too
  function void relax(longint from_edge, longint to_edge, int causes, bit stop_compare,
                      bit may_miss);
    bmcd_relax_window window;
    window = new();
    window.from_edge = from_edge;
    window.to_edge = to_edge;
    window.causes = causes;
    window.stop_compare = stop_compare;
    window.may_miss = may_miss;
    windows.push_back(window);
    foreach (expects[k]) apply_window(expects[k], window);
  endfunction

  function void apply_window(bmcd_expect item, bmcd_relax_window window);
    longint first;
    longint last;
    first = item.frame.slot_start(item.time_slot);
    last = first + longint'(bmcd_entry::length(item.entry)) *
        bmcd_burst::symbol_cycles(bmcd_entry::rate(item.entry)) + 40000;
    if (last < window.from_edge || first - 8000 > window.to_edge) return;
    item.allowed |= window.causes;
    if (window.stop_compare) item.compare = 0;
    if (window.may_miss) item.optional = 1;
  endfunction

  // Planned bursts without a record, counted up to an edge
  function int missing_count(longint horizon);
    int count;
    count = 0;
    foreach (expects[k])
      if (expects[k].frame.slot_start(expects[k].time_slot) <= horizon && expects[k].count == 0)
        count++;
    return count;
  endfunction

  // A plan-error record leaves up to a time slot before its frame starts
  function bmcd_expect lookup_record(bmcd_record record);
    longint edge_index;
    edge_index = record.first_edge;
    if (record.cause == BMCD_CAUSE_PLAN_ERROR) edge_index += 1024 * BMCD_UNIT_CYCLES;
    return lookup(record.epoch, record.frame, record.time_slot, record.slot, edge_index);
  endfunction

  // The 8-bit tag repeats every 256 frames, and a burst can be held that long when re-locks keep
  // its slot from falling silent. Of the frames with the tag that started by the edge, take the
  // newest whose burst still lacks a record (or a model record), and the newest otherwise.
  function bmcd_expect lookup(int epoch, int tag_frame, int t, int s, longint edge_index,
                              bit for_model = 0);
    bmcd_frame frame;
    bmcd_expect newest;
    bmcd_expect item;
    string key;
    bit first;
    newest = null;
    first  = 1;
    for (int i = schedule.frames.size() - 1; i >= 0; i--) begin
      frame = schedule.frames[i];
      if (frame.epoch != epoch || frame.tag_frame() != tag_frame) continue;
      if (edge_index >= 0 && frame.start > edge_index) continue;
      key  = key_of(epoch, frame.number, t, s);
      item = expects.exists(key) ? expects[key] : null;
      if (first) newest = item;
      first = 0;
      if (item != null && (for_model ? item.model == null : item.count == 0)) return item;
    end
    return newest;
  endfunction

  // A record from the block
  function void put_record(bmcd_record record);
    bmcd_expect item;
    if (record.cause == BMCD_CAUSE_PLAN_ERROR && !plan_error_tags.exists(record.key())) begin
      parked.push_back(record);
      return;
    end
    item = lookup_record(record);
    if (record.cause == BMCD_CAUSE_PLAN_ERROR && (item == null || !item.plan_error)) begin
      parked.push_back(record);
      return;
    end
    take_record(record, item);
  endfunction

  // A record judged against its planned burst, or against none
  function void take_record(bmcd_record record, bmcd_expect item);
    bit [31:0] e;
    int bits;
    records++;
    erasures[record.cause]++;
    if (item == null) begin
      error($sformatf("record for no planned data burst: %s", record.describe()));
      return;
    end
    item.count++;
    if (item.count > 1) begin
      error($sformatf("second record for one burst: %s", record.describe()));
      return;
    end
    item.record = record;
    e = item.entry;
    bits = (bmcd_entry::modulation(e) == BMCD_MOD_8PSK) ? 3 : 2;

    // Header against the plan of the burst's own frame, or against a misread of its entry
    item.header_open = !header_matches(item);
    // The model alone decides which bursts a re-lock erases, which overflow and which a forced-off
    // slot erases
    if (!item.allows(record.cause) && !((record.cause == BMCD_CAUSE_RELOCK ||
                                         record.cause == BMCD_CAUSE_OVERFLOW ||
                                         record.cause == BMCD_CAUSE_PLAN_ERROR) && item.compare))
      error($sformatf("cause %0d not expected: %s", record.cause, record.describe()));
    if (record.cause == BMCD_CAUSE_NONE && record.llr_count != (record.length - 1) * bits)
      error($sformatf("LLR count %0d, expected %0d: %s", record.llr_count,
                      (record.length - 1) * bits, record.describe()));
    // The model decides the coefficient-error flag of a record it compares
    if (record.cause == BMCD_CAUSE_NONE &&
        (record.flags & ~(int'(item.compare) << BMCD_FLAG_COEF_ERROR)) != 0)
      error($sformatf("flags set on a clean burst: %s", record.describe()));
    if (record.cause == BMCD_CAUSE_RELOCK && (record.flags & (1 << BMCD_FLAG_RELOCK)) == 0 &&
        (record.flags & (1 << BMCD_FLAG_ERASE)) == 0)
      error($sformatf("re-lock erasure without its flag: %s", record.describe()));
    if (record.cause == BMCD_CAUSE_PLAN_ERROR &&
        (record.flags & ((1 << BMCD_FLAG_PLAN_ERROR) | (1 << BMCD_FLAG_ERASE))) == 0)
      error($sformatf("plan-error erasure without its flag: %s", record.describe()));

    if (record.cause == BMCD_CAUSE_NONE) count_symbols(item);
    try_compare(item);
  endfunction

  function bit header_matches(bmcd_expect item);
    bit [31:0] e;
    e = item.entry;
    return item.record.rate == bmcd_entry::rate(e) &&
        item.record.modulation == bmcd_entry::modulation(e) &&
        item.record.length == bmcd_entry::length(e) &&
        item.record.terminal == bmcd_entry::terminal(e) &&
        item.record.start == item.frame.plan.slot_ticks() * item.time_slot;
  endfunction

  // A record from the reference chain
  function void put_model(bmcd_model_record model);
    bmcd_expect item;
    item =
        lookup(model.epoch, model.record.frame, model.record.time_slot, model.record.slot, -1, 1);
    if (item == null && model.record.cause == BMCD_CAUSE_PLAN_ERROR) begin
      orphans[model.key()] = model;
      return;
    end
    if (item == null) begin
      model_only++;
      return;
    end
    item.model = model;
    try_compare(item);
  endfunction

  // A burst whose record the model drops must have none
  function bit dropped(bmcd_expect item);
    return item.model != null && (item.model.record.dropped || item.model.record.drop_possible);
  endfunction

  // Every beat bit for bit once both records are in; the model also decides the cause
  function void try_compare(bmcd_expect item);
    bit [63:0] want[$];
    if (item.compared || item.record == null || item.model == null || !item.compare) return;
    item.compared = 1;
    want = item.model.record.beats;
    if (item.model.record.dropped) begin
      error($sformatf("record of a burst that the model drops at the full record queue: %s",
                      item.record.describe()));
      return;
    end

    // Where the model cannot tell whether a word found the buffer full, either record is right
    if (item.record.cause == BMCD_CAUSE_OVERFLOW && item.model.record.overflow_possible) begin
      want[0][46:44] = 3'(BMCD_CAUSE_OVERFLOW);
      want[1][27:18] = '0;
      while (want.size() > 2) void'(want.pop_back());
      overflow_undecided++;
    end
    compared++;
    if (item.record.beats.size() != want.size()) begin
      error($sformatf("%0d beats, model gives %0d (cause %0d): %s", item.record.beats.size(),
                      want.size(), item.model.record.cause, item.record.describe()));
      return;
    end
    foreach (item.record.beats[i])
      if (item.record.beats[i] != want[i]) begin
        error($sformatf("beat %0d is %h, model gives %h: %s", i, item.record.beats[i], want[i],
                        item.record.describe()));
        return;
      end
  endfunction

  // Hard decisions from the LLR signs against the sent Gray bits
  function void count_symbols(bmcd_expect item);
    int bits;
    int index;
    int modulation;
    bit wrong;
    int burst_errors;
    int run;
    int longest;
    int first_wrong;
    int last_wrong;
    if (item.burst == null) return;
    modulation = bmcd_entry::modulation(item.entry);
    bits = item.burst.bits_per_symbol();
    index = 0;
    burst_errors = 0;
    run = 0;
    longest = 0;
    first_wrong = -1;
    last_wrong = -1;
    for (int k = 1; k < item.burst.length; k++) begin
      wrong = 0;
      for (int j = bits - 1; j >= 0; j--) begin
        if ((item.record.llr(index) < 0) != item.burst.bits[k][j]) begin
          wrong = 1;
          bit_errors++;
        end
        index++;
      end
      symbols[modulation]++;
      symbol_errors[modulation] += wrong;
      rate_symbols[modulation][bmcd_entry::rate(item.entry)]++;
      rate_symbol_errors[modulation][bmcd_entry::rate(item.entry)] += wrong;
      burst_errors += wrong;
      if (wrong && first_wrong < 0) first_wrong = k;
      if (wrong) last_wrong = k;
      run = wrong ? run + 1 : 0;
      if (run > longest) longest = run;
    end

    // Track the worst burst
    if (burst_errors > burst_errors_max[modulation]) burst_errors_max[modulation] = burst_errors;
    if (longest > burst_run_max[modulation]) burst_run_max[modulation] = longest;
    if (burst_error_limit >= 0 && burst_errors > burst_error_limit) begin
      bursts_over_limit++;
      $display("INFO %0d symbol errors from %0d to %0d, longest run %0d, phase %0.4f rad, frequency %0.1f Hz: %s",
               burst_errors, first_wrong, last_wrong, longest, item.burst.carrier_phase,
               item.burst.frequency_offset, item.burst.describe());
    end
  endfunction

  // Key of time slot 0 of the frame after the current one, issued before that frame starts
  function bit next_frame_key(string key);
    string prefix;
    if (schedule.current == null) return 0;
    prefix = $sformatf("%0d:%0d/0/", schedule.current.epoch, (schedule.current.number + 1) % 256);
    return key.len() > prefix.len() && key.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // Exactly one record for every burst whose frame ended before the horizon
  function void final_check(longint horizon, bit need_model);
    int missing;
    int unchecked;
    bmcd_record waiting[$];
    missing = 0;
    unchecked = 0;

    // Plan-error records the model never issued are judged as they stand, except those of the
    // frame that has not started yet
    waiting = parked;
    parked.delete();
    foreach (waiting[i])
      if (!next_frame_key(waiting[i].key())) take_record(waiting[i], lookup_record(waiting[i]));
    foreach (orphans[k])
      if (!next_frame_key(k)) error($sformatf("model plan error %s for no frame of the schedule", k));
    foreach (expects[k]) begin
      if (expects[k].record != null && expects[k].header_open)
        error($sformatf("header does not match plan %0d entry %08h: %s",
                        expects[k].frame.plan.generation, expects[k].entry,
                        expects[k].record.describe()));
      if (expects[k].frame.slot_start(expects[k].time_slot) > horizon) continue;
      if (expects[k].count == 0 && expects[k].model != null && expects[k].model.record.dropped)
        drops_matched++;
      else if (expects[k].count == 0 && dropped(expects[k])) drops_open++;
      else if (expects[k].count == 0 && !expects[k].optional) begin
        missing++;
        error($sformatf("no record for burst %s, entry %08h of plan %0d", k, expects[k].entry,
                        expects[k].frame.plan.generation));
      end
      if (need_model && expects[k].compare && expects[k].record != null && !expects[k].compared)
      begin
        unchecked++;
        error($sformatf("record %s has no model record to compare with", k));
      end
    end
    $display("MEASURE records %0d compared %0d missing %0d unchecked %0d model_only %0d", records,
             compared, missing, unchecked, model_only);
    report_uncompared(horizon);
    $display("MEASURE overflow_undecided %0d drops_matched %0d drops_open %0d", overflow_undecided,
             drops_matched, drops_open);
    $display("MEASURE plan_error_entries %0d", plan_errors.size());
    $display("MEASURE erasures overflow %0d no_signal %0d saturation %0d plan_error %0d relock %0d",
             erasures[BMCD_CAUSE_OVERFLOW], erasures[BMCD_CAUSE_NO_SIGNAL],
             erasures[BMCD_CAUSE_SATURATION], erasures[BMCD_CAUSE_PLAN_ERROR],
             erasures[BMCD_CAUSE_RELOCK]);
  endfunction

  // Records compared beat for beat, and the others by reason
  function void report_uncompared(longint horizon);
    int relaxed;
    int no_model;
    relaxed = 0;
    no_model = 0;
    foreach (expects[k]) begin
      if (expects[k].record == null || expects[k].compared) continue;
      if (!expects[k].compare) relaxed++;
      else no_model++;
    end
    $display("MEASURE records_compared %0d uncompared %0d", compared - overflow_undecided,
             overflow_undecided + relaxed + no_model);
    $display("MEASURE uncompared_overflow_open %0d drops_open %0d", overflow_undecided,
             drops_open);
    $display("MEASURE uncompared_relax_window %0d uncompared_no_model_record %0d", relaxed,
             no_model);
  endfunction

  function int expected_count(longint horizon);
    int count;
    count = 0;
    foreach (expects[k])
      if (expects[k].frame.slot_start(expects[k].time_slot) <= horizon) count++;
    return count;
  endfunction
endclass
