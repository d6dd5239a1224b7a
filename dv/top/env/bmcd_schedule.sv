// Frame schedule, commit timing and strobe driver

// Worst stretch of a commit check beyond 64 N_TS reads, from APB reads on the shadow bank
localparam int CHECK_SLACK = 160;

typedef enum int {
  STROBE_ON_TIME,
  STROBE_MISSING,
  STROBE_EARLY,
  STROBE_LATE
} bmcd_strobe_e;

typedef enum int {
  TAKE_NO,
  TAKE_YES,
  TAKE_UNKNOWN
} bmcd_take_e;

// One frame as the time base runs it
class bmcd_frame;
  int number;
  int epoch;
  longint start;
  longint stop;
  bmcd_plan_bank plan;
  bit relock;
  bit cut;
  // Plan generation of the previous frame, for the swap check
  int previous_generation;
  // Plan that issue reads from this frame's cutoff, and whether it is settled
  bmcd_plan_bank next_plan;
  bit next_known;
  // Physical bank active in this frame, and whether the cutoff swaps it for the next frame
  int bank;
  bit next_swap;

  function new(int number, int epoch, longint start, bmcd_plan_bank plan);
    this.number = number;
    this.epoch = epoch;
    this.start = start;
    this.plan = plan;
    stop = -1;
    relock = 0;
    cut = 0;
    previous_generation = -1;
    next_plan = null;
    next_known = 0;
    bank = 0;
    next_swap = 0;
  endfunction

  function int tag_frame();
    return number % 256;
  endfunction

  function longint cutoff();
    return start + longint'((plan.n_ts - 1) * plan.l_ts + ISSUE_OFFSET) * BMCD_UNIT_CYCLES;
  endfunction

  function longint expected_end();
    return start + plan.frame_cycles();
  endfunction

  // First cycle of time slot t
  function longint slot_start(int t);
    return start + longint'(t) * plan.l_ts * BMCD_UNIT_CYCLES;
  endfunction

  function string describe();
    return $sformatf("frame %0d (epoch %0d) from %0d, %s%s%s", number, epoch, start,
                     plan.describe(), relock ? ", re-locked" : "", cut ? ", cut" : "");
  endfunction
endclass

// A commit as the checker and the cutoff see it
class bmcd_commit;
  bmcd_plan_bank plan;
  longint written;
  bmcd_check_result result;
  bmcd_take_e take;
  int cutoffs_seen;

  function new(bmcd_plan_bank plan, longint written, bmcd_check_result result);
    this.plan = plan;
    this.written = written;
    this.result = result;
    take = TAKE_UNKNOWN;
    cutoffs_seen = 0;
  endfunction
endclass

