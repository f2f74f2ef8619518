// Faulty array behind the testbench RAM wrapper, and the registry of every wrapper instance
package lb_mbist_fault_pkg;
  import lb_mbist_pkg::*;

  typedef logic [MAX_MACRO_W-1:0] word_t;

  typedef enum int {
    FAULT_STUCK,
    FAULT_TRANSITION,
    FAULT_CF_INV,
    FAULT_CF_ID,
    FAULT_CF_STATE,
    FAULT_AF_ALIAS,
    FAULT_AF_EXTRA,
    FAULT_STUCK_IO,
    FAULT_ROW,
    FAULT_RETENTION
  } fault_kind_e;

  // Fields by kind:
  //   STUCK       cell (word, column) holds value
  //   TRANSITION  cell (word, column) cannot rise (rising = 1) or fall (rising = 0)
  //   CF_INV      a rising or falling aggressor (word, column) inverts the victim
  //   CF_ID       a rising or falling aggressor sets the victim to value
  //   CF_STATE    while the aggressor holds state, the victim holds value
  //   AF_ALIAS    address word reaches the cells of victim_word instead of its own
  //   AF_EXTRA    a write to address word also writes victim_word
  //   STUCK_IO    column holds value in every word
  //   ROW         words word to word + span - 1 hold value in every column
  //   RETENTION   cell (word, column) falls to value hold cycles after its last write
  typedef struct {
    fault_kind_e     kind;
    int unsigned     word;
    int unsigned     column;
    bit              value;
    bit              rising;
    bit              state;
    int unsigned     victim_word;
    int unsigned     victim_column;
    int unsigned     span;
    longint unsigned hold;
    longint unsigned from;
  } fault_t;

  // One access at the wrapper pins, in the cycle in which ce was high
  typedef struct {
    longint unsigned cycle;
    bit              write;
    int unsigned     addr;
    word_t           wdata;
    word_t           rdata;
  } access_t;

  // Cycle number of the testbench clock, set before every rising edge
  longint unsigned cycle;

  function automatic fault_t new_fault(fault_kind_e kind);
    fault_t fault;
    fault = '{kind: kind, default: 0};
    return fault;
  endfunction

  function automatic string describe(fault_t fault);
    case (fault.kind)
      FAULT_STUCK: return $sformatf("stuck-at-%0d cell %0d.%0d", fault.value, fault.word, fault.column);
      FAULT_TRANSITION:
      return $sformatf("%s transition cell %0d.%0d", fault.rising ? "rising" : "falling", fault.word,
                       fault.column);
      FAULT_CF_INV:
      return $sformatf("inversion coupling %0d.%0d %s -> %0d.%0d", fault.word, fault.column,
                       fault.rising ? "up" : "down", fault.victim_word, fault.victim_column);
      FAULT_CF_ID:
      return $sformatf("idempotent coupling %0d.%0d %s -> %0d.%0d = %0d", fault.word, fault.column,
                       fault.rising ? "up" : "down", fault.victim_word, fault.victim_column,
                       fault.value);
      FAULT_CF_STATE:
      return $sformatf("state coupling %0d.%0d = %0d -> %0d.%0d = %0d", fault.word, fault.column,
                       fault.state, fault.victim_word, fault.victim_column, fault.value);
      FAULT_AF_ALIAS: return $sformatf("address %0d reaches word %0d", fault.word, fault.victim_word);
      FAULT_AF_EXTRA: return $sformatf("address %0d also writes word %0d", fault.word, fault.victim_word);
      FAULT_STUCK_IO: return $sformatf("column %0d stuck-at-%0d", fault.column, fault.value);
      FAULT_ROW:
      return $sformatf("words %0d to %0d stuck-at-%0d", fault.word, fault.word + fault.span - 1,
                       fault.value);
      FAULT_RETENTION:
      return $sformatf("cell %0d.%0d falls to %0d after %0d cycles", fault.word, fault.column,
                       fault.value, fault.hold);
      default: return "unknown fault";
    endcase
  endfunction

  class lb_mbist_fault_mem;
    int unsigned     index;
    bit              spare;
    int unsigned     words;
    int unsigned     width;
    word_t           data[];
    longint unsigned written[];
    fault_t          faults[$];
    access_t         accesses[$];
    longint unsigned access_count;

    function new(int unsigned index, bit spare, int unsigned words, int unsigned width);
      this.index = index;
      this.spare = spare;
      this.words = words;
      this.width = width;
      data = new[words > 0 ? words : 1];
      written = new[words > 0 ? words : 1];
      foreach (data[word]) begin
        data[word] = '0;
        written[word] = 0;
      end
      access_count = 0;
    endfunction

    function lb_mbist_fault_mem copy();
      lb_mbist_fault_mem other;
      other = new(index, spare, words, width);
      other.data = data;
      other.written = written;
      other.faults = faults;
      return other;
    endfunction

    function word_t mask();
      return width >= MAX_MACRO_W ? '1 : (word_t'(1) << width) - 1;
    endfunction

    function void fill_random();
      foreach (data[word]) data[word] = word_t'({$urandom(), $urandom(), $urandom()}) & mask();
    endfunction

    function void fill(word_t value);
      foreach (data[word]) data[word] = value & mask();
    endfunction

    function void add(fault_t fault);
      faults.push_back(fault);
    endfunction

    function void clear_faults();
      faults.delete();
    endfunction

    function bit active(fault_t fault, longint unsigned now);
      return now >= fault.from;
    endfunction

    // Cells that hold a fixed value override every write and coupling effect
    function word_t pin(int unsigned word, word_t value, longint unsigned now);
      foreach (faults[i]) begin
        if (!active(faults[i], now)) continue;
        case (faults[i].kind)
          FAULT_STUCK: if (faults[i].word == word) value[faults[i].column] = faults[i].value;
          FAULT_STUCK_IO: value[faults[i].column] = faults[i].value;
          FAULT_ROW:
          if (word >= faults[i].word && word < faults[i].word + faults[i].span) begin
            value = faults[i].value ? mask() : '0;
          end
          default: ;
        endcase
      end
      return value & mask();
    endfunction

    function void decay(int unsigned word, longint unsigned now);
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_RETENTION && active(faults[i], now) && faults[i].word == word &&
            now - written[word] >= faults[i].hold) begin
          data[word][faults[i].column] = faults[i].value;
        end
      end
    endfunction

    function void force_states(longint unsigned now);
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_CF_STATE && active(faults[i], now) &&
            data[faults[i].word][faults[i].column] == faults[i].state) begin
          data[faults[i].victim_word][faults[i].victim_column] = faults[i].value;
          data[faults[i].victim_word] = pin(faults[i].victim_word, data[faults[i].victim_word], now);
        end
      end
    endfunction

    function int unsigned decode(int unsigned addr, longint unsigned now);
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_AF_ALIAS && active(faults[i], now) && faults[i].word == addr) begin
          return faults[i].victim_word;
        end
      end
      return addr;
    endfunction

    function void write_cell(int unsigned word, word_t value, longint unsigned now);
      word_t old_value;
      word_t new_value;
      if (word >= words) return;
      decay(word, now);
      old_value = data[word];
      new_value = value & mask();
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_TRANSITION && active(faults[i], now) && faults[i].word == word &&
            old_value[faults[i].column] != new_value[faults[i].column] &&
            new_value[faults[i].column] == faults[i].rising) begin
          new_value[faults[i].column] = old_value[faults[i].column];
        end
      end
      new_value = pin(word, new_value, now);
      data[word] = new_value;
      written[word] = now;

      // Coupling faults triggered by this write
      foreach (faults[i]) begin
        if ((faults[i].kind == FAULT_CF_INV || faults[i].kind == FAULT_CF_ID) &&
            active(faults[i], now) && faults[i].word == word &&
            old_value[faults[i].column] != new_value[faults[i].column] &&
            new_value[faults[i].column] == faults[i].rising && faults[i].victim_word < words) begin
          if (faults[i].kind == FAULT_CF_INV) begin
            data[faults[i].victim_word][faults[i].victim_column] =
                !data[faults[i].victim_word][faults[i].victim_column];
          end else begin
            data[faults[i].victim_word][faults[i].victim_column] = faults[i].value;
          end
          data[faults[i].victim_word] = pin(faults[i].victim_word, data[faults[i].victim_word], now);
        end
      end
    endfunction

    function void write(int unsigned addr, word_t value, longint unsigned now);
      write_cell(decode(addr, now), value, now);
      foreach (faults[i]) begin
        if (faults[i].kind == FAULT_AF_EXTRA && active(faults[i], now) && faults[i].word == addr) begin
          write_cell(faults[i].victim_word, value, now);
        end
      end
      force_states(now);
    endfunction

    function word_t read(int unsigned addr, longint unsigned now);
      int unsigned word;
      word = decode(addr, now);
      if (word >= words) return '0;
      decay(word, now);
      force_states(now);
      return pin(word, data[word], now);
    endfunction

    // Access from the wrapper pins, logged for the stream checker
    function word_t access(bit write_enable, int unsigned addr, word_t wdata, longint unsigned now);
      access_t entry;
      entry = '{cycle: now, write: write_enable, addr: addr, wdata: wdata & mask(), rdata: '0};
      if (write_enable) write(addr, wdata, now);
      else entry.rdata = read(addr, now);
      accesses.push_back(entry);
      access_count++;
      return entry.rdata;
    endfunction
  endclass

  // Registry of the wrapper instances, keyed by memory index and SPARE
  lb_mbist_fault_mem rams[int unsigned];

  function automatic int unsigned key(int unsigned index, bit spare);
    return 2 * index + int'(spare);
  endfunction

  function automatic lb_mbist_fault_mem attach(int unsigned index, bit spare, int unsigned words,
                                               int unsigned width);
    if (!rams.exists(key(index, spare))) rams[key(index, spare)] = new(index, spare, words, width);
    return rams[key(index, spare)];
  endfunction

  function automatic bit present(int unsigned index, bit spare);
    return rams.exists(key(index, spare));
  endfunction

  function automatic lb_mbist_fault_mem ram(int unsigned index, bit spare);
    if (!rams.exists(key(index, spare))) return null;
    return rams[key(index, spare)];
  endfunction

  function automatic void clear_all_faults();
    foreach (rams[k]) rams[k].clear_faults();
  endfunction

endpackage
