// Directed flows through jun_sn against a scripted subordinate, with expectations from the SN rules.
module tb_sn;
  import jun_pkg::*;

  function automatic jun_cfg_t small_cfg();
    jun_cfg_t cfg;
    cfg = JUN_CFG_DEFAULT;
    cfg.sn_slots = 4;
    cfg.link_depth = 4;
    return cfg;
  endfunction

  localparam jun_cfg_t Cfg = small_cfg();
  localparam int unsigned Slots = Cfg.sn_slots;
  localparam int unsigned Latency = 2;
  localparam int unsigned CycleLimit = 40000;
  localparam int unsigned Wait = 400;  // cycles allowed for any one awaited message
  localparam logic [NODE_ID_W-1:0] HomeId = NODE_ID_W'(Cfg.hn_node_id);
  localparam logic [NODE_ID_W-1:0] SnId = NODE_ID_W'(Cfg.sn_node_id);
  localparam logic [NODE_ID_W-1:0] Requester = NODE_ID_W'(5);
  localparam int unsigned EvictIndexWidth = $clog2(EVICT_MAX);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit pass, input string what);
    checks++;
    if (!pass) begin
      errors++;
      $error("tb_sn cycle %0d: %s", cycle, what);
    end
  endfunction

  // DUT PORTS
  logic                              sn_txreq_flit_valid;
  req_flit_t                         sn_txreq_flit;
  logic                              sn_txreq_credit_return;
  logic                              sn_txdat_flit_valid;
  dat_flit_t                         sn_txdat_flit;
  logic                              sn_txdat_credit_return;
  logic                              sn_rxrsp_flit_valid;
  rsp_flit_t                         sn_rxrsp_flit;
  logic                              sn_rxrsp_credit_return;
  logic                              sn_rxdat_flit_valid;
  dat_flit_t                         sn_rxdat_flit;
  logic                              sn_rxdat_credit_return;
  logic                              req_valid;
  logic                              req_ready;
  sn_req_t                           req;
  logic        [       TXN_ID_W-1:0] req_txn_id;
  logic                              owner_release_valid;
  logic        [        ENTRY_W-1:0] owner_release_entry;
  logic        [       TXN_ID_W-1:0] lookup_txn_id;
  logic                              lookup_live;
  logic        [    LINE_ADDR_W-1:0] lookup_line;
  logic                              evict_write_valid;
  logic                              evict_write_ready;
  logic        [EvictIndexWidth-1:0] evict_write_index;
  logic        [    LINE_ADDR_W-1:0] evict_write_line;
  logic                              evict_done_valid;
  logic        [EvictIndexWidth-1:0] evict_done_index;
  logic                              evict_done_error;
  err_report_t                       evict_done_report;
  logic                              evict_write_reissue;
  logic                              dbuf_read_valid;
  logic        [    DBUF_LINE_W-1:0] dbuf_read_line;
  logic                              dbuf_read_beat;
  logic                              dbuf_read_rsp_valid;
  dbuf_beat_t                        dbuf_read_data;
  logic                              dbuf_write_valid;
  dbuf_write_t                       dbuf_write;
  logic                              event_valid;
  logic        [    DBUF_LINE_W-1:0] event_owner;
  logic                              event_comp;
  logic                              event_dbid;
  logic                              event_comp_cmo;
  logic                              event_dbid_notice;
  logic                              event_data_notice;
  logic                              event_persist_notice;
  resp_err_e                         event_resp_err;
  logic                              event_data_fault;
  logic                              done_valid;
  logic        [    DBUF_LINE_W-1:0] done_owner;
  resp_err_e                         done_resp_err;
  logic                              done_aborted;
  logic                              done_read_data;
  logic                              done_comp;
  logic                              done_comp_arrived;
  logic                              done_comp_cmo;
  logic                              done_dbid_notice;
  logic                              done_data_notice;
  logic                              done_persist_notice;
  logic                              done_data_fault;
  logic                              done_put_back;
  logic                              retry_valid;
  logic        [    DBUF_LINE_W-1:0] retry_owner;
  resp_err_e                         retry_resp_err;
  logic                              retry_aborted;
  logic                              put_back_valid;
  logic        [    DBUF_LINE_W-1:0] put_back_owner;
  logic        [    LINE_ADDR_W-1:0] put_back_line;
  err_report_t                       put_back_report;
  logic                              put_back_done;
  logic        [Slots-1:0]           wait_abort;
  logic        [          Slots-1:0] wait_start;
  logic        [          Slots-1:0] wait_stop;
  logic        [        SN_SLOT_W:0] free_slots;
  logic        [                3:0] error_valid;
  err_report_t [                3:0] error_report;

  jun_sn #(
      .CFG(Cfg)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .link_enable           (1'b1),
      .sn_txreq_flit_valid   (sn_txreq_flit_valid),
      .sn_txreq_flit         (sn_txreq_flit),
      .sn_txreq_credit_return(sn_txreq_credit_return),
      .sn_txdat_flit_valid   (sn_txdat_flit_valid),
      .sn_txdat_flit         (sn_txdat_flit),
      .sn_txdat_credit_return(sn_txdat_credit_return),
      .sn_rxrsp_flit_valid   (sn_rxrsp_flit_valid),
      .sn_rxrsp_flit         (sn_rxrsp_flit),
      .sn_rxrsp_credit_return(sn_rxrsp_credit_return),
      .sn_rxdat_flit_valid   (sn_rxdat_flit_valid),
      .sn_rxdat_flit         (sn_rxdat_flit),
      .sn_rxdat_credit_return(sn_rxdat_credit_return),
      .sn_error_poison       (1'b0),
      .req_valid             (req_valid),
      .req_ready             (req_ready),
      .req                   (req),
      .req_reissue           (1'b0),
      .req_txn_id            (req_txn_id),
      .owner_release_valid   (owner_release_valid),
      .owner_release_entry   (owner_release_entry),
      .lookup_txn_id         (lookup_txn_id),
      .lookup_live           (lookup_live),
      .lookup_line           (lookup_line),
      .evict_write_valid     (evict_write_valid),
      .evict_write_ready     (evict_write_ready),
      .evict_write_index     (evict_write_index),
      .evict_write_line      (evict_write_line),
      .evict_write_reissue   (evict_write_reissue),
      .evict_done_valid      (evict_done_valid),
      .evict_done_index      (evict_done_index),
      .evict_done_error      (evict_done_error),
      .evict_done_report     (evict_done_report),
      .dbuf_read_valid       (dbuf_read_valid),
      .dbuf_read_ready       (1'b1),
      .dbuf_read_line        (dbuf_read_line),
      .dbuf_read_beat        (dbuf_read_beat),
      .dbuf_read_rsp_valid   (dbuf_read_rsp_valid),
      .dbuf_read_data        (dbuf_read_data),
      .dbuf_write_valid      (dbuf_write_valid),
      .dbuf_write_ready      (1'b1),
      .dbuf_write            (dbuf_write),
      .event_valid           (event_valid),
      .event_owner           (event_owner),
      .event_comp            (event_comp),
      .event_dbid            (event_dbid),
      .event_comp_cmo        (event_comp_cmo),
      .event_dbid_notice     (event_dbid_notice),
      .event_data_notice     (event_data_notice),
      .event_persist_notice  (event_persist_notice),
      .event_resp_err        (event_resp_err),
      .event_data_fault      (event_data_fault),
      .done_valid            (done_valid),
      .done_owner            (done_owner),
      .done_resp_err         (done_resp_err),
      .done_aborted          (done_aborted),
      .done_read_data        (done_read_data),
      .done_comp             (done_comp),
      .done_comp_arrived     (done_comp_arrived),
      .done_comp_cmo         (done_comp_cmo),
      .done_dbid_notice      (done_dbid_notice),
      .done_data_notice      (done_data_notice),
      .done_persist_notice   (done_persist_notice),
      .done_data_fault       (done_data_fault),
      .done_put_back         (done_put_back),
      .retry_valid           (retry_valid),
      .retry_owner           (retry_owner),
      .retry_resp_err        (retry_resp_err),
      .retry_aborted         (retry_aborted),
      .put_back_valid        (put_back_valid),
      .put_back_owner        (put_back_owner),
      .put_back_line         (put_back_line),
      .put_back_report       (put_back_report),
      .put_back_done         (put_back_done),
      .wait_start            (wait_start),
      .wait_stop             (wait_stop),
      .wait_abort            (wait_abort),
      .free_slots            (free_slots),
      .error_valid           (error_valid),
      .error_report          (error_report)
  );

  // DATA BUFFER
  // Every read is answered after the fixed latency with a pattern of line and beat.
  function automatic dbuf_beat_t pattern(input logic [DBUF_LINE_W-1:0] line, input logic beat);
    dbuf_beat_t value;
    value = '0;
    value.byte_enable = '1;
    value.data = {8{DBUF_LINE_W'(line), beat, 24'h5A5A00}};
    return value;
  endfunction

  logic       [Latency-1:0] read_pipe_valid;
  dbuf_beat_t [Latency-1:0] read_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe_valid <= '0;
    end else begin
      read_pipe_valid <= {read_pipe_valid[Latency-2:0], dbuf_read_valid};
      read_pipe       <= {read_pipe[Latency-2:0], pattern(dbuf_read_line, dbuf_read_beat)};
    end
  end

  assign dbuf_read_rsp_valid = read_pipe_valid[Latency-1];
  assign dbuf_read_data      = read_pipe[Latency-1];

  // SUBORDINATE LINKS
  // Home's transmitters get a credit back for each flit taken. txdat_hold withholds them.
  bit txdat_hold = 0;
  int txdat_owed = 0;
  int rsp_credits = 0;
  req_flit_t txreq_seen[$];
  dat_flit_t txdat_seen[$];
  int unsigned txdat_cycle[$];
  rsp_flit_t rsp_out[$];

  // Credits from Home's receivers are counted from reset on.
  always @(posedge clk) begin
    if (rst_n && sn_rxrsp_credit_return) rsp_credits++;
  end

  initial begin
    sn_txreq_credit_return = 1'b0;
    sn_txdat_credit_return = 1'b0;
    sn_rxrsp_flit_valid    = 1'b0;
    sn_rxrsp_flit          = '0;
    sn_rxdat_flit_valid    = 1'b0;
    sn_rxdat_flit          = '0;
    @(posedge rst_n);
    for (int credit = 0; credit < Cfg.link_depth; credit++) begin
      @(posedge clk);
      sn_txreq_credit_return <= 1'b1;
      sn_txdat_credit_return <= 1'b1;
    end
    @(posedge clk);
    sn_txreq_credit_return <= 1'b0;
    sn_txdat_credit_return <= 1'b0;
    forever begin
      @(posedge clk);
      sn_txreq_credit_return <= sn_txreq_flit_valid;
      if (sn_txreq_flit_valid) txreq_seen.push_back(sn_txreq_flit);
      if (sn_txdat_flit_valid) begin
        txdat_seen.push_back(sn_txdat_flit);
        txdat_cycle.push_back(cycle);
        txdat_owed++;
      end
      sn_txdat_credit_return <= !txdat_hold && txdat_owed > 0;
      if (!txdat_hold && txdat_owed > 0) txdat_owed--;
      sn_rxrsp_flit_valid <= 1'b0;
      if (rsp_credits > 0 && rsp_out.size() > 0) begin
        sn_rxrsp_flit_valid <= 1'b1;
        sn_rxrsp_flit <= rsp_out.pop_front();
        rsp_credits--;
      end
    end
  end

  // MONITORS
  typedef struct {
    int unsigned cycle;
    logic [DBUF_LINE_W-1:0] owner;
    logic comp;
    logic comp_cmo;
    logic dbid_notice;
    logic data_notice;
    logic persist_notice;
    resp_err_e resp_err;
  } event_record_t;

  typedef struct {
    int unsigned cycle;
    logic [DBUF_LINE_W-1:0] owner;
    resp_err_e resp_err;
    logic comp;
    logic comp_cmo;
    logic dbid_notice;
    logic data_notice;
    logic persist_notice;
    logic put_back;
  } done_record_t;

  event_record_t events[$];
  done_record_t dones[$];
  err_report_t failures[$];
  err_report_t protocol_errors[$];
  int evict_errors[$];
  int retries[$];  // owner, RespErr and aborted, packed
  bit retry_comps[$];  // Comp or CompDBIDResp arrived, one per retry

  always @(posedge clk) begin
    if (rst_n && event_valid && (event_comp || event_comp_cmo || event_dbid_notice ||
                                 event_data_notice || event_persist_notice)) begin
      events.push_back('{cycle, event_owner, event_comp, event_comp_cmo, event_dbid_notice,
                       event_data_notice, event_persist_notice, event_resp_err});
    end
    if (rst_n && done_valid) begin
      dones.push_back('{cycle, done_owner, done_resp_err, done_comp, done_comp_cmo,
                      done_dbid_notice, done_data_notice, done_persist_notice, done_put_back});
    end
    if (rst_n && error_valid[3]) failures.push_back(error_report[3]);
    if (rst_n && error_valid[0]) protocol_errors.push_back(error_report[0]);
    if (rst_n && evict_done_valid) evict_errors.push_back(int'(evict_done_error));
    if (rst_n && retry_valid) begin
      retries.push_back({retry_aborted, retry_resp_err, retry_owner});
      retry_comps.push_back(done_comp_arrived);
    end
  end

  // HELPERS
  task automatic issue(input sn_req_t request, output logic [TXN_ID_W-1:0] txn_id);
    req <= request;
    req_valid <= 1'b1;
    do @(posedge clk); while (!req_ready);
    txn_id = req_txn_id;
    req_valid <= 1'b0;
  endtask

  function automatic sn_req_t make_req(input req_opcode_e opcode, input int owner,
                                       input logic [LINE_ADDR_W-1:0] line, input logic dwt,
                                       input logic direct);
    sn_req_t request;
    request = '0;
    request.owner = DBUF_LINE_W'(owner);
    request.opcode = opcode;
    request.do_dwt = dwt;
    request.direct = direct;
    request.addr = {line, LINE_OFFSET_W'(0)};
    request.size = SIZE_W'(6);
    request.mem_attr.cacheable = 1'b1;
    request.qos = QOS_W'(owner);
    request.return_nid = Requester;
    request.return_txn_id = TXN_ID_W'(owner + 1);
    request.tag_op = TAG_OP_INVALID;
    return request;
  endfunction

  task automatic take_txreq(output req_flit_t flit, input string what);
    int unsigned start;
    start = cycle;
    while (txreq_seen.size() == 0 && cycle < start + Wait) @(posedge clk);
    check(txreq_seen.size() > 0, $sformatf("%s: no request on SN TXREQ", what));
    flit = (txreq_seen.size() > 0) ? txreq_seen.pop_front() : '0;
  endtask

  task automatic send_rsp(input rsp_opcode_e opcode, input logic [TXN_ID_W-1:0] txn_id,
                          input resp_err_e resp_err, input logic [DBID_W-1:0] dbid,
                          input logic [2:0] resp);
    rsp_flit_t flit;
    flit = '0;
    flit.tgt_id = HomeId;
    flit.src_id = SnId;
    flit.txn_id = txn_id;
    flit.opcode = opcode;
    flit.resp_err = resp_err;
    flit.dbid = dbid;
    flit.resp = resp;
    rsp_out.push_back(flit);
  endtask

  task automatic settle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // The two beats of one write, in order, with the buffered data of the owner
  task automatic take_write_data(input logic [DBID_W-1:0] dbid, input int owner, input string what,
                                 output int unsigned last_cycle);
    int unsigned start;
    start = cycle;
    while (txdat_seen.size() < 2 && cycle < start + Wait) @(posedge clk);
    check(txdat_seen.size() >= 2, $sformatf("%s: write data missing", what));
    last_cycle = 0;
    for (int beat = 0; beat < 2 && txdat_seen.size() > 0; beat++) begin
      dat_flit_t flit;
      flit = txdat_seen.pop_front();
      last_cycle = txdat_cycle.pop_front();
      check(
          flit.opcode == NON_COPY_BACK_WR_DATA && flit.txn_id == TXN_ID_W'(dbid) &&
                flit.beat == beat[0] && flit.tgt_id == SnId && flit.src_id == HomeId,
          $sformatf("%s: beat %0d opcode %s TxnID %0d", what, beat, flit.opcode.name(), flit.txn_id
          ));
      check(flit.data == pattern(DBUF_LINE_W'(owner), beat[0]).data, $sformatf(
            "%s: beat %0d data is not the owner's buffer line", what, beat));
    end
  endtask

  task automatic expect_event(input int owner, input string kind, input resp_err_e resp_err,
                              input string what, output int unsigned at);
    int unsigned start;
    event_record_t record;
    bit found;
    int hit;
    start = cycle;
    found = 0;
    at = 0;
    while (!found && cycle < start + Wait) begin
      hit = -1;
      for (int index = 0; index < events.size(); index++) begin
        record = events[index];
        if (hit < 0 && record.owner == DBUF_LINE_W'(owner) &&
            ((kind == "comp" && record.comp) || (kind == "cmo" && record.comp_cmo) ||
             (kind == "dbid" && record.dbid_notice) || (kind == "data" && record.data_notice) ||
             (kind == "persist" && record.persist_notice))) begin
          hit = index;
        end
      end
      if (hit >= 0) begin
        record = events[hit];
        events.delete(hit);
        found = 1;
        at = record.cycle;
        check(record.resp_err == resp_err, $sformatf(
              "%s: %s event RespErr %s, expected %s",
              what,
              kind,
              record.resp_err.name(),
              resp_err.name()
              ));
      end else begin
        @(posedge clk);
      end
    end
    check(found, $sformatf("%s: no %s event for owner %0d", what, kind, owner));
  endtask

  task automatic expect_done(input int owner, input resp_err_e resp_err, input string what,
                             output done_record_t record);
    int unsigned start;
    start = cycle;
    while (dones.size() == 0 && cycle < start + Wait) @(posedge clk);
    check(dones.size() > 0, $sformatf("%s: no completion", what));
    record = '{resp_err: RESP_ERR_OK, default: '0};
    if (dones.size() > 0) record = dones.pop_front();
    check(record.owner == DBUF_LINE_W'(owner), $sformatf(
          "%s: completion of owner %0d, expected %0d", what, record.owner, owner));
    check(record.resp_err == resp_err, $sformatf(
          "%s: completion RespErr %s, expected %s", what, record.resp_err.name(), resp_err.name()));
  endtask

  task automatic expect_no_done(input int unsigned cycles, input string what);
    settle(cycles);
    check(dones.size() == 0, $sformatf("%s: completion before every message is in", what));
  endtask

  task automatic expect_quiet(input string what);
    settle(20);
    check(events.size() == 0, $sformatf("%s: %0d events left over", what, events.size()));
    check(dones.size() == 0, $sformatf("%s: %0d completions left over", what, dones.size()));
    check(txreq_seen.size() == 0, $sformatf("%s: %0d extra requests", what, txreq_seen.size()));
    check(txdat_seen.size() == 0, $sformatf("%s: %0d extra data beats", what, txdat_seen.size()));
    check(retries.size() == 0, $sformatf("%s: %0d unexpected retries", what, retries.size()));
    check(free_slots == (SN_SLOT_W + 1)'(Slots), $sformatf(
          "%s: %0d slots free at rest", what, free_slots));
  endtask

  function automatic void check_request(input req_flit_t flit, input req_opcode_e opcode,
                                        input logic [LINE_ADDR_W-1:0] line, input logic dwt,
                                        input logic direct, input int owner, input string what);
    check(flit.opcode == opcode, $sformatf(
          "%s: opcode %s, expected %s", what, flit.opcode.name(), opcode.name()));
    check(flit.addr == {line, LINE_OFFSET_W'(0)} && flit.tgt_id == SnId && flit.src_id == HomeId,
          $sformatf("%s: address or node IDs", what));
    check(flit.do_dwt == dwt, $sformatf("%s: DoDWT %0d", what, flit.do_dwt));
    if (direct) begin
      check(flit.return_nid == Requester && flit.return_txn_id == TXN_ID_W'(owner + 1), $sformatf(
            "%s: return IDs are not the requester's", what));
    end else begin
      check(flit.return_nid == HomeId && flit.return_txn_id == flit.txn_id, $sformatf(
            "%s: return IDs are not Home's", what));
    end
    check(flit.txn_id >= TXN_ID_W'(64), $sformatf("%s: TxnID %0d below 64", what, flit.txn_id));
  endfunction

  // FLOWS
  // A CMO sent alone gets one Comp.
  task automatic cmo_alone(input req_opcode_e opcode, input int owner, input resp_err_e resp_err);
    logic [TXN_ID_W-1:0] txn_id;
    req_flit_t flit;
    done_record_t record;
    int unsigned at;
    string what;
    what = $sformatf("%s alone, %s", opcode.name(), resp_err.name());
    issue(make_req(opcode, owner, LINE_ADDR_W'(owner * 3 + 100), 1'b0, 1'b0), txn_id);
    take_txreq(flit, what);
    check_request(flit, opcode, LINE_ADDR_W'(owner * 3 + 100), 1'b0, 1'b0, owner, what);
    check(flit.txn_id == txn_id, $sformatf("%s: TxnID differs from req_txn_id", what));
    settle(5);
    check(free_slots == (SN_SLOT_W + 1)'(Slots - 1), $sformatf("%s: slot not in use", what));
    send_rsp(COMP, flit.txn_id, resp_err, '0, '0);
    expect_event(owner, "comp", resp_err, what, at);
    expect_done(owner, resp_err, what, record);
    check(record.comp && !record.comp_cmo && !record.persist_notice, $sformatf(
          "%s: completion flags", what));
    if (resp_err != RESP_ERR_OK) begin
      settle(2);
      check(failures.size() == 1, $sformatf("%s: %0d failure records", what, failures.size()));
      if (failures.size() > 0) begin
        err_report_t report;
        report = failures.pop_front();
        check(
            report.err_type == ((resp_err == RESP_ERR_NDERR) ? ERR_SN_NDERR : ERR_SN_DERR) &&
                  report.addr == {LINE_ADDR_W'(owner * 3 + 100), LINE_OFFSET_W'(0)} &&
                  report.source == SnId && report.syndrome[9:8] == 2'b00 &&
                  report.syndrome[7:0] == flit.txn_id,
            $sformatf("%s: failure record", what));
      end
    end
    expect_quiet(what);
  endtask

  // CleanSharedPersistSep with Persist from the SN: Comp and the Persist notice, in either order
  task automatic persist_sep_alone(input bit notice_first, input resp_err_e resp_err);
    logic [TXN_ID_W-1:0] txn_id;
    req_flit_t flit;
    done_record_t record;
    int unsigned at;
    string what;
    what = $sformatf("CleanSharedPersistSep alone, notice first %0d, %s", notice_first,
                     resp_err.name());
    issue(make_req(CLEAN_SHARED_PERSIST_SEP, 9, LINE_ADDR_W'(77), 1'b0, 1'b1), txn_id);
    take_txreq(flit, what);
    check_request(flit, CLEAN_SHARED_PERSIST_SEP, LINE_ADDR_W'(77), 1'b0, 1'b1, 9, what);
    if (notice_first) send_rsp(SN_NOTICE, flit.txn_id, resp_err, '0, 3'(NOTICE_PERSIST));
    else send_rsp(COMP, flit.txn_id, resp_err, '0, '0);
    expect_no_done(30, what);
    if (notice_first) send_rsp(COMP, flit.txn_id, RESP_ERR_OK, '0, '0);
    else send_rsp(SN_NOTICE, flit.txn_id, RESP_ERR_OK, '0, 3'(NOTICE_PERSIST));
    expect_event(9, "persist", notice_first ? resp_err : RESP_ERR_OK, what, at);
    expect_event(9, "comp", notice_first ? RESP_ERR_OK : resp_err, what, at);
    expect_done(9, resp_err, what, record);
    check(record.comp && record.persist_notice, $sformatf("%s: completion flags", what));
    settle(2);
    if (resp_err != RESP_ERR_OK) void'(failures.pop_front());
    expect_quiet(what);
  endtask

  // Write with CMO without DWT: DBIDResp or CompDBIDResp, data from Home, Comp, CompCMO and,
  // for the persist forms, the Persist notice.
  task automatic combined_home(input req_opcode_e opcode, input bit comp_dbid);
    localparam resp_err_e resp_err = RESP_ERR_OK;
    logic [TXN_ID_W-1:0] txn_id;
    req_flit_t flit;
    done_record_t record;
    int unsigned last_beat;
    int unsigned comp_at;
    int unsigned at;
    bit persist;
    string what;
    persist = opcode inside {WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP, WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP};
    what = $sformatf("%s from Home, CompDBIDResp %0d", opcode.name(), comp_dbid);
    issue(make_req(opcode, 12, LINE_ADDR_W'(200), 1'b0, persist), txn_id);
    take_txreq(flit, what);
    check_request(flit, opcode, LINE_ADDR_W'(200), 1'b0, persist, 12, what);
    if (persist) send_rsp(SN_NOTICE, flit.txn_id, RESP_ERR_OK, '0, 3'(NOTICE_PERSIST));
    send_rsp(comp_dbid ? COMP_DBID_RESP : DBID_RESP, flit.txn_id,
             comp_dbid ? resp_err : RESP_ERR_OK, DBID_W'(41), '0);
    take_write_data(DBID_W'(41), 12, what, last_beat);
    if (!comp_dbid) send_rsp(COMP, flit.txn_id, resp_err, '0, '0);
    expect_event(12, "comp", resp_err, what, comp_at);
    // CompDBIDResp counts as the write's Comp only once both beats have left.
    check(comp_at > last_beat, $sformatf(
          "%s: Comp event at %0d, last beat at %0d", what, comp_at, last_beat));
    expect_no_done(20, what);
    send_rsp(COMP_CMO, flit.txn_id, RESP_ERR_OK, '0, '0);
    expect_event(12, "cmo", RESP_ERR_OK, what, at);
    if (persist) expect_event(12, "persist", RESP_ERR_OK, what, at);
    expect_done(12, resp_err, what, record);
    check(record.comp && record.comp_cmo && record.persist_notice == persist, $sformatf(
          "%s: completion flags", what));
    expect_quiet(what);
  endtask

  // Write with CMO and DWT: the DBIDResp notice, Comp, CompCMO and, for the persist forms, the
  // Persist notice. No data leaves Home.
  task automatic combined_dwt(input req_opcode_e opcode, input resp_err_e resp_err);
    logic [TXN_ID_W-1:0] txn_id;
    req_flit_t flit;
    done_record_t record;
    int unsigned at;
    bit persist;
    string what;
    persist = opcode inside {WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP, WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP};
    what = $sformatf("%s with DWT, %s", opcode.name(), resp_err.name());
    issue(make_req(opcode, 20, LINE_ADDR_W'(300), 1'b1, 1'b1), txn_id);
    take_txreq(flit, what);
    check_request(flit, opcode, LINE_ADDR_W'(300), 1'b1, 1'b1, 20, what);
    send_rsp(SN_NOTICE, flit.txn_id, RESP_ERR_OK, '0, 3'(NOTICE_DBID_RESP));
    send_rsp(COMP, flit.txn_id, resp_err, '0, '0);
    expect_event(20, "dbid", RESP_ERR_OK, what, at);
    expect_event(20, "comp", resp_err, what, at);
    if (persist) begin
      send_rsp(COMP_CMO, flit.txn_id, RESP_ERR_OK, '0, '0);
      expect_no_done(20, what);
      send_rsp(SN_NOTICE, flit.txn_id, RESP_ERR_OK, '0, 3'(NOTICE_PERSIST));
      expect_event(20, "persist", RESP_ERR_OK, what, at);
    end else begin
      expect_no_done(20, what);
      send_rsp(COMP_CMO, flit.txn_id, RESP_ERR_OK, '0, '0);
    end
    expect_event(20, "cmo", RESP_ERR_OK, what, at);
    expect_done(20, resp_err, what, record);
    check(record.comp && record.comp_cmo && record.dbid_notice && record.persist_notice == persist,
          $sformatf("%s: completion flags", what));
    settle(2);
    check(txdat_seen.size() == 0, $sformatf("%s: Home sent data for a DWT write", what));
    if (resp_err != RESP_ERR_OK) begin
      check(failures.size() == 1 && failures[0].syndrome[9:8] == 2'b00, $sformatf(
            "%s: one failure record without reissue bits", what));
      void'(failures.pop_front());
    end
    expect_quiet(what);
  endtask

  // Write of Home's data, failing on the first attempt and, if twice, on the second. The second
  // attempt is the plain write, with Home's return IDs.
  task automatic write_fails(input req_opcode_e opcode, input int failures_wanted);
    logic [TXN_ID_W-1:0] txn_id;
    req_flit_t flit;
    req_flit_t again;
    done_record_t record;
    int unsigned last_beat;
    int unsigned at;
    string what;
    bit persist;
    bit combined;
    req_opcode_e plain;
    persist = opcode inside {WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP, WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP};
    combined = !(opcode inside {WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL});
    plain = (opcode inside {WRITE_NO_SNP_PTL, WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
                            WRITE_NO_SNP_PTL_CLEAN_INV}) ? WRITE_NO_SNP_PTL : WRITE_NO_SNP_FULL;
    what = $sformatf("%s failing %0d times", opcode.name(), failures_wanted);
    issue(make_req(opcode, 30, LINE_ADDR_W'(400), 1'b0, persist), txn_id);
    take_txreq(flit, what);
    check_request(flit, opcode, LINE_ADDR_W'(400), 1'b0, persist, 30, what);
    send_rsp(DBID_RESP, flit.txn_id, RESP_ERR_OK, DBID_W'(7), '0);
    take_write_data(DBID_W'(7), 30, what, last_beat);
    send_rsp(COMP, flit.txn_id, RESP_ERR_NDERR, '0, '0);
    expect_event(30, "comp", RESP_ERR_NDERR, what, at);
    if (combined) begin
      send_rsp(COMP_CMO, flit.txn_id, RESP_ERR_OK, '0, '0);
      expect_event(30, "cmo", RESP_ERR_OK, what, at);
    end
    if (persist) begin
      send_rsp(SN_NOTICE, flit.txn_id, RESP_ERR_OK, '0, 3'(NOTICE_PERSIST));
      expect_event(30, "persist", RESP_ERR_OK, what, at);
    end

    // The plain write again, with a new TxnID
    take_txreq(again, what);
    check_request(again, plain, LINE_ADDR_W'(400), 1'b0, 1'b0, 30, what);
    check(retries.size() == 1 && retries[0] == {1'b0, RESP_ERR_NDERR, DBUF_LINE_W'(30)}, $sformatf(
          "%s: first failure not reported", what));
    check(retry_comps.size() == 1 && retry_comps[0], $sformatf(
          "%s: first failure does not report its Comp", what));
    retries.delete();
    retry_comps.delete();
    check(again.txn_id != flit.txn_id && again.txn_id[SN_SLOT_W-1:0] == flit.txn_id[SN_SLOT_W-1:0],
          $sformatf("%s: second TxnID %0d after %0d", what, again.txn_id, flit.txn_id));
    check(again.size == flit.size && again.mem_attr == flit.mem_attr && again.qos == flit.qos,
          $sformatf("%s: second request differs", what));
    check(
        failures.size() == 1 && failures[0].err_type == ERR_SN_NDERR &&
              failures[0].syndrome[9:8] == 2'b01 && failures[0].syndrome[7:0] == flit.txn_id,
        $sformatf("%s: record of the first failure", what));
    void'(failures.pop_front());
    check(dones.size() == 0, $sformatf("%s: completion before the second attempt", what));

    // A late DBIDResp for the first TxnID is answered with WriteDataCancel, both beats.
    send_rsp(DBID_RESP, flit.txn_id, RESP_ERR_OK, DBID_W'(99), '0);
    begin
      int unsigned start;
      start = cycle;
      while (txdat_seen.size() < 2 && cycle < start + Wait) @(posedge clk);
      check(txdat_seen.size() == 2, $sformatf(
            "%s: %0d WriteDataCancel beats for the old TxnID", what, txdat_seen.size()));
      for (int beat = 0; beat < 2 && txdat_seen.size() > 0; beat++) begin
        dat_flit_t cancel;
        cancel = txdat_seen.pop_front();
        void'(txdat_cycle.pop_front());
        check(
            cancel.opcode == WRITE_DATA_CANCEL && cancel.txn_id == TXN_ID_W'(99) &&
                  cancel.beat == beat[0] && cancel.byte_enable == '0,
            $sformatf("%s: WriteDataCancel beat %0d", what, beat));
      end
      settle(3);
      check(protocol_errors.size() == 1, $sformatf("%s: late DBIDResp not logged", what));
      protocol_errors.delete();
    end

    send_rsp(COMP_DBID_RESP, again.txn_id, (failures_wanted > 1) ? RESP_ERR_DERR : RESP_ERR_OK,
             DBID_W'(8), '0);
    take_write_data(DBID_W'(8), 30, what, last_beat);
    settle(20);
    check(events.size() == 0, $sformatf("%s: second Comp reported again", what));
    if (failures_wanted > 1) begin
      // The record of the second failure waits for the put-back outcome, so it comes with the
      // put-back request instead of on the record port.
      check(failures.size() == 0, $sformatf("%s: second failure recorded before its put-back",
                                            what));
      check(
          put_back_valid && put_back_owner == DBUF_LINE_W'(30) &&
                put_back_line == LINE_ADDR_W'(400),
          $sformatf("%s: put-back request", what));
      check(
          put_back_report.err_type == ERR_SN_DERR && put_back_report.severity == SEV_DEFERRED &&
                put_back_report.syndrome[9:8] == 2'b10 &&
                put_back_report.syndrome[7:0] == again.txn_id &&
                put_back_report.addr == {LINE_ADDR_W'(400), LINE_OFFSET_W'(0)} &&
                put_back_report.source == SnId,
          $sformatf("%s: record of the second failure", what));
      expect_no_done(50, what);
      check(put_back_valid, $sformatf("%s: put-back request dropped", what));
      @(posedge clk);
      put_back_done <= 1'b1;
      @(posedge clk);
      put_back_done <= 1'b0;
      expect_done(30, RESP_ERR_DERR, what, record);
      check(record.put_back, $sformatf("%s: completion does not report the put-back", what));
      settle(2);
      check(!put_back_valid, $sformatf("%s: put-back request after its done", what));
      check(failures.size() == 0, $sformatf("%s: record written twice", what));
    end else begin
      expect_done(30, RESP_ERR_OK, what, record);
      check(!record.put_back && record.comp, $sformatf("%s: completion flags", what));
    end
    expect_quiet(what);
  endtask

  // A failed eviction goes back to the eviction queue, which sends it again itself.
  task automatic eviction_fails();
    req_flit_t   flit;
    int unsigned last_beat;
    evict_write_index <= EvictIndexWidth'(2);
    evict_write_line  <= LINE_ADDR_W'(500);
    evict_write_valid <= 1'b1;
    do @(posedge clk); while (!evict_write_ready);
    evict_write_valid <= 1'b0;
    take_txreq(flit, "eviction");
    check_request(flit, WRITE_NO_SNP_FULL, LINE_ADDR_W'(500), 1'b0, 1'b0, 0, "eviction");
    send_rsp(COMP_DBID_RESP, flit.txn_id, RESP_ERR_NDERR, DBID_W'(3), '0);
    take_write_data(DBID_W'(3), DBUF_EVICT_BASE + 2, "eviction", last_beat);
    settle(20);
    check(evict_errors.size() == 1 && evict_errors[0] == 1, "eviction: failure not reported");
    evict_errors.delete();
    check(failures.size() == 1 && failures[0].syndrome[9:8] == 2'b01,
          "eviction: record of the failure");
    failures.delete();
    check(events.size() == 0, "eviction: event sent to the flow sequencer");

    // The queue sends it again, and the second failure's record goes to the queue with its
    // completion, for the put-back outcome.
    evict_write_reissue <= 1'b1;
    evict_write_valid   <= 1'b1;
    do @(posedge clk); while (!evict_write_ready);
    evict_write_valid   <= 1'b0;
    evict_write_reissue <= 1'b0;
    take_txreq(flit, "eviction again");
    check_request(flit, WRITE_NO_SNP_FULL, LINE_ADDR_W'(500), 1'b0, 1'b0, 0, "eviction again");
    send_rsp(COMP_DBID_RESP, flit.txn_id, RESP_ERR_DERR, DBID_W'(4), '0);
    fork
      begin
        @(posedge clk iff (evict_done_valid || !rst_n));
        check(
            evict_done_error && evict_done_report.err_type == ERR_SN_DERR &&
                  evict_done_report.syndrome[9:8] == 2'b10 &&
                  evict_done_report.syndrome[7:0] == flit.txn_id,
            "eviction again: record with the completion");
      end
    join_none
    take_write_data(DBID_W'(4), DBUF_EVICT_BASE + 2, "eviction again", last_beat);
    settle(20);
    check(evict_errors.size() == 1 && evict_errors[0] == 1, "eviction again: failure not reported");
    evict_errors.delete();
    check(failures.size() == 0, "eviction again: recorded before its put-back");
    expect_quiet("eviction");
  endtask

  // The slot table answers for a TxnID only while that slot is live under it, generation
  // included.
  task automatic expect_lookup(input logic [TXN_ID_W-1:0] txn_id, input bit live,
                               input logic [LINE_ADDR_W-1:0] line, input string what);
    lookup_txn_id = txn_id;
    #1;
    check(lookup_live == live, $sformatf(
          "%s: TxnID %0d looked up live %0d", what, txn_id, lookup_live));
    if (live) begin
      check(lookup_line == line, $sformatf(
            "%s: TxnID %0d looked up line %0d", what, txn_id, lookup_line));
    end
  endtask

  // A direct read keeps its slot until its owner entry is released.
  task automatic direct_read(input bit release_first);
    logic [TXN_ID_W-1:0] txn_id;
    logic [TXN_ID_W-1:0] other_id;
    req_flit_t flit;
    req_flit_t other;
    done_record_t record;
    int unsigned at;
    string what;
    what = $sformatf("direct read, release first %0d", release_first);
    issue(make_req(READ_NO_SNP, 40, LINE_ADDR_W'(600), 1'b0, 1'b1), txn_id);
    take_txreq(flit, what);
    check_request(flit, READ_NO_SNP, LINE_ADDR_W'(600), 1'b0, 1'b1, 40, what);
    if (release_first) begin
      @(posedge clk);
      owner_release_valid <= 1'b1;
      owner_release_entry <= ENTRY_W'(40);
      @(posedge clk);
      owner_release_valid <= 1'b0;
    end
    send_rsp(SN_NOTICE, flit.txn_id, RESP_ERR_OK, '0, 3'(NOTICE_COMP_DATA));
    expect_event(40, "data", RESP_ERR_OK, what, at);
    expect_done(40, RESP_ERR_OK, what, record);
    check(record.data_notice, $sformatf("%s: completion flags", what));
    if (release_first) begin
      expect_quiet(what);
    end else begin
      // Every other slot is used and reused while the read's slot stays taken.
      settle(10);
      check(free_slots == (SN_SLOT_W + 1)'(Slots - 1), $sformatf(
            "%s: %0d slots free while the read waits for its release", what, free_slots));
      for (int round = 0; round < 3 * Slots; round++) begin
        issue(make_req(CLEAN_SHARED, 41, LINE_ADDR_W'(601), 1'b0, 1'b0), other_id);
        take_txreq(other, what);
        check(other.txn_id[SN_SLOT_W-1:0] != flit.txn_id[SN_SLOT_W-1:0], $sformatf(
              "%s: slot of the held read reused", what));
        send_rsp(COMP, other.txn_id, RESP_ERR_OK, '0, '0);
        expect_event(41, "comp", RESP_ERR_OK, what, at);
        expect_done(41, RESP_ERR_OK, what, record);
      end
      settle(10);
      check(free_slots == (SN_SLOT_W + 1)'(Slots - 1), $sformatf("%s: held slot freed", what));

      // The held read's TxnID is live, and the same slot under another generation is not.
      expect_lookup(flit.txn_id, 1'b1, LINE_ADDR_W'(600), what);
      expect_lookup({flit.txn_id[TXN_ID_W-1:SN_SLOT_W] ^ SN_GEN_W'(1), flit.txn_id[SN_SLOT_W-1:0]},
                    1'b0, '0, what);
      expect_lookup(TXN_ID_W'(flit.txn_id[SN_SLOT_W-1:0]), 1'b0, '0, what);
      @(posedge clk);
      owner_release_valid <= 1'b1;
      owner_release_entry <= ENTRY_W'(40);
      @(posedge clk);
      owner_release_valid <= 1'b0;
      expect_quiet(what);
      expect_lookup(flit.txn_id, 1'b0, '0, what);
    end
  endtask

  // Late DBID responses to dead slots while SN TXDAT has no credits: each one gets its
  // WriteDataCancel once credits return, in order, and none is lost.
  task automatic cancel_flood(input int count);
    int unsigned start;
    int taken;
    txdat_hold = 1;
    settle(4);
    for (int index = 0; index < count; index++) begin
      sn_txn_id_t dead;
      dead.slot = SN_SLOT_W'(index % Slots);
      dead.generation = SN_GEN_W'(SN_GEN_FIRST + (index % 5));
      send_rsp(DBID_RESP, dead, RESP_ERR_OK, DBID_W'(index + 10), '0);
    end
    settle(300);
    check(rsp_out.size() > 0, "cancel flood: SN RXRSP was not held back");
    txdat_hold = 0;
    start = cycle;
    taken = 0;
    while (taken < 2 * count && cycle < start + 40 * count) begin
      @(posedge clk);
      while (txdat_seen.size() > 0) begin
        dat_flit_t flit;
        flit = txdat_seen.pop_front();
        void'(txdat_cycle.pop_front());
        check(
            flit.opcode == WRITE_DATA_CANCEL && flit.txn_id == TXN_ID_W'(taken / 2 + 10) &&
                  flit.beat == taken[0],
            $sformatf(
            "cancel flood: flit %0d is %s beat %0d for %0d",
            taken,
            flit.opcode.name(),
            flit.beat,
            flit.txn_id
            ));
        taken++;
      end
    end
    check(taken == 2 * count, $sformatf("cancel flood: %0d beats for %0d cancels", taken, count));
    settle(5);
    check(protocol_errors.size() == count, $sformatf(
          "cancel flood: %0d of %0d logged", protocol_errors.size(), count));
    protocol_errors.delete();
    expect_quiet("cancel flood");
  endtask

  // Holds SN TXDAT credits and uses the two left up with WriteDataCancel messages
  task automatic use_up_txdat_credits(input string what);
    txdat_hold = 1;
    for (int index = 0; index < 2; index++) begin
      sn_txn_id_t dead;
      dead.slot = SN_SLOT_W'(Slots - 1);
      dead.generation = SN_GEN_W'(SN_GEN_FIRST + index);
      send_rsp(DBID_RESP, dead, RESP_ERR_OK, DBID_W'(40 + index), '0);
    end
    settle(30);
    check(txdat_seen.size() == 4, $sformatf("%s: %0d cancel beats", what, txdat_seen.size()));
    txdat_seen.delete();
    txdat_cycle.delete();
    protocol_errors.delete();
  endtask

  // Write data of an aborted write that waits on SN TXDAT while its slot goes round all six
  // generations. The next write of that slot and generation counts as sent only once its own
  // last beat has left, so its Comp event and completion come after that beat.
  task automatic stale_write_data();
    logic [TXN_ID_W-1:0] txn_id;
    req_flit_t flit;
    req_flit_t stale;
    sn_txn_id_t stale_txn;
    done_record_t record;
    int unsigned at;
    int unsigned last_beat;
    string what;
    what = "write data left from an aborted write";
    use_up_txdat_credits(what);

    // An eviction write gets its DBID, and its data waits for credits until the wait is aborted.
    evict_write_index <= EvictIndexWidth'(1);
    evict_write_line  <= LINE_ADDR_W'(600);
    evict_write_valid <= 1'b1;
    do @(posedge clk); while (!evict_write_ready);
    evict_write_valid <= 1'b0;
    take_txreq(stale, what);
    send_rsp(DBID_RESP, stale.txn_id, RESP_ERR_OK, DBID_W'(50), '0);
    settle(20);
    check(txdat_seen.size() == 0, $sformatf("%s: data left without credits", what));
    stale_txn = sn_txn_id_t'(stale.txn_id);
    wait_abort[stale_txn.slot] <= 1'b1;
    @(posedge clk);
    wait_abort <= '0;
    settle(10);
    check(evict_errors.size() == 1 && evict_errors[0] == 1, $sformatf(
          "%s: aborted eviction not reported", what));
    evict_errors.delete();
    failures.delete();

    // Five CMOs take the slot round to the aborted write's generation.
    for (int round = 0; round < 5; round++) cmo_alone(CLEAN_SHARED, 11 + round, RESP_ERR_OK);

    issue(make_req(WRITE_NO_SNP_FULL, 24, LINE_ADDR_W'(610), 1'b0, 1'b0), txn_id);
    take_txreq(flit, what);
    check(flit.txn_id == stale.txn_id, $sformatf(
          "%s: TxnID %0d, not the aborted write's %0d", what, flit.txn_id, stale.txn_id));
    send_rsp(COMP_DBID_RESP, flit.txn_id, RESP_ERR_OK, DBID_W'(60), '0);
    settle(20);
    txdat_hold = 0;

    // The aborted write's beats leave first, then the new write's.
    begin
      int unsigned start;
      start = cycle;
      while (txdat_seen.size() < 2 && cycle < start + Wait) @(posedge clk);
      for (int beat = 0; beat < 2 && txdat_seen.size() > 0; beat++) begin
        dat_flit_t old;
        old = txdat_seen.pop_front();
        void'(txdat_cycle.pop_front());
        check(old.txn_id == TXN_ID_W'(50) && old.beat == beat[0], $sformatf(
              "%s: beat %0d of the aborted write has TxnID %0d", what, beat, old.txn_id));
      end
    end
    take_write_data(DBID_W'(60), 24, what, last_beat);
    expect_event(24, "comp", RESP_ERR_OK, what, at);
    check(at >= last_beat, $sformatf(
          "%s: Comp event in cycle %0d, before the last beat in cycle %0d", what, at, last_beat));
    expect_done(24, RESP_ERR_OK, what, record);
    check(record.cycle >= last_beat, $sformatf(
          "%s: completion in cycle %0d, before the last beat in cycle %0d", what, record.cycle,
          last_beat));
    expect_quiet(what);
  endtask

  // Direct write of Home's data with TagOp Match, aborted while SN TXDAT has no credits. The
  // abort is a first failure, and it reports whether the CompDBIDResp, which the SN sends with
  // the requester's TagMatch, had arrived before the wait ended.
  task automatic abort_held_write(input bit comp_first);
    logic [TXN_ID_W-1:0] txn_id;
    sn_req_t request;
    req_flit_t flit;
    req_flit_t again;
    sn_txn_id_t first_txn;
    done_record_t record;
    int unsigned start;
    int new_beats;
    int old_beats;
    string what;
    what = $sformatf("held write aborted, CompDBIDResp first %0d", comp_first);
    use_up_txdat_credits(what);

    request = make_req(WRITE_NO_SNP_FULL, 26, LINE_ADDR_W'(700), 1'b0, 1'b1);
    request.tag_op = TAG_OP_MATCH;
    issue(request, txn_id);
    take_txreq(flit, what);
    check_request(flit, WRITE_NO_SNP_FULL, LINE_ADDR_W'(700), 1'b0, 1'b1, 26, what);
    check(flit.tag_op == TAG_OP_MATCH, $sformatf("%s: TagOp %s", what, flit.tag_op.name()));
    if (comp_first) begin
      send_rsp(COMP_DBID_RESP, flit.txn_id, RESP_ERR_OK, DBID_W'(9), '0);
      settle(20);
      check(events.size() == 0, $sformatf("%s: Comp event before the data left", what));
      check(txdat_seen.size() == 0, $sformatf("%s: data left without credits", what));
    end
    first_txn = sn_txn_id_t'(flit.txn_id);
    wait_abort[first_txn.slot] <= 1'b1;
    @(posedge clk);
    wait_abort <= '0;

    // The plain write again, with Home's return IDs and no TagOp
    take_txreq(again, what);
    check_request(again, WRITE_NO_SNP_FULL, LINE_ADDR_W'(700), 1'b0, 1'b0, 26, what);
    check(again.tag_op == TAG_OP_INVALID, $sformatf("%s: TagOp on the second attempt", what));
    check(retries.size() == 1 && retries[0] == {1'b1, RESP_ERR_OK, DBUF_LINE_W'(26)}, $sformatf(
          "%s: aborted first attempt not reported", what));
    check(retry_comps.size() == 1 && retry_comps[0] == comp_first, $sformatf(
          "%s: retry misreports whether the CompDBIDResp arrived", what));
    retries.delete();
    retry_comps.delete();
    check(failures.size() == 1 && failures[0].err_type == ERR_SN_TIMEOUT, $sformatf(
          "%s: record of the aborted wait", what));
    failures.delete();

    // Credits come back. Beats the first attempt had started may still leave ahead of the
    // second attempt's.
    send_rsp(COMP_DBID_RESP, again.txn_id, RESP_ERR_OK, DBID_W'(10), '0);
    txdat_hold = 0;
    start = cycle;
    new_beats = 0;
    old_beats = 0;
    while (new_beats < 2 && cycle < start + Wait) begin
      @(posedge clk);
      while (txdat_seen.size() > 0) begin
        dat_flit_t beat;
        beat = txdat_seen.pop_front();
        void'(txdat_cycle.pop_front());
        if (comp_first && beat.txn_id == TXN_ID_W'(9)) begin
          old_beats++;
        end else begin
          check(
              beat.opcode == NON_COPY_BACK_WR_DATA && beat.txn_id == TXN_ID_W'(10) &&
                  beat.beat == new_beats[0],
              $sformatf("%s: beat %0d has TxnID %0d", what, new_beats, beat.txn_id));
          new_beats++;
        end
      end
    end
    check(new_beats == 2 && old_beats <= 2, $sformatf(
          "%s: %0d beats of the second attempt, %0d of the first", what, new_beats, old_beats));
    expect_done(26, RESP_ERR_OK, what, record);
    check(!record.put_back && record.comp, $sformatf("%s: completion flags", what));
    expect_quiet(what);
  endtask

  req_opcode_e combined_opcodes[8] = '{
      WRITE_NO_SNP_PTL_CLEAN_INV,
      WRITE_NO_SNP_PTL_CLEAN_SH,
      WRITE_NO_SNP_FULL_CLEAN_INV,
      WRITE_NO_SNP_FULL_CLEAN_SH,
      WRITE_NO_SNP_PTL_CLEAN_INV_POPA,
      WRITE_NO_SNP_FULL_CLEAN_INV_POPA,
      WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
      WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP
  };

  // TEST SEQUENCE
  initial begin
    req_valid           = 1'b0;
    req                 = '0;
    owner_release_valid = 1'b0;
    owner_release_entry = '0;
    lookup_txn_id       = '0;
    evict_write_valid   = 1'b0;
    evict_write_reissue = 1'b0;
    evict_write_index   = '0;
    evict_write_line    = '0;
    put_back_done       = 1'b0;
    wait_abort          = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    settle(20);

    cmo_alone(CLEAN_SHARED, 1, RESP_ERR_OK);
    cmo_alone(CLEAN_SHARED_PERSIST, 2, RESP_ERR_OK);
    cmo_alone(CLEAN_INVALID, 3, RESP_ERR_OK);
    cmo_alone(CLEAN_INVALID_POPA, 4, RESP_ERR_OK);
    cmo_alone(CLEAN_SHARED, 5, RESP_ERR_NDERR);
    cmo_alone(CLEAN_INVALID, 6, RESP_ERR_DERR);
    persist_sep_alone(0, RESP_ERR_OK);
    persist_sep_alone(1, RESP_ERR_OK);
    persist_sep_alone(1, RESP_ERR_NDERR);

    foreach (combined_opcodes[index]) begin
      combined_home(combined_opcodes[index], 0);
      combined_home(combined_opcodes[index], 1);
      combined_dwt(combined_opcodes[index], RESP_ERR_OK);
      combined_dwt(combined_opcodes[index], index[0] ? RESP_ERR_DERR : RESP_ERR_NDERR);
    end

    write_fails(WRITE_NO_SNP_FULL, 1);
    write_fails(WRITE_NO_SNP_PTL, 2);
    write_fails(WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP, 1);
    write_fails(WRITE_NO_SNP_FULL_CLEAN_INV, 2);
    eviction_fails();
    direct_read(1);
    direct_read(0);
    cancel_flood(40);
    stale_write_data();
    abort_held_write(0);
    abort_held_write(1);

    if (errors == 0 && checks > 0) begin
      $display("tb_sn: %0d checks", checks);
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "tb_sn: TEST FAILED, %0d of %0d checks failed", errors, checks);
    end
  end


  initial begin
    repeat (CycleLimit) @(posedge clk);
    $fatal(1, "tb_sn: watchdog expired after %0d cycles", CycleLimit);
  end

endmodule
