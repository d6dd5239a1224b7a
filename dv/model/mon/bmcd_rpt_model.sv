// Report model

// One report record as two beats, with what the model knows about it
class bmcd_report;
  bit [63:0] beats[2];
  int epoch;
  int kind;
  int terminal;
  int frame;
  int slot;
  int time_slot;
  // Model time of the terminal's first beat in its period, or of the acquisition beat
  longint time_stamp;
  // The outcome of some beat was open to a re-lock, so only the totals are compared
  bit loose;
  int total;
  longint arrival;
  longint first_edge;
  // Cycles between which the record can reach the report queue
  longint offer_first;
  longint offer_last;
  // Drain start of a timing report's period, -1 for an acquisition record
  longint drain_edge;

  function new();
    beats = '{64'd0, 64'd0};
    epoch = 0;
    kind = 0;
    terminal = 0;
    frame = 0;
    slot = 0;
    time_slot = 0;
    time_stamp = 0;
    loose = 0;
    total = 0;
    arrival = -1;
    first_edge = -1;
    offer_first = -1;
    offer_last = -1;
    drain_edge = -1;
  endfunction

  // Fields of a received record
  function void decode();
    kind = int'(beats[0][1:0]);
    terminal = int'(beats[0][13:2]);
    frame = int'(beats[0][21:14]);
    if (kind == 2) begin
      slot = int'(beats[0][37:32]);
      time_slot = int'(beats[0][44:40]);
    end
  endfunction

  function string key();
    if (kind == 1) return $sformatf("report %0d:%0d/t%0d", epoch, frame, terminal);
    return $sformatf("acquisition %0d:%0d/%0d/%0d", epoch, frame, time_slot, slot);
  endfunction

  function int count();
    return int'(beats[0][39:32]);
  endfunction

  function int missed();
    return int'(beats[0][47:40]);
  endfunction

  function string show();
    shortint fraction;
    shortint frequency;
    byte offset;
    fraction = beats[0][63:48];
    frequency = beats[1][15:0];
    offset = byte'($signed(beats[1][20:16]));
    if (kind == 1)
      return $sformatf(
          "%s cause %0d count %0d missed %0d fraction %0d frequency %0d",
          key(),
          beats[0][24:22],
          beats[0][39:32],
          beats[0][47:40],
          fraction,
          frequency
      );
    return $sformatf(
        "%s terminal %0d cause %0d outside %0d offset %0d fraction %0d frequency %0d",
        key(),
        terminal,
        beats[0][24:22],
        beats[0][25],
        offset,
        fraction,
        frequency
    );
  endfunction
endclass

// Accumulator entry of one terminal in one period
class bmcd_rpt_entry;
  int terminal;
  int first;
  longint sum_difference;
  longint sum_frequency;
  int count;
  int missed;
  int cause;
  longint first_time;
  bit loose;
  int beats;

  function new(int terminal, longint first_time);
    this.terminal = terminal;
    this.first_time = first_time;
    first = 0;
    sum_difference = 0;
    sum_frequency = 0;
    count = 0;
    missed = 0;
    cause = 0;
    loose = 0;
    beats = 0;
  endfunction

  function void add(bmcd_mon_meas meas);
    beats++;
    if (meas.cause != BMCD_CAUSE_NONE) begin
      if (missed < 255) missed++;
      cause = meas.cause;
    end else if (count == 0) begin
      first = meas.fraction;
      sum_difference = 0;
      sum_frequency = meas.frequency;
      count = 1;
    end else if (count < 255) begin
      sum_difference += bmcd_mon_math::wrap16(meas.fraction - first);
      sum_frequency += meas.frequency;
      count++;
    end
  endfunction
endclass

// One correction period of one reset epoch
class bmcd_rpt_period;
  int epoch;
  int first_frame;
  int first_number;
  int frames;
  int frames_run;
  longint open_edge;
  longint close_edge;
  bmcd_rpt_entry entries[int];
  int order[$];

  function new(int epoch, int first_number, int frames, longint open_edge);
    this.epoch = epoch;
    this.first_number = first_number;
    first_frame = first_number % 256;
    this.frames = frames;
    this.open_edge = open_edge;
    frames_run = 1;
    close_edge = -1;
  endfunction

  function bit holds(int frame);
    return ((frame - first_frame + 256) % 256) < frames_run;
  endfunction

  function longint drain_edge();
    return (close_edge < 0) ? -1 : close_edge + bmcd_rpt_model::DRAIN_DELAY;
  endfunction
endclass

