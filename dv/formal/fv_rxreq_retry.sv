// Formal harness of the retry credits with two RNs, at the grant queue depth the job gives.
module fv_rxreq_retry (
    input logic clk,
    input logic rst_n,

    // Free stimulus, made legal below
    input logic                                         retry_offer,
    input logic [jun_pkg::RN_ID_W+jun_pkg::CLASS_W-1:0] retry_offer_pair,
    input logic                                         grant_offer,
    input logic                                         consume_offer,
    input logic [jun_pkg::RN_ID_W+jun_pkg::CLASS_W-1:0] consume_offer_pair,
    input logic [                                  2:0] followed_offer,  // a pair of RN 0 or 1
    input logic                                         watch_offer
);

  import jun_pkg::*;

  localparam jun_cfg_t CFG = fv_cfg_pkg::FV_CFG;

`ifdef FV_QUEUE_DEPTH
  localparam int unsigned QUEUE_DEPTH = `FV_QUEUE_DEPTH;
`else
  localparam int unsigned QUEUE_DEPTH = 4;
`endif
  localparam int unsigned PAIR_W = RN_ID_W + CLASS_W;
  localparam int unsigned PAIRS = RN_MAX * QOS_CLASSES;
  localparam int unsigned USED_PAIRS = CFG.rn_count * QOS_CLASSES;
  localparam int unsigned COUNT_MAX = 3 * QUEUE_DEPTH;
  localparam int unsigned COUNT_W = $clog2(COUNT_MAX + 1);

  // RESET
  logic reset_done_q;

  fv_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_done(reset_done_q)
  );

  // FOLLOWED PAIR
  // One pair, chosen freely in the reset cycle, is followed through the run. Its
  // properties then hold for every pair.
  logic [2:0] followed_q;

  always_ff @(posedge clk) begin
    if (!reset_done_q) followed_q <= followed_offer;
  end

  // DUT
  logic                   retry_valid;
  logic [     PAIR_W-1:0] retry_pair;
  logic                   head_valid;
  logic [     PAIR_W-1:0] head_pair;
  logic                   grant;
  logic                   consume_valid;
  logic [     PAIR_W-1:0] consume_pair;
  logic [QOS_CLASSES-1:0] class_pending;
  logic [      PAIRS-1:0] credit_held;

  jun_rxreq_retry #(
      .CFG        (CFG),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .retry_valid  (retry_valid),
      .retry_pair   (retry_pair),
      .head_valid   (head_valid),
      .head_pair    (head_pair),
      .grant        (grant),
      .consume_valid(consume_valid),
      .consume_pair (consume_pair),
      .class_pending(class_pending),
      .credit_held  (credit_held)
  );

  // SHADOW COUNTS
  // Written from the interface: every RetryAck owes its pair one grant, and every grant
  // gives the pair one credit until a request or PCrdReturn uses it.
  logic [COUNT_W-1:0] owed_q;  // of the followed pair
  logic [COUNT_W-1:0] held_q;
  logic [COUNT_W-1:0] total_q;  // of all pairs
  logic               retry_followed;
  logic               grant_followed;
  logic               use_followed;

  assign retry_followed = retry_valid && retry_pair == PAIR_W'(followed_q);
  assign grant_followed = grant && head_pair == PAIR_W'(followed_q);
  assign use_followed   = consume_valid && consume_pair == PAIR_W'(followed_q);

  // LEGAL STIMULUS
  // Pairs belong to RN 0 or 1, and the counts cannot wrap. A credit is used only while its
  // pair holds one, which jun_rxreq checks before it consumes.
  logic retry_room;

  assign retry_pair = retry_offer_pair;
  assign consume_pair = consume_offer_pair;
  assign retry_room = int'(retry_offer_pair) < USED_PAIRS && owed_q + held_q < COUNT_W'(COUNT_MAX);

`ifdef FV_FAIR
  // The bound is stated while no more retries are pending than the queue holds.
  assign retry_valid = retry_offer && retry_room && total_q < COUNT_W'(QUEUE_DEPTH);
`else
  // Up to three times the queue, so retries wait in the overflow
  assign retry_valid = retry_offer && retry_room && total_q < COUNT_W'(COUNT_MAX);
