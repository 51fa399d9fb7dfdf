// Formal harness of the SLC eviction queue, for the wait of one entry on its reads and writes.
module fv_slc_evict (
    input logic clk,
    input logic rst_n,

    // Free stimulus, made legal below
    input logic                        push_offer,
    input logic [                 3:0] push_line_offer,
    input logic [                 1:0] push_way_offer,
    input logic                        read_ready,
    input logic                        read_done_offer,
    input logic [                 2:0] read_done_index_offer,
    input logic                        write_ready,
    input logic                        write_done_offer,
    input logic [                 2:0] write_done_index_offer,
    input logic                        write_done_error,
    input logic                        grant_offer,
    input logic [                 2:0] grant_index_offer,
    input logic                        outcome_offer,
    input logic [                 2:0] outcome_index_offer,
    input logic                        outcome_written,
    input logic                        outcome_dropped,
    input logic [                 1:0] outcome_way,
    input logic                        store_done_offer,
    input logic [                 2:0] store_done_index_offer,
    input logic                        owner_offer,
    input logic [                 5:0] owner_buffer_line_offer,
    input logic [                 3:0] owner_line_offer,
    input logic                        owner_write_done,
    input logic [                 2:0] watched_offer,
    input logic [                 2:0] read_take_offer,
    input logic [                 2:0] read_offer,
    input logic [                 2:0] write_take_offer,
    input logic [                 2:0] answer_offer
);

  import jun_pkg::*;

  // The eviction queue of the default build, in an SLC of 4 sets
  localparam jun_cfg_t CFG = fv_cfg_pkg::fv_cfg_buffers(8, 8);

  localparam int unsigned N = CFG.evict_depth;
  localparam int unsigned INDEX_W = $clog2(EVICT_MAX);
  localparam int unsigned COUNT_W = $clog2(EVICT_MAX + 1);
  localparam int unsigned TIME_W = 10;

  // Entry states of jun_slc_tag_evict
  localparam logic [3:0] READ = 4'd1;
  localparam logic [3:0] READ_WAIT = 4'd2;
  localparam logic [3:0] WRITE = 4'd3;
  localparam logic [3:0] WRITE_WAIT = 4'd4;
  localparam logic [3:0] PUTBACK = 4'd5;
  localparam logic [3:0] PUTBACK_PASS = 4'd6;
  localparam logic [3:0] PUTBACK_STORE = 4'd7;
  localparam logic [3:0] PUTBACK_WAIT = 4'd8;

  // RESET
  logic reset_done_q;

  fv_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_done(reset_done_q)
  );

  // DUT
  logic [  COUNT_W-1:0]                  count;
  logic                                  full;
  logic                                  nearly_full;
  logic [        N-1:0]                  entry_valid;
  logic [        N-1:0][LINE_ADDR_W-1:0] entry_line;
  logic [        N-1:0][  SLC_SET_W-1:0] entry_set;
  logic [        N-1:0][  SLC_WAY_W-1:0] entry_way;
  logic [        N-1:0]                  entry_unread;
  logic [        N-1:0]                  free;
  logic                                  match;
  logic [  INDEX_W-1:0]                  match_index;
  logic                                  read_valid;
  logic [SLC_SET_W-1:0]                  read_set;
  logic [SLC_WAY_W-1:0]                  read_way;
  logic [DBUF_LINE_W-1:0]                read_buffer_line;
  logic                                  write_valid;
  logic [  INDEX_W-1:0]                  write_index;
  logic [LINE_ADDR_W-1:0]                write_line;
  logic                                  write_reissue;
  logic [        N-1:0]                  putback_request;
  logic                                  read_putback;
  logic [        N-1:0]                  entry_owner;
  logic                                  owner_storing;
  logic                                  owner_done;
  logic                                  owner_valid;
  logic [DBUF_LINE_W-1:0]                owner_buffer_line;
  logic [LINE_ADDR_W-1:0]                owner_line;

  jun_slc_tag_evict #(
      .CFG(CFG)
  ) u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .push_valid                    (push_offer),
      .push_line                     (LINE_ADDR_W'(push_line_offer)),
      .push_set                      (SLC_SET_W'(push_line_offer[1:0])),
      .push_way                      (SLC_WAY_W'(push_way_offer)),
      .count                         (count),
      .full                          (full),
      .nearly_full                   (nearly_full),
      .entry_valid                   (entry_valid),
      .entry_line                    (entry_line),
      .entry_set                     (entry_set),
      .entry_way                     (entry_way),
      .entry_unread                  (entry_unread),
      .free                          (free),
      .compare_valid                 (1'b0),
      .compare_line                  ('0),
      .match                         (match),
      .match_index                   (match_index),
      .read_valid                    (read_valid),
      .read_ready                    (read_ready),
      .read_set                      (read_set),
      .read_way                      (read_way),
      .read_buffer_line              (read_buffer_line),
      .read_done_valid               (read_done_offer),
      .read_done_buffer_line         (DBUF_LINE_W'(DBUF_EVICT_BASE)
                                      + DBUF_LINE_W'(read_done_index_offer)),
      .write_valid                   (write_valid),
      .write_ready                   (write_ready),
      .write_index                   (write_index),
      .write_line                    (write_line),
      .write_reissue                 (write_reissue),
      .write_done_valid              (write_done_offer),
      .write_done_index              (write_done_index_offer),
      .write_done_error              (write_done_error),
      .putback_request               (putback_request),
      .putback_grant_valid           (grant_offer),
      .putback_grant_index           (grant_index_offer),
      .putback_done_valid            (outcome_offer),
      .putback_done_index            (outcome_index_offer),
      .putback_done_written          (outcome_written),
      .putback_done_dropped          (outcome_dropped),
      .putback_done_way              (SLC_WAY_W'(outcome_way)),
      .read_putback                  (read_putback),
      .putback_write_done_valid      (store_done_offer),
      .putback_write_done_buffer_line(DBUF_LINE_W'(DBUF_EVICT_BASE)
                                      + DBUF_LINE_W'(store_done_index_offer)),
      .owner_valid                   (owner_valid),
      .owner_buffer_line             (owner_buffer_line),
      .owner_line                    (owner_line),
      .entry_owner                   (entry_owner),
      .owner_storing                 (owner_storing),
      .owner_write_done              (owner_write_done),
      .owner_done                    (owner_done)
  );

  // LEGAL NEIGHBOURS
  // A pass pushes a dirty victim only while two entries are free, or one for the victim of a
  // put-back pass that writes its way, and never a line the queue holds. The line of a push is in
  // its set. The data unit completes only a read or cache write it took, the subordinate answers
  // only a write it took, the pick grants only a requesting entry and the put-back pass ends only
  // a pass it was given, written or dropped or neither. An owner (tracker entry or SF victim
  // buffer line) holds its put-back request and its line until it is answered, then drops it for
  // a cycle, and its cache write completes only while it stores.
  logic [INDEX_W-1:0] read_index;
  logic               read_take;
  logic               write_take;
  logic [      N-1:0] reading_q;  // eviction read taken, not done
  logic [      N-1:0] writing_q;  // downstream write taken, not answered
  logic [      N-1:0] passing_q;  // put-back pass granted, no outcome yet
  logic [      N-1:0] storing_q;  // put-back cache write of a victim taken, not done
  logic               owner_q;
  logic [DBUF_LINE_W-1:0] owner_buffer_line_q;
  logic [LINE_ADDR_W-1:0] owner_line_q;
  logic               push_line_held;
  logic               owner_line_held;

  assign read_index = INDEX_W'(u_dut.read_index);
  assign read_take = read_valid && read_ready;
  assign write_take = write_valid && write_ready;
  assign owner_valid = owner_q;
  assign owner_buffer_line = owner_buffer_line_q;
  assign owner_line = owner_line_q;

  always_comb begin
    push_line_held  = 1'b0;
    owner_line_held = 1'b0;
    for (int k = 0; k < N; k++) begin
      if (entry_valid[k] && entry_line[k] == LINE_ADDR_W'(push_line_offer)) push_line_held = 1'b1;
      if (entry_valid[k] && entry_line[k] == LINE_ADDR_W'(owner_line_offer)) begin
        owner_line_held = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= '0;
      writing_q <= '0;
      passing_q <= '0;
      storing_q <= '0;
      owner_q   <= 1'b0;
    end else begin
      for (int k = 0; k < N; k++) begin
        if (read_take && read_index == INDEX_W'(k) && !read_putback) reading_q[k] <= 1'b1;
        if (read_done_offer && read_done_index_offer == 3'(k)) reading_q[k] <= 1'b0;
        if (write_take && write_index == INDEX_W'(k)) writing_q[k] <= 1'b1;
        if (write_done_offer && write_done_index_offer == 3'(k)) writing_q[k] <= 1'b0;
        if (grant_offer && grant_index_offer == 3'(k)) passing_q[k] <= 1'b1;
        if (outcome_offer && outcome_index_offer == 3'(k)) passing_q[k] <= 1'b0;
        if (read_take && read_index == INDEX_W'(k) && read_putback && !entry_owner[k]) begin
          storing_q[k] <= 1'b1;
        end
        if (store_done_offer && store_done_index_offer == 3'(k)) storing_q[k] <= 1'b0;
      end
      if (!owner_q) owner_q <= owner_offer;
      else if (owner_done) owner_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!owner_q) begin
      owner_buffer_line_q <= DBUF_LINE_W'(owner_buffer_line_offer);
      owner_line_q        <= LINE_ADDR_W'(owner_line_offer);
    end
  end

  always_comb begin
    if (reset_done_q) begin
      m_push : assume (!push_offer || (!push_line_held && !full && (!nearly_full
                                       || (outcome_offer && outcome_written))));
      m_owner : assume (!(owner_offer && !owner_q) || (!owner_line_held
                                                        && int'(owner_buffer_line_offer)
                                                        < TRACKER_MAX + SF_VICTIM_MAX));
      m_read_done : assume (!read_done_offer || (int'(read_done_index_offer) < N
                                                 && reading_q[read_done_index_offer]));
      m_write_done : assume (!write_done_offer || (int'(write_done_index_offer) < N
                                                   && writing_q[write_done_index_offer]));
      m_grant : assume (!grant_offer || (int'(grant_index_offer) < N
                                         && putback_request[grant_index_offer]));
      m_outcome : assume (!outcome_offer || (int'(outcome_index_offer) < N
                                             && passing_q[outcome_index_offer]
                                             && !(outcome_written && outcome_dropped)));
      m_store_done : assume (!store_done_offer || (int'(store_done_index_offer) < N
                                                   && storing_q[store_done_index_offer]));
      m_owner_write_done : assume (!owner_write_done || owner_storing);
    end
  end

  // WAIT BOUNDS OF THE NEIGHBOURS
  // Each bound is chosen freely from 1 to 8 cycles in the reset cycle and held. The data unit
  // takes an offered read in its READ_TAKE-th cycle at the latest and completes the watched
  // entry's eviction read within READ cycles of the take. The subordinate requester takes an
  // offered write in its WRITE_TAKE-th cycle at the latest, and the SN answers the watched
  // entry's write, with or without an error, within ANSWER cycles of the take.
  logic [2:0] watched_q;
  logic [3:0] read_take_limit_q;
  logic [3:0] read_limit_q;
  logic [3:0] write_take_limit_q;
  logic [3:0] answer_limit_q;

  always_ff @(posedge clk) begin
    if (!reset_done_q) begin
      watched_q          <= watched_offer;
      read_take_limit_q  <= 4'(read_take_offer) + 1'b1;
      read_limit_q       <= 4'(read_offer) + 1'b1;
      write_take_limit_q <= 4'(write_take_offer) + 1'b1;
      answer_limit_q     <= 4'(answer_offer) + 1'b1;
    end
  end

  logic       watched_read_done;
  logic       watched_answered;
  logic [3:0] read_offer_time_q;  // cycles the present offers have waited
  logic [3:0] write_offer_time_q;
  logic [3:0] read_time_q;
  logic [3:0] answer_time_q;

  assign watched_read_done = read_done_offer && read_done_index_offer == watched_q;
  assign watched_answered = write_done_offer && write_done_index_offer == watched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_offer_time_q  <= '0;
      write_offer_time_q <= '0;
      read_time_q        <= '0;
      answer_time_q      <= '0;
    end else begin
      read_offer_time_q  <= (read_valid && !read_ready) ? read_offer_time_q + 1'b1 : '0;
      write_offer_time_q <= (write_valid && !write_ready) ? write_offer_time_q + 1'b1 : '0;
      read_time_q <= (reading_q[watched_q] && !watched_read_done) ? read_time_q + 1'b1 : '0;
      answer_time_q <= (writing_q[watched_q] && !watched_answered) ? answer_time_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (reset_done_q) begin
      m_read_take : assume (!read_valid || read_ready
                            || read_offer_time_q + 1'b1 < read_take_limit_q);
      m_write_take : assume (!write_valid || write_ready
                             || write_offer_time_q + 1'b1 < write_take_limit_q);
      m_read : assume (!reading_q[watched_q] || watched_read_done
                       || read_time_q + 1'b1 < read_limit_q);
      m_answer : assume (!writing_q[watched_q] || watched_answered
                         || answer_time_q + 1'b1 < answer_limit_q);
    end
  end

  // WATCHED ENTRY
  // The wait counts the cycles in which the entry was valid before this one. It covers the
  // eviction read and the downstream write, sent once more after a failure, and ends when the
  // entry leaves or, after a second failure, asks for its put-back pass.
  logic [3:0]        state;
  logic              watched_downstream;
  logic              failed_q;  // the first write failed
  logic [TIME_W-1:0] age_q;
  logic [TIME_W-1:0] write_budget;
  logic [TIME_W-1:0] bound;

  assign state = u_dut.state_q[watched_q];
  assign watched_downstream = state inside {READ, READ_WAIT, WRITE, WRITE_WAIT};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q    <= '0;
      failed_q <= 1'b0;
    end else if (!watched_downstream) begin
      age_q    <= '0;
      failed_q <= 1'b0;
    end else begin
      age_q    <= age_q + 1'b1;
      failed_q <= failed_q || (watched_answered && write_done_error);
    end
  end

  // N turns of the read offer and the read, then one write or two: N turns of the write offer,
  // the cycle that loads it and the answer. A read done and a failed write can make two
  // candidates of the write offer in one cycle, and the one ahead may be loaded first.
  assign write_budget = TIME_W'(N) * TIME_W'(write_take_limit_q) + 1'b1 + TIME_W'(answer_limit_q);
  assign bound = TIME_W'(N) * TIME_W'(read_take_limit_q) + TIME_W'(read_limit_q)
      + (failed_q ? 2'd2 : 2'd1) * write_budget;

  // INDUCTION HELPERS
  // Each offer register holds one entry of a state it offers, and its round robin points past
  // it. With no offer made at most one entry is a candidate, the one pushed or moved last cycle.
  // The harness's waiting entries are those in the wait states. While the watched entry waits
  // for an offer, the cycles spent, the rest of the present offer and one offer for each
  // position ahead of it in the round robin, its own included, fit its budget, and in every
  // later state the cycles spent and the rest of that state's bound fit too.
  logic [N-1:0][3:0] states;
  logic [N-1:0]      read_pointer;
  logic [N-1:0]      write_pointer;
  logic              read_offer_q;
  logic              write_offer_q;
  logic [INDEX_W-1:0] read_offer_index;
  logic [INDEX_W-1:0] write_index_q;
  logic [N-1:0]      below_watched;
  logic [N-1:0]      read_ahead;
  logic [N-1:0]      write_ahead;
  logic [3:0]        read_ahead_count;
  logic [3:0]        write_ahead_count;
  logic [3:0]        read_count;
  logic [TIME_W-1:0] read_rest;
  logic [TIME_W-1:0] write_rest;
  logic [TIME_W-1:0] need;
  logic              states_sane;

  for (genvar k = 0; k < N; k++) begin : gen_state
    assign states[k] = u_dut.state_q[k];
  end

  assign read_pointer = u_dut.u_read_offer.u_arb.after_last_q;
  assign write_pointer = u_dut.u_write_offer.u_arb.after_last_q;
  assign read_offer_q = u_dut.u_read_offer.offer_q;
  assign write_offer_q = u_dut.u_write_offer.offer_q;
  assign read_offer_index = INDEX_W'(u_dut.u_read_offer.index_q);
  assign write_index_q = INDEX_W'(u_dut.u_write_offer.index_q);
  assign below_watched = (N'(1) << watched_q) - 1'b1;
  assign read_ahead = read_pointer[watched_q] ? (read_pointer & below_watched)
      : (read_pointer | below_watched);
  assign write_ahead = write_pointer[watched_q] ? (write_pointer & below_watched)
      : (write_pointer | below_watched);
  assign read_rest = read_offer_q ? TIME_W'(read_take_limit_q) - TIME_W'(read_offer_time_q)
      : TIME_W'(1);
  assign write_rest = write_offer_q ? TIME_W'(write_take_limit_q) - TIME_W'(write_offer_time_q)
      : TIME_W'(1);

  always_comb begin
    read_ahead_count  = '0;
    write_ahead_count = '0;
    read_count        = '0;
    for (int k = 0; k < N; k++) begin
      read_ahead_count += 4'(read_ahead[k]);
      write_ahead_count += 4'(write_ahead[k]);
      read_count += 4'(states[k] == READ);
    end
  end

  always_comb begin
    states_sane = ((~read_pointer) & ((~read_pointer) + 1'b1)) == '0
        && ((~write_pointer) & ((~write_pointer) + 1'b1)) == '0
        && (!read_offer_q || (states[read_offer_index] inside {READ, PUTBACK_STORE}
                              && read_pointer == N'({(N + 1) {1'b1}} << (4'(read_offer_index)
                                                                         + 1'b1))))
        && (!write_offer_q || (states[write_index_q] == WRITE
                               && write_pointer == N'({(N + 1) {1'b1}} << (4'(write_index_q)
                                                                           + 1'b1))))
        && (read_offer_q || (read_offer_time_q == '0 && read_count <= 4'd1))
        && (write_offer_q || write_offer_time_q == '0)
        && read_offer_time_q < read_take_limit_q && write_offer_time_q < write_take_limit_q
        && (!(u_dut.owner_taken_q || u_dut.owner_done_q) || owner_q)
        && !(u_dut.owner_taken_q && u_dut.owner_done_q)
        && u_dut.owner_taken_q == ((entry_owner & (entry_valid | free)) != '0)
        && (entry_owner & (entry_owner - 1'b1)) == '0;
    for (int k = 0; k < N; k++) begin
      states_sane &= states[k] <= PUTBACK_WAIT && reading_q[k] == (states[k] == READ_WAIT)
          && writing_q[k] == (states[k] == WRITE_WAIT)
          && passing_q[k] == (states[k] == PUTBACK_PASS)
          && storing_q[k] == (states[k] == PUTBACK_WAIT && !entry_owner[k])
          && entry_valid[k] == (states[k] != '0) && (!free[k] || states[k] == '0)
          && (!entry_owner[k] || (states[k] == '0 ? free[k] : states[k] >= PUTBACK));
    end
  end

  always_comb begin
    unique case (state)
      READ: begin
        if (read_offer_q && read_offer_index == INDEX_W'(watched_q)) need = read_rest;
        else if (read_offer_q) need = read_rest + TIME_W'(read_take_limit_q)
            * TIME_W'(read_ahead_count + 1'b1);
        else need = 1'b1 + TIME_W'(read_take_limit_q);
        need += TIME_W'(read_limit_q) + write_budget;
      end
      READ_WAIT: need = TIME_W'(read_limit_q) - TIME_W'(read_time_q) + write_budget;
      WRITE: begin
        if (write_offer_q && write_index_q == INDEX_W'(watched_q)) need = write_rest;
        else if (write_offer_q) need = write_rest + TIME_W'(write_take_limit_q)
            * TIME_W'(write_ahead_count + 1'b1);
        else need = 1'b1 + TIME_W'(write_take_limit_q) * TIME_W'(write_ahead_count + 1'b1);
        need += TIME_W'(answer_limit_q);
      end
      WRITE_WAIT: need = TIME_W'(answer_limit_q) - TIME_W'(answer_time_q);
      default: need = '0;
    endcase
  end

  // The masks of the put-back cache writes name only entries in the read state, and the offer
  // holds a cache write only once its mask is clear. With no offer made at most one entry is
  // a candidate, a read pushed or a cache write whose pass ended last cycle.
  logic masks_sane;
  logic [3:0] candidate_count;

  always_comb begin
    masks_sane = !read_offer_q || states[read_offer_index] != PUTBACK_STORE
        || u_dut.reads_ahead_q[read_offer_index] == '0;
    candidate_count = '0;
    for (int k = 0; k < N; k++) begin
      masks_sane &= (u_dut.reads_ahead_q[k] & ~entry_unread) == '0
          && (u_dut.reads_ahead_q[k] == '0 || states[k] == PUTBACK_STORE);
      candidate_count += 4'(u_dut.read_candidates[k]);
    end
    masks_sane &= read_offer_q || candidate_count <= 4'd1;
  end

  always_comb begin
    if (reset_done_q && rst_n) begin
      h_masks : assert (masks_sane);
      h_limits : assert (read_take_limit_q inside {[1 : 8]} && read_limit_q inside {[1 : 8]}
                         && write_take_limit_q inside {[1 : 8]}
                         && answer_limit_q inside {[1 : 8]});
      h_states : assert (states_sane);
      h_timers : assert (read_time_q < read_limit_q && answer_time_q < answer_limit_q
                         && (state == READ_WAIT || read_time_q == '0)
                         && (state == WRITE_WAIT || answer_time_q == '0));
      if (watched_downstream) begin
        h_phase : assert (!entry_owner[watched_q]
                          && failed_q == u_dut.reissued_q[watched_q]
                          && (state != READ || ((age_q == '0 || read_offer_q) && !failed_q))
                          && (state != READ_WAIT || !failed_q)
                          && (!read_offer_q || read_offer_index != INDEX_W'(watched_q)
                              || state == READ)
                          && (!write_offer_q || write_index_q != INDEX_W'(watched_q)
                              || state == WRITE));
        h_budget : assert (age_q + need <= bound);
      end
    end
  end

`ifdef FV_STORE_WAIT
  // PUT-BACK CACHE WRITE
  // Cycles the watched entry has waited with its put-back cache write not yet taken
  logic [7:0] store_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_wait_q <= '0;
    else if (state != PUTBACK_STORE) store_wait_q <= '0;
    else store_wait_q <= store_wait_q + 1'b1;
  end

  // Two rounds of the read offer
  always_comb begin
    if (reset_done_q && rst_n) begin
      a_store_taken : assert (state != PUTBACK_STORE
                              || 32'(store_wait_q) < 2 * N * 32'(read_take_limit_q) + 2);
    end
  end

  // STORE INDUCTION HELPERS
  // A read is taken within the rest of the present offer and one offer for each position up to
  // its own in the round robin. While reads in the watched entry's mask are not yet on offer,
  // the cycles spent, the cycles until the last of them is taken and one more round of N offers
  // and a cycle fit the bound. Once they are, the watched entry waits as a read does.
  logic [N-1:0][TIME_W-1:0] take_need;
  logic [N-1:0]             reads_ahead;
  logic [TIME_W-1:0]        reads_need;
  logic [TIME_W-1:0]        store_need;

  assign reads_ahead = u_dut.reads_ahead_q[watched_q] & ~u_dut.read_offered;

  always_comb begin
    logic [N-1:0] below;
    logic [N-1:0] ahead;
    logic [3:0]   ahead_count;
    for (int j = 0; j < N; j++) begin
      below = (N'(1) << j) - 1'b1;
      ahead = read_pointer[j] ? (read_pointer & below) : (read_pointer | below);
      ahead_count = '0;
      for (int k = 0; k < N; k++) ahead_count += 4'(ahead[k]);
      if (read_offer_q && read_offer_index == INDEX_W'(j)) take_need[j] = read_rest;
      else if (read_offer_q) take_need[j] = read_rest + TIME_W'(read_take_limit_q)
          * TIME_W'(ahead_count + 1'b1);
      else take_need[j] = 1'b1 + TIME_W'(read_take_limit_q) * TIME_W'(ahead_count + 1'b1);
    end
    reads_need = '0;
    for (int j = 0; j < N; j++) begin
      if (reads_ahead[j] && take_need[j] > reads_need) reads_need = take_need[j];
    end
    store_need = (reads_ahead != '0)
        ? reads_need + TIME_W'(N) * TIME_W'(read_take_limit_q) + 1'b1 : take_need[watched_q];
  end

  always_comb begin
    if (reset_done_q && rst_n) begin
      h_store_wait : assert (state inside {PUTBACK_STORE, PUTBACK_WAIT} || store_wait_q == '0);
      if (state == PUTBACK_STORE) begin
        h_store_budget : assert (TIME_W'(store_wait_q) + store_need
                                 <= TIME_W'(2 * N) * TIME_W'(read_take_limit_q) + 2'd2);
      end
    end
  end
`endif

  // PROPERTY
  // The watched entry's reads and writes end within its bound, its last cycle included
  always_comb begin
    if (reset_done_q && rst_n) begin
      a_evict_answered : assert (!watched_downstream || age_q < bound);
    end
  end

endmodule
