// Test settings and random source

// Repeatable random numbers, one stream per test seed
class bmcd_post_random;
  longint unsigned state;

  function new(int seed);
    state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    void'(next());
  endfunction

  function longint unsigned next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  // Uniform integer in 0 .. count - 1
  function int below(int count);
    return int'(next() % longint'(count));
  endfunction

  // Uniform integer in low .. high
  function int range(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function bit percent(int chance);
    return below(100) < chance;
  endfunction
endclass

class bmcd_post_config;
  string mode;
  int seed;
  int rate;
  int n_ts;
  int l_ts;
  int frames;
  bit words;
  int empty_pct;
  int sat_pct;
  int coef_pct;
  int term_error_pct;
  int amplitude;
  int issue_delay;
  int reset_cycle;
  int reset_length;
  int max_cycles;
  int marker_lead_data;
  int header_symbols;
  bit require_markers;
  int inject;
  int max_rate;

  function new(int marker_lead_data, int header_symbols);
    this.marker_lead_data = marker_lead_data;
    this.header_symbols = header_symbols;
    mode = "mixed";
    seed = 1;
    rate = 0;
    n_ts = 4;
    l_ts = 24;
    frames = 2;
    words = 0;
    empty_pct = 20;
    sat_pct = 0;
    coef_pct = 0;
    term_error_pct = 0;
    amplitude = 32767;
    issue_delay = 0;
    reset_cycle = 0;
    reset_length = 5;
    max_cycles = 400000;
    require_markers = 1;
    inject = 0;
    max_rate = 3;
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("n_ts=%d", n_ts));
    void'($value$plusargs("l_ts=%d", l_ts));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("words=%d", words));
    void'($value$plusargs("empty_pct=%d", empty_pct));
    void'($value$plusargs("sat_pct=%d", sat_pct));
    void'($value$plusargs("coef_pct=%d", coef_pct));
    void'($value$plusargs("term_error_pct=%d", term_error_pct));
    void'($value$plusargs("amplitude=%d", amplitude));
    void'($value$plusargs("issue_delay=%d", issue_delay));
    void'($value$plusargs("reset_cycle=%d", reset_cycle));
    void'($value$plusargs("reset_length=%d", reset_length));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("require_markers=%d", require_markers));
    void'($value$plusargs("inject=%d", inject));
    void'($value$plusargs("max_rate=%d", max_rate));
  endfunction

  function int frame_ticks();
    return BMCD_UNIT_TICKS * n_ts * l_ts;
  endfunction

  function void show();
    $display("INFO mode %s seed %0d rate %0d N_TS %0d L_TS %0d frames %0d words %0d header %0d",
             mode, seed, rate, n_ts, l_ts, frames, words, header_symbols);
    $display("INFO marks sat %0d%% coef %0d%% term_error %0d%% amplitude %0d reset at %0d",
             sat_pct, coef_pct, term_error_pct, amplitude, reset_cycle);
  endfunction
endclass