`endif

  // jun_rxreq grants only while an entry is free for the class, so a pair holds at most as many
  // credits as the tracker has entries
  assign grant = grant_offer && head_valid
      && (head_pair != PAIR_W'(followed_q) || held_q < COUNT_W'(CFG.tracker_depth));
  assign consume_valid = consume_offer && int'(consume_offer_pair) < USED_PAIRS
      && credit_held[consume_offer_pair];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q  <= '0;
      held_q  <= '0;
      total_q <= '0;
    end else begin
      owed_q  <= owed_q + COUNT_W'(retry_followed) - COUNT_W'(grant_followed);
      held_q  <= held_q + COUNT_W'(grant_followed) - COUNT_W'(use_followed);
      total_q <= total_q + COUNT_W'(retry_valid) - COUNT_W'(grant);
    end
  end

  // WATCHED RETRY
  // One RetryAck of the followed pair, picked freely, is followed to its grant. Grants of a
  // pair come in RetryAck order, so it is the grant of its pair after those still owed
  // when it came.
  logic               watch_q;
  logic [COUNT_W-1:0] watch_ahead_q;
  logic [COUNT_W-1:0] watch_grants_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q        <= 1'b0;
      watch_ahead_q  <= '0;
      watch_grants_q <= '0;
    end else if (!watch_q) begin
      watch_q        <= watch_offer && retry_followed;
      watch_ahead_q  <= owed_q - COUNT_W'(grant_followed);
      watch_grants_q <= '0;
    end else if (grant) begin
      if (grant_followed && watch_ahead_q == '0) watch_q <= 1'b0;
      if (grant_followed) watch_ahead_q <= watch_ahead_q - 1'b1;
      if (watch_grants_q != '1) watch_grants_q <= watch_grants_q + 1'b1;
    end
  end

  // INDUCTION HELPERS
  // Pairs in the grant queue and in the overflow, counted per class and for the followed pair,
  // against the unit's pending counts and the shadow counts
  localparam int unsigned TAIL_DEPTH = QUEUE_DEPTH - 1;
  localparam int unsigned POINTER_W = $clog2(TAIL_DEPTH);
  localparam int unsigned OFFSET_W = POINTER_W + 1;
  localparam int unsigned WIDE_W = 16;  // wide enough that no sum wraps

  // Place behind the head of tail slot `slot`, counted from the read pointer
  function automatic logic [OFFSET_W-1:0] slot_offset(input logic [POINTER_W-1:0] slot,
                                                      input logic [POINTER_W-1:0] read);
    return (slot >= read) ? OFFSET_W'(slot - read)
        : OFFSET_W'(slot) + OFFSET_W'(TAIL_DEPTH) - OFFSET_W'(read);
  endfunction

  logic [OFFSET_W-1:0] tail_count;
  logic [POINTER_W-1:0] tail_read;

  assign tail_count = OFFSET_W'(u_dut.u_retry_queue.u_tail.count_q);
  assign tail_read = u_dut.u_retry_queue.u_tail.read_pointer_q;

  logic [QOS_CLASSES-1:0][WIDE_W-1:0] queued;
  logic [WIDE_W-1:0] queued_followed;
  logic [WIDE_W-1:0] overflow_sum;
  logic [WIDE_W-1:0] pending_sum;
  logic queued_pairs_known;
  logic [PAIRS-1:0] overflow_sane;
  logic [QOS_CLASSES-1:0] pending_match;
  logic [OFFSET_W-1:0] tail_write_expected;

  always_comb begin
    tail_write_expected = OFFSET_W'(tail_read) + tail_count;
    if (tail_write_expected >= OFFSET_W'(TAIL_DEPTH)) tail_write_expected -= OFFSET_W'(TAIL_DEPTH);
    queued = '0;
    queued_followed = '0;
    queued_pairs_known = 1'b1;
    if (u_dut.u_retry_queue.head_valid_q) begin
      queued[u_dut.u_retry_queue.head_q.qos_class] += WIDE_W'(1);
      queued_followed += WIDE_W'(PAIR_W'(u_dut.u_retry_queue.head_q) == PAIR_W'(followed_q));
      if (PAIR_W'(u_dut.u_retry_queue.head_q) >= PAIR_W'(USED_PAIRS)) queued_pairs_known = 1'b0;
    end
    for (int i = 0; i < TAIL_DEPTH; i++) begin
      if (slot_offset(POINTER_W'(i), tail_read) < tail_count) begin
        queued[u_dut.u_retry_queue.u_tail.storage[i].qos_class] += WIDE_W'(1);
        queued_followed += WIDE_W'(PAIR_W'(u_dut.u_retry_queue.u_tail.storage[i]) == PAIR_W'(followed_q));
        if (PAIR_W'(u_dut.u_retry_queue.u_tail.storage[i]) >= PAIR_W'(USED_PAIRS)) begin
          queued_pairs_known = 1'b0;
        end
      end
    end
    overflow_sum = '0;
    for (int p = 0; p < PAIRS; p++) begin
      queued[p%QOS_CLASSES] += WIDE_W'(u_dut.overflow_left[p]);
      overflow_sum += WIDE_W'(u_dut.overflow_left[p]);
      overflow_sane[p] = u_dut.overflow_waiting[p] == (u_dut.overflow_left[p] != '0)
          && (!u_dut.requeued_q[p] || u_dut.overflow_count[p] != '0)
          && (p < USED_PAIRS || (u_dut.overflow_count[p] == '0 && !u_dut.requeued_q[p]
                                 && u_dut.grant_credits[p] == '0));
    end
    queued_followed += WIDE_W'(u_dut.overflow_left[followed_q]);
    pending_sum = '0;
    for (int c = 0; c < QOS_CLASSES; c++) begin
      pending_match[c] = WIDE_W'(u_dut.pending_retries[c]) == queued[c];
      pending_sum += WIDE_W'(u_dut.pending_retries[c]);
    end
  end

`ifdef FV_FAIR
  // PLACE OF THE WATCHED RETRY
  // With the overflow unused a RetryAck enters the queue at its back, and every grant moves it
  // one place forward. Place 0 is the head register, and place p of the tail is the slot p - 1
  // behind the read pointer.
  logic [OFFSET_W-1:0] watch_place_q;

