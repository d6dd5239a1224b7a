// Plan upsets in the stored banks

typedef enum int {
  ENTRY_CLEAN,
  ENTRY_CORRECTED,
  ENTRY_UNCORRECTABLE
} bmcd_entry_read_e;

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

// An entry that issue read with an uncorrectable error, as the scoreboard keys it
class bmcd_plan_error_notice;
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
  // Issue reads that found one or two inverted bits, by edge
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
    case (inverted)
      0: return ENTRY_CLEAN;
      1: begin
        corrected_reads.push_back(edge_index);
        return ENTRY_CORRECTED;
      end
      2: begin
        uncorrectable_reads.push_back(edge_index);
        error_addresses.push_back((bank << PLAN_UPSET_ENTRY_W) | address);
        word = stored ^ data_mask;
        return ENTRY_UNCORRECTABLE;
      end
      default:
      $fatal(1, "plan upsets: %0d inverted bits in entry %0d are not modelled", inverted, address);
    endcase
    return ENTRY_CLEAN;
  endfunction

  // PLAN_ERROR_ADDRESS as the issue reads before an edge leave it, -1 when none was uncorrectable
  function int error_address_before(longint edge_index);
    int value;
    value = -1;
    foreach (uncorrectable_reads[i])
    if (uncorrectable_reads[i] < edge_index) value = error_addresses[i];
    return value;
  endfunction

  static function int count_before(longint edges[$], longint edge_index);
    int count;
    count = 0;
    foreach (edges[i]) if (edges[i] < edge_index) count++;
    return count;
  endfunction
endclass
