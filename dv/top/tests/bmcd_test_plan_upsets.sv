// Plan upset tests

// One upset entry, with the frames in which the model must read it as upset
class bmcd_upset_target;
  int time_slot;
  int slot;
  bit [31:0] data_mask;
  bit [6:0] check_mask;
  int first_frame;
  int last_frame;
  // Entry as written, and how its reads decode after the upset
  bit [31:0] stored;
  bmcd_entry_read_e outcome;
  bit [31:0] word;

  function new(int time_slot, int slot, bit [31:0] data_mask, bit [6:0] check_mask);
    this.time_slot = time_slot;
    this.slot = slot;
    this.data_mask = data_mask;
    this.check_mask = check_mask;
    first_frame = -1;
    last_frame = -1;
  endfunction

  static function bmcd_upset_target create(int time_slot, int slot, bit [31:0] data_mask,
                                           bit [6:0] check_mask);
    bmcd_upset_target target;
    target = new(time_slot, slot, data_mask, check_mask);
    return target;
  endfunction

  function int address();
    return 64 * time_slot + slot;
  endfunction

  function void predict(bit [31:0] entry);
    stored  = entry;
    outcome = bmcd_plan_secded::upset(entry, data_mask, check_mask, word);
  endfunction

  // Reads give a plan-error erasure, or a burst under other data bits than those written
  function bit erased();
    return outcome == ENTRY_UNCORRECTABLE;
  endfunction

  function bit misread();
    return outcome != ENTRY_UNCORRECTABLE && word != stored;
  endfunction
endclass

// Decoder outcomes that an upset of three or more bits is drawn for
typedef enum int {
  WIDE_UNCORRECTABLE,
  WIDE_MISCORRECTED_DATA,
  WIDE_MISCORRECTED_CHECK,
  WIDE_UNDETECTED
} bmcd_wide_upset_e;

