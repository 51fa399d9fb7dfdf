// TESTBENCH SETTINGS

class tb_settings;
  int unsigned seed = 1;
  int rn_count = 16;
  int credit_percent = 100;  // chance a free TX credit is given each cycle
  int rx_latency_max = 4;  // mesh cycles before a flit reaches Home
  int direct_latency_min = 1;
  int direct_latency_max = 16;
  int rn_delay_max = 8;  // RN think time before data, CompAck or snoop answer
  int sn_latency_min = 4;
  int sn_latency_max = 40;
  bit sn_fixed_latency;  // bandwidth run: every SN answer after sn_latency_min
  int sn_nderr_percent;
  int sn_derr_percent;
  int sn_silent_percent;
  int sn_poison_percent;
  int fault_permille;  // recovery run: faults on this share of data messages and SN requests
  bit sn_all_choices;  // SN also varies its WriteNoSnpZero answers and silences DWT writes after data
  int cancel_percent = 10;
  int cah_percent = 30;
  int comp_ack_combined_percent = 50;
  bit stop_on_error;
endclass

// Random helpers on the seeded class generator
class tb_random;
  static function int range(int low, int high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  static function bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  static function tb_line_t line(bit full = 1);
    tb_line_t result;
    for (int word = 0; word < LINE_BYTES / 4; word++) result.data[32*word+:32] = $urandom;
    result.valid = '1;
    if (!full) begin
      result.valid = {$urandom, $urandom};
      if (result.valid == '1) result.valid[0] = 1'b0;
    end
    result.poison = '0;
    return result;
  endfunction
endclass

// A stop flag that forked loops poll. Verilator passes a join_none process its own
// copy of a task's local variable that the process only reads, so a flag set by
// another process is kept in an object and reached through its handle.
class tb_flag;
  bit value;
endclass

// A data fault a test asks for: bad parity bytes and RespErr DERR per beat, poisoned words
typedef struct {
  logic [BE_W-1:0] parity_flip[2];
  bit err_beat[2];
  logic [WORDS_PER_LINE-1:0] poison;
} tb_data_fault_t;

typedef class tb_rn_request;

// One injected fault and what it must leave behind
class tb_fault;
  err_type_e err_type;
  line_addr_t line;
  int source;
  int sn_txn_id = -1;
  bit on_sn_rxdat;
  int cycle;
  int wait_start = -1;  // silent SN: latest cycle its wait on the SN can have begun
  tb_rn_request request;  // affected request, when the injector knows it
  bit matched;
  string kind;  // class of the injection, for the mix of the recovery run
endclass

class tb_fault_log;
  tb_fault faults[$];

  function void add(tb_fault fault);
    faults.push_back(fault);
  endfunction
endclass

// Direct messages between RNs and the SN that the mesh carries outside the slice
class tb_direct_message;
  bit is_data;
  logic [BE_W-1:0] parity_flip[2];  // data bytes sent with bad parity
  rsp_flit_t rsp;
  tb_data_msg_t data;
  int to_rn = -1;  // -1 for the SN
endclass

typedef class jun_rn_model;
typedef class jun_sn_model;
typedef class jun_scoreboard;

// LINK DRIVES
// Every flit and credit return that the models send is driven by one of three loops, right
// after the loop's own wait on the clocking block, and checked at the port at the next edge.
// In Verilator a clocking-block drive from a thread woken at the edge by a flag or event set
// there, or forked there, is applied an edge late, which can drop or repeat a flit or credit.

typedef struct packed {
  logic      rxreq_valid;
  req_flit_t rxreq;
  logic      rxrsp_valid;
  rsp_flit_t rxrsp;
  logic      rxdat_valid;
  dat_flit_t rxdat;
} tb_rx_drive_t;

typedef struct packed {
  logic txrsp;
  logic txdat;
  logic txsnp;
} tb_tx_credit_t;

typedef struct packed {
  logic      txreq_credit;
  logic      txdat_credit;
  logic      rxrsp_valid;
  rsp_flit_t rxrsp;
  logic      rxdat_valid;
  dat_flit_t rxdat;
} tb_sn_drive_t;

// Whether a port shows the valid or credit pulse driven at the last edge, and its flit
function automatic bit drive_landed(logic port_valid, logic driven_valid, bit same_flit = 1);
  return port_valid === driven_valid && (!driven_valid || same_flit);
endfunction

// MESH

class jun_mesh_model;
  virtual jun_hn_if vif;
  tb_settings settings;
  jun_cfg_t cfg;
  jun_rn_model rns[$];
  jun_sn_model sn;

  // Each RN's own request queue, with credited re-sends ahead of new requests
  req_flit_t rxreq_resends[int][$];
  req_flit_t rxreq_new[int][$];
  longint rxreq_resend_order[int][$];  // when each flit was queued
  longint rxreq_new_order[int][$];
  longint rxreq_queued;
  int rxreq_pending;
  std::mailbox #(rsp_flit_t) rxrsp_queue = new();
  std::mailbox #(dat_flit_t) rxdat_queue = new();

  // credits held on Home's receive channels
  int rxreq_credits;
  int rxrsp_credits;
  int rxdat_credits;

  // credits Home holds on its transmit channels
  int txrsp_given;
  int txdat_given;
  int txsnp_given;
  bit credits_frozen;  // a test withholds every TX credit
  int txrsp_cap = -1;  // a test keeps the TXRSP credits out below link_depth
  int lone_txrsp_edge;  // a test's one TXRSP credit, seen at this edge after the release

  // Port counts for the retry and bandwidth runs
  int rxdat_beats;
  int rxreq_flits;
  int txrsp_flits;
  int retry_acks;
  int grants;
  int rxreq_credit_waits;  // cycles with a flit queued and no credit
  int rxdat_credit_waits;
  int rxdat_empty;  // cycles with no beat queued
  int rxdat_credits_held;  // credits held, summed over cycles
  int epoch;  // moves on at each reset, which drops older messages
  int cycle;
  int errors;
  tb_fault_log fault_log = new();
  tb_rn_request requests_by_line[line_addr_t][$];  // every request sent, for the fault checks
  int rn_fault_turn;  // recovery run: kind of the next random fault
  int sn_fault_turn;

  function new(virtual jun_hn_if vif, tb_settings settings, jun_cfg_t cfg);
    this.vif = vif;
    this.settings = settings;
    this.cfg = cfg;
  endfunction

  // A push_back through another object's handle fails to compile in Verilator 5.052,
  // whose C++ takes the queue as const, so the RN models add requests here.
  function void note_request(line_addr_t line, tb_rn_request request);
    requests_by_line[line].push_back(request);
  endfunction

  function void reset();
    rsp_flit_t rsp;
    dat_flit_t dat;
    epoch++;
    rxreq_credits = 0;
    rxrsp_credits = 0;
    rxdat_credits = 0;
    txrsp_given   = 0;
    txdat_given   = 0;
    txsnp_given   = 0;
    rxreq_resends.delete();
    rxreq_new.delete();
    rxreq_resend_order.delete();
    rxreq_new_order.delete();
    rxreq_pending = 0;
    while (rxrsp_queue.try_get(rsp) != 0) rsp = '0;
    while (rxdat_queue.try_get(dat) != 0) dat = '0;
  endfunction

  // One flit a cycle on each of Home's receive channels, each against a credit
  task automatic drive_rx();
    tb_rx_drive_t drive;
    tb_rx_drive_t last;
    bit driven;
    rsp_flit_t rsp;
    dat_flit_t dat;
    vif.cb.rxreq_flit_valid <= 1'b0;
    vif.cb.rxrsp_flit_valid <= 1'b0;
    vif.cb.rxdat_flit_valid <= 1'b0;
    forever begin
      @(vif.cb);
      if (driven) check_rx(last);
      drive = '0;

      // Nothing goes while rst_n is low, which also covers the edge of the release
      if (vif.rst_n) begin
        if (vif.cb.rxreq_credit_return) rxreq_credits++;
        if (vif.cb.rxrsp_credit_return) rxrsp_credits++;
        if (vif.cb.rxdat_credit_return) rxdat_credits++;
        if (rxreq_credits == 0 && rxreq_pending > 0) rxreq_credit_waits++;
        if (rxdat_credits == 0 && rxdat_queue.num() > 0) rxdat_credit_waits++;
        if (rxdat_queue.num() == 0) rxdat_empty++;
        rxdat_credits_held += rxdat_credits;
        if (rxreq_credits > 0 && next_req(drive.rxreq)) begin
          drive.rxreq_valid = 1'b1;
          rxreq_credits--;
          rxreq_flits++;
        end
        if (rxrsp_credits > 0 && rxrsp_queue.try_get(rsp)) begin
          drive.rxrsp_valid = 1'b1;
          drive.rxrsp = rsp;
          rxrsp_credits--;
        end
        if (rxdat_credits > 0 && rxdat_queue.try_get(dat)) begin
          drive.rxdat_valid = 1'b1;
          drive.rxdat = dat;
          rxdat_credits--;
          rxdat_beats++;
        end
      end

      vif.cb.rxreq_flit_valid <= drive.rxreq_valid;
      vif.cb.rxrsp_flit_valid <= drive.rxrsp_valid;
      vif.cb.rxdat_flit_valid <= drive.rxdat_valid;
      if (drive.rxreq_valid) vif.cb.rxreq_flit <= drive.rxreq;
      if (drive.rxrsp_valid) vif.cb.rxrsp_flit <= drive.rxrsp;
      if (drive.rxdat_valid) vif.cb.rxdat_flit <= drive.rxdat;
      last   = drive;
      driven = 1;
    end
  endtask

  function void check_rx(tb_rx_drive_t last);
    if (!drive_landed(vif.rxreq_flit_valid, last.rxreq_valid, vif.rxreq_flit === last.rxreq))
      error("RXREQ port differs from the drive of the last edge");
    if (!drive_landed(vif.rxrsp_flit_valid, last.rxrsp_valid, vif.rxrsp_flit === last.rxrsp))
      error("RXRSP port differs from the drive of the last edge");
    if (!drive_landed(vif.rxdat_flit_valid, last.rxdat_valid, vif.rxdat_flit === last.rxdat))
      error("RXDAT port differs from the drive of the last edge");
  endfunction

  // Gives TX credits with random backpressure, and delivers what Home sends. The mesh is
  // reset with the slice and gives no credit while rst_n is low. A credit given at the edge
  // of the release was kept or cleared by reset() depending on which thread ran first. The
  // first credit is seen at edge 3, because the slice takes no input before it.
  task automatic serve_tx();
    tb_tx_credit_t credit;
    tb_tx_credit_t last;
    bit driven;
    bit released;  // rst_n was high at the last edge too
    int edges;  // edges with rst_n high since the release
    vif.cb.txrsp_credit_return <= 1'b0;
    vif.cb.txdat_credit_return <= 1'b0;
    vif.cb.txsnp_credit_return <= 1'b0;
    forever begin
      @(vif.cb);
      cycle++;
      if (driven) check_tx(last);
      credit = '0;
      if (vif.rst_n) begin
        if (vif.cb.txrsp_flit_valid) begin
          txrsp_given--;
          txrsp_flits++;
          if (vif.cb.txrsp_flit.opcode == RETRY_ACK) retry_acks++;
          if (vif.cb.txrsp_flit.opcode == PCRD_GRANT) grants++;
          deliver_rsp(vif.cb.txrsp_flit);
        end
        if (vif.cb.txdat_flit_valid) begin
          txdat_given--;
          deliver_dat(vif.cb.txdat_flit);
        end
        if (vif.cb.txsnp_flit_valid) begin
          txsnp_given--;
          deliver_snp(vif.cb.txsnp_flit);
        end
        if (released) begin
          credit.txrsp = give(txrsp_given, txrsp_cap);
          credit.txdat = give(txdat_given);
          credit.txsnp = give(txsnp_given);
        end
      end
      edges = vif.rst_n ? edges + 1 : 0;

      // A lone credit for edge 1 is held through the reset, because the mesh cannot tell
      // the last edge before the release. One seen before edge 3 is lost by rule, so the
      // model does not count it as held by the slice.
      if ((lone_txrsp_edge == 1 && !vif.rst_n) ||
          (lone_txrsp_edge > 1 && edges == lone_txrsp_edge - 1)) begin
        if (!credit.txrsp && lone_txrsp_edge >= 3) txrsp_given++;
        credit.txrsp = 1'b1;
      end
      released = vif.rst_n;
      vif.cb.txrsp_credit_return <= credit.txrsp;
      vif.cb.txdat_credit_return <= credit.txdat;
      vif.cb.txsnp_credit_return <= credit.txsnp;
      last   = credit;
      driven = 1;
    end
  endtask

  function void check_tx(tb_tx_credit_t last);
    if (!drive_landed(vif.txrsp_credit_return, last.txrsp))
      error("TXRSP credit return differs from the drive of the last edge");
    if (!drive_landed(vif.txdat_credit_return, last.txdat))
      error("TXDAT credit return differs from the drive of the last edge");
    if (!drive_landed(vif.txsnp_credit_return, last.txsnp))
      error("TXSNP credit return differs from the drive of the last edge");
  endfunction

  // At most link_depth credits out, well inside the limit of 15
  function bit give(ref int given, input int cap = -1);
    if (credits_frozen || given >= (cap >= 0 ? cap : cfg.link_depth)) return 0;
    if (!tb_random::chance(settings.credit_percent)) return 0;
    given++;
    return 1;
  endfunction

  function void deliver_rsp(rsp_flit_t flit);
    if (flit.tgt_id < rns.size()) rns[flit.tgt_id].receive_rsp(flit);
  endfunction

  function void deliver_dat(dat_flit_t flit);
    if (flit.tgt_id < rns.size()) rns[flit.tgt_id].receive_dat_beat(flit, 0);
  endfunction

  function void deliver_snp(snp_flit_t flit);
    foreach (rns[rn]) if (flit.tgt_mask[rn]) rns[rn].receive_snoop(flit);
  endfunction

  // Oldest first over the heads of the RN queues. An RN puts a credited re-send
  // at its head, ahead of its new requests, because Home holds an entry for the
  // credit until the re-send arrives.
  function bit next_req(output req_flit_t flit);
    int chosen;
    bit resend;
    longint oldest;
    flit = '0;
    if (rxreq_pending == 0) return 0;
    chosen = -1;
    foreach (rxreq_new[source]) begin
      bit source_resend;
      longint order;
      source_resend = rxreq_resends[source].size() > 0;
      if (source_resend) order = rxreq_resend_order[source][0];
      else if (rxreq_new[source].size() > 0) order = rxreq_new_order[source][0];
      else continue;
      if (chosen < 0 || order < oldest) begin
        chosen = source;
        resend = source_resend;
        oldest = order;
      end
    end
    if (chosen < 0) return 0;
    if (resend) begin
      flit = rxreq_resends[chosen].pop_front();
      void'(rxreq_resend_order[chosen].pop_front());
    end else begin
      flit = rxreq_new[chosen].pop_front();
      void'(rxreq_new_order[chosen].pop_front());
    end
    rxreq_pending--;
    return 1;
  endfunction

  // Requests and responses from an RN reach Home after a random mesh delay
  task automatic send_req(req_flit_t flit);
    int start;
    int source;
    start = epoch;
    repeat (tb_random::range(0, settings.rx_latency_max)) @(vif.cb);
    if (epoch != start) return;
    source = int'(flit.src_id);
    if (!rxreq_new.exists(source)) begin
      rxreq_new[source] = {};
      rxreq_new_order[source] = {};
      rxreq_resends[source] = {};
      rxreq_resend_order[source] = {};
    end
    if (flit.allow_retry) begin
      rxreq_new[source].push_back(flit);
      rxreq_new_order[source].push_back(rxreq_queued);
    end else begin
      rxreq_resends[source].push_back(flit);
      rxreq_resend_order[source].push_back(rxreq_queued);
    end
    rxreq_queued++;
    rxreq_pending++;
  endtask

  task automatic send_rsp(rsp_flit_t flit);
    int start;
    start = epoch;
    repeat (tb_random::range(0, settings.rx_latency_max)) @(vif.cb);
    if (epoch == start) rxrsp_queue.put(flit);
  endtask

  // Both beats go to the queue together so a cancel is never split
  task automatic send_dat(dat_flit_t beats[2]);
    int first;
    int start;
    start = epoch;
    repeat (tb_random::range(0, settings.rx_latency_max)) @(vif.cb);
    if (epoch != start) return;
    first = tb_random::range(0, 1);
    rxdat_queue.put(beats[first]);
    rxdat_queue.put(beats[1-first]);
  endtask

  // Beat 0 at once and beat 1 after gap cycles, so other messages come between them
  task automatic send_dat_split(dat_flit_t beats[2], int gap);
    int start;
    start = epoch;
    rxdat_queue.put(beats[0]);
    repeat (gap) @(vif.cb);
    if (epoch == start) rxdat_queue.put(beats[1]);
  endtask

  // Direct RN to SN and SN to RN paths, within 64 cycles
  task automatic send_direct(tb_direct_message message);
    int start;
    start = epoch;
    repeat (tb_random::range(settings.direct_latency_min, settings.direct_latency_max)) @(vif.cb);
    if (epoch != start) return;
    if (message.to_rn < 0) sn.receive_direct(message);
    else if (message.to_rn < rns.size()) rns[message.to_rn].receive_direct(message);
  endtask

  function void error(string text);
    errors++;
    $error("mesh: %s", text);
  endfunction
endclass

// REQUEST NODE

class tb_rn_request;
  req_flit_t       flit;
  tb_line_t        write_line;
  bit              cancel;
  bit              done;
  bit              data_sent;
  bit              comp_seen;
  bit              dbid_seen;
  bit              comp_ack_sent;
  int              dbid;
  int              data_target;
  int              comp_data_beats;
  tb_line_t        comp_data;
  logic      [2:0] comp_resp;
  logic      [1:0] resp_err;
  int              comp_ack_txn     = -1;
  int              comp_ack_target;
  bit              need_cmo;
  bit              need_persist;
  bit              cmo_seen;
  bit              persist_seen;
  bit              retried;
  bit              need_receipt;  // ordered ReadNoSnp or ReadOnce
  int              receipts;
  int              receipt_cycle    = -1;
  event            finished;
  int              issue_cycle;
  int              first_issue_cycle;  // before any retry
  int              done_cycle;

  // tags
  tb_beat_tags_t [1:0] write_tags;  // tag and tag_update of each beat of the write data
  bit              need_tag_match;
  int              tag_matches;
  int              tag_matches_home;  // of them, sent by Home
  logic      [2:0] tag_match_resp;
  logic      [1:0] tag_match_resp_err;
  int              tag_match_cycle = -1;
endclass

// Snoop answers outside the protocol, for the next snoop of one line. Only a test
// sets them, and no other path of the RN model sends such traffic.
// A test may also ask for nothing but a fixed delay of a legal answer.
class tb_bad_snoop;
  bit clean_data;  // SnpRespData_I of the copy although RetToSrc is clear
  bit dirty_data;  // SnpRespData_I_PD of dirty_line from a copy that is only SC
  tb_line_t dirty_line;
  bit twice;  // the data message again after twice_gap cycles, with other data
  int twice_gap = 4;
  int split;  // cycles between the two beats of the first message
  int delay = -1;  // fixed answer delay, or -1 for the usual random one

  // What the RN sent
  int snoop_id = -1;
  logic [2:0] resp;
  tb_line_t sent_line;
endclass

class jun_rn_model;
  int id;
  jun_cfg_t cfg;
  tb_settings settings;
  jun_mesh_model mesh;
  virtual jun_hn_if vif;
  rn_state_e state[line_addr_t];
  tb_line_t cache[line_addr_t];
  tb_rn_request outstanding[int];
  tb_rn_request retried[QOS_CLASSES][$];
  int credits[QOS_CLASSES];
  int outstanding_limit;  // requests in flight at once, 0 for no limit
  int next_txn;
  int ordered_dbids;  // DBIDRespOrd seen, for streams that wait on it
  int errors;
  int completed;
  tb_data_fault_t write_fault[line_addr_t];  // taken by the next write data of the line
  tb_data_fault_t snoop_fault[line_addr_t];  // taken by the next snoop data of the line
  bit drop_before_data[line_addr_t];  // silent drop before CopyBack data
  bit data_held[line_addr_t];  // write data of the line waits while set
  int comp_ack_delay;  // extra cycles before each CompAck
  bit snoop_keeps_shared;  // a sharing snoop of a UD line always leaves SC
  tb_bad_snoop bad_snoop[line_addr_t];  // misbehaving answer for the next snoop of a line
  tb_rn_request match_writes[int];  // last write with TagOp Match of each TxnID

  function new(int id, jun_cfg_t cfg, tb_settings settings, jun_mesh_model mesh,
               virtual jun_hn_if vif);
    this.id = id;
    this.cfg = cfg;
    this.settings = settings;
    this.mesh = mesh;
    this.vif = vif;
  endfunction

  function void reset();
    state.delete();
    cache.delete();
    outstanding.delete();
    foreach (retried[class_id]) retried[class_id].delete();
    credits = '{default: 0};
    match_writes.delete();
  endfunction

  function rn_state_e line_state(line_addr_t line);
    return state.exists(line) ? state[line] : RN_I;
  endfunction

  function int free_txn_id();
    for (int tries = 0; tries < 256; tries++) begin
      next_txn = (next_txn + 1) % 256;
      if (!outstanding.exists(next_txn)) return next_txn;
    end
    return -1;
  endfunction

  function req_flit_t make_request(req_opcode_e opcode, logic [ADDR_W-1:0] addr);
    req_flit_t flit;
    flit = '0;
    flit.qos = 4'($urandom);
    flit.tgt_id = NODE_ID_W'(cfg.hn_node_id);
    flit.src_id = NODE_ID_W'(id);
    flit.opcode = opcode;
    flit.size = 3'd6;
    flit.addr = addr;
    flit.allow_retry = 1'b1;
    flit.mem_attr = '{allocate: 1'b1, cacheable: 1'b1, device: 1'b0, early_write_ack: 1'b1};
    flit.snp_attr = op_info(opcode).snoopable;
    flit.exp_comp_ack = opcode inside {READ_CLEAN, READ_NOT_SHARED_DIRTY, READ_SHARED,
                                       READ_UNIQUE, READ_PREFER_UNIQUE, MAKE_READ_UNIQUE,
                                       CLEAN_UNIQUE, MAKE_UNIQUE};
    return flit;
  endfunction

  // Sends one request and waits for its last message
  task automatic transact(req_flit_t flit, tb_line_t write_line = '0, bit cancel = 0);
    tb_rn_request request;
    transact_request(flit, write_line, cancel, request);
  endtask

  // As transact, and hands back the finished request with its responses
  task automatic transact_request(req_flit_t flit, tb_line_t write_line, bit cancel,
                                  output tb_rn_request request);
    int txn_id;
    while (outstanding_limit > 0 && outstanding.size() >= outstanding_limit) @(vif.cb);
    txn_id = free_txn_id();
    while (txn_id < 0) begin
      @(vif.cb);
      txn_id = free_txn_id();
    end
    flit.txn_id = TXN_ID_W'(txn_id);
    request = new();
    request.flit = flit;
    request.write_line = write_line;
    request.cancel = cancel;
    request.need_cmo = op_info(flit.opcode).cmo != CMO_NONE &&
        op_info(flit.opcode).flow != FLOW_DATALESS;
    // Persist is owed to CleanSharedPersistSep and to the writes with a persist CMO
    request.need_persist = flit.opcode == CLEAN_SHARED_PERSIST_SEP ||
        (request.need_cmo && op_info(flit.opcode).cmo == CMO_PERSIST_SEP);
    request.need_receipt = flit.opcode inside {READ_NO_SNP, READ_ONCE} && flit.order != ORDER_NONE;
    request.need_tag_match = flit.tag_op == TAG_OP_MATCH && flit.opcode inside
        {WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL, WRITE_NO_SNP_DEF, WRITE_UNIQUE_PTL, WRITE_UNIQUE_FULL};
    if (request.need_tag_match) match_writes[txn_id] = request;
    request.issue_cycle = mesh.cycle;
    request.first_issue_cycle = mesh.cycle;
    outstanding[txn_id] = request;
    mesh.note_request(line_of(flit.addr), request);
    mesh.send_req(flit);
    wait (request.done);
    completed++;
  endtask

  // RESPONSES FROM HOME

  function void receive_rsp(rsp_flit_t flit);
    tb_rn_request request;
    int start;
    start = mesh.epoch;
    if (flit.opcode == PCRD_GRANT) begin
      grant(int'(flit.pcrd_type));
      return;
    end
    if (flit.opcode == TAG_MATCH) begin
      receive_tag_match(flit);
      return;
    end
    if (!outstanding.exists(flit.txn_id)) begin
      error($sformatf("%s for txn %0d with nothing outstanding", flit.opcode.name(), flit.txn_id));
      return;
    end
    request = outstanding[flit.txn_id];
    case (flit.opcode)
      RETRY_ACK: begin
        request.retried = 1;
        retried[flit.pcrd_type[1:0]].push_back(request);
      end
      DBID_RESP, DBID_RESP_ORD: begin
        if (flit.opcode == DBID_RESP_ORD) ordered_dbids++;
        request.dbid_seen = 1;
        request.dbid = flit.dbid;
        request.data_target = cfg.hn_node_id;
        fork
          send_write_data(request, start);
        join_none
      end
      COMP_DBID_RESP: begin
        request.dbid_seen = 1;
        request.comp_seen = 1;
        request.dbid = flit.dbid;
        request.data_target = cfg.hn_node_id;
        request.resp_err = flit.resp_err;
        fork
          send_write_data(request, start);
        join_none
      end
      COMP: begin
        request.comp_seen = 1;
        request.resp_err = flit.resp_err;
        request.comp_resp = flit.resp;
        request.dbid = flit.dbid;
        complete_dataless(request, flit);
      end
      COMP_CMO: request.cmo_seen = 1;
      PERSIST: request.persist_seen = 1;
      COMP_PERSIST: begin
        request.cmo_seen = 1;
        request.persist_seen = 1;
        // For a dataless CleanSharedPersistSep it stands for Comp too
        if (op_info(request.flit.opcode).flow == FLOW_DATALESS) begin
          request.comp_seen = 1;
          request.resp_err = flit.resp_err;
        end
      end
      READ_RECEIPT: begin
        request.receipts++;
        if (request.receipt_cycle < 0) request.receipt_cycle = mesh.cycle;
      end
      default: error($sformatf("unexpected %s", flit.opcode.name()));
    endcase
    check_done(request);
  endfunction

  // TagMatch from Home or from the SN. A write waits for exactly one, and one that
  // comes after it is counted against the write it names.
  function void receive_tag_match(rsp_flit_t flit);
    tb_rn_request request;
    if (!match_writes.exists(flit.txn_id)) begin
      error($sformatf("TagMatch from node %0d for txn %0d, which no write with TagOp Match used",
                      flit.src_id, flit.txn_id));
      return;
    end
    request = match_writes[flit.txn_id];
    request.tag_matches++;
    if (flit.src_id == cfg.hn_node_id) request.tag_matches_home++;
    if (request.tag_matches > 1) begin
      error($sformatf("TagMatch number %0d for %s txn %0d, from node %0d", request.tag_matches,
                      request.flit.opcode.name(), flit.txn_id, flit.src_id));
      return;
    end
    request.tag_match_resp = flit.resp;
    request.tag_match_resp_err = flit.resp_err;
    request.tag_match_cycle = mesh.cycle;
    if (flit.tag_op != TAG_OP_MATCH)
      error($sformatf("TagMatch for txn %0d with TagOp %0d", flit.txn_id, flit.tag_op));
    if (outstanding.exists(flit.txn_id) && outstanding[flit.txn_id] == request) check_done(request);
  endfunction

  // Comp for a dataless request or a CopyBack answered with Comp alone
  function void complete_dataless(tb_rn_request request, rsp_flit_t flit);
    line_addr_t line;
    flow_e flow;
    line = line_of(request.flit.addr);

    // MakeReadUnique is a read, but with the requester present it ends with Comp
    flow = op_info(request.flit.opcode).flow;
    if (request.flit.opcode == MAKE_READ_UNIQUE) flow = FLOW_DATALESS;
    case (flow)
      FLOW_DATALESS: begin
        case (request.flit.opcode)
          // A failing exclusive store gets Comp_SC or Comp_I and keeps its state
          CLEAN_UNIQUE, MAKE_READ_UNIQUE:
          if (flit.resp == RESP_UC)
            state[line] = line_state(line) inside {RN_SC, RN_UC} ? RN_UC : RN_UCE;
          else if (flit.resp == RESP_I && line_state(line) != RN_I)
            error($sformatf("Comp_I for %s while holding line %h in %s",
                            request.flit.opcode.name(), line, line_state(line).name()));
          MAKE_UNIQUE: begin
            state[line] = RN_UD;
            cache[line] = tb_random::line();
          end
          EVICT: state[line] = RN_I;
          default: ;
        endcase
        if (request.flit.exp_comp_ack) send_comp_ack(request, flit.dbid, cfg.hn_node_id);
      end
      FLOW_COPY_BACK: begin
        if (!request.dbid_seen) begin
          // Comp alone: CompAck whatever ExpCompAck says, and the copy goes. WriteClean
          // keeps the copy in the state a snoop left it in since the request left, so a
          // copy that a sharing snoop took to SC stays SC and never becomes unique again.
          if (!(request.flit.opcode inside {WRITE_CLEAN_FULL, WRITE_CLEAN_FULL_CLEAN_SH,
                                            WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP}))
            state[line] = RN_I;
          else if (line_state(line) == RN_UD) state[line] = RN_UC;
          send_comp_ack(request, flit.dbid, cfg.hn_node_id);
        end
      end
      default:
      if (request.flit.exp_comp_ack && request.data_sent)
        send_comp_ack(request, flit.dbid, cfg.hn_node_id);
    endcase
  endfunction

  function void send_comp_ack(tb_rn_request request, int txn_id, int target);
    rsp_flit_t ack;
    int start;
    if (request.comp_ack_sent) return;
    request.comp_ack_sent = 1;
    ack = '0;
    ack.qos = request.flit.qos;
    ack.tgt_id = NODE_ID_W'(target);
    ack.src_id = NODE_ID_W'(id);
    ack.txn_id = TXN_ID_W'(txn_id);
    ack.opcode = COMP_ACK;
    start = mesh.epoch;
    fork
      begin
        repeat (tb_random::range(0, settings.rn_delay_max) + comp_ack_delay) @(vif.cb);
        if (mesh.epoch == start) mesh.send_rsp(ack);
      end
    join_none
  endfunction

  // Write data, WriteDataCancel or CopyBack data after a DBID response. The epoch is taken
  // where the response arrived, because a reset in that time step can run before this
  // task starts.
  task automatic send_write_data(tb_rn_request request, int start);
    dat_flit_t header;
    dat_flit_t beats[2];
    line_addr_t line;
    op_info_t info;
    tb_direct_message direct;
    bit combined_ack;
    info = op_info(request.flit.opcode);
    line = line_of(request.flit.addr);
    if (info.flow == FLOW_WRITE_ZERO || request.data_sent) return;
    // A reset during the delay drops the write, as it drops the messages in the mesh
    repeat (tb_random::range(0, settings.rn_delay_max)) @(vif.cb);
    while (data_held.exists(line)) @(vif.cb);
    if (mesh.epoch != start) return;
    if (info.flow == FLOW_COPY_BACK && drop_before_data.exists(line)) begin
      // A clean copy may go silently at any time, also under a CopyBack
      drop_before_data.delete(line);
      if (line_state(line) inside {RN_UC, RN_SC}) state[line] = RN_I;
    end
    request.data_sent = 1;
    header = '0;
    header.qos = request.flit.qos;
    header.tgt_id = NODE_ID_W'(request.data_target);
    header.src_id = NODE_ID_W'(id);
    header.txn_id = TXN_ID_W'(request.dbid);
    header.tag_op = request.flit.tag_op;
    if (request.flit.tag_op == TAG_OP_INVALID) request.write_tags = '0;
    if (info.flow == FLOW_COPY_BACK) begin
      header.opcode = COPY_BACK_WR_DATA;
      case (line_state(
          line
      ))
        RN_UD, RN_UDP: header.resp = RESP_UD_PD;
        RN_UC: header.resp = RESP_UC;
        RN_SC: header.resp = RESP_SC;
        default: header.resp = RESP_I;
      endcase
      request.write_line = cache.exists(line) ? cache[line] : '0;
      if (line_state(line) != RN_UDP) request.write_line.valid = '1;
      if (header.resp == RESP_I) request.write_line.valid = '0;
      if (!(request.flit.opcode inside {WRITE_CLEAN_FULL, WRITE_CLEAN_FULL_CLEAN_SH,
                                        WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP}))
        state[line] = RN_I;
      else if (line_state(line) == RN_UD) state[line] = RN_UC;
    end else if (request.cancel) begin
      header.opcode = WRITE_DATA_CANCEL;
      request.write_line.valid = '0;
    end else begin
      combined_ack = request.flit.exp_comp_ack && request.comp_seen &&
          request.data_target == cfg.hn_node_id &&
          tb_random::chance(settings.comp_ack_combined_percent);
      header.opcode = combined_ack ? NCB_WR_DATA_COMP_ACK : NON_COPY_BACK_WR_DATA;
      if (combined_ack) request.comp_ack_sent = 1;
    end
    beats[0] = line_to_beat(header, request.write_line, 0);
    beats[1] = line_to_beat(header, request.write_line, 1);
    for (int beat = 0; beat < 2; beat++) begin
      beats[beat].tag = request.write_tags[beat].tag;
      beats[beat].tag_update = request.write_tags[beat].tag_update;
    end
    if (header.opcode != WRITE_DATA_CANCEL && (info.flow != FLOW_COPY_BACK ||
                                               header.resp == RESP_UD_PD))
      add_data_fault(beats, request.write_line, line, write_fault, request);
    if (request.data_target == cfg.hn_node_id) begin
      mesh.send_dat(beats);
    end else begin
      direct = new();
      direct.is_data = 1;
      direct.data.header = beats[0];
      direct.data.header.data = '0;
      direct.data.line = beat_to_line(beats[1], beat_to_line(beats[0], '0));
      direct.data.tags = {beat_tags(beats[1]), beat_tags(beats[0])};
      direct.parity_flip[0] = beats[0].parity ^ byte_parity(beats[0].data);
      direct.parity_flip[1] = beats[1].parity ^ byte_parity(beats[1].data);
      direct.to_rn = -1;
      mesh.send_direct(direct);
    end
    if (request.flit.exp_comp_ack && request.comp_seen && !request.comp_ack_sent)
      send_comp_ack(request, request.dbid, cfg.hn_node_id);
    check_done(request);
  endtask

  // CompData beats from Home or straight from the SN
  function void receive_dat_beat(dat_flit_t flit, bit direct);
    tb_rn_request request;
    line_addr_t   line;
    if (!outstanding.exists(flit.txn_id)) begin
      error($sformatf("CompData for txn %0d with nothing outstanding", flit.txn_id));
      return;
    end
    request = outstanding[flit.txn_id];
    request.comp_data = beat_to_line(flit, request.comp_data);
    request.comp_data_beats++;
    if (request.comp_data_beats < 2) return;
    line = line_of(request.flit.addr);
    request.comp_seen = 1;
    request.comp_resp = flit.resp;
    request.resp_err = flit.resp_err;
    if (!(request.flit.opcode inside {READ_NO_SNP, READ_ONCE})) begin
      case (flit.resp)
        RESP_SC: state[line] = RN_SC;
        RESP_UC: state[line] = RN_UC;
        RESP_UD_PD: state[line] = RN_UD;
        default: state[line] = RN_I;
      endcase
      cache[line] = request.comp_data;
    end
    if (request.flit.exp_comp_ack) send_comp_ack(request, flit.dbid, flit.home_nid);
    check_done(request);
  endfunction

  function void receive_direct(tb_direct_message message);
    tb_rn_request request;
    int start;
    start = mesh.epoch;
    if (message.is_data) begin
      dat_flit_t beat;
      beat = line_to_beat(message.data.header, message.data.line, 0);
      receive_dat_beat(beat, 1);
      beat = line_to_beat(message.data.header, message.data.line, 1);
      receive_dat_beat(beat, 1);
      return;
    end
    if (message.rsp.opcode == TAG_MATCH) begin
      receive_tag_match(message.rsp);
      return;
    end
    if (!outstanding.exists(message.rsp.txn_id)) return;
    request = outstanding[message.rsp.txn_id];
    case (message.rsp.opcode)
      DBID_RESP: begin
        request.dbid_seen = 1;
        request.dbid = message.rsp.dbid;
        request.data_target = cfg.sn_node_id;
        fork
          send_write_data(request, start);
        join_none
      end
      PERSIST: request.persist_seen = 1;
      default: ;
    endcase
    check_done(request);
  endfunction

  // A fault the test asked for on this line, or a random one in the recovery run
  function void add_data_fault(ref dat_flit_t beats[2], input tb_line_t data, line_addr_t line,
                               ref tb_data_fault_t faults[line_addr_t],
                               input tb_rn_request request);
    tb_data_fault_t fault;
    tb_fault record;
    int byte_index;
    if (data.valid == '0) return;
    if (faults.exists(line)) begin
      fault = faults[line];
      faults.delete(line);
    end else if (settings.fault_permille > 0 && ($urandom % 1000) < settings.fault_permille) begin
      // One enabled byte picks the beat and word that the fault hits
      do byte_index = $urandom % LINE_BYTES; while (!data.valid[byte_index]);
      fault = '{parity_flip: '{default: '0}, err_beat: '{default: 0}, poison: '0};
      // The kinds take turns, so each is in the mix of a short run
      mesh.rn_fault_turn++;
      case (mesh.rn_fault_turn % 3)
        0: fault.poison[byte_index/8] = 1'b1;
        1: fault.parity_flip[byte_index/32][byte_index%32] = 1'b1;
        default: fault.err_beat[byte_index/32] = 1;
      endcase
    end else return;
    for (int beat = 0; beat < 2; beat++) begin
      logic [BE_W-1:0] flip;
      logic [WORDS_PER_BEAT-1:0] enabled_words;
      flip = fault.parity_flip[beat] & beats[beat].byte_enable;
      beats[beat].parity ^= flip;
      beats[beat].poison |= fault.poison[beat*WORDS_PER_BEAT+:WORDS_PER_BEAT];
      // The SN reads no RespErr on direct data, so the beat carries poison instead
      if (fault.err_beat[beat] && request != null && request.data_target == cfg.sn_node_id)
        beats[beat].poison = '1;
      else if (fault.err_beat[beat]) beats[beat].resp_err = RESP_ERR_DERR;
      // Poison and RespErr count only where the beat has an enabled byte
      for (int word = 0; word < WORDS_PER_BEAT; word++)
        enabled_words[word] = beats[beat].byte_enable[8*word+:8] != '0;
      if (flip != '0 || (fault.err_beat[beat] && enabled_words != '0) ||
          (fault.poison[beat*WORDS_PER_BEAT+:WORDS_PER_BEAT] & enabled_words) != '0) begin
        record = new();
        record.err_type = flip != '0 ? ERR_PARITY : ERR_POISON;
        record.kind = flip != '0 ? "parity" : fault.err_beat[beat] ? "rn_derr" : "poison";
        if (request != null && request.data_target == cfg.sn_node_id)
          record.err_type = ERR_DIRECT_DATA;
        record.line = line;
        record.source = id;
        record.cycle = mesh.cycle;
        record.request = request;
        mesh.fault_log.add(record);
      end
    end
  endfunction

  function void check_done(tb_rn_request request);
    op_info_t info;
    info = op_info(request.flit.opcode);
    if (!request.comp_seen) return;
    if (info.flow inside {FLOW_IMMEDIATE, FLOW_COPY_BACK} && request.dbid_seen &&
        !request.data_sent)
      return;
    if (request.need_cmo && !request.cmo_seen) return;
    if (request.need_persist && !request.persist_seen) return;

    // ReadReceipt and CompData may come in either order
    if (request.need_receipt && request.receipts == 0) return;
    if (request.need_tag_match && request.tag_matches == 0) return;
    request.done = 1;
    request.done_cycle = mesh.cycle;
    outstanding.delete(request.flit.txn_id);
  endfunction

  // A granted credit re-sends the oldest retried request of its class
  function void grant(int class_id);
    tb_rn_request request;
    if (retried[class_id].size() == 0) begin
      error($sformatf("PCrdGrant class %0d with no retried request", class_id));
      return;
    end
    request = retried[class_id].pop_front();
    request.flit.allow_retry = 1'b0;
    request.flit.pcrd_type = PCRD_TYPE_W'(class_id);
    request.issue_cycle = mesh.cycle;
    fork
      mesh.send_req(request.flit);
    join_none
  endfunction

  // SNOOPS

  function void receive_snoop(snp_flit_t flit);
    int start;
    start = mesh.epoch;
    fork
      answer_snoop(flit, start);
    join_none
  endfunction

  task automatic answer_snoop(snp_flit_t flit, int start);
    rn_state_e current;
    line_addr_t line;
    rsp_flit_t rsp;
    dat_flit_t header;
    dat_flit_t beats[2];
    bit with_data;
    logic [2:0] resp;
    bit partial;
    if (bad_snoop.exists(flit.line_addr)) begin
      tb_bad_snoop bad;
      bad = bad_snoop[flit.line_addr];
      bad_snoop.delete(flit.line_addr);
      answer_snoop_badly(flit, bad);
      return;
    end
    repeat (tb_random::range(0, settings.rn_delay_max)) @(vif.cb);
    if (mesh.epoch != start) return;
    line = flit.line_addr;
    current = line_state(line);
    with_data = 0;
    partial = 0;
    resp = RESP_I;
    case (current)
      RN_UD: begin
        if (flit.opcode == SNP_MAKE_INVALID) resp = RESP_I;
        else begin
          with_data = 1;
          resp = (flit.opcode inside {SNP_UNIQUE, SNP_CLEAN_INVALID} ||
                  (!snoop_keeps_shared && tb_random::chance(50))) ? RESP_I_PD : RESP_SC_PD;
        end
      end
      RN_UDP: begin
        if (flit.opcode != SNP_MAKE_INVALID) begin
          with_data = 1;
          partial = 1;
          resp = RESP_I_PD;
        end
      end
      RN_UC, RN_SC: begin
        if (flit.opcode inside {SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_MAKE_INVALID}) resp = RESP_I;
        else if (flit.opcode == SNP_CLEAN_SHARED)
          resp = current == RN_UC && tb_random::chance(
              50
          ) ? RESP_UC : (tb_random::chance(
              50
          ) ? RESP_SC : RESP_I);
        else if (flit.opcode == SNP_ONCE && current == RN_UC && tb_random::chance(30))
          resp = RESP_UC;
        else resp = tb_random::chance(70) ? RESP_SC : RESP_I;
        with_data = flit.ret_to_src && flit.opcode != SNP_MAKE_INVALID;
      end
      default: resp = RESP_I;
    endcase
    case (resp)
      RESP_I, RESP_I_PD: state[line] = RN_I;
      RESP_SC, RESP_SC_PD: state[line] = RN_SC;
      default: ;
    endcase
    if (with_data) begin
      header = '0;
      header.tgt_id = NODE_ID_W'(cfg.hn_node_id);
      header.src_id = NODE_ID_W'(id);
      header.txn_id = flit.txn_id;
      header.opcode = partial ? SNP_RESP_DATA_PTL : SNP_RESP_DATA;
      header.resp = resp_e'(resp);
      beats[0] = line_to_beat(header, cache[line], 0);
      beats[1] = line_to_beat(header, cache[line], 1);
      if (resp[2] || partial) add_data_fault(beats, cache[line], line, snoop_fault, null);
      mesh.send_dat(beats);
    end else begin
      rsp = '0;
      rsp.tgt_id = NODE_ID_W'(cfg.hn_node_id);
      rsp.src_id = NODE_ID_W'(id);
      rsp.txn_id = flit.txn_id;
      rsp.opcode = SNP_RESP;
      rsp.resp = resp;
      mesh.send_rsp(rsp);
    end
  endtask

  // MISBEHAVING SNOOP ANSWERS

  // Answers one snoop as bad asks. Beyond what bad asks, the answer is the legal one,
  // and the copy goes to the state the first message names.
  task automatic answer_snoop_badly(snp_flit_t flit, tb_bad_snoop bad);
    line_addr_t line;
    rn_state_e current;
    dat_flit_t header;
    dat_flit_t beats[2];
    tb_line_t data;
    line = flit.line_addr;
    if (bad.delay >= 0) repeat (bad.delay) @(vif.cb);
    else repeat (tb_random::range(0, settings.rn_delay_max)) @(vif.cb);
    current = line_state(line);
    bad.snoop_id = int'(flit.txn_id);
    header = '0;
    header.tgt_id = NODE_ID_W'(cfg.hn_node_id);
    header.src_id = NODE_ID_W'(id);
    header.txn_id = flit.txn_id;
    header.opcode = SNP_RESP_DATA;
    if (bad.dirty_data) begin
      header.resp = RESP_I_PD;
      data = bad.dirty_line;
    end else if (bad.clean_data) begin
      header.resp = RESP_I;
      data = cache.exists(line) ? cache[line] : '0;
      data.valid = '1;
    end else if (current == RN_UD) begin
      header.resp = flit.opcode inside {SNP_UNIQUE, SNP_CLEAN_INVALID} ? RESP_I_PD : RESP_SC_PD;
      data = cache[line];
    end else if (!bad.twice && flit.opcode inside {SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_CLEAN_SHARED})
    begin
      // Only the delay is asked for, and SnpResp_I is legal from any clean state
      rsp_flit_t rsp;
      rsp = '0;
      rsp.tgt_id = NODE_ID_W'(cfg.hn_node_id);
      rsp.src_id = NODE_ID_W'(id);
      rsp.txn_id = flit.txn_id;
      rsp.opcode = SNP_RESP;
      rsp.resp = RESP_I;
      bad.resp = RESP_I;
      state[line] = RN_I;
      mesh.send_rsp(rsp);
      return;
    end else begin
      error($sformatf("bad snoop answer asked for line %h in %s", line, current.name()));
      return;
    end
    bad.resp = header.resp;
    bad.sent_line = data;
    state[line] = header.resp == RESP_SC_PD ? RN_SC : RN_I;
    beats[0] = line_to_beat(header, data, 0);
    beats[1] = line_to_beat(header, data, 1);
    if (bad.split > 0) mesh.send_dat_split(beats, bad.split);
    else mesh.send_dat(beats);
    if (!bad.twice) return;

    // The same message again with other bytes, so a test sees which one Home kept
    repeat (bad.twice_gap) @(vif.cb);
    data = tb_random::line();
    beats[0] = line_to_beat(header, data, 0);
    beats[1] = line_to_beat(header, data, 1);
    mesh.send_dat(beats);
  endtask

  function void error(string text);
    errors++;
    $error("RN%0d: %s", id, text);
  endfunction
endclass

// SUBORDINATE

class tb_sn_write;
  req_flit_t       request;
  int              dbid;
  bit              combined;  // CompDBIDResp already carried the completion
  logic      [1:0] resp_err;
  bit              silent;  // direct DBIDResp sent, nothing more
  bit              tag_match_sent;
endclass

// One write as the SN received its request and data. A struct, because an object made
// in the SN's threads would draw on their random streams.
typedef struct {
  int                  cycle;  // data complete
  int                  sn_txn_id;
  line_addr_t          line;
  req_opcode_e         opcode;
  logic          [1:0] request_tag_op;
  int                  return_nid;
  bit                  do_dwt;
  bit                  cancelled;
  tb_line_t            data;  // bytes enabled as sent
  tb_beat_tags_t [1:0] tags;
} tb_sn_write_record_t;

// A downstream write that the SN failed, as Home receives the answer
class tb_sn_failure;
  int         cycle;
  int         txn_id;
  line_addr_t line;
  bit         reissue;  // the second failure of the line
endclass

// Failed downstream writes in the order Home receives the answers. The first and the
// second failure of a line are the write and its reissue.
class tb_sn_failure_log;
  tb_sn_failure failures[$];
  int fail_count[line_addr_t];
  line_addr_t txn_line[int];

  function void observe(int cycle, bit req_valid, req_flit_t req, bit rsp_valid, rsp_flit_t rsp);
    tb_sn_failure failure;
    if (req_valid) txn_line[req.txn_id] = line_of(req.addr);
    if (!rsp_valid || rsp.resp_err != RESP_ERR_NDERR || !(rsp.opcode inside {COMP, COMP_DBID_RESP}))
      return;
    failure = new();
    failure.cycle = cycle;
    failure.txn_id = rsp.txn_id;
    failure.line = txn_line[failure.txn_id];
    fail_count[failure.line]++;
    failure.reissue = fail_count[failure.line] % 2 == 0;
    failures.push_back(failure);
  endfunction
endclass

// SN requests and failed answers as they crossed the ports, with their cycles
class tb_sn_line_trace;
  int request_cycle[line_addr_t][$];
  int request_txn_id[line_addr_t][$];
  req_opcode_e request_opcode[line_addr_t][$];
  int failed_at[int];  // NDERR or DERR Comp, by SN TxnID
  bit running = 1;

  function void observe(int cycle, bit req_valid, req_flit_t req, bit rsp_valid, rsp_flit_t rsp);
    if (req_valid) begin
      request_cycle[line_of(req.addr)].push_back(cycle);
      request_txn_id[line_of(req.addr)].push_back(req.txn_id);
      request_opcode[line_of(req.addr)].push_back(req.opcode);
    end
    if (rsp_valid && rsp.opcode inside {COMP, COMP_DBID_RESP} &&
        rsp.resp_err inside {RESP_ERR_NDERR, RESP_ERR_DERR})
      failed_at[rsp.txn_id] = cycle;
  endfunction
endclass

// Snoop data that RNs return, by line, as it crossed the ports. A snoop's TxnID
// names its line until the next snoop with that TxnID.
class tb_snoop_data_trace;
  line_addr_t snoop_line[int];  // by snoop TxnID
  dat_opcode_e opcode[line_addr_t][$];
  resp_e resp[line_addr_t][$];
  int src_id[line_addr_t][$];
  bit running = 1;
  string label;  // each answer is logged under this name when set

  function void observe(bit snp_valid, snp_flit_t snp, bit dat_valid, dat_flit_t dat);
    line_addr_t line;
    if (snp_valid) snoop_line[snp.txn_id] = snp.line_addr;
    if (!dat_valid || dat.beat != 0 || !(dat.opcode inside {SNP_RESP_DATA, SNP_RESP_DATA_PTL}))
      return;
    if (!snoop_line.exists(dat.txn_id)) return;
    line = snoop_line[dat.txn_id];
    opcode[line].push_back(dat.opcode);
    resp[line].push_back(dat.resp);
    src_id[line].push_back(dat.src_id);
    if (label != "")
      $display("%s: line %h snoop answer %s %s from node %0d, %0d bytes enabled in beat 0",
               label, line, dat.opcode.name(), resp_name(dat.resp), dat.src_id,
               $countones(dat.byte_enable));
  endfunction
endclass

// Records read and freed by a test's own poller, with the cycle each overflow bit was
// read and the cycle each record was freed
class tb_record_sweep;
  tb_err_record_t seen[$];
  int sampled_at[$];
  int freed_at[$];
  bit polling;
endclass

// The next request to the SN for one line
class tb_sn_request_watch;
  int txn_id = -1;
  bit dwt;
endclass

// A fault a test asks the SN for on the next request to one line
typedef enum int {
  SN_FAULT_SILENT,
  SN_FAULT_SILENT_AFTER_DBID,  // DWT write: the direct DBIDResp and its notice, then nothing
  SN_FAULT_LATE,  // answered after late_cycles, past the watchdog
  SN_FAULT_HOLD,  // answered after hold_cycles, within the watchdog
  SN_FAULT_NDERR,
  SN_FAULT_DERR,
  SN_FAULT_PARITY  // one bad parity byte on read data to Home
} tb_sn_fault_e;

class jun_sn_model;
  virtual jun_hn_if vif;
  jun_cfg_t cfg;
  tb_settings settings;
  jun_mesh_model mesh;
  jun_scoreboard scoreboard;
  tb_line_t memory[line_addr_t];
  logic [15:0] tags[line_addr_t];
  tb_line_t persisted[line_addr_t];
  tb_sn_write waiting_data[int];  // by the DBID the SN gave
  bit zero_dbids[int];  // DBIDs given to WriteNoSnpZero, which takes no data
  int next_dbid;
  std::mailbox #(rsp_flit_t) rsp_queue = new();
  std::mailbox #(dat_flit_t) dat_queue = new();
  int rsp_credits;
  int dat_credits;
  int txreq_given;
  int txdat_given;
  int silent_count;
  int errors;
  tb_line_t assembly[int];  // Home's write beats by TxnID
  tb_beat_tags_t [1:0] assembly_tags[int];
  int beats[int];
  tb_sn_write_record_t write_records[$];  // every write whose data arrived
  tb_sn_fault_e line_fault[line_addr_t];
  int late_cycles = 1200;
  int hold_cycles = 300;
  int line_write_failures;  // NDERR for this many writes, all to the first line written
  bit early_comp[line_addr_t];  // next write of the line: Comp right after DBIDResp, ahead of the data
  bit early_tag_match[line_addr_t];  // next write of the line: CompDBIDResp with its TagMatch
  int txdat_cap = -1;  // a test keeps the SN TXDAT credits out below link_depth
  bit failing_line_known;
  line_addr_t failing_line;

  function new(virtual jun_hn_if vif, jun_cfg_t cfg, tb_settings settings, jun_mesh_model mesh);
    this.vif = vif;
    this.cfg = cfg;
    this.settings = settings;
    this.mesh = mesh;
  endfunction

  // Memory survives a reset of the slice
  function void reset();
    rsp_flit_t rsp;
    dat_flit_t dat;
    while (rsp_queue.try_get(rsp) != 0) rsp = '0;
    while (dat_queue.try_get(dat) != 0) dat = '0;
    assembly.delete();
    assembly_tags.delete();
    beats.delete();
    waiting_data.delete();
    zero_dbids.delete();
    rsp_credits = 0;
    dat_credits = 0;
    txreq_given = 0;
    txdat_given = 0;
  endfunction

  function tb_line_t read_memory(line_addr_t line);
    return memory.exists(line) ? memory[line] : zero_line();
  endfunction

  // Enabled bytes only, with one poison bit per word
  function void write_memory(line_addr_t line, tb_line_t data);
    tb_line_t merged;
    merged = merge_line(read_memory(line), data);
    merged.valid = '1;
    memory[line] = merged;
  endfunction

  // Credit returns are driven low in reset too, since a pulse left high from before the reset
  // would reach the slice at the release unknown to the model. The first credit is seen at
  // edge 3, because the slice takes no input before it.
  task automatic run();
    tb_sn_drive_t drive;
    tb_sn_drive_t last;
    bit driven;
    bit released;  // rst_n was high at the last edge too
    rsp_flit_t rsp;
    dat_flit_t dat;
    vif.cb.sn_txreq_credit_return <= 1'b0;
    vif.cb.sn_txdat_credit_return <= 1'b0;
    vif.cb.sn_rxrsp_flit_valid <= 1'b0;
    vif.cb.sn_rxdat_flit_valid <= 1'b0;
    forever begin
      @(vif.cb);
      if (driven) check_drive(last);
      drive = '0;
      if (vif.rst_n) begin
        if (vif.cb.sn_rxrsp_credit_return) rsp_credits++;
        if (vif.cb.sn_rxdat_credit_return) dat_credits++;
        if (vif.cb.sn_txreq_flit_valid) begin
          txreq_given--;
          fork
            handle_request(vif.cb.sn_txreq_flit);
          join_none
        end
        if (vif.cb.sn_txdat_flit_valid) begin
          txdat_given--;
          receive_home_data(vif.cb.sn_txdat_flit);
        end
        if (released) begin
          drive.txreq_credit = give(txreq_given);
          drive.txdat_credit = give(txdat_given, txdat_cap);
        end
        if (rsp_credits > 0 && rsp_queue.try_get(rsp)) begin
          drive.rxrsp_valid = 1'b1;
          drive.rxrsp = rsp;
          rsp_credits--;
        end
        if (dat_credits > 0 && dat_queue.try_get(dat)) begin
          drive.rxdat_valid = 1'b1;
          drive.rxdat = dat;
          dat_credits--;
        end
      end
      released = vif.rst_n;
      vif.cb.sn_txreq_credit_return <= drive.txreq_credit;
      vif.cb.sn_txdat_credit_return <= drive.txdat_credit;
      vif.cb.sn_rxrsp_flit_valid <= drive.rxrsp_valid;
      vif.cb.sn_rxdat_flit_valid <= drive.rxdat_valid;
      if (drive.rxrsp_valid) vif.cb.sn_rxrsp_flit <= drive.rxrsp;
      if (drive.rxdat_valid) vif.cb.sn_rxdat_flit <= drive.rxdat;
      last   = drive;
      driven = 1;
    end
  endtask

  function void check_drive(tb_sn_drive_t last);
    if (!drive_landed(vif.sn_txreq_credit_return, last.txreq_credit))
      error("SN TXREQ credit return differs from the drive of the last edge");
    if (!drive_landed(vif.sn_txdat_credit_return, last.txdat_credit))
      error("SN TXDAT credit return differs from the drive of the last edge");
    if (!drive_landed(vif.sn_rxrsp_flit_valid, last.rxrsp_valid, vif.sn_rxrsp_flit === last.rxrsp))
      error("SN RXRSP port differs from the drive of the last edge");
    if (!drive_landed(vif.sn_rxdat_flit_valid, last.rxdat_valid, vif.sn_rxdat_flit === last.rxdat))
      error("SN RXDAT port differs from the drive of the last edge");
  endfunction

  function bit give(ref int given, input int cap = -1);
    if (given >= (cap >= 0 ? cap : cfg.link_depth)) return 0;
    if (!tb_random::chance(settings.credit_percent)) return 0;
    given++;
    return 1;
  endfunction

  // TagOp Transfer stores the tag of every granule, Update those whose tag_update is set
  function void write_tags(line_addr_t line, logic [1:0] tag_op, tb_beat_tags_t [1:0] sent);
    logic [15:0] stored;
    if (!(tag_op inside {TAG_OP_TRANSFER, TAG_OP_UPDATE})) return;
    stored = tags.exists(line) ? tags[line] : '0;
    for (int beat = 0; beat < 2; beat++)
    for (int granule = 0; granule < TAG_GRANULES; granule++)
    if (tag_op == TAG_OP_TRANSFER || sent[beat].tag_update[granule])
      stored[(beat*TAG_GRANULES+granule)*TAG_W+:TAG_W] = sent[beat].tag[granule*TAG_W+:TAG_W];
    tags[line] = stored;
  endfunction

  task automatic delay();
    if (settings.sn_fixed_latency) repeat (settings.sn_latency_min) @(vif.cb);
    else repeat (tb_random::range(settings.sn_latency_min, settings.sn_latency_max)) @(vif.cb);
  endtask

  function rsp_flit_t response(req_flit_t request, rsp_opcode_e opcode);
    rsp_flit_t flit;
    flit = '0;
    flit.qos = request.qos;
    flit.tgt_id = NODE_ID_W'(cfg.hn_node_id);
    flit.src_id = NODE_ID_W'(cfg.sn_node_id);
    flit.txn_id = request.txn_id;
    flit.opcode = opcode;
    return flit;
  endfunction

  function logic [1:0] pick_error();
    if (tb_random::chance(settings.sn_nderr_percent)) return RESP_ERR_NDERR;
    if (tb_random::chance(settings.sn_derr_percent)) return RESP_ERR_DERR;
    return RESP_ERR_OK;
  endfunction

  // Notice and direct message go together or not at all
  task automatic send_direct_rsp(req_flit_t request, rsp_opcode_e opcode, notice_e kind,
                                 logic [1:0] resp_err, int dbid);
    tb_direct_message message;
    rsp_flit_t notice;
    message = new();
    message.rsp = '0;
    message.rsp.qos = request.qos;
    message.rsp.tgt_id = request.return_nid;
    message.rsp.src_id = NODE_ID_W'(cfg.sn_node_id);
    message.rsp.txn_id = request.return_txn_id;
    message.rsp.opcode = opcode;
    message.rsp.resp_err = resp_err_e'(resp_err);
    message.rsp.dbid = DBID_W'(dbid);
    message.to_rn = request.return_nid;
    notice = response(request, SN_NOTICE);
    notice.resp = 3'(kind);
    notice.resp_err = resp_err_e'(resp_err);
    fork
      mesh.send_direct(message);
    join_none
    rsp_queue.put(notice);
  endtask

  // Logs a fault the SN injects, with the request it hits when that is known
  function void note_fault(err_type_e err_type, req_flit_t request, bit on_sn_rxdat,
                           int wait_start = -1);
    tb_fault fault;
    fault = new();
    fault.err_type = err_type;
    fault.line = line_of(request.addr);
    fault.source = err_type == ERR_SN_TIMEOUT ? cfg.hn_node_id : cfg.sn_node_id;
    fault.sn_txn_id = request.txn_id;
    fault.on_sn_rxdat = on_sn_rxdat;
    fault.cycle = mesh.cycle;
    if (err_type == ERR_SN_TIMEOUT) fault.wait_start = wait_start >= 0 ? wait_start : mesh.cycle;
    case (err_type)
      ERR_SN_NDERR: fault.kind = "sn_nderr";
      ERR_SN_DERR: fault.kind = "sn_derr";
      ERR_SN_TIMEOUT: fault.kind = "silent_sn";
      default: fault.kind = "parity";
    endcase
    if (scoreboard != null && scoreboard.model.by_sn_txn.exists(request.txn_id)) begin
      tb_txn owner;
      owner = scoreboard.model.by_sn_txn[request.txn_id].owner;
      if (owner != null && owner.requester < scoreboard.rns.size() &&
          scoreboard.rns[owner.requester].outstanding.exists(
              owner.req.txn_id
          ))
        fault.request = scoreboard.rns[owner.requester].outstanding[owner.req.txn_id];
    end
    mesh.fault_log.add(fault);
  endfunction

  // Writes from Home whose data has not arrived yet, on one line
  function bit home_write_open(line_addr_t line);
    foreach (waiting_data[dbid])
    if (line_of(waiting_data[dbid].request.addr) == line && !waiting_data[dbid].request.do_dwt)
      return 1;
    return 0;
  endfunction

  task automatic handle_request(req_flit_t request);
    bit silent;
    bit parity_fault;
    bit late;
    bit hold;
    bit silent_after_dbid;
    logic [1:0] resp_err;
    line_addr_t line;
    int start;
    int received;
    start = mesh.epoch;
    received = mesh.cycle;
    line = line_of(request.addr);
    silent = tb_random::chance(settings.sn_silent_percent);
    resp_err = pick_error();
    parity_fault = 0;
    if (settings.fault_permille > 0 && ($urandom % 1000) < settings.fault_permille) begin
      mesh.sn_fault_turn++;
      case (mesh.sn_fault_turn % 4)
        0: silent = 1;
        1: resp_err = RESP_ERR_NDERR;
        2: resp_err = RESP_ERR_DERR;
        default:
        parity_fault = request.opcode == READ_NO_SNP && request.return_nid == cfg.hn_node_id;
      endcase
    end
    if (line_write_failures > 0 && op_info(request.opcode).flow != FLOW_READ &&
        !(request.opcode inside {CLEAN_SHARED, CLEAN_INVALID, CLEAN_INVALID_POPA,
                                 CLEAN_SHARED_PERSIST, CLEAN_SHARED_PERSIST_SEP}) &&
        (!failing_line_known || failing_line == line)) begin
      failing_line_known = 1;
      failing_line = line;
      line_write_failures--;
      resp_err = RESP_ERR_NDERR;
    end
    late = 0;
    hold = 0;
    silent_after_dbid = 0;
    // A direct write goes silent before its DBIDResp or after its data, at random
    if (silent && request.do_dwt && settings.sn_all_choices && tb_random::chance(50)) begin
      silent = 0;
      silent_after_dbid = 1;
    end
    if (line_fault.exists(line)) begin
      case (line_fault[line])
        SN_FAULT_SILENT: silent = 1;
        SN_FAULT_SILENT_AFTER_DBID: silent_after_dbid = 1;
        SN_FAULT_LATE: late = 1;
        SN_FAULT_HOLD: hold = 1;
        SN_FAULT_NDERR: resp_err = RESP_ERR_NDERR;
        SN_FAULT_DERR: resp_err = RESP_ERR_DERR;
        default:
        parity_fault = request.opcode == READ_NO_SNP && request.return_nid == cfg.hn_node_id;
      endcase
      line_fault.delete(line);
    end
    delay();
    if (mesh.epoch != start) return;
    if (hold) repeat (hold_cycles) @(vif.cb);
    if (late) begin
      // Home aborts the wait, then the answer reaches a dead slot
      note_fault(ERR_SN_TIMEOUT, request, 0, received);
      if (scoreboard != null) scoreboard.sn_silent(request.txn_id, 0);
      repeat (late_cycles) @(vif.cb);
      if (mesh.epoch != start) return;
    end
    if (silent) begin
      silent_count++;
      note_fault(ERR_SN_TIMEOUT, request, 0, received);
      if (scoreboard != null) scoreboard.sn_silent(request.txn_id, 0);
      return;
    end
    if (resp_err != RESP_ERR_OK)
      note_fault(resp_err == RESP_ERR_NDERR ? ERR_SN_NDERR : ERR_SN_DERR, request, 0);
    if (parity_fault) note_fault(ERR_PARITY, request, 1);
    // A write Home answered for with CompDBIDResp is ordered ahead of a later CMO
    if (request.opcode inside {CLEAN_SHARED_PERSIST, CLEAN_SHARED_PERSIST_SEP}) begin
      while (home_write_open(line)) @(vif.cb);
      // A reset empties waiting_data and ends the wait, and must also drop the request
      if (mesh.epoch != start) return;
    end
    case (request.opcode)
      READ_NO_SNP: send_read_data(request, resp_err, parity_fault);
      CLEAN_SHARED, CLEAN_INVALID, CLEAN_INVALID_POPA:
      rsp_queue.put(with_error(request, COMP, resp_err));
      CLEAN_SHARED_PERSIST: begin
        persisted[line] = read_memory(line);
        rsp_queue.put(with_error(request, COMP, resp_err));
      end
      CLEAN_SHARED_PERSIST_SEP: begin
        persisted[line] = read_memory(line);
        rsp_queue.put(with_error(request, COMP, resp_err));
        send_direct_rsp(request, PERSIST, NOTICE_PERSIST, resp_err, 0);
      end
      WRITE_NO_SNP_ZERO: begin
        // Memory after a failed Write Zero is not known, so either image is legal
        if (resp_err == RESP_ERR_OK || !settings.sn_all_choices || tb_random::chance(50))
          write_memory(line, zero_line());
        if (settings.sn_all_choices && tb_random::chance(50)) begin
          rsp_flit_t comp;
          comp = with_error(request, COMP_DBID_RESP, resp_err);
          comp.dbid = DBID_W'(next_dbid);
          zero_dbids[next_dbid] = 1;
          next_dbid = (next_dbid + 1) % 256;
          rsp_queue.put(comp);
        end else rsp_queue.put(with_error(request, COMP, resp_err));
      end
      default: start_write(request, resp_err, silent_after_dbid);
    endcase
  endtask

  function rsp_flit_t with_error(req_flit_t request, rsp_opcode_e opcode, logic [1:0] resp_err);
    rsp_flit_t flit;
    flit = response(request, opcode);
    flit.resp_err = resp_err_e'(resp_err);
    return flit;
  endfunction

  task automatic send_read_data(req_flit_t request, logic [1:0] resp_err, bit parity_fault = 0);
    tb_line_t   data;
    dat_flit_t  header;
    line_addr_t line;
    line = line_of(request.addr);
    data = read_memory(line);
    data.valid = '1;
    header = '0;
    header.qos = request.qos;
    header.src_id = NODE_ID_W'(cfg.sn_node_id);
    header.opcode = COMP_DATA;
    header.resp_err = resp_err_e'(resp_err);
    header.resp = RESP_UC;
    if (request.return_nid == cfg.hn_node_id) begin
      dat_flit_t beats[2];
      header.tgt_id = NODE_ID_W'(cfg.hn_node_id);
      header.txn_id = request.txn_id;
      beats[0] = line_to_beat(header, data, 0);
      beats[1] = line_to_beat(header, data, 1);
      if (parity_fault) beats[$urandom%2].parity[$urandom%BE_W] ^= 1'b1;
      dat_queue.put(beats[0]);
      dat_queue.put(beats[1]);
    end else begin
      tb_direct_message message;
      rsp_flit_t notice;
      header.tgt_id = request.return_nid;
      header.txn_id = request.return_txn_id;
      header.home_nid = NODE_ID_W'(cfg.hn_node_id);
      header.dbid = request.txn_id;
      message = new();
      message.is_data = 1;
      message.data.header = header;
      message.data.line = data;
      message.to_rn = request.return_nid;
      notice = response(request, SN_NOTICE);
      notice.resp = 3'(NOTICE_COMP_DATA);
      notice.resp_err = resp_err_e'(resp_err);
      if (scoreboard != null) scoreboard.direct_comp_data(request.return_nid, message.data);
      fork
        mesh.send_direct(message);
      join_none
      rsp_queue.put(notice);
    end
  endtask

  // TagMatch goes with the Comp and has no notice
  task automatic send_tag_match(req_flit_t request);
    tb_direct_message message;
    message = new();
    message.rsp = '0;
    message.rsp.qos = request.qos;
    message.rsp.tgt_id = request.return_nid;
    message.rsp.src_id = NODE_ID_W'(cfg.sn_node_id);
    message.rsp.txn_id = request.return_txn_id;
    message.rsp.opcode = TAG_MATCH;
    message.rsp.tag_op = TAG_OP_MATCH;
    message.to_rn = request.return_nid;
    fork
      mesh.send_direct(message);
    join_none
  endtask

  // DBID response, then data from Home or the requester
  task automatic start_write(req_flit_t request, logic [1:0] resp_err, bit silent = 0);
    tb_sn_write write;
    rsp_flit_t  dbid_flit;
    write = new();
    write.request = request;
    write.resp_err = resp_err;
    write.silent = silent && request.do_dwt;
    write.dbid = next_dbid;
    next_dbid = (next_dbid + 1) % 256;
    zero_dbids.delete(write.dbid);
    waiting_data[write.dbid] = write;
    if (request.do_dwt) begin
      send_direct_rsp(request, DBID_RESP, NOTICE_DBID_RESP, RESP_ERR_OK, write.dbid);
      return;
    end
    if (early_tag_match.exists(line_of(request.addr))) begin
      early_tag_match.delete(line_of(request.addr));
      dbid_flit = with_error(request, COMP_DBID_RESP, resp_err);
      dbid_flit.dbid = DBID_W'(write.dbid);
      rsp_queue.put(dbid_flit);
      write.combined = 1;
      if (request.tag_op == TAG_OP_MATCH) begin
        send_tag_match(request);
        write.tag_match_sent = 1;
      end
      return;
    end
    if (early_comp.exists(line_of(request.addr))) begin
      early_comp.delete(line_of(request.addr));
      dbid_flit = response(request, DBID_RESP);
      dbid_flit.dbid = DBID_W'(write.dbid);
      rsp_queue.put(dbid_flit);
      rsp_queue.put(with_error(request, COMP, resp_err));
      write.combined = 1;
      return;
    end
    if (tb_random::chance(50) && op_info(request.opcode).cmo == CMO_NONE) begin
      dbid_flit = response(request, COMP_DBID_RESP);
      dbid_flit.resp_err = resp_err_e'(resp_err);
      write.combined = 1;
    end else dbid_flit = response(request, DBID_RESP);
    dbid_flit.dbid = DBID_W'(write.dbid);
    rsp_queue.put(dbid_flit);
  endtask

  function void receive_home_data(dat_flit_t beat);
    tb_data_msg_t message;
    int start;
    start = mesh.epoch;
    assembly[beat.txn_id] =
        beat_to_line(beat, assembly.exists(beat.txn_id) ? assembly[beat.txn_id] : '0);
    if (!assembly_tags.exists(beat.txn_id)) assembly_tags[beat.txn_id] = '0;
    assembly_tags[beat.txn_id][beat.beat] = beat_tags(beat);
    beats[beat.txn_id]++;
    if (beats[beat.txn_id] < 2) return;
    message.header = beat;
    message.line   = assembly[beat.txn_id];
    message.tags   = assembly_tags[beat.txn_id];
    assembly.delete(beat.txn_id);
    assembly_tags.delete(beat.txn_id);
    beats.delete(beat.txn_id);
    fork
      finish_write(message, 0, start);
    join_none
  endfunction

  function void receive_direct(tb_direct_message message);
    int start;
    start = mesh.epoch;
    fork
      finish_write(message.data, 1, start, message.parity_flip);
    join_none
  endfunction

  // Data in: parity checked on direct data, memory written, Comp sent. Data that arrived
  // before a reset in the same time step is dropped with the reset's other messages.
  task automatic finish_write(tb_data_msg_t message, bit direct, int start,
                              logic [BE_W-1:0] parity_flip[2] = '{default: '0});
    tb_sn_write write;
    line_addr_t line;
    rsp_flit_t comp;
    bit fault;
    if (mesh.epoch != start) return;
    // Home cancels a late CompDBIDResp, which the SN ignores for Write Zero
    if (!direct && message.header.opcode == WRITE_DATA_CANCEL &&
        zero_dbids.exists(message.header.txn_id)) begin
      zero_dbids.delete(message.header.txn_id);
      return;
    end
    if (!waiting_data.exists(message.header.txn_id)) begin
      error($sformatf("write data for DBID %0d with no write waiting", message.header.txn_id));
      return;
    end
    write = waiting_data[message.header.txn_id];
    waiting_data.delete(message.header.txn_id);
    line  = line_of(write.request.addr);
    record_write(write.request, message);
    fault = message.line.poison != '0;
    if (direct) begin
      for (int beat = 0; beat < 2; beat++) begin
        dat_flit_t flit;
        logic [WORDS_PER_BEAT-1:0] bad;
        flit = line_to_beat(message.header, message.line, beat[0]);
        flit.parity ^= parity_flip[beat];
        bad = parity_fault_words(flit);
        if (bad != '0) fault = 1;
        message.line.poison[beat*WORDS_PER_BEAT+:WORDS_PER_BEAT] |= bad;
      end
    end
    if (message.header.opcode != WRITE_DATA_CANCEL && write.resp_err == RESP_ERR_OK) begin
      write_memory(line, message.line);
      write_tags(line, write.request.tag_op, message.tags);
    end
    if (direct && scoreboard != null)
      scoreboard.model.observe_direct_write_data(
          write.request.txn_id, message.line,
          message.header.opcode == WRITE_DATA_CANCEL || write.resp_err != RESP_ERR_OK);
    if (write.silent) begin
      silent_count++;
      note_fault(ERR_SN_TIMEOUT, write.request, 0);
      if (scoreboard != null) scoreboard.sn_silent(write.request.txn_id, 1);
      return;
    end
    delay();
    if (mesh.epoch != start) return;
    if (!write.combined) begin
      comp = with_error(write.request, COMP, write.resp_err);
      comp.data_fault = direct && fault;
      rsp_queue.put(comp);
    end
    if (write.request.tag_op == TAG_OP_MATCH && !write.tag_match_sent)
      send_tag_match(write.request);
    if (op_info(write.request.opcode).cmo != CMO_NONE) begin
      if (op_info(write.request.opcode).cmo == CMO_PERSIST_SEP) begin
        persisted[line] = read_memory(line);
        send_direct_rsp(write.request, PERSIST, NOTICE_PERSIST, RESP_ERR_OK, 0);
      end
      rsp_queue.put(with_error(write.request, COMP_CMO, RESP_ERR_OK));
    end
  endtask

  function void record_write(req_flit_t request, tb_data_msg_t message);
    tb_sn_write_record_t record;
    record.cycle = mesh.cycle;
    record.sn_txn_id = request.txn_id;
    record.line = line_of(request.addr);
    record.opcode = request.opcode;
    record.request_tag_op = request.tag_op;
    record.return_nid = request.return_nid;
    record.do_dwt = request.do_dwt;
    record.cancelled = message.header.opcode == WRITE_DATA_CANCEL;
    record.data = message.line;
    record.tags = message.tags;
    write_records.push_back(record);
  endfunction

  function void error(string text);
    errors++;
    $error("SN: %s", text);
  endfunction
endclass
