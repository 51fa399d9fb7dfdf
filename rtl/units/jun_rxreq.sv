// Request ingress with protocol-credit retry and per-class tracker reservation.
module jun_rxreq #(
    parameter jun_pkg::jun_cfg_t CFG = jun_pkg::JUN_CFG_DEFAULT,
    parameter type req_flit_t = jun_pkg::req_flit_t,
    parameter type rsp_flit_t = jun_pkg::rsp_flit_t,
    parameter type pass_req_t = jun_pkg::pass_req_t,
    parameter type req_info_t = jun_pkg::req_info_t,
    parameter int unsigned RETRY_QUEUE_DEPTH = 64  // smaller only in the formal harness
) (
    input logic clk,
    input logic rst_n,

    input logic init_done,

    // RXREQ link
    input  logic      rxreq_flit_valid,
    input  req_flit_t rxreq_flit,
    output logic      rxreq_credit_return,

    // QOS_RESERVE fields
    input logic [7:0] reserved[jun_pkg::QOS_CLASSES],

    // Tracker allocation and release
    output logic                                       alloc_valid,
    output jun_pkg::alloc_req_t                        alloc_req,
    input  logic                [jun_pkg::ENTRY_W-1:0] alloc_entry,
    input  logic                                       release_valid,
    input  logic                [jun_pkg::CLASS_W-1:0] release_class,

    // RetryAck, PCrdGrant and error completions to the TXRSP arbiter
    output logic      rsp_valid,
    input  logic      rsp_ready,
    output rsp_flit_t rsp_flit,

    // Exclusive monitor lookup along the pass pipeline, result and update in P3
    input  logic                                             pass_valid,
    input  pass_req_t                                        pass_req,
    input  req_info_t             [jun_pkg::TRACKER_MAX-1:0] entry_info,
    output jun_pkg::excl_result_t                            excl_result,
    input  logic                                             excl_update,

    // Protocol errors
    output logic                 err_valid,
    output jun_pkg::err_report_t err_report,

    // Status and statistics
    output logic        retry_busy,          // a retry is pending or a granted credit is unused
    output logic [31:0] request_count,
    output logic [31:0] retry_count,
    output logic [31:0] grant_count,
    output logic [31:0] credit_return_count
);
  import jun_pkg::*;

  // SIZES
  localparam int unsigned PAIRS = RN_MAX * QOS_CLASSES;
  localparam int unsigned PAIR_W = RN_ID_W + CLASS_W;
  localparam int unsigned RSP_FIFO_DEPTH = 4;
  localparam int unsigned COUNT_W = ENTRY_W + 1;
  localparam logic [COUNT_W-1:0] TRACKER_DEPTH = COUNT_W'(CFG.tracker_depth);
  localparam logic [NODE_ID_W-1:0] HN_NODE_ID = NODE_ID_W'(CFG.hn_node_id);

  typedef struct packed {
    logic [RN_ID_W-1:0] rn;
    logic [CLASS_W-1:0] qos_class;
  } pair_t;

  typedef enum logic [2:0] {
    OUTCOME_DROP,
    OUTCOME_ACCEPT,
    OUTCOME_ACCEPT_CREDIT,
    OUTCOME_RETRY,
    OUTCOME_COMPLETE_ERROR,
    OUTCOME_RETURN_CREDIT
  } outcome_e;

  // RXREQ RECEIVER
  logic      request_valid;
  logic      request_ready;
  req_flit_t request;

  // The head flit is registered because the decode, the class checks and the retry counters
  // all start from it.
  jun_link_rx #(
      .FLIT_T       (req_flit_t),
      .DEPTH        (CFG.link_depth),
      .HEAD_REGISTER(1'b1)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (init_done),
      .flit_valid   (rxreq_flit_valid),
      .flit         (rxreq_flit),
      .credit_return(rxreq_credit_return),
      .out_valid    (request_valid),
      .out_ready    (request_ready),
      .out_flit     (request)
  );

  // CLASS ACCOUNTING STATE
  logic [COUNT_W-1:0] reserved_left[QOS_CLASSES];  // reserved entries still free
  logic [COUNT_W-1:0] pool_held[QOS_CLASSES];  // pool entries held by the class
  logic [COUNT_W-1:0] pool_free;
  logic [COUNT_W-1:0] active_reserved[QOS_CLASSES];
  logic [COUNT_W-1:0] active_pool;
  logic [7:0] reserved_field[QOS_CLASSES];
  logic [COUNT_W-1:0] next_reserved[QOS_CLASSES];
  logic [COUNT_W-1:0] next_pool;

  logic release_held;
  logic [CLASS_W-1:0] release_held_class;

  logic [QOS_CLASSES-1:0] reserved_room;
  logic [QOS_CLASSES-1:0] class_pending;
  logic pool_room;
  logic pool_room_two;
  logic [PAIRS-1:0] credit_held;

  always_comb begin
    for (int c = 0; c < QOS_CLASSES; c++) begin
      reserved_room[c] = reserved_left[c] != '0;
    end
  end

  assign pool_room = pool_free != '0;
  assign pool_room_two = pool_free > COUNT_W'(1);
  assign retry_busy = class_pending != '0 || credit_held != '0;

  // RESERVATION CLAMP
  // Oversubscribed fields are clipped from the highest class down, which can leave the pool empty.
  // The room left for a class is the depth less the unclipped fields above it, so the four
  // limits come from parallel sums instead of a chain. Fields and results are flopped because
  // the register is written only while the retry logic is idle.
  localparam int unsigned SUM_W = 10;

  logic [SUM_W-1:0] sum_above[QOS_CLASSES];
  logic [SUM_W-1:0] sum_all;
  logic [COUNT_W-1:0] clipped[QOS_CLASSES];
  logic [COUNT_W-1:0] clipped_pool;

  always_comb begin
    sum_above[3] = '0;
    sum_above[2] = SUM_W'(reserved_field[3]);
    sum_above[1] = SUM_W'(reserved_field[3]) + SUM_W'(reserved_field[2]);
    sum_above[0] = sum_above[1] + SUM_W'(reserved_field[1]);
    sum_all = sum_above[1] + SUM_W'(reserved_field[1]) + SUM_W'(reserved_field[0]);
    for (int c = 0; c < QOS_CLASSES; c++) begin
      logic [SUM_W-1:0] limit;
      limit = (sum_above[c] >= SUM_W'(TRACKER_DEPTH)) ? '0 : SUM_W'(TRACKER_DEPTH) - sum_above[c];
      clipped[c] = (SUM_W'(reserved_field[c]) < limit) ? COUNT_W'(reserved_field[c])
          : COUNT_W'(limit);
    end
    clipped_pool = (sum_all >= SUM_W'(TRACKER_DEPTH)) ? '0
        : COUNT_W'(SUM_W'(TRACKER_DEPTH) - sum_all);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < QOS_CLASSES; c++) begin
        reserved_field[c] <= '0;
        next_reserved[c]  <= '0;
      end
      next_pool <= '0;
    end else begin
      for (int c = 0; c < QOS_CLASSES; c++) begin
        reserved_field[c] <= reserved[c];
        next_reserved[c]  <= clipped[c];
      end
      next_pool <= clipped_pool;
    end
  end

  // RETRY QUEUE HEAD
  logic head_valid;
  pair_t head;
  logic [PAIR_W-1:0] head_pair;
  logic grant_fire;

  assign head = pair_t'(head_pair);

  // RESPONSE FIFO
  logic                                     rsp_push;
  logic                                     rsp_space;
  rsp_flit_t                                rsp_push_flit;
  logic      [$clog2(RSP_FIFO_DEPTH+1)-1:0] rsp_count;

  jun_fifo #(
      .T    (rsp_flit_t),
      .DEPTH(RSP_FIFO_DEPTH)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_push),
      .in_ready (rsp_space),
      .in_data  (rsp_push_flit),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (rsp_flit),
      .count    (rsp_count)
  );

  // GRANT
  // The head is granted once its class has a reserved entry or the pool has one.
  logic grant_from_pool;

  assign grant_fire = head_valid && (reserved_room[head.qos_class] || pool_room) && rsp_space;
  assign grant_from_pool = grant_fire && !reserved_room[head.qos_class];

  // DECODE
  op_info_t info;
  logic is_opcode_zero;
  logic is_credit_return;
  logic known_source;
  logic [CLASS_W-1:0] request_class;
  pair_t request_pair;
  logic has_credit;
  logic fresh_room;
  logic fresh_ok;

  always_comb begin
    info = op_info(request.opcode);
    is_opcode_zero = request.opcode == REQ_LCRD_RETURN;
    is_credit_return = request.opcode == PCRD_RETURN;
    known_source = request.src_id < NODE_ID_W'(CFG.rn_count);
    request_class = is_credit_return ? request.pcrd_type[CLASS_W-1:0] : qos_class(request.qos);
    request_pair = '{rn: request.src_id[RN_ID_W-1:0], qos_class: request_class};
    has_credit = known_source && credit_held[request_pair];
    if (is_credit_return && request.pcrd_type >= PCRD_TYPE_W'(QOS_CLASSES)) has_credit = 1'b0;

    // A same-cycle grant of another class may take the last pool entry
    fresh_room = reserved_room[request_class] || (grant_from_pool ? pool_room_two : pool_room);
    fresh_ok   = fresh_room && !class_pending[request_class];
  end

  // DECISION
  outcome_e outcome;
  logic error_found;
  proto_reason_e error_reason;
  logic error_names_line;
  logic decide;

  always_comb begin
    error_found = 1'b1;
    error_reason = PROTO_NO_CREDIT;
    error_names_line = 1'b1;
    outcome = OUTCOME_DROP;
    if (is_opcode_zero) begin
      error_reason = PROTO_OPCODE_ZERO;
      error_names_line = 1'b0;
    end else if (!known_source) begin
      error_reason = PROTO_BAD_SOURCE;
      error_names_line = !is_credit_return;
    end else if (is_credit_return) begin
      error_found = !has_credit;
      error_names_line = 1'b0;
      if (has_credit) outcome = OUTCOME_RETURN_CREDIT;
    end else if (info.flow == FLOW_ILLEGAL) begin
      outcome = OUTCOME_COMPLETE_ERROR;
      error_reason = PROTO_ILLEGAL_OPCODE;
    end else if (!request.allow_retry) begin
      error_found = !has_credit;
      if (has_credit) outcome = OUTCOME_ACCEPT_CREDIT;
    end else begin
      error_found = 1'b0;
      outcome = fresh_ok ? OUTCOME_ACCEPT : OUTCOME_RETRY;
    end

    // A grant owns the response FIFO push in its cycle
    unique case (outcome)
      OUTCOME_RETRY, OUTCOME_COMPLETE_ERROR: decide = rsp_space && !grant_fire;
      OUTCOME_RETURN_CREDIT: decide = !(release_held && release_held_class == request_class);
      default: decide = 1'b1;
    endcase
  end

  assign request_ready = decide;

  // Target and DoDWT of an RN request carry nothing for Home
  logic unused_request_fields;
  assign unused_request_fields = ^{request.tgt_id, request.do_dwt};

  logic accept;
  logic accept_take;
  logic new_retry;
  logic credit_used;
  logic credit_returned;
  logic error_seen;

  assign accept = request_valid && (outcome == OUTCOME_ACCEPT || outcome == OUTCOME_ACCEPT_CREDIT);
  assign accept_take = request_valid && outcome == OUTCOME_ACCEPT;
  assign new_retry = request_valid && decide && outcome == OUTCOME_RETRY;
  assign credit_used = request_valid && (outcome == OUTCOME_ACCEPT_CREDIT);
  assign credit_returned = request_valid && decide && outcome == OUTCOME_RETURN_CREDIT;
  assign error_seen = request_valid && decide && error_found;

  // RETRY QUEUE AND CREDITS
  jun_rxreq_retry #(
      .CFG        (CFG),
      .QUEUE_DEPTH(RETRY_QUEUE_DEPTH)
  ) u_retry (
      .clk          (clk),
      .rst_n        (rst_n),
      .retry_valid  (new_retry),
      .retry_pair   (PAIR_W'(request_pair)),
      .head_valid   (head_valid),
      .head_pair    (head_pair),
      .grant        (grant_fire),
      .consume_valid(credit_used || credit_returned),
      .consume_pair (PAIR_W'(request_pair)),
      .class_pending(class_pending),
      .credit_held  (credit_held)
  );

  // ALLOCATION
  always_comb begin
    alloc_valid = accept;
    alloc_req.used_credit = outcome == OUTCOME_ACCEPT_CREDIT;
    alloc_req.req = '{
        opcode: request.opcode,
        info: info,
        qos_class: request_class,
        qos: request.qos,
        src_id: request.src_id,
        txn_id: request.txn_id,
        return_nid: request.return_nid,
        return_txn_id: request.return_txn_id,
        addr: request.addr,
        size: request.size,
        ns: request.ns,
        order: request.order,
        mem_attr: request.mem_attr,
        snp_attr: request.snp_attr,
        lpid: request.lpid,
        excl: request.excl,
        exp_comp_ack: request.exp_comp_ack,
        cah: request.cah,
        tag_op: request.tag_op
    };
  end

  // RESPONSE BUILD
  always_comb begin
    rsp_push_flit = '0;
    rsp_push_flit.src_id = HN_NODE_ID;
    if (grant_fire) begin
      rsp_push_flit.opcode = PCRD_GRANT;
      rsp_push_flit.tgt_id = NODE_ID_W'(head.rn);
      rsp_push_flit.qos = {head.qos_class, {(QOS_W - CLASS_W) {1'b0}}};
      rsp_push_flit.pcrd_type = PCRD_TYPE_W'(head.qos_class);
    end else begin
      rsp_push_flit.qos = request.qos;
      rsp_push_flit.tgt_id = request.src_id;
      rsp_push_flit.txn_id = request.txn_id;
      if (outcome == OUTCOME_RETRY) begin
        rsp_push_flit.opcode = RETRY_ACK;
        rsp_push_flit.pcrd_type = PCRD_TYPE_W'(request_class);
      end else begin
        rsp_push_flit.opcode   = COMP;
        rsp_push_flit.resp_err = RESP_ERR_NDERR;
      end
    end
  end

  assign rsp_push = grant_fire || (request_valid && decide
      && (outcome == OUTCOME_RETRY || outcome == OUTCOME_COMPLETE_ERROR));

  // CLASS TAKES AND FREES
  logic [QOS_CLASSES-1:0] take;
  logic [QOS_CLASSES-1:0] free;
  logic idle;
  logic load_config;

  always_comb begin
    for (int c = 0; c < QOS_CLASSES; c++) begin
      take[c] = (grant_fire && head.qos_class == CLASS_W'(c))
          || (accept_take && request_class == CLASS_W'(c));
      free[c] = (release_held && release_held_class == CLASS_W'(c))
          || (credit_returned && request_class == CLASS_W'(c));
    end

    idle = pool_free == active_pool;
    for (int c = 0; c < QOS_CLASSES; c++) begin
      if (reserved_left[c] != active_reserved[c]) idle = 1'b0;
    end
    load_config = idle && take == '0 && free == '0;
  end

  // The pool changes by the count of its takes and gives, summed in parallel instead of a chain
  // of per-class steps behind the late accept decision.
  logic [COUNT_W-1:0] pool_delta;

  always_comb begin
    logic [2:0] pool_takes;
    logic [2:0] pool_gives;
    pool_takes = '0;
    pool_gives = '0;
    for (int c = 0; c < QOS_CLASSES; c++) begin
      pool_takes = pool_takes + 3'(take[c] && !free[c] && !reserved_room[c]);
      pool_gives = pool_gives + 3'(free[c] && !take[c] && pool_held[c] != '0);
    end
    pool_delta = COUNT_W'(pool_gives) - COUNT_W'(pool_takes);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_held <= 1'b0;
      release_held_class <= '0;
    end else begin
      release_held <= release_valid;
      release_held_class <= release_class;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < QOS_CLASSES; c++) begin
        reserved_left[c] <= '0;
        pool_held[c] <= '0;
        active_reserved[c] <= '0;
      end
      pool_free   <= '0;
      active_pool <= '0;
    end else if (load_config) begin
      for (int c = 0; c < QOS_CLASSES; c++) begin
        reserved_left[c] <= next_reserved[c];
        pool_held[c] <= '0;
        active_reserved[c] <= next_reserved[c];
      end
      pool_free   <= next_pool;
      active_pool <= next_pool;
    end else begin
      // Takes use the reserved entries first and frees give back pool entries first
      for (int c = 0; c < QOS_CLASSES; c++) begin
        if (take[c] && !free[c]) begin
          if (reserved_room[c]) begin
            reserved_left[c] <= reserved_left[c] - COUNT_W'(1);
          end else begin
            pool_held[c] <= pool_held[c] + COUNT_W'(1);
          end
        end else if (free[c] && !take[c]) begin
          if (pool_held[c] != '0) begin
            pool_held[c] <= pool_held[c] - COUNT_W'(1);
          end else begin
            reserved_left[c] <= reserved_left[c] + COUNT_W'(1);
          end
        end
      end
      pool_free <= pool_free + pool_delta;
    end
  end

  // EXCLUSIVE MONITOR
  jun_rxreq_excl #(
      .CFG       (CFG),
      .pass_req_t(pass_req_t),
      .req_info_t(req_info_t)
  ) u_excl (
      .clk        (clk),
      .rst_n      (rst_n),
      .pass_valid (pass_valid),
      .pass_req   (pass_req),
      .entry_info (entry_info),
      .excl_result(excl_result),
      .excl_update(excl_update)
  );

  // ERROR REPORT AND COUNTERS
  // The counters add one cycle after their events, because the accept decision comes too late in
  // the cycle for a 32-bit increment behind it.
  logic counted_accept;
  logic counted_retry;
  logic counted_grant;
  logic counted_return;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_report <= '0;
      counted_accept <= 1'b0;
      counted_retry <= 1'b0;
      counted_grant <= 1'b0;
      counted_return <= 1'b0;
      request_count <= '0;
      retry_count <= '0;
      grant_count <= '0;
      credit_return_count <= '0;
    end else begin
      counted_accept <= accept;
      counted_retry <= new_retry;
      counted_grant <= grant_fire;
      counted_return <= credit_returned;
      err_valid <= error_seen;
      if (error_seen) begin
        err_report.err_type <= ERR_PROTOCOL;
        err_report.severity <= SEV_INFO;
        err_report.addr <= error_names_line ? {request.addr[ADDR_W-1:LINE_OFFSET_W],
                                               {LINE_OFFSET_W{1'b0}}} : '0;
        err_report.source <= request.src_id;
        err_report.syndrome <= {CHAN_RXREQ, error_reason, request.txn_id};
      end
      if (counted_accept) request_count <= request_count + 1'b1;
      if (counted_retry) retry_count <= retry_count + 1'b1;
      if (counted_grant) grant_count <= grant_count + 1'b1;
      if (counted_return) credit_return_count <= credit_return_count + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [COUNT_W+2:0] pool_held_total;
  always_comb begin
    pool_held_total = '0;
    for (int c = 0; c < QOS_CLASSES; c++) begin
      pool_held_total = pool_held_total + (COUNT_W + 3)'(pool_held[c]);
    end
  end

  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); controls_known :
  assert property (!$isunknown({request_valid, release_valid, rsp_ready, init_done}))
  else $error("jun_rxreq: control input unknown");

  rsp_held :
  assert property (rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp_flit))
  else $error("jun_rxreq: response changed before it was taken");

  alloc_entry_in_range :
  assert property (alloc_valid |-> {1'b0, alloc_entry} < TRACKER_DEPTH)
  else $error("jun_rxreq: tracker returned entry %0d", alloc_entry);

  alloc_is_legal :
  assert property (alloc_valid |-> info.flow != FLOW_ILLEGAL && known_source)
  else $error("jun_rxreq: illegal request allocated");

  pool_balanced :
  assert property (pool_held_total + (COUNT_W + 3)'(pool_free) == (COUNT_W + 3)'(active_pool))
  else
    $error(
        "jun_rxreq: pool free %0d and held %0d exceed %0d", pool_free, pool_held_total, active_pool
    );

  for (genvar c = 0; c < QOS_CLASSES; c++) begin : gen_class_checks
    reserved_in_range :
    assert property (reserved_left[c] <= active_reserved[c])
    else
      $error(
          "jun_rxreq: class %0d has %0d of %0d reserved entries free",
          c,
          reserved_left[c],
          active_reserved[c]
      );

    pool_after_reserved :
    assert property (pool_held[c] == '0 || reserved_left[c] == '0)
    else $error("jun_rxreq: class %0d holds pool entries with reserved entries free", c);

    release_of_held_entry :
    assert property (release_held && release_held_class == CLASS_W'(c)
                     |-> reserved_left[c] < active_reserved[c] || pool_held[c] != '0)
    else $error("jun_rxreq: release of class %0d, which holds no entry", c);

  end

  take_has_room :
  assert property (accept_take |-> reserved_room[request_class] || pool_room)
  else $error("jun_rxreq: accepted class %0d without a free entry", request_class);

  fresh_class_not_granted :
  assert property (accept_take && grant_fire |-> request_class != head.qos_class)
  else $error("jun_rxreq: fresh accept and grant of class %0d in one cycle", request_class);

  rsp_push_has_space :
  assert property (rsp_push |-> rsp_space)
  else $error("jun_rxreq: response FIFO push while full");

  rsp_count_matches :
  assert property (rsp_valid == (rsp_count != '0))
  else $error("jun_rxreq: response FIFO count disagrees with its valid");

  // Entries live and credits granted per class, counted from the allocations, releases, grants
  // and credit uses. What each class holds, or its reservation where that is larger, fits the
  // tracker, so no class finds its reserved entries taken by another.
  logic [QOS_CLASSES-1:0][COUNT_W:0] live_check;
  logic [QOS_CLASSES-1:0][COUNT_W:0] credit_check;
  logic [COUNT_W+3:0] claimed_check;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_check   <= '0;
      credit_check <= '0;
    end else begin
      for (int c = 0; c < QOS_CLASSES; c++) begin
        live_check[c] <= live_check[c] + (COUNT_W + 1)'(alloc_valid && request_class == CLASS_W'(c))
            - (COUNT_W + 1)'(release_valid && release_class == CLASS_W'(c));
        credit_check[c] <= credit_check[c] + (COUNT_W + 1)'(grant_fire && head.qos_class == CLASS_W'(c))
            - (COUNT_W + 1)'((credit_used || credit_returned) && request_class == CLASS_W'(c));
      end
    end
  end

  always_comb begin
    claimed_check = '0;
    for (int c = 0; c < QOS_CLASSES; c++) begin
      logic [COUNT_W+1:0] held;
      held = (COUNT_W + 2)'(live_check[c]) + (COUNT_W + 2)'(credit_check[c]);
      claimed_check = claimed_check + (COUNT_W + 4)'((held > (COUNT_W + 2)'(active_reserved[c])) ?
                                                     held : (COUNT_W + 2)'(active_reserved[c]));
    end
  end

  reserve_kept :
  assert property (claimed_check <= (COUNT_W + 4)'(TRACKER_DEPTH))
  else
    $error("jun_rxreq: classes hold or reserve %0d entries of %0d", claimed_check, TRACKER_DEPTH);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
