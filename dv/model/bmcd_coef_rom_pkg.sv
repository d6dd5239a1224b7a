// Coefficient row port model

interface bmcd_coef_if (
    input logic clk
);
  logic         coef_req;
  logic [  4:0] coef_branch;
  logic [255:0] coef_row;
  logic         coef_error;
endinterface

package bmcd_coef_rom_pkg;

  import bmcd_model_pkg::*;

  localparam real PI = 3.14159265358979323846;

  // A span of cycles in which one row reads back with an uncorrectable error
  class coef_fault;
    longint start_cycle;
    longint end_cycle;
    int branch;
    bit [BMCD_BRANCH_TAPS-1:0] zeroed;
  endclass

  // Row reads with BMCD_COEF_LATENCY cycles of delay
  class bmcd_coef_rom;
    virtual bmcd_coef_if vif;
    int coef[BMCD_PROTO_TAPS/2];
    coef_fault faults[$];
    bit pending_valid[BMCD_COEF_LATENCY+1];
    int pending_branch[BMCD_COEF_LATENCY+1];
    longint pending_cycle[BMCD_COEF_LATENCY+1];
    longint cycle;
    int reads;
    int faulty_reads;

    function new(virtual bmcd_coef_if vif);
      this.vif = vif;
      cycle = 0;
      reads = 0;
      faulty_reads = 0;
      for (int i = 0; i <= BMCD_COEF_LATENCY; i++) pending_valid[i] = 0;
    endfunction

    function int tap(int index);
      return (index < BMCD_PROTO_TAPS / 2) ? coef[index] : coef[BMCD_PROTO_TAPS-1-index];
    endfunction

    // Fault in force for a branch in a cycle, or null
    function coef_fault fault_at(int branch, longint at_cycle);
      foreach (faults[i])
      if (faults[i].branch == branch && at_cycle >= faults[i].start_cycle &&
            at_cycle < faults[i].end_cycle)
        return faults[i];
      return null;
    endfunction

    // Random 16-bit prototype, full range or scaled down
    function void fill_random(int limit);
      for (int i = 0; i < BMCD_PROTO_TAPS / 2; i++)
      coef[i] = -limit + int'($urandom % (2 * limit + 1));
    endfunction

    // Kaiser-windowed sinc with unit gain per branch
    function void fill_windowed_sinc(real cutoff_hz, real beta);
      real center;
      real t;
      real value;
      real window;
      for (int i = 0; i < BMCD_PROTO_TAPS / 2; i++) begin
        center = (BMCD_PROTO_TAPS - 1) / 2.0;
        t = i - center;
        value = 2.0 * cutoff_hz / 327.68e6 * BMCD_BRANCHES;
        value = value * $sin(2.0 * PI * cutoff_hz / 327.68e6 * t) /
            (2.0 * PI * cutoff_hz / 327.68e6 * t);
        window = bessel_i0(beta * $sqrt(1.0 - (t / center) ** 2)) / bessel_i0(beta);
        coef[i] = bmcd_fft_model::bmcd_round_real(value * window * 16384.0);
      end
    endfunction

    static function real bessel_i0(real x);
      real term;
      real sum;
      term = 1.0;
      sum  = 1.0;
      for (int k = 1; k < 60; k++) begin
        term = term * (x / (2.0 * k)) * (x / (2.0 * k));
        sum += term;
      end
      return sum;
    endfunction

    // Read h[0..511] as 16-bit hex words with // comments, 0 when absent
    function bit load_hex(string path);
      int fd;
      int count;
      int word;
      string line;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      count = 0;
      while (!$feof(
          fd
      ) && count < BMCD_PROTO_TAPS / 2) begin
        line = "";
        void'($fgets(line, fd));
        if (line.len() < 2 || line.substr(0, 1) == "//") continue;
        if ($sscanf(line, "%h", word) == 1) begin
          coef[count] = bmcd_sext(word, BMCD_COEF_W);
          count++;
        end
      end
      $fclose(fd);
      if (count != BMCD_PROTO_TAPS / 2)
        $fatal(1, "coefficient file %s holds %0d words, expected 512", path, count);
      return 1;
    endfunction

    function bit [BMCD_COEF_ROW_W-1:0] row_bits(int branch, coef_fault fault);
      bit [BMCD_COEF_ROW_W-1:0] bits;
      for (int k = 0; k < BMCD_BRANCH_TAPS; k++) begin
        if (fault != null && fault.zeroed[k]) bits[k*BMCD_COEF_W+:BMCD_COEF_W] = '0;
        else bits[k*BMCD_COEF_W+:BMCD_COEF_W] = 16'(tap(BMCD_BRANCHES * k + branch));
      end
      return bits;
    endfunction

    // Row as the model sees it, with the fault applied
    function void row_taps(int branch, coef_fault fault, output int taps[BMCD_BRANCH_TAPS]);
      for (int k = 0; k < BMCD_BRANCH_TAPS; k++)
      taps[k] = (fault != null && fault.zeroed[k]) ? 0 : tap(BMCD_BRANCHES * k + branch);
    endfunction

    // Called at every falling edge, so a request seen in cycle c is answered
    // by the row driven in cycle c + latency
    function void step();
      int last;
      coef_fault fault;
      cycle++;
      last = BMCD_COEF_LATENCY;
      for (int i = last; i > 0; i--) begin
        pending_valid[i]  = pending_valid[i-1];
        pending_branch[i] = pending_branch[i-1];
        pending_cycle[i]  = pending_cycle[i-1];
      end
      pending_valid[0]  = (vif.coef_req === 1'b1);
      pending_branch[0] = int'(vif.coef_branch);
      pending_cycle[0]  = cycle;
      if (vif.coef_req === 1'bx) $fatal(1, "coef_req unknown at cycle %0d", cycle);

      // Drive the row due in the next cycle, noise otherwise
      if (pending_valid[last]) begin
        fault = fault_at(pending_branch[last], pending_cycle[last]);
        vif.coef_row   <= row_bits(pending_branch[last], fault);
        vif.coef_error <= (fault != null);
        reads++;
        if (fault != null) faulty_reads++;
      end else begin
        vif.coef_row   <= {8{$urandom}};
        vif.coef_error <= 1'($urandom);
      end
    endfunction
  endclass

endpackage
