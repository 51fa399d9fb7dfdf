// Transaction tracker: entries, address-hazard CAM, same-line chains and ordered-write streams.
module jun_pocq #(
    parameter jun_pkg::jun_cfg_t CFG = jun_pkg::JUN_CFG_DEFAULT,
    parameter type alloc_req_t = jun_pkg::alloc_req_t,
    parameter type req_info_t = jun_pkg::req_info_t,
    parameter type pass_req_t = jun_pkg::pass_req_t,
    parameter int unsigned COUNTER_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Allocation from rxreq
    input  logic                              alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The credit flag of an allocation matters to rxreq only.
    input  alloc_req_t                        alloc_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [jun_pkg::ENTRY_W-1:0] alloc_entry,

    // Release from wflow, and the freed class to rxreq
    input  logic                        release_valid,
    input  logic [jun_pkg::ENTRY_W-1:0] release_entry,
    output logic                        released_valid,
    output logic [jun_pkg::CLASS_W-1:0] released_class,

    // Entry contents
    output logic      [jun_pkg::TRACKER_MAX-1:0]                       entry_valid,
    output req_info_t [jun_pkg::TRACKER_MAX-1:0]                       entry_info,
    output logic      [jun_pkg::TRACKER_MAX-1:0][jun_pkg::CLASS_W-1:0] entry_class,

    // Ordered-write streams
    output logic [jun_pkg::TRACKER_MAX-1:0] dbid_ord_request,
    input  logic                            dbid_ord_sent_valid,
    input  logic [    jun_pkg::ENTRY_W-1:0] dbid_ord_sent_entry,
    output logic [jun_pkg::TRACKER_MAX-1:0] stream_pred_observed,
    input  logic                            observed_valid,
    input  logic [    jun_pkg::ENTRY_W-1:0] observed_entry,

    // SF victim buffer
    input logic [CFG.sf_victim_depth-1:0] sf_victim_valid,
    input logic [CFG.sf_victim_depth-1:0][jun_pkg::LINE_ADDR_W-1:0] sf_victim_line,
    input logic [CFG.sf_victim_depth-1:0] sf_victim_free,
    input logic [CFG.sf_victim_depth-1:0] sf_victim_pass_request,
    output logic sf_victim_pass_grant_valid,
    output logic [$clog2(jun_pkg::SF_VICTIM_MAX)-1:0] sf_victim_pass_grant_index,

    // SLC eviction queue
    input logic [CFG.evict_depth-1:0]                           evict_valid,
    input logic [CFG.evict_depth-1:0][jun_pkg::LINE_ADDR_W-1:0] evict_line,
    input logic [CFG.evict_depth-1:0]                           evict_free,

    // Put-back passes of the eviction queue
    input  logic [           CFG.evict_depth-1:0] putback_request,
    output logic                                  putback_grant_valid,
    output logic [$clog2(jun_pkg::EVICT_MAX)-1:0] putback_grant_index,

    // Second passes from wflow
    input  logic                [jun_pkg::TRACKER_MAX-1:0] second_pass_request,
    input  jun_pkg::pass_kind_e [jun_pkg::TRACKER_MAX-1:0] second_pass_kind,
    output logic                                           second_pass_grant_valid,
    output logic                [    jun_pkg::ENTRY_W-1:0] second_pass_grant_entry,

    // Pick register, valid in P0
    output logic      pass_valid,
    output pass_req_t pass_req,
    output logic      init_done,

    // Pass outcome in P3
    input logic                                                 pass_done_valid,
    input jun_pkg::pass_kind_e                                  pass_done_kind,
    input logic                [          jun_pkg::ENTRY_W-1:0] pass_done_entry,
    input logic                                                 pass_done_replay,
    input logic                                                 pass_done_blocked,
    input logic                                                 pass_done_blocked_evict,
    input logic                [$clog2(jun_pkg::EVICT_MAX)-1:0] pass_done_blocked_index,
    input logic                                                 pass_done_sf_held_valid,
    input logic                [         jun_pkg::SF_SET_W-1:0] pass_done_sf_set,
    input logic                [         jun_pkg::SF_WAY_W-1:0] pass_done_sf_way,
    input logic                                                 pass_done_slc_held_valid,
    input logic                [        jun_pkg::SLC_SET_W-1:0] pass_done_slc_set,
    input logic                [        jun_pkg::SLC_WAY_W-1:0] pass_done_slc_way,

    // Held-way masks, valid in P2
    output logic [ CFG.sf_ways-1:0] sf_held_ways,
    output logic [CFG.slc_ways-1:0] slc_held_ways,

    // Event counters
    output logic [COUNTER_W-1:0] pass_count,
    output logic [COUNTER_W-1:0] idle_count,
    output logic [COUNTER_W-1:0] hazard_stall_count
);

  import jun_pkg::*;

  localparam int unsigned VICTIM_DEPTH = CFG.sf_victim_depth;
  localparam int unsigned EVICT_DEPTH = CFG.evict_depth;
  localparam int unsigned BUFFER_INDEX_W = $clog2(EVICT_MAX);
  localparam logic [TRACKER_MAX-1:0] ENTRY_EXISTS =
      {TRACKER_MAX{1'b1}} >> (TRACKER_MAX - CFG.tracker_depth);

  typedef enum logic [1:0] {
    ENTRY_WAITING = 2'd0,  // first pass not yet taken
    ENTRY_IN_PASS = 2'd1,
    ENTRY_PASSED  = 2'd2
  } entry_phase_e;

  typedef struct packed {
    logic                    valid;
    entry_phase_e            phase;
    logic                    line_tail;             // youngest entry on its line
    logic                    line_pred_valid;
    logic [ENTRY_W-1:0]      line_pred;
    logic                    ordered;               // member of an OWO stream
    logic                    stream_tail;           // youngest entry of its stream
    logic                    stream_pred_valid;
    logic [ENTRY_W-1:0]      stream_pred;
    logic                    stream_pred_passed;
    logic                    stream_pred_observed;
    logic                    observed;
    logic                    dbid_ord_pending;
    logic [VICTIM_DEPTH-1:0] wait_victim;
    logic [EVICT_DEPTH-1:0]  wait_evict;
  } entry_t;

  function automatic logic [ENTRY_W-1:0] encode(input logic [TRACKER_MAX-1:0] onehot);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (onehot[e]) index = index | ENTRY_W'(e);
    end
    return index;
  endfunction

  function automatic logic is_write(input flow_e flow);
    return flow == FLOW_IMMEDIATE || flow == FLOW_WRITE_ZERO || flow == FLOW_COPY_BACK;
  endfunction

  entry_t    [TRACKER_MAX-1:0]                  entry_q;
  entry_t    [TRACKER_MAX-1:0]                  entry_d;
  req_info_t [TRACKER_MAX-1:0]                  info_q;
  logic      [TRACKER_MAX-1:0]                  ready_q;
  logic      [TRACKER_MAX-1:0]                  ready_d;

  logic      [TRACKER_MAX-1:0][LINE_ADDR_W-1:0] entry_line;
  logic      [TRACKER_MAX-1:0]                  valid_vec;
  logic      [TRACKER_MAX-1:0]                  passed_vec;

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      entry_line[e] = info_q[e].addr[ADDR_W-1:LINE_OFFSET_W];
      valid_vec[e]  = entry_q[e].valid;
      passed_vec[e] = entry_q[e].phase == ENTRY_PASSED;
    end
  end

  // EVENT DECODE
  logic [TRACKER_MAX-1:0] releasing;
  logic [TRACKER_MAX-1:0] pass_success;
  logic                   request_done;

  assign request_done = pass_done_valid && pass_done_kind == PASS_REQUEST;

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      releasing[e] = release_valid && release_entry == ENTRY_W'(e);
      pass_success[e] = request_done && !pass_done_replay && pass_done_entry == ENTRY_W'(e);
    end
  end

  // FREE ENTRY
  logic [TRACKER_MAX-1:0] free_vec;
  logic [TRACKER_MAX-1:0] free_first;

  assign free_vec = ~valid_vec & ENTRY_EXISTS;
  assign free_first = free_vec & (~free_vec + 1'b1);
  assign alloc_entry = encode(free_first);

  // ADDRESS CAM
  logic [ LINE_ADDR_W-1:0] alloc_line;
  logic [ TRACKER_MAX-1:0] line_match;
  logic [ TRACKER_MAX-1:0] line_link;
  logic [VICTIM_DEPTH-1:0] victim_match;
  logic [ EVICT_DEPTH-1:0] evict_match;

  assign alloc_line = alloc_req.req.addr[ADDR_W-1:LINE_OFFSET_W];

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      line_match[e] = entry_q[e].valid && entry_line[e] == alloc_line;
    end
    for (int k = 0; k < VICTIM_DEPTH; k++) begin
      victim_match[k] = sf_victim_valid[k] && sf_victim_line[k] == alloc_line;
    end
    for (int k = 0; k < EVICT_DEPTH; k++) begin
      evict_match[k] = evict_valid[k] && evict_line[k] == alloc_line;
    end
  end

  // An entry released in this cycle still blocks the direct load, so that every release
  // takes effect in the next cycle, but it is not linked to.
  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      line_link[e] = line_match[e] && entry_q[e].line_tail && !releasing[e];
    end
  end

  // STREAM CAM
  logic                   alloc_ordered;
  logic [TRACKER_MAX-1:0] stream_match;
  logic [TRACKER_MAX-1:0] stream_link;
  logic [TRACKER_MAX-1:0] observed_now;

  assign alloc_ordered = alloc_req.req.order inside {ORDER_REQUEST, ORDER_ENDPOINT}
      && is_write(alloc_req.req.info.flow);

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      stream_match[e] = entry_q[e].valid && entry_q[e].ordered && entry_q[e].stream_tail
          && info_q[e].src_id == alloc_req.req.src_id && alloc_ordered;
      observed_now[e] = entry_q[e].observed || (observed_valid && observed_entry == ENTRY_W'(e));
    end
  end

  assign stream_link = stream_match & ~releasing;

  // DIRECT LOAD
  logic direct_clear;  // nothing on the line or ahead in the stream
  logic direct_valid;
  logic direct_open;  // the pick register is free for a direct load
  logic direct_taken;

  assign direct_clear = !(|line_match) && !(|victim_match) && !(|evict_match)
      && !(|(stream_match & ~passed_vec));
  assign direct_valid = alloc_valid && direct_clear;

  // PICK
  logic       [TRACKER_MAX-1:0] request_pick;
  logic                         stage1_valid;
  logic       [   SF_SET_W-1:0] stage1_sf_set;
  logic       [  SLC_SET_W-1:0] stage1_slc_set;
  logic                         stage3_valid;
  pass_kind_e                   stage3_kind;
  logic       [DBUF_LINE_W-1:0] stage3_owner;
  logic       [TRACKER_MAX-1:0] second_request;

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      second_request[e] = second_pass_request[e] && entry_q[e].valid
          && entry_q[e].phase == ENTRY_PASSED;
    end
  end

  jun_pocq_pick #(
      .CFG       (CFG),
      .pass_req_t(pass_req_t),
      .COUNTER_W (COUNTER_W)
  ) u_pick (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_ready        (ready_q),
      .second_request     (second_request),
      .second_kind        (second_pass_kind),
      .entry_line         (entry_line),
      .victim_request     (sf_victim_pass_request),
      .victim_line        (sf_victim_line),
      .putback_request    (putback_request),
      .putback_line       (evict_line),
      .direct_valid       (direct_valid),
      .direct_entry       (alloc_entry),
      .direct_line        (alloc_line),
      .request_pick       (request_pick),
      .direct_open        (direct_open),
      .direct_taken       (direct_taken),
      .second_grant_valid (second_pass_grant_valid),
      .second_grant_entry (second_pass_grant_entry),
      .victim_grant_valid (sf_victim_pass_grant_valid),
      .victim_grant_index (sf_victim_pass_grant_index),
      .putback_grant_valid(putback_grant_valid),
      .putback_grant_index(putback_grant_index),
      .pass_valid         (pass_valid),
      .pass_req           (pass_req),
      .stage1_valid       (stage1_valid),
      .stage1_sf_set      (stage1_sf_set),
      .stage1_slc_set     (stage1_slc_set),
      .stage3_valid       (stage3_valid),
      .stage3_kind        (stage3_kind),
      .stage3_owner       (stage3_owner),
      .init_done          (init_done),
      .pass_count         (pass_count),
      .idle_count         (idle_count),
      .hazard_stall_count (hazard_stall_count)
  );

  // ENTRY UPDATE
  // The ready vector is computed from the entries before allocation, so the accept decision
  // of rxreq does not reach it. A new entry that is not loaded directly becomes ready one
  // cycle after allocation.
  entry_t [TRACKER_MAX-1:0] entry_kept;

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      entry_kept[e] = entry_q[e];

      // Predecessor events, compared by index
      if (release_valid && release_entry == entry_q[e].line_pred) begin
        entry_kept[e].line_pred_valid = 1'b0;
      end
      if (release_valid && release_entry == entry_q[e].stream_pred) begin
        entry_kept[e].stream_pred_valid = 1'b0;
      end
      if (request_done && !pass_done_replay && pass_done_entry == entry_q[e].stream_pred) begin
        entry_kept[e].stream_pred_passed = 1'b1;
      end
      if (observed_valid && observed_entry == entry_q[e].stream_pred) begin
        entry_kept[e].stream_pred_observed = 1'b1;
      end
      if (observed_valid && observed_entry == ENTRY_W'(e)) entry_kept[e].observed = 1'b1;
      if (dbid_ord_sent_valid && dbid_ord_sent_entry == ENTRY_W'(e)) begin
        entry_kept[e].dbid_ord_pending = 1'b0;
      end

      // Buffer entries leaving
      entry_kept[e].wait_victim = entry_q[e].wait_victim & ~sf_victim_free;
      entry_kept[e].wait_evict  = entry_q[e].wait_evict & ~evict_free;

      // First pass outcome
      if (request_done && pass_done_entry == ENTRY_W'(e)) begin
        if (!pass_done_replay) begin
          entry_kept[e].phase = ENTRY_PASSED;
        end else begin
          entry_kept[e].phase = ENTRY_WAITING;
          // A buffer entry that leaves in this cycle, or has already left, is not waited on.
          if (pass_done_blocked && !pass_done_blocked_evict) begin
            for (int k = 0; k < VICTIM_DEPTH; k++) begin
              if (pass_done_blocked_index == BUFFER_INDEX_W'(k) && sf_victim_valid[k]
                  && !sf_victim_free[k]) begin
                entry_kept[e].wait_victim[k] = 1'b1;
              end
            end
          end
          if (pass_done_blocked && pass_done_blocked_evict) begin
            for (int k = 0; k < EVICT_DEPTH; k++) begin
              if (pass_done_blocked_index == BUFFER_INDEX_W'(k) && evict_valid[k]
                  && !evict_free[k]) begin
                entry_kept[e].wait_evict[k] = 1'b1;
              end
            end
          end
        end
      end

      if (request_pick[e]) entry_kept[e].phase = ENTRY_IN_PASS;
      if (releasing[e]) entry_kept[e] = '0;

      ready_d[e] = entry_kept[e].valid && entry_kept[e].phase == ENTRY_WAITING
          && !entry_kept[e].line_pred_valid && entry_kept[e].wait_victim == '0
          && entry_kept[e].wait_evict == '0
          && (!entry_kept[e].stream_pred_valid || entry_kept[e].stream_pred_passed);

      // Tails and the new entry
      entry_d[e] = entry_kept[e];
      if (alloc_valid && line_link[e]) entry_d[e].line_tail = 1'b0;
      if (alloc_valid && stream_link[e]) entry_d[e].stream_tail = 1'b0;

      // New entry
      // A free entry holds no state, so the lowest one is loaded every cycle and only its valid
      // bit waits for the accept decision of rxreq, which arrives late in the cycle.
      if (free_first[e]) begin
        entry_d[e] = '0;
        entry_d[e].valid = alloc_valid;
        entry_d[e].phase = (direct_clear && direct_open) ? ENTRY_IN_PASS : ENTRY_WAITING;
        entry_d[e].line_tail = 1'b1;
        entry_d[e].line_pred_valid = |line_link;
        entry_d[e].line_pred = encode(line_link);
        entry_d[e].ordered = alloc_ordered;
        entry_d[e].stream_tail = alloc_ordered;
        entry_d[e].stream_pred_valid = |stream_link;
        entry_d[e].stream_pred = encode(stream_link);
        entry_d[e].stream_pred_passed = |(stream_link & (passed_vec | pass_success));
        entry_d[e].stream_pred_observed = |(stream_link & observed_now);
        entry_d[e].dbid_ord_pending = alloc_ordered;
        entry_d[e].wait_victim = victim_match & ~sf_victim_free;
        entry_d[e].wait_evict = evict_match & ~evict_free;
      end
    end
  end

  // Entries past the configured depth are held at zero. Left to entry_d, their predecessor bits
  // would follow the events of entry 0 while they are never valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      ready_q <= '0;
    end else begin
      for (int e = 0; e < TRACKER_MAX; e++) entry_q[e] <= ENTRY_EXISTS[e] ? entry_d[e] : '0;
      ready_q <= ready_d & ENTRY_EXISTS;
    end
  end

  // Request contents are payload. The lowest free entry takes the offered request whether or
  // not it is accepted, like the entry state above.
  always_ff @(posedge clk) begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (free_first[e]) info_q[e] <= alloc_req.req;
    end
  end

  // RELEASE TO RXREQ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_valid <= 1'b0;
      released_class <= '0;
    end else begin
      released_valid <= release_valid;
      if (release_valid) released_class <= info_q[release_entry].qos_class;
    end
  end

  // HELD WAYS
  logic record_valid;

  assign record_valid = pass_done_valid && !pass_done_replay
      && pass_done_kind inside {PASS_REQUEST, PASS_UNDO, PASS_PLACE};

  // An SF victim pass or a put-back pass that writes its line into the SLC keeps that way until
  // the buffer entry leaves, so that no allocation takes the way before the data is written.
  logic victim_record_valid;
  logic putback_record_valid;

  assign victim_record_valid = pass_done_valid && !pass_done_replay
      && pass_done_kind == PASS_SF_VICTIM && pass_done_slc_held_valid;
  assign putback_record_valid = pass_done_valid && !pass_done_replay
      && pass_done_kind == PASS_PUTBACK && pass_done_slc_held_valid;

  jun_pocq_held #(
      .CFG(CFG)
  ) u_held (
      .clk                 (clk),
      .rst_n               (rst_n),
      .record_valid        (record_valid),
      .record_entry        (pass_done_entry),
      .record_sf_valid     (pass_done_sf_held_valid),
      .record_sf_set       (pass_done_sf_set),
      .record_sf_way       (pass_done_sf_way),
      .record_slc_valid    (pass_done_slc_held_valid),
      .record_slc_set      (pass_done_slc_set),
      .record_slc_way      (pass_done_slc_way),
      .release_valid       (release_valid),
      .release_entry       (release_entry),
      .victim_record_valid (victim_record_valid),
      .victim_record_index (stage3_owner[$clog2(SF_VICTIM_MAX)-1:0]),
      .victim_free         (sf_victim_free),
      .putback_record_valid(putback_record_valid),
      .putback_record_index(stage3_owner[$clog2(EVICT_MAX)-1:0]),
      .putback_free        (evict_free),
      .lookup_valid        (stage1_valid),
      .lookup_sf_set       (stage1_sf_set),
      .lookup_slc_set      (stage1_slc_set),
      .sf_held_ways        (sf_held_ways),
      .slc_held_ways       (slc_held_ways)
  );

  // OUTPUTS
  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      entry_valid[e] = entry_q[e].valid;
      entry_info[e] = info_q[e];
      entry_class[e] = info_q[e].qos_class;
      dbid_ord_request[e] = entry_q[e].valid && entry_q[e].dbid_ord_pending;
      stream_pred_observed[e] = entry_q[e].valid
          && (!entry_q[e].stream_pred_valid || entry_q[e].stream_pred_observed);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [TRACKER_MAX-1:0] chained_vec;

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      chained_vec[e] = entry_q[e].valid && entry_q[e].line_pred_valid;
    end
  end

  a_alloc_has_entry :
  assert property (alloc_valid |-> |free_vec);

  a_no_phantom_entry :
  assert property ((valid_vec & ~ENTRY_EXISTS) == '0);

  a_release_live :
  assert property (release_valid |-> valid_vec[release_entry]
                   && entry_q[release_entry].phase != ENTRY_IN_PASS);

  a_one_line_tail :
  assert property ($onehot0(line_link));

  a_one_stream_tail :
  assert property ($onehot0(stream_link));

  a_chained_waits :
  assert property ((chained_vec & (passed_vec | ready_q)) == '0);

  a_request_done_in_pass :
  assert property (request_done |-> valid_vec[pass_done_entry]
                   && entry_q[pass_done_entry].phase == ENTRY_IN_PASS);

  a_request_done_at_p3 :
  assert property (request_done |-> stage3_valid && stage3_kind == PASS_REQUEST
                   && stage3_owner == DBUF_LINE_W'(pass_done_entry));

  a_block_only_on_replay :
  assert property (pass_done_valid && pass_done_blocked |-> pass_done_replay);

  a_pick_ready :
  assert property ($onehot0(request_pick) && (request_pick & ~ready_q) == '0);

  a_direct_pick_fresh :
  assert property (direct_taken |-> alloc_valid && (free_first & ready_q) == '0);

  a_victim_record_at_p3 :
  assert property (victim_record_valid |-> stage3_valid && stage3_kind == PASS_SF_VICTIM
                   && stage3_owner >= DBUF_LINE_W'(DBUF_SF_VICTIM_BASE)
                   && stage3_owner < DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + VICTIM_DEPTH));

  a_putback_record_at_p3 :
  assert property (putback_record_valid |-> stage3_valid && stage3_kind == PASS_PUTBACK
                   && stage3_owner >= DBUF_LINE_W'(DBUF_EVICT_BASE)
                   && stage3_owner < DBUF_LINE_W'(DBUF_EVICT_BASE + EVICT_DEPTH));

  a_putback_grant_requested :
  assert property (putback_grant_valid |-> putback_request[putback_grant_index]);

  a_second_after_pass :
  assert property ((second_pass_request & ~(valid_vec & passed_vec)) == '0);

  a_second_kind :
  assert property (second_pass_grant_valid
                   |-> second_pass_kind[second_pass_grant_entry] inside {PASS_UNDO, PASS_PLACE});

  a_observed_in_order :
  assert property (observed_valid |-> stream_pred_observed[observed_entry]);

  a_dbid_ord_pending :
  assert property (dbid_ord_sent_valid |-> dbid_ord_request[dbid_ord_sent_entry]);

  a_ordered_release :
  assert property (release_valid && entry_q[release_entry].ordered
                   |-> entry_q[release_entry].observed && !dbid_ord_request[release_entry]);

  // Entries appear only by allocation and leave only by release
  a_entry_by_alloc :
  assert property (1'b1 |=> (valid_vec & ~$past(valid_vec))
                            == ($past(alloc_valid) ? $past(free_first) : '0));

  a_entry_by_release :
  assert property (1'b1 |=> ($past(valid_vec) & ~valid_vec) == $past(valid_vec & releasing));

  // Same-line serialization
  // At a first-pass pick no other live entry on the line is past the hazard check.
  logic                   first_pick;
  logic [LINE_ADDR_W-1:0] first_pick_line;
  logic [TRACKER_MAX-1:0] line_past_check;

  always_comb begin
    first_pick = |request_pick || direct_taken;
    first_pick_line = direct_taken ? alloc_line : '0;
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (request_pick[e]) first_pick_line = first_pick_line | entry_line[e];
    end
    for (int e = 0; e < TRACKER_MAX; e++) begin
      line_past_check[e] = entry_q[e].valid && entry_q[e].phase != ENTRY_WAITING
          && entry_line[e] == first_pick_line && !request_pick[e];
    end
  end

  a_line_serial :
  assert property (first_pick |-> line_past_check == '0);

  // An ordered write is picked only after the pass of its stream predecessor succeeded
  logic [TRACKER_MAX-1:0] stream_pred_open;

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      stream_pred_open[e] = entry_q[e].stream_pred_valid
          && !(entry_q[entry_q[e].stream_pred].valid
               && entry_q[entry_q[e].stream_pred].phase == ENTRY_PASSED);
    end
  end

  a_stream_order :
  assert property ((request_pick & stream_pred_open) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
