// Decoder model and soft-record monitor

typedef enum int {
  READY_ALWAYS,
  READY_RANDOM,
  READY_STALL
} bmcd_ready_e;

// A soft-burst record as received, with its header decoded
class bmcd_record;
  bit [63:0] beats[$];
  int epoch;
  longint first_edge;
  longint last_edge;
  int slot;
  int rate;
  int modulation;
  int length;
  int time_slot;
  int frame;
  int terminal;
  int cause;
  int esn0;
  int flags;
  int start;
  int llr_count;
  int marked;

  function void decode();
    bit [63:0] word0;
    bit [63:0] word1;
    word0 = beats[0];
    word1 = beats[1];
    slot = int'(word0[5:0]);
    rate = int'(word0[7:6]);
    modulation = int'(word0[9:8]);
    length = int'(word0[18:10]);
    time_slot = int'(word0[23:19]);
    frame = int'(word0[31:24]);
    terminal = int'(word0[43:32]);
    cause = int'(word0[46:44]);
    esn0 = int'(word0[55:48]);
    flags = int'(word0[59:56]);
    start = int'(word1[17:0]);
    llr_count = int'(word1[27:18]);
    marked = int'(word1[40:32]);
  endfunction

  function string key();
    return $sformatf("%0d:%0d/%0d/%0d", epoch, frame, time_slot, slot);
  endfunction

  // LLR i of the record, byte i mod 8 of beat 2 + i / 8
  function byte llr(int i);
    return beats[2+i/8][8*(i%8)+:8];
  endfunction

  function string describe();
    return $sformatf("record %s rate %0d mod %0d len %0d terminal %0d cause %0d esn0 %0d flags %h start %0d llrs %0d beats %0d",
                     key(), rate, modulation, length, terminal, cause, esn0, flags, start,
                     llr_count, beats.size());
  endfunction
endclass

// FEC decoder stand-in that drives m_soft_tready
class bmcd_decoder;
  virtual bmcd_top_if vif;
  bmcd_ready_e mode;
  int ready_percent;
  int stall_cycles;
  int release_cycles;
  int countdown;
  bit stalled;
  longint low_cycles;
  longint longest_low;
  longint run;

  function new(virtual bmcd_top_if vif);
    this.vif = vif;
    mode = READY_ALWAYS;
    ready_percent = 50;
    stall_cycles = 10000;
    release_cycles = 20000;
    countdown = 0;
    stalled = 0;
    low_cycles = 0;
    longest_low = 0;
    run = 0;
  endfunction

  function void configure(bmcd_ready_e mode, int ready_percent = 50, int stall_cycles = 10000,
                          int release_cycles = 20000);
    this.mode = mode;
    this.ready_percent = ready_percent;
    this.stall_cycles = stall_cycles;
    this.release_cycles = release_cycles;
    countdown = 0;
    stalled = 0;
  endfunction

  // Ready for the coming edge
  function bit next_ready();
    case (mode)
      READY_ALWAYS: return 1;
      READY_RANDOM: return ($urandom % 100) < ready_percent;
      default: begin
        if (countdown == 0) begin
          stalled = !stalled;
          countdown = stalled ? stall_cycles : release_cycles;
        end
        countdown--;
        return !stalled;
      end
    endcase
  endfunction

  task run_forever();
    bit ready;
    forever begin
      ready = next_ready();
      vif.m_soft_tready <= ready;
      @(posedge vif.clk);
      if (!ready) begin
        run++;
        low_cycles++;
        if (run > longest_low) longest_low = run;
      end else run = 0;
    end
  endtask
endclass

// Soft output monitor, AXI4-Stream rules and record framing
class bmcd_soft_monitor;
  virtual bmcd_top_if vif;
  mailbox #(bmcd_record) records;
  // LLR beat transfers and record causes, for the model's buffer space test
  bmcd_soft_releases releases;
  bmcd_record partial;
  int epoch;
  int errors;
  int received;
  longint beats;
  longint report_beats;
  bit held_valid;
  bit [63:0] held_data;
  bit held_last;
  int reset_edges;

  function new(virtual bmcd_top_if vif);
    this.vif = vif;
    records = new();
    releases = new();
    partial = null;
    epoch = 0;
    errors = 0;
    received = 0;
    beats = 0;
    report_beats = 0;
    held_valid = 0;
    reset_edges = 0;
  endfunction

  function void error(string text);
    $display("ERROR: soft monitor at edge %0d: %s", vif.cycle + 1, text);
    errors++;
  endfunction

  // Framing of a whole record
  function void close_record();
    bmcd_record record;
    record = partial;
    partial = null;
    releases.complete(record.epoch, vif.cycle + 1,
                      int'(record.beats[0][46:44]) == BMCD_CAUSE_PLAN_ERROR);
    if (record.beats.size() < 2) begin
      error($sformatf("record of %0d beats", record.beats.size()));
      return;
    end
    record.decode();
    record.last_edge = vif.cycle + 1;
    if (record.beats[0][47] || record.beats[0][63:60] != 0 || record.beats[1][31:28] != 0 ||
        record.beats[1][63:41] != 0)
      error($sformatf("reserved header bits set in %s", record.describe()));
    if (record.cause != BMCD_CAUSE_NONE && record.llr_count != 0)
      error($sformatf("erasure with LLRs: %s", record.describe()));
    if (record.beats.size() != 2 + (record.llr_count + 7) / 8)
      error($sformatf("beat count does not match the LLR count: %s", record.describe()));
    received++;
    releases.causes[record.key()] = record.cause;
    void'(records.try_put(record));
  endfunction

  task run_forever();
    bit valid;
    bit ready;
    bit [63:0] data;
    bit last;
    forever begin
      @(posedge vif.clk);
      releases.observed_until = vif.cycle + 1;

      // A reset cuts a partly sent record; outputs are low from its second edge on
      if (vif.rst_n !== 1'b1) begin
        if (reset_edges > 0 && vif.m_soft_tvalid !== 1'b0) error("m_soft_tvalid not low in reset");
        if (reset_edges > 0 && vif.m_report_tvalid !== 1'b0) error("m_report_tvalid not low in reset");
        reset_edges++;
        partial = null;
        held_valid = 0;
        continue;
      end
      reset_edges = 0;
      valid = vif.m_soft_tvalid;
      ready = vif.m_soft_tready;
      data = vif.m_soft_tdata;
      last = vif.m_soft_tlast;
      if ($isunknown(vif.m_soft_tvalid)) error("m_soft_tvalid unknown");
      if (valid && ($isunknown(vif.m_soft_tdata) || $isunknown(vif.m_soft_tlast)))
        error("m_soft_tdata or m_soft_tlast unknown while valid");

      // Held beat must not change or vanish
      if (held_valid && (!valid || data != held_data || last != held_last))
        error("soft beat changed while stalled");
      held_valid = valid && !ready;
      held_data = data;
      held_last = last;

      if (vif.m_report_tvalid === 1'b1 && vif.m_report_tready === 1'b1) report_beats++;
      if (!(valid && ready)) continue;
      beats++;
      if (partial == null) begin
        partial = new();
        partial.epoch = epoch;
        partial.first_edge = vif.cycle + 1;
      end
      partial.beats.push_back(data);
      if (partial.beats.size() > 2)
        releases.add(partial.epoch, int'(partial.beats[0][5:0]), vif.cycle + 1);
      if (partial.beats.size() > 2 + 96) error("record longer than 98 beats without tlast");
      if (last) close_record();
    end
  endtask
endclass
