// Reference model and request-node models for the rxreq testbench.
package rxreq_tb_pkg;
  import jun_pkg::*;

  localparam int PAIRS = RN_MAX * QOS_CLASSES;
  localparam int RETRY_QUEUE_DEPTH = 64;
  localparam int RSP_FIFO_DEPTH = 4;
  localparam int FAIR_GRANTS = 64;
  localparam int ROGUE_NODE = 20;

  typedef enum int {
    DECIDE_NONE,
    DECIDE_ACCEPT,
    DECIDE_ACCEPT_CREDIT,
    DECIDE_RETRY,
    DECIDE_COMPLETE,
    DECIDE_ERROR_ONLY,
    DECIDE_RETURN
  } decision_e;

  function automatic string decision_name(decision_e decision);
    case (decision)
      DECIDE_NONE: return "none";
      DECIDE_ACCEPT: return "accept";
      DECIDE_ACCEPT_CREDIT: return "accept with credit";
      DECIDE_RETRY: return "RetryAck";
      DECIDE_COMPLETE: return "Comp NDERR";
      DECIDE_ERROR_ONLY: return "error report only";
      DECIDE_RETURN: return "credit return";
      default: return "?";
    endcase
  endfunction

  function automatic int pair_of(int rn, int qos_class);
    return rn * QOS_CLASSES + qos_class;
  endfunction

  // One request as the RN sent it
  class request_item;
    req_flit_t flit;
    int rn;  // -1 for a node outside the RN range

    function int request_class();
      if (flit.opcode == PCRD_RETURN) return int'(flit.pcrd_type[CLASS_W-1:0]);
      return int'(qos_class(flit.qos));
    endfunction

    function string describe();
      return $sformatf(
          "src %0d txn %0d opcode 0x%0h qos %0d allow_retry %0d pcrd_type %0d addr 0x%0h",
          flit.src_id,
          flit.txn_id,
          flit.opcode,
          flit.qos,
          flit.allow_retry,
          flit.pcrd_type,
          flit.addr
      );
    endfunction
  endclass

  // Request node: remembers retried requests per class in RetryAck order
  class rn_model;
    int id;
    request_item retried[QOS_CLASSES][$];
    request_item open_requests[int];  // by TxnID

    function new(int id);
      this.id = id;
    endfunction

    function int free_txn();
      for (int attempt = 0; attempt < 8; attempt++) begin
        int txn = $urandom_range(0, 255);
        if (!open_requests.exists(txn)) return txn;
      end
      return -1;
    endfunction

    function void clear();
      for (int c = 0; c < QOS_CLASSES; c++) retried[c].delete();
      open_requests.delete();
    endfunction
  endclass

  // Acceptance, retry and grant order, tracked per cycle
  class rxreq_ref_model;
    int depth;
    int rn_count;
    int reserved[QOS_CLASSES];
    int pool_size;
    int used[QOS_CLASSES];
    int pending[QOS_CLASSES];
    int grant_queue[$];
    int overflow[PAIRS];
    int overflow_total;
    int last_requeued;
    int credits[PAIRS];

    rsp_flit_t expected_rsp[$];
    request_item sent[$];

    // Fairness measurement
    longint grants_total;
    longint retry_grant_mark[PAIRS][$];
    longint retry_cycle_mark[PAIRS][$];
    longint last_crowded_cycle;
    int worst_fair_wait;
    int worst_any_wait;
    int max_pending;
    int fair_samples;

    int errors;
    int checks;

    function new(int depth, int rn_count);
      this.depth = depth;
      this.rn_count = rn_count;
      errors = 0;
      checks = 0;
      worst_fair_wait = 0;
      worst_any_wait = 0;
      max_pending = 0;
      fair_samples = 0;
      reset_state();
    endfunction

    function void reset_state();
      for (int c = 0; c < QOS_CLASSES; c++) begin
        used[c] = 0;
        pending[c] = 0;
      end
      for (int p = 0; p < PAIRS; p++) begin
        overflow[p] = 0;
        credits[p]  = 0;
        retry_grant_mark[p].delete();
        retry_cycle_mark[p].delete();
      end
      grant_queue.delete();
      overflow_total = 0;
      last_requeued  = PAIRS - 1;
      expected_rsp.delete();
      sent.delete();
      grants_total = 0;
      last_crowded_cycle = -1;
    endfunction

    // Clipped from the highest class down
    function void configure(int requested[QOS_CLASSES]);
      int limit = depth;
      for (int c = QOS_CLASSES - 1; c >= 0; c--) begin
        reserved[c] = (requested[c] < limit) ? requested[c] : limit;
        limit -= reserved[c];
      end
      pool_size = depth;
      for (int c = 0; c < QOS_CLASSES; c++) pool_size -= reserved[c];
    endfunction

    function int pool_used(int extra_class);
      int total = 0;
      for (int c = 0; c < QOS_CLASSES; c++) begin
        int held = used[c] + ((c == extra_class) ? 1 : 0);
        if (held > reserved[c]) total += held - reserved[c];
      end
      return total;
    endfunction

    // Room for class c, with one more entry already taken by extra_class
    function bit room(int c, int extra_class);
      int held = used[c] + ((c == extra_class) ? 1 : 0);
      return held < reserved[c] || pool_used(extra_class) < pool_size;
    endfunction

    function int total_pending();
      int total = 0;
      for (int c = 0; c < QOS_CLASSES; c++) total += pending[c];
      return total;
    endfunction

    function int credits_held();
      int total = 0;
      for (int p = 0; p < PAIRS; p++) total += credits[p];
      return total;
    endfunction

    function void fail(string message);
      errors++;
      $error("rxreq model: %s", message);
    endfunction

    function void check(bit condition, string message);
      checks++;
      if (!condition) fail(message);
    endfunction

    // Error reason of the protocol error table, or -1 for none
    function decision_e predict(request_item item, int grant_class, output int reason);
      op_info_t info;
      bit known_source;
      bit credit;
      int c = item.request_class();
      reason = -1;
      known_source = item.flit.src_id < rn_count;
      credit = known_source && item.flit.pcrd_type < QOS_CLASSES &&
          credits[pair_of(int'(item.flit.src_id), c)] > 0;
      info = op_info(item.flit.opcode);
      if (item.flit.opcode == REQ_LCRD_RETURN) begin
        reason = 1;
        return DECIDE_ERROR_ONLY;
      end
      if (!known_source) begin
        reason = 2;
        return DECIDE_ERROR_ONLY;
      end
      if (item.flit.opcode == PCRD_RETURN) begin
        if (credit) return DECIDE_RETURN;
        reason = 3;
        return DECIDE_ERROR_ONLY;
      end
      if (info.flow == FLOW_ILLEGAL) begin
        reason = 0;
        return DECIDE_COMPLETE;
      end
      if (!item.flit.allow_retry) begin
        credit = credits[pair_of(int'(item.flit.src_id), c)] > 0;
        if (credit) return DECIDE_ACCEPT_CREDIT;
        reason = 3;
        return DECIDE_ERROR_ONLY;
      end
      return (pending[c] == 0 && room(c, grant_class)) ? DECIDE_ACCEPT : DECIDE_RETRY;
    endfunction

    function rsp_flit_t response(request_item item, rsp_opcode_e opcode);
      rsp_flit_t flit = '0;
      flit.opcode = opcode;
      flit.src_id = NODE_ID_W'(JUN_CFG_DEFAULT.hn_node_id);
      flit.tgt_id = item.flit.src_id;
      flit.txn_id = item.flit.txn_id;
      flit.qos = item.flit.qos;
      if (opcode == RETRY_ACK) flit.pcrd_type = PCRD_TYPE_W'(item.request_class());
      if (opcode == COMP) flit.resp_err = RESP_ERR_NDERR;
      return flit;
    endfunction

    // One cycle of decisions as seen at the outputs. Returns the request that was decided.
    function request_item step(longint cycle, bit granted, decision_e seen, bit seen_error,
                               bit seen_used_credit, int released_class, int fifo_occupancy,
                               output int reason);
      int grant_class = -1;
      int grant_pair = -1;
      request_item item = null;
      bit space = grant_queue.size() < RETRY_QUEUE_DEPTH;
      bit overflow_mode = overflow_total > 0;
      int retry_pair = -1;
      int returned_class = -1;
      int take_class = -1;
      reason = -1;

      // Grant of the queue head
      if (grant_queue.size() > 0 && room(grant_queue[0] % QOS_CLASSES, -1)) begin
        check(granted || fifo_occupancy >= RSP_FIFO_DEPTH, $sformatf(
              "cycle %0d: head pair %0d had a free entry but was not granted", cycle, grant_queue[0]
              ));
      end
      if (granted) begin
        checks++;
        if (grant_queue.size() == 0) begin
          fail($sformatf("cycle %0d: PCrdGrant with no retry pending", cycle));
        end else begin
          grant_pair  = grant_queue.pop_front();
          grant_class = grant_pair % QOS_CLASSES;
          if (!room(grant_class, -1)) begin
            fail($sformatf(
                 "cycle %0d: pair %0d granted without a free entry (used %p, reserved %p, pool %0d)",
                 cycle,
                 grant_pair,
                 used,
                 reserved,
                 pool_size
                 ));
          end
          grants_total++;
          begin
            rsp_flit_t flit = '0;
            flit.opcode = PCRD_GRANT;
            flit.src_id = NODE_ID_W'(JUN_CFG_DEFAULT.hn_node_id);
            flit.tgt_id = NODE_ID_W'(grant_pair / QOS_CLASSES);
            flit.qos = QOS_W'(grant_class << (QOS_W - CLASS_W));
            flit.pcrd_type = PCRD_TYPE_W'(grant_class);
            expected_rsp.push_back(flit);
          end
          if (retry_grant_mark[grant_pair].size() > 0) begin
            longint start_grants = retry_grant_mark[grant_pair].pop_front();
            longint start_cycle = retry_cycle_mark[grant_pair].pop_front();
            int wait_grants = int'(grants_total - start_grants);
            if (wait_grants > worst_any_wait) worst_any_wait = wait_grants;
            if (last_crowded_cycle < start_cycle) begin
              fair_samples++;
              if (wait_grants > worst_fair_wait) worst_fair_wait = wait_grants;
              check(wait_grants <= FAIR_GRANTS, $sformatf(
                    "cycle %0d: pair %0d waited %0d grants with at most %0d retries pending",
                    cycle,
                    grant_pair,
                    wait_grants,
                    RETRY_QUEUE_DEPTH
                    ));
            end
          end
        end
      end

      // Request decision
      if (seen != DECIDE_NONE) begin
        decision_e expected;
        bit expected_error;
        if (sent.size() == 0) begin
          fail($sformatf(
               "cycle %0d: decision %s with no request outstanding", cycle, decision_name(seen)));
          return null;
        end
        item = sent.pop_front();
        expected = predict(item, grant_class, reason);
        expected_error = reason >= 0;
        // An error completion and a dropped credit return look the same at the outputs
        if (seen == DECIDE_ERROR_ONLY && expected == DECIDE_COMPLETE) seen = DECIDE_COMPLETE;
        if (seen == DECIDE_ACCEPT && seen_used_credit) seen = DECIDE_ACCEPT_CREDIT;
        check(seen == expected && seen_error == expected_error, $sformatf(
              "cycle %0d: request %s: expected %s%s, seen %s%s (used %p, reserved %p, pool %0d, pending %p, grant class %0d)",
              cycle,
              item.describe(),
              decision_name(
                  expected
              ),
              expected_error ? " with error" : "",
              decision_name(
                  seen
              ),
              seen_error ? " with error" : "",
              used,
              reserved,
              pool_size,
              pending,
              grant_class
              ));
        case (expected)
          DECIDE_ACCEPT: take_class = item.request_class();
          DECIDE_ACCEPT_CREDIT: begin
            int pair = pair_of(int'(item.flit.src_id), item.request_class());
            credits[pair]--;
          end
          DECIDE_RETRY: begin
            retry_pair = pair_of(int'(item.flit.src_id), item.request_class());
            expected_rsp.push_back(response(item, RETRY_ACK));
          end
          DECIDE_COMPLETE: expected_rsp.push_back(response(item, COMP));
          DECIDE_RETURN: begin
            int pair;
            returned_class = item.request_class();
            pair = pair_of(int'(item.flit.src_id), returned_class);
            credits[pair]--;
          end
          default: ;
        endcase
      end

      // Grant takes effect after the decision, which sees the counts from the start of the cycle
      if (grant_pair >= 0) begin
        pending[grant_class]--;
        credits[grant_pair]++;
      end

      // Queue and overflow
      if (overflow_mode && space) begin
        int pair = last_requeued;
        for (int step_count = 0; step_count < PAIRS; step_count++) begin
          pair = (pair + 1) % PAIRS;
          if (overflow[pair] > 0) break;
        end
        overflow[pair]--;
        overflow_total--;
        grant_queue.push_back(pair);
        last_requeued = pair;
      end
      if (retry_pair >= 0) begin
        pending[retry_pair%QOS_CLASSES]++;
        retry_grant_mark[retry_pair].push_back(grants_total);
        retry_cycle_mark[retry_pair].push_back(cycle);
        if (!overflow_mode && space) begin
          grant_queue.push_back(retry_pair);
        end else begin
          overflow[retry_pair]++;
          overflow_total++;
        end
      end
      if (total_pending() > RETRY_QUEUE_DEPTH) last_crowded_cycle = cycle;
      if (total_pending() > max_pending) max_pending = total_pending();

      // Entries taken and freed
      if (grant_class >= 0) used[grant_class]++;
      if (take_class >= 0) used[take_class]++;
      if (released_class >= 0) used[released_class]--;
      if (returned_class >= 0) used[returned_class]--;
      begin
        int total = 0;
        for (int c = 0; c < QOS_CLASSES; c++) begin
          if (used[c] < 0)
            fail($sformatf("cycle %0d: class %0d released more than it held", cycle, c));
          total += used[c];
        end
        check(total <= depth, $sformatf(
              "cycle %0d: %0d entries held in a %0d-entry tracker", cycle, total, depth));
      end
      return item;
    endfunction
  endclass

  // EXCLUSIVE MONITOR MODEL
  // Written from the Exclusive accesses section of the flow specification. Each pass is applied
  // whole, in pass order.
  localparam int EXCL_ENTRIES = 32;

  typedef enum int {
    ACCESS_PLAIN,
    ACCESS_LOAD,
    ACCESS_STORE
  } access_e;

  class excl_item;
    pass_kind_e kind;
    int rn;
    int lpid;
    logic [LINE_ADDR_W-1:0] line;
    req_opcode_e opcode;
    bit excl;
    bit taken;  // not replayed, so the pass updates the monitor
    int expect_hit;  // -1 when only the model decides
    string name;
  endclass

  class excl_model;
    typedef struct {
      int rn;
      int lpid;
      logic [LINE_ADDR_W-1:0] line;
      longint set_at;
    } entry_t;

    entry_t entries[$];
    longint sets;
    int replaced;
    int passes_seen;
    int stores_checked;
    int stores_passed;
    int clears_seen;

    function new();
      sets = 0;
      replaced = 0;
      passes_seen = 0;
      stores_checked = 0;
      stores_passed = 0;
      clears_seen = 0;
    endfunction

    static function access_e access(req_opcode_e opcode, bit excl);
      if (!excl) return ACCESS_PLAIN;
      case (opcode)
        READ_NO_SNP, READ_CLEAN, READ_NOT_SHARED_DIRTY, READ_SHARED, READ_PREFER_UNIQUE:
        return ACCESS_LOAD;
        CLEAN_UNIQUE, MAKE_READ_UNIQUE, WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL, WRITE_NO_SNP_DEF,
        WRITE_NO_SNP_PTL_CLEAN_INV, WRITE_NO_SNP_PTL_CLEAN_INV_POPA, WRITE_NO_SNP_FULL_CLEAN_INV,
        WRITE_NO_SNP_FULL_CLEAN_INV_POPA, WRITE_NO_SNP_PTL_CLEAN_SH, WRITE_NO_SNP_FULL_CLEAN_SH,
        WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP, WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP:
        return ACCESS_STORE;
        default: return ACCESS_PLAIN;
      endcase
    endfunction

    // ReadUnique, ReadPreferUnique, MakeReadUnique, CleanUnique, MakeUnique, the Immediate
    // writes with or without CMO and both Write Zero forms
    static function bit is_store(req_opcode_e opcode);
      case (opcode)
        READ_UNIQUE, READ_PREFER_UNIQUE, MAKE_READ_UNIQUE, CLEAN_UNIQUE, MAKE_UNIQUE,
        WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL, WRITE_NO_SNP_DEF, WRITE_UNIQUE_PTL, WRITE_UNIQUE_FULL,
        WRITE_UNIQUE_PTL_STASH, WRITE_UNIQUE_FULL_STASH, WRITE_NO_SNP_PTL_CLEAN_INV,
        WRITE_NO_SNP_PTL_CLEAN_INV_POPA, WRITE_NO_SNP_FULL_CLEAN_INV,
        WRITE_NO_SNP_FULL_CLEAN_INV_POPA, WRITE_NO_SNP_PTL_CLEAN_SH, WRITE_NO_SNP_FULL_CLEAN_SH,
        WRITE_UNIQUE_PTL_CLEAN_SH, WRITE_UNIQUE_FULL_CLEAN_SH, WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
        WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP, WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP,
        WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP, WRITE_NO_SNP_ZERO, WRITE_UNIQUE_ZERO:
        return 1;
        default: return 0;
      endcase
    endfunction

    function int find(int rn, int lpid);
      foreach (entries[i]) if (entries[i].rn == rn && entries[i].lpid == lpid) return i;
      return -1;
    endfunction

    function bit holds(int rn, int lpid, logic [LINE_ADDR_W-1:0] line);
      int index = find(rn, lpid);
      return index >= 0 && entries[index].line == line;
    endfunction

    // Returns the hit the pass must see, and applies the pass when it is taken
    function bit apply(excl_item item);
      access_e kind = access(item.opcode, item.excl);
      bit hit = holds(item.rn, item.lpid, item.line);
      bit fails = kind == ACCESS_STORE && !hit;
      int index;
      passes_seen++;
      if (!item.taken) return hit;
      if (kind == ACCESS_STORE) begin
        stores_checked++;
        if (hit) stores_passed++;
      end
      if (is_store(item.opcode) && !fails) begin
        for (int i = entries.size() - 1; i >= 0; i--) begin
          if (entries[i].line == item.line
              && !(entries[i].rn == item.rn && entries[i].lpid == item.lpid)) begin
            entries.delete(i);
            clears_seen++;
          end
        end
      end
      if (kind == ACCESS_STORE && hit) entries.delete(find(item.rn, item.lpid));
      if (kind == ACCESS_LOAD || fails) begin
        index = find(item.rn, item.lpid);
        if (index < 0 && entries.size() == EXCL_ENTRIES) begin
          int oldest = 0;
          foreach (entries[i]) if (entries[i].set_at < entries[oldest].set_at) oldest = i;
          entries.delete(oldest);
          replaced++;
        end
        if (index < 0) begin
          entries.push_back('{rn: item.rn, lpid: item.lpid, line: item.line, set_at: sets});
        end else begin
          entries[index].line   = item.line;
          entries[index].set_at = sets;
        end
        sets++;
      end
      return hit;
    endfunction
  endclass

endpackage
