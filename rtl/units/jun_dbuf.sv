// Data buffer of transaction, back-invalidation and eviction lines with per-byte merge precedence.
module jun_dbuf
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type write_t = dbuf_write_t,
    parameter type beat_t = dbuf_beat_t,
    parameter int unsigned WRITER_LATENCY = 2,  // cycles from a link pop to the writer port
    parameter bit SLC_LINE_READ = 1'b0,  // the SLC reader takes both beats of a line a request
    parameter bit TXDAT_LINE_READ = 1'b0,  // the TXDAT reader takes both beats of a line a request
    localparam int unsigned ErrorSlots = 8,
    localparam int unsigned CheckWidth = secded_check_width(WORD_W + 1)
) (
    input logic clk,
    input logic rst_n,

    // Writers
    input  logic   rxdat_valid,
    output logic   rxdat_ready,
    input  write_t rxdat_write,
    input  logic   sn_rxdat_valid,
    output logic   sn_rxdat_ready,
    input  write_t sn_rxdat_write,
    input  logic   slc_fill_valid,
    output logic   slc_fill_ready,
    input  write_t slc_fill_write,

    input logic                     line_clear_valid,
    input logic [  DBUF_LINE_W-1:0] line_clear_line,
    input logic [SF_VICTIM_MAX-1:0] victim_clear,      // one bit a victim buffer line
    input logic [    EVICT_MAX-1:0] evict_clear,       // one bit an eviction queue line

    // Error policy and made-up data
    input logic                   parity_poison,       // a byte with bad parity poisons its word
    input logic                   poison_line_valid,   // aborted read, all readers but SN TXDAT
    input logic [DBUF_LINE_W-1:0] poison_line,
    input logic                   merge_poison_valid,  // merge into a poisoned copy, all readers
    input logic [DBUF_LINE_W-1:0] merge_poison_line,

    // Readers
    input  logic                    txdat_req_valid,
    output logic                    txdat_req_ready,
    input  logic  [DBUF_LINE_W-1:0] txdat_req_line,
    input  logic                    txdat_req_beat,
    output logic                    txdat_rsp_valid,
    output beat_t                   txdat_rsp,        // beat 0 of a line read
    output beat_t                   txdat_rsp_upper,  // beat 1 of a line read

    input  logic                    sn_txdat_req_valid,
    output logic                    sn_txdat_req_ready,
    input  logic  [DBUF_LINE_W-1:0] sn_txdat_req_line,
    input  logic                    sn_txdat_req_beat,
    output logic                    sn_txdat_rsp_valid,
    output beat_t                   sn_txdat_rsp,

    input  logic                    slc_req_valid,
    output logic                    slc_req_ready,
    input  logic  [DBUF_LINE_W-1:0] slc_req_line,
    input  logic                    slc_req_beat,
    output logic                    slc_rsp_valid,
    output beat_t                   slc_rsp,        // beat 0 of a line read
    output beat_t                   slc_rsp_upper,  // beat 1 of a line read

    // Status
    output logic [DBUF_LINES_MAX-1:0] full,
    output logic [DBUF_LINES_MAX-1:0] poisoned, // a word of the line carries poison

    output logic      [ErrorSlots-1:0]                     error_valid,
    output err_type_e [ErrorSlots-1:0]                     error_type,
    output logic      [ErrorSlots-1:0][   DBUF_LINE_W-1:0] error_line,
    output logic      [ErrorSlots-1:0]                     error_beat,
    output logic      [ErrorSlots-1:0][WORDS_PER_BEAT-1:0] error_words,
    output logic      [ErrorSlots-1:0][    CheckWidth-1:0] error_syndrome
);

  localparam int unsigned Lines = DBUF_LINES_MAX;
  localparam int unsigned Writers = 3;
  localparam int unsigned Readers = 3;
  localparam int unsigned Banks = 2 * BEATS_PER_LINE;
  localparam int unsigned BankRows = Lines / 2;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned WriterLimit = 4;  // bank entries above which the link writers stop
  localparam int unsigned OccupancyWidth = $clog2(QueueDepth + 3 * Writers + 1);
  localparam int unsigned ReaderWidth = $clog2(Readers);
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned Pairs = Banks / BEATS_PER_LINE;
  localparam int unsigned TxdatReader = 0;
  localparam int unsigned SnReader = 1;
  localparam int unsigned SlcReader = 2;
  localparam int unsigned SlcPort = 2;
  localparam int unsigned TagWidth = TAG_GRANULES * TAG_W;
  localparam logic [Readers-1:0] LineReader = {SLC_LINE_READ, 1'b0, TXDAT_LINE_READ};

  function automatic logic line_exists(input int unsigned line);
    return (line < CFG.tracker_depth) ||
        ((line >= DBUF_SF_VICTIM_BASE) && (line < DBUF_SF_VICTIM_BASE + CFG.sf_victim_depth)) ||
        ((line >= DBUF_EVICT_BASE) && (line < DBUF_EVICT_BASE + CFG.evict_depth));
  endfunction

  function automatic logic [BankWidth-1:0] bank_of(input logic line_odd, input logic beat);
    return {beat, line_odd};
  endfunction

  // PORT ARRAYS
  logic   [Writers-1:0] write_valid;
  write_t               write_beat  [Writers];

  assign write_valid   = {slc_fill_valid && slc_fill_ready, sn_rxdat_valid, rxdat_valid};
  assign write_beat[0] = rxdat_write;
  assign write_beat[1] = sn_rxdat_write;
  assign write_beat[2] = slc_fill_write;

  logic  [Readers-1:0]                  req_valid;
  logic  [Readers-1:0]                  req_ready;
  logic  [Readers-1:0][DBUF_LINE_W-1:0] req_line;
  logic  [Readers-1:0]                  req_beat;
  logic  [Readers-1:0]                  rsp_valid;
  beat_t                                rsp       [Readers];

  assign req_valid = {slc_req_valid, sn_txdat_req_valid, txdat_req_valid};
  assign req_line = {slc_req_line, sn_txdat_req_line, txdat_req_line};
  assign req_beat = {slc_req_beat, sn_txdat_req_beat, txdat_req_beat};
  assign txdat_req_ready = req_ready[0];
  assign sn_txdat_req_ready = req_ready[1];
  assign slc_req_ready = req_ready[2];
  assign txdat_rsp_valid = rsp_valid[0];
  assign sn_txdat_rsp_valid = rsp_valid[1];
  assign slc_rsp_valid = rsp_valid[2];
  assign txdat_rsp = rsp[0];
  assign slc_rsp = rsp[2];

  // MERGE
  logic   [       Writers-1:0]                                         in_valid_q;
  write_t                                                              in_write_q       [Writers];
  logic   [       Writers-1:0][WORDS_PER_BEAT-1:0]                     parity_bad_words;
  logic   [       Writers-1:0]                                         push_valid_q;
  logic   [       Writers-1:0][     BankWidth-1:0]                     push_bank_q;
  logic   [       Writers-1:0][   DBUF_LINE_W-1:0]                     push_line_q;
  logic   [       Writers-1:0][          BE_W-1:0]                     push_take_q;
  logic   [       Writers-1:0][          BE_W-1:0]                     push_keep_q;
  logic   [       Writers-1:0][        DATA_W-1:0]                     push_data_q;
  logic   [       Readers-1:0][BEATS_PER_LINE-1:0][          BE_W-1:0] lookup_present;
  logic   [       Readers-1:0][BEATS_PER_LINE-1:0][WORDS_PER_BEAT-1:0] lookup_poison;
  logic   [       Readers-1:0]                                         lookup_marked;
  logic   [BEATS_PER_LINE-1:0][          BE_W-1:0]                     down_memory;
  logic   [BEATS_PER_LINE-1:0][      TagWidth-1:0]                     down_tag;
  logic   [BEATS_PER_LINE-1:0][  TAG_GRANULES-1:0]                     down_tag_update;

  jun_dbuf_merge #(
      .CFG        (CFG),
      .write_t    (write_t),
      .WRITERS    (Writers),
      .READERS    (Readers),
      .SLC_PORT   (SlcPort),
      .DOWN_READER(SnReader)
  ) u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_valid       (write_valid),
      .write_beat        (write_beat),
      .line_clear_valid  (line_clear_valid),
      .line_clear_line   (line_clear_line),
      .victim_clear      (victim_clear),
      .evict_clear       (evict_clear),
      .parity_poison     (parity_poison),
      .poison_line_valid (poison_line_valid),
      .poison_line       (poison_line),
      .merge_poison_valid(merge_poison_valid),
      .merge_poison_line (merge_poison_line),
      .in_valid          (in_valid_q),
      .in_write          (in_write_q),
      .parity_bad_words  (parity_bad_words),
      .push_valid        (push_valid_q),
      .push_bank         (push_bank_q),
      .push_line         (push_line_q),
      .push_take         (push_take_q),
      .push_keep         (push_keep_q),
      .push_data         (push_data_q),
      .lookup_line       (req_line),
      .lookup_present    (lookup_present),
      .lookup_poison     (lookup_poison),
      .lookup_marked     (lookup_marked),
      .down_memory       (down_memory),
      .down_tag          (down_tag),
      .down_tag_update   (down_tag_update),
      .full              (full),
      .poisoned          (poisoned)
  );

  // READER SOURCE POISON
  // Source poison and the line mark are taken with the request, like the bytes present, and
  // applied to the result two cycles later.
  logic [Readers-1:0][BEATS_PER_LINE-1:0][WORDS_PER_BEAT-1:0] read_poison_q;
  logic [Readers-1:0][BEATS_PER_LINE-1:0][WORDS_PER_BEAT-1:0] result_word_poison_q;
  logic [Readers-1:0]                                         read_marked_q;
  logic [Readers-1:0]                                         result_marked_q;

  always_ff @(posedge clk) begin
    read_poison_q        <= lookup_poison;
    result_word_poison_q <= read_poison_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_marked_q   <= '0;
      result_marked_q <= '0;
    end else begin
      read_marked_q   <= req_ready & lookup_marked;
      result_marked_q <= read_marked_q;
    end
  end

  // DOWN READER
  // SN TXDAT writes only what memory lacks. Memory bytes leave its byte enables, a word with no
  // byte left carries no poison, the mark of an aborted read does not apply, and the requester's
  // tags of the beat come along. All of it is taken with the request and applied with the result,
  // off the bank read stage.
  logic [          BE_W-1:0] down_memory_q;
  logic [          BE_W-1:0] result_memory_q;
  logic [WORDS_PER_BEAT-1:0] down_words_q;
  logic [WORDS_PER_BEAT-1:0] result_words_q;
  logic [      TagWidth-1:0] down_tag_q;
  logic [      TagWidth-1:0] result_tag_q;
  logic [  TAG_GRANULES-1:0] down_tag_update_q;
  logic [  TAG_GRANULES-1:0] result_tag_update_q;

  always_ff @(posedge clk) begin
    down_memory_q <= down_memory[sn_txdat_req_beat];
    down_words_q <= words_of(
        lookup_present[SnReader][sn_txdat_req_beat] & ~down_memory[sn_txdat_req_beat]
    );
    down_tag_q <= down_tag[sn_txdat_req_beat];
    down_tag_update_q <= down_tag_update[sn_txdat_req_beat];
    result_memory_q <= down_memory_q;
    result_words_q <= down_words_q;
    result_tag_q <= down_tag_q;
    result_tag_update_q <= down_tag_update_q;
  end

  // READER TARGETS
  // A reader asks a bank only when it can be admitted there. A line reader asks both banks of its
  // line.
  logic [Readers-1:0][  Banks-1:0] target;
  logic [  Banks-1:0][Readers-1:0] pending;
  logic [  Banks-1:0]              merge_waiting;
  logic [Readers-1:0]              blocked;

  always_comb begin
    for (int reader = 0; reader < Readers; reader++) begin
      blocked[reader] = 1'b0;
      for (int bank = 0; bank < Banks; bank++) begin
        if (LineReader[reader]) begin
          target[reader][bank] = req_valid[reader] && (bank[0] == req_line[reader][0]);
        end else begin
          target[reader][bank] = req_valid[reader] &&
              (bank_of(req_line[reader][0], req_beat[reader]) == BankWidth'(bank));
        end
        if (target[reader][bank] && (pending[bank][reader] || merge_waiting[bank])) begin
          blocked[reader] = 1'b1;
        end
      end
    end
  end

  // BANKS
  logic      [  Banks-1:0][    CountWidth-1:0] queue_count;
  logic      [  Banks-1:0][       Readers-1:0] bank_grant;
  logic      [  Banks-1:0][   ReaderWidth-1:0] bank_grant_index;
  logic      [  Banks-1:0]                     result_valid;
  logic      [  Banks-1:0][   ReaderWidth-1:0] result_reader;
  logic      [  Banks-1:0][          BE_W-1:0] result_byte_enable;
  logic      [  Banks-1:0][WORDS_PER_BEAT-1:0] result_poison;
  logic      [  Banks-1:0][        DATA_W-1:0] result_data;
  logic      [  Banks-1:0]                     bank_error_valid;
  err_type_e [  Banks-1:0]                     bank_error_type;
  logic      [  Banks-1:0][   DBUF_LINE_W-1:0] bank_error_line;
  logic      [  Banks-1:0][WORDS_PER_BEAT-1:0] bank_error_words;
  logic      [  Banks-1:0][    CheckWidth-1:0] bank_error_syndrome;

  logic      [  Banks-1:0]                     read_valid;
  logic      [Readers-1:0]                     taken;
  logic      [  Pairs-1:0][       Readers-1:0] pair_request;
  logic      [  Pairs-1:0][       Readers-1:0] pair_grant;
  logic      [  Pairs-1:0][   ReaderWidth-1:0] pair_grant_index;
  logic      [  Pairs-1:0]                     pair_grant_valid;

  // PAIR ARBITERS
  // The banks holding the two beats of a line share one arbiter, which gives one reader both of
  // its banks or nothing. With a round robin per bank, two line readers of one pair could each
  // hold one bank forever.
  always_comb begin
    for (int pair = 0; pair < Pairs; pair++) begin
      for (int reader = 0; reader < Readers; reader++) begin
        pair_request[pair][reader] = !blocked[reader] &&
            (target[reader][pair] || target[reader][pair+Pairs]);
      end
    end
  end

  for (genvar pair = 0; pair < Pairs; pair++) begin : gen_pair
    jun_rr_arb #(
        .N(Readers)
    ) u_reader_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (pair_request[pair]),
        .advance    (pair_grant_valid[pair]),
        .grant      (pair_grant[pair]),
        .grant_index(pair_grant_index[pair]),
        .grant_valid(pair_grant_valid[pair])
    );
  end

  // A reader is taken when its pair grants it, and then every bank it targets reads for it.
  always_comb begin
    taken = '0;
    for (int pair = 0; pair < Pairs; pair++) begin
      taken = taken | pair_grant[pair];
    end
    for (int bank = 0; bank < Banks; bank++) begin
      for (int reader = 0; reader < Readers; reader++) begin
        bank_grant[bank][reader] = pair_grant[bank%Pairs][reader] && target[reader][bank];
      end
      bank_grant_index[bank] = pair_grant_index[bank%Pairs];
      read_valid[bank] = bank_grant[bank] != '0;
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    logic [Writers-1:0] push_valid;
    logic [DBUF_LINE_W-1:0] read_line;
    logic [BE_W-1:0] read_present;

    always_comb begin
      for (int port = 0; port < Writers; port++) begin
        push_valid[port] = push_valid_q[port] && (push_bank_q[port] == BankWidth'(bank));
      end
      read_line    = '0;
      read_present = '0;
      for (int reader = 0; reader < Readers; reader++) begin
        if (bank_grant[bank][reader]) begin
          read_line    = req_line[reader];
          read_present = lookup_present[reader][bank/2];
        end
      end
    end

    jun_dbuf_bank #(
        .ROWS       (BankRows),
        .PORTS      (Writers),
        .READERS    (Readers),
        .QUEUE_DEPTH(QueueDepth)
    ) u_bank (
        .clk               (clk),
        .rst_n             (rst_n),
        .push_valid        (push_valid),
        .push_line         (push_line_q),
        .push_take         (push_take_q),
        .push_keep         (push_keep_q),
        .push_data         (push_data_q),
        .queue_count       (queue_count[bank]),
        .query_line        (req_line),
        .query_pending     (pending[bank]),
        .merge_waiting     (merge_waiting[bank]),
        .read_valid        (read_valid[bank]),
        .read_reader       (bank_grant_index[bank]),
        .read_line         (read_line),
        .read_present      (read_present),
        .result_valid      (result_valid[bank]),
        .result_reader     (result_reader[bank]),
        .result_byte_enable(result_byte_enable[bank]),
        .result_poison     (result_poison[bank]),
        .result_data       (result_data[bank]),
        .error_valid       (bank_error_valid[bank]),
        .error_type        (bank_error_type[bank]),
        .error_line        (bank_error_line[bank]),
        .error_words       (bank_error_words[bank]),
        .error_syndrome    (bank_error_syndrome[bank])
    );
  end

  // FILL BACKPRESSURE
  // A fill is taken only while its bank can absorb it together with both unstalled writers and
  // everything already in the input and push registers.
  logic [BankWidth-1:0] fill_bank;
  logic [ CountWidth:0] fill_reserve;

  always_comb begin
    fill_bank    = bank_of(slc_fill_write.line[0], slc_fill_write.beat);
    fill_reserve = (CountWidth + 1)'(queue_count[fill_bank]);
    for (int port = 0; port < Writers; port++) begin
      if (in_valid_q[port] && (bank_of(
              in_write_q[port].line[0], in_write_q[port].beat
          ) == fill_bank)) begin
        fill_reserve = fill_reserve + 1'b1;
      end
      if (push_valid_q[port] && (push_bank_q[port] == fill_bank)) begin
        fill_reserve = fill_reserve + 1'b1;
      end
    end
  end

  assign slc_fill_ready = (fill_reserve <= (CountWidth + 1)'(QueueDepth - Writers));

  // LINK WRITER READY
  // RXDAT and SN RXDAT beats are never refused here, so their units pop the link receiver only
  // while this ready is high, and a popped beat arrives WRITER_LATENCY cycles later. The ready
  // drops once a bank holds more than four entries, counting its queue, the push and input
  // registers and the beats at the ports. With both writers at full rate into one bank and fills
  // on top, that leaves one queue entry spare at a latency of two and none at three. A fill is
  // counted while it is offered, which keeps its handshake off this path and changes nothing,
  // because a refused fill finds its bank over the limit already.
  logic [  Banks-1:0][OccupancyWidth-1:0] bank_occupancy;
  logic [  Banks-1:0]                     bank_crowded;
  logic                                   link_ready_q;
  logic [Writers-1:0]                     offered;

  assign offered = {slc_fill_valid, sn_rxdat_valid, rxdat_valid};

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_occupancy[bank] = OccupancyWidth'(queue_count[bank]);
      for (int port = 0; port < Writers; port++) begin
        if (offered[port] && (bank_of(
                write_beat[port].line[0], write_beat[port].beat
            ) == BankWidth'(bank))) begin
          bank_occupancy[bank] = bank_occupancy[bank] + 1'b1;
        end
        if (in_valid_q[port] && (bank_of(
                in_write_q[port].line[0], in_write_q[port].beat
            ) == BankWidth'(bank))) begin
          bank_occupancy[bank] = bank_occupancy[bank] + 1'b1;
        end
        if (push_valid_q[port] && (push_bank_q[port] == BankWidth'(bank))) begin
          bank_occupancy[bank] = bank_occupancy[bank] + 1'b1;
        end
      end
      bank_crowded[bank] = (bank_occupancy[bank] > OccupancyWidth'(WriterLimit));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_ready_q <= 1'b1;
    end else begin
      link_ready_q <= (bank_crowded == '0);
    end
  end

  assign rxdat_ready    = link_ready_q;
  assign sn_rxdat_ready = link_ready_q;

  // READER RESULTS
  // A single-beat reader hears from the one bank it read. A line reader hears from both banks of
  // its line in the same cycle, beat 0 going to its first result and beat 1 to the second.
  logic  [Readers-1:0][Banks-1:0] result_match;
  beat_t                          rsp_upper    [Readers];

  always_comb begin
    for (int reader = 0; reader < Readers; reader++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        result_match[reader][bank] = result_valid[bank] &&
            (result_reader[bank] == ReaderWidth'(reader));
      end
    end
  end

  assign req_ready = taken;

  beat_t bank_result[Banks];

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_result[bank] = '0;
      bank_result[bank].byte_enable = result_byte_enable[bank];
      bank_result[bank].poison      = result_poison[bank] |
          result_word_poison_q[result_reader[bank]][bank/2] |
          {WORDS_PER_BEAT{result_marked_q[result_reader[bank]]}};
      bank_result[bank].parity = byte_parity(result_data[bank]);
      bank_result[bank].data = result_data[bank];
    end
  end

  always_comb begin
    for (int reader = 0; reader < Readers; reader++) begin
      rsp_valid[reader] = 1'b0;
      rsp[reader]       = '0;
      rsp_upper[reader] = '0;
      for (int bank = 0; bank < Banks; bank++) begin
        if (result_match[reader][bank]) begin
          rsp_valid[reader] = 1'b1;
          if (LineReader[reader] && (bank / 2 == 1)) begin
            rsp_upper[reader] = bank_result[bank];
          end else begin
            rsp[reader] = bank_result[bank];
          end
        end
      end
    end
  end

  always_comb begin
    sn_txdat_rsp             = rsp[SnReader];
    sn_txdat_rsp.byte_enable = rsp[SnReader].byte_enable & ~result_memory_q;
    sn_txdat_rsp.poison      = rsp[SnReader].poison & result_words_q;
    sn_txdat_rsp.tag         = result_tag_q;
    sn_txdat_rsp.tag_update  = result_tag_update_q;
  end

  assign slc_rsp_upper   = rsp_upper[SlcReader];
  assign txdat_rsp_upper = rsp_upper[TxdatReader];

  // ERROR REPORTS
  jun_dbuf_errors #(
      .write_t(write_t)
  ) u_errors (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_valid           (in_valid_q),
      .in_write           (in_write_q),
      .parity_bad_words   (parity_bad_words),
      .bank_error_valid   (bank_error_valid),
      .bank_error_type    (bank_error_type),
      .bank_error_line    (bank_error_line),
      .bank_error_words   (bank_error_words),
      .bank_error_syndrome(bank_error_syndrome),
      .error_valid        (error_valid),
      .error_type         (error_type),
      .error_line         (error_line),
      .error_beat         (error_beat),
      .error_words        (error_words),
      .error_syndrome     (error_syndrome)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  for (genvar port = 0; port < Writers; port++) begin : gen_writer_check
    writer_line_held :
    assert property (write_valid[port] |-> line_exists(int'(write_beat[port].line)))
    else
      $error(
          "jun_dbuf: writer %0d names line %0d, which this build does not hold",
          port,
          write_beat[port].line
      );

    if (port > 0) begin : gen_kept_source
      writer_source_kept :
      assert property (write_valid[port] |-> write_beat[port].source != DBUF_SRC_DROP)
      else $error("jun_dbuf: writer %0d sent dropped data, which only RXDAT sends", port);
    end
  end

  for (genvar reader = 0; reader < Readers; reader++) begin : gen_reader_check
    reader_line_held :
    assert property (req_valid[reader] |-> line_exists(int'(req_line[reader])))
    else
      $error(
          "jun_dbuf: reader %0d names line %0d, which this build does not hold",
          reader,
          req_line[reader]
      );

    reader_request_held :
    assert property (req_valid[reader] && !req_ready[reader] |=> req_valid[reader] && $stable(
        req_line[reader]
    ) && $stable(
        req_beat[reader]
    ))
    else $error("jun_dbuf: reader %0d dropped or changed a waiting request", reader);

    if (LineReader[reader]) begin : gen_line_result
      reader_both_beats :
      assert property (result_match[reader] inside {4'b0000, 4'b0101, 4'b1010})
      else $error("jun_dbuf: line reader %0d answered by banks %b", reader, result_match[reader]);
    end else begin : gen_beat_result
      reader_one_result :
      assert property ($onehot0(result_match[reader]))
      else $error("jun_dbuf: two banks answer reader %0d in one cycle", reader);
    end

    reader_fixed_latency :
    assert property (req_valid[reader] && req_ready[reader] |-> ##2 rsp_valid[reader])
    else $error("jun_dbuf: reader %0d got no result two cycles after its request", reader);
  end

  for (genvar pair = 0; pair < Pairs; pair++) begin : gen_pair_check
    pair_one_reader :
    assert property ($onehot0(pair_grant[pair]))
    else $error("jun_dbuf: bank pair %0d granted readers %b", pair, pair_grant[pair]);

    for (genvar reader = 0; reader < Readers; reader++) begin : gen_pair_reader
      if (LineReader[reader]) begin : gen_line_grant
        pair_grants_line :
        assert property (pair_grant[pair][reader] |-> bank_grant[pair][reader] &&
                         bank_grant[pair+Pairs][reader])
        else $error("jun_dbuf: line reader %0d given one bank of pair %0d", reader, pair);
      end
    end
  end

  reader_one_pair :
  assert property ((pair_grant[0] & pair_grant[Pairs-1]) == '0 || Pairs == 1)
  else $error("jun_dbuf: one reader granted by both bank pairs");

  if (WRITER_LATENCY < 1 || WRITER_LATENCY > 3) begin : gen_latency_check
    $error("jun_dbuf: the writer ready has no margin for a latency of %0d", WRITER_LATENCY);
  end

  rxdat_after_ready :
  assert property (rxdat_valid |-> $past(rxdat_ready, WRITER_LATENCY))
  else $error("jun_dbuf: RXDAT beat for line %0d popped while not ready", rxdat_write.line);

  sn_rxdat_after_ready :
  assert property (sn_rxdat_valid |-> $past(sn_rxdat_ready, WRITER_LATENCY))
  else $error("jun_dbuf: SN RXDAT beat for line %0d popped while not ready", sn_rxdat_write.line);

  fill_request_held :
  assert property (slc_fill_valid && !slc_fill_ready |=> slc_fill_valid && $stable(slc_fill_write))
  else $error("jun_dbuf: SLC fill dropped or changed while waiting");

  clear_line_held :
  assert property (line_clear_valid |-> line_exists(int'(line_clear_line)))
  else $error("jun_dbuf: clear of line %0d, which this build does not hold", line_clear_line);

  if (CFG.sf_victim_depth < SF_VICTIM_MAX) begin : gen_victim_clear_check
    victim_clear_held :
    assert property (victim_clear[SF_VICTIM_MAX-1:CFG.sf_victim_depth] == '0)
    else $error("jun_dbuf: victim line clear %b outside this build", victim_clear);
  end

  if (CFG.evict_depth < EVICT_MAX) begin : gen_evict_clear_check
    evict_clear_held :
    assert property (evict_clear[EVICT_MAX-1:CFG.evict_depth] == '0)
    else $error("jun_dbuf: eviction line clear %b outside this build", evict_clear);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
