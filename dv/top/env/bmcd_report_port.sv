// Formatter model and report-record monitor

class bmcd_report_port;
  virtual bmcd_top_if vif;
  mailbox #(bmcd_report) records;
  bmcd_ready_e mode;
  int ready_percent;
  int stall_cycles;
  int release_cycles;
  int countdown;
  bit stalled;
  int epoch;
  int errors;
  int received;
  longint low_cycles;
  bmcd_report partial;
  int reset_edges;
  // Runs of m_report_tready low, first and last edge
  longint low_from[$];
  longint low_to[$];

  function new(virtual bmcd_top_if vif);
    this.vif = vif;
    records = new();
    mode = READY_ALWAYS;
    ready_percent = 70;
    stall_cycles = 20000;
    release_cycles = 40000;
    countdown = 0;
    stalled = 0;
    epoch = 0;
    errors = 0;
    received = 0;
    low_cycles = 0;
    partial = null;
    reset_edges = 0;
  endfunction

  function void configure(bmcd_ready_e mode, int ready_percent = 70, int stall_cycles = 20000,
                          int release_cycles = 40000);
    this.mode = mode;
    this.ready_percent = ready_percent;
    this.stall_cycles = stall_cycles;
    this.release_cycles = release_cycles;
    countdown = 0;
    stalled = 0;
  endfunction

  function void error(string text);
    $display("ERROR: report port at edge %0d: %s", vif.cycle + 1, text);
    errors++;
  endfunction

  // Low run that holds a whole interval of edges, as its index, or -1
  function int low_run(longint from_edge, longint to_edge);
    foreach (low_from[i]) if (low_from[i] <= from_edge && low_to[i] >= to_edge) return i;
    return -1;
  endfunction

  function bit next_ready();
    case (mode)
      READY_ALWAYS: return 1;
      READY_RANDOM: return ($urandom % 100) < ready_percent;
      default: begin
        if (countdown == 0) begin
          stalled   = !stalled;
          countdown = stalled ? stall_cycles : release_cycles;
        end
        countdown--;
        return !stalled;
      end
    endcase
  endfunction

  // Framing and reserved bits of a whole record
  function void close_record();
    bmcd_report record;
    record  = partial;
    partial = null;
    record.decode();
    record.epoch   = epoch;
    record.arrival = vif.cycle + 1;
    if (record.kind != 1 && record.kind != 2) error($sformatf("record type %0d", record.kind));
    if (record.kind == 1 && (record.beats[0][31:25] != 0 || record.beats[1][63:16] != 0))
      error($sformatf("reserved bits set in %s", record.show()));
    if (record.kind == 2 &&
        (record.beats[0][31:26] != 0 || record.beats[0][39:38] != 0 ||
         record.beats[0][47:45] != 0 || record.beats[1][63:21] != 0))
      error($sformatf("reserved bits set in %s", record.show()));
    received++;
    void'(records.try_put(record));
  endfunction

  task run_forever();
    bit ready;
    forever begin
      ready = next_ready();
      vif.m_report_tready <= ready;
      @(posedge vif.clk);
      if (!ready) begin
        low_cycles++;
        if (low_to.size() > 0 && low_to[$] == vif.cycle) low_to[$] = vif.cycle + 1;
        else begin
          low_from.push_back(vif.cycle + 1);
          low_to.push_back(vif.cycle + 1);
        end
      end

      // A reset cuts a partly sent record
      if (vif.rst_n !== 1'b1) begin
        partial = null;
        continue;
      end
      if ($isunknown(vif.m_report_tvalid)) error("m_report_tvalid unknown");
      if (!(vif.m_report_tvalid === 1'b1 && ready)) continue;
      if ($isunknown(vif.m_report_tdata) || $isunknown(vif.m_report_tlast))
        error("m_report_tdata or m_report_tlast unknown while valid");

      // Two beats per record, tlast on the second
      if (partial == null) begin
        partial = new();
        partial.beats[0] = vif.m_report_tdata;
        partial.first_edge = vif.cycle + 1;
        if (vif.m_report_tlast) begin
          error("tlast on the first beat of a report record");
          partial = null;
        end
      end else begin
        partial.beats[1] = vif.m_report_tdata;
        if (!vif.m_report_tlast) error("no tlast on the second beat of a report record");
        close_record();
      end
    end
  endtask
endclass
