// Data buffer of transaction, back-invalidation and eviction lines with per-byte merge precedence.
module jun_dbuf
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type write_t = dbuf_write_t,
    parameter type beat_t = dbuf_beat_t,
    parameter int unsigned WRITER_LATENCY = 2,  // cycles from a link pop to the writer port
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
    input logic                   parity_poison,      // a byte with bad parity poisons its word
    input logic                   poison_line_valid,  // the line reads as poisoned until cleared
    input logic [DBUF_LINE_W-1:0] poison_line,

    // Readers
    input  logic                    txdat_req_valid,
    output logic                    txdat_req_ready,
    input  logic  [DBUF_LINE_W-1:0] txdat_req_line,
    input  logic                    txdat_req_beat,
    output logic                    txdat_rsp_valid,
    output beat_t                   txdat_rsp,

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
    output beat_t                   slc_rsp,

    // Status
    output logic [DBUF_LINES_MAX-1:0] full,
    output logic [DBUF_LINES_MAX-1:0] poisoned,  // a word of the line carries poison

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
  localparam int unsigned WordBytes = WORD_W / 8;

  // Byte rank: empty, then sources in rising precedence
  typedef enum logic [1:0] {
    RANK_EMPTY = 2'd0,
    RANK_FILL  = 2'd1,
    RANK_SNOOP = 2'd2,
    RANK_OWN   = 2'd3
  } rank_e;

  typedef logic [BE_W-1:0][1:0] beat_rank_t;

  function automatic logic line_exists(input int unsigned line);
    return (line < CFG.tracker_depth) ||
        ((line >= DBUF_SF_VICTIM_BASE) && (line < DBUF_SF_VICTIM_BASE + CFG.sf_victim_depth)) ||
        ((line >= DBUF_EVICT_BASE) && (line < DBUF_EVICT_BASE + CFG.evict_depth));
  endfunction

  function automatic rank_e rank_of(input dbuf_src_e source);
    case (source)
      DBUF_SRC_OWN:   return RANK_OWN;
      DBUF_SRC_SNOOP: return RANK_SNOOP;
      default:        return RANK_FILL;
    endcase
  endfunction

  function automatic logic [BE_W-1:0] present_of(input beat_rank_t rank);
    logic [BE_W-1:0] present;
    for (int lane = 0; lane < BE_W; lane++) begin
      present[lane] = (rank[lane] != RANK_EMPTY);
    end
    return present;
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
  assign sn_txdat_rsp = rsp[1];
  assign slc_rsp = rsp[2];

  // LINE CLEARS
  logic [Lines-1:0] clear_lines;

  always_comb begin
    clear_lines = '0;
    for (int line = 0; line < TRACKER_MAX; line++) begin
      clear_lines[line] = line_clear_valid && (line_clear_line == DBUF_LINE_W'(line));
    end
    for (int k = 0; k < SF_VICTIM_MAX; k++) begin
      clear_lines[DBUF_SF_VICTIM_BASE+k] = victim_clear[k] ||
          (line_clear_valid && (line_clear_line == DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + k)));
    end
    for (int k = 0; k < EVICT_MAX; k++) begin
      clear_lines[DBUF_EVICT_BASE+k] = evict_clear[k] ||
          (line_clear_valid && (line_clear_line == DBUF_LINE_W'(DBUF_EVICT_BASE + k)));
    end
  end

  // INPUT REGISTERS
  logic   [Writers-1:0] in_valid_q;
  write_t               in_write_q [Writers];
  logic   [  Lines-1:0] clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= '0;
      clear_q    <= '0;
    end else begin
      in_valid_q <= write_valid;
      clear_q    <= clear_lines;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < Writers; port++) begin
      if (write_valid[port]) begin
        in_write_q[port] <= write_beat[port];
      end
    end
  end

  // PRECEDENCE STATE
  beat_rank_t [BEATS_PER_LINE-1:0]                     rank_q           [Lines];
  beat_rank_t [BEATS_PER_LINE-1:0]                     rank_next        [Lines];

  // MERGE
  // Ports are applied in index order, each against the state the ones before it left, so that
  // the queue order of a bank matches the order the take and keep masks were computed in.
  logic       [       Writers-1:0][          BE_W-1:0] take;
  logic       [       Writers-1:0][          BE_W-1:0] keep;
  logic       [       Writers-1:0][          BE_W-1:0] parity_bad;
  logic       [       Writers-1:0][WORDS_PER_BEAT-1:0] parity_bad_words;
  logic       [       Writers-1:0][WORDS_PER_BEAT-1:0] poison_in;
  logic       [       Writers-1:0][          BE_W-1:0] poison_after;
  rank_e      [       Writers-1:0]                     new_rank;
  logic       [          BE_W-1:0]                     byte_poison_q    [Lines][BEATS_PER_LINE];
  logic       [         Lines-1:0]                     poisoned_q;

  always_comb begin
    beat_rank_t after_rank[Writers];
    logic [BE_W-1:0] after_poison[Writers];

    after_rank = '{default: '0};
    after_poison = '{default: '0};
    for (int port = 0; port < Writers; port++) begin
      beat_rank_t base_rank;
      logic [DBUF_LINE_W-1:0] line;
      logic beat;
      logic [BE_W-1:0] base_poison;

      line = in_write_q[port].line;
      beat = in_write_q[port].beat;
      base_rank = (line < DBUF_LINE_W'(Lines)) ? rank_q[line][beat] : '0;
      base_poison = (line < DBUF_LINE_W'(Lines)) ? byte_poison_q[line][beat] : '0;
      if ((line < DBUF_LINE_W'(Lines)) && clear_q[line]) begin
        base_rank   = '0;
        base_poison = '0;
      end
      for (int earlier = 0; earlier < port; earlier++) begin
        if (in_valid_q[earlier] && (in_write_q[earlier].line == line) &&
            (in_write_q[earlier].beat == beat)) begin
          base_rank   = after_rank[earlier];
          base_poison = after_poison[earlier];
        end
      end

      new_rank[port] = rank_of(in_write_q[port].source);
      for (int lane = 0; lane < BE_W; lane++) begin
        take[port][lane] = in_valid_q[port] && in_write_q[port].byte_enable[lane] &&
            (new_rank[port] >= base_rank[lane]);
        after_rank[port][lane] = take[port][lane] ? new_rank[port] : base_rank[lane];
        parity_bad[port][lane] = in_valid_q[port] && in_write_q[port].check_parity &&
            in_write_q[port].byte_enable[lane] &&
            (in_write_q[port].parity[lane] != ^in_write_q[port].data[8*lane+:8]);
      end
      keep[port] = present_of(base_rank) & ~take[port];

      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        parity_bad_words[port][word] = |parity_bad[port][word*WordBytes+:WordBytes];
      end
      poison_in[port] = in_write_q[port].poison |
          (parity_poison ? parity_bad_words[port] : '0);

      // Each byte carries the poison of the word its source sent it in, so bytes that a higher
      // rank overwrites leave no poison behind.
      for (int lane = 0; lane < BE_W; lane++) begin
        after_poison[port][lane] = take[port][lane] ? poison_in[port][lane/WordBytes] :
            base_poison[lane];
      end
      poison_after[port] = after_poison[port];
    end
  end

  for (genvar line = 0; line < Lines; line++) begin : gen_line
    if (line_exists(line)) begin : gen_held
      always_comb begin
        rank_next[line] = rank_q[line];
        if (clear_q[line]) begin
          rank_next[line] = '0;
        end
        for (int port = 0; port < Writers; port++) begin
          if (in_valid_q[port] && (in_write_q[port].line == DBUF_LINE_W'(line))) begin
            for (int lane = 0; lane < BE_W; lane++) begin
              if (take[port][lane]) begin
                rank_next[line][in_write_q[port].beat][lane] = new_rank[port];
              end
            end
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rank_q[line] <= '0;
        end else begin
          rank_q[line] <= rank_next[line];
        end
      end

      assign full[line] = &{present_of(rank_q[line][1]), present_of(rank_q[line][0])};

      // Byte poison follows the rank, so the flows see it with the line's data.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          byte_poison_q[line] <= '{default: '0};
        end else begin
          if (clear_q[line]) byte_poison_q[line] <= '{default: '0};
          for (int port = 0; port < Writers; port++) begin
            if (in_valid_q[port] && (in_write_q[port].line == DBUF_LINE_W'(line)) &&
                (take[port] != '0)) begin
              byte_poison_q[line][in_write_q[port].beat] <= poison_after[port];
            end
          end
        end
      end

      assign poisoned[line] = (byte_poison_q[line][0] != '0) || (byte_poison_q[line][1] != '0) ||
          poisoned_q[line];
    end else begin : gen_absent
      assign rank_next[line]     = '0;
      assign rank_q[line]        = '0;
      assign full[line]          = 1'b0;
      assign byte_poison_q[line] = '{default: '0};
      assign poisoned[line]      = 1'b0;
    end
  end

  // PUSH REGISTERS
  // The merge result is registered before it enters a bank queue, to keep the rank compare off
  // the queue pointers. A reader waits while its bank has a push here.
  logic [Writers-1:0]                     push_valid_q;
  logic [Writers-1:0][     BankWidth-1:0] push_bank_q;
  logic [Writers-1:0][   DBUF_LINE_W-1:0] push_line_q;
  logic [Writers-1:0][          BE_W-1:0] push_take_q;
  logic [Writers-1:0][          BE_W-1:0] push_keep_q;
  logic [Writers-1:0][        DATA_W-1:0] push_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= '0;
    end else begin
      for (int port = 0; port < Writers; port++) begin
        push_valid_q[port] <= in_valid_q[port] && (take[port] != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < Writers; port++) begin
      if (in_valid_q[port]) begin
        push_bank_q[port]   <= bank_of(in_write_q[port].line[0], in_write_q[port].beat);
        push_line_q[port]   <= in_write_q[port].line;
        push_take_q[port]   <= take[port];
        push_keep_q[port]   <= keep[port];
        push_data_q[port]   <= in_write_q[port].data;
      end
    end
  end

  // POISONED LINES
  // A line whose SN read was aborted reads as poisoned in every word, whatever beats it holds.
  // The mark is taken at the read request and applied to the result two cycles later.
  logic [Readers-1:0] req_poisoned;
  logic [Readers-1:0] read_poisoned_q;
  logic [Readers-1:0] result_poisoned_q;

  // Source poison of the words read, taken with the request like the byte ranks
  logic [Readers-1:0][WORDS_PER_BEAT-1:0] req_word_poison;
  logic [Readers-1:0][WORDS_PER_BEAT-1:0] read_word_poison_q;
  logic [Readers-1:0][WORDS_PER_BEAT-1:0] result_word_poison_q;

  always_comb begin
    for (int reader = 0; reader < Readers; reader++) begin
      req_word_poison[reader] = '0;
      if (req_line[reader] < DBUF_LINE_W'(Lines)) begin
        for (int word = 0; word < WORDS_PER_BEAT; word++) begin
          req_word_poison[reader][word] =
              |byte_poison_q[req_line[reader]][req_beat[reader]][word*WordBytes+:WordBytes];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    read_word_poison_q   <= req_word_poison;
    result_word_poison_q <= read_word_poison_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poisoned_q <= '0;
    end else begin
      for (int line = 0; line < Lines; line++) begin
        if (poison_line_valid && (poison_line == DBUF_LINE_W'(line))) begin
          poisoned_q[line] <= 1'b1;
        end else if (clear_q[line]) begin
          poisoned_q[line] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int reader = 0; reader < Readers; reader++) begin
      req_poisoned[reader] = (poison_line_valid && (poison_line == req_line[reader])) ||
          ((req_line[reader] < DBUF_LINE_W'(Lines)) && poisoned_q[req_line[reader]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_poisoned_q   <= '0;
      result_poisoned_q <= '0;
    end else begin
      read_poisoned_q   <= req_valid & req_ready & req_poisoned;
      result_poisoned_q <= read_poisoned_q;
    end
  end

  // READER SELECT
  logic [Readers-1:0][BankWidth-1:0] req_bank;
  logic [Readers-1:0][     BE_W-1:0] req_present;

  always_comb begin
    for (int reader = 0; reader < Readers; reader++) begin
      req_bank[reader]    = bank_of(req_line[reader][0], req_beat[reader]);
      req_present[reader] = '0;
      if (req_line[reader] < DBUF_LINE_W'(Lines)) begin
        req_present[reader] = present_of(rank_q[req_line[reader]][req_beat[reader]]);
      end
    end
  end

  // BANKS
  logic      [Banks-1:0][    CountWidth-1:0] queue_count;
  logic      [Banks-1:0]                     bank_admit;
  logic      [Banks-1:0][       Readers-1:0] bank_grant;
  logic      [Banks-1:0][   ReaderWidth-1:0] bank_grant_index;
  logic      [Banks-1:0]                     bank_grant_valid;
  logic      [Banks-1:0]                     result_valid;
  logic      [Banks-1:0][   ReaderWidth-1:0] result_reader;
  logic      [Banks-1:0][          BE_W-1:0] result_byte_enable;
  logic      [Banks-1:0][WORDS_PER_BEAT-1:0] result_poison;
  logic      [Banks-1:0][        DATA_W-1:0] result_data;
  logic      [Banks-1:0]                     bank_error_valid;
  err_type_e [Banks-1:0]                     bank_error_type;
  logic      [Banks-1:0][   DBUF_LINE_W-1:0] bank_error_line;
  logic      [Banks-1:0][WORDS_PER_BEAT-1:0] bank_error_words;
  logic      [Banks-1:0][    CheckWidth-1:0] bank_error_syndrome;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    logic [Writers-1:0] push_valid;
    logic [Readers-1:0] request;
    logic [DBUF_LINE_W-1:0] read_line;
    logic [BE_W-1:0] read_present;

    always_comb begin
      for (int port = 0; port < Writers; port++) begin
        push_valid[port] = push_valid_q[port] && (push_bank_q[port] == BankWidth'(bank));
      end
      read_line    = '0;
      read_present = '0;
      for (int reader = 0; reader < Readers; reader++) begin
        request[reader] = req_valid[reader] && (req_bank[reader] == BankWidth'(bank));
        if (bank_grant[bank][reader]) begin
          read_line    = req_line[reader];
          read_present = req_present[reader];
        end
      end
    end

    assign bank_admit[bank] = (queue_count[bank] == '0) && (push_valid == '0);

    jun_rr_arb #(
        .N(Readers)
    ) u_reader_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .advance    (bank_grant_valid[bank] && bank_admit[bank]),
        .grant      (bank_grant[bank]),
        .grant_index(bank_grant_index[bank]),
        .grant_valid(bank_grant_valid[bank])
    );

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
        .read_valid        (bank_grant_valid[bank] && bank_admit[bank]),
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

  // READER HANDSHAKE AND RESULTS
  logic [Readers-1:0][Banks-1:0] result_match;

  always_comb begin
    for (int reader = 0; reader < Readers; reader++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        result_match[reader][bank] = result_valid[bank] &&
            (result_reader[bank] == ReaderWidth'(reader));
      end
    end
  end

  always_comb begin
    for (int reader = 0; reader < Readers; reader++) begin
      req_ready[reader] = 1'b0;
      rsp_valid[reader] = 1'b0;
      rsp[reader]       = '0;
      for (int bank = 0; bank < Banks; bank++) begin
        if (bank_admit[bank] && bank_grant[bank][reader]) begin
          req_ready[reader] = 1'b1;
        end
        if (result_match[reader][bank]) begin
          rsp_valid[reader]       = 1'b1;
          rsp[reader].byte_enable = result_byte_enable[bank];
          rsp[reader].poison      = result_poison[bank] | result_word_poison_q[reader] |
              {WORDS_PER_BEAT{result_poisoned_q[reader]}};
          rsp[reader].parity      = byte_parity(result_data[bank]);
          rsp[reader].data        = result_data[bank];
        end
      end
    end
  end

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

    writer_source_known :
    assert property (write_valid[port] |-> write_beat[port].source != dbuf_src_e'(2'd3))
    else $error("jun_dbuf: writer %0d sent an unknown source", port);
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

    reader_one_result :
    assert property ($onehot0(result_match[reader]))
    else $error("jun_dbuf: two banks answer reader %0d in one cycle", reader);

    reader_fixed_latency :
    assert property (req_valid[reader] && req_ready[reader] |-> ##2 rsp_valid[reader])
    else $error("jun_dbuf: reader %0d got no result two cycles after its request", reader);
  end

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
