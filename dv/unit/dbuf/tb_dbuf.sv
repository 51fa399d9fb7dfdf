// Random testbench of the data buffer against a byte-level reference model.
module tb_dbuf #(
    parameter bit SLC_LINE_READ = 1'b0
);
  import jun_pkg::*;
  import tb_dbuf_pkg::*;

  localparam jun_cfg_t CFG = JUN_CFG_DEFAULT;
  localparam longint TRAFFIC_CYCLES = 12_000;
  localparam longint CYCLE_LIMIT = 20_000;
  localparam int PHASE_CYCLES = 800;
  localparam int QUIET_CYCLES = 16;
  localparam int FLIP_INTERVAL = 150;
  localparam int READ_WAIT_LIMIT = 200;
  localparam int DRAIN_CYCLES = 40;
  localparam int SWEEP_TAIL_CYCLES = 8;
  localparam int ONE_BANK_PHASE = 1;
  localparam int BANK_ROWS = LINES / 2;
  localparam int WRITE_NEAR_CYCLES = 4;
  localparam int MARK_ROUNDS = 8;
  localparam int MARK_ROUND_CYCLES = 20;
  localparam int MARK_LINE = 5;

  typedef enum int {
    MODE_TRAFFIC,
    MODE_QUIET,
    MODE_RESET,
    MODE_DRAIN,
    MODE_SWEEP,
    MODE_MARKS
  } mode_e;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic rxdat_valid = 1'b0;
  logic rxdat_ready;
  dbuf_write_t rxdat_write = '0;
  logic sn_rxdat_valid = 1'b0;
  logic sn_rxdat_ready;
  dbuf_write_t sn_rxdat_write = '0;
  logic slc_fill_valid = 1'b0;
  logic slc_fill_ready;
  dbuf_write_t slc_fill_write = '0;
  logic line_clear_valid = 1'b0;
  logic [DBUF_LINE_W-1:0] line_clear_line = '0;
  logic [SF_VICTIM_MAX-1:0] victim_clear = '0;
  logic [EVICT_MAX-1:0] evict_clear = '0;
  logic parity_poison = 1'b1;
  logic poison_line_valid = 1'b0;
  logic [DBUF_LINE_W-1:0] poison_line = '0;
  logic merge_poison_valid = 1'b0;
  logic [DBUF_LINE_W-1:0] merge_poison_line = '0;

  logic [READERS-1:0] req_valid = '0;
  logic [READERS-1:0] req_ready;
  logic [DBUF_LINE_W-1:0] req_line[READERS] = '{default: '0};
  logic [READERS-1:0] req_beat = '0;
  logic [READERS-1:0] rsp_valid;
  dbuf_beat_t rsp[READERS];
  dbuf_beat_t rsp_upper;

  logic [LINES-1:0] full;
  logic [LINES-1:0] poisoned;
  logic [ERROR_SLOTS-1:0] error_valid;
  err_type_e [ERROR_SLOTS-1:0] error_type;
  logic [ERROR_SLOTS-1:0][DBUF_LINE_W-1:0] error_line;
  logic [ERROR_SLOTS-1:0] error_beat;
  logic [ERROR_SLOTS-1:0][WORDS_PER_BEAT-1:0] error_words;
  logic [ERROR_SLOTS-1:0][7:0] error_syndrome;

  jun_dbuf #(
      .CFG(CFG),
      .SLC_LINE_READ(SLC_LINE_READ)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .rxdat_valid       (rxdat_valid),
      .rxdat_ready       (rxdat_ready),
      .rxdat_write       (rxdat_write),
      .sn_rxdat_valid    (sn_rxdat_valid),
      .sn_rxdat_ready    (sn_rxdat_ready),
      .sn_rxdat_write    (sn_rxdat_write),
      .slc_fill_valid    (slc_fill_valid),
      .slc_fill_ready    (slc_fill_ready),
      .slc_fill_write    (slc_fill_write),
      .line_clear_valid  (line_clear_valid),
      .line_clear_line   (line_clear_line),
      .victim_clear      (victim_clear),
      .evict_clear       (evict_clear),
      .parity_poison     (parity_poison),
      .poison_line_valid (poison_line_valid),
      .poison_line       (poison_line),
      .merge_poison_valid(merge_poison_valid),
      .merge_poison_line (merge_poison_line),
      .txdat_req_valid   (req_valid[0]),
      .txdat_req_ready   (req_ready[0]),
      .txdat_req_line    (req_line[0]),
      .txdat_req_beat    (req_beat[0]),
      .txdat_rsp_valid   (rsp_valid[0]),
      .txdat_rsp         (rsp[0]),
      // Reader 0 reads single beats here.
      // verilator lint_off PINCONNECTEMPTY
      .txdat_rsp_upper   (),
      // verilator lint_on PINCONNECTEMPTY
      .sn_txdat_req_valid(req_valid[1]),
      .sn_txdat_req_ready(req_ready[1]),
      .sn_txdat_req_line (req_line[1]),
      .sn_txdat_req_beat (req_beat[1]),
      .sn_txdat_rsp_valid(rsp_valid[1]),
      .sn_txdat_rsp      (rsp[1]),
      .slc_req_valid     (req_valid[2]),
      .slc_req_ready     (req_ready[2]),
      .slc_req_line      (req_line[2]),
      .slc_req_beat      (req_beat[2]),
      .slc_rsp_valid     (rsp_valid[2]),
      .slc_rsp           (rsp[2]),
      .slc_rsp_upper     (rsp_upper),
      .full              (full),
      .poisoned          (poisoned),
      .error_valid       (error_valid),
      .error_type        (error_type),
      .error_line        (error_line),
      .error_beat        (error_beat),
      .error_words       (error_words),
      .error_syndrome    (error_syndrome)
  );

  always #5 clk = ~clk;

  // TESTBENCH STATE
  int unsigned seed;
  traffic_profile profile;
  dbuf_scoreboard scoreboard;
  mailbox #(cycle_record_t) records = new();
  int hot[16];
  longint cycle = 0;
  mode_e mode = MODE_RESET;
  int mode_cycles = 4;
  longint reset_at;
  int resets_done = 0;
  int flips_planted = 0;
  int fill_stalls = 0;
  int paired_line[WRITERS] = '{default: 0};
  bit second_beat[WRITERS] = '{default: 1'b0};
  int read_wait[READERS] = '{default: 0};
  bit done = 1'b0;
  int phases = 0;
  int one_bank_phases = 0;
  int writer_stalls = 0;
  int sweep_index = 0;
  int sweep_tail = 0;
  int lines_marked[2] = '{default: 0};
  bit [DBUF_LINE_W-1:0] clear_history[2] = '{default: '1};  // lines cleared at the last two edges
  longint last_write[LINES][2];  // edge of the last write of each line and beat
  int line_reads_near[2] = '{default: 0};  // line reads taken soon after a write of a beat
  int line_read_waits[2] = '{default: 0};  // cycles a line read waited after one
  int mark_step = 0;

  // Link writers pop a beat while the buffer is ready and present it two edges later, as the
  // snoop and SN units do. This is the beat popped at the last edge.
  bit link_popped[2] = '{default: 1'b0};
  dbuf_write_t link_beat[2] = '{default: '0};

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // Victim and eviction lines are cleared by bit vector, sometimes several in one cycle.
  function automatic logic [LINES-1:0] clear_bits(bit quiet, int unsigned count);
    logic [LINES-1:0] bits = '0;
    if (!quiet && chance(profile.clear_percent)) begin
      bits[$urandom_range(count-1, 0)] = 1'b1;
      if (chance(25)) bits[$urandom_range(count-1, 0)] = 1'b1;
    end
    return bits;
  endfunction

  function automatic int pick_line();
    int line = chance(
        85
    ) ? hot[$urandom_range(
        profile.hot_lines-1, 0
    )] : $urandom_range(
        LINES - 1, 0
    );
    return (profile.one_parity || profile.one_bank) ? line & ~1 : line;
  endfunction

  function automatic void new_phase();
    profile.one_bank = (phases == ONE_BANK_PHASE) || chance(20);
    if (!profile.randomize()) $fatal(1, "traffic profile did not randomize");
    phases++;
    if (profile.one_bank) one_bank_phases++;
    foreach (hot[index]) hot[index] = $urandom_range(LINES - 1, 0);
  endfunction

  function automatic dbuf_write_t make_write(int port);
    dbuf_write_t write;
    write.line = DBUF_LINE_W'(pick_line());
    write.beat = profile.one_bank ? 1'b0 : 1'($urandom_range(1, 0));
    if (profile.paired_beats) begin
      if (second_beat[port]) write.line = DBUF_LINE_W'(paired_line[port]);
      write.beat = second_beat[port];
      paired_line[port] = write.line;
    end
    if (port == 0) begin
      write.source = chance(profile.snoop_percent) ? DBUF_SRC_SNOOP : DBUF_SRC_OWN;
      // RN data that its flow drops is checked and logged but never merged
      if (write.source == DBUF_SRC_OWN && chance(10)) write.source = DBUF_SRC_DROP;
    end else begin
      write.source = DBUF_SRC_FILL;
    end
    for (int index = 0; index < DATA_W / 32; index++) write.data[32*index+:32] = $urandom();
    case ($urandom_range(
        3, 0
    ))
      0, 1: write.byte_enable = chance(profile.full_enable_percent) ? '1 : {$urandom(), $urandom()};
      2: begin
        write.byte_enable = '0;
        for (int word = 0; word < WORDS_PER_BEAT; word++) begin
          if (chance(50)) write.byte_enable[8*word+:8] = 8'hff;
        end
      end
      default: write.byte_enable = BE_W'(1) << $urandom_range(BE_W - 1, 0);
    endcase
    for (int word = 0; word < WORDS_PER_BEAT; word++)
    write.poison[word] = chance(profile.poison_percent);
    write.tag = TAG_GRANULES * TAG_W'($urandom());
    write.tag_update = TAG_GRANULES'($urandom());
    write.parity = byte_parity(write.data);
    if (chance(profile.parity_error_percent)) begin
      write.parity[$urandom_range(BE_W-1, 0)] ^= 1'b1;
      if (chance(30)) write.parity[$urandom_range(BE_W-1, 0)] ^= 1'b1;
    end
    write.check_parity = (port < 2) ? chance(95) : chance(10);
    return write;
  endfunction

  function automatic void flip_ram(int bank, int row, int bit_index);
    case (bank)
      0: dut.gen_bank[0].u_bank.u_ram.backdoor_flip(row, bit_index);
      1: dut.gen_bank[1].u_bank.u_ram.backdoor_flip(row, bit_index);
      2: dut.gen_bank[2].u_bank.u_ram.backdoor_flip(row, bit_index);
      default: dut.gen_bank[3].u_bank.u_ram.backdoor_flip(row, bit_index);
    endcase
  endfunction

  // Plant single and double flips in words that hold no flip yet. They are planted at the falling
  // edge, so no RAM read at a rising edge races them, and the next record carries them.
  flip_t planted[4];
  int planted_count = 0;
  bit plant_pending = 1'b0;

  function automatic void plant_flips();
    int wanted = $urandom_range(4, 1);
    planted_count = 0;
    for (int attempt = 0; attempt < 20 && planted_count < wanted; attempt++) begin
      flip_t flip;
      int bits = chance(50) ? 2 : 1;
      int first_bit = $urandom_range(CODE_BITS - 1, 0);
      int second_bit = (first_bit + $urandom_range(CODE_BITS - 1, 1)) % CODE_BITS;
      flip.line = hot[$urandom_range(profile.hot_lines-1, 0)];
      flip.beat = 1'($urandom_range(1, 0));
      flip.word = $urandom_range(WORDS_PER_BEAT - 1, 0);
      if (scoreboard.model.flip_count(
              flip.line, flip.beat * WORDS_PER_BEAT + flip.word
          ) != 0 || planted_count + bits > 4) begin
        continue;
      end
      for (int index = 0; index < planted_count; index++) begin
        if (planted[index].line == flip.line && planted[index].beat == flip.beat &&
            planted[index].word == flip.word) begin
          bits = 0;
        end
      end
      for (int index = 0; index < bits; index++) begin
        flip.bit_index = (index == 0) ? first_bit : second_bit;
        flip_ram(2 * flip.beat + flip.line % 2, flip.line / 2,
                 flip.word * CODE_BITS + flip.bit_index);
        planted[planted_count] = flip;
        planted_count++;
        flips_planted++;
      end
    end
  endfunction

  // MONITOR AND DRIVER
  // Ports are sampled at each edge before this edge's updates, and new stimulus is driven with
  // nonblocking assignments, as a register would.
  always @(posedge clk) begin
    cycle_record_t record;
    bit quiet;
    logic [READERS-1:0] next_valid;
    logic [READERS-1:0] next_beat;

    record.cycle = cycle;
    record.in_reset = !rst_n;
    record.write_valid = {slc_fill_valid && slc_fill_ready, sn_rxdat_valid, rxdat_valid};
    record.write[0] = rxdat_write;
    record.write[1] = sn_rxdat_write;
    record.write[2] = slc_fill_write;
    record.clear_valid = line_clear_valid;
    record.clear_line = line_clear_line;
    record.victim_clear = victim_clear;
    record.evict_clear = evict_clear;
    record.parity_poison = parity_poison;
    record.poison_valid = poison_line_valid;
    record.poison_line = poison_line;
    record.merge_poison_valid = merge_poison_valid;
    record.merge_poison_line = merge_poison_line;
    for (int reader = 0; reader < READERS; reader++) begin
      record.read_taken[reader] = req_valid[reader] && req_ready[reader];
      record.read_line[reader] = req_line[reader];
      record.read_beat[reader] = req_beat[reader];
      record.response_valid[reader] = rsp_valid[reader];
      record.response[reader] = rsp[reader];
    end
    record.response_upper = rsp_upper;
    for (int slot = 0; slot < ERROR_SLOTS; slot++) begin
      record.error_valid[slot] = error_valid[slot];
      record.error_type[slot]  = error_type[slot];
      record.error_line[slot]  = error_line[slot];
      record.error_beat[slot]  = error_beat[slot];
      record.error_words[slot] = error_words[slot];
    end
    record.full = full;
    record.poisoned = poisoned;
    if (slc_fill_valid && !slc_fill_ready && rst_n) fill_stalls++;
    record.flip_count = planted_count;
    for (int index = 0; index < planted_count; index++) record.flips[index] = planted[index];
    planted_count = 0;

    // Mode changes
    mode_cycles--;
    case (mode)
      MODE_TRAFFIC: begin
        if (cycle >= TRAFFIC_CYCLES) begin
          mode = MODE_DRAIN;
          mode_cycles = DRAIN_CYCLES;
        end else if (cycle >= reset_at && resets_done == 0) begin
          mode = MODE_RESET;
          mode_cycles = $urandom_range(5, 2);
          rst_n <= 1'b0;
        end else if (cycle % FLIP_INTERVAL == 0) begin
          mode = MODE_QUIET;
          mode_cycles = QUIET_CYCLES;
        end
        if (cycle % PHASE_CYCLES == 0) new_phase();
      end
      MODE_QUIET: begin
        if (mode_cycles <= 0) begin
          plant_pending = 1'b1;
          mode = MODE_TRAFFIC;
        end
      end
      MODE_RESET: begin
        if (mode_cycles <= 0) begin
          rst_n <= 1'b1;
          mode = MODE_TRAFFIC;
          if (cycle > 10) resets_done++;
        end
      end
      MODE_DRAIN: begin
        if (mode_cycles <= 0) mode = MODE_SWEEP;
      end
      MODE_SWEEP: begin
        if (sweep_index >= 2 * LINES) begin
          sweep_tail++;
          if (sweep_tail > SWEEP_TAIL_CYCLES) mode = MODE_MARKS;
        end
      end
      default: begin
        mark_step++;
        if (mark_step > MARK_ROUNDS * MARK_ROUND_CYCLES + SWEEP_TAIL_CYCLES) done = 1'b1;
      end
    endcase
    quiet = (mode != MODE_TRAFFIC);

    records.put(record);

    // Line reads that meet a recent write of either beat of their line
    if (SLC_LINE_READ && rst_n) begin
      for (int beat = 0; beat < 2; beat++) begin
        bit near;
        near = cycle - last_write[req_line[SLC_READER]][beat] <= WRITE_NEAR_CYCLES;
        if (near && req_valid[SLC_READER] && req_ready[SLC_READER]) line_reads_near[beat]++;
        if (near && req_valid[SLC_READER] && !req_ready[SLC_READER]) line_read_waits[beat]++;
      end
    end
    for (int port = 0; port < WRITERS; port++) begin
      if (record.write_valid[port])
        last_write[record.write[port].line][record.write[port].beat] = cycle;
    end

    // Link writers, stopped by the buffer ready
    rxdat_valid    <= link_popped[0];
    rxdat_write    <= link_beat[0];
    sn_rxdat_valid <= link_popped[1];
    sn_rxdat_write <= link_beat[1];
    for (int port = 0; port < 2; port++) begin
      bit ready;
      bit wanted;
      ready = (port == 0) ? rxdat_ready : sn_rxdat_ready;
      wanted = !quiet && chance((port == 0) ? profile.rxdat_percent : profile.sn_rxdat_percent);
      link_popped[port] = 1'b0;
      if (mode == MODE_RESET || !rst_n) begin
        wanted = 1'b0;
      end
      if (wanted && !ready) writer_stalls++;
      if (wanted && ready) begin
        link_popped[port] = 1'b1;
        link_beat[port]   = make_write(port);
        second_beat[port] = !second_beat[port];
      end
    end
    // Tracker lines are marked poisoned now and then on both ports, as for an aborted read and a
    // merge into a poisoned SLC copy. A line with a clear still in flight is left alone, because
    // the buffer then lets the mark win over the clear.
    clear_history[1] = clear_history[0];
    clear_history[0] = line_clear_valid ? line_clear_line : '1;
    for (int port = 0; port < 2; port++) begin
      automatic int line = $urandom_range(CFG.tracker_depth - 1, 0);
      automatic bit mark = !quiet && rst_n && mode != MODE_RESET && chance(2) &&
          clear_history[0] != DBUF_LINE_W'(line) && clear_history[1] != DBUF_LINE_W'(line);
      if (port == 0) begin
        poison_line_valid <= mark;
        poison_line <= DBUF_LINE_W'(line);
      end else begin
        merge_poison_valid <= mark;
        merge_poison_line <= DBUF_LINE_W'(line);
      end
      if (mark) lines_marked[port]++;
    end
    if (cycle % PHASE_CYCLES == 1) parity_poison <= chance(70);
    line_clear_valid <= !quiet && chance(profile.clear_percent);
    line_clear_line  <= DBUF_LINE_W'(pick_line());
    victim_clear     <= SF_VICTIM_MAX'(clear_bits(quiet, CFG.sf_victim_depth));
    evict_clear      <= EVICT_MAX'(clear_bits(quiet, CFG.evict_depth));

    // The fill writer waits for ready
    if (mode == MODE_RESET) begin
      slc_fill_valid <= 1'b0;
    end else if (!slc_fill_valid || slc_fill_ready) begin
      if (!quiet && chance(profile.fill_percent)) begin
        slc_fill_valid <= 1'b1;
        slc_fill_write <= make_write(2);
        second_beat[2] = !second_beat[2];
      end else begin
        slc_fill_valid <= 1'b0;
      end
    end

    // Readers hold a request until it is taken. The next valid and beat are built in full and
    // assigned once, because Verilator 5.052 left stale bits when
    // this loop wrote them one bit at a time with nonblocking assignments.
    next_valid = req_valid;
    next_beat  = req_beat;
    for (int reader = 0; reader < READERS; reader++) begin
      if (mode == MODE_RESET) begin
        next_valid[reader] = 1'b0;
        read_wait[reader]  = 0;
      end else if (mode == MODE_SWEEP && reader == 0) begin
        // Every line and beat is read once at the end, so no write can be lost unseen.
        if (req_valid[0] && req_ready[0]) sweep_index++;
        if (!req_valid[0] || req_ready[0]) begin
          next_valid[0] = (sweep_index < 2 * LINES);
          next_beat[0]  = 1'(sweep_index % 2);
          req_line[0] <= DBUF_LINE_W'(sweep_index / 2);
          read_wait[0] = 0;
        end
      end else if (!req_valid[reader] || req_ready[reader]) begin
        next_valid[reader] = !quiet && chance(profile.read_percent);
        next_beat[reader] = (SLC_LINE_READ && reader == SLC_READER) ? 1'b0 :
            1'($urandom_range(1, 0));
        req_line[reader] <= DBUF_LINE_W'(pick_line());
        read_wait[reader] = 0;
      end else begin
        read_wait[reader]++;
        if (read_wait[reader] > READ_WAIT_LIMIT) begin
          scoreboard.fail($sformatf(
                          "cycle %0d reader %0d: request for line %0d beat %0d waited %0d cycles",
                          cycle,
                          reader,
                          req_line[reader],
                          req_beat[reader],
                          read_wait[reader]
                          ));
          read_wait[reader] = 0;
        end
      end
    end

    // MARKED LINE ROUNDS
    // Snoop data supplies bytes 30 to 41 of a line, which is then marked as for an aborted read or
    // a merge into a poisoned SLC copy, and every reader reads it. SN TXDAT reads beat 0 first, in
    // the cycle of the mark in odd rounds. Rounds 4 to 7 poison word 0 of the snoop's beat 1.
    if (mode == MODE_MARKS && mark_step < MARK_ROUNDS * MARK_ROUND_CYCLES) begin
      automatic int round = mark_step / MARK_ROUND_CYCLES;
      automatic int step = mark_step % MARK_ROUND_CYCLES;
      automatic bit same_cycle = round[0];
      automatic bit merge_mark = round[1];
      automatic int mark_at = same_cycle ? 8 : 6;
      automatic int read_reader = -1;
      automatic bit read_beat = 1'b0;

      line_clear_valid <= (step == 0);
      line_clear_line  <= DBUF_LINE_W'(MARK_LINE);
      if (step == 1 || step == 2) begin
        dbuf_write_t write;
        write = '0;
        write.line = DBUF_LINE_W'(MARK_LINE);
        write.beat = (step == 2);
        write.source = DBUF_SRC_SNOOP;
        for (int index = 0; index < DATA_W / 32; index++) write.data[32*index+:32] = $urandom();
        write.byte_enable = (step == 1) ? BE_W'(32'hc000_0000) : BE_W'(32'h0000_03ff);
        write.poison = (step == 2 && round[2]) ? WORDS_PER_BEAT'(1) : '0;
        write.parity = byte_parity(write.data);
        write.check_parity = 1'b1;
        rxdat_valid <= 1'b1;
        rxdat_write <= write;
      end
      poison_line_valid  <= !merge_mark && (step == mark_at);
      poison_line        <= DBUF_LINE_W'(MARK_LINE);
      merge_poison_valid <= merge_mark && (step == mark_at);
      merge_poison_line  <= DBUF_LINE_W'(MARK_LINE);

      // Readers
      case (step)
        8: read_reader = SN_READER;
        10: begin
          read_reader = SN_READER;
          read_beat   = 1'b1;
        end
        12: read_reader = 0;
        14: begin
          read_reader = 0;
          read_beat   = 1'b1;
        end
        16: read_reader = SLC_READER;
        default: read_reader = -1;
      endcase
      for (int reader = 0; reader < READERS; reader++) begin
        if (!req_valid[reader] || req_ready[reader]) begin
          next_valid[reader] = (reader == read_reader);
          next_beat[reader]  = read_beat;
          req_line[reader] <= DBUF_LINE_W'(MARK_LINE);
        end
      end
    end

    // The first cycle after reset carries a write and a read.
    if (mode == MODE_TRAFFIC && !rst_n) begin
      rxdat_valid <= 1'b1;
      next_valid[0] = 1'b1;
      read_wait[0]  = 0;
    end
    req_valid <= next_valid;
    req_beat  <= next_beat;

    cycle++;
  end

  always @(negedge clk) begin
    if (plant_pending) begin
      plant_flips();
      plant_pending = 1'b0;
    end
  end

  // SCOREBOARD
  initial begin
    cycle_record_t record;
    forever begin
      records.get(record);
      scoreboard.step(record);
    end
  end

  // TEST
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    profile = new();
    scoreboard = new(SLC_LINE_READ);
    foreach (last_write[line, beat]) last_write[line][beat] = -WRITE_NEAR_CYCLES - 1;
    new_phase();
    reset_at = $urandom_range(TRAFFIC_CYCLES * 3 / 4, TRAFFIC_CYCLES / 4);
    wait (done);
    scoreboard.final_check();
    if (one_bank_phases == 0 || writer_stalls == 0) begin
      scoreboard.fail($sformatf(
                      "the one-bank pattern ran in %0d phases and stopped the link writers %0d times",
                      one_bank_phases,
                      writer_stalls
                      ));
    end
    $display("SN TXDAT reads of marked lines: %0d and %0d, %0d and %0d in the cycle of the mark",
             scoreboard.down_marked_reads[0], scoreboard.down_marked_reads[1],
             scoreboard.down_marked_bypass[0], scoreboard.down_marked_bypass[1]);
    if (scoreboard.down_marked_bypass[0] == 0 || scoreboard.down_marked_bypass[1] == 0)
      scoreboard.fail("no SN TXDAT read with an enabled byte was taken in the cycle of a mark");
    if (lines_marked[0] == 0 || lines_marked[1] == 0)
      scoreboard.fail($sformatf("lines marked poisoned: %0d and %0d", lines_marked[0], lines_marked[1]));
    $display("%0d merges where per-word poison would differ from the byte rule",
             scoreboard.model.word_rule_misses);
    if (scoreboard.model.word_rule_misses == 0)
      scoreboard.fail("no merge reached a case where per-word poison differs from the byte rule");
    $display("%0d dropped beats over bytes the line held", scoreboard.model.drops_over_held);
    if (scoreboard.model.drops_over_held == 0)
      scoreboard.fail("no dropped beat met a byte the line held");
    $display("%0d SN TXDAT reads left memory bytes out, %0d carried tags", scoreboard.down_partial_reads,
             scoreboard.down_tag_reads);
    if (scoreboard.down_partial_reads == 0 || scoreboard.down_tag_reads == 0)
      scoreboard.fail("SN TXDAT reads never met a line part from memory or with requester tags");
    if (SLC_LINE_READ) begin
      $display(
          "line reads: %0d and %0d taken within %0d cycles of a write of beat 0 and beat 1, %0d and %0d cycles waiting",
          line_reads_near[0], line_reads_near[1], WRITE_NEAR_CYCLES, line_read_waits[0],
          line_read_waits[1]);
      if (line_reads_near[0] == 0 || line_reads_near[1] == 0 || line_read_waits[0] == 0 ||
          line_read_waits[1] == 0)
        scoreboard.fail("line reads never met a recent write in one of their banks");
    end
    if (sweep_index != 2 * LINES) begin
      scoreboard.fail($sformatf("the final sweep read %0d of %0d beats", sweep_index, 2 * LINES));
    end
    $display(
        "seed %0d: %0d checks, %0d failed, %0d responses, %0d error reports, %0d bits flipped, %0d resets, %0d fill stalls, %0d one-bank phases, %0d writer stalls",
        seed, scoreboard.checks, scoreboard.failures, scoreboard.responses_seen,
        scoreboard.reports_seen, flips_planted, resets_done, fill_stalls, one_bank_phases,
        writer_stalls);
    if (scoreboard.failures != 0 || scoreboard.checks == 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without the end of the test", CYCLE_LIMIT);
  end

endmodule
