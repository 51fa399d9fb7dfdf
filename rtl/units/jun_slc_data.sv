// System cache data array: banked whole-line reads and writes under per-word SECDED.
module jun_slc_data
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type write_t = dbuf_write_t,
    parameter type beat_t = dbuf_beat_t,
    localparam int unsigned Banks = CFG.slc_data_banks,
    localparam int unsigned DoneSlots = Banks + 1,
    localparam int unsigned CheckWidth = secded_check_width(WORD_W + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [23:0] scrub_interval,  // cycles between scrubbed rows, zero is off

    // Access requests
    input  logic                   req_valid,
    output logic                   req_ready,
    input  logic                   req_write,
    input  logic [  SLC_SET_W-1:0] req_set,
    input  logic [  SLC_WAY_W-1:0] req_way,
    input  logic [DBUF_LINE_W-1:0] req_line,
    output logic [      Banks-1:0] bank_room,  // the bank's queue takes a request now

    // Read data into the data buffer
    output logic   fill_valid,
    input  logic   fill_ready,
    output write_t fill,

    // Write data from the data buffer
    output logic                    store_req_valid,
    input  logic                    store_req_ready,
    output logic  [DBUF_LINE_W-1:0] store_req_line,
    output logic                    store_req_beat,
    input  logic                    store_rsp_valid,
    input  beat_t                   store_rsp,        // beat 0
    input  beat_t                   store_rsp_upper,  // beat 1

    // Completion, one slot per bank for writes and one for reads
    output logic [DoneSlots-1:0]                  done_valid,
    output logic [DoneSlots-1:0][DBUF_LINE_W-1:0] done_line,
    output logic [DoneSlots-1:0]                  done_write,
    output logic [DoneSlots-1:0]                  done_uncorrectable, // line read out poisoned

    output logic                           error_valid,
    output err_type_e                      error_type,
    output logic      [     SLC_SET_W-1:0] error_set,
    output logic      [     SLC_WAY_W-1:0] error_way,
    output logic      [   DBUF_LINE_W-1:0] error_line,     // buffer line of the read
    output logic                           error_scrub,    // found by the scrubber, no line
    output logic                           error_beat,
    output logic      [WORDS_PER_BEAT-1:0] error_words,
    output logic      [    CheckWidth-1:0] error_syndrome,

    output logic init_done
);

  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned Rows = CFG.slc_sets * CFG.slc_ways / Banks;
  localparam int unsigned RowAddressWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned SetBitsInRow = $clog2(CFG.slc_sets / Banks);
  localparam int unsigned WayBits = $clog2(CFG.slc_ways);
  localparam int unsigned CodeWidth = WORD_W + 1 + CheckWidth;
  localparam int unsigned BeatCodeWidth = WORDS_PER_BEAT * CodeWidth;
  localparam int unsigned LineCodeWidth = BEATS_PER_LINE * BeatCodeWidth;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic                   write;
    logic [SLC_SET_W-1:0]   set;
    logic [SLC_WAY_W-1:0]   way;
    logic [DBUF_LINE_W-1:0] line;
  } access_t;

  function automatic logic [BankWidth-1:0] bank_of(input logic [BankWidth-1:0] set_low);
    return (Banks > 1) ? set_low : '0;
  endfunction

  function automatic logic [RowAddressWidth-1:0] row_of(input logic [SetBitsInRow-1:0] set_in_bank,
                                                        input logic [WayBits-1:0] way);
    return {set_in_bank, way};
  endfunction

  // INIT SWEEP
  // Every bank writes one row every other cycle, so the sweep takes twice the bank depth. Rows are
  // written in the odd phase, so that the reset state leaves the macros disabled. The macros have
  // no reset, and an enable held through reset would access them on every edge.
  logic                       init_active_q;
  logic                       init_phase_q;
  logic [RowAddressWidth-1:0] init_row_q;
  logic [     CheckWidth-1:0] zero_check;
  logic [  LineCodeWidth-1:0] zero_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_phase_q  <= 1'b0;
      init_row_q    <= '0;
    end else if (init_active_q) begin
      init_phase_q <= !init_phase_q;
      if (init_phase_q) begin
        init_row_q <= init_row_q + 1'b1;
        if (init_row_q == RowAddressWidth'(Rows - 1)) begin
          init_active_q <= 1'b0;
        end
      end
    end
  end

  jun_secded_enc #(
      .DATA_WIDTH(WORD_W + 1)
  ) u_zero_code (
      .data ('0),
      .check(zero_check)
  );

  assign zero_row  = {WORDS_PER_LINE{zero_check, 1'b0, WORD_W'(0)}};
  assign init_done = !init_active_q;

  // REQUEST QUEUES
  logic    [Banks-1:0] queue_in_ready;
  logic    [Banks-1:0] head_valid;
  logic    [Banks-1:0] head_pop;
  access_t             head           [Banks];
  access_t             request;

  assign request   = '{write: req_write, set: req_set, way: req_way, line: req_line};
  assign req_ready = init_done && queue_in_ready[bank_of(req_set[BankWidth-1:0])];

  // The room flag is a register loaded from the count after this cycle's push and pop, so a bank
  // with room takes every request granted to it. It rises one cycle after the init sweep ends.
  logic [Banks-1:0] bank_room_q;

  assign bank_room = bank_room_q;

  // WRITE DATA FETCH
  logic [        Banks-1:0]                  head_write;
  logic [        Banks-1:0][DBUF_LINE_W-1:0] head_line;
  logic                                      arrive_valid;
  logic [    BankWidth-1:0]                  arrive_bank;
  logic [LineCodeWidth-1:0]                  store_code;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      head_write[bank] = head[bank].write;
      head_line[bank]  = head[bank].line;
    end
  end

  jun_slc_data_fetch #(
      .BANKS (Banks),
      .beat_t(beat_t)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid     (head_valid),
      .head_write     (head_write),
      .head_line      (head_line),
      .head_pop       (head_pop),
      .store_req_valid(store_req_valid),
      .store_req_ready(store_req_ready),
      .store_req_line (store_req_line),
      .store_req_beat (store_req_beat),
      .store_rsp_valid(store_rsp_valid),
      .store_rsp      (store_rsp),
      .store_rsp_upper(store_rsp_upper),
      .arrive_valid   (arrive_valid),
      .arrive_bank    (arrive_bank),
      .arrive_code    (store_code)
  );

  // READ RETURN
  // Each bank holds two returned lines, so a read can issue while the line before it drains
  // through the fill port.
  logic    [        Banks-1:0]                    return_valid;
  logic    [        Banks-1:0]                    return_room;
  logic    [        Banks-1:0]                    return_beat;
  logic    [        Banks-1:0]                    return_uncorrectable;
  logic    [        Banks-1:0][LineCodeWidth-1:0] return_code;
  access_t                                        return_access        [Banks];

  logic    [    BankWidth-1:0]                    send_grant_index;
  logic                                           send_grant_valid;
  logic                                           send_hold_q;
  logic    [    BankWidth-1:0]                    send_bank_q;
  logic    [    BankWidth-1:0]                    send_bank;
  logic                                           send_beat;
  logic                                           send_take;
  logic    [BeatCodeWidth-1:0]                    send_code;

  jun_rr_arb #(
      .N(Banks)
  ) u_send_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (return_valid),
      .advance    (!send_hold_q && send_grant_valid),
      // The index alone selects the bank.
      // verilator lint_off PINCONNECTEMPTY
      .grant      (),
      // verilator lint_on PINCONNECTEMPTY
      .grant_index(send_grant_index),
      .grant_valid(send_grant_valid)
  );

  assign send_bank = send_hold_q ? send_bank_q : send_grant_index;
  assign send_beat = return_beat[send_bank];
  assign send_code = send_beat ? return_code[send_bank][BeatCodeWidth+:BeatCodeWidth] :
      return_code[send_bank][0+:BeatCodeWidth];
  assign send_take = fill_valid && fill_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_hold_q <= 1'b0;
      send_bank_q <= '0;
    end else begin
      if (!send_hold_q && send_grant_valid) begin
        send_hold_q <= 1'b1;
        send_bank_q <= send_grant_index;
      end else if (send_hold_q && send_take && send_beat) begin
        send_hold_q <= 1'b0;
      end
    end
  end

  // READ CHECK
  logic [WORDS_PER_BEAT-1:0][    WORD_W-1:0] send_data;
  logic [WORDS_PER_BEAT-1:0]                 send_poison;
  logic [WORDS_PER_BEAT-1:0]                 send_single;
  logic [WORDS_PER_BEAT-1:0]                 send_double;
  logic [WORDS_PER_BEAT-1:0][CheckWidth-1:0] send_syndrome;

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_send_check
    logic [CodeWidth-1:0] code;

    assign code = send_code[word*CodeWidth+:CodeWidth];

    jun_secded_dec #(
        .DATA_WIDTH(WORD_W + 1)
    ) u_decode (
        .data          (code[WORD_W:0]),
        .check         (code[CodeWidth-1-:CheckWidth]),
        .corrected_data({send_poison[word], send_data[word]}),
        .single_error  (send_single[word]),
        .double_error  (send_double[word]),
        .syndrome      (send_syndrome[word])
    );
  end

  always_comb begin
    fill              = '0;
    fill.line         = return_access[send_bank].line;
    fill.beat         = send_beat;
    fill.source       = DBUF_SRC_FILL;
    fill.check_parity = 1'b0;
    fill.byte_enable  = '1;
    fill.poison       = send_poison | send_double;
    fill.data         = send_data;
    fill.parity       = byte_parity(send_data);
  end

  assign fill_valid = send_hold_q || send_grant_valid;

  // SCRUBBER
  logic                            scrub_lock;
  logic      [      BankWidth-1:0] scrub_bank;
  logic      [RowAddressWidth-1:0] scrub_row;
  logic                            scrub_read_request;
  logic                            scrub_write_request;
  logic      [          Banks-1:0] scrub_read_taken;
  logic      [          Banks-1:0] scrub_write_taken;
  logic      [  LineCodeWidth-1:0] scrub_write_code;
  logic      [  LineCodeWidth-1:0] bank_read_data        [Banks];
  logic                            scrub_report_valid;
  logic                            scrub_report_ready;
  err_type_e                       scrub_report_type;
  logic                            scrub_report_beat;
  logic      [ WORDS_PER_BEAT-1:0] scrub_report_words;
  logic      [     CheckWidth-1:0] scrub_report_syndrome;

  jun_slc_scrub #(
      .BANKS  (Banks),
      .ROWS   (Rows),
      .CHECK_W(CheckWidth)
  ) u_scrub (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (init_done),
      .interval       (scrub_interval),
      .lock_valid     (scrub_lock),
      .lock_bank      (scrub_bank),
      .row            (scrub_row),
      .read_request   (scrub_read_request),
      .read_taken     (scrub_read_taken != '0),
      .read_code      (bank_read_data[scrub_bank]),
      .write_request  (scrub_write_request),
      .write_taken    (scrub_write_taken != '0),
      .write_code     (scrub_write_code),
      .report_valid   (scrub_report_valid),
      .report_ready   (scrub_report_ready),
      .report_type    (scrub_report_type),
      .report_beat    (scrub_report_beat),
      .report_words   (scrub_report_words),
      .report_syndrome(scrub_report_syndrome)
  );

  // BANKS
  logic [Banks-1:0]                  write_done_q;
  logic [Banks-1:0][DBUF_LINE_W-1:0] write_done_line_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    logic                       busy_q;
    logic [                1:0] read_pending_q;
    logic                       line_in_q;
    logic [  LineCodeWidth-1:0] store_code_q;
    logic                       issue_read;
    logic                       issue_write;
    logic                       ram_enable;
    logic                       ram_write_enable;
    logic [RowAddressWidth-1:0] ram_address;
    logic [  LineCodeWidth-1:0] ram_write_data;
    logic [  LineCodeWidth-1:0] ram_read_data;
    logic                       store_arrives;
    logic [QueueCountWidth-1:0] queue_count;
    logic                       scrub_held;
    logic                       scrub_read;
    logic                       scrub_write;

    // The head is registered because the write fetch offers its line to the data buffer's reader
    // arbiters in the cycle it is picked.
    jun_fifo_head #(
        .T    (access_t),
        .DEPTH(QueueDepth)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (req_valid && init_done && (bank_of(req_set[BankWidth-1:0]) == BankWidth'(bank))),
        .in_ready (queue_in_ready[bank]),
        .in_data  (request),
        .out_valid(head_valid[bank]),
        .out_ready(head_pop[bank]),
        .out_data (head[bank]),
        .count    (queue_count)
    );

    // Issue
    // The scrubber holds the bank from its read to its write-back, so that no access to the row
    // falls between the two.
    assign scrub_held = scrub_lock && (scrub_bank == BankWidth'(bank));
    assign scrub_read = scrub_held && scrub_read_request && !busy_q && !init_active_q;
    assign scrub_write = scrub_held && scrub_write_request && !busy_q;
    assign scrub_read_taken[bank] = scrub_read;
    assign scrub_write_taken[bank] = scrub_write;
    assign bank_read_data[bank] = ram_read_data;

    assign issue_read = head_valid[bank] && !head[bank].write && !busy_q && !init_active_q &&
        return_room[bank] && !scrub_held;
    assign issue_write = head_valid[bank] && head[bank].write && !busy_q && !init_active_q &&
        line_in_q && !scrub_held;
    assign head_pop[bank] = issue_read || issue_write;

    // Room for the next cycle
    logic                       queue_push;
    logic [QueueCountWidth-1:0] queue_count_next;

    assign queue_push = req_valid && req_ready && (bank_of(
        req_set[BankWidth-1:0]
    ) == BankWidth'(bank));

    always_comb begin
      queue_count_next = queue_count;
      if (queue_push && !head_pop[bank]) queue_count_next = queue_count + 1'b1;
      else if (head_pop[bank] && !queue_push) queue_count_next = queue_count - 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) bank_room_q[bank] <= 1'b0;
      else bank_room_q[bank] <= init_done && (queue_count_next != QueueCountWidth'(QueueDepth));
    end

    assign ram_enable = (init_active_q && init_phase_q) || issue_read || issue_write ||
        scrub_read || scrub_write;
    assign ram_write_enable = init_active_q || issue_write || scrub_write;
    assign ram_address = init_active_q ? init_row_q : (scrub_held ? scrub_row : row_of(
        head[bank].set[BankWidth+:SetBitsInRow], head[bank].way[WayBits-1:0]
    ));
    assign ram_write_data = init_active_q ? zero_row : (scrub_write ? scrub_write_code :
        store_code_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q <= 1'b0;
        read_pending_q <= '0;
      end else begin
        busy_q <= ram_enable;
        read_pending_q <= {read_pending_q[0], issue_read};
      end
    end

    // Write data
    assign store_arrives = store_rsp_valid && arrive_valid && (arrive_bank == BankWidth'(bank));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_in_q <= 1'b0;
      end else if (issue_write) begin
        line_in_q <= 1'b0;
      end else if (store_arrives) begin
        line_in_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (store_arrives) begin
        store_code_q <= store_code;
      end
    end

    // Read return
    jun_slc_data_return #(
        .access_t(access_t),
        .CODE_W  (LineCodeWidth)
    ) u_return (
        .clk               (clk),
        .rst_n             (rst_n),
        .room              (return_room[bank]),
        .issue             (issue_read),
        .issue_access      (head[bank]),
        .arrive            (read_pending_q[1]),
        .arrive_code       (ram_read_data),
        .head_valid        (return_valid[bank]),
        .head_beat         (return_beat[bank]),
        .head_code         (return_code[bank]),
        .head_access       (return_access[bank]),
        .head_uncorrectable(return_uncorrectable[bank]),
        .send              (send_take && (send_bank == BankWidth'(bank))),
        .send_poisoned     (fill.poison != '0)
    );

    // Write completion
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_done_q[bank] <= 1'b0;
      end else begin
        write_done_q[bank] <= issue_write;
      end
    end

    always_ff @(posedge clk) begin
      if (issue_write) begin
        write_done_line_q[bank] <= head[bank].line;
      end
    end

    jun_ram_sp #(
        .WIDTH       (LineCodeWidth),
        .DEPTH       (Rows),
        .READ_LATENCY(2)
    ) u_ram (
        .clk         (clk),
        .rst_n       (rst_n),
        .enable      (ram_enable),
        .write_enable(ram_write_enable),
        .address     (ram_address),
        .write_data  (ram_write_data),
        .read_data   (ram_read_data)
    );

`ifndef SYNTHESIS
    // busy_q is ram_enable a cycle late, so the check needs no next-cycle operator. Verilator
    // samples a combinational antecedent after the clock edge, which made a |=> form fire on
    // accesses a cycle apart.
    // verilator lint_off SYNCASYNCNET
    bank_one_access_per_two_cycles :
    assert property (@(posedge clk) disable iff (!rst_n) ram_enable |-> !busy_q)
    else $error("jun_slc_data: bank %0d accessed in two consecutive cycles", bank);

    no_access_in_reset :
    assert property (@(posedge clk) !rst_n |-> !ram_enable)
    else $error("jun_slc_data: bank %0d accessed while reset is asserted", bank);

    store_line_once :
    assert property (@(posedge clk) disable iff (!rst_n) store_arrives |-> !line_in_q)
    else $error("jun_slc_data: bank %0d received a second line for one write", bank);

    room_matches_queue :
    assert property (@(posedge clk) disable iff (!rst_n) bank_room_q[bank] |-> queue_in_ready[bank] && init_done)
    else $error("jun_slc_data: bank %0d shows room with a full queue", bank);

    queue_count_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QueueCountWidth'(QueueDepth))
    else $error("jun_slc_data: bank %0d queue count %0d", bank, queue_count);
    // verilator lint_on SYNCASYNCNET
`endif
  end

  // READ COMPLETION
  // The data buffer shows a write to readers two cycles after it is taken, so the read completes
  // two cycles after its last beat.
  logic [1:0]                  read_done_q;
  logic [1:0][DBUF_LINE_W-1:0] read_done_line_q;
  logic [1:0]                  read_done_uncorrectable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_q <= '0;
    end else begin
      read_done_q <= {read_done_q[0], send_take && send_beat};
    end
  end

  always_ff @(posedge clk) begin
    read_done_line_q <= {read_done_line_q[0], fill.line};
    read_done_uncorrectable_q <= {
      read_done_uncorrectable_q[0], return_uncorrectable[send_bank] || (fill.poison != '0)
    };
  end

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      done_valid[bank]         = write_done_q[bank];
      done_line[bank]          = write_done_line_q[bank];
      done_write[bank]         = 1'b1;
      done_uncorrectable[bank] = 1'b0;
    end
    done_valid[Banks]         = read_done_q[1];
    done_line[Banks]          = read_done_line_q[1];
    done_write[Banks]         = 1'b0;
    done_uncorrectable[Banks] = read_done_uncorrectable_q[1];
  end

  // ERROR REPORT
  logic [WORDS_PER_BEAT-1:0] corrected_words;
  logic [WORDS_PER_BEAT-1:0] uncorrectable_words;
  logic [WORDS_PER_BEAT-1:0] report_words;
  logic [    CheckWidth-1:0] report_syndrome;

  assign corrected_words     = send_single;
  assign uncorrectable_words = send_double;
  assign report_words        = (uncorrectable_words != '0) ? uncorrectable_words : corrected_words;

  always_comb begin
    report_syndrome = '0;
    for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
      if (report_words[word]) begin
        report_syndrome = send_syndrome[word];
      end
    end
  end

  // A scrubber report waits for a cycle without a read report.
  logic read_report;

  assign read_report        = send_take && (report_words != '0);
  assign scrub_report_ready = !read_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid <= 1'b0;
      error_scrub <= 1'b0;
    end else begin
      error_valid <= read_report || scrub_report_valid;
      error_scrub <= !read_report && scrub_report_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_report) begin
      error_type     <= (uncorrectable_words != '0) ? ERR_SLC_DATA_UE : ERR_SLC_DATA_CE;
      error_set      <= return_access[send_bank].set;
      error_way      <= return_access[send_bank].way;
      error_line     <= return_access[send_bank].line;
      error_beat     <= send_beat;
      error_words    <= report_words;
      error_syndrome <= report_syndrome;
    end else if (scrub_report_valid) begin
      error_type     <= scrub_report_type;
      error_set      <= '0;
      error_way      <= '0;
      error_line     <= '0;
      error_beat     <= scrub_report_beat;
      error_words    <= scrub_report_words;
      error_syndrome <= scrub_report_syndrome;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (CFG.slc_sets * CFG.slc_ways % Banks != 0) begin : gen_size_check
    $error("jun_slc_data: lines do not divide evenly into banks");
  end

  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Handshakes
  request_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      {req_write, req_set, req_way, req_line}
  ))
  else $error("jun_slc_data: access request dropped or changed while waiting");

  fill_held :
  assert property (fill_valid && !fill_ready |=> fill_valid && $stable(fill))
  else $error("jun_slc_data: fill beat changed while waiting");

  no_request_during_init :
  assert property (init_active_q |-> !req_ready)
  else $error("jun_slc_data: request taken during the init sweep");

  set_and_way_in_range :
  assert property (req_valid |-> 32'(req_set) < CFG.slc_sets && 32'(req_way) < CFG.slc_ways)
  else $error("jun_slc_data: set %0d way %0d out of range", req_set, req_way);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
