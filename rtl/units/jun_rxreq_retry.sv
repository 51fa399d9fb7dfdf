// Retry bookkeeping of request ingress: the grant queue, its overflow and the credits per pair.
module jun_rxreq_retry #(
    parameter jun_pkg::jun_cfg_t CFG = jun_pkg::JUN_CFG_DEFAULT,
    parameter int unsigned QUEUE_DEPTH = 64,  // smaller only in the formal harness
    localparam int unsigned PAIRS = jun_pkg::RN_MAX * jun_pkg::QOS_CLASSES,
    localparam int unsigned PAIR_W = jun_pkg::RN_ID_W + jun_pkg::CLASS_W
) (
    input logic clk,
    input logic rst_n,

    // Retry sent to a pair
    input logic              retry_valid,
    input logic [PAIR_W-1:0] retry_pair,

    // Queue head and its grant
    output logic              head_valid,
    output logic [PAIR_W-1:0] head_pair,
    input  logic              grant,

    // Credit used by a request or returned
    input logic              consume_valid,
    input logic [PAIR_W-1:0] consume_pair,

    // Status
    output logic [jun_pkg::QOS_CLASSES-1:0] class_pending,
    output logic [               PAIRS-1:0] credit_held
);
  import jun_pkg::*;

  // SIZES
  localparam int unsigned RETRY_QUEUE_DEPTH = QUEUE_DEPTH;
  localparam int unsigned USED_PAIRS = CFG.rn_count * QOS_CLASSES;  // pairs of RNs that exist
  localparam int unsigned REFILL_W = (USED_PAIRS > 1) ? $clog2(USED_PAIRS) : 1;
  localparam int unsigned COUNT_W = ENTRY_W + 1;
  localparam int unsigned OVERFLOW_W = TXN_ID_W + 1;
  localparam int unsigned PENDING_W = RN_ID_W + TXN_ID_W + 1;
  localparam logic [COUNT_W-1:0] TRACKER_DEPTH = COUNT_W'(CFG.tracker_depth);

  typedef struct packed {
    logic [RN_ID_W-1:0] rn;
    logic [CLASS_W-1:0] qos_class;
  } pair_t;

  pair_t request_pair;
  pair_t head;

  assign request_pair = pair_t'(retry_pair);
  assign head_pair    = PAIR_W'(head);

  logic [PENDING_W-1:0] pending_retries[QOS_CLASSES];
  logic [COUNT_W-1:0] grant_credits[PAIRS];
  logic [OVERFLOW_W-1:0] overflow_count[PAIRS];
  logic [PENDING_W-1:0] overflow_total;
  logic [PAIRS-1:0] overflow_waiting;
  logic overflow_mode;

  always_comb begin
    for (int c = 0; c < QOS_CLASSES; c++) begin
      class_pending[c] = pending_retries[c] != '0;
    end
    for (int p = 0; p < PAIRS; p++) begin
      credit_held[p] = grant_credits[p] != '0;
    end
  end

  assign overflow_mode = overflow_total != '0;

  // GRANT QUEUE
  logic queue_push;
  logic queue_space;
  pair_t queue_push_pair;
  logic [$clog2(RETRY_QUEUE_DEPTH+1)-1:0] queue_count;

  // The head is registered because the grant and every per-pair credit decode start from it.
  jun_fifo_head #(
      .T    (pair_t),
      .DEPTH(RETRY_QUEUE_DEPTH)
  ) u_retry_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_space),
      .in_data  (queue_push_pair),
      .out_valid(head_valid),
      .out_ready(grant),
      .out_data (head),
      .count    (queue_count)
  );

  // Overflow retries re-enter the queue in round-robin order over pairs. Only the pairs of RNs
  // that exist can retry, because jun_rxreq refuses an unknown source before it retries.
  logic [PAIRS-1:0] refill_grant;
  logic [PAIR_W-1:0] refill_index;
  logic [USED_PAIRS-1:0] refill_grant_used;
  logic [REFILL_W-1:0] refill_index_used;
  logic refill_valid;
  logic refill;

  jun_rr_arb #(
      .N(USED_PAIRS)
  ) u_refill_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (overflow_waiting[USED_PAIRS-1:0]),
      .advance    (refill),
      .grant      (refill_grant_used),
      .grant_index(refill_index_used),
      .grant_valid(refill_valid)
  );

  always_comb begin
    refill_grant = '0;
    refill_grant[USED_PAIRS-1:0] = refill_grant_used;
    refill_index = '0;
    refill_index[REFILL_W-1:0] = refill_index_used;
  end

  // QUEUE AND OVERFLOW CONTROL
  // While any retry waits outside the queue, new retries wait there too, so none overtakes them.
  logic direct_push;
  logic to_overflow;

  assign direct_push = retry_valid && !overflow_mode && queue_space;
  assign to_overflow = retry_valid && !direct_push;
  assign refill = overflow_mode && queue_space && refill_valid;
  assign queue_push = direct_push || refill;
  assign queue_push_pair = direct_push ? request_pair : pair_t'(refill_index);

  // PENDING RETRIES PER CLASS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < QOS_CLASSES; c++) pending_retries[c] <= '0;
    end else begin
      for (int c = 0; c < QOS_CLASSES; c++) begin
        logic added;
        logic granted;
        added   = retry_valid && request_pair.qos_class == CLASS_W'(c);
        granted = grant && head.qos_class == CLASS_W'(c);
        if (added && !granted) pending_retries[c] <= pending_retries[c] + PENDING_W'(1);
        else if (granted && !added) pending_retries[c] <= pending_retries[c] - PENDING_W'(1);
      end
    end
  end

  // PER-PAIR CREDITS AND OVERFLOW
  // A refill debits its pair's overflow count one cycle late, from requeued_q, because the refill
  // grant comes from the 64-wide arbiter too late for an adder behind it. The count of a pair is
  // therefore overflow_count less requeued_q, and the waiting bits are formed from that value.
  logic [PAIRS-1:0] requeued_q;
  logic [OVERFLOW_W-1:0] overflow_left[PAIRS];
  logic [PAIRS-1:0] overflow_several;
  logic [PAIRS-1:0] overflow_one;

  always_comb begin
    for (int p = 0; p < PAIRS; p++) begin
      overflow_left[p] = overflow_count[p] - OVERFLOW_W'(requeued_q[p]);
      overflow_several[p] = requeued_q[p] ? overflow_count[p] > OVERFLOW_W'(2)
          : overflow_count[p] > OVERFLOW_W'(1);
      overflow_one[p] = requeued_q[p] ? overflow_count[p] == OVERFLOW_W'(2)
          : overflow_count[p] == OVERFLOW_W'(1);
    end
  end

  // The waiting bits are flopped beside the counts so that the refill arbiter starts from a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < PAIRS; p++) begin
        grant_credits[p] <= '0;
        overflow_count[p] <= '0;
        overflow_waiting[p] <= 1'b0;
      end
      requeued_q <= '0;
      overflow_total <= '0;
    end else begin
      for (int p = 0; p < USED_PAIRS; p++) begin
        logic granted;
        logic consumed;
        logic queued;
        logic requeued;
        granted  = grant && head == pair_t'(PAIR_W'(p));
        consumed = consume_valid && consume_pair == PAIR_W'(p);
        queued   = to_overflow && request_pair == pair_t'(PAIR_W'(p));
        requeued = refill && refill_grant[p];
        if (granted && !consumed) grant_credits[p] <= grant_credits[p] + COUNT_W'(1);
        else if (consumed && !granted) grant_credits[p] <= grant_credits[p] - COUNT_W'(1);
        if (queued || requeued_q[p]) overflow_count[p] <= overflow_left[p] + OVERFLOW_W'(queued);
        requeued_q[p] <= requeued;
        overflow_waiting[p] <= queued || overflow_several[p] || (overflow_one[p] && !requeued);
      end
      for (int p = USED_PAIRS; p < PAIRS; p++) begin
        grant_credits[p] <= '0;
        overflow_count[p] <= '0;
        overflow_waiting[p] <= 1'b0;
        requeued_q[p] <= 1'b0;
      end
      if (to_overflow && !refill) overflow_total <= overflow_total + PENDING_W'(1);
      else if (refill && !to_overflow) overflow_total <= overflow_total - PENDING_W'(1);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Grants owed per pair, counted for the checks below only
  logic [PENDING_W-1:0] owed_check[PAIRS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < PAIRS; p++) owed_check[p] <= '0;
    end else begin
      for (int p = 0; p < PAIRS; p++) begin
        owed_check[p] <= owed_check[p] + PENDING_W'(retry_valid && request_pair == pair_t'(PAIR_W'(p)))
            - PENDING_W'(grant && head == pair_t'(PAIR_W'(p)));
      end
    end
  end

  grant_owed :
  assert property (grant |-> owed_check[head] != '0)
  else $error("jun_rxreq: grant to pair %0d, which no retry is owed", head);

  for (genvar c = 0; c < QOS_CLASSES; c++) begin : gen_class_checks
    pending_no_wrap :
    assert property (retry_valid && request_pair.qos_class == CLASS_W'(c)
                     |-> pending_retries[c] != '1)
    else $error("jun_rxreq: pending retry count of class %0d wrapped", c);
  end

  head_is_pending :
  assert property (head_valid |-> class_pending[head.qos_class])
  else $error("jun_rxreq: queue head of class %0d has no pending count", head.qos_class);

  overflow_no_wrap :
  assert property (to_overflow |-> overflow_left[request_pair] != '1)
  else $error("jun_rxreq: overflow count of pair %0d wrapped", request_pair);

  credit_in_range :
  assert property (grant |-> grant_credits[head] < TRACKER_DEPTH)
  else $error("jun_rxreq: pair %0d holds more credits than entries", head);

  queue_push_has_space :
  assert property (queue_push |-> queue_space)
  else $error("jun_rxreq: retry queue push while full");

  retries_all_counted :
  assert property ((PENDING_W + 2)'(pending_retries[0]) + (PENDING_W + 2)'(pending_retries[1])
                   + (PENDING_W + 2)'(pending_retries[2]) + (PENDING_W + 2)'(pending_retries[3])
                   == (PENDING_W + 2)'(queue_count) + (PENDING_W + 2)'(overflow_total))
  else $error("jun_rxreq: pending retries do not match queue and overflow");

  overflow_total_matches :
  assert property (overflow_mode == (overflow_waiting != '0))
  else $error("jun_rxreq: overflow total disagrees with the per-pair counts");

  for (genvar p = 0; p < PAIRS; p++) begin : gen_pair_checks
    waiting_matches_count :
    assert property (overflow_waiting[p] == (overflow_left[p] != '0))
    else $error("jun_rxreq: waiting bit of pair %0d disagrees with its count", p);
  end

  // Grant distance
  // A retry that enters the queue directly, with no retry waiting outside, gets its credit
  // within RETRY_QUEUE_DEPTH grants, that one included. Grants of a pair answer its retries in
  // order, so each retry keeps the grant count of its arrival in a queue of its pair.
  longint unsigned grants_sent;
  longint unsigned retry_stamp    [PAIRS][$];
  logic            retry_direct   [PAIRS][$];
  longint unsigned grant_distance;
  logic            grant_direct;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants_sent <= 0;
      for (int p = 0; p < PAIRS; p++) begin
        retry_stamp[p].delete();
        retry_direct[p].delete();
      end
    end else begin
      if (grant) begin
        grants_sent <= grants_sent + 1;
        if (retry_stamp[head_pair].size() != 0) begin
          void'(retry_stamp[head_pair].pop_front());
          void'(retry_direct[head_pair].pop_front());
        end
      end
      if (retry_valid) begin
        retry_stamp[retry_pair].push_back(grants_sent + longint'(grant));
        retry_direct[retry_pair].push_back(direct_push);
      end
    end
  end

  always_comb begin
    grant_distance = 0;
    grant_direct   = 1'b0;
    if (head_valid && retry_stamp[head_pair].size() != 0) begin
      grant_distance = grants_sent + 1 - retry_stamp[head_pair][0];
      grant_direct   = retry_direct[head_pair][0];
    end
  end

  grant_within_queue_depth :
  assert property (grant && grant_direct |-> grant_distance <= 64'(RETRY_QUEUE_DEPTH))
  else
    $error(
        "jun_rxreq: pair %0d granted %0d grants after a retry that entered the queue",
        $sampled(
            head_pair
        ),
        $sampled(
            grant_distance
        )
    );
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
