// Error records, corrected-error counters, interrupt status, RespErr map and the watchdog.
module jun_ras
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type err_report_t = jun_pkg::err_report_t,
    parameter type req_info_t = jun_pkg::req_info_t,
    parameter int unsigned REPORTS = 24,
    parameter int unsigned REPORT_DEPTH = 2,
    localparam int unsigned Records = CFG.error_records,
    localparam int unsigned Slots = CFG.sn_slots,
    localparam int unsigned Victims = CFG.sf_victim_depth,
    localparam int unsigned ErrTypes = 2 ** $bits(err_type_e),
    localparam int unsigned RnWaits = 3,
    localparam int unsigned IrqBits = 18,
    localparam int unsigned CeCounters = 4,
    localparam int unsigned RecordIndexW = 4
) (
    input logic clk,
    input logic rst_n,

    // Error reports of the units
    input logic        [REPORTS-1:0] report_valid,
    input err_report_t [REPORTS-1:0] report,

    // Register values
    input logic [       15:0] wdog_tick,
    input logic [       15:0] wdog_limit,
    input logic [       31:0] resperr_map,
    input logic [IrqBits-1:0] irq_enable,

    output resp_err_e [ErrTypes-1:0] type_resp_err,

    // Watchdog
    input  logic      [      Slots-1:0]                  sn_wait_start,
    input  logic      [      Slots-1:0]                  sn_wait_stop,
    output logic      [      Slots-1:0]                  sn_wait_abort,
    input  logic      [TRACKER_MAX-1:0][    RnWaits-1:0] rn_wait_start,
    input  logic      [TRACKER_MAX-1:0][    RnWaits-1:0] rn_wait_stop,
    // Only the address and source of an entry are read, for its RN timeout record.
    // verilator lint_off UNUSEDSIGNAL
    input  req_info_t [TRACKER_MAX-1:0]                  entry_info,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                         release_valid,
    input  logic      [    ENTRY_W-1:0]                  release_entry,
    input  logic      [    Victims-1:0]                  victim_wait_start,
    input  logic      [    Victims-1:0]                  victim_wait_stop,
    input  logic      [    Victims-1:0][LINE_ADDR_W-1:0] victim_line,
    input  logic      [    Victims-1:0]                  victim_free,

    // Record reads and frees
    input  logic        [RecordIndexW-1:0] record_index,
    output logic                           record_valid,
    output logic                           record_overflow,
    output err_report_t                    record,
    input  logic        [     Records-1:0] record_clear,

    // Interrupt and counters
    output logic [   IrqBits-1:0]       irq_status,
    input  logic [   IrqBits-1:0]       irq_status_clear,
    output logic [CeCounters-1:0][15:0] ce_count,
    input  logic [           1:0]       ce_count_clear,
    output logic                        irq_err
);

  localparam int unsigned IrqUncontained = 16;
  localparam int unsigned IrqOverflow = 17;
  localparam int unsigned IrqRnTimeout = 32'(ERR_RN_TIMEOUT);
  localparam int unsigned CeSlcData = 0;
  localparam int unsigned CeSlcTag = 1;
  localparam int unsigned CeSf = 2;
  localparam int unsigned CeDbuf = 3;
  localparam int unsigned CeAddW = $clog2(REPORTS + 1);
  localparam int unsigned Requesters = REPORTS + 1;
  localparam int unsigned RequesterW = $clog2(Requesters);
  localparam int unsigned ReportW = $bits(err_report_t);
  localparam int unsigned WaitW = $clog2(RnWaits);
  localparam int unsigned OwnerW = $clog2(TRACKER_MAX + SF_VICTIM_MAX);
  localparam logic [WaitW-1:0] WaitSnoopResponse = WaitW'(2);
  localparam logic [NODE_ID_W-1:0] HnNodeId = NODE_ID_W'(CFG.hn_node_id);
  localparam logic [15:0] CeCountMax = 16'hFFFF;

  function automatic logic [CeAddW-1:0] count_ones(input logic [REPORTS-1:0] bits);
    logic [CeAddW-1:0] total;
    total = '0;
    for (int index = 0; index < REPORTS; index++) begin
      total += CeAddW'(bits[index]);
    end
    return total;
  endfunction

  // RESPERR MAP
  // The encoding 0b01 means OK here, because EXOKAY is never a mapped error response.
  for (genvar err_index = 0; err_index < ErrTypes; err_index++) begin : gen_resp_err
    assign type_resp_err[err_index] = (resperr_map[2*err_index+:2] == RESP_ERR_EXOKAY) ?
        RESP_ERR_OK : resp_err_e'(resperr_map[2*err_index+:2]);
  end

  // REPORT QUEUES
  logic        [REPORTS-1:0] queue_ready;
  logic        [REPORTS-1:0] queue_valid;
  logic        [REPORTS-1:0] queue_pop;
  err_report_t               queue_head  [Requesters];

  for (genvar port = 0; port < REPORTS; port++) begin : gen_queue
    // The queue is only read through its valid and ready.
    // verilator lint_off UNUSEDSIGNAL
    logic [$clog2(REPORT_DEPTH+1)-1:0] count;
    // verilator lint_on UNUSEDSIGNAL

    jun_fifo #(
        .T    (err_report_t),
        .DEPTH(REPORT_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (report_valid[port]),
        .in_ready (queue_ready[port]),
        .in_data  (report[port]),
        .out_valid(queue_valid[port]),
        .out_ready(queue_pop[port]),
        .out_data (queue_head[port]),
        .count    (count)
    );
  end

  // INTAKE
  // Interrupt causes and corrected-error counts are taken as the reports arrive, so they do not
  // wait for a record. A report that finds its queue full is lost and counts as an overflow.
  // Type 0 is never reported and has no interrupt bit.
  // verilator lint_off UNUSEDSIGNAL
  logic [  ErrTypes-1:0]              type_seen;
  // verilator lint_on UNUSEDSIGNAL
  logic                               uncontained_seen;
  logic [  ErrTypes-1:0]              drop_types;
  logic                               drop_any;
  logic [CeCounters-1:0][REPORTS-1:0] ce_hit;
  logic [  ErrTypes-1:0]              drop_types_q;
  logic                               drop_any_q;
  logic [CeCounters-1:0][ CeAddW-1:0] ce_add_q;

  always_comb begin
    type_seen        = '0;
    uncontained_seen = 1'b0;
    drop_types       = '0;
    drop_any         = 1'b0;
    ce_hit           = '0;
    for (int port = 0; port < REPORTS; port++) begin
      if (report_valid[port]) begin
        type_seen[report[port].err_type] = 1'b1;
        if (report[port].severity == SEV_UNCONTAINED) uncontained_seen = 1'b1;
        if (!queue_ready[port]) begin
          drop_types[report[port].err_type] = 1'b1;
          drop_any = 1'b1;
        end
        ce_hit[CeSlcData][port] = (report[port].err_type == ERR_SLC_DATA_CE);
        ce_hit[CeSlcTag][port] = (report[port].err_type == ERR_SLC_TAG) &&
            (report[port].severity == SEV_CORRECTED);
        ce_hit[CeSf][port] = (report[port].err_type == ERR_SF_CE);
        ce_hit[CeDbuf][port] = (report[port].err_type == ERR_DBUF_CE);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_types_q <= '0;
      drop_any_q   <= 1'b0;
      ce_add_q     <= '0;
    end else begin
      drop_types_q <= drop_types;
      drop_any_q   <= drop_any;
      for (int counter = 0; counter < CeCounters; counter++) begin
        ce_add_q[counter] <= count_ones(ce_hit[counter]);
      end
    end
  end

  // WATCHDOG
  logic [TRACKER_MAX-1:0][LINE_ADDR_W-1:0] entry_line;
  logic [TRACKER_MAX-1:0][  NODE_ID_W-1:0] entry_source;
  logic                                    rn_expired;
  logic                                    rn_dropped;
  logic                                    timeout_valid;
  logic                                    timeout_ready;
  logic [     OwnerW-1:0]                  timeout_owner;
  logic [      WaitW-1:0]                  timeout_wait;
  logic [LINE_ADDR_W-1:0]                  timeout_line;
  logic [  NODE_ID_W-1:0]                  timeout_source;

  for (genvar entry = 0; entry < TRACKER_MAX; entry++) begin : gen_entry_owner
    assign entry_line[entry]   = entry_info[entry].addr[ADDR_W-1:LINE_OFFSET_W];
    assign entry_source[entry] = entry_info[entry].src_id;
  end

  jun_ras_wdog #(
      .CFG     (CFG),
      .RN_WAITS(RnWaits)
  ) u_wdog (
      .clk              (clk),
      .rst_n            (rst_n),
      .tick_cycles      (wdog_tick),
      .limit_ticks      (wdog_limit),
      .sn_wait_start    (sn_wait_start),
      .sn_wait_stop     (sn_wait_stop),
      .sn_wait_abort    (sn_wait_abort),
      .rn_wait_start    (rn_wait_start),
      .rn_wait_stop     (rn_wait_stop),
      .victim_wait_start(victim_wait_start),
      .victim_wait_stop (victim_wait_stop),
      .entry_line       (entry_line),
      .entry_source     (entry_source),
      .release_valid    (release_valid),
      .release_entry    (release_entry),
      .victim_line      (victim_line),
      .victim_free      (victim_free),
      .rn_expired       (rn_expired),
      .rn_dropped       (rn_dropped),
      .timeout_valid    (timeout_valid),
      .timeout_ready    (timeout_ready),
      .timeout_owner    (timeout_owner),
      .timeout_wait     (timeout_wait),
      .timeout_line     (timeout_line),
      .timeout_source   (timeout_source)
  );

  // RN TIMEOUT REPORT
  // The RN that is late with a snoop response is one of several targets, so that record names
  // the slice as its source.
  always_comb begin
    queue_head[REPORTS] = '0;
    queue_head[REPORTS].err_type = ERR_RN_TIMEOUT;
    queue_head[REPORTS].severity = SEV_INFO;
    queue_head[REPORTS].addr = {timeout_line, LINE_OFFSET_W'(0)};
    queue_head[REPORTS].source = (timeout_wait == WaitSnoopResponse) ? HnNodeId : timeout_source;
    queue_head[REPORTS].syndrome = {6'd0, timeout_wait, 1'd0, timeout_owner};
  end

  // REPORT PICK
  logic        [Requesters-1:0] pick_request;
  logic        [Requesters-1:0] pick_grant;
  // The one-hot grant selects the report, so the index is not read.
  // verilator lint_off UNUSEDSIGNAL
  logic        [RequesterW-1:0] pick_index;
  // verilator lint_on UNUSEDSIGNAL
  logic                         pick_any;
  logic        [   ReportW-1:0] pick_bits;
  logic                         pick_valid_q;
  err_report_t                  pick_q;

  assign pick_request  = {timeout_valid, queue_valid};
  assign queue_pop     = pick_grant[REPORTS-1:0];
  assign timeout_ready = pick_grant[REPORTS];

  jun_rr_arb #(
      .N(Requesters)
  ) u_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (pick_request),
      .advance    (pick_any),
      .grant      (pick_grant),
      .grant_index(pick_index),
      .grant_valid(pick_any)
  );

  // One-hot AND-OR select, because the requester count is not a power of two.
  always_comb begin
    pick_bits = '0;
    for (int index = 0; index < Requesters; index++) begin
      pick_bits |= {ReportW{pick_grant[index]}} & ReportW'(queue_head[index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_q       <= '0;
    end else begin
      pick_valid_q <= pick_any;
      if (pick_any) pick_q <= err_report_t'(pick_bits);
    end
  end

  // RECORD FILE
  logic        [ Records-1:0] valid_q;
  logic        [ Records-1:0] overflow_q;
  err_report_t                record_q       [Records];
  logic        [ Records-1:0] free;
  logic        [ Records-1:0] lowest_free;
  logic                       full_overflow;
  logic        [ Records-1:0] record_write;
  logic        [ErrTypes-1:0] overflow_types;
  err_report_t                record_entry;

  assign free          = ~valid_q;
  assign lowest_free   = free & ~(free - 1'b1);
  assign record_write  = pick_valid_q ? lowest_free : '0;
  assign full_overflow = pick_valid_q && (free == '0);

  always_comb begin
    overflow_types = drop_types_q;
    if (full_overflow) overflow_types[pick_q.err_type] = 1'b1;
    if (rn_dropped) overflow_types[ERR_RN_TIMEOUT] = 1'b1;
  end

  always_comb begin
    record_entry = pick_q;
    record_entry.addr[LINE_OFFSET_W-1:0] = '0;
  end

  for (genvar index = 0; index < Records; index++) begin : gen_record
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[index]    <= 1'b0;
        overflow_q[index] <= 1'b0;
        record_q[index]   <= '0;
      end else if (record_clear[index]) begin
        valid_q[index]    <= 1'b0;
        overflow_q[index] <= 1'b0;
        record_q[index]   <= '0;
      end else if (record_write[index]) begin
        valid_q[index]    <= 1'b1;
        overflow_q[index] <= 1'b0;
        record_q[index]   <= record_entry;
      end else if (valid_q[index] && overflow_types[record_q[index].err_type]) begin
        overflow_q[index] <= 1'b1;
      end
    end
  end

  // RECORD READ
  always_comb begin
    record_valid    = 1'b0;
    record_overflow = 1'b0;
    record          = '0;
    for (int index = 0; index < Records; index++) begin
      if (32'(record_index) == index) begin
        record_valid    = valid_q[index];
        record_overflow = overflow_q[index];
        record          = record_q[index];
      end
    end
  end

  // INTERRUPT
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_status_q;
  logic               irq_err_q;

  always_comb begin
    irq_set                 = '0;
    irq_set[ErrTypes-1:1]   = type_seen[ErrTypes-1:1];
    irq_set[IrqRnTimeout]   = type_seen[IrqRnTimeout] || rn_expired;
    irq_set[IrqUncontained] = uncontained_seen;
    irq_set[IrqOverflow]    = drop_any_q || full_overflow || rn_dropped;
  end

  // A cause that is set in the cycle software clears it stays set, so no fault is missed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_err_q    <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_status_clear) | irq_set;
      irq_err_q    <= ((irq_status_q & irq_enable) != '0);
    end
  end

  assign irq_status = irq_status_q;
  assign irq_err    = irq_err_q;

  // CORRECTED-ERROR COUNTERS
  logic [CeCounters-1:0][15:0] ce_count_q;
  logic [CeCounters-1:0]       ce_clear;

  assign ce_clear = {{2{ce_count_clear[1]}}, {2{ce_count_clear[0]}}};

  for (genvar counter = 0; counter < CeCounters; counter++) begin : gen_ce_count
    logic [16:0] sum;

    assign sum = {1'b0, ce_count_q[counter]} + 17'(ce_add_q[counter]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ce_count_q[counter] <= '0;
      end else if (ce_clear[counter]) begin
        ce_count_q[counter] <= '0;
      end else begin
        ce_count_q[counter] <= sum[16] ? CeCountMax : sum[15:0];
      end
    end
  end

  assign ce_count = ce_count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (Records < 1 || Records > 16) begin : gen_records_check
    $error("jun_ras: error_records must be 1 to 16");
  end

  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); reports_known :
  assert property (!$isunknown(report_valid))
  else $error("jun_ras: report_valid unknown");

  for (genvar port = 0; port < REPORTS; port++) begin : gen_report_checks
    report_typed :
    assert property (report_valid[port] |-> !$isunknown(
        report[port]
    ) && report[port].err_type != ERR_NONE)
    else $error("jun_ras: report on port %0d has no type", port);
  end

  register_controls_known :
  assert property (!$isunknown({record_clear, irq_status_clear, ce_count_clear}))
  else $error("jun_ras: clear from the registers unknown");

  write_into_free_record :
  assert property ((record_write & valid_q) == '0 && $onehot0(record_write))
  else $error("jun_ras: record write %b over valid records %b", record_write, valid_q);

  pick_recorded_or_overflow :
  assert property (pick_valid_q |-> (record_write != '0) != full_overflow)
  else $error("jun_ras: picked report neither recorded nor counted as overflow");

  overflow_only_on_valid :
  assert property ((overflow_q & ~valid_q) == '0)
  else $error("jun_ras: overflow %b on a free record, valid %b", overflow_q, valid_q);

  irq_level :
  assert property (irq_err == $past((irq_status & irq_enable) != '0))
  else $error("jun_ras: irq_err does not follow status and enable");

  irq_reserved_clear :
  assert property (!irq_status[0])
  else $error("jun_ras: reserved interrupt bit set");

  for (genvar counter = 0; counter < CeCounters; counter++) begin : gen_ce_checks
    ce_count_monotonic :
    assert property (!ce_clear[counter] |=> ce_count[counter] >= $past(ce_count[counter]))
    else $error("jun_ras: corrected-error counter %0d went down", counter);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
