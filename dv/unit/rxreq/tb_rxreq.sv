// Random testbench of request ingress, retry and credit grant order.
module tb_rxreq #(
    parameter int DEPTH = 64,
    parameter int RN_COUNT = 16
);
  import jun_pkg::*;
  import rxreq_tb_pkg::*;

  function automatic jun_cfg_t build_config();
    jun_cfg_t config_value = JUN_CFG_DEFAULT;
    config_value.tracker_depth = DEPTH;
    config_value.rn_count = RN_COUNT;
    return config_value;
  endfunction

  localparam jun_cfg_t CFG = build_config();
  localparam int STORM_OPEN = (160 / RN_COUNT > 24) ? 160 / RN_COUNT : 24;
  localparam longint CYCLE_LIMIT = 400_000;
  localparam int IDLE_LIMIT = 20_000;

  typedef enum int {
    PHASE_NORMAL,
    PHASE_STORM,
    PHASE_FULL,
    PHASE_DRAIN
  } phase_e;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  logic rxreq_flit_valid = 1'b0;
  req_flit_t rxreq_flit = '0;
  logic rxreq_credit_return;
  logic [7:0] reserved[QOS_CLASSES];
  logic retry_busy;
  logic [31:0] request_count;
  logic alloc_valid;
  alloc_req_t alloc_req;
  logic [ENTRY_W-1:0] alloc_entry = '0;
  logic release_valid = 1'b0;
  logic [CLASS_W-1:0] release_class = '0;
  logic rsp_valid;
  logic rsp_ready = 1'b0;
  rsp_flit_t rsp_flit;
  logic err_valid;
  err_report_t err_report;
  logic [31:0] retry_count;
  logic [31:0] grant_count;
  logic [31:0] credit_return_count;
  logic pass_valid = 1'b0;
  pass_req_t pass_req = '0;
  req_info_t [TRACKER_MAX-1:0] entry_info = '0;
  excl_result_t excl_result;
  logic excl_update = 1'b0;

  jun_rxreq #(
      .CFG(CFG)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .rxreq_flit_valid   (rxreq_flit_valid),
      .rxreq_flit         (rxreq_flit),
      .rxreq_credit_return(rxreq_credit_return),
      .reserved           (reserved),
      .alloc_valid        (alloc_valid),
      .alloc_req          (alloc_req),
      .alloc_entry        (alloc_entry),
      .release_valid      (release_valid),
      .release_class      (release_class),
      .rsp_valid          (rsp_valid),
      .rsp_ready          (rsp_ready),
      .rsp_flit           (rsp_flit),
      .pass_valid         (pass_valid),
      .pass_req           (pass_req),
      .entry_info         (entry_info),
      .excl_result        (excl_result),
      .excl_update        (excl_update),
      .err_valid          (err_valid),
      .err_report         (err_report),
      .retry_busy         (retry_busy),
      .request_count      (request_count),
      .retry_count        (retry_count),
      .grant_count        (grant_count),
      .credit_return_count(credit_return_count)
  );

  always #5 clk = ~clk;

  // TESTBENCH STATE
  rxreq_ref_model model;
  rn_model rns[RN_COUNT];
  request_item link_queue[$];
  int link_credits;
  longint cycle;
  phase_e phase;

  bit entry_busy[DEPTH];
  int entry_class[DEPTH];
  longint entry_release[DEPTH];
  int release_history[4];

  bit alloc_history[4];
  alloc_req_t alloc_req_history[4];
  bit err_history[4];
  err_report_t err_report_history[4];
  bit busy_history[4];
  bit pop_history[4];
  rsp_flit_t pop_flit_history[4];
  int fifo_occupancy;
  logic [31:0] retry_last;
  logic [31:0] grant_last;
  logic [31:0] credit_return_last;
  longint last_progress;

  int request_rate;  // percent per cycle
  int rogue_rate;  // per thousand requests
  int release_min;
  int release_max;
  int ready_percent;
  int open_limit;

  int accepted_total;
  int epoch_accepted;
  int retried_total;
  int completed_total;
  int sent_total;

  localparam req_opcode_e LEGAL_OPCODES[12] = '{
      READ_SHARED,
      READ_UNIQUE,
      READ_NO_SNP,
      CLEAN_UNIQUE,
      MAKE_UNIQUE,
      CLEAN_SHARED,
      WRITE_NO_SNP_FULL,
      WRITE_UNIQUE_PTL,
      WRITE_UNIQUE_FULL,
      WRITE_BACK_FULL,
      WRITE_EVICT_OR_EVICT,
      WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP
  };

  // REQUEST GENERATION
  function automatic request_item make_request(int rn, int txn);
    request_item item = new();
    item.rn = rn;
    item.flit = '0;
    item.flit.src_id = NODE_ID_W'(rn);
    item.flit.tgt_id = NODE_ID_W'(CFG.hn_node_id);
    item.flit.txn_id = TXN_ID_W'(txn);
    item.flit.opcode = LEGAL_OPCODES[$urandom_range(0, 11)];
    item.flit.qos = QOS_W'($urandom_range(0, 15));
    item.flit.addr = {$urandom(), $urandom()};
    item.flit.size = 3'd6;
    item.flit.allow_retry = 1'b1;
    item.flit.lpid = LPID_W'($urandom_range(0, 31));
    item.flit.excl = $urandom_range(0, 7) == 0;
    item.flit.exp_comp_ack = $urandom_range(0, 1);
    item.flit.snp_attr = 1'b1;
    item.flit.mem_attr = mem_attr_t'($urandom_range(0, 15));
    item.flit.order = order_e'($urandom_range(0, 3));
    item.flit.return_nid = NODE_ID_W'($urandom_range(0, 127));
    item.flit.return_txn_id = TXN_ID_W'($urandom_range(0, 255));
    return item;
  endfunction

  function automatic request_item credit_return_item(int source, int qos_class);
    request_item item = new();
    item.rn = source < RN_COUNT ? source : -1;
    item.flit = '0;
    item.flit.src_id = NODE_ID_W'(source);
    item.flit.tgt_id = NODE_ID_W'(CFG.hn_node_id);
    item.flit.opcode = PCRD_RETURN;
    item.flit.pcrd_type = PCRD_TYPE_W'(qos_class);
    item.flit.qos = QOS_W'(qos_class << 2);
    item.flit.addr = {$urandom(), $urandom()};  // ignored, and never reported
    return item;
  endfunction

  task automatic generate_requests();
    if (phase == PHASE_DRAIN) return;
    if ($urandom_range(0, 99) >= request_rate) return;
    begin
      int rn = $urandom_range(0, RN_COUNT - 1);
      int txn = rns[rn].free_txn();
      int rogue = $urandom_range(0, 999) < rogue_rate ? $urandom_range(1, 5) : 0;
      request_item item;
      if (rogue == 4) begin
        item = make_request(ROGUE_NODE, $urandom_range(0, 255));
        item.rn = -1;
        link_queue.push_back(item);
        return;
      end
      if (rogue == 5) begin
        // PCrdType 4 to 7 names no class
        link_queue.push_back(credit_return_item(
                             $urandom_range(0, 1) ? ROGUE_NODE : rn, $urandom_range(0, 7)));
        return;
      end
      if (rogue == 3) begin
        item = new();
        item.rn = rn;
        item.flit = '0;
        item.flit.opcode = REQ_LCRD_RETURN;
        item.flit.src_id = NODE_ID_W'(rn);
        link_queue.push_back(item);
        return;
      end
      if (txn < 0 || rns[rn].open_requests.size() >= open_limit) return;
      item = make_request(rn, txn);
      if (rogue == 1) item.flit.opcode = req_opcode_e'(7'h0B);
      if (rogue == 2) item.flit.allow_retry = 1'b0;
      rns[rn].open_requests[txn] = item;
      link_queue.push_back(item);
    end
  endtask

  // RESPONSES SEEN BY THE REQUEST NODES
  task automatic deliver(rsp_flit_t flit);
    int rn = int'(flit.tgt_id);
    int txn = int'(flit.txn_id);
    case (flit.opcode)
      RETRY_ACK: begin
        request_item item = rns[rn].open_requests[txn];
        rns[rn].retried[item.request_class()].push_back(item);
        retried_total++;
      end
      PCRD_GRANT: begin
        int qos_class = int'(flit.pcrd_type);
        if (rns[rn].retried[qos_class].size() == 0) begin
          link_queue.push_back(credit_return_item(rn, qos_class));
        end else begin
          request_item item = rns[rn].retried[qos_class].pop_front();
          if ($urandom_range(0, 99) < 90) begin
            item.flit.allow_retry = 1'b0;
            item.flit.pcrd_type   = PCRD_TYPE_W'(qos_class);
            link_queue.push_back(item);
          end else begin
            // Give the credit back and send the request again later as a new one
            link_queue.push_back(credit_return_item(rn, qos_class));
            item.flit.allow_retry = 1'b1;
            link_queue.push_back(item);
          end
        end
      end
      COMP: begin
        completed_total++;
        rns[rn].open_requests.delete(txn);
      end
      default: model.fail($sformatf("unexpected response opcode 0x%0h", flit.opcode));
    endcase
  endtask

  // TRACKER MODEL
  function automatic int first_free_entry();
    for (int e = 0; e < DEPTH; e++) if (!entry_busy[e]) return e;
    return -1;
  endfunction

  function automatic int busy_entries();
    int total = 0;
    for (int e = 0; e < DEPTH; e++) total += entry_busy[e];
    return total;
  endfunction

  // CYCLE DRIVE
  task automatic drive();
    int start;
    int released = -1;
    generate_requests();

    rxreq_flit_valid <= 1'b0;
    if (link_credits > 0 && link_queue.size() > 0 && $urandom_range(0, 99) < 95) begin
      request_item item = link_queue.pop_front();
      rxreq_flit_valid <= 1'b1;
      rxreq_flit <= item.flit;
      link_credits--;
      model.sent.push_back(item);
      sent_total++;
    end

    release_valid <= 1'b0;
    start = $urandom_range(0, DEPTH - 1);
    for (int offset = 0; offset < DEPTH; offset++) begin
      int e = (start + offset) % DEPTH;
      if (entry_busy[e] && entry_release[e] <= cycle) begin
        release_valid <= 1'b1;
        release_class <= CLASS_W'(entry_class[e]);
        entry_busy[e] = 1'b0;
        released = entry_class[e];
        break;
      end
    end
    release_history[cycle%4] = released;

    rsp_ready <= $urandom_range(0, 99) < ready_percent;
    begin
      int e = first_free_entry();
      alloc_entry <= ENTRY_W'(e < 0 ? 0 : e);
    end
  endtask

  // CYCLE SAMPLE
  // Decisions of cycle t show at once on alloc_valid, one cycle later on err_valid and two cycles
  // later in the counters, so each call settles the cycle two back.
  task automatic observe();
    int now = int'(cycle % 4);
    int back1 = int'((cycle + 3) % 4);
    int back2 = int'((cycle + 2) % 4);
    bit granted = grant_count != grant_last;
    bit retried = retry_count != retry_last;
    bit returned = credit_return_count != credit_return_last;
    bit error = err_history[back1];
    err_report_t report = err_report_history[back1];
    bit allocated = alloc_history[back2];
    alloc_req_t allocation = alloc_req_history[back2];
    decision_e seen = DECIDE_NONE;
    request_item item;
    int expected_before;
    int reason;

    alloc_history[now] = alloc_valid;
    alloc_req_history[now] = alloc_req;
    err_history[now] = err_valid;
    err_report_history[now] = err_report;
    busy_history[now] = retry_busy;
    pop_history[now] = rsp_valid && rsp_ready;
    pop_flit_history[now] = rsp_flit;

    if (rxreq_credit_return) begin
      model.check(init_done, "link credit given before init done");
      link_credits++;
    end

    // Decisions of two cycles back
    model.check(int'(allocated) + int'(retried) + int'(returned) <= 1,
                "more than one request decided in a cycle");
    if (allocated) seen = DECIDE_ACCEPT;
    else if (retried) seen = DECIDE_RETRY;
    else if (returned) seen = DECIDE_RETURN;
    else if (error) seen = DECIDE_ERROR_ONLY;
    if (error) begin
      model.check(report.err_type == ERR_PROTOCOL, $sformatf(
                  "error report type %0d, expected protocol", report.err_type));
    end
    expected_before = model.expected_rsp.size();
    item = model.step(
        cycle - 2,
        granted,
        seen,
        error,
        allocation.used_credit,
        release_history[int'((cycle+1)%4)],
        fifo_occupancy,
        reason
    );
    fifo_occupancy += model.expected_rsp.size() - expected_before - int'(pop_history[back2]);
    if (granted || seen != DECIDE_NONE) last_progress = cycle;
    if (allocated) epoch_accepted++;
    model.check(busy_history[back1] == (model.total_pending() > 0 || model.credits_held() > 0),
                $sformatf(
                "retry_busy %0d with %0d retries pending and %0d credits held",
                busy_history[back1],
                model.total_pending(),
                model.credits_held()
                ));
    model.check(request_count == 32'(epoch_accepted), $sformatf(
                "request counter %0d, expected %0d", request_count, epoch_accepted));

    if (item != null && error && reason >= 0) begin
      bit names_line = item.flit.opcode != REQ_LCRD_RETURN && item.flit.opcode != PCRD_RETURN;
      logic [ADDR_W-1:0] line = names_line ? {item.flit.addr[ADDR_W-1:6], 6'd0} : '0;
      model.check(
          report.source == item.flit.src_id && report.addr == line
                  && report.severity == SEV_INFO
                  && report.syndrome == {3'd0, 5'(reason), item.flit.txn_id},
          $sformatf(
          "error report source %0d addr 0x%0h syndrome 0x%0h, expected reason %0d for %s",
          report.source,
          report.addr,
          report.syndrome,
          reason,
          item.describe()
          ));
      // A dropped request is finished for its RN
      if (item.rn >= 0 && rns[item.rn].open_requests.exists(
              int'(item.flit.txn_id)
          ) && rns[item.rn].open_requests[int'(item.flit.txn_id)] == item && reason != 0) begin
        rns[item.rn].open_requests.delete(int'(item.flit.txn_id));
      end
    end
    if (item != null && allocated) begin
      req_info_t info = allocation.req;
      model.check(
          info.opcode == item.flit.opcode && info.addr == item.flit.addr
                  && info.src_id == item.flit.src_id && info.txn_id == item.flit.txn_id
                  && info.qos == item.flit.qos && int'(info.qos_class) == item.request_class()
                  && info.info == op_info(
          item.flit.opcode
          ) && info.lpid == item.flit.lpid && info.order == item.flit.order &&
              info.mem_attr == item.flit.mem_attr && info.return_nid == item.flit.return_nid,
          $sformatf("allocation fields differ from the request %s", item.describe()));
      accepted_total++;
      if (item.rn >= 0) begin
        rns[item.rn].open_requests.delete(int'(item.flit.txn_id));
      end else begin
        model.fail("request from outside the RN range allocated");
      end
    end

    // Responses that left one cycle back
    if (pop_history[back1]) begin
      rsp_flit_t flit = pop_flit_history[back1];
      if (model.expected_rsp.size() == 0) begin
        model.fail($sformatf(
                   "response opcode 0x%0h to %0d with none expected", flit.opcode, flit.tgt_id));
      end else begin
        rsp_flit_t expected = model.expected_rsp.pop_front();
        model.check(flit == expected, $sformatf(
                    "response: expected opcode 0x%0h tgt %0d txn %0d pcrd %0d err %0d qos %0d, seen opcode 0x%0h tgt %0d txn %0d pcrd %0d err %0d qos %0d",
                    expected.opcode,
                    expected.tgt_id,
                    expected.txn_id,
                    expected.pcrd_type,
                    expected.resp_err,
                    expected.qos,
                    flit.opcode,
                    flit.tgt_id,
                    flit.txn_id,
                    flit.pcrd_type,
                    flit.resp_err,
                    flit.qos
                    ));
        deliver(flit);
      end
    end

    // Tracker entry taken this cycle
    if (alloc_valid) begin
      int e = int'(alloc_entry);
      model.check(!entry_busy[e], $sformatf("allocation into busy entry %0d (tracker full)", e));
      entry_busy[e] = 1'b1;
      entry_class[e] = int'(alloc_req.req.qos_class);
      entry_release[e] = cycle + $urandom_range(release_min, release_max);
    end

    retry_last = retry_count;
    grant_last = grant_count;
    credit_return_last = credit_return_count;
  endtask

  // RESET
  task automatic clear_state();
    foreach (rns[i]) rns[i].clear();
    link_queue.delete();
    model.reset_state();
    link_credits   = 0;
    epoch_accepted = 0;
    for (int e = 0; e < DEPTH; e++) entry_busy[e] = 1'b0;
    for (int i = 0; i < 4; i++) begin
      release_history[i] = -1;
      alloc_history[i] = 1'b0;
      alloc_req_history[i] = '0;
      err_history[i] = 1'b0;
      err_report_history[i] = '0;
      busy_history[i] = 1'b0;
      pop_history[i] = 1'b0;
      pop_flit_history[i] = '0;
    end
    fifo_occupancy = 0;
    retry_last = '0;
    grant_last = '0;
    credit_return_last = '0;
    rxreq_flit_valid <= 1'b0;
    release_valid <= 1'b0;
  endtask

  task automatic set_reserved(int values[QOS_CLASSES]);
    for (int c = 0; c < QOS_CLASSES; c++) reserved[c] = 8'(values[c]);
    model.configure(values);
  endtask

  function automatic bit all_resolved();
    foreach (rns[i]) if (rns[i].open_requests.size() != 0) return 1'b0;
    return link_queue.size() == 0 && model.expected_rsp.size() == 0
        && model.grant_queue.size() == 0 && model.overflow_total == 0 && model.sent.size() == 0;
  endfunction

  task automatic set_phase(phase_e next);
    phase = next;
    case (next)
      PHASE_NORMAL: begin
        request_rate = 60;
        release_min  = 2;
        release_max  = 90;
        open_limit   = 8;
      end
      PHASE_STORM: begin
        request_rate = 100;
        release_min  = 300;
        release_max  = 1500;
        open_limit   = STORM_OPEN;
      end
      PHASE_FULL: begin
        // Tracker full with at most 64 requests open, so every retry must meet the bound
        request_rate = 100;
        release_min  = 100;
        release_max  = 400;
        open_limit   = 4;
      end
      default: begin
        request_rate = 0;
        release_min  = 1;
        release_max  = 40;
      end
    endcase
  endtask

  // EXCLUSIVE MONITOR
  // Passes are driven into P0 and checked in P3, three cycles later, where the update is given.
  excl_model monitor;
  excl_item excl_pipe[4];
  excl_item excl_script[$];
  int excl_next_entry;
  int excl_checks;
  int excl_base;  // added to every line, so that each directed run starts on fresh lines

  task automatic excl_cycle(excl_item item);
    @(posedge clk);
    #1;
    excl_pipe[3] = excl_pipe[2];
    excl_pipe[2] = excl_pipe[1];
    excl_pipe[1] = excl_pipe[0];
    excl_pipe[0] = item;

    pass_valid = item != null;
    pass_req   = '0;
    if (item != null) begin
      req_info_t info = '0;
      info.opcode = item.opcode;
      info.info = op_info(item.opcode);
      info.src_id = NODE_ID_W'(item.rn);
      info.lpid = LPID_W'(item.lpid);
      info.excl = item.excl;
      info.addr = {item.line, LINE_OFFSET_W'(0)};
      entry_info[excl_next_entry] = info;
      pass_req.kind = item.kind;
      pass_req.owner = DBUF_LINE_W'(excl_next_entry);
      pass_req.line_addr = item.line;
      excl_next_entry = (excl_next_entry + 1) % DEPTH;
    end

    excl_update = 1'b0;
    if (excl_pipe[3] != null && excl_pipe[3].kind == PASS_REQUEST) begin
      excl_item done = excl_pipe[3];
      access_e access = excl_model::access(done.opcode, done.excl);
      bit expected = monitor.apply(done);
      excl_checks++;
      model.check(excl_result.hit === expected, $sformatf(
                  "%s: rn %0d lpid %0d %s%s line %h: monitor hit %b, expected %b", done.name,
                  done.rn, done.lpid, done.opcode.name(), done.excl ? " Excl" : "", done.line,
                  excl_result.hit, expected));
      model.check(excl_result.load === (access == ACCESS_LOAD)
                  && excl_result.store === (access == ACCESS_STORE), $sformatf(
                  "%s: %s%s classed as load %b store %b, expected %s", done.name,
                  done.opcode.name(), done.excl ? " Excl" : "", excl_result.load,
                  excl_result.store, access.name()));
      if (done.expect_hit >= 0) begin
        model.check(expected == done.expect_hit[0], $sformatf(
                    "%s: model gives hit %b, the case expects %0d", done.name, expected,
                    done.expect_hit));
      end
      excl_update = done.taken;
    end else begin
      model.check(excl_result === '0, "monitor result without a request pass in P3");
    end
  endtask

  function automatic excl_item excl_pass(string name, int rn, int lpid, int line,
                                         req_opcode_e opcode, bit excl, int expect_hit = -1);
    excl_item item = new();
    item.kind = PASS_REQUEST;
    item.rn = rn;
    item.lpid = lpid;
    item.line = LINE_ADDR_W'(line + excl_base);
    item.opcode = opcode;
    item.excl = excl;
    item.taken = 1'b1;
    item.expect_hit = expect_hit;
    item.name = name;
    return item;
  endfunction

  // Each directed step is followed by idle cycles unless it is part of a back-to-back group
  task automatic excl_run(int gap);
    while (excl_script.size() > 0) begin
      excl_cycle(excl_script.pop_front());
      repeat (gap) excl_cycle(null);
    end
    repeat (4) excl_cycle(null);
  endtask

  task automatic excl_directed(int gap);
    // Set and check, and a passing store clears its own entry
    excl_script.push_back(excl_pass("set", 1, 0, 'h100, READ_SHARED, 1));
    excl_script.push_back(excl_pass("check", 1, 0, 'h100, CLEAN_UNIQUE, 1, 1));
    excl_script.push_back(excl_pass("check again", 1, 0, 'h100, WRITE_NO_SNP_FULL, 1, 0));
    // Another line or another LPID misses
    excl_script.push_back(excl_pass("set 2", 2, 3, 'h200, READ_NO_SNP, 1));
    excl_script.push_back(excl_pass("other line", 2, 3, 'h201, WRITE_NO_SNP_PTL, 1, 0));
    excl_script.push_back(excl_pass("set 3", 3, 1, 'h300, READ_CLEAN, 1));
    excl_script.push_back(excl_pass("other lpid", 3, 2, 'h300, CLEAN_UNIQUE, 1, 0));
    excl_script.push_back(excl_pass("own lpid", 3, 1, 'h300, MAKE_READ_UNIQUE, 1, 1));
    // A store by another agent clears, a read does not
    excl_script.push_back(excl_pass("set 4", 4, 0, 'h400, READ_NOT_SHARED_DIRTY, 1));
    excl_script.push_back(excl_pass("other reads", 5, 0, 'h400, READ_SHARED, 0));
    excl_script.push_back(excl_pass("other evicts", 5, 0, 'h400, EVICT, 0));
    excl_script.push_back(excl_pass("still set", 4, 0, 'h400, CLEAN_UNIQUE, 1, 1));
    excl_script.push_back(excl_pass("set 4 again", 4, 0, 'h400, READ_SHARED, 1));
    excl_script.push_back(excl_pass("other writes", 5, 0, 'h400, WRITE_UNIQUE_PTL, 0));
    excl_script.push_back(excl_pass("cleared", 4, 0, 'h400, CLEAN_UNIQUE, 1, 0));
    excl_script.push_back(excl_pass("set 6", 6, 0, 'h600, READ_SHARED, 1));
    excl_script.push_back(excl_pass("same rn other lpid", 6, 1, 'h600, MAKE_UNIQUE, 0));
    excl_script.push_back(excl_pass("cleared 6", 6, 0, 'h600, WRITE_NO_SNP_FULL, 1, 0));
    excl_script.push_back(excl_pass("set 7", 7, 0, 'h700, READ_PREFER_UNIQUE, 1));
    excl_script.push_back(excl_pass("zero", 8, 0, 'h700, WRITE_NO_SNP_ZERO, 0));
    excl_script.push_back(excl_pass("cleared 7", 7, 0, 'h700, CLEAN_UNIQUE, 1, 0));
    // A failing store clears nothing
    excl_script.push_back(excl_pass("set 9", 9, 0, 'h900, READ_SHARED, 1));
    excl_script.push_back(excl_pass("fail 10", 10, 0, 'h900, CLEAN_UNIQUE, 1, 0));
    excl_script.push_back(excl_pass("kept 9", 9, 0, 'h900, CLEAN_UNIQUE, 1, 1));
    // A failing store sets its own entry, so the retry passes
    excl_script.push_back(excl_pass("first try", 11, 0, 'hb00, CLEAN_UNIQUE, 1, 0));
    excl_script.push_back(excl_pass("retry", 11, 0, 'hb00, CLEAN_UNIQUE, 1, 1));
    excl_script.push_back(excl_pass("pair load", 12, 0, 'hc00, READ_SHARED, 1));
    excl_script.push_back(excl_pass("pair lost", 13, 0, 'hc00, WRITE_UNIQUE_FULL, 0));
    excl_script.push_back(excl_pass("pair store", 12, 0, 'hc00, CLEAN_UNIQUE, 1, 0));
    excl_script.push_back(excl_pass("pair load again", 12, 0, 'hc00, READ_SHARED, 1));
    excl_script.push_back(excl_pass("pair store again", 12, 0, 'hc00, CLEAN_UNIQUE, 1, 1));
    // A plain store of the agent itself keeps its entry
    excl_script.push_back(excl_pass("set 14", 14, 0, 'he00, READ_SHARED, 1));
    excl_script.push_back(excl_pass("own plain store", 14, 0, 'he00, READ_UNIQUE, 0));
    excl_script.push_back(excl_pass("kept 14", 14, 0, 'he00, CLEAN_UNIQUE, 1, 1));
    // A new load moves the agent's entry
    excl_script.push_back(excl_pass("set 15", 15, 0, 'hf00, READ_SHARED, 1));
    excl_script.push_back(excl_pass("move 15", 15, 0, 'hf01, READ_SHARED, 1));
    excl_script.push_back(excl_pass("old line", 15, 0, 'hf00, CLEAN_UNIQUE, 1, 0));
    excl_script.push_back(excl_pass("new line", 15, 0, 'hf01, CLEAN_UNIQUE, 1, 0));
    excl_run(gap);
  endtask

  // Fills the monitor, then one more agent replaces the entry set longest ago
  task automatic excl_replacement(int gap);
    excl_item item;
    for (int a = 0; a < EXCL_ENTRIES; a++) begin
      excl_script.push_back(excl_pass("fill", a % RN_COUNT, a / RN_COUNT, 'h1000 + a, READ_SHARED,
                                      1));
    end
    // Agent 1 loads again, so agent 0 is now the oldest and agent 1 the newest
    excl_script.push_back(excl_pass("refresh", 1, 0, 'h1001, READ_CLEAN, 1));
    excl_script.push_back(excl_pass("newcomer", 0, 20, 'h2000, READ_SHARED, 1));
    // The passing store frees an entry, which the failing store then takes
    excl_script.push_back(excl_pass("refreshed kept", 1, 0, 'h1001, CLEAN_UNIQUE, 1, 1));
    excl_script.push_back(excl_pass("oldest lost", 0, 0, 'h1000, CLEAN_UNIQUE, 1, 0));
    excl_script.push_back(excl_pass("third kept", 2, 0, 'h1002, CLEAN_UNIQUE, 1, 1));
    excl_script.push_back(excl_pass("newcomer kept", 0, 20, 'h2000, CLEAN_UNIQUE, 1, 1));
    excl_script.push_back(excl_pass("fourth kept", 3, 0, 'h1003, MAKE_READ_UNIQUE, 1, 1));
    // Full again: the failing store of a new agent replaces the oldest, agent 4
    excl_script.push_back(excl_pass("fill again", 1, 0, 'h1001, READ_SHARED, 1));
    excl_script.push_back(excl_pass("fill again", 2, 21, 'h2002, READ_SHARED, 1));
    excl_script.push_back(excl_pass("fill again", 3, 21, 'h2003, READ_NO_SNP, 1));
    excl_script.push_back(excl_pass("new failing", 5, 20, 'h2001, CLEAN_UNIQUE, 1, 0));
    excl_script.push_back(excl_pass("fifth lost", 4, 0, 'h1004, CLEAN_UNIQUE, 1, 0));
    excl_script.push_back(excl_pass("new retry", 5, 20, 'h2001, CLEAN_UNIQUE, 1, 1));
    // A replayed pass changes nothing
    item = excl_pass("replayed", 6, 0, 'h1006, CLEAN_UNIQUE, 1, 1);
    item.taken = 1'b0;
    excl_script.push_back(item);
    excl_script.push_back(excl_pass("after replay", 6, 0, 'h1006, CLEAN_UNIQUE, 1, 1));
    excl_run(gap);
  endtask

  // Random passes over few agents and lines, with back-to-back passes and replays
  task automatic excl_random(int passes, int agents, int lines, int held_percent);
    localparam req_opcode_e OPCODES[14] = '{
        READ_SHARED,
        READ_CLEAN,
        READ_NO_SNP,
        READ_PREFER_UNIQUE,
        READ_UNIQUE,
        READ_ONCE,
        CLEAN_UNIQUE,
        MAKE_READ_UNIQUE,
        MAKE_UNIQUE,
        WRITE_NO_SNP_FULL,
        WRITE_NO_SNP_PTL,
        WRITE_UNIQUE_PTL,
        WRITE_NO_SNP_ZERO,
        EVICT
    };
    for (int n = 0; n < passes; n++) begin
      excl_item item = null;
      int choice = $urandom_range(0, 99);
      if (choice < held_percent && monitor.entries.size() > 0) begin
        // A store by an agent that holds an entry, which passes unless a pass ahead changes it
        int index = $urandom_range(0, monitor.entries.size() - 1);
        localparam req_opcode_e STORES[3] = '{CLEAN_UNIQUE, MAKE_READ_UNIQUE, WRITE_NO_SNP_FULL};
        item = excl_pass("held store", monitor.entries[index].rn, monitor.entries[index].lpid, 0,
                         STORES[$urandom_range(0, 2)], 1);
        item.line = monitor.entries[index].line;
      end else if (choice < 70) begin
        int agent = $urandom_range(0, agents - 1);
        item = excl_pass("random", agent % RN_COUNT, agent / RN_COUNT,
                         int'($urandom_range(0, lines - 1)), OPCODES[$urandom_range(0, 13)],
                         $urandom_range(0, 99) < 70);
        item.taken = $urandom_range(0, 99) < 90;
      end else if (choice < 80) begin
        item = excl_pass("second pass", 0, 0, int'($urandom_range(0, lines - 1)), READ_SHARED, 1);
        item.kind = $urandom_range(0, 1) ? PASS_PLACE : PASS_UNDO;
      end
      excl_cycle(item);
    end
    repeat (4) excl_cycle(null);
  endtask

  // SEQUENCE
  int seed;
  int epoch;
  int values[QOS_CLASSES];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    model = new(DEPTH, RN_COUNT);
    foreach (rns[i]) rns[i] = new(i);
    rogue_rate = 20;
    ready_percent = 80;
    accepted_total = 0;
    retried_total = 0;
    completed_total = 0;
    sent_total = 0;
    cycle = 0;
    clear_state();
    values = '{DEPTH / 32 + 1, DEPTH / 32 + 1, DEPTH / 32 + 1, DEPTH / 32 + 1};
    set_reserved(values);
    set_phase(PHASE_NORMAL);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    last_progress = 0;

    for (epoch = 0; epoch < 2; epoch++) begin
      automatic longint epoch_start = cycle;
      automatic longint full_start = cycle + 3000 + $urandom_range(0, 1000);
      automatic longint storm_start = full_start + 5000;
      automatic longint storm_end = storm_start + 9000;
      automatic longint reset_at = (epoch == 0) ? storm_start + 6000 + $urandom_range(0, 2000) : -1;
      automatic bit done = 1'b0;
      while (!done) begin
        @(posedge clk);
        #1;
        cycle++;
        if (epoch == 0 && cycle == epoch_start + 20) init_done = 1'b1;
        if (cycle == storm_start) set_phase(PHASE_STORM);
        if (cycle == full_start) set_phase(PHASE_FULL);
        if (cycle == storm_end) set_phase(PHASE_DRAIN);
        ready_percent = (cycle % 2000 < 150) ? 10 : 80;
        drive();
        @(negedge clk);
        observe();

        if (cycle == reset_at) begin
          // Reset in mid-storm, with an oversubscribed reservation that leaves no pool
          rst_n = 1'b0;
          clear_state();
          values = '{DEPTH - 2, DEPTH / 8, DEPTH / 8, DEPTH / 8};
          set_reserved(values);
          set_phase(PHASE_NORMAL);
          repeat (3) @(posedge clk);
          #1;
          model.check(!rsp_valid && !alloc_valid && !rxreq_credit_return,
                      "outputs active during reset");
          rst_n = 1'b1;
          last_progress = cycle;
          // init_done stays high, so the first credit and transfer follow reset at once
          done = 1'b1;
        end
        if (phase == PHASE_DRAIN && all_resolved() && busy_entries() == 0) done = 1'b1;
        if (cycle - last_progress > IDLE_LIMIT && !all_resolved()) begin
          model.fail($sformatf("no decision for %0d cycles with requests outstanding", IDLE_LIMIT));
          done  = 1'b1;
          epoch = 2;
        end
        if (cycle > CYCLE_LIMIT) begin
          model.fail("cycle limit reached");
          done  = 1'b1;
          epoch = 2;
        end
        if (model.errors > 10) begin
          done  = 1'b1;
          epoch = 2;
        end
      end
    end

    // End of run
    for (int p = 0; p < PAIRS; p++) begin
      model.check(model.credits[p] == 0, $sformatf(
                  "pair %0d still holds %0d credits", p, model.credits[p]));
    end
    model.check(model.worst_any_wait > 0, "no grant was measured");
    model.check(model.max_pending > RETRY_QUEUE_DEPTH, $sformatf(
                "storm reached only %0d pending retries", model.max_pending));

    // Exclusive monitor, spaced and back to back
    rxreq_flit_valid = 1'b0;
    release_valid = 1'b0;
    monitor = new();
    excl_next_entry = 0;
    excl_checks = 0;
    excl_base = 0;
    excl_directed(3);
    excl_base = 'h10000;
    excl_directed(0);
    excl_base = 'h20000;
    excl_replacement(2);
    excl_base = 'h30000;
    excl_replacement(0);
    excl_base = 0;
    excl_random(4000, 12, 4, 20);
    excl_random(6000, 160, 128, 4);
    model.check(monitor.replaced > 100, $sformatf("the monitor replaced only %0d entries",
                                                  monitor.replaced));
    model.check(monitor.stores_passed > 100 && monitor.stores_checked > monitor.stores_passed,
                $sformatf("only %0d of %0d exclusive stores passed", monitor.stores_passed,
                          monitor.stores_checked));
    $display("rxreq: monitor %0d passes checked, %0d stores (%0d passed), %0d replaced, %0d cleared",
             excl_checks, monitor.stores_checked, monitor.stores_passed, monitor.replaced,
             monitor.clears_seen);
    $display(
        "rxreq: seed %0d, %0d cycles, %0d sent, %0d accepted, %0d retried, %0d completed with error",
        seed, cycle, sent_total, accepted_total, retried_total, completed_total);
    $display(
        "rxreq: worst wait %0d grants with at most 64 pending (%0d samples), %0d overall, peak %0d pending",
        model.worst_fair_wait, model.fair_samples, model.worst_any_wait, model.max_pending);
    $display("rxreq: %0d checks, %0d errors", model.checks, model.errors);
    if (model.errors == 0 && model.checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