// Terminal field of a plan entry
localparam bit [31:0] TERMINAL_BITS = ((32'h1 << BMCD_TERMINAL_W) - 1) << BMCD_PLAN_TERMINAL_LSB;

class bmcd_test_plan_upset_base extends bmcd_test;
  bmcd_upset_target targets[$];

  function new(bmcd_env env, string name);
    super.new(env, name);
  endfunction

  // Quiet beam, and the scrubber stopped so that only issue and checker reads meet the upsets
  task prepare();
    env.settings.noise_rms = 10.0;
    env.settings.esn0_db = 20.0;
    env.beam.noise_rms = env.settings.noise_rms;
    env.apb.write(REG_SCRUB_PERIOD, 32'h0);
    env.apb.read_expect(REG_SCRUB_PERIOD, 32'h0, 32'hFFFF, "SCRUB_PERIOD");
  endtask

  // Issue point of time slot t of a frame. Time slot 0 stands for the next frame's, issued at
  // the cutoff.
  static function longint issue_point(bmcd_frame frame, int t);
    int previous;
    previous = (t == 0) ? frame.plan.n_ts - 1 : t - 1;
    return frame.slot_start(previous) + ISSUE_OFFSET * BMCD_UNIT_CYCLES;
  endfunction

  static function longint read_edge(bmcd_frame frame, int t, int s);
    return issue_point(frame, t) + ISSUE_FIRST_READ + s;
  endfunction

  // Distinct random slots
  static function void pick_slots(int count, ref int slots[$]);
    bit taken[BMCD_SLOTS];
    int s;
    slots.delete();
    foreach (taken[i]) taken[i] = 0;
    while (slots.size() < count) begin
      s = $urandom % BMCD_SLOTS;
      if (taken[s]) continue;
      taken[s] = 1;
      slots.push_back(s);
    end
  endfunction

  // Two distinct bits of a field
  static function bit [31:0] two_bits(int low, int high);
    int first;
    int second;
    first = low + $urandom % (high - low + 1);
    do second = low + $urandom % (high - low + 1); while (second == first);
    return (32'h1 << first) | (32'h1 << second);
  endfunction

  // Same entries under a new generation, so that a commit replaces the active bank
  function bmcd_plan_bank renewed(bmcd_plan_bank plan, string label);
    return env.generator.finish(plan.copy(), label);
  endfunction

  // Commit a plan and wait for the first frame under it
  task replace_plan(bmcd_plan_bank plan);
    bit passed;
    write_shadow(plan);
    commit_plan(plan, passed);
    if (!passed) $fatal(1, "%s: %s rejected by the model", name, plan.describe());
    while (env.schedule.busy()) next_frame();
    $display("INFO %s active from frame %0d", plan.describe(), env.schedule.current.number);
  endtask

  // Upset one target, with the flip set up on an edge
  task upset(bmcd_upset_target target, longint setup_edge);
    int count;
    target.predict(env.schedule.current.plan.entry[target.time_slot][target.slot]);
    count = env.upsets.events.size();
    env.plan_upset(target.time_slot, target.slot, target.data_mask, target.check_mask, 0,
                   setup_edge);
    if (env.upsets.events.size() == count) return;
    if (setup_edge >= 0 && env.upsets.events[$].first_edge != setup_edge)
      fail($sformatf(
           "upset of entry %0d set up at edge %0d, wanted %0d",
           target.address(),
           env.upsets.events[$].first_edge,
           setup_edge
           ));
    targets.push_back(target);
  endtask

  // Draw an upset of a given weight over data bits low to high and the check bits with the
  // wanted outcome. A misread must change the terminal field alone, so the burst keeps its
  // place and length and only its header and frequency word change.
  static function void draw_wide(bit [31:0] entry, int weight, bmcd_wide_upset_e wanted, int low,
                                 int high, output bit [31:0] data_mask,
                                 output bit [6:0] check_mask);
    bit [31:0] word;
    bit [31:0] changed;
    bmcd_entry_read_e outcome;
    int position;
    int span;
    span = high - low + 1 + 7;
    for (int attempt = 0; attempt < 100000; attempt++) begin
      data_mask  = '0;
      check_mask = '0;
      for (int drawn = 0; drawn < weight;) begin
        position = $urandom % span;
        if (position < high - low + 1) begin
          drawn += !data_mask[low+position];
          data_mask[low+position] = 1'b1;
        end else begin
          drawn += !check_mask[position-(high-low+1)];
          check_mask[position-(high-low+1)] = 1'b1;
        end
      end
      outcome = bmcd_plan_secded::upset(entry, data_mask, check_mask, word);
      changed = word ^ entry;
      case (wanted)
        WIDE_UNCORRECTABLE: if (outcome == ENTRY_UNCORRECTABLE) return;
        WIDE_UNDETECTED:
        if (outcome == ENTRY_CLEAN && changed != 0 && (changed & ~TERMINAL_BITS) == 0) return;
        default:
        if (outcome == ENTRY_CORRECTED && changed != 0 && (changed & ~TERMINAL_BITS) == 0 &&
            (changed == data_mask) == (wanted == WIDE_MISCORRECTED_CHECK))
          return;
      endcase
    end
    $fatal(1, "plan upsets: no %0d-bit upset of %08h decodes as %s", weight, entry, wanted.name());
  endfunction

  // Upset of a planned entry drawn for an outcome, made at a setup edge
  task upset_wide(int t, int s, int weight, bmcd_wide_upset_e wanted, bmcd_plan_bank plan,
                  longint setup_edge);
    bmcd_upset_target target;
    bit [31:0] data_mask;
    bit [6:0] check_mask;
    int low;
    low = (wanted == WIDE_UNCORRECTABLE) ? BMCD_PLAN_LEN_LSB : BMCD_PLAN_TERMINAL_LSB;
    draw_wide(plan.entry[t][s], weight, wanted, low, BMCD_PLAN_TERMINAL_LSB + BMCD_TERMINAL_W - 1,
              data_mask, check_mask);
    target = bmcd_upset_target::create(t, s, data_mask, check_mask);
    target.predict(plan.entry[t][s]);
    $display("INFO entry %0d %08h with %0d bits inverted reads as %08h, %s", target.address(),
             target.stored, weight, target.word, wanted.name());
    upset(target, setup_edge);
  endtask

  // Record of each target in its frames against its outcome. With a cut frame given, its time
  // slots from 2 on and the next frame's time slot 0 are erased by the re-lock.
  task check_outcomes(int cut_frame = -1);
    bmcd_upset_target target;
    bmcd_expect item;
    bit planned;
    bit relock;
    bit clean;
    int cause;
    int checked;
    int written;
    int misread;
    int raw_terminal;
    int raw_length;
    checked = 0;
    foreach (targets[i])
      for (int f = targets[i].first_frame; f <= targets[i].last_frame + 1; f++) begin
        target = targets[i];
        item = record_of(f, target.time_slot, target.slot);
        planned = bmcd_entry::kind(target.stored) == BMCD_TYPE_DATA;
        relock = cut_frame >= 0 && ((f == cut_frame && target.time_slot >= 2) ||
                                    (f == cut_frame + 1 && target.time_slot == 0));
        written = bmcd_entry::terminal(target.stored);
        misread = bmcd_entry::terminal(target.word);
        raw_terminal = bmcd_entry::terminal(target.stored ^ target.data_mask);
        raw_length = bmcd_entry::length(target.stored ^ target.data_mask);
        checked++;

        // After the swap the entry reads as written
        if (f > target.last_frame) begin
          if (!planned && item != null && item.count != 0)
            fail($sformatf("empty entry %0d of frame %0d has records", target.address(), f));
          clean = item != null && item.count == 1 && item.compared &&
              item.record.cause == BMCD_CAUSE_NONE && item.record.terminal == written;
          if (planned && !clean)
            fail($sformatf("entry %0d of frame %0d has no clean record", target.address(), f));
          continue;
        end

        cause = target.erased() ? BMCD_CAUSE_PLAN_ERROR :
            relock ? BMCD_CAUSE_RELOCK : BMCD_CAUSE_NONE;
        if (!planned && cause != BMCD_CAUSE_PLAN_ERROR) continue;
        if (item == null || item.count != 1 || !item.compared || item.record.cause != cause) begin
          fail($sformatf(
               "entry %0d of frame %0d lacks its record of cause %0d", target.address(), f, cause));
          continue;
        end

        // Raw data bits of an uncorrectable read, or the word of a misread, reach the header
        if (target.erased() &&
            (item.record.terminal != raw_terminal || item.record.length != raw_length))
          fail($sformatf(
               "entry %0d of frame %0d has no raw fields: %s",
               target.address(),
               f,
               item.record.describe()
               ));
        if (target.misread() && (item.record.terminal != misread || misread == written))
          fail($sformatf(
               "entry %0d of frame %0d has terminal %0d, misread %0d",
               target.address(),
               f,
               item.record.terminal,
               misread
               ));
      end
    $display("MEASURE upset_entry_frames_checked %0d", checked);
  endtask

  // Record of one entry in one frame, or null
  function bmcd_expect record_of(int frame_number, int t, int s);
    string key;
    key = bmcd_scoreboard::key_of(env.schedule.epoch, frame_number, t, s);
    return env.scoreboard.expects.exists(key) ? env.scoreboard.expects[key] : null;
  endfunction

  // Every upset entry gives one record per frame: the erasure from the frames the test expects,
  // its normal record or none before and after
  task check_targets(bit erased);
    bmcd_expect item;
    bit planned;
    bit upset_frame;
    int checked;
    checked = 0;
    foreach (targets[i])
      for (int f = targets[i].first_frame - 1; f <= targets[i].last_frame + 1; f++) begin
        item = record_of(f, targets[i].time_slot, targets[i].slot);
        upset_frame = erased && f >= targets[i].first_frame && f <= targets[i].last_frame;
        planned = env.schedule.find(env.schedule.epoch, f % 256) != null && env.schedule.find(
            env.schedule.epoch, f % 256).plan.data_burst(targets[i].time_slot, targets[i].slot);
        checked++;
        if (upset_frame) begin
          if (item == null || item.count != 1 || item.record.cause != BMCD_CAUSE_PLAN_ERROR ||
              !item.compared)
            fail(
                $sformatf(
                "entry %0d of frame %0d has no compared plan-error erasure", targets[i].address(), f
                ));
        end else if (planned) begin
          if (item == null || item.count != 1 || item.record.cause != BMCD_CAUSE_NONE ||
              !item.compared)
            fail($sformatf(
                 "entry %0d of frame %0d has no compared clean record", targets[i].address(), f));
        end else if (item != null && item.count != 0)
          fail($sformatf(
               "empty entry %0d of frame %0d has %0d records", targets[i].address(), f, item.count
               ));
      end
    $display("MEASURE upset_entry_frames_checked %0d", checked);
  endtask

  // Plan ECC and erasure counters against the model once the upset bank is no longer read
  task check_plan_counters(int checker_reads);
    int value;
    env.regs.read_counter(REG_CNT_PLAN_CORRECTED, value);
    env.compare("CNT_PLAN_CORRECTED", value, env.upsets.corrected_reads.size());
    env.regs.read_counter(REG_CNT_PLAN_UNCORRECTABLE, value);
    env.compare("CNT_PLAN_UNCORRECTABLE", value,
                env.upsets.uncorrectable_reads.size() + checker_reads);
    env.regs.read_counter(REG_SOFT_PLAN_ERROR, value);
    env.compare("SOFT_PLAN_ERROR", value, env.scoreboard.plan_errors.size());
    if (env.scoreboard.erasures[BMCD_CAUSE_PLAN_ERROR] != env.scoreboard.plan_errors.size())
      fail($sformatf(
           "%0d plan-error records arrived, the model issued %0d",
           env.scoreboard.erasures[BMCD_CAUSE_PLAN_ERROR],
           env.scoreboard.plan_errors.size()
           ));
    env.regs.read_counter(REG_SOFT_DROPPED, value);
    env.compare("SOFT_DROPPED", value, 0);
  endtask
endclass

// Single-bit upsets of planned entries, corrected on every issue
class bmcd_test_plan_upset_corrected extends bmcd_test_plan_upset_base;
  function new(bmcd_env env);
    super.new(env, "plan_upset_corrected");
  endfunction

  // Reset values and read-back of the three upset registers
  task check_registers();
    bit [31:0] data_mask;
    bit [6:0] check_mask;
    int entry;
    env.apb.read_expect(REG_PLAN_UPSET_DATA, 0, '1, "PLAN_UPSET_DATA after reset");
    env.apb.read_expect(REG_PLAN_UPSET_CHECK, 0, '1, "PLAN_UPSET_CHECK after reset");
    env.apb.read_expect(REG_PLAN_UPSET, 0, '1, "PLAN_UPSET after reset");
    data_mask = $urandom;
    check_mask = 7'($urandom);
    entry = $urandom % 2048;
    env.regs.plan_upset_masks(data_mask, check_mask);
    env.apb.read_expect(REG_PLAN_UPSET_DATA, data_mask, '1, "PLAN_UPSET_DATA");
    env.apb.read_expect(REG_PLAN_UPSET_CHECK, 32'(check_mask), 32'h7F, "PLAN_UPSET_CHECK");

    // A write with FLIP clear only sets ENTRY
    env.apb.write(REG_PLAN_UPSET, 32'(entry));
    env.apb.read_expect(REG_PLAN_UPSET, 32'(entry), 32'h8000_07FF, "PLAN_UPSET");
  endtask

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame;
    bit [31:0] status;
    int slots[$];
    prepare();
    check_registers();
    plan = env.generator.valid_plan(env.schedule.active, 4, slot_units(24), 100, 0, 0, 0);
    $display("INFO %s", plan.describe());
    start_traffic(plan);
    frame = env.schedule.current;
    env.regs.clear_interrupts();

    pick_slots(3, slots);
    targets.delete();

    // One data bit, one check bit, and a data bit of a time slot 0 entry, all after their reads
    // of the previous time slot's issue
    upset(bmcd_upset_target::create(2, slots[0], 32'h1 << ($urandom % 32), 0), frame.slot_start(0
          ) + 1000);
    upset(bmcd_upset_target::create(3, slots[1], 0, 7'h1 << ($urandom % 7)), frame.slot_start(0
          ) + 1100);
    upset(bmcd_upset_target::create(0, slots[2], 32'h1 << ($urandom % 26), 0), frame.slot_start(0
          ) + 1200);
    foreach (targets[i]) begin
      if (!plan.data_burst(targets[i].time_slot, targets[i].slot))
        $fatal(1, "%s: entry %0d is not planned", name, targets[i].address());
      targets[i].first_frame = frame.number + (targets[i].time_slot == 0);
    end
    repeat (3) next_frame();

    // A new commit replaces the upset bank
    replace_plan(renewed(plan, "clean copy"));
    foreach (targets[i]) targets[i].last_frame = env.schedule.current.number - 1;
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);

    // Corrected on every issue, no erasure, ECC_CORRECTED raised
    check_targets(0);
    check_plan_counters(0);
    if (env.upsets.corrected_reads.size() < 3 * targets.size())
      fail($sformatf(
           "only %0d corrected issue reads in the model", env.upsets.corrected_reads.size()));
    env.apb.read(REG_INT_STATUS, status);
    $display("MEASURE INT_STATUS %08h", status);
    if (!status[INT_ECC_CORRECTED]) fail("ECC_CORRECTED not raised");
    if (status[INT_PLAN_UNCORRECTABLE]) fail("PLAN_UNCORRECTABLE raised by single-bit upsets");
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
  endtask
endclass

// Double-bit upsets of entries about to be issued, in traffic on every other slot
class bmcd_test_plan_upset_erasure extends bmcd_test_plan_upset_base;
  // PLAN_ERROR_ADDRESS reads to compare with the model once it has run past them
  longint address_edges[$];
  int address_values[$];

  function new(bmcd_env env);
    super.new(env, "plan_upset_erasure");
  endfunction

  // irq at an edge, with only PLAN_UNCORRECTABLE enabled
  task expect_irq(longint edge_index, bit level, string what);
    env.wait_until(edge_index);
    @(posedge env.vif.clk);
    if (env.vif.irq !== level) fail($sformatf("irq %b %s, expected %b", env.vif.irq, what, level));
  endtask

  task read_error_address();
    bit [31:0] data;
    env.apb.read(REG_PLAN_ERROR_ADDRESS, data);
    address_edges.push_back(env.vif.cycle + 1);
    address_values.push_back(int'(data[11:0]));
  endtask

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_plan_bank clean;
    bmcd_plan_bank stale;
    bmcd_check_result result;
    bmcd_frame frame;
    bmcd_upset_target refused;
    bit [31:0] status;
    bit passed;
    int slots[$];
    int last_order;
    int first_order;
    int expected_address;
    int checker_reads;
    int swap;
    prepare();

    // Every entry planned except the one that gets an upset while empty
    forever begin
      pick_slots(5, slots);
      plan = env.generator.valid_plan(env.schedule.active, 4, slot_units(24), 100, 0, 0, 0);
      plan.entry[3][slots[2]] = '0;
      result = bmcd_plan_checker::check(plan, env.schedule.active);
      if (result.passed() && !result.doubtful) break;
    end
    $display("INFO %s, entry %0d left empty", plan.describe(), 64 * 3 + slots[2]);
    start_traffic(plan);
    frame = env.schedule.current;
    env.apb.write(REG_INT_ENABLE, 32'h1 << INT_PLAN_UNCORRECTABLE);
    env.regs.clear_interrupts();
    targets.delete();

    // Just after its own read: erased from the next frame
    upset(bmcd_upset_target::create(
          1, slots[1], 32'h1 << (14 + $urandom % 12), 7'h1 << ($urandom % 7)), read_edge(
          frame, 1, slots[1]) + 2);
    targets[$].first_frame = frame.number + 1;
    expect_irq(read_edge(frame, 1, slots[1]) + 100, 0, "after an upset read later");

    // Two check bits, set up 40 cycles before the issue that reads it: erased in this frame
    upset(bmcd_upset_target::create(2, slots[0], 0, 7'(two_bits(0, 6))), issue_point(frame, 2
          ) - 40);
    targets[$].first_frame = frame.number;
    expect_irq(issue_point(frame, 2), 0, "before the first uncorrectable read");
    expect_irq(issue_point(frame, 2) + ISSUE_FIRST_READ + BMCD_SLOTS + 50, 1,
               "after the first uncorrectable read");
    read_error_address();
    env.apb.read(REG_INT_STATUS, status);
    if (!status[INT_PLAN_UNCORRECTABLE]) fail("PLAN_UNCORRECTABLE not raised");
    env.apb.write(REG_INT_STATUS, 32'h1 << INT_PLAN_UNCORRECTABLE);
    expect_irq(env.vif.cycle + 4, 0, "after PLAN_UNCORRECTABLE was cleared");

    // An empty entry with a length and a terminal bit: erased whatever its type
    upset(bmcd_upset_target::create(3, slots[2], (32'h1 << 8) | (32'h1 << 20), 0), frame.slot_start(
          1) + 1500);
    targets[$].first_frame = frame.number;
    expect_irq(issue_point(frame, 3), 0, "before the empty entry is read");
    expect_irq(issue_point(frame, 3) + ISSUE_FIRST_READ + BMCD_SLOTS + 50, 1,
               "after the empty entry is read");
    read_error_address();

    // Two terminal bits of a time slot 0 entry, read at this frame's cutoff for the next frame
    upset(bmcd_upset_target::create(0, slots[3], two_bits(14, 25), 0), frame.slot_start(2) + 1000);
    targets[$].first_frame = frame.number + 1;
    if (targets.size() != 4) $fatal(1, "%s: an upset was refused", name);
    repeat (3) next_frame();

    // A commit locks the shadow, so an upset is refused while it waits
    clean = renewed(plan, "clean copy");
    write_shadow(clean);
    commit_plan(clean, passed);
    if (!passed) $fatal(1, "%s: clean copy rejected by the model", name);
    refused = new(1, slots[4], two_bits(14, 25), 0);
    env.plan_upset(refused.time_slot, refused.slot, refused.data_mask, refused.check_mask, 1);
    env.apb.read_expect(REG_PLAN_UPSET_DATA, refused.data_mask, '1,
                        "PLAN_UPSET_DATA after a refusal");
    while (env.schedule.busy()) next_frame();
    swap = env.schedule.current.number;
    foreach (targets[i]) targets[i].last_frame = swap - 1;
    $display("INFO clean bank active from frame %0d", swap);

    // The upset entries now lie in the shadow. Committing them unwritten is rejected.
    stale = renewed(plan, "stale");
    first_order = -1;
    last_order = -1;
    checker_reads = 0;
    foreach (targets[i]) begin
      stale.broken[targets[i].time_slot][targets[i].slot] = 1;
      checker_reads++;
      if (first_order < 0 || bmcd_plan_checker::read_order(
              targets[i].time_slot, targets[i].slot
          ) < bmcd_plan_checker::read_order(
              targets[first_order].time_slot, targets[first_order].slot
          ))
        first_order = i;
      if (last_order < 0 || bmcd_plan_checker::read_order(
              targets[i].time_slot, targets[i].slot
          ) > bmcd_plan_checker::read_order(
              targets[last_order].time_slot, targets[last_order].slot
          ))
        last_order = i;
    end
    commit_plan(stale, passed);
    if (passed) fail("a shadow with uncorrectable entries passed the model");
    env.regs.plan_status(status);
    $display("MEASURE stale_commit PLAN_STATUS %08h", status);
    if (int'(status[26:16]) != targets[first_order].address())
      fail($sformatf(
           "REJECT_ENTRY %0d, first uncorrectable entry in checker order is %0d",
           status[26:16],
           targets[first_order].address()
           ));
    expected_address = ((1 - env.active_bank()) << PLAN_UPSET_ENTRY_W) |
        targets[last_order].address();
    env.apb.read_expect(REG_PLAN_ERROR_ADDRESS, 32'(expected_address), 32'hFFF,
                        "PLAN_ERROR_ADDRESS after the checker");

    // Written again, the same entries pass and run clean
    replace_plan(renewed(plan, "rewritten"));
    repeat (2) next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);

    // One erasure per frame for each upset entry, clean records around them
    check_targets(1);
    check_plan_counters(checker_reads);
    foreach (address_edges[i])
      env.compare($sformatf("PLAN_ERROR_ADDRESS at edge %0d", address_edges[i]), address_values[i],
                  env.upsets.error_address_before(address_edges[i]));
    env.apb.read(REG_INT_STATUS, status);
    $display("MEASURE INT_STATUS %08h irq %b", status, env.vif.irq);
    if (!status[INT_PLAN_UNCORRECTABLE] || env.vif.irq !== 1'b1)
      fail("PLAN_UNCORRECTABLE or irq low after uncorrectable reads");
    if (status[INT_ECC_CORRECTED]) fail("ECC_CORRECTED raised without a single-bit upset");
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
  endtask
endclass

// Decoder stall at the stated limit while plan-error erasures fill the record queue
class bmcd_test_plan_upset_stall extends bmcd_test_plan_upset_base;
  int upset_slots;
  int upset_time_slots[$];
  bit stall_wanted;
  int idle_needed;
  int frames_upset;

  function new(bmcd_env env, string name = "plan_upset_stall");
    super.new(env, name);
    if (!$value$plusargs("upset_slots=%d", upset_slots)) upset_slots = 24;
    if (!$value$plusargs("idle_cycles=%d", idle_needed)) idle_needed = 64;
    upset_time_slots = '{2, 3};
    stall_wanted = 1;
    frames_upset = 1;
  endfunction

  // Stall from an empty record queue, before the first erased entry is read; returns the low edges
  task stall(bmcd_frame frame, int limit, output longint first, output longint last);
    longint deadline;
    longint released;
    int idle;
    int low;
    int backlog;

    // Start after idle cycles with tready high, before time slot 2 is issued
    env.wait_until(frame.slot_start(1) - 1500);
    deadline = issue_point(frame, 2) - 70;
    idle = 0;
    while (idle < idle_needed && env.vif.cycle + 1 < deadline) begin
      @(posedge env.vif.clk);
      idle = (env.vif.m_soft_tvalid === 1'b0 && env.vif.m_soft_tready === 1'b1) ? idle + 1 : 0;
    end
    if (idle < idle_needed) $fatal(1, "%s: the soft output was never idle before the stall", name);
    env.decoder.configure(READY_STALL, 0, limit, 1 << 30);
    do @(posedge env.vif.clk); while (env.vif.m_soft_tready !== 1'b0);
    first = env.vif.cycle + 1;
    low   = 0;
    while (env.vif.m_soft_tready === 1'b0) begin
      low++;
      @(posedge env.vif.clk);
    end
    last = env.vif.cycle;
    env.decoder.configure(READY_ALWAYS);
    $display("INFO m_soft_tready low from edge %0d to %0d after %0d idle cycles", first, last,
             idle_needed);

    // Records sent from the release until the output has been idle for a while
    backlog = 0;
    idle = 0;
    released = env.vif.cycle + 1;
    while (idle < idle_needed) begin
      if (env.vif.m_soft_tvalid === 1'b1 && env.vif.m_soft_tready === 1'b1 &&
          env.vif.m_soft_tlast === 1'b1)
        backlog++;
      idle = (env.vif.m_soft_tvalid === 1'b1) ? 0 : idle + 1;
      @(posedge env.vif.clk);
    end
    $display("MEASURE stall_cycles %0d limit %0d backlog_records %0d drained_in %0d", low, limit,
             backlog, env.vif.cycle + 1 - released - idle_needed);
    if (low != limit) fail($sformatf("m_soft_tready low for %0d cycles, wanted %0d", low, limit));
  endtask

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame;
    longint stall_first;
    longint stall_last;
    int limit;
    int in_stall;
    int slots[$];
    prepare();
    plan = env.generator.valid_plan(env.schedule.active, 4, slot_units(19), 100, 0, 0, 1);
    $display("INFO %s", plan.describe());
    limit = 2 * plan.l_ts * BMCD_UNIT_CYCLES;
    start_traffic(plan);
    frame = env.schedule.current;

    // Upsets after this frame has issued the time slots, so the next frame erases them
    for (int s = 0; s < BMCD_SLOTS; s++) slots.push_back(s);
    slots.shuffle();
    env.wait_until(issue_point(frame, 0) + 2 * BMCD_SLOTS);
    targets.delete();
    for (int i = 0; i < upset_slots; i++)
      foreach (upset_time_slots[t]) begin
        upset(bmcd_upset_target::create(upset_time_slots[t], slots[i], 0, 7'(two_bits(0, 6))), -1);
        targets[$].first_frame = frame.number + 1;
      end
    if (env.vif.cycle + 1 >= frame.expected_end())
      $fatal(1, "%s: upsets ran into the next frame", name);
    $display("INFO %0d entries upset by edge %0d", targets.size(), env.vif.cycle + 1);
    next_frame();
    if (stall_wanted) stall(env.schedule.current, limit, stall_first, stall_last);

    // The upset bank goes out with the next commit
    repeat (frames_upset) next_frame();
    replace_plan(renewed(plan, "clean copy"));
    foreach (targets[i]) targets[i].last_frame = env.schedule.current.number - 1;
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);
    check_targets(1);
    check_plan_counters(0);
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
    if (!stall_wanted) return;

    // Every erased entry of the stalled frame was read inside the stall
    in_stall = 0;
    foreach (env.scoreboard.plan_errors[k])
      if (env.scoreboard.plan_errors[k].read_edge >= stall_first &&
          env.scoreboard.plan_errors[k].read_edge <= stall_last)
        in_stall++;
    $display("MEASURE plan_errors_read_in_stall %0d upset_entries %0d longest_tready_low %0d",
             in_stall, targets.size(), env.decoder.longest_low);
    if (in_stall != targets.size())
      fail($sformatf("%0d upset entries read inside the stall, %0d upset", in_stall, targets.size()
           ));
    if (env.decoder.longest_low != limit)
      fail($sformatf("longest tready low %0d, wanted %0d", env.decoder.longest_low, limit));
  endtask
endclass

// Every entry of two time slots in a row uncorrectable, with the decoder always ready
class bmcd_test_plan_upset_dense extends bmcd_test_plan_upset_stall;
  function new(bmcd_env env);
    super.new(env, "plan_upset_dense");
    if (!$value$plusargs("upset_slots=%d", upset_slots)) upset_slots = BMCD_SLOTS;
    stall_wanted = 0;
    frames_upset = 2;
  endfunction
endclass

// Upsets of three to five bits in traffic, decoded as the Hsiao code decides
class bmcd_test_plan_upset_triple extends bmcd_test_plan_upset_base;
  longint address_edges[$];
  int address_values[$];

  function new(bmcd_env env);
    super.new(env, "plan_upset_triple");
  endfunction

  task read_error_address();
    bit [31:0] data;
    env.apb.read(REG_PLAN_ERROR_ADDRESS, data);
    address_edges.push_back(env.vif.cycle + 1);
    address_values.push_back(int'(data[11:0]));
  endtask

  // Reads that one frame makes of each target, so the counters follow from the outcomes alone
  function void expected_reads(output int corrected, output int uncorrectable);
    corrected = 0;
    uncorrectable = 0;
    foreach (targets[i]) begin
      if (targets[i].outcome == ENTRY_CORRECTED)
        corrected += targets[i].last_frame - targets[i].first_frame + 1;
      if (targets[i].outcome == ENTRY_UNCORRECTABLE)
        uncorrectable += targets[i].last_frame - targets[i].first_frame + 1;
    end
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_frame frame;
    bit [31:0] status;
    int slots[$];
    int corrected;
    int uncorrectable;
    int value;
    prepare();
    plan = env.generator.valid_plan(env.schedule.active, 4, slot_units(24), 100, 0, 0, 0);
    $display("INFO %s", plan.describe());
    start_traffic(plan);
    frame = env.schedule.current;
    env.regs.clear_interrupts();
    pick_slots(6, slots);
    targets.delete();

    // Time slots 2 and 3 are read later in this frame, time slot 0 at its cutoff
    upset_wide(2, slots[0], 3, WIDE_UNCORRECTABLE, plan, frame.slot_start(0) + 1000);
    upset_wide(3, slots[1], 3, WIDE_MISCORRECTED_DATA, plan, frame.slot_start(0) + 1200);
    upset_wide(2, slots[2], 3, WIDE_MISCORRECTED_CHECK, plan, frame.slot_start(0) + 1400);
    upset_wide(3, slots[3], 4, WIDE_UNCORRECTABLE, plan, frame.slot_start(0) + 1600);
    upset_wide(0, slots[4], 4, WIDE_UNDETECTED, plan, frame.slot_start(0) + 1800);
    upset_wide(0, slots[5], 5, WIDE_MISCORRECTED_DATA, plan, frame.slot_start(0) + 2000);
    if (targets.size() != 6) $fatal(1, "%s: an upset was refused", name);
    foreach (targets[i]) begin
      if (!plan.data_burst(targets[i].time_slot, targets[i].slot))
        $fatal(1, "%s: entry %0d is not planned", name, targets[i].address());
      targets[i].first_frame = frame.number + (targets[i].time_slot == 0);
    end

    // PLAN_ERROR_ADDRESS between frames, away from every issue read
    repeat (3) begin
      next_frame();
      env.wait_until(env.schedule.current.start + 200);
      read_error_address();
    end

    replace_plan(renewed(plan, "clean copy"));
    foreach (targets[i]) targets[i].last_frame = env.schedule.current.number - 1;
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);

    // Records, counters and the capture against the model and against the outcomes
    check_outcomes();
    check_plan_counters(0);
    expected_reads(corrected, uncorrectable);
    env.regs.read_counter(REG_CNT_PLAN_CORRECTED, value);
    env.compare("CNT_PLAN_CORRECTED from the outcomes", value, corrected);
    env.regs.read_counter(REG_CNT_PLAN_UNCORRECTABLE, value);
    env.compare("CNT_PLAN_UNCORRECTABLE from the outcomes", value, uncorrectable);
    foreach (address_edges[i])
      env.compare($sformatf("PLAN_ERROR_ADDRESS at edge %0d", address_edges[i]), address_values[i],
                  env.upsets.error_address_before(address_edges[i]));
    env.apb.read(REG_PLAN_ERROR_ADDRESS, status);
    env.compare("PLAN_ERROR_ADDRESS at the end", int'(status[11:0]),
                env.upsets.error_address_before(env.vif.cycle));
    env.apb.read(REG_INT_STATUS, status);
    $display("MEASURE INT_STATUS %08h", status);
    if (!status[INT_ECC_CORRECTED]) fail("ECC_CORRECTED not raised by the miscorrections");
    if (!status[INT_PLAN_UNCORRECTABLE]) fail("PLAN_UNCORRECTABLE not raised");
    $display("MEASURE misread_entry_frames %0d", env.scoreboard.misreads.size());
    if (env.scoreboard.misreads.size() == 0) fail("the model read no entry with wrong data bits");
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
  endtask
endclass

// Upsets in the entries that a re-lock erases, where plan drops the reads behind each erasure
class bmcd_test_plan_upset_relock extends bmcd_test_plan_upset_base;
  bmcd_relock_test steps;
  // Run order of the entries from the first one that the run erases
  int run_ts[$];
  int run_slot[$];

  function new(bmcd_env env);
    super.new(env, "plan_upset_relock");
    steps = new(env, "plan_upset_relock");
  endfunction

  function int target_of(int t, int s);
    foreach (targets[i]) if (targets[i].time_slot == t && targets[i].slot == s) return i;
    return -1;
  endfunction

  // Whether the run erases an entry, as its read decodes
  function bit emits(bmcd_plan_bank plan, int t, int s);
    int i;
    i = target_of(t, s);
    if (i < 0) return bmcd_entry::kind(plan.entry[t][s]) != BMCD_TYPE_EMPTY;
    return targets[i].erased() || bmcd_entry::kind(targets[i].word) != BMCD_TYPE_EMPTY;
  endfunction

  // Entries first to 63 of a time slot in run order, one read per cycle and 8 cycles for an
  // entry that the run erases
  function void run_slot_entries(bmcd_plan_bank plan, int t, int first, ref longint read,
                                 ref longint finish, ref int erased);
    for (int s = first; s < BMCD_SLOTS; s++) begin
      run_ts.push_back(t);
      run_slot.push_back(s);
      finish = read + ISSUE_READ_LATENCY;
      if (emits(plan, t, s)) begin
        erased++;
        read += RUN_SPACING;
      end else read++;
    end
  endfunction

  // Run from the plan description: the rest of the cut frame from time slot 2, the new time
  // slot 0, and the new frame's issue points that take effect while the run is active
  function int run_order(bmcd_plan_bank plan, longint new_start, int first, longint first_read);
    longint read;
    longint finish;
    longint point;
    int erased;
    read   = first_read;
    finish = 0;
    erased = 0;
    for (int t = 2; t < plan.n_ts; t++) begin
      run_slot_entries(plan, t, (t == 2) ? first : 0, read, finish, erased);
    end
    run_slot_entries(plan, 0, 0, read, finish, erased);
    for (int t = 1; t < plan.n_ts; t++) begin
      point = new_start + longint'((t - 1) * plan.l_ts + ISSUE_OFFSET) * BMCD_UNIT_CYCLES;
      if (point + 1 > finish) break;
      if (read < point + 1) read = point + 1;
      run_slot_entries(plan, t, 0, read, finish, erased);
    end
    return erased;
  endfunction

  // Reads of a target in the window: once, and once more for each of the three entries before
  // it in the run that the run erases, because the run had already read it behind them
  function int reads_of(bmcd_plan_bank plan, int i);
    int place;
    int count;
    place = -1;
    foreach (run_ts[k]) begin
      if (place < 0 && run_ts[k] == targets[i].time_slot && run_slot[k] == targets[i].slot)
        place = k;
    end
    if (place < 0) return 1;
    count = 1;
    for (int k = place - 3; k < place; k++) begin
      if (k >= 0 && emits(plan, run_ts[k], run_slot[k])) count++;
    end
    return count;
  endfunction

  virtual task body();
    bmcd_plan_bank plan;
    bmcd_check_result result;
    bmcd_frame frame;
    bmcd_frame next;
    bit [31:0] status;
    longint issue_two;
    longint cut_edge;
    longint window_start;
    longint window_end;
    int first;
    int a;
    int d;
    int e;
    int g;
    int erased;
    int corrected;
    int uncorrectable;
    int value;
    int last_error;
    int run_erasures;
    int target;
    int model_corrected;
    int model_uncorrectable;
    longint origin;
    prepare();

    // Full plan with holes before two of the targets
    first = 10 + $urandom % 30;
    a = $urandom % (first - 4);
    d = 3 + $urandom % 38;
    e = d + 8 + $urandom % 10;
    g = 10 + $urandom % 40;
    forever begin
      plan = env.generator.valid_plan(env.schedule.active, 4, slot_units(24), 100, 0, 0, 0);
      plan.entry[3][e-1] = '0;
      for (int s = g - 3; s <= g; s++) plan.entry[0][s] = '0;
      result = bmcd_plan_checker::check(plan, env.schedule.active);
      if (result.passed() && !result.doubtful) break;
    end
    plan = env.generator.finish(plan, "relock upsets");
    $display("INFO %s, run from entry %0d of time slot 2", plan.describe(), first);
    start_traffic(plan);
    frame = env.schedule.current;
    issue_two = issue_point(frame, 2);

    // Cut so that the entry at first is the one presented in the frame_relock cycle
    cut_edge = issue_two + ISSUE_LEAD + first - 2;
    steps.clear_beam_from(cut_edge);
    steps.place_slots(plan, frame.number + 1, cut_edge, 1, plan.n_ts - 1);
    env.strobe.set(frame.number + 1, STROBE_EARLY, int'(frame.expected_end() - cut_edge));
    $display("INFO frame %0d cut at edge %0d", frame.number, cut_edge);

    // Read before the cut, first in the run, right behind it, behind three erasures, behind
    // two erasures and a hole, first of the new time slot 0, and empty behind three holes
    targets.delete();
    origin = frame.slot_start(0);
    upset(bmcd_upset_target::create(2, a, 32'h1 << (14 + $urandom % 12), 0), origin + 1000);
    upset(bmcd_upset_target::create(2, first, two_bits(6, 25), 0), origin + 1200);
    upset(bmcd_upset_target::create(2, first + 1, 0, 7'h1 << ($urandom % 7)), origin + 1400);
    upset(bmcd_upset_target::create(3, d, 32'h1 << ($urandom % 32), 0), origin + 1600);
    upset(bmcd_upset_target::create(3, e, 32'h1 << (14 + $urandom % 12), 7'h1 << ($urandom % 7)),
          origin + 1800);
    upset_wide(0, 0, 3, WIDE_MISCORRECTED_DATA, plan, origin + 2000);
    upset(bmcd_upset_target::create(0, g, 0, 7'(two_bits(0, 6))), origin + 2200);
    if (targets.size() != 7) $fatal(1, "%s: an upset was refused", name);
    foreach (targets[i]) targets[i].first_frame = frame.number + (targets[i].time_slot == 0);

    // Count from a clean start before time slot 2 is issued
    env.wait_until(frame.slot_start(1) - 300);
    run_erasures = env.chain.run_erasures;
    env.apb.write(REG_CNT_PLAN_CORRECTED, 0);
    env.apb.write(REG_CNT_PLAN_UNCORRECTABLE, 0);
    env.apb.write(REG_CNT_RELOCK_ERASURES, 0);
    window_start = env.vif.cycle + 1;
    env.regs.clear_interrupts();
    while (env.schedule.current == frame) @(posedge env.vif.clk);
    next = env.schedule.current;
    if (next.start != cut_edge)
      $fatal(1, "%s: frame %0d started at edge %0d", name, next.number, next.start);

    // The run is over long before time slot 2 of the new frame is issued
    env.wait_until(next.start + 5000);
    window_end = env.vif.cycle + 1;
    erased = run_order(plan, next.start, first, issue_two + ISSUE_FIRST_READ + first);
    corrected = 0;
    uncorrectable = 0;
    last_error = -1;
    foreach (targets[i]) begin
      if (targets[i].outcome == ENTRY_CORRECTED) corrected += reads_of(plan, i);
      if (targets[i].outcome == ENTRY_UNCORRECTABLE) uncorrectable += reads_of(plan, i);
      $display("INFO entry %0d %s, %0d reads in the window", targets[i].address(),
               targets[i].outcome.name(), reads_of(plan, i));
    end
    foreach (run_ts[k]) begin
      target = target_of(run_ts[k], run_slot[k]);
      if (target >= 0 && targets[target].erased())
        last_error = (env.active_bank() << PLAN_UPSET_ENTRY_W) | targets[target].address();
    end
    $display("MEASURE run_entries %0d run_erasures %0d", run_ts.size(), erased);
    env.regs.read_counter(REG_CNT_PLAN_CORRECTED, value);
    env.compare("CNT_PLAN_CORRECTED over the run", value, corrected);
    env.regs.read_counter(REG_CNT_PLAN_UNCORRECTABLE, value);
    env.compare("CNT_PLAN_UNCORRECTABLE over the run", value, uncorrectable);
    env.regs.read_counter(REG_CNT_RELOCK_ERASURES, value);
    env.compare("CNT_RELOCK_ERASURES over the run", value, erased);
    env.apb.read(REG_PLAN_ERROR_ADDRESS, status);
    env.compare("PLAN_ERROR_ADDRESS after the run", int'(status[11:0]), last_error);

    // Two more frames on the upset bank, then a clean copy
    repeat (2) next_frame();
    replace_plan(renewed(plan, "clean copy"));
    foreach (targets[i]) targets[i].last_frame = env.schedule.current.number - 1;
    next_frame();
    env.check_counters();
    env.finish(env.schedule.current.start, 1);

    // The model over the window, and over the whole run from the clearing writes
    model_corrected = upsets_between(1, window_start, window_end);
    model_uncorrectable = upsets_between(0, window_start, window_end);
    env.compare("model corrected reads over the run", model_corrected, corrected);
    env.compare("model uncorrectable reads over the run", model_uncorrectable, uncorrectable);
    env.compare("model PLAN_ERROR_ADDRESS after the run", env.upsets.error_address_before(window_end
                ), last_error);
    env.compare("model run erasures", env.chain.run_erasures - run_erasures, erased);
    env.regs.read_counter(REG_CNT_PLAN_CORRECTED, value);
    env.compare("CNT_PLAN_CORRECTED", value, upsets_between(1, window_start, env.vif.cycle));
    env.regs.read_counter(REG_CNT_PLAN_UNCORRECTABLE, value);
    env.compare("CNT_PLAN_UNCORRECTABLE", value, upsets_between(0, window_start, env.vif.cycle));
    env.regs.read_counter(REG_SOFT_PLAN_ERROR, value);
    env.compare("SOFT_PLAN_ERROR", value, env.scoreboard.plan_errors.size());
    env.regs.read_counter(REG_SOFT_RELOCK, value);
    env.compare("SOFT_RELOCK", value, env.scoreboard.erasures[BMCD_CAUSE_RELOCK]);
    env.regs.read_counter(REG_SOFT_DROPPED, value);
    env.compare("SOFT_DROPPED", value, 0);
    $display("MEASURE dropped_run_reads %0d with_upset %0d", env.chain.dropped_reads,
             env.chain.dropped_upset_reads);
    if (env.chain.dropped_upset_reads == 0) fail("no dropped run read found an upset");
    check_outcomes(frame.number);
    env.apb.read(REG_INT_STATUS, status);
    $display("MEASURE INT_STATUS %08h", status);
    if (!status[INT_ECC_CORRECTED] || !status[INT_PLAN_UNCORRECTABLE])
      fail("ECC_CORRECTED or PLAN_UNCORRECTABLE not raised");
    if (env.scoreboard.compared == 0) fail("no record was compared with the model");
  endtask

  function int upsets_between(bit corrected, longint from_edge, longint to_edge);
    if (corrected)
      return bmcd_plan_upsets::count_between(env.upsets.corrected_reads, from_edge, to_edge);
    return bmcd_plan_upsets::count_between(env.upsets.uncorrectable_reads, from_edge, to_edge);
  endfunction
endclass