`ifdef FV_PLACE
  // The watched RetryAck's own queue entry is followed until the grant that takes it from the
  // head. Grants of a pair answer its RetryAcks in order because the queue keeps push order.
  logic entry_watch_q;
  logic [COUNT_W-1:0] entry_grants_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_watch_q  <= 1'b0;
      entry_grants_q <= '0;
      watch_place_q  <= '0;
    end else if (!entry_watch_q) begin
      entry_watch_q  <= watch_offer && retry_followed;
      entry_grants_q <= '0;
      watch_place_q  <= OFFSET_W'(u_dut.queue_count) - OFFSET_W'(grant);
    end else if (grant) begin
      if (watch_place_q == '0) entry_watch_q <= 1'b0;
      if (entry_grants_q != '1) entry_grants_q <= entry_grants_q + 1'b1;
      watch_place_q <= watch_place_q - 1'b1;
    end
  end
`else
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_place_q <= '0;
    end else if (!watch_q) begin
      watch_place_q <= OFFSET_W'(u_dut.queue_count) - OFFSET_W'(grant);
    end else if (grant) begin
      watch_place_q <= watch_place_q - 1'b1;
    end
  end
`endif

  // Followed-pair retries in the queue and ahead of the watched one, and the pair at its place
  logic [WIDE_W-1:0] followed_queued;
  logic [WIDE_W-1:0] followed_ahead;
  logic              watch_at_place;

  always_comb begin
    followed_queued = WIDE_W'(u_dut.u_retry_queue.head_valid_q
                              && PAIR_W'(u_dut.u_retry_queue.head_q) == PAIR_W'(followed_q));
    followed_ahead = WIDE_W'(u_dut.u_retry_queue.head_valid_q && watch_place_q != '0
                             && PAIR_W'(u_dut.u_retry_queue.head_q) == PAIR_W'(followed_q));
    watch_at_place = watch_place_q == '0 && u_dut.u_retry_queue.head_valid_q
        && PAIR_W'(u_dut.u_retry_queue.head_q) == PAIR_W'(followed_q);
    for (int i = 0; i < TAIL_DEPTH; i++) begin
      logic [OFFSET_W-1:0] place;
      logic                followed;
      place = slot_offset(POINTER_W'(i), tail_read) + 1'b1;
      followed = PAIR_W'(u_dut.u_retry_queue.u_tail.storage[i]) == PAIR_W'(followed_q);
      if (place <= tail_count && followed) followed_queued += WIDE_W'(1);
      if (place <= tail_count && place < watch_place_q && followed) followed_ahead += WIDE_W'(1);
      if (place == watch_place_q && place <= tail_count && followed) watch_at_place = 1'b1;
    end
  end
`endif

  // PROPERTIES
  always_comb begin
    h_start : assert (reset_done_q || !rst_n);
    if (reset_done_q && rst_n) begin
