// Measurement beat

class bmcd_mon_meas;
  int kind;
  int cause;
  bit outside;
  int terminal;
  int frame;
  int slot;
  int time_slot;
  int offset;
  int fraction;
  int frequency;

  // Model only, for figures and messages
  longint level;
  int peak;
  longint pair;
  longint level_first;
  longint level_second;
  longint cycle;
  bit held;

  // Cycle of the beat on m_meas_*
  longint beat_cycle;

  function new();
    kind = 0;
    cause = 0;
    outside = 0;
    terminal = 0;
    frame = 0;
    slot = 0;
    time_slot = 0;
    offset = 0;
    fraction = 0;
    frequency = 0;
    level = 0;
    peak = -1;
    pair = 0;
    level_first = 0;
    level_second = 0;
    cycle = 0;
    held = 1'b0;
    beat_cycle = -1;
  endfunction

  // Burst identity, unique while the burst is in flight
  function int key();
    return (frame << 11) | (slot << 5) | time_slot;
  endfunction

  function bit same(bmcd_mon_meas other);
    return kind == other.kind && cause == other.cause && outside == other.outside &&
        terminal == other.terminal && frame == other.frame && slot == other.slot &&
        time_slot == other.time_slot && offset == other.offset && fraction == other.fraction &&
        frequency == other.frequency;
  endfunction

  function string show();
    return $sformatf(
        "type %0d cause %0d outside %0d terminal %0d frame %0d slot %0d ts %0d offset %0d fraction %0d frequency %0d",
        kind,
        cause,
        outside,
        terminal,
        frame,
        slot,
        time_slot,
        offset,
        fraction,
        frequency
    );
  endfunction
endclass
