// APB4 driver and register layer

// Register offsets
localparam int REG_ID = 'h000;
localparam int REG_BUILD = 'h004;
localparam int REG_FRAME_CFG = 'h008;
localparam int REG_FRAME_ACTIVE = 'h00C;
localparam int REG_PLAN_COMMIT = 'h010;
localparam int REG_PLAN_STATUS = 'h014;
localparam int REG_TIME_STATUS = 'h018;
localparam int REG_INT_STATUS = 'h020;
localparam int REG_INT_ENABLE = 'h024;
localparam int REG_ECC_INJECT = 'h028;
localparam int REG_PLAN_UPSET_DATA = 'h02C;
localparam int REG_PLAN_UPSET_CHECK = 'h030;
localparam int REG_PLAN_UPSET = 'h034;
localparam int REG_CNT_STROBE_MISSING = 'h040;
localparam int REG_CNT_STROBE_EARLY = 'h044;
localparam int REG_CNT_STROBE_LATE = 'h048;
localparam int REG_CNT_COMMIT_DONE = 'h04C;
localparam int REG_CNT_COMMIT_REJECTED = 'h050;
localparam int REG_CNT_DESCRIPTORS = 'h054;
localparam int REG_CNT_RELOCK_ERASURES = 'h058;
localparam int REG_CNT_PLAN_CORRECTED = 'h05C;
localparam int REG_CNT_PLAN_UNCORRECTABLE = 'h060;
localparam int REG_CNT_COEF_CORRECTED = 'h064;
localparam int REG_CNT_COEF_UNCORRECTABLE = 'h068;
localparam int REG_CNT_TERM_CORRECTED = 'h06C;
localparam int REG_CNT_TERM_UNCORRECTABLE = 'h070;
localparam int REG_SCRUB_PERIOD = 'h080;
localparam int REG_MEM_STATUS = 'h084;
localparam int REG_COEF_ERROR_ROW = 'h088;
localparam int REG_PLAN_ERROR_ADDRESS = 'h08C;
localparam int REG_TERM_ERROR_ADDRESS = 'h090;
localparam int REG_IN_CFG = 'h100;
localparam int REG_IN_GAIN = 'h104;
localparam int REG_IN_SAT_THRESHOLD = 'h108;
localparam int REG_IN_POWER = 'h10C;
localparam int REG_IN_SATURATED = 'h110;
localparam int REG_OUT_SATURATED = 'h114;
localparam int REG_BEAM_GAPS = 'h118;
localparam int REG_POWER = 'h11C;
localparam int REG_PEAK = 'h120;
localparam int REG_SLOT_FORCE_ON = 'h200;
localparam int REG_SLOT_FORCE_OFF = 'h208;
localparam int REG_SLOT_ENABLE = 'h210;
localparam int REG_DEMOD_CFG = 'h300;
localparam int REG_SOFT_LLR_SCALE = 'h304;
localparam int REG_SOFT_ESN0_THRESHOLD = 'h308;
localparam int REG_SOFT_SAT_THRESHOLD = 'h30C;
localparam int REG_DEMOD_BURSTS = 'h340;
localparam int REG_DEMOD_ERASED = 'h344;
localparam int REG_DEMOD_MISSED = 'h348;
localparam int REG_SOFT_RECORDS = 'h34C;
localparam int REG_SOFT_OVERFLOW = 'h350;
localparam int REG_SOFT_NO_SIGNAL = 'h354;
localparam int REG_SOFT_SATURATION = 'h358;
localparam int REG_SOFT_PLAN_ERROR = 'h35C;
localparam int REG_SOFT_RELOCK = 'h360;
localparam int REG_SOFT_DROPPED = 'h364;

// Table bases
localparam int TABLE_PHASE = 'h1000;
localparam int TABLE_COEF = 'h2000;
localparam int TABLE_PLAN = 'h4000;
localparam int TABLE_TERM = 'h8000;

// PLAN_STATUS fields
localparam int PLAN_PENDING = 0;
localparam int PLAN_PASSED = 1;
localparam int PLAN_LOCKED = 2;
localparam int PLAN_TAKEN = 3;
localparam int PLAN_ACTIVE_BANK = 4;
localparam int PLAN_ERASING = 5;

// PLAN_UPSET fields
localparam int PLAN_UPSET_ENTRY_W = 11;
localparam int PLAN_UPSET_FLIP = 31;