`ifdef FV_FAIR
      // Only the queue is followed here, the overflow staying empty. The credit properties
      // are proved with the overflow in use by the job without FV_FAIR.
      h_queue : assert (tail_count <= OFFSET_W'(TAIL_DEPTH) && tail_read < POINTER_W'(TAIL_DEPTH)
                        && OFFSET_W'(u_dut.u_retry_queue.u_tail.write_pointer_q) == tail_write_expected
                        && (tail_count == '0 || u_dut.u_retry_queue.head_valid_q));
      h_no_overflow : assert (u_dut.overflow_total == '0 && total_q <= COUNT_W'(QUEUE_DEPTH)
                              && WIDE_W'(u_dut.queue_count) == WIDE_W'(total_q));
      // With the overflow unused, every owed grant waits in the queue
      a_head_when_owed : assert (head_valid == (total_q != '0));

`ifdef FV_PLACE
      // The watched RetryAck's entry is granted within QUEUE_DEPTH grants, that one included,
      // and that grant goes to its pair
      a_entry_within_depth : assert (!entry_watch_q || int'(entry_grants_q) < QUEUE_DEPTH);
      a_entry_granted_to_pair : assert (!(entry_watch_q && watch_place_q == '0 && grant)
                                        || grant_followed);
      h_entry : assert (!entry_watch_q || (watch_at_place
                                           && WIDE_W'(entry_grants_q) + WIDE_W'(watch_place_q)
                                              < WIDE_W'(QUEUE_DEPTH)));
`else
      h_followed : assert (followed_queued == WIDE_W'(owed_q));

      // The watched retry gets its credit within QUEUE_DEPTH grants, that one included
      a_grant_within_depth : assert (!watch_q || int'(watch_grants_q) < QUEUE_DEPTH);
      h_watch : assert (!watch_q || (watch_at_place && followed_ahead == WIDE_W'(watch_ahead_q)
                                     && WIDE_W'(watch_grants_q) + WIDE_W'(watch_place_q)
                                        < WIDE_W'(QUEUE_DEPTH)));
      a_watch_ahead_owed : assert (!watch_q || watch_ahead_q < owed_q);
`endif
`else
      h_queue : assert (queued_pairs_known && tail_count <= OFFSET_W'(TAIL_DEPTH)
                        && tail_read < POINTER_W'(TAIL_DEPTH)
                        && OFFSET_W'(u_dut.u_retry_queue.u_tail.write_pointer_q) == tail_write_expected
                        && (u_dut.u_retry_queue.u_tail.count_q == '0
                            || u_dut.u_retry_queue.head_valid_q));
      h_pending : assert (pending_match == '1 && overflow_sane == '1
                          && WIDE_W'(u_dut.overflow_total) == overflow_sum
                          && pending_sum == WIDE_W'(total_q) && total_q <= COUNT_W'(COUNT_MAX));
      h_followed : assert (queued_followed == WIDE_W'(owed_q)
                           && WIDE_W'(owed_q) + WIDE_W'(held_q) <= WIDE_W'(COUNT_MAX)
                           && held_q <= COUNT_W'(CFG.tracker_depth)
                           && WIDE_W'(u_dut.grant_credits[followed_q]) == WIDE_W'(held_q));
      // Nothing is granted that no RetryAck owes, so no credit goes out twice
      a_head_owed : assert (!head_valid || int'(head_pair) < USED_PAIRS);
      a_followed_owed : assert (!(head_valid && head_pair == PAIR_W'(followed_q)) || owed_q != '0);

      // A pending retry is never lost from its class
      a_class_pending : assert (owed_q == '0 || class_pending[followed_q[CLASS_W-1:0]]);
      a_none_pending : assert (total_q != '0 || class_pending == '0);

      // Credits held follow grants and uses
      a_credit_held : assert (credit_held[followed_q] == (held_q != '0));
      a_no_stray_credit : assert (credit_held[PAIRS-1:USED_PAIRS] == '0);
`endif
    end
  end

endmodule
