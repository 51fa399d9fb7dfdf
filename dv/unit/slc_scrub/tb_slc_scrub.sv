// Scrubber of the SLC data array: planted bit flips found, repaired or poisoned, and reported.
module tb_slc_scrub;
  import jun_pkg::*;

  localparam jun_cfg_t CFG = JUN_CFG_DEFAULT;
  localparam int unsigned Banks = CFG.slc_data_banks;
  localparam int unsigned Rows = CFG.slc_sets * CFG.slc_ways / Banks;
  localparam int unsigned CheckWidth = secded_check_width(WORD_W + 1);
  localparam int unsigned CodeWidth = WORD_W + 1 + CheckWidth;
  localparam int unsigned LineCodeWidth = WORDS_PER_LINE * CodeWidth;
  localparam int unsigned Interval = 2;
  localparam int unsigned WalkLimit = 12 * Banks * Rows;  // cycles allowed for one walk
  localparam longint CycleLimit = 250_000;

  typedef logic [LineCodeWidth-1:0] row_code_t;

  typedef struct packed {
    err_type_e               err_type;
    logic                    beat;
    logic [WORDS_PER_BEAT-1:0] words;
  } report_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [23:0] scrub_interval = '0;
  logic req_valid = 1'b0;
  logic req_ready;
  logic [SLC_SET_W-1:0] req_set = '0;
  logic [SLC_WAY_W-1:0] req_way = '0;
  logic fill_valid;
  dbuf_write_t fill;
  logic store_req_valid;
  logic [DBUF_LINE_W-1:0] store_req_line;
  logic store_req_beat;
  logic [Banks:0] done_valid;
  logic [Banks:0][DBUF_LINE_W-1:0] done_line;
  logic [Banks:0] done_write;
  logic [Banks:0] done_uncorrectable;
  logic error_valid;
  err_type_e error_type;
  logic [SLC_SET_W-1:0] error_set;
  logic [SLC_WAY_W-1:0] error_way;
  logic [DBUF_LINE_W-1:0] error_line;
  logic error_scrub;
  logic error_beat;
  logic [WORDS_PER_BEAT-1:0] error_words;
  logic [CheckWidth-1:0] error_syndrome;
  logic init_done;

  jun_slc_data #(
      .CFG(CFG)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .scrub_interval    (scrub_interval),
      .req_valid         (req_valid),
      .req_ready         (req_ready),
      .req_write         (1'b0),
      .req_set           (req_set),
      .req_way           (req_way),
      .req_line          (DBUF_LINE_W'(5)),
      // Requests here wait on req_ready alone.
      // verilator lint_off PINCONNECTEMPTY
      .bank_room         (),
      // verilator lint_on PINCONNECTEMPTY
      .fill_valid        (fill_valid),
      .fill_ready        (1'b1),
      .fill              (fill),
      .store_req_valid   (store_req_valid),
      .store_req_ready   (1'b1),
      .store_req_line    (store_req_line),
      .store_req_beat    (store_req_beat),
      .store_rsp_valid   (1'b0),
      .store_rsp         ('0),
      .done_valid        (done_valid),
      .done_line         (done_line),
      .done_write        (done_write),
      .done_uncorrectable(done_uncorrectable),
      .error_valid       (error_valid),
      .error_type        (error_type),
      .error_set         (error_set),
      .error_way         (error_way),
      .error_line        (error_line),
      .error_scrub       (error_scrub),
      .error_beat        (error_beat),
      .error_words       (error_words),
      .error_syndrome    (error_syndrome),
      .init_done         (init_done)
  );

  always #5 clk = ~clk;

  // CHECKS
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  function automatic void check(bit pass, string what);
    checks++;
    if (!pass) begin
      errors++;
      $error("tb_slc_scrub: %s", what);
    end
  endfunction

  always @(posedge clk) cycle++;

  // Reference SECDED code over {poison, data}: a Hamming code on positions 1 to n with the check
  // bits at the powers of two, and an overall parity bit on top.
  localparam int unsigned DataBits = WORD_W + 1;
  localparam int unsigned HammingBits = CheckWidth - 1;

  function automatic logic [CheckWidth-1:0] reference_check(logic [DataBits-1:0] data);
    logic [CheckWidth-1:0] check_bits = '0;
    int position = 0;
    int data_index = 0;
    for (position = 1; data_index < DataBits; position++) begin
      if ((position & (position - 1)) == 0) continue;
      for (int bit_index = 0; bit_index < HammingBits; bit_index++) begin
        if (position[bit_index]) check_bits[bit_index] ^= data[data_index];
      end
      data_index++;
    end
    check_bits[HammingBits] = ^{data, check_bits[HammingBits-1:0]};
    return check_bits;
  endfunction

  function automatic logic [CodeWidth-1:0] word_code(logic poison, logic [WORD_W-1:0] data);
    return {reference_check({poison, data}), poison, data};
  endfunction

  // BACKDOOR
  function automatic row_code_t peek(int bank, int row);
    case (bank)
      0: return dut.gen_bank[0].u_ram.backdoor_read(row);
      1: return dut.gen_bank[1].u_ram.backdoor_read(row);
      2: return dut.gen_bank[2].u_ram.backdoor_read(row);
      default: return dut.gen_bank[3].u_ram.backdoor_read(row);
    endcase
  endfunction

  function automatic void poke(int bank, int row, row_code_t value);
    case (bank)
      0: dut.gen_bank[0].u_ram.backdoor_write(row, value);
      1: dut.gen_bank[1].u_ram.backdoor_write(row, value);
      2: dut.gen_bank[2].u_ram.backdoor_write(row, value);
      default: dut.gen_bank[3].u_ram.backdoor_write(row, value);
    endcase
  endfunction

  // Planted rows hold random words under a correct code, then the flips.
  typedef struct {
    int bank;
    int row;
    row_code_t clean;
    bit [WORDS_PER_LINE-1:0] single_words;
    bit [WORDS_PER_LINE-1:0] double_words;
  } planted_t;

  planted_t planted[$];

  function automatic void plant(int bank, int row, bit [WORDS_PER_LINE-1:0] single_words,
                                bit [WORDS_PER_LINE-1:0] double_words);
    planted_t item;
    row_code_t value;
    item.bank = bank;
    item.row = row;
    item.single_words = single_words;
    item.double_words = double_words;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      logic [WORD_W-1:0] data;
      data = {$urandom(), $urandom()};
      item.clean[word*CodeWidth+:CodeWidth] = word_code(1'b0, data);
    end
    value = item.clean;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      int first;
      int second;
      first  = $urandom_range(CodeWidth - 1, 0);
      second = (first + $urandom_range(CodeWidth - 1, 1)) % CodeWidth;
      if (single_words[word] || double_words[word]) value[word*CodeWidth+first] ^= 1'b1;
      if (double_words[word]) value[word*CodeWidth+second] ^= 1'b1;
    end
    poke(bank, row, value);
    planted.push_back(item);
  endfunction

  // Reports expected of one walk over the planted rows, one per beat with a flip
  report_t expected[$];

  function automatic void expect_reports();
    expected.delete();
    foreach (planted[index]) begin
      for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
        bit [WORDS_PER_BEAT-1:0] single_words;
        bit [WORDS_PER_BEAT-1:0] double_words;
        report_t report;
        single_words = planted[index].single_words[beat*WORDS_PER_BEAT+:WORDS_PER_BEAT];
        double_words = planted[index].double_words[beat*WORDS_PER_BEAT+:WORDS_PER_BEAT];
        if ((single_words | double_words) == '0) continue;
        report.err_type = (double_words != '0) ? ERR_SLC_DATA_UE : ERR_SLC_DATA_CE;
        report.beat = beat;
        report.words = (double_words != '0) ? double_words : single_words;
        expected.push_back(report);
      end
    end
  endfunction

  report_t seen[$];
  report_t read_seen[$];
  int read_reports = 0;

  always @(posedge clk) begin
    if (rst_n && error_valid) begin
      if (error_scrub) begin
        report_t report;
        report.err_type = error_type;
        report.beat = error_beat;
        report.words = error_words;
        seen.push_back(report);
        check(error_line == '0, "scrubber report names a buffer line");
      end else begin
        report_t report;
        report.err_type = error_type;
        report.beat = error_beat;
        report.words = error_words;
        read_seen.push_back(report);
        read_reports++;
        check(error_line == DBUF_LINE_W'(5), $sformatf("read report names line %0d", error_line));
      end
    end
  end

  function automatic void compare_reports(string phase);
    check(seen.size() == expected.size(), $sformatf(
          "%s: %0d scrubber reports, expected %0d", phase, seen.size(), expected.size()));
    foreach (expected[index]) begin
      bit found;
      found = 0;
      foreach (seen[other]) begin
        if (!found && seen[other] == expected[index]) begin
          seen.delete(other);
          found = 1;
        end
      end
      check(found, $sformatf(
            "%s: no %s report for beat %0d words %b",
            phase,
            expected[index].err_type.name(),
            expected[index].beat,
            expected[index].words
            ));
    end
    seen.delete();
  endfunction

  // After a walk each planted word is clean: a single_words flip restored, a double_words flip rewritten
  // poisoned under a correct code.
  function automatic void check_rows();
    foreach (planted[index]) begin
      row_code_t value;
      value = peek(planted[index].bank, planted[index].row);
      for (int word = 0; word < WORDS_PER_LINE; word++) begin
        logic [CodeWidth-1:0] stored;
        logic [CodeWidth-1:0] clean;
        stored = value[word*CodeWidth+:CodeWidth];
        clean  = planted[index].clean[word*CodeWidth+:CodeWidth];
        if (planted[index].double_words[word]) begin
          check(stored[WORD_W] && stored == word_code(1'b1, stored[WORD_W-1:0]), $sformatf(
                "bank %0d row %0d word %0d: not rewritten poisoned, %h",
                planted[index].bank, planted[index].row, word, stored));
        end else begin
          check(stored == clean, $sformatf(
                "bank %0d row %0d word %0d: %h, expected %h",
                planted[index].bank, planted[index].row, word, stored, clean));
        end
      end
    end
  endfunction

  // READ TRAFFIC
  // Reads of rows without flips run through the walk, to share the banks with the scrubber.
  // Every read must complete with clean zero data.
  bit traffic = 1'b0;
  bit manual = 1'b0;  // the test drives the request port itself
  int reads_sent = 0;
  int reads_done = 0;

  always @(posedge clk) begin
    if (rst_n && done_valid[Banks]) reads_done++;
    if (rst_n && fill_valid && !manual) begin
      check(fill.poison == '0 && fill.data == '0, $sformatf(
            "read fill poison %b data %h", fill.poison, fill.data));
    end
    if (req_valid && req_ready) reads_sent++;
    if (!manual && (!req_valid || req_ready)) begin
      automatic logic [SLC_SET_W-1:0] set = SLC_SET_W'($urandom_range(CFG.slc_sets - 1, 0));
      automatic logic [SLC_WAY_W-1:0] way = SLC_WAY_W'($urandom_range(CFG.slc_ways - 1, 0));
      // Planted rows have a row index below 64, so their ways stay out of the traffic.
      if (set < SLC_SET_W'(16 * Banks)) set = set + SLC_SET_W'(16 * Banks);
      req_valid <= traffic && ($urandom_range(99, 0) < 30);
      req_set   <= set;
      req_way   <= way;
    end
  end

  // TEST
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    @(posedge clk);

    plant(1, 5, 8'h04, 8'h00);
    plant(2, 7, 8'h00, 8'h20);
    plant(0, 9, 8'h11, 8'h40);
    plant(3, 63, 8'h80, 8'h00);
    expect_reports();

    // Scrubber off
    repeat (4 * Banks * 64) @(posedge clk);
    check(seen.size() == 0, "scrubber ran with SCRUB_INTERVAL zero");

    // One walk with reads alongside
    traffic = 1'b1;
    scrub_interval <= 24'(Interval);
    repeat (WalkLimit) @(posedge clk);
    traffic = 1'b0;
    repeat (50) @(posedge clk);
    compare_reports("first walk");
    check_rows();
    check(reads_sent > 1000 && reads_done == reads_sent, $sformatf(
          "%0d reads sent, %0d done", reads_sent, reads_done));
    check(read_reports == 0, $sformatf("%0d read reports on clean rows", read_reports));
    read_reports = 0;

    // A second walk finds nothing.
    expected.delete();
    repeat (WalkLimit) @(posedge clk);
    compare_reports("second walk");

    // With the scrubber off, a read of a flipped row is corrected and reported with its buffer
    // line. Row 200 of bank 1 is set 49, way 8.
    scrub_interval <= '0;
    manual = 1'b1;
    planted.delete();
    plant(1, 200, 8'h20, 8'h00);
    @(posedge clk);
    req_set   <= SLC_SET_W'(49);
    req_way   <= SLC_WAY_W'(8);
    req_valid <= 1'b1;
    @(posedge clk);
    while (!req_ready) @(posedge clk);
    req_valid <= 1'b0;
    repeat (40) @(posedge clk);
    check(read_seen.size() == 1 && read_seen[0].err_type == ERR_SLC_DATA_CE &&
          read_seen[0].beat == 1'b1 && read_seen[0].words == 4'b0010, $sformatf(
          "%0d read reports after the flipped read", read_seen.size()));

    $display("seed %0d: %0d checks, %0d errors, %0d reads", seed, checks, errors, reads_done);
    if (errors != 0 || checks == 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (CycleLimit) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles without the end of the test", CycleLimit);
  end

endmodule
