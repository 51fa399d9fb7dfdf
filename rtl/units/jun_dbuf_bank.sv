// One data buffer bank with its in-order write queue and read-modify-write pipeline.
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

    input logic [PORTS-1:0]                     push_valid,
    input logic [PORTS-1:0][   DBUF_LINE_W-1:0] push_line,
    input logic [PORTS-1:0][          BE_W-1:0] push_take,    // bytes this write places
    input logic [PORTS-1:0][          BE_W-1:0] push_keep,    // stored bytes that survive it
    input logic [PORTS-1:0][        DATA_W-1:0] push_data,

    output logic [CountWidth-1:0] queue_count,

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
    logic [DBUF_LINE_W-1:0]    line;
    logic [BE_W-1:0]           take;
    logic [BE_W-1:0]           keep;    // for a reader, the bytes present
    logic [DATA_W-1:0]         data;
  } op_t;

  function automatic logic [RowAddressWidth-1:0] row_of(input logic [DBUF_LINE_W-1:0] line);
    return RowAddressWidth'(line >> 1);
  endfunction

  function automatic logic [WORDS_PER_BEAT-1:0] words_of(input logic [BE_W-1:0] bytes);
    logic [WORDS_PER_BEAT-1:0] words;
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      words[word] = |bytes[word*WordBytes+:WordBytes];
    end
    return words;
  endfunction

  // WRITE QUEUE
  // Up to PORTS pushes a cycle in port order, and the head issues every cycle it is valid.
  op_t                     queue_q    [QUEUE_DEPTH];
  logic [PointerWidth-1:0] head_q;
  logic [PointerWidth-1:0] tail_q;
  logic [  CountWidth-1:0] count_q;
  logic [PointerWidth-1:0] push_slot  [      PORTS];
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
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + PointerWidth'(pop);
      tail_q  <= tail_q + PointerWidth'(push_count);
      count_q <= count_q + push_count - CountWidth'(pop);
    end
  end

  // ISSUE
  // Queued writes own the bank. A reader is only handed in while the queue is empty.
  logic                       issue_valid;
  logic                       issue_write;
  op_t                        issue_op;
  logic                       ram_read_enable;
  logic [RowAddressWidth-1:0] ram_read_address;
  logic [       RowWidth-1:0] ram_read_data;

  assign issue_write = pop;
  assign issue_valid = pop || read_valid;

  always_comb begin
    if (issue_write) begin
      issue_op = head;
    end else begin
      issue_op = '{line: read_line, take: '0, keep: read_present, data: '0};
    end
  end

  assign ram_read_enable  = issue_valid && (issue_op.keep != '0);
  assign ram_read_address = row_of(issue_op.line);

  // STAGE 1
  logic                   s1_valid_q;
  logic                   s1_write_q;
  logic [ReaderWidth-1:0] s1_reader_q;
  op_t                    s1_op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_write_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_valid;
      s1_write_q <= issue_write;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      s1_op_q     <= issue_op;
      s1_reader_q <= read_reader;
    end
  end

  // STAGE 2
  logic                       s2_valid_q;
  logic                       s2_write_q;
  logic [    ReaderWidth-1:0] s2_reader_q;
  op_t                        s2_op_q;
  logic [       RowWidth-1:0] s2_stored_q;

  logic                       ram_write_enable;
  logic [RowAddressWidth-1:0] ram_write_address;
  logic [       RowWidth-1:0] ram_write_data;

  logic                       last_write_valid_q;
  logic [RowAddressWidth-1:0] last_write_row_q;
  logic [       RowWidth-1:0] last_write_data_q;
  logic [       RowWidth-1:0] stored_row;

  // The RAM returns data from before any write in the two cycles after the read, so the row is
  // taken from the write in stage 2 or the one just before it when the rows match.
  always_comb begin
    if (ram_write_enable && (ram_write_address == row_of(s1_op_q.line))) begin
      stored_row = ram_write_data;
    end else if (last_write_valid_q && (last_write_row_q == row_of(s1_op_q.line))) begin
      stored_row = last_write_data_q;
    end else begin
      stored_row = ram_read_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q         <= 1'b0;
      s2_write_q         <= 1'b0;
      last_write_valid_q <= 1'b0;
    end else begin
      s2_valid_q         <= s1_valid_q;
      s2_write_q         <= s1_write_q;
      last_write_valid_q <= ram_write_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_op_q     <= s1_op_q;
      s2_reader_q <= s1_reader_q;
      s2_stored_q <= stored_row;
    end
    if (ram_write_enable) begin
      last_write_row_q  <= ram_write_address;
      last_write_data_q <= ram_write_data;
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

  assign kept_words  = words_of(s2_op_q.keep);

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_word
    logic [CodeWidth-1:0] code;

    assign code = s2_stored_q[word*CodeWidth+:CodeWidth];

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
        if (s2_op_q.take[Lane]) begin
          merged_data[word][8*byte_index+:8] = s2_op_q.data[8*Lane+:8];
        end else if (s2_op_q.keep[Lane]) begin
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

  assign ram_write_enable   = s2_valid_q && s2_write_q;
  assign ram_write_address  = row_of(s2_op_q.line);

  // READER RESULT
  assign result_valid       = s2_valid_q && !s2_write_q;
  assign result_reader      = s2_reader_q;
  assign result_byte_enable = s2_op_q.keep;
  assign result_poison      = kept_words & (old_poison | double_error);
  assign result_data        = merged_data;

  // ERROR REPORT
  // A word is checked only when its stored bytes are used. When a beat has both kinds of error,
  // the uncorrectable words are reported.
  logic [WORDS_PER_BEAT-1:0] corrected_words;
  logic [WORDS_PER_BEAT-1:0] uncorrectable_words;

  assign corrected_words     = kept_words & single_error;
  assign uncorrectable_words = kept_words & double_error;
  assign error_valid         = s2_valid_q && ((corrected_words | uncorrectable_words) != '0);
  assign error_type          = (uncorrectable_words != '0) ? ERR_DBUF_UE : ERR_DBUF_CE;
  assign error_line          = s2_op_q.line;
  assign error_words         = (uncorrectable_words != '0) ? uncorrectable_words : corrected_words;

  always_comb begin
    error_syndrome = '0;
    for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
      if (error_words[word]) begin
        error_syndrome = syndrome[word];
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

  reader_only_when_idle :
  assert property (read_valid |-> count_q == '0)
  else $error("jun_dbuf_bank: reader issued while %0d writes are queued", count_q);

  for (genvar port = 0; port < PORTS; port++) begin : gen_push_check
    push_masks_disjoint :
    assert property (push_valid[port] |-> (push_take[port] & push_keep[port]) == '0)
    else $error("jun_dbuf_bank: port %0d both takes and keeps a byte", port);

    push_takes_bytes :
    assert property (push_valid[port] |-> push_take[port] != '0)
    else $error("jun_dbuf_bank: port %0d pushed a write that takes no byte", port);
  end

  rows_in_range :
  assert property (issue_valid |-> ram_read_address < RowAddressWidth'(ROWS))
  else $error("jun_dbuf_bank: row %0d out of range", ram_read_address);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
