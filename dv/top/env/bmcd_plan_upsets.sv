// Plan upsets in the stored banks

typedef enum int {
  ENTRY_CLEAN,
  ENTRY_CORRECTED,
  ENTRY_UNCORRECTABLE
} bmcd_entry_read_e;

// Hsiao code of a plan word, 32 data bits and 7 check bits
class bmcd_plan_secded;
  static bit [6:0] columns[32];
  static bit ready = 0;

  // Data bit i gets the i-th odd-weight check value with at least three bits set, taken by
  // weight and then by value
  static function void build();
    int found;
    found = 0;
    for (int weight = 3; weight <= 7; weight += 2) begin
      for (int value = 0; value < 128; value++) begin
        if ($countones(value) == weight && found < 32) begin
          columns[found] = 7'(value);
          found++;
        end
      end
    end
    ready = 1;
  endfunction

  static function bit [6:0] check_bits(bit [31:0] data);
    bit [6:0] check;
    if (!ready) build();
    check = '0;
    for (int i = 0; i < 32; i++) if (data[i]) check ^= columns[i];
    return check;
  endfunction

  // A zero syndrome reads clean, one check bit or one data column is corrected, and anything
  // else is uncorrectable with the raw data bits
  static function bmcd_entry_read_e decode(bit [31:0] data, bit [6:0] check,
                                           output bit [31:0] word);
    bit [6:0] syndrome;
    syndrome = check ^ check_bits(data);
    word = data;
    if (syndrome == 0) return ENTRY_CLEAN;
    if ($countones(syndrome) == 1) return ENTRY_CORRECTED;
    for (int i = 0; i < 32; i++) begin
      if (syndrome == columns[i]) begin
        word = data ^ (32'h1 << i);
        return ENTRY_CORRECTED;
      end
    end
    return ENTRY_UNCORRECTABLE;
  endfunction

  // Read of a stored entry whose codeword has the masks inverted
  static function bmcd_entry_read_e upset(bit [31:0] stored, bit [31:0] data_mask,
                                          bit [6:0] check_mask, output bit [31:0] word);
    return decode(stored ^ data_mask, check_bits(stored) ^ check_mask, word);
  endfunction
endclass

// An upset made through PLAN_UPSET, or an APB write that stores the entry afresh
class bmcd_upset_event;
  int epoch;
  int bank;
  int address;
  bit write;
  bit [31:0] data_mask;
  bit [6:0] check_mask;
  // Setup edge and completing edge of the APB transfer
  longint first_edge;
  longint last_edge;
endclass

// An entry that issue read with an uncorrectable error, or with data bits other than those
// written, as the scoreboard keys it
class bmcd_plan_error_notice;
  bit uncorrectable;
  int epoch;
  int frame_number;
  int time_slot;
  int slot;
  bit [31:0] word;
  longint read_edge;
endclass

// Stored codewords of both physical banks as the upsets leave them, read by the model's issue
class bmcd_plan_upsets;
  bmcd_upset_event events[$];
  // Issue reads that decoded as corrected or uncorrectable, by edge
  longint corrected_reads[$];
  longint uncorrectable_reads[$];
  // PLAN_ERROR_ADDRESS value of every uncorrectable issue read
  int error_addresses[$];
  int errors;

  function new();
    errors = 0;
  endfunction

  function void flip(int epoch, int bank, int address, bit [31:0] data_mask, bit [6:0] check_mask,
                     longint first_edge, longint last_edge);
    bmcd_upset_event item;
    item = new();
    item.epoch = epoch;
    item.bank = bank;
    item.address = address;
    item.write = 0;
    item.data_mask = data_mask;
    item.check_mask = check_mask;
    item.first_edge = first_edge;
    item.last_edge = last_edge;
    events.push_back(item);
    $display("INFO upset of bank %0d entry %0d, masks %08h %02h, edges %0d to %0d", bank, address,
             data_mask, check_mask, first_edge, last_edge);
  endfunction

  // Inverted bits that an entry holds now, as the writes and upsets so far leave it
  function int held(int epoch, int bank, int address);
    bit [31:0] data_mask;
    bit [ 6:0] check_mask;
    data_mask  = '0;
    check_mask = '0;
    foreach (events[i]) begin
      if (events[i].epoch != epoch || events[i].bank != bank || events[i].address != address)
        continue;
      if (events[i].write) begin
        data_mask  = '0;
        check_mask = '0;
      end else begin
        data_mask ^= events[i].data_mask;
        check_mask ^= events[i].check_mask;
      end
    end
    return $countones(data_mask) + $countones(check_mask);
  endfunction

  function bit any(int epoch);
    foreach (events[i]) if (events[i].epoch == epoch) return 1;
    return 0;
  endfunction

  // A shadow write stores a fresh codeword, which ends the upsets of that entry
  function void written(int epoch, int bank, int address, longint edge_index);
    bmcd_upset_event item;
    if (held(epoch, bank, address) == 0) return;
    item = new();
    item.epoch = epoch;
    item.bank = bank;
    item.address = address;
    item.write = 1;
    item.first_edge = edge_index;
    item.last_edge = edge_index;
    events.push_back(item);
  endfunction

  // Issue read of an entry at an edge. An upset counts for reads after its transfer completes and
  // not for reads before it began; a read in between has no defined outcome.
  function bmcd_entry_read_e read(int epoch, int bank, int address, longint edge_index,
                                  bit [31:0] stored, output bit [31:0] word);
    bit [31:0] data_mask;
    bit [6:0] check_mask;
    int inverted;
    bmcd_entry_read_e outcome;
    data_mask = '0;
    check_mask = '0;
    word = stored;
    foreach (events[i]) begin
      if (events[i].epoch != epoch || events[i].bank != bank || events[i].address != address)
        continue;
      if (events[i].first_edge > edge_index) continue;
      if (events[i].write) begin
        data_mask  = '0;
        check_mask = '0;
      end else if (events[i].last_edge < edge_index) begin
        data_mask ^= events[i].data_mask;
        check_mask ^= events[i].check_mask;
      end else begin
        $display("ERROR: plan upsets: entry %0d read at edge %0d, inside its upset at %0d to %0d",
                 address, edge_index, events[i].first_edge, events[i].last_edge);
        errors++;
      end
    end
    inverted = $countones(data_mask) + $countones(check_mask);
    if (inverted == 0) return ENTRY_CLEAN;
    outcome = bmcd_plan_secded::upset(stored, data_mask, check_mask, word);
    case (outcome)
      ENTRY_CLEAN: return ENTRY_CLEAN;
      ENTRY_CORRECTED: begin
        corrected_reads.push_back(edge_index);
        return ENTRY_CORRECTED;
      end
      default: begin
        uncorrectable_reads.push_back(edge_index);
        error_addresses.push_back((bank << PLAN_UPSET_ENTRY_W) | address);
        return ENTRY_UNCORRECTABLE;
      end
    endcase
  endfunction

  // Take back the issue read of an edge, for a read that the model made ahead of the block
  function void forget(longint edge_index);
    int found[$];
    found = corrected_reads.find_first_index(x) with (x == edge_index);
    if (found.size() > 0) corrected_reads.delete(found[0]);
    found = uncorrectable_reads.find_first_index(x) with (x == edge_index);
    if (found.size() > 0) begin
      uncorrectable_reads.delete(found[0]);
      error_addresses.delete(found[0]);
    end
  endfunction

  // PLAN_ERROR_ADDRESS as the issue reads before an edge leave it, -1 when none was uncorrectable
  function int error_address_before(longint edge_index);
    int value;
    longint latest;
    value  = -1;
    latest = -1;
    foreach (uncorrectable_reads[i])
    if (uncorrectable_reads[i] < edge_index && uncorrectable_reads[i] > latest) begin
      latest = uncorrectable_reads[i];
      value  = error_addresses[i];
    end
    return value;
  endfunction

  static function int count_before(longint edges[$], longint edge_index);
    int count;
    count = 0;
    foreach (edges[i]) if (edges[i] < edge_index) count++;
    return count;
  endfunction

  static function int count_between(longint edges[$], longint from_edge, longint to_edge);
    return count_before(edges, to_edge) - count_before(edges, from_edge);
  endfunction
endclass
