// Reference model, traffic profile and scoreboard of the data buffer testbench.
package tb_dbuf_pkg;

  import jun_pkg::*;

  localparam int LINES = DBUF_LINES_MAX;
  localparam int BYTES = LINE_BYTES;
  localparam int WRITERS = 3;
  localparam int READERS = 3;
  localparam int SN_READER = 1;
  localparam int SLC_READER = 2;
  localparam int FILL_PORT = 2;
  localparam int BANKS = 4;
  localparam int ERROR_SLOTS = WRITERS + BANKS + 1;
  localparam int POISON_SLOT = WRITERS + BANKS;
  localparam int WORDS = WORDS_PER_LINE;
  localparam int CODE_BITS = WORD_W + 1 + secded_check_width(WORD_W + 1);

  // Byte ranks of the specification, lowest precedence first
  localparam int RANK_EMPTY = 0;
  localparam int RANK_FILL = 1;
  localparam int RANK_SNOOP = 2;
  localparam int RANK_OWN = 3;

  typedef struct {
    bit                      valid;
    err_type_e               err_type;
    int                      line;
    bit                      beat;
    bit [WORDS_PER_BEAT-1:0] words;
  } report_t;

  typedef struct {
    longint        due;
    int            line;
    bit            beat;
    dbuf_beat_t    beat_data;
    bit [BE_W-1:0] known;      // bytes whose data is compared
    bit            tag_known;  // tags compared
    bit [BE_W-1:0] memory;     // memory bytes left out of an SN TXDAT read
  } expected_read_t;

  // A backdoor bit flip, by line, beat, word and bit within the stored word
  typedef struct {
    int line;
    bit beat;
    int word;
    int bit_index;
  } flip_t;

  // Everything seen at the ports at one clock edge
  typedef struct {
    longint                  cycle;
    bit                      in_reset;
    bit [WRITERS-1:0]        write_valid;
    dbuf_write_t             write[WRITERS];
    bit                      clear_valid;
    int                      clear_line;
    bit [SF_VICTIM_MAX-1:0]  victim_clear;
    bit [EVICT_MAX-1:0]      evict_clear;
    bit                      parity_poison;
    bit                      poison_valid;
    int                      poison_line;
    bit                      merge_poison_valid;
    int                      merge_poison_line;
    bit [READERS-1:0]        read_taken;
    int                      read_line[READERS];
    bit                      read_beat[READERS];
    bit [READERS-1:0]        response_valid;
    dbuf_beat_t              response[READERS];
    dbuf_beat_t              response_upper;            // beat 1 of an SLC line read
    bit [ERROR_SLOTS-1:0]    error_valid;
    err_type_e               error_type[ERROR_SLOTS];
    int                      error_line[ERROR_SLOTS];
    bit                      error_beat[ERROR_SLOTS];
    bit [WORDS_PER_BEAT-1:0] error_words[ERROR_SLOTS];
    bit [LINES-1:0]          full;
    bit [LINES-1:0]          poisoned;
    int                      flip_count;
    flip_t                   flips[4];
  } cycle_record_t;

  function automatic string report_text(report_t report);
    if (!report.valid) return "none";
    return $sformatf(
        "%s line %0d beat %0d words %b",
        report.err_type.name(),
        report.line,
        report.beat,
        report.words
    );
  endfunction

  function automatic string write_text(dbuf_write_t write);
    return $sformatf(
        "line %0d beat %0d %s check %0b be %h poison %b parity %h data %h",
        write.line,
        write.beat,
        write.source.name(),
        write.check_parity,
        write.byte_enable,
        write.poison,
        write.parity,
        write.data
    );
  endfunction

  // TRAFFIC PROFILE
  // Drawn once a phase, so randomize() stays rare.
  class traffic_profile;
    rand int unsigned rxdat_percent;
    rand int unsigned sn_rxdat_percent;
    rand int unsigned fill_percent;
    rand int unsigned read_percent;
    rand int unsigned clear_percent;
    rand int unsigned snoop_percent;
    rand int unsigned full_enable_percent;
    rand int unsigned poison_percent;
    rand int unsigned parity_error_percent;
    rand int unsigned hot_lines;
    rand bit          one_parity;  // every line even, so two banks take all traffic
    rand bit          paired_beats;  // writers send beat 0 then beat 1 of a line
    bit               one_bank;  // set before randomize(), writes to beat 0 of even lines only

    constraint rates_c {
      rxdat_percent inside {[20 : 100]};
      sn_rxdat_percent inside {[0 : 100]};
      fill_percent inside {[0 : 80]};
      read_percent inside {[10 : 100]};
      clear_percent inside {[0 : 40]};
      snoop_percent inside {[0 : 50]};
      full_enable_percent inside {[10 : 90]};
      poison_percent inside {[0 : 10]};
      parity_error_percent inside {[0 : 10]};
      hot_lines inside {[2 : 16]};
    }

    // Both link writers at full rate into a few lines now and then
    constraint heavy_c {(hot_lines < 4) -> (rxdat_percent > 60);}

    // Both link writers at full rate into one bank, which only the writer ready keeps from
    // overflowing the bank queue
    constraint one_bank_c {
      one_bank -> !paired_beats;
      one_bank -> (rxdat_percent > 90 && sn_rxdat_percent > 90);
    }

    // Two banks at full rate stay within one write a cycle only when the writers alternate beats.
    constraint bank_pressure_c {
      one_parity dist {
        1'b0 := 3,
        1'b1 := 1
      };
      !one_bank && one_parity -> paired_beats;
      one_parity -> (rxdat_percent > 80 && sn_rxdat_percent > 80 && fill_percent > 50);
      // Frequent clears keep fills landing in the two busy banks.
      one_parity -> clear_percent inside {[20 : 40]};
      !one_parity -> clear_percent <= 5;
    }
  endclass

  // REFERENCE MODEL
  // Byte contents, byte rank and word poison of every line, after the rules of the specification,
  // and the bit flips planted in each stored word.
  class dbuf_model;
    int rank[LINES][BYTES];
    byte unsigned data[LINES][BYTES];
    bit unknown[LINES][BYTES];  // uncorrectable bytes carried on as poisoned
    bit poison[LINES][WORDS];  // kept bytes were uncorrectable
    bit byte_poison[LINES][BYTES];  // the source of the byte sent its word poisoned
    // Marks that make a line read as poisoned in every word until cleared. The mark of an aborted
    // SN read stands for memory bytes that never came, and SN TXDAT reads leave memory bytes out,
    // so they do not see it. A merge into a poisoned SLC copy is poisoned for every reader.
    bit aborted[LINES];
    bit merge_marked[LINES];
    bit slc_filled[LINES][2];  // the fill port took a byte of the beat since the clear
    bit [TAG_GRANULES*TAG_W-1:0] tag[LINES][2];  // of the last own-data beat
    bit [TAG_GRANULES-1:0] tag_update[LINES][2];
    bit tag_known[LINES][2];  // an own-data beat was written since the clear
    bit [CODE_BITS-1:0] flips[LINES][WORDS];

    // Poison kept per word instead, where a write that replaces every byte held in a word sets it
    // from its own poison and any other write adds its poison. The merges where this differs from
    // the byte rule are counted, because they are why the buffer keeps poison per byte.
    bit word_rule_poison[LINES][WORDS];
    int word_rule_misses;
    int drops_over_held;  // dropped beats with an enabled byte over a byte the line holds

    function new();
      reset();
      foreach (flips[line, word]) flips[line][word] = '0;
    endfunction

    // Flips stay in the RAM over a reset, but no stored byte is used again before the row is
    // rewritten whole, so they are forgotten.
    function void reset();
      foreach (rank[line, lane]) begin
        rank[line][lane] = RANK_EMPTY;
        data[line][lane] = 8'h00;
        unknown[line][lane] = 1'b0;
        byte_poison[line][lane] = 1'b0;
      end
      foreach (poison[line, word]) begin
        poison[line][word] = 1'b0;
        word_rule_poison[line][word] = 1'b0;
        flips[line][word]  = '0;
      end
      foreach (aborted[line]) begin
        aborted[line] = 1'b0;
        merge_marked[line] = 1'b0;
      end
      foreach (slc_filled[line, beat]) begin
        slc_filled[line][beat] = 1'b0;
        tag_known[line][beat]  = 1'b0;
      end
    endfunction

    function void clear(int line);
      for (int lane = 0; lane < BYTES; lane++) begin
        rank[line][lane] = RANK_EMPTY;
        data[line][lane] = 8'h00;
        unknown[line][lane] = 1'b0;
        byte_poison[line][lane] = 1'b0;
      end
      for (int word = 0; word < WORDS; word++) begin
        poison[line][word] = 1'b0;
        word_rule_poison[line][word] = 1'b0;
      end
      aborted[line] = 1'b0;
      merge_marked[line] = 1'b0;
      for (int beat = 0; beat < 2; beat++) begin
        slc_filled[line][beat] = 1'b0;
        tag_known[line][beat]  = 1'b0;
      end
    endfunction

    // A FILL byte is memory data unless the fill port took a byte of its beat since the clear
    function bit memory_byte(int line, bit beat, int lane);
      return rank[line][beat*BE_W+lane] == RANK_FILL && !slc_filled[line][beat];
    endfunction

    static function int rank_of(dbuf_src_e source);
      case (source)
        DBUF_SRC_OWN: return RANK_OWN;
        DBUF_SRC_SNOOP: return RANK_SNOOP;
        DBUF_SRC_DROP: return RANK_EMPTY;
        default: return RANK_FILL;
      endcase
    endfunction

    function int flip_count(int line, int word);
      return $countones(flips[line][word]);
    endfunction

    function bit [WORDS_PER_BEAT-1:0] parity_words(dbuf_write_t write);
      bit [WORDS_PER_BEAT-1:0] words = '0;
      if (!write.check_parity) return '0;
      for (int lane = 0; lane < BE_W; lane++) begin
        if (write.byte_enable[lane] && (write.parity[lane] != ^write.data[8*lane+:8])) begin
          words[lane/8] = 1'b1;
        end
      end
      return words;
    endfunction

    // Error report of the checked words of one beat, uncorrectable words first
    function report_t check_words(int line, bit beat, bit [WORDS_PER_BEAT-1:0] checked);
      report_t report;
      bit [WORDS_PER_BEAT-1:0] single = '0;
      bit [WORDS_PER_BEAT-1:0] double = '0;
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        int count = flip_count(line, beat * WORDS_PER_BEAT + word);
        if (checked[word] && count == 1) single[word] = 1'b1;
        if (checked[word] && count == 2) double[word] = 1'b1;
      end
      report.valid = (single | double) != '0;
      report.err_type = (double != '0) ? ERR_DBUF_UE : ERR_DBUF_CE;
      report.line = line;
      report.beat = beat;
      report.words = (double != '0) ? double : single;
      return report;
    endfunction

    // Apply one writer beat. Returns the report of the read-modify-write, if it reads.
    function report_t write(dbuf_write_t beat_in, bit parity_poison, int port);
      int line = beat_in.line;
      int beat = beat_in.beat;
      int new_rank = rank_of(beat_in.source);
      bit [WORDS_PER_BEAT-1:0] bad_words = parity_poison ? parity_words(beat_in) : '0;
      bit [BE_W-1:0] take = '0;
      bit [BE_W-1:0] keep = '0;
      bit [WORDS_PER_BEAT-1:0] taken_words = '0;
      bit [WORDS_PER_BEAT-1:0] kept_words = '0;
      report_t report;

      report.valid = 1'b0;

      // Tracker lines keep the tags of every own-data beat, whatever bytes it enables
      if (beat_in.source == DBUF_SRC_OWN && line < TRACKER_MAX) begin
        tag[line][beat] = beat_in.tag;
        tag_update[line][beat] = beat_in.tag_update;
        tag_known[line][beat] = 1'b1;
      end

      for (int lane = 0; lane < BE_W; lane++) begin
        int index = beat * BE_W + lane;
        if (beat_in.byte_enable[lane] && new_rank != RANK_EMPTY && new_rank >= rank[line][index])
          take[lane] = 1'b1;
        else if (rank[line][index] != RANK_EMPTY) keep[lane] = 1'b1;
        if (take[lane]) taken_words[lane/8] = 1'b1;
        if (keep[lane]) kept_words[lane/8] = 1'b1;
      end
      if (new_rank == RANK_EMPTY && (beat_in.byte_enable & keep) != '0) drops_over_held++;
      if (take == '0) return report;
      if (port == FILL_PORT) slc_filled[line][beat] = 1'b1;

      if (keep != '0) report = check_words(line, beat, kept_words);

      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        int index = beat * WORDS_PER_BEAT + word;
        bit uncorrectable = flip_count(line, index) == 2;
        bit new_poison = beat_in.poison[word] || bad_words[word];
        bit byte_rule = 1'b0;
        poison[line][index] = kept_words[word] && (poison[line][index] || uncorrectable);
        for (int lane = word * 8; lane < word * 8 + 8; lane++) begin
          int byte_index = beat * BE_W + lane;
          if (take[lane]) begin
            rank[line][byte_index] = new_rank;
            data[line][byte_index] = beat_in.data[8*lane+:8];
            unknown[line][byte_index] = 1'b0;
            byte_poison[line][byte_index] = new_poison;
          end else if (keep[lane] && uncorrectable) begin
            unknown[line][byte_index] = 1'b1;
          end
          if (rank[line][byte_index] != RANK_EMPTY) byte_rule |= byte_poison[line][byte_index];
        end

        // Word rule
        if (taken_words[word]) begin
          word_rule_poison[line][index] = new_poison ||
              (kept_words[word] && word_rule_poison[line][index]);
          if (word_rule_poison[line][index] != byte_rule) word_rule_misses++;
        end
      end

      // The whole row is written back with fresh check bits.
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        flips[line][beat*WORDS_PER_BEAT+word] = '0;
      end
      return report;
    endfunction

    // SN TXDAT (down) reads leave out memory bytes, with their poison, and carry the requester's
    // tags. The other readers get every byte present and zero tags.
    function expected_read_t read(int line, bit beat, bit down, output report_t report);
      expected_read_t expected;
      bit [WORDS_PER_BEAT-1:0] present_words = '0;
      bit [WORDS_PER_BEAT-1:0] enabled_words = '0;
      bit marked = merge_marked[line] || (!down && aborted[line]);

      expected.line = line;
      expected.beat = beat;
      expected.beat_data = '0;
      expected.known = '0;
      expected.memory = '0;
      expected.tag_known = 1'b1;
      for (int lane = 0; lane < BE_W; lane++) begin
        if (rank[line][beat*BE_W+lane] != RANK_EMPTY) present_words[lane/8] = 1'b1;
        if (down) expected.memory[lane] = memory_byte(line, beat, lane);
        if (rank[line][beat*BE_W+lane] != RANK_EMPTY && !expected.memory[lane])
          enabled_words[lane/8] = 1'b1;
      end
      if (down) begin
        expected.tag_known = line >= TRACKER_MAX || tag_known[line][beat];
        if (line < TRACKER_MAX && tag_known[line][beat]) begin
          expected.beat_data.tag = tag[line][beat];
          expected.beat_data.tag_update = tag_update[line][beat];
        end
      end
      report = check_words(line, beat, present_words);
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        int index = beat * WORDS_PER_BEAT + word;
        bit uncorrectable = flip_count(line, index) == 2;
        bit supplied_poison = 1'b0;
        for (int lane = word * 8; lane < word * 8 + 8; lane++) begin
          if (rank[line][beat*BE_W+lane] != RANK_EMPTY && byte_poison[line][beat*BE_W+lane] &&
              !expected.memory[lane])
            supplied_poison = 1'b1;
        end
        expected.beat_data.poison[word] = marked || (present_words[word] &&
            (poison[line][index] || uncorrectable || supplied_poison));
        if (down) expected.beat_data.poison[word] &= enabled_words[word];
        for (int lane = word * 8; lane < word * 8 + 8; lane++) begin
          int byte_index = beat * BE_W + lane;
          bit present = rank[line][byte_index] != RANK_EMPTY;
          expected.beat_data.byte_enable[lane] = present && !expected.memory[lane];
          // The data of a byte left out of the write is not compared
          expected.known[lane] = !present || (!unknown[line][byte_index] && !uncorrectable &&
              !expected.memory[lane]);
          expected.beat_data.data[8*lane+:8] = present ? data[line][byte_index] : 8'h00;
        end
      end
      expected.beat_data.parity = byte_parity(expected.beat_data.data);
      return expected;
    endfunction

    function bit poisoned(int line);
      if (aborted[line] || merge_marked[line]) return 1'b1;
      for (int lane = 0; lane < BYTES; lane++) begin
        if (byte_poison[line][lane]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Full counts memory bytes out
    function bit full(int line);
      for (int lane = 0; lane < BYTES; lane++) begin
        if (rank[line][lane] == RANK_EMPTY || memory_byte(line, lane / BE_W, lane % BE_W))
          return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit beat_present(int line, bit beat);
      for (int lane = 0; lane < BE_W; lane++) begin
        if (rank[line][beat*BE_W+lane] != RANK_EMPTY) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void flip(flip_t planted);
      flips[planted.line][planted.beat*WORDS_PER_BEAT+planted.word][planted.bit_index] ^= 1'b1;
    endfunction
  endclass

  // SCOREBOARD
  // Writes presented at one edge are visible to readers taken two edges later, which is when the
  // model applies them.
  class dbuf_scoreboard;
    dbuf_model model;
    bit line_read;  // the SLC reader takes both beats of a line a request
    expected_read_t expected_reads[READERS][$];
    expected_read_t expected_upper[$];  // beat 1 of each SLC line read
    report_t expected_reports[ERROR_SLOTS][$];
    cycle_record_t delayed[$];
    int checks;
    int failures;
    int reports_seen;
    int responses_seen;
    int down_partial_reads;  // SN TXDAT reads that left out memory bytes and kept others
    int down_tag_reads;  // SN TXDAT reads whose tags were compared, not all zero
    // SN TXDAT reads with an enabled byte of a marked line, by mark, and those marked at the edge
    // the read was taken
    int down_marked_reads[2];
    int down_marked_bypass[2];
    longint last_cycle;

    function new(bit line_read);
      model = new();
      this.line_read = line_read;
    endfunction

    function void fail(string text);
      failures++;
      $error("%s", text);
    endfunction

    function void drop_pending();
      foreach (expected_reads[reader]) expected_reads[reader].delete();
      expected_upper.delete();
      foreach (expected_reports[slot]) expected_reports[slot].delete();
      delayed.delete();
    endfunction

    // Parity poisons by the policy of the cycle after the write, when the merge takes place.
    function void apply_writes(cycle_record_t record, bit parity_poison);
      if (record.clear_valid) model.clear(record.clear_line);
      for (int k = 0; k < SF_VICTIM_MAX; k++) begin
        if (record.victim_clear[k]) model.clear(DBUF_SF_VICTIM_BASE + k);
      end
      for (int k = 0; k < EVICT_MAX; k++) begin
        if (record.evict_clear[k]) model.clear(DBUF_EVICT_BASE + k);
      end
      for (int port = 0; port < WRITERS; port++) begin
        if (record.write_valid[port]) begin
          report_t parity_report;
          report_t ecc_report;
          dbuf_write_t write = record.write[port];
          int bank = 2 * write.beat + (write.line % 2);

          parity_report.valid = model.parity_words(write) != '0;
          parity_report.err_type = ERR_PARITY;
          parity_report.line = write.line;
          parity_report.beat = write.beat;
          parity_report.words = model.parity_words(write);
          if (parity_report.valid) expected_reports[port].push_back(parity_report);

          // Poison of an RN's own data on the RXDAT port, in words with an enabled byte
          if (port == 0 && write.source inside {DBUF_SRC_OWN, DBUF_SRC_DROP}) begin
            report_t poison_report;
            poison_report.err_type = ERR_POISON;
            poison_report.line = write.line;
            poison_report.beat = write.beat;
            poison_report.words = '0;
            for (int word = 0; word < WORDS_PER_BEAT; word++) begin
              poison_report.words[word] = write.poison[word] && (write.byte_enable[8*word+:8] != '0);
            end
            poison_report.valid = poison_report.words != '0;
            if (poison_report.valid) expected_reports[POISON_SLOT].push_back(poison_report);
          end

          ecc_report = model.write(write, parity_poison, port);
          if (ecc_report.valid) expected_reports[WRITERS+bank].push_back(ecc_report);
        end
      end
    endfunction

    function void count_marked_read(cycle_record_t record, int line);
      if (model.aborted[line]) begin
        down_marked_reads[0]++;
        if (record.poison_valid && record.poison_line == line) down_marked_bypass[0]++;
      end
      if (model.merge_marked[line]) begin
        down_marked_reads[1]++;
        if (record.merge_poison_valid && record.merge_poison_line == line) down_marked_bypass[1]++;
      end
    endfunction

    function void check_response(int reader, cycle_record_t record);
      dbuf_beat_t seen = record.response[reader];

      if (expected_reads[reader].size() == 0 || expected_reads[reader][0].due != record.cycle) begin
        fail($sformatf(
             "cycle %0d reader %0d: unexpected response, seen be %h data %h",
             record.cycle,
             reader,
             seen.byte_enable,
             seen.data
             ));
        return;
      end
      compare_beat(reader, record.cycle, expected_reads[reader].pop_front(), seen);
      if (reader == SLC_READER && line_read)
        compare_beat(reader, record.cycle, expected_upper.pop_front(), record.response_upper);
    endfunction

    function void compare_beat(int reader, longint cycle, expected_read_t expected,
                               dbuf_beat_t seen);
      bit mismatch;
      checks++;
      responses_seen++;
      mismatch = (seen.byte_enable != expected.beat_data.byte_enable) ||
          (seen.poison != expected.beat_data.poison) || (seen.parity != byte_parity(seen.data));
      if (expected.tag_known && (seen.tag != expected.beat_data.tag ||
                                 seen.tag_update != expected.beat_data.tag_update)) begin
        mismatch = 1'b1;
      end
      if (reader == SN_READER && expected.memory != '0 && expected.beat_data.byte_enable != '0) begin
        down_partial_reads++;
      end
      if (reader == SN_READER && expected.tag_known && expected.beat_data.tag != '0) begin
        down_tag_reads++;
      end
      for (int lane = 0; lane < BE_W; lane++) begin
        if (expected.known[lane] && seen.data[8*lane+:8] != expected.beat_data.data[8*lane+:8]) begin
          mismatch = 1'b1;
        end
      end
      if (mismatch) begin
        fail($sformatf(
             {
               "cycle %0d reader %0d line %0d beat %0d:\n",
               "  expected be %h poison %b tag %h/%b data %h (compared bytes %h)\n",
               "  seen     be %h poison %b tag %h/%b data %h parity %h"
             },
             cycle,
             reader,
             expected.line,
             expected.beat,
             expected.beat_data.byte_enable,
             expected.beat_data.poison,
             expected.beat_data.tag,
             expected.beat_data.tag_update,
             expected.beat_data.data,
             expected.known,
             seen.byte_enable,
             seen.poison,
             seen.tag,
             seen.tag_update,
             seen.data,
             seen.parity
             ));
      end
    endfunction

    function void check_report(int slot, cycle_record_t record);
      report_t seen;
      report_t expected;

      seen.valid = 1'b1;
      seen.err_type = record.error_type[slot];
      seen.line = record.error_line[slot];
      seen.beat = record.error_beat[slot];
      seen.words = record.error_words[slot];
      reports_seen++;
      if (expected_reports[slot].size() == 0) begin
        fail($sformatf(
             "cycle %0d error slot %0d: unexpected report %s", record.cycle, slot, report_text(seen)
             ));
        return;
      end
      expected = expected_reports[slot].pop_front();
      checks++;
      if (seen != expected) begin
        fail($sformatf(
             "cycle %0d error slot %0d: expected %s, seen %s",
             record.cycle,
             slot,
             report_text(
                 expected
             ),
             report_text(
                 seen
             )
             ));
      end
    endfunction

    function void step(cycle_record_t record);
      last_cycle = record.cycle;
      if (record.in_reset) begin
        model.reset();
        drop_pending();
        return;
      end

      // Flips planted since the last edge are seen by the reads taken at this one.
      for (int index = 0; index < record.flip_count; index++) model.flip(record.flips[index]);

      // Writes of two edges ago become visible. A line marked poisoned reads so at once. The
      // merge takes the poison policy of the edge after the write, read only once the write is
      // off the queue, because the order in which call arguments are evaluated is not defined.
      delayed.push_back(record);
      if (delayed.size() > 2) begin
        cycle_record_t oldest;
        oldest = delayed.pop_front();
        apply_writes(oldest, delayed[0].parity_poison);
      end

      for (int line = 0; line < LINES; line++) begin
        if (record.full[line] != model.full(line)) begin
          fail($sformatf(
               "cycle %0d line %0d: full expected %0b, seen %0b",
               record.cycle,
               line,
               model.full(
                   line
               ),
               record.full[line]
               ));
        end
        if (record.poisoned[line] != model.poisoned(line)) begin
          fail($sformatf(
               "cycle %0d line %0d: poisoned expected %0b, seen %0b",
               record.cycle,
               line,
               model.poisoned(
                   line
               ),
               record.poisoned[line]
               ));
        end
      end
      checks++;
      if (record.poison_valid) model.aborted[record.poison_line] = 1'b1;
      if (record.merge_poison_valid) model.merge_marked[record.merge_poison_line] = 1'b1;

      for (int reader = 0; reader < READERS; reader++) begin
        if (record.read_taken[reader]) begin
          report_t report;
          expected_read_t expected = model.read(
              record.read_line[reader], record.read_beat[reader], reader == SN_READER, report
          );
          int bank = 2 * int'(record.read_beat[reader]) + (record.read_line[reader] % 2);
          expected.due = record.cycle + 2;
          expected_reads[reader].push_back(expected);
          if (reader == SN_READER && expected.beat_data.byte_enable != '0) begin
            count_marked_read(record, record.read_line[reader]);
          end
          if (report.valid) expected_reports[WRITERS+bank].push_back(report);

          // Beat 1 of a line read, from the other pair of banks
          if (reader == SLC_READER && line_read) begin
            expected = model.read(record.read_line[reader], 1'b1, 1'b0, report);
            bank = 2 + (record.read_line[reader] % 2);
            expected.due = record.cycle + 2;
            expected_upper.push_back(expected);
            if (report.valid) expected_reports[WRITERS+bank].push_back(report);
          end
        end
      end

      for (int reader = 0; reader < READERS; reader++) begin
        if (record.response_valid[reader]) check_response(reader, record);
        if (expected_reads[reader].size() != 0 && expected_reads[reader][0].due < record.cycle) begin
          fail($sformatf(
               "cycle %0d reader %0d: no response for line %0d beat %0d",
               record.cycle,
               reader,
               expected_reads[reader][0].line,
               expected_reads[reader][0].beat
               ));
          void'(expected_reads[reader].pop_front());
          if (reader == SLC_READER && line_read) void'(expected_upper.pop_front());
        end
      end

      for (int slot = 0; slot < ERROR_SLOTS; slot++) begin
        if (record.error_valid[slot]) check_report(slot, record);
      end

    endfunction

    function void final_check();
      while (delayed.size() != 0) apply_writes(delayed.pop_front(), 1'b1);
      foreach (expected_reports[slot, index]) begin
        fail($sformatf(
             "error slot %0d: expected %s, never seen",
             slot,
             report_text(
                 expected_reports[slot][index]
             )
             ));
      end
      foreach (expected_reads[reader, index]) begin
        fail($sformatf(
             "reader %0d: response for line %0d beat %0d due at cycle %0d never seen, last cycle %0d",
             reader,
             expected_reads[reader][index].line,
             expected_reads[reader][index].beat,
             expected_reads[reader][index].due,
             last_cycle
             ));
      end
    endfunction
  endclass

endpackage
