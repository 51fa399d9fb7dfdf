// Error reports of the array and buffer units turned into records for jun_ras.
module jun_hn_errors
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type req_info_t = jun_pkg::req_info_t,
    parameter type err_report_t = jun_pkg::err_report_t,
    parameter int unsigned PASS_REPORTS = 13,
    localparam int unsigned DbufSlots = 8,
    localparam int unsigned DbufCheckWidth = secded_check_width(WORD_W + 1),
    localparam int unsigned EvictIndexWidth = $clog2(EVICT_MAX),
    localparam int unsigned Reports = PASS_REPORTS + 4 + DbufSlots
) (
    input logic clk,
    input logic rst_n,

    // Reports already in record form
    input logic        [PASS_REPORTS-1:0] pass_valid,
    input err_report_t [PASS_REPORTS-1:0] pass_report,

    // Line addresses of the buffer lines. Only the address of an entry is read.
    // verilator lint_off UNUSEDSIGNAL
    input req_info_t [TRACKER_MAX-1:0] entry_info,
    // verilator lint_on UNUSEDSIGNAL
    input logic [CFG.sf_victim_depth-1:0][LINE_ADDR_W-1:0] sf_victim_line,
    input logic [CFG.evict_depth-1:0][LINE_ADDR_W-1:0] evict_line,

    // Snoop filter
    input logic                        sf_valid,
    input err_type_e                   sf_type,
    input logic      [   SF_WAY_W-1:0] sf_way,
    input logic      [            7:0] sf_syndrome,
    input logic      [LINE_ADDR_W-1:0] sf_line,

    // SLC tags
    input logic                   tag_valid,
    input logic                   tag_uncorrectable,
    input logic [  SLC_WAY_W-1:0] tag_way,
    input logic [            7:0] tag_syndrome,
    input logic [LINE_ADDR_W-1:0] tag_line,

    // SLC data
    input logic                           data_valid,
    input err_type_e                      data_type,
    input logic      [   DBUF_LINE_W-1:0] data_line,   // buffer line the read went to
    input logic                           data_scrub,  // row found by the scrubber
    input logic                           data_beat,
    input logic      [WORDS_PER_BEAT-1:0] data_words,
    input logic      [DbufCheckWidth-1:0] data_syndrome,

    // Data buffer: parity per writer port, SECDED per bank, then poison on RN write data. The
    // RXDAT port's parity and poison reports come with the NodeID of the RN that sent the beat.
    input logic      [     NODE_ID_W-1:0]                     dbuf_rxdat_source,
    input logic      [DbufSlots-1:0]                     dbuf_valid,
    input err_type_e [DbufSlots-1:0]                     dbuf_type,
    input logic      [DbufSlots-1:0][   DBUF_LINE_W-1:0] dbuf_line,
    input logic      [DbufSlots-1:0]                     dbuf_beat,
    input logic      [DbufSlots-1:0][WORDS_PER_BEAT-1:0] dbuf_words,
    input logic      [DbufSlots-1:0][DbufCheckWidth-1:0] dbuf_syndrome,

    // Failed reissues of Home's data, recorded when the line is put back or dropped
    input logic                       evict_failure_valid,
    input logic       [EvictIndexWidth-1:0] evict_failure_index,
    // Only the type and syndrome are kept, because the entry holds the line.
    // verilator lint_off UNUSEDSIGNAL
    input err_report_t                evict_failure_report,
    // verilator lint_on UNUSEDSIGNAL
    input err_report_t                owner_failure_report,
    input logic                       putback_valid,
    input logic       [EvictIndexWidth-1:0] putback_index,
    input logic                       putback_dropped,
    input logic                       putback_owner,

    output logic        [Reports-1:0] report_valid,
    output err_report_t [Reports-1:0] report
);

  localparam logic [NODE_ID_W-1:0] HomeId = NODE_ID_W'(CFG.hn_node_id);
  localparam logic [NODE_ID_W-1:0] SnId = NODE_ID_W'(CFG.sn_node_id);
  localparam int unsigned SfSlot = PASS_REPORTS;
  localparam int unsigned TagSlot = PASS_REPORTS + 1;
  localparam int unsigned DataSlot = PASS_REPORTS + 2;
  localparam int unsigned DbufBase = PASS_REPORTS + 3;
  localparam int unsigned PutBackSlot = DbufBase + DbufSlots;
  localparam int unsigned DbufWriters = 3;
  localparam int unsigned DbufPoison = DbufSlots - 1;
  localparam int unsigned WordIndexWidth = $clog2(WORDS_PER_BEAT);

  // HELPERS
  function automatic logic [WordIndexWidth-1:0] first_word(input logic [WORDS_PER_BEAT-1:0] words);
    logic [WordIndexWidth-1:0] index;
    index = '0;
    for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
      if (words[word]) index = WordIndexWidth'(word);
    end
    return index;
  endfunction

  function automatic logic [ADDR_W-1:0] line_address(input logic [LINE_ADDR_W-1:0] line);
    return {line, LINE_OFFSET_W'(0)};
  endfunction

  // BUFFER LINE ADDRESSES
  logic [DbufSlots-1:0][LINE_ADDR_W-1:0] dbuf_line_addr;
  logic [DbufSlots-1:0][  NODE_ID_W-1:0] dbuf_source;

  always_comb begin
    for (int slot = 0; slot < DbufSlots; slot++) begin
      logic [DBUF_LINE_W-1:0] line;
      line                 = dbuf_line[slot];
      dbuf_line_addr[slot] = '0;
      dbuf_source[slot]    = HomeId;
      if (line < DBUF_LINE_W'(TRACKER_MAX)) begin
        dbuf_line_addr[slot] = entry_info[line[ENTRY_W-1:0]].addr[ADDR_W-1:LINE_OFFSET_W];
      end
      for (int index = 0; index < CFG.sf_victim_depth; index++) begin
        if (line == DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + index)) begin
          dbuf_line_addr[slot] = sf_victim_line[index];
        end
      end
      for (int index = 0; index < CFG.evict_depth; index++) begin
        if (line == DBUF_LINE_W'(DBUF_EVICT_BASE + index)) dbuf_line_addr[slot] = evict_line[index];
      end
      if (slot == 0 || slot == DbufPoison) dbuf_source[slot] = dbuf_rxdat_source;
      if (slot == 1) dbuf_source[slot] = SnId;
    end
  end

  // SLC DATA LINE ADDRESS
  // A read of the data array goes to the buffer line of its tracker entry, back-invalidation
  // or eviction, which names the line. A scrubbed row names no line.
  logic [LINE_ADDR_W-1:0] data_line_addr;

  always_comb begin
    data_line_addr = '0;
    if (data_line < DBUF_LINE_W'(TRACKER_MAX)) begin
      data_line_addr = entry_info[data_line[ENTRY_W-1:0]].addr[ADDR_W-1:LINE_OFFSET_W];
    end
    for (int index = 0; index < CFG.sf_victim_depth; index++) begin
      if (data_line == DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + index)) begin
        data_line_addr = sf_victim_line[index];
      end
    end
    for (int index = 0; index < CFG.evict_depth; index++) begin
      if (data_line == DBUF_LINE_W'(DBUF_EVICT_BASE + index)) data_line_addr = evict_line[index];
    end
    if (data_scrub) data_line_addr = '0;
  end

  // PUT-BACK RECORDS
  // An eviction queue entry keeps the record of its failed reissue until the put-back pass. A
  // line that no way can take is lost, so its record is uncontained.
  err_type_e [EVICT_MAX-1:0]       evict_failure_type_q;
  logic      [EVICT_MAX-1:0][15:0] evict_failure_syndrome_q;
  err_report_t                     putback_report;

  always_ff @(posedge clk) begin
    if (evict_failure_valid) begin
      evict_failure_type_q[evict_failure_index]     <= evict_failure_report.err_type;
      evict_failure_syndrome_q[evict_failure_index] <= evict_failure_report.syndrome;
    end
  end

  always_comb begin
    putback_report = owner_failure_report;
    if (!putback_owner) begin
      putback_report.err_type = evict_failure_type_q[putback_index];
      putback_report.addr     = '0;
      for (int index = 0; index < CFG.evict_depth; index++) begin
        if (putback_index == EvictIndexWidth'(index)) begin
          putback_report.addr = line_address(evict_line[index]);
        end
      end
      putback_report.source   = (putback_report.err_type == ERR_SN_TIMEOUT) ? HomeId : SnId;
      putback_report.syndrome = evict_failure_syndrome_q[putback_index];
    end
    putback_report.severity = putback_dropped ? SEV_UNCONTAINED : SEV_DEFERRED;
  end

  // RECORDS
  logic        [Reports-1:0] next_valid;
  err_report_t [Reports-1:0] next_report;

  always_comb begin
    next_valid                     = '0;
    next_report                    = '0;

    next_valid[PASS_REPORTS-1:0]   = pass_valid;
    next_report[PASS_REPORTS-1:0]  = pass_report;

    next_valid[SfSlot]             = sf_valid;
    next_report[SfSlot].err_type   = sf_type;
    next_report[SfSlot].severity   = (sf_type == ERR_SF_CE) ? SEV_CORRECTED : SEV_DEFERRED;
    next_report[SfSlot].addr       = line_address(sf_line);
    next_report[SfSlot].source     = HomeId;
    next_report[SfSlot].syndrome   = {sf_syndrome, 4'b0, sf_way};

    next_valid[TagSlot]            = tag_valid;
    next_report[TagSlot].err_type  = ERR_SLC_TAG;
    next_report[TagSlot].severity  = tag_uncorrectable ? SEV_UNCONTAINED : SEV_CORRECTED;
    next_report[TagSlot].addr      = line_address(tag_line);
    next_report[TagSlot].source    = HomeId;
    next_report[TagSlot].syndrome  = {tag_syndrome, 3'b0, tag_uncorrectable, tag_way};

    next_valid[DataSlot]           = data_valid;
    next_report[DataSlot].err_type = data_type;
    next_report[DataSlot].addr     = line_address(data_line_addr);
    next_report[DataSlot].severity = (data_type == ERR_SLC_DATA_CE) ? SEV_CORRECTED : SEV_DEFERRED;
    next_report[DataSlot].source   = HomeId;
    next_report[DataSlot].syndrome = {data_syndrome, 5'b0, data_beat, first_word(data_words)};

    next_valid[PutBackSlot]  = putback_valid;
    next_report[PutBackSlot] = putback_report;

    for (int slot = 0; slot < DbufSlots; slot++) begin
      next_valid[DbufBase+slot]           = dbuf_valid[slot];
      next_report[DbufBase+slot].err_type = dbuf_type[slot];
      next_report[DbufBase+slot].addr     = line_address(dbuf_line_addr[slot]);
      next_report[DbufBase+slot].source   = dbuf_source[slot];
      if (slot < DbufWriters || slot == DbufPoison) begin
        next_report[DbufBase+slot].severity = SEV_DEFERRED;
        next_report[DbufBase+slot].syndrome = {10'b0, slot == 1, dbuf_beat[slot], dbuf_words[slot]};
      end else begin
        next_report[DbufBase+slot].severity =
            (dbuf_type[slot] == ERR_DBUF_CE) ? SEV_CORRECTED : SEV_DEFERRED;
        next_report[DbufBase+slot].syndrome = {
          dbuf_syndrome[slot], 5'b0, dbuf_beat[slot], first_word(dbuf_words[slot])
        };
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_valid <= '0;
    end else begin
      report_valid <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Reports; slot++) begin
      if (next_valid[slot]) report[slot] <= next_report[slot];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Report inputs
  reports_known :
  assert property (!$isunknown(next_valid))
  else $error("jun_hn_errors: report valid unknown");

  dbuf_line_held :
  assert property (dbuf_valid[0] |-> dbuf_line[0] < DBUF_LINE_W'(DBUF_LINES_MAX))
  else $error("jun_hn_errors: parity report names line %0d", dbuf_line[0]);

  poison_line_held :
  assert property (dbuf_valid[DbufPoison] |-> dbuf_line[DbufPoison] < DBUF_LINE_W'(TRACKER_MAX))
  else $error("jun_hn_errors: write data poison report names line %0d", dbuf_line[DbufPoison]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
