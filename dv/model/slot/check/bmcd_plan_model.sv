// Plan and descriptor issue model

class bmcd_plan_table;
  int n_ts;
  int l_ts;
  bit [BMCD_PLAN_W-1:0] entry[1 << BMCD_TS_W][BMCD_SLOTS];

  function new(int n_ts, int l_ts);
    this.n_ts = n_ts;
    this.l_ts = l_ts;
    foreach (entry[t, s]) entry[t][s] = '0;
  endfunction

  static function bit [BMCD_PLAN_W-1:0] pack(int kind, int rate, int modulation, int length,
                                             int terminal);
    bit [BMCD_PLAN_W-1:0] value;
    value = '0;
    value[BMCD_PLAN_TYPE_LSB+:BMCD_TYPE_W] = kind;
    value[BMCD_PLAN_RATE_LSB+:BMCD_RATE_W] = rate;
    value[BMCD_PLAN_MOD_LSB+:BMCD_MOD_W] = modulation;
    value[BMCD_PLAN_LEN_LSB+:BMCD_PLAN_LEN_W] = length - 1;
    value[BMCD_PLAN_TERMINAL_LSB+:BMCD_TERMINAL_W] = terminal;
    return value;
  endfunction

  function int kind(int t, int s);
    return int'(entry[t][s][BMCD_PLAN_TYPE_LSB+:BMCD_TYPE_W]);
  endfunction
  function int rate(int t, int s);
    return int'(entry[t][s][BMCD_PLAN_RATE_LSB+:BMCD_RATE_W]);
  endfunction
  function int modulation(int t, int s);
    return int'(entry[t][s][BMCD_PLAN_MOD_LSB+:BMCD_MOD_W]);
  endfunction
  function int length(int t, int s);
    return int'(entry[t][s][BMCD_PLAN_LEN_LSB+:BMCD_PLAN_LEN_W]) + 1;
  endfunction
  function int terminal(int t, int s);
    return int'(entry[t][s][BMCD_PLAN_TERMINAL_LSB+:BMCD_TERMINAL_W]);
  endfunction

  function int frame_ticks();
    return BMCD_UNIT_TICKS * n_ts * l_ts;
  endfunction
endclass

// Plans by the frame they take effect in, each repeating until the next
class bmcd_plan_model;
  bmcd_plan_table plans[int];

  // Enable margins in ticks by rate code, from the plan description
  static int open_ticks[3] = '{20, 61, 139};
  static int close_data[3] = '{60, 117, 227};
  static int close_acquisition[3] = '{44, 85, 163};
  static int close_sync[3] = '{28, 53, 99};

  function void set(int frame, bmcd_plan_table table_in);
    plans[frame] = table_in;
  endfunction

  // Plan in force for a frame
  function bmcd_plan_table at(int frame);
    int best;
    best = -1;
    foreach (plans[f]) if (f <= frame && f > best) best = f;
    if (best < 0) return null;
    return plans[best];
  endfunction

  // First tick of a frame counted from frame 0, frames of different settings allowed
  function longint frame_start(int frame);
    longint start;
    start = 0;
    for (int f = 0; f < frame; f++) start += at(f).frame_ticks();
    return start;
  endfunction

  function bit [BMCD_DESC_W-1:0] descriptor(int frame, int t, int s);
    bmcd_plan_table plan;
    plan = at(frame);
    return bmcd_desc_fields::pack(
        plan.kind(
            t, s
        ),
        plan.rate(
            t, s
        ),
        plan.modulation(
            t, s
        ),
        plan.length(
            t, s
        ),
        plan.terminal(
            t, s
        ),
        s,
        t,
        frame % 256,
        BMCD_UNIT_TICKS * plan.l_ts * t,
        0
    );
  endfunction

  // Raw tick interval in which a burst keeps its slot enabled
  function void enable_interval(int frame, int t, int s, output longint first, output longint last);
    bmcd_plan_table plan;
    int rate;
    int close;
    longint start;
    plan = at(frame);
    rate = (plan.rate(t, s) > 2) ? 2 : plan.rate(t, s);
    case (plan.kind(
        t, s
    ))
      BMCD_TYPE_SYNC: close = close_sync[rate];
      BMCD_TYPE_ACQ: close = close_acquisition[rate];
      default: close = close_data[rate];
    endcase
    start = frame_start(frame) + BMCD_UNIT_TICKS * plan.l_ts * t;
    first = start - open_ticks[rate];
    last  = start + (longint'(plan.length(t, s)) << (rate + 1)) - 1 + close;
  endfunction
endclass