// Interrupt causes
localparam int INT_COMMIT_DONE = 0;
localparam int INT_COMMIT_REJECTED = 1;
localparam int INT_STROBE_MISSING = 2;
localparam int INT_STROBE_EARLY = 3;
localparam int INT_STROBE_LATE = 4;
localparam int INT_PLAN_UNCORRECTABLE = 5;
localparam int INT_COEF_UNCORRECTABLE = 6;
localparam int INT_TERM_UNCORRECTABLE = 7;
localparam int INT_ECC_CORRECTED = 8;
localparam int INT_SWEEP_DONE = 9;
localparam int INT_REPORT_DROPPED = 16;
localparam int INT_RECORD_DROPPED = 17;

localparam bit [31:0] BMCD_ID_VALUE = 32'h424D4344;
localparam bit [31:0] BMCD_BUILD_S = 32'h00000100;
localparam bit [31:0] BMCD_BUILD_A_VALUE = 32'h00000101;

// The reset sweep takes about 4,100 cycles, so a table access may wait that long
localparam int APB_WAIT_LIMIT = 20000;

// One completed transfer
class bmcd_apb_result;
  bit [31:0] data;
  bit slverr;
  int waits;
  longint setup_cycle;
  longint access_cycle;
endclass

class bmcd_apb_driver;
  virtual bmcd_top_if vif;
  int transfers;
  int refused;
  int errors;
  longint wait_cycles;
  semaphore bus;

  function new(virtual bmcd_top_if vif);
    this.vif = vif;
    transfers = 0;
    refused = 0;
    errors = 0;
    wait_cycles = 0;
    bus = new(1);
  endfunction

  function void idle();
    vif.s_apb_psel <= 1'b0;
    vif.s_apb_penable <= 1'b0;
    vif.s_apb_pwrite <= 1'b0;
    vif.s_apb_paddr <= '0;
    vif.s_apb_pwdata <= '0;
    vif.s_apb_pstrb <= '0;
    vif.s_apb_pprot <= '0;
  endfunction

  // Drive one transfer; call right after a clock edge, the setup phase is seen at the next one
  task transfer(bit write, int address, bit [31:0] data, bit [3:0] strobes,
                output bmcd_apb_result result);
    result = new();
    bus.get();
    vif.s_apb_psel <= 1'b1;
    vif.s_apb_penable <= 1'b0;
    vif.s_apb_pwrite <= write;
    vif.s_apb_paddr <= 16'(address);
    vif.s_apb_pwdata <= write ? data : 32'h0;
    vif.s_apb_pstrb <= write ? strobes : 4'h0;
    vif.s_apb_pprot <= 3'($urandom % 8);
    @(posedge vif.clk);
    result.setup_cycle = vif.cycle + 1;
    vif.s_apb_penable <= 1'b1;

    // Access phase until PREADY
    forever begin
      @(posedge vif.clk);
      if (vif.s_apb_pready === 1'b1) break;
      if (vif.s_apb_pready !== 1'b0) $fatal(1, "apb: PREADY is %b at %04h", vif.s_apb_pready, address);
      result.waits++;
      if (result.waits > APB_WAIT_LIMIT)
        $fatal(1, "apb: no PREADY after %0d cycles at %04h", result.waits, address);
    end
    if ($isunknown(vif.s_apb_pslverr)) $fatal(1, "apb: PSLVERR unknown at %04h", address);
    result.slverr = vif.s_apb_pslverr;
    result.data = vif.s_apb_prdata;
    result.access_cycle = vif.cycle + 1;
    if (!write && !result.slverr && $isunknown(vif.s_apb_prdata))
      $fatal(1, "apb: read data unknown at %04h", address);
    idle();
    transfers++;
    wait_cycles += result.waits;
    if (result.slverr) refused++;
    bus.put();
  endtask

  task read(int address, output bit [31:0] data);
    bmcd_apb_result result;
    transfer(0, address, 0, 0, result);
    if (result.slverr) begin
      $display("ERROR: apb read of %04h refused", address);
      errors++;
    end
    data = result.data;
  endtask

  task write(int address, bit [31:0] data);
    bmcd_apb_result result;
    transfer(1, address, data, 4'hF, result);
    if (result.slverr) begin
      $display("ERROR: apb write of %08h to %04h refused", data, address);
      errors++;
    end
  endtask

  // Transfer whose PSLVERR must match the expectation
  task expect_transfer(bit write, int address, bit [31:0] data, bit [3:0] strobes,
                       bit expect_error, string what, output bmcd_apb_result result);
    transfer(write, address, data, strobes, result);
    if (result.slverr != expect_error) begin
      $display("ERROR: apb %s (%s %04h) PSLVERR %0d, expected %0d", what, write ? "write" : "read",
               address, result.slverr, expect_error);
      errors++;
    end
    if (!write && expect_error && result.data != 0 && address < TABLE_PHASE) begin
      $display("ERROR: apb %s returned %08h with PSLVERR, expected 0", what, result.data);
      errors++;
    end
  endtask

  task read_expect(int address, bit [31:0] expected, bit [31:0] mask, string what);
    bit [31:0] data;
    read(address, data);
    if ((data & mask) != (expected & mask)) begin
      $display("ERROR: %s reads %08h, expected %08h under mask %08h", what, data, expected, mask);
      errors++;
    end
  endtask

  // Poll until the masked register matches, or fail
  task poll(int address, bit [31:0] mask, bit [31:0] value, int limit, string what);
    bit [31:0] data;
    int tries;
    tries = 0;
    forever begin
      read(address, data);
      if ((data & mask) == value) return;
      tries++;
      if (tries > limit) $fatal(1, "apb: %s never reached %08h (last %08h)", what, value, data);
      repeat (8) @(posedge vif.clk);
    end
  endtask
endclass

// Register and table accesses by name
class bmcd_registers;
  bmcd_apb_driver apb;

  function new(bmcd_apb_driver apb);
    this.apb = apb;
  endfunction

  static function bit [31:0] frame_cfg(int n_ts, int l_ts);
    return (32'(l_ts) << 16) | 32'(n_ts);
  endfunction

  task check_identity();
    apb.read_expect(REG_ID, BMCD_ID_VALUE, '1, "ID");
    apb.read_expect(REG_BUILD, BUILD_A ? BMCD_BUILD_A_VALUE : BMCD_BUILD_S, '1, "BUILD");
  endtask

  task wait_sweep();
    apb.poll(REG_MEM_STATUS, 32'h1, 32'h0, 2000, "reset sweep");
  endtask

  task write_plan_entry(int time_slot, int slot, bit [31:0] entry, output bit refused);
    bmcd_apb_result result;
    apb.transfer(1, TABLE_PLAN + 4 * (64 * time_slot + slot), entry, 4'hF, result);
    refused = result.slverr;
  endtask

  task read_plan_entry(int time_slot, int slot, output bit [31:0] entry, output bit error);
    bmcd_apb_result result;
    apb.transfer(0, TABLE_PLAN + 4 * (64 * time_slot + slot), 0, 0, result);
    entry = result.data;
    error = result.slverr;
  endtask

  task commit(output bmcd_apb_result result);
    apb.transfer(1, REG_PLAN_COMMIT, 32'h1, 4'hF, result);
  endtask

  task plan_status(output bit [31:0] status);
    apb.read(REG_PLAN_STATUS, status);
  endtask

  task write_coefficients(int h[BMCD_PROTO_TAPS/2]);
    for (int n = 0; n < BMCD_PROTO_TAPS / 2; n++)
      apb.write(TABLE_COEF + 4 * n, 32'(h[n]) & 32'hFFFF);
  endtask

  task write_terminal(int terminal, int word);
    apb.write(TABLE_TERM + 4 * terminal, 32'(word) & 32'hFFFF);
  endtask

  task write_slot_phase(int slot, int word);
    apb.write(TABLE_PHASE + 4 * slot, 32'(word) & 32'hFFFF);
  endtask

  task plan_upset_masks(bit [31:0] data_mask, bit [6:0] check_mask);
    apb.write(REG_PLAN_UPSET_DATA, data_mask);
    apb.write(REG_PLAN_UPSET_CHECK, 32'(check_mask));
  endtask

  // Flip the masked bits of one stored entry of the active bank
  task plan_upset_flip(int time_slot, int slot, output bmcd_apb_result result);
    apb.transfer(1, REG_PLAN_UPSET, (32'h1 << PLAN_UPSET_FLIP) | 32'(64 * time_slot + slot), 4'hF,
                 result);
  endtask

  task clear_interrupts();
    apb.write(REG_INT_STATUS, 32'hFFFF_FFFF);
  endtask

  task read_counter(int address, output int value);
    bit [31:0] data;
    apb.read(address, data);
    value = int'(data);
  endtask
endclass