// Time base of the plan description, run at the clock edge from the driven strobe
class bmcd_schedule;
  bit locked;
  int epoch;
  bmcd_plan_bank active;
  bmcd_commit pending;
  bmcd_commit taken;
  bmcd_frame frames[$];
  bmcd_frame current;
  longint expected;
  bit previous_missing;
  longint erase_until;

  // Expected counters
  int missing;
  int early;
  int late;
  int commits_done;
  int commits_rejected;
  int errors;

  // Listeners get the frame when its plan and start are fixed
  mailbox #(bmcd_frame) new_frames;

  function new();
    new_frames = new();
    epoch = 0;
    errors = 0;
    reset();
  endfunction

  function void reset();
    locked = 0;
    active = new();
    active.label = "reset";
    pending = null;
    taken = null;
    current = null;
    expected = -1;
    previous_missing = 0;
    erase_until = -1;
    missing = 0;
    early = 0;
    late = 0;
    commits_done = 0;
    commits_rejected = 0;
  endfunction

  // Reset seen at an edge; frames of the old epoch end here
  function void apply_reset(longint edge_index);
    if (current != null && current.stop < 0) current.stop = edge_index;
    epoch++;
    reset();
  endfunction

  // Settings in force for the next frame start
  function bmcd_plan_bank next_plan();
    if (taken != null) return taken.plan;
    return active;
  endfunction

  function void start_frame(longint edge_index, bit relock);
    bmcd_frame frame;
    int number;
    number = (current == null) ? 0 : current.number + 1;
    if (current != null) begin
      current.stop = edge_index;
      current.cut = relock;
    end
    if (taken != null) begin
      if (taken.take == TAKE_UNKNOWN)
        $fatal(1, "schedule: frame %0d starts with the commit decision unresolved", number);
      active = taken.plan;
      taken = null;
      commits_done++;
    end
    if (current == null) first_settings(edge_index);
    frame = new(number, epoch, edge_index, active);
    frame.bank = commits_done % 2;
    frame.relock = relock;
    frame.previous_generation = (current == null) ? -1 : current.plan.generation;
    current = frame;
    frames.push_back(frame);
    expected = edge_index + active.frame_cycles();
    if (relock) erase_until = edge_index + 2 * BMCD_SLOTS * PLAN_TIME_SLOTS;
    void'(new_frames.try_put(frame));
  endfunction

  // Frame 0 runs at the settings of a commit that has passed by the first strobe
  function void first_settings(longint edge_index);
    longint done;
    if (pending == null) return;
    if (pending.plan.n_ts == active.n_ts && pending.plan.l_ts == active.l_ts) return;
    // Shadow reads can stretch a check, but tests start the strobe only after reading PASSED
    done = pending.written + 64 * pending.plan.n_ts;
    if (done >= edge_index) return;
    active = active.copy();
    active.n_ts = pending.plan.n_ts;
    active.l_ts = pending.plan.l_ts;
    active.label = "reset, committed settings";
  endfunction

  // Time base step for the edge just passed
  function void step(longint edge_index, bit strobe);
    if (!locked) begin
      if (strobe) begin
        locked = 1;
        start_frame(edge_index, 0);
      end
      return;
    end
    if (strobe && edge_index == expected) begin
      previous_missing = 0;
      start_frame(edge_index, 0);
    end else if (strobe) begin
      if (previous_missing) late++;
      else early++;
      previous_missing = 0;
      start_frame(edge_index, 1);
    end else if (edge_index == expected) begin
      missing++;
      previous_missing = 1;
      start_frame(edge_index, 0);
    end
    if (edge_index == current.cutoff()) cutoff(edge_index);
  endfunction

  // Commit decision at the cutoff
  function void cutoff(longint edge_index);
    decide(edge_index);
    current.next_plan = (taken != null) ? taken.plan : active;
    current.next_known = (taken == null) || (taken.take != TAKE_UNKNOWN);
    current.next_swap = taken != null;
  endfunction

  function void decide(longint edge_index);
    longint done;
    if (pending == null) return;
    pending.cutoffs_seen++;
    if (edge_index < erase_until) begin
      pending.take = TAKE_UNKNOWN;
      taken = pending;
      pending = null;
      return;
    end
    done = pending.written + 64 * pending.plan.n_ts;
    // The check reads 64 N_TS entries, so a later commit cannot have passed
    if (done >= edge_index) pending.take = TAKE_NO;
    else if (done + CHECK_SLACK < edge_index) pending.take = TAKE_YES;
    else pending.take = TAKE_UNKNOWN;
    if (pending.take == TAKE_NO) return;
    if (pending.take == TAKE_UNKNOWN && (pending.plan.n_ts != active.n_ts ||
                                          pending.plan.l_ts != active.l_ts))
      $fatal(1, "schedule: a commit near the cutoff may not change the frame settings");
    taken = pending;
    pending = null;
  endfunction

  // Decision read back from PLAN_STATUS after the cutoff
  function void resolve(bit was_taken, string where);
    if (taken == null) begin
      if (was_taken) begin
        $display("ERROR: PLAN_STATUS shows a commit taken at %s, none expected", where);
        errors++;
      end
      return;
    end
    if (taken.take == TAKE_UNKNOWN) begin
      taken.take = was_taken ? TAKE_YES : TAKE_NO;
      current.next_plan = was_taken ? taken.plan : active;
      current.next_known = 1;
      current.next_swap = was_taken;
      $display("INFO commit of plan %0d %s at the cutoff of %s", taken.plan.generation,
               was_taken ? "taken" : "deferred", where);
      if (!was_taken) begin
        pending = taken;
        taken = null;
      end
      return;
    end
    if (!was_taken) begin
      $display("ERROR: commit of plan %0d not taken at %s, the check had passed", taken.plan.generation,
               where);
      errors++;
    end
  endfunction

  // A commit written at an edge; returns the check outcome
  function bmcd_check_result commit(bmcd_plan_bank plan, longint edge_index);
    bmcd_check_result result;
    result = bmcd_plan_checker::check(plan, active);
    if (result.doubtful) $fatal(1, "schedule: plan %0d sits on a doubtful rate guard", plan.generation);
    if (!result.passed()) begin
      commits_rejected++;
      return result;
    end
    pending = new(plan, edge_index, result);
    return result;
  endfunction

  function bit busy();
    return pending != null || taken != null;
  endfunction

  // Frame of an epoch by its tag number, newest first
  function bmcd_frame find(int epoch, int tag_frame, longint latest = -1);
    for (int i = frames.size() - 1; i >= 0; i--) begin
      if (frames[i].epoch != epoch || frames[i].tag_frame() != tag_frame) continue;
      if (latest >= 0 && frames[i].start > latest) continue;
      return frames[i];
    end
    return null;
  endfunction
endclass

// Frame-start strobe, one decision per frame edge
class bmcd_strobe_driver;
  bmcd_strobe_e plan_kind[int];
  int plan_shift[int];
  longint first_strobe;
  longint pulse_at;
  bit started;

  function new();
    first_strobe = -1;
    pulse_at = -1;
    started = 0;
  endfunction

  // Edge at which frame number's start strobe is wanted
  function void set(int frame_number, bmcd_strobe_e kind, int shift = 0);
    plan_kind[frame_number] = kind;
    plan_shift[frame_number] = shift;
  endfunction

  // Strobe to drive for the coming edge
  function bit drive(longint edge_index, bmcd_schedule schedule);
    return decide(edge_index, schedule) || late_pulse(edge_index);
  endfunction

  function bit decide(longint edge_index, bmcd_schedule schedule);
    int next;
    bmcd_strobe_e kind;
    if (!schedule.locked) return first_strobe >= 0 && edge_index == first_strobe;
    next = schedule.current.number + 1;
    kind = plan_kind.exists(next) ? plan_kind[next] : STROBE_ON_TIME;
    case (kind)
      STROBE_ON_TIME: return edge_index == schedule.expected;
      STROBE_MISSING: return 0;
      STROBE_EARLY: return edge_index == schedule.expected - plan_shift[next];
      default: begin
        // A late strobe follows the flywheel start of this frame, so it cuts the next one
        if (edge_index == schedule.expected) pulse_at = edge_index + plan_shift[next];
        return 0;
      end
    endcase
  endfunction

  // Late pulses are kept apart from the per-frame decision
  function bit late_pulse(longint edge_index);
    if (edge_index != pulse_at) return 0;
    pulse_at = -1;
    return 1;
  endfunction
endclass
