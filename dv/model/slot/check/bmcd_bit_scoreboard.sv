// Decisions against the sent bits

class bmcd_bit_scoreboard;
  bmcd_burst sent[string];
  longint symbols[2];
  longint symbol_errors[2];
  longint bit_errors;

  function new();
    symbols = '{0, 0};
    symbol_errors = '{0, 0};
    bit_errors = 0;
  endfunction

  static function string key(int slot, int frame, int time_slot);
    return $sformatf("%0d/%0d/%0d", slot, frame % 256, time_slot);
  endfunction

  function void add_burst(bmcd_burst burst, int time_slot);
    sent[key(burst.slot, burst.frame, time_slot)] = burst;
  endfunction

  // Hard decisions of a record against the bits the terminal sent
  function int score(bmcd_soft_record record);
    bmcd_burst burst;
    int bits;
    int index;
    int errors;
    bit wrong;
    byte llr;
    string name;
    name = key(record.slot, record.frame, record.time_slot);
    if (!sent.exists(name) || record.cause != BMCD_CAUSE_NONE) return 0;
    burst  = sent[name];
    bits   = burst.bits_per_symbol();
    index  = 0;
    errors = 0;
    for (int k = 1; k < burst.length; k++) begin
      wrong = 0;
      for (int j = bits - 1; j >= 0; j--) begin
        llr = record.beats[2+index/8][8*(index%8)+:8];
        if ((llr < 0) != burst.bits[k][j]) begin
          wrong = 1;
          bit_errors++;
        end
        index++;
      end
      symbols[burst.modulation]++;
      symbol_errors[burst.modulation] += wrong;
      errors += wrong;
    end
    return errors;
  endfunction

endclass
