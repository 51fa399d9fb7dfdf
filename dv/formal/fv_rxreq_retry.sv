// Formal harness of the retry credits with a four-pair grant queue and two RNs.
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

  localparam jun_cfg_t CFG = '{
      rn_count: 2,
      tracker_depth: 8,
      sf_sets: 64,
      sf_ways: 2,
      sf_banks: 2,
      sf_victim_depth: 1,
      slc_sets: 4,
      slc_ways: 2,
      slc_tag_banks: 2,
      slc_data_banks: 1,
      evict_depth: 1,
      sn_slots: 4,
      link_depth: 2,
      excl_entries: 2,
      error_records: 2,
      hn_node_id: 32,
      sn_node_id: 48,
      init_sets: 1
  };

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned PAIR_W = RN_ID_W + CLASS_W;
  localparam int unsigned PAIRS = RN_MAX * QOS_CLASSES;
  localparam int unsigned USED_PAIRS = CFG.rn_count * QOS_CLASSES;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned COUNT_MAX = 12;

  // RESET
  // Reset is held in the first cycle and never again.
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) reset_done_q <= 1'b1;

  always_comb begin
    if (!reset_done_q)
      assume (!rst_n);
      else assume (rst_n);
  end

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

  assign grant = grant_offer && head_valid;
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
  localparam int unsigned WIDE_W = 24;  // wide enough that no sum wraps

  function automatic logic [2:0] slot_offset(input logic [1:0] slot, input logic [1:0] read);
    return (slot >= read) ? 3'(slot - read) : 3'(slot) + 3'(TAIL_DEPTH) - 3'(read);
  endfunction

  logic [QOS_CLASSES-1:0][WIDE_W-1:0] queued;
  logic [WIDE_W-1:0] queued_followed;
  logic [WIDE_W-1:0] overflow_sum;
  logic [WIDE_W-1:0] pending_sum;
  logic queued_pairs_known;
  logic [PAIRS-1:0] overflow_sane;
  logic [QOS_CLASSES-1:0] pending_match;
  logic [2:0] tail_write_expected;

  always_comb begin
    tail_write_expected = 3'(u_dut.u_retry_queue.u_tail.read_pointer_q)
        + 3'(u_dut.u_retry_queue.u_tail.count_q);
    if (tail_write_expected >= 3'(TAIL_DEPTH)) tail_write_expected -= 3'(TAIL_DEPTH);
    queued = '0;
    queued_followed = '0;
    queued_pairs_known = 1'b1;
    if (u_dut.u_retry_queue.head_valid_q) begin
      queued[u_dut.u_retry_queue.head_q.qos_class] += WIDE_W'(1);
      queued_followed += WIDE_W'(PAIR_W'(u_dut.u_retry_queue.head_q) == PAIR_W'(followed_q));
      if (PAIR_W'(u_dut.u_retry_queue.head_q) >= PAIR_W'(USED_PAIRS)) queued_pairs_known = 1'b0;
    end
    for (int i = 0; i < TAIL_DEPTH; i++) begin
      if (slot_offset(2'(i), u_dut.u_retry_queue.u_tail.read_pointer_q)
          < 3'(u_dut.u_retry_queue.u_tail.count_q)) begin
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
  // Place of the watched retry in the queue: the followed pair's entry with watch_ahead_q of
  // its own ahead of it
  logic [QUEUE_DEPTH-1:0] slot_valid;
  logic [QUEUE_DEPTH-1:0][PAIR_W-1:0] slot_pair;
  logic [COUNT_W-1:0] watch_place;
  logic watch_found;

  always_comb begin
    logic [COUNT_W-1:0] seen;
    slot_valid = '0;
    slot_pair = '0;
    slot_valid[0] = u_dut.u_retry_queue.head_valid_q;
    slot_pair[0] = PAIR_W'(u_dut.u_retry_queue.head_q);
    for (int j = 1; j < QUEUE_DEPTH; j++) begin
      for (int i = 0; i < TAIL_DEPTH; i++) begin
        if (slot_offset(2'(i), u_dut.u_retry_queue.u_tail.read_pointer_q) == 3'(j - 1)) begin
          slot_valid[j] = 3'(j - 1) < 3'(u_dut.u_retry_queue.u_tail.count_q);
          slot_pair[j] = PAIR_W'(u_dut.u_retry_queue.u_tail.storage[i]);
        end
      end
    end
    seen = '0;
    watch_place = '0;
    watch_found = 1'b0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (slot_valid[j] && slot_pair[j] == PAIR_W'(followed_q)) begin
        if (!watch_found && seen == watch_ahead_q) begin
          watch_found = 1'b1;
          watch_place = COUNT_W'(j);
        end
        seen = seen + 1'b1;
      end
    end
  end
`endif

  // PROPERTIES
  always_comb begin
    h_start : assert (reset_done_q || !rst_n);
    if (reset_done_q && rst_n) begin
      h_queue : assert (queued_pairs_known && u_dut.u_retry_queue.u_tail.count_q <= 2'(TAIL_DEPTH)
                        && u_dut.u_retry_queue.u_tail.read_pointer_q < 2'(TAIL_DEPTH)
                        && 3'(u_dut.u_retry_queue.u_tail.write_pointer_q) == tail_write_expected
                        && (u_dut.u_retry_queue.u_tail.count_q == '0
                            || u_dut.u_retry_queue.head_valid_q));
      h_pending : assert (pending_match == '1 && overflow_sane == '1
                          && WIDE_W'(u_dut.overflow_total) == overflow_sum
                          && pending_sum == WIDE_W'(total_q) && total_q <= COUNT_W'(COUNT_MAX));
      h_followed : assert (queued_followed == WIDE_W'(owed_q)
                           && WIDE_W'(owed_q) + WIDE_W'(held_q) <= WIDE_W'(COUNT_MAX)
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
`ifdef FV_FAIR
      // With the overflow unused, every owed grant waits in the queue
      a_head_when_owed : assert (head_valid == (total_q != '0));

      // The watched retry gets its credit within QUEUE_DEPTH grants, that one included
      a_grant_within_depth : assert (!watch_q || int'(watch_grants_q) < QUEUE_DEPTH);
      h_no_overflow : assert (overflow_sum == '0 && u_dut.overflow_total == '0);
      h_watch : assert (!watch_q || (watch_found
                                     && WIDE_W'(watch_grants_q) + WIDE_W'(watch_place)
                                        < WIDE_W'(QUEUE_DEPTH)));
      a_watch_ahead_owed : assert (!watch_q || watch_ahead_q < owed_q);
`endif
    end
  end

endmodule