class bmcd_rpt_model;
  static int DRAIN_DELAY = 8192;

  int epoch;
  int period_frames;
  // Margin on the model's beat times against the drain start
  longint margin;
  bmcd_rpt_period periods[$];
  bmcd_report acquisitions[$];
  longint late;
  longint doubtful;
  longint sync_beats;

  function new(longint margin = 1500);
    this.margin = margin;
    epoch = 0;
    period_frames = 4;
    late = 0;
    doubtful = 0;
    sync_beats = 0;
  endfunction

  static function int clamp_frames(int value);
    if (value == 0) return 1;
    if (value > 128) return 128;
    return value;
  endfunction

  // Open period of the current epoch, or null
  function bmcd_rpt_period open_period();
    if (periods.size() == 0) return null;
    if (periods[$].epoch != epoch || periods[$].close_edge >= 0) return null;
    return periods[$];
  endfunction

  // Reset drops the open period and its beats
  function void reset(int new_epoch);
    epoch = new_epoch;
  endfunction

  // A frame start, re-locks included, with the setting that a new period samples
  function void frame_start(longint edge_index, int frame_number, int setting);
    bmcd_rpt_period period;
    period = open_period();
    if (period != null && period.frames_run < period.frames) begin
      period.frames_run++;
      return;
    end
    if (period != null) period.close_edge = edge_index;
    period = new(epoch, frame_number, clamp_frames(setting), edge_index);
    periods.push_back(period);
  endfunction

  // Period of the beat's own frame, with the lateness decided at the beat time
  function bmcd_rpt_period find(int frame, longint time_stamp, output bit late_beat,
                                output bit near);
    late_beat = 0;
    near = 0;
    for (int i = periods.size() - 1; i >= 0 && periods[i].epoch == epoch; i--) begin
      if (!periods[i].holds(frame)) continue;
      if (periods[i].close_edge < 0) return periods[i];
      if (i + 2 < periods.size() && periods[i+2].epoch == epoch) break;
      if (time_stamp < periods[i].drain_edge() - margin) return periods[i];
      if (time_stamp < periods[i].drain_edge() + margin) near = 1;
      break;
    end
    late_beat = 1;
    return null;
  endfunction

  // One measurement beat at a model time; loose marks an outcome open to a re-lock
  function void put(bmcd_mon_meas meas, longint time_stamp, bit loose);
    bmcd_rpt_period period;
    bmcd_rpt_entry entry;
    bmcd_report record;
    bit late_beat;
    bit near;

    // Acquisition beats become records at once
    if (meas.kind == BMCD_TYPE_ACQ) begin
      record = acquisition_record(meas);
      record.time_stamp = time_stamp;
      record.loose = loose;
      acquisitions.push_back(record);
      return;
    end

    sync_beats++;
    period = find(meas.frame, time_stamp, late_beat, near);
    if (near) doubtful++;
    if (late_beat) begin
      late++;
      return;
    end
    if (!period.entries.exists(meas.terminal)) begin
      entry = new(meas.terminal, time_stamp);
      period.entries[meas.terminal] = entry;
      period.order.push_back(meas.terminal);
    end
    entry = period.entries[meas.terminal];
    entry.add(meas);
    if (loose || near) entry.loose = 1;
  endfunction

  function bmcd_report acquisition_record(bmcd_mon_meas meas);
    bmcd_report record;
    record = new();
    record.epoch = epoch;
    record.kind = 2;
    record.terminal = meas.terminal;
    record.frame = meas.frame;
    record.slot = meas.slot;
    record.time_slot = meas.time_slot;
    record.total = 1;
    record.beats[0][1:0] = 2'd2;
    record.beats[0][13:2] = 12'(meas.terminal);
    record.beats[0][21:14] = 8'(meas.frame);
    record.beats[0][24:22] = 3'(meas.cause);
    record.beats[0][25] = meas.outside;
    record.beats[0][37:32] = 6'(meas.slot);
    record.beats[0][44:40] = 5'(meas.time_slot);
    record.beats[0][63:48] = 16'(meas.fraction);
    record.beats[1][15:0] = 16'(meas.frequency);
    record.beats[1][20:16] = 5'(meas.offset);
    return record;
  endfunction

  // Average of a drained entry
  static function bmcd_report timing_record(bmcd_rpt_entry entry, int first_frame, int epoch);
    bmcd_report record;
    longint reciprocal;
    int fraction;
    int frequency;
    record = new();
    record.epoch = epoch;
    record.kind = 1;
    record.terminal = entry.terminal;
    record.frame = first_frame;
    record.time_stamp = entry.first_time;
    record.loose = entry.loose;
    record.total = entry.count + entry.missed;
    fraction = 0;
    frequency = 0;
    if (entry.count > 0) begin
      reciprocal = bmcd_mon_math::reciprocal(entry.count);
      fraction =
          bmcd_mon_math::wrap16(entry.first + ((entry.sum_difference * reciprocal + 32768) >>> 16));
      frequency = bmcd_mon_math::sat16((entry.sum_frequency * reciprocal + 32768) >>> 16);
    end
    record.beats[0][1:0]   = 2'd1;
    record.beats[0][13:2]  = 12'(entry.terminal);
    record.beats[0][21:14] = 8'(first_frame);
    record.beats[0][24:22] = 3'(entry.missed > 0 ? entry.cause : 0);
    record.beats[0][39:32] = 8'(entry.count);
    record.beats[0][47:40] = 8'(entry.missed);
    record.beats[0][63:48] = 16'(fraction);
    record.beats[1][15:0]  = 16'(frequency);
    return record;
  endfunction

  // Timing reports of every period drained by an edge, in first-beat order
  function void drained(longint edge_index, ref bmcd_report out[$]);
    foreach (periods[i]) begin
      if (periods[i].close_edge < 0 || periods[i].drain_edge() > edge_index) continue;
      foreach (periods[i].order[k])
      out.push_back(
          timing_record(
          periods[i].entries[periods[i].order[k]], periods[i].first_frame, periods[i].epoch));
    end
  endfunction
endclass
