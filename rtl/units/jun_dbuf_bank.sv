// One data buffer bank with its in-order write queue, merge pipeline and reader pipeline.
module jun_dbuf_bank
  import jun_pkg::*;
#(
    parameter int unsigned ROWS = 40,
    parameter int unsigned PORTS = 3,
    parameter int unsigned READERS = 3,
    parameter int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned ReaderWidth = (READERS > 1) ? $clog2(READERS) : 1,
    localparam int unsigned CountWidth = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned CheckWidth = secded_check_width(WORD_W + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [PORTS-1:0]                  push_valid,
    input logic [PORTS-1:0][DBUF_LINE_W-1:0] push_line,
    input logic [PORTS-1:0][       BE_W-1:0] push_take,   // bytes this write places
    input logic [PORTS-1:0][       BE_W-1:0] push_keep,   // stored bytes that survive it
    input logic [PORTS-1:0][     DATA_W-1:0] push_data,

    output logic [CountWidth-1:0] queue_count,

    // Lines the readers ask for, and whether a write to each still waits here
    input  logic [READERS-1:0][DBUF_LINE_W-1:0] query_line,
    output logic [READERS-1:0]                  query_pending,
    output logic                                merge_waiting,  // a queued write reads its row

    input logic                   read_valid,
    input logic [ReaderWidth-1:0] read_reader,
    input logic [DBUF_LINE_W-1:0] read_line,
    input logic [       BE_W-1:0] read_present,

    output logic                      result_valid,
    output logic [   ReaderWidth-1:0] result_reader,
    output logic [          BE_W-1:0] result_byte_enable,
    output logic [WORDS_PER_BEAT-1:0] result_poison,
    output logic [        DATA_W-1:0] result_data,

    output logic                           error_valid,
    output err_type_e                      error_type,
    output logic      [   DBUF_LINE_W-1:0] error_line,
    output logic      [WORDS_PER_BEAT-1:0] error_words,
    output logic      [    CheckWidth-1:0] error_syndrome
);

  localparam int unsigned CodeWidth = WORD_W + 1 + CheckWidth;
  localparam int unsigned RowWidth = WORDS_PER_BEAT * CodeWidth;
  localparam int unsigned RowAddressWidth = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PointerWidth = $clog2(QUEUE_DEPTH);
  localparam int unsigned WordBytes = WORD_W / 8;

  typedef struct packed {
    logic [DBUF_LINE_W-1:0] line;
    logic [BE_W-1:0]        take;
    logic [BE_W-1:0]        keep;
    logic [DATA_W-1:0]      data;
  } op_t;

  function automatic logic [RowAddressWidth-1:0] row_of(input logic [DBUF_LINE_W-1:0] line);
    return RowAddressWidth'(line >> 1);
  endfunction

  // WRITE QUEUE
  // Up to PORTS pushes a cycle in port order, and the head issues every cycle it is valid.
  op_t                     queue_q      [QUEUE_DEPTH];
  logic [ QUEUE_DEPTH-1:0] slot_valid_q;
  logic [PointerWidth-1:0] head_q;
  logic [PointerWidth-1:0] tail_q;
  logic [  CountWidth-1:0] count_q;
  logic [PointerWidth-1:0] push_slot    [      PORTS];
  logic [  CountWidth-1:0] push_count;
  logic                    pop;
  op_t                     head;

  always_comb begin
    push_count = '0;
    for (int port = 0; port < PORTS; port++) begin
      push_slot[port] = tail_q + PointerWidth'(push_count);
      push_count      = push_count + CountWidth'(push_valid[port]);
    end
  end

  assign pop         = (count_q != '0);
  assign head        = queue_q[head_q];
  assign queue_count = count_q;

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (push_valid[port]) begin
        queue_q[push_slot[port]] <= '{
            line: push_line[port],
            take: push_take[port],
            keep: push_keep[port],
            data: push_data[port]
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      slot_valid_q <= '0;
    end else begin
      head_q  <= head_q + PointerWidth'(pop);
      tail_q  <= tail_q + PointerWidth'(push_count);
      count_q <= count_q + push_count - CountWidth'(pop);
      if (pop) begin
        slot_valid_q[head_q] <= 1'b0;
      end
      for (int port = 0; port < PORTS; port++) begin
        if (push_valid[port]) begin
          slot_valid_q[push_slot[port]] <= 1'b1;
        end
      end
    end
  end

  // PENDING WRITES
  // A reader waits while a write to its line is pushed or queued here, the head included, so
  // that it issues after the write and takes the row from the write bypass. It also waits behind
  // every write that reads its row, which keeps the reads of the bank, and so its SECDED reports,
  // in the order they were taken. Row and line match one to one within a bank.
  always_comb begin
    merge_waiting = 1'b0;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (slot_valid_q[slot] && (queue_q[slot].keep != '0)) begin
        merge_waiting = 1'b1;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (push_valid[port] && (push_keep[port] != '0)) begin
        merge_waiting = 1'b1;
      end
    end
    for (int reader = 0; reader < READERS; reader++) begin
      query_pending[reader] = 1'b0;
      for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
        if (slot_valid_q[slot] && (queue_q[slot].line == query_line[reader])) begin
          query_pending[reader] = 1'b1;
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        if (push_valid[port] && (push_line[port] == query_line[reader])) begin
          query_pending[reader] = 1'b1;
        end
      end
    end
  end

  // ISSUE
  // The head takes the read port only when it keeps stored bytes. Otherwise a reader can issue
  // beside it, because the write uses the write port alone, two cycles later.
  logic                       head_reads;
  logic                       ram_read_enable;
  logic [RowAddressWidth-1:0] ram_read_address;
  logic [       RowWidth-1:0] ram_read_data;

  assign head_reads       = pop && (head.keep != '0);
  assign ram_read_enable  = head_reads || read_valid;
  assign ram_read_address = head_reads ? row_of(head.line) : row_of(read_line);

  // WRITE BYPASS
  // The RAM returns data from before any write in the two cycles after the read, so a row read
  // is taken from the write in stage 2 or the one just before it when the rows match.
  logic                       ram_write_enable;
  logic [RowAddressWidth-1:0] ram_write_address;
  logic [       RowWidth-1:0] ram_write_data;
  logic                       last_write_valid_q;
  logic [RowAddressWidth-1:0] last_write_row_q;
  logic [       RowWidth-1:0] last_write_data_q;

  function automatic logic [RowWidth-1:0] stored_row_of(
      input logic [RowAddressWidth-1:0] row, input logic write_enable,
      input logic [RowAddressWidth-1:0] write_row, input logic [RowWidth-1:0] write_data,
      input logic last_valid, input logic [RowAddressWidth-1:0] last_row,
      input logic [RowWidth-1:0] last_data, input logic [RowWidth-1:0] ram_data);
    if (write_enable && (write_row == row)) return write_data;
    if (last_valid && (last_row == row)) return last_data;
    return ram_data;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_valid_q <= 1'b0;
    end else begin
      last_write_valid_q <= ram_write_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write_enable) begin
      last_write_row_q  <= ram_write_address;
      last_write_data_q <= ram_write_data;
    end
  end

  // WRITE STAGES
  logic                write_s1_valid_q;
  op_t                 write_s1_op_q;
  logic                write_s2_valid_q;
  op_t                 write_s2_op_q;
  logic [RowWidth-1:0] write_s2_stored_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s1_valid_q <= 1'b0;
      write_s2_valid_q <= 1'b0;
    end else begin
      write_s1_valid_q <= pop;
      write_s2_valid_q <= write_s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      write_s1_op_q <= head;
    end
    if (write_s1_valid_q) begin
      write_s2_op_q <= write_s1_op_q;
      write_s2_stored_q <= stored_row_of(
          row_of(
              write_s1_op_q.line
          ),
          ram_write_enable,
          ram_write_address,
          ram_write_data,
          last_write_valid_q,
          last_write_row_q,
          last_write_data_q,
          ram_read_data
      );
    end
  end

  // READ STAGES
  logic                   read_s1_valid_q;
  logic [ReaderWidth-1:0] read_s1_reader_q;
  logic [DBUF_LINE_W-1:0] read_s1_line_q;
  logic [       BE_W-1:0] read_s1_present_q;
  logic                   read_s2_valid_q;
  logic [ReaderWidth-1:0] read_s2_reader_q;
  logic [DBUF_LINE_W-1:0] read_s2_line_q;
  logic [       BE_W-1:0] read_s2_present_q;
  logic [   RowWidth-1:0] read_s2_stored_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1_valid_q <= 1'b0;
      read_s2_valid_q <= 1'b0;
    end else begin
      read_s1_valid_q <= read_valid;
      read_s2_valid_q <= read_s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_s1_reader_q  <= read_reader;
      read_s1_line_q    <= read_line;
      read_s1_present_q <= read_present;
    end
    if (read_s1_valid_q) begin
      read_s2_reader_q <= read_s1_reader_q;
      read_s2_line_q <= read_s1_line_q;
      read_s2_present_q <= read_s1_present_q;
      read_s2_stored_q <= stored_row_of(
          row_of(
              read_s1_line_q
          ),
          ram_write_enable,
          ram_write_address,
          ram_write_data,
          last_write_valid_q,
          last_write_row_q,
          last_write_data_q,
          ram_read_data
      );
    end
  end

  // CHECK AND MERGE
  logic [WORDS_PER_BEAT-1:0][    WORD_W-1:0] old_data;
  logic [WORDS_PER_BEAT-1:0]                 old_poison;
  logic [WORDS_PER_BEAT-1:0]                 single_error;
  logic [WORDS_PER_BEAT-1:0]                 double_error;
  logic [WORDS_PER_BEAT-1:0][CheckWidth-1:0] syndrome;
  logic [WORDS_PER_BEAT-1:0][    WORD_W-1:0] merged_data;
  logic [WORDS_PER_BEAT-1:0]                 merged_poison;
  logic [WORDS_PER_BEAT-1:0][CheckWidth-1:0] merged_check;
  logic [WORDS_PER_BEAT-1:0]                 kept_words;

  assign kept_words = words_of(write_s2_op_q.keep);

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_word
    logic [CodeWidth-1:0] code;

    assign code = write_s2_stored_q[word*CodeWidth+:CodeWidth];

    jun_secded_dec #(
        .DATA_WIDTH(WORD_W + 1)
    ) u_decode (
        .data          (code[WORD_W:0]),
        .check         (code[CodeWidth-1-:CheckWidth]),
        .corrected_data({old_poison[word], old_data[word]}),
        .single_error  (single_error[word]),
        .double_error  (double_error[word]),
        .syndrome      (syndrome[word])
    );

    for (genvar byte_index = 0; byte_index < WordBytes; byte_index++) begin : gen_byte
      localparam int unsigned Lane = word * WordBytes + byte_index;

      always_comb begin
        if (write_s2_op_q.take[Lane]) begin
          merged_data[word][8*byte_index+:8] = write_s2_op_q.data[8*Lane+:8];
        end else if (write_s2_op_q.keep[Lane]) begin
          merged_data[word][8*byte_index+:8] = old_data[word][8*byte_index+:8];
        end else begin
          merged_data[word][8*byte_index+:8] = '0;
        end
      end
    end

    // The stored poison bit marks a word whose kept bytes were uncorrectable. Poison that the
    // data sources brought is kept per byte outside the RAM.
    assign merged_poison[word] = kept_words[word] && (old_poison[word] || double_error[word]);

    jun_secded_enc #(
        .DATA_WIDTH(WORD_W + 1)
    ) u_encode (
        .data ({merged_poison[word], merged_data[word]}),
        .check(merged_check[word])
    );

    assign ram_write_data[word*CodeWidth+:CodeWidth] = {
      merged_check[word], merged_poison[word], merged_data[word]
    };
  end

  assign ram_write_enable  = write_s2_valid_q;
  assign ram_write_address = row_of(write_s2_op_q.line);

  // READER CHECK
  logic [WORDS_PER_BEAT-1:0][    WORD_W-1:0] read_data;
  logic [WORDS_PER_BEAT-1:0]                 read_poison;
  logic [WORDS_PER_BEAT-1:0]                 read_single;
  logic [WORDS_PER_BEAT-1:0]                 read_double;
  logic [WORDS_PER_BEAT-1:0][CheckWidth-1:0] read_syndrome;
  logic [WORDS_PER_BEAT-1:0]                 read_words;

  assign read_words = words_of(read_s2_present_q);

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_read_word
    logic [CodeWidth-1:0] code;

    assign code = read_s2_stored_q[word*CodeWidth+:CodeWidth];

    jun_secded_dec #(
        .DATA_WIDTH(WORD_W + 1)
    ) u_decode (
        .data          (code[WORD_W:0]),
        .check         (code[CodeWidth-1-:CheckWidth]),
        .corrected_data({read_poison[word], read_data[word]}),
        .single_error  (read_single[word]),
        .double_error  (read_double[word]),
        .syndrome      (read_syndrome[word])
    );

    for (genvar byte_index = 0; byte_index < WordBytes; byte_index++) begin : gen_byte
      localparam int unsigned Lane = word * WordBytes + byte_index;

      assign result_data[word*WORD_W+8*byte_index+:8] =
          read_s2_present_q[Lane] ? read_data[word][8*byte_index+:8] : 8'h00;
    end
  end

  assign result_valid       = read_s2_valid_q;
  assign result_reader      = read_s2_reader_q;
  assign result_byte_enable = read_s2_present_q;
  assign result_poison      = read_words & (read_poison | read_double);

  // ERROR REPORT
  // A word is checked only when its stored bytes are used. When a beat has both kinds of error,
  // the uncorrectable words are reported. The merge and the reader never read the row for the
  // same cycle, so at most one of them reports.
  logic                      write_checked;
  logic [WORDS_PER_BEAT-1:0] corrected_words;
  logic [WORDS_PER_BEAT-1:0] uncorrectable_words;
  logic [    CheckWidth-1:0] error_syndrome_word [WORDS_PER_BEAT];

  assign write_checked = write_s2_valid_q && (kept_words != '0);

  always_comb begin
    if (write_checked) begin
      corrected_words     = kept_words & single_error;
      uncorrectable_words = kept_words & double_error;
      error_line          = write_s2_op_q.line;
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        error_syndrome_word[word] = syndrome[word];
      end
    end else begin
      corrected_words     = read_s2_valid_q ? (read_words & read_single) : '0;
      uncorrectable_words = read_s2_valid_q ? (read_words & read_double) : '0;
      error_line          = read_s2_line_q;
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        error_syndrome_word[word] = read_syndrome[word];
      end
    end
  end

  assign error_valid = (corrected_words | uncorrectable_words) != '0;
  assign error_type  = (uncorrectable_words != '0) ? ERR_DBUF_UE : ERR_DBUF_CE;
  assign error_words = (uncorrectable_words != '0) ? uncorrectable_words : corrected_words;

  always_comb begin
    error_syndrome = '0;
    for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
      if (error_words[word]) begin
        error_syndrome = error_syndrome_word[word];
      end
    end
  end

  // RAM
  jun_ram_1r1w #(
      .WIDTH(RowWidth),
      .DEPTH(ROWS)
  ) u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (ram_write_enable),
      .write_address(ram_write_address),
      .write_data   (ram_write_data),
      .read_enable  (ram_read_enable),
      .read_address (ram_read_address),
      .read_data    (ram_read_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  if ((QUEUE_DEPTH & (QUEUE_DEPTH - 1)) != 0) begin : gen_depth_check
    $error("jun_dbuf_bank: QUEUE_DEPTH must be a power of two");
  end

  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Queue and issue
  queue_no_overflow :
  assert property (count_q + push_count - CountWidth'(pop) <= CountWidth'(QUEUE_DEPTH))
  else
    $error(
        "jun_dbuf_bank: write queue overflow, %0d queued and %0d pushed",
        $sampled(
            count_q
        ),
        $sampled(
            push_count
        )
    );

  queue_count_matches :
  assert property ($countones(slot_valid_q) == int'(count_q))
  else
    $error("jun_dbuf_bank: %0d slots valid for a count of %0d", $countones(slot_valid_q), count_q);

  reader_port_free :
  assert property (read_valid |-> !head_reads)
  else $error("jun_dbuf_bank: reader issued while the head write reads row %0d", row_of(head.line));

  one_row_check :
  assert property (!(write_checked && read_s2_valid_q))
  else $error("jun_dbuf_bank: merge and reader checked rows in the same cycle");

  for (genvar port = 0; port < PORTS; port++) begin : gen_push_check
    push_masks_disjoint :
    assert property (push_valid[port] |-> (push_take[port] & push_keep[port]) == '0)
    else $error("jun_dbuf_bank: port %0d both takes and keeps a byte", port);

    push_takes_bytes :
    assert property (push_valid[port] |-> push_take[port] != '0)
    else $error("jun_dbuf_bank: port %0d pushed a write that takes no byte", port);
  end

  rows_in_range :
  assert property (ram_read_enable |-> ram_read_address < RowAddressWidth'(ROWS))
  else $error("jun_dbuf_bank: row %0d out of range", ram_read_address);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
