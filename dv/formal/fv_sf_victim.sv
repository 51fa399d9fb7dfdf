// Formal harness of the SF victim buffer, for the wait of one entry from push to release.
module fv_sf_victim (
    input logic clk,
    input logic rst_n,

    // Free stimulus, made legal below
    input logic                                                     push_offer,
    input logic [                 3:0]                              push_line_offer,
    input logic [  jun_pkg::RN_MAX-1:0]                              push_presence_offer,
    input logic                                                     push_owner_valid_offer,
    input logic [ jun_pkg::RN_ID_W-1:0]                              push_owner_offer,
    input logic                                                     snoop_ready,
    input logic                                                     done_offer,
    input logic [                 2:0]                              done_index_offer,
    input logic                                                     done_dirty,
    input logic                                                     grant_offer,
    input logic [                 2:0]                              grant_index_offer,
    input logic                                                     replay_offer,
    input logic [                 2:0]                              replay_index_offer,
    input logic                                                     replay_wait_evict,
    input logic [                 2:0]                              replay_evict_index,
    input logic [                 7:0]                              evict_free,
    input logic                                                     release_offer,
    input logic [                 2:0]                              release_index_offer,
    input logic [                 2:0]                              watched_offer,
    input logic [                 2:0]                              take_offer,
    input logic [                 2:0]                              respond_offer,
    input logic [                 2:0]                              pick_offer,
    input logic [                 2:0]                              place_offer,
    input logic [                 2:0]                              evict_offer
);

  import jun_pkg::*;

  // The victim buffer and eviction queue of the default build
  localparam jun_cfg_t CFG = fv_cfg_pkg::fv_cfg_buffers(8, 8);

  localparam int unsigned N = CFG.sf_victim_depth;
  localparam int unsigned EVICTIONS = CFG.evict_depth;
  localparam int unsigned INDEX_W = $clog2(SF_VICTIM_MAX);
  localparam int unsigned COUNT_W = $clog2(SF_VICTIM_MAX + 1);
  localparam int unsigned TIME_W = 10;
  localparam int unsigned MAX_REPLAYS = 3;

  // Victim states of jun_sf_victim
  localparam logic [2:0] SNOOP = 3'd1;
  localparam logic [2:0] WAIT = 3'd2;
  localparam logic [2:0] PASS = 3'd3;
  localparam logic [2:0] PLACE = 3'd4;

  // RESET
  logic reset_done_q;

  fv_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_done(reset_done_q)
  );

  // DUT
  sf_way_t                                push_way;
  logic    [  COUNT_W-1:0]                count;
  logic                                   full;
  logic    [        N-1:0]                entry_valid;
  logic    [        N-1:0][LINE_ADDR_W-1:0] entry_line;
  logic    [        N-1:0]                entry_owner_valid;
  logic    [        N-1:0][    RN_ID_W-1:0] entry_owner;
  logic    [        N-1:0]                free;
  logic                                   match;
  logic    [  INDEX_W-1:0]                match_index;
  logic                                   snoop_valid;
  logic    [LINE_ADDR_W-1:0]              snoop_line;
  logic    [     RN_MAX-1:0]              snoop_targets;
  snp_opcode_e                            snoop_opcode;
  logic    [DBUF_LINE_W-1:0]              snoop_id;
  logic    [        N-1:0]                pass_request;

  assign push_way = '{
          valid: 1'b1,
          line_addr: LINE_ADDR_W'(push_line_offer),
          presence: push_presence_offer,
          owner_valid: push_owner_valid_offer,
          owner: push_owner_offer
      };

  jun_sf_victim #(
      .CFG(CFG)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .push_valid        (push_offer),
      .push_way          (push_way),
      .count             (count),
      .full              (full),
      .entry_valid       (entry_valid),
      .entry_line        (entry_line),
      .entry_owner_valid (entry_owner_valid),
      .entry_owner       (entry_owner),
      .free              (free),
      .compare_valid     (1'b0),
      .compare_line      ('0),
      .compare_own       (1'b0),
      .compare_own_index ('0),
      .match             (match),
      .match_index       (match_index),
      .snoop_valid       (snoop_valid),
      .snoop_ready       (snoop_ready),
      .snoop_line        (snoop_line),
      .snoop_targets     (snoop_targets),
      .snoop_opcode      (snoop_opcode),
      .snoop_id          (snoop_id),
      .snoop_done_valid  (done_offer),
      .snoop_done_id     (DBUF_LINE_W'(DBUF_SF_VICTIM_BASE) + DBUF_LINE_W'(done_index_offer)),
      .snoop_done_dirty  (done_dirty),
      .pass_request      (pass_request),
      .pass_grant_valid  (grant_offer),
      .pass_grant_index  (grant_index_offer),
      .replay_valid      (replay_offer),
      .replay_index      (replay_index_offer),
      .replay_wait_evict (replay_wait_evict),
      .replay_evict_index(replay_evict_index),
      .evict_free        (evict_free),
      .release_valid     (release_offer),
      .release_index     (release_index_offer)
  );

  // LEGAL NEIGHBOURS
  // The pass pushes a victim only while an entry is free, and never a line the buffer holds.
  // The snoop engine completes only a back-invalidation it took, the pick grants only a
  // requesting entry, and the flow sequencer ends only a victim pass it was given, with a
  // replay from P3 or a release, never both for one entry.
  logic [INDEX_W-1:0] offer_index;
  logic               snoop_take;
  logic [      N-1:0] open_q;  // snoop taken, responses not all in
  logic [      N-1:0] placing_q;  // pass granted, not yet replayed or released
  logic               push_line_held;

  assign offer_index = INDEX_W'(snoop_id - DBUF_LINE_W'(DBUF_SF_VICTIM_BASE));
  assign snoop_take = snoop_valid && snoop_ready;

  always_comb begin
    push_line_held = 1'b0;
    for (int k = 0; k < N; k++) begin
      if (entry_valid[k] && entry_line[k] == LINE_ADDR_W'(push_line_offer)) push_line_held = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= '0;
      placing_q <= '0;
    end else begin
      for (int k = 0; k < N; k++) begin
        if (snoop_take && offer_index == INDEX_W'(k)) open_q[k] <= 1'b1;
        if (done_offer && done_index_offer == 3'(k)) open_q[k] <= 1'b0;
        if (grant_offer && grant_index_offer == 3'(k)) placing_q[k] <= 1'b1;
        if ((replay_offer && replay_index_offer == 3'(k))
            || (release_offer && release_index_offer == 3'(k))) begin
          placing_q[k] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (reset_done_q) begin
      m_push : assume (!push_offer || (!full && push_presence_offer != '0 && !push_line_held));
      m_done : assume (!done_offer || (int'(done_index_offer) < N && open_q[done_index_offer]));
      m_grant : assume (!grant_offer || (int'(grant_index_offer) < N
                                         && pass_request[grant_index_offer]));
      m_replay : assume (!replay_offer || (int'(replay_index_offer) < N
                                           && placing_q[replay_index_offer]
                                           && int'(replay_evict_index) < EVICTIONS));
      m_release : assume (!release_offer || (int'(release_index_offer) < N
                                             && placing_q[release_index_offer]
                                             && !(replay_offer
                                                  && replay_index_offer == release_index_offer)));
    end
  end

  // WAIT BOUNDS OF THE NEIGHBOURS
  // Each bound is chosen freely from 1 to 8 cycles in the reset cycle and held. The snoop engine
  // takes an offered back-invalidation in its TAKE-th cycle at the latest, and the last snoop
  // response of the watched entry comes within RESPOND cycles of the take. Its pass request is
  // granted within PICK cycles, the pass is replayed or released within PLACE cycles of the
  // grant, and the eviction entry a replay waits on frees within EVICT cycles, its replay cycle
  // counted as the first.
  logic [2:0] watched_q;
  logic [3:0] take_limit_q;
  logic [3:0] respond_limit_q;
  logic [3:0] pick_limit_q;
  logic [3:0] place_limit_q;
  logic [3:0] evict_limit_q;

  always_ff @(posedge clk) begin
    if (!reset_done_q) begin
      watched_q       <= watched_offer;
      take_limit_q    <= 4'(take_offer) + 1'b1;
      respond_limit_q <= 4'(respond_offer) + 1'b1;
      pick_limit_q    <= 4'(pick_offer) + 1'b1;
      place_limit_q   <= 4'(place_offer) + 1'b1;
      evict_limit_q   <= 4'(evict_offer) + 1'b1;
    end
  end

  logic       watched_valid;
  logic       watched_request;
  logic       watched_done;
  logic       watched_granted;
  logic       watched_replay;
  logic       watched_ends;
  logic       evict_freed;
  logic [3:0] offer_time_q;  // cycles the present offer has waited
  logic [3:0] respond_time_q;
  logic [3:0] pick_time_q;
  logic [3:0] place_time_q;
  logic [3:0] evict_time_q;  // cycles since the replay that set the eviction wait
  logic       evict_waiting_q;
  logic [2:0] evict_index_q;

  assign watched_valid = entry_valid[watched_q];
  assign watched_request = pass_request[watched_q];
  assign watched_done = done_offer && done_index_offer == watched_q;
  assign watched_granted = grant_offer && grant_index_offer == watched_q;
  assign watched_replay = replay_offer && replay_index_offer == watched_q;
  assign watched_ends = watched_replay || (release_offer && release_index_offer == watched_q);
  assign evict_freed = evict_free[evict_index_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_time_q    <= '0;
      respond_time_q  <= '0;
      pick_time_q     <= '0;
      place_time_q    <= '0;
      evict_time_q    <= '0;
      evict_waiting_q <= 1'b0;
      evict_index_q   <= '0;
    end else begin
      offer_time_q   <= (snoop_valid && !snoop_ready) ? offer_time_q + 1'b1 : '0;
      respond_time_q <= (open_q[watched_q] && !watched_done) ? respond_time_q + 1'b1 : '0;
      pick_time_q    <= (watched_request && !watched_granted) ? pick_time_q + 1'b1 : '0;
      place_time_q   <= (placing_q[watched_q] && !watched_ends) ? place_time_q + 1'b1 : '0;
      if (watched_replay && replay_wait_evict && !evict_free[replay_evict_index]) begin
        evict_waiting_q <= 1'b1;
        evict_index_q   <= replay_evict_index;
        evict_time_q    <= 4'd1;
      end else if (evict_waiting_q && !evict_freed) begin
        evict_time_q <= evict_time_q + 1'b1;
      end else begin
        evict_waiting_q <= 1'b0;
        evict_time_q    <= '0;
      end
    end
  end

  // WATCHED ENTRY
  // The wait counts the cycles in which the entry was valid before this one, and the replays
  // of its victim pass so far.
  logic [TIME_W-1:0] age_q;
  logic [       1:0] replays_q;
  logic [TIME_W-1:0] snoop_budget;
  logic [TIME_W-1:0] pass_budget;
  logic [TIME_W-1:0] replay_budget;
  logic [TIME_W-1:0] bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q     <= '0;
      replays_q <= '0;
    end else if (!watched_valid) begin
      age_q     <= '0;
      replays_q <= '0;
    end else begin
      age_q     <= age_q + 1'b1;
      replays_q <= replays_q + 2'(watched_replay);
    end
  end

  always_comb begin
    if (reset_done_q) begin
      m_take : assume (!snoop_valid || snoop_ready || offer_time_q + 1'b1 < take_limit_q);
      m_respond : assume (!open_q[watched_q] || watched_done
                          || respond_time_q + 1'b1 < respond_limit_q);
      m_pick : assume (!watched_request || watched_granted || pick_time_q + 1'b1 < pick_limit_q);
      m_place : assume (!placing_q[watched_q] || watched_ends
                        || place_time_q + 1'b1 < place_limit_q);
      m_evict : assume (!evict_waiting_q || evict_freed || evict_time_q + 1'b1 < evict_limit_q);
      m_evict_first : assume (!(watched_replay && replay_wait_evict)
                              || evict_free[replay_evict_index] || evict_limit_q > 4'd1);
      // The flows allow one replay, on the eviction of the same line, and the harness three
      m_replays : assume (!watched_replay || replays_q < 2'(MAX_REPLAYS));
    end
  end

  // N turns of the snoop offer, the responses, then each pass: an eviction wait after a
  // replay, the pick and the pass itself
  assign snoop_budget = TIME_W'(N) * TIME_W'(take_limit_q);
  assign pass_budget = TIME_W'(pick_limit_q) + TIME_W'(place_limit_q);
  assign replay_budget = TIME_W'(evict_limit_q) - 1'b1 + pass_budget;
  assign bound = snoop_budget + TIME_W'(respond_limit_q) + pass_budget
      + TIME_W'(replays_q) * replay_budget;

  // INDUCTION HELPERS
  // The offer register holds one entry in the snoop state, and the round robin points past it.
  // With no offer made at most one entry, the one pushed last cycle, is in the snoop state.
  // The harness's open and placing entries are those in the wait and place states. While the
  // watched entry waits for the offer, the cycles spent, the rest of the present offer and one
  // offer for each position ahead of it in the round robin, its own included, fit its budget.
  // In every later state the cycles spent and the rest of that state's bound fit too.
  logic [N-1:0][2:0] state;
  logic [N-1:0]      pointer;
  logic [N-1:0]      after_offer;
  logic [N-1:0]      below_watched;
  logic [N-1:0]      ahead;
  logic [3:0]        ahead_count;
  logic              offer_q;
  logic [INDEX_W-1:0] index_q;
  logic              watched_offered;
  logic [TIME_W-1:0] offer_rest;
  logic [TIME_W-1:0] need;
  logic [EVICTIONS-1:0] watched_wait_evict;
  logic              states_sane;
  logic [3:0]        snoop_count;

  for (genvar k = 0; k < N; k++) begin : gen_state
    assign state[k] = u_dut.state_q[k];
  end

  assign pointer = u_dut.u_snoop_offer.u_arb.after_last_q;
  assign offer_q = u_dut.u_snoop_offer.offer_q;
  assign index_q = INDEX_W'(u_dut.u_snoop_offer.index_q);
  assign after_offer = N'({(N + 1) {1'b1}} << (4'(index_q) + 1'b1));
  assign below_watched = (N'(1) << watched_q) - 1'b1;
  assign ahead = pointer[watched_q] ? (pointer & below_watched) : (pointer | below_watched);
  assign watched_offered = offer_q && index_q == INDEX_W'(watched_q);
  assign offer_rest = offer_q ? TIME_W'(take_limit_q) - TIME_W'(offer_time_q) : TIME_W'(1);
  assign watched_wait_evict = u_dut.wait_evict_q[watched_q];

  always_comb begin
    ahead_count = '0;
    for (int k = 0; k < N; k++) ahead_count += 4'(ahead[k]);
  end

  always_comb begin
    snoop_count = '0;
    for (int k = 0; k < N; k++) snoop_count += 4'(state[k] == SNOOP);
  end

  always_comb begin
    states_sane = (!offer_q || state[index_q] == SNOOP)
        && ((~pointer) & ((~pointer) + 1'b1)) == '0 && (!offer_q || pointer == after_offer)
        && (offer_q || (offer_time_q == '0 && snoop_count <= 4'd1))
        && offer_time_q < take_limit_q;
    for (int k = 0; k < N; k++) begin
      states_sane &= state[k] <= PLACE && open_q[k] == (state[k] == WAIT)
          && placing_q[k] == (state[k] == PLACE) && entry_valid[k] == (state[k] != '0);
    end
  end

  always_comb begin
    unique case (state[watched_q])
      SNOOP: begin
        if (watched_offered) need = offer_rest;
        else if (offer_q) need = offer_rest + TIME_W'(take_limit_q) * TIME_W'(ahead_count + 1'b1);
        else need = 1'b1 + TIME_W'(take_limit_q);
        need += TIME_W'(respond_limit_q) + pass_budget;
      end
      WAIT: need = TIME_W'(respond_limit_q) - TIME_W'(respond_time_q) + pass_budget;
      PASS: begin
        need = (watched_wait_evict != '0)
            ? TIME_W'(evict_limit_q) - TIME_W'(evict_time_q) + pass_budget
            : TIME_W'(pick_limit_q) - TIME_W'(pick_time_q) + TIME_W'(place_limit_q);
      end
      PLACE: need = TIME_W'(place_limit_q) - TIME_W'(place_time_q);
      default: need = '0;
    endcase
  end

  always_comb begin
    if (reset_done_q && rst_n) begin
      h_limits : assert (take_limit_q inside {[1 : 8]} && respond_limit_q inside {[1 : 8]}
                         && pick_limit_q inside {[1 : 8]} && place_limit_q inside {[1 : 8]}
                         && evict_limit_q inside {[1 : 8]});
      h_states : assert (states_sane);
      if (watched_valid) begin
        h_timers : assert (respond_time_q < respond_limit_q && pick_time_q < pick_limit_q
                           && place_time_q < place_limit_q
                           && (state[watched_q] == WAIT || respond_time_q == '0)
                           && (watched_request || pick_time_q == '0)
                           && (state[watched_q] == PLACE || place_time_q == '0));
        h_phase : assert ((state[watched_q] == SNOOP || !watched_offered)
                          && (state[watched_q] != SNOOP || ((age_q == '0 || offer_q)
                                                            && replays_q == '0))
                          && (state[watched_q] != WAIT || replays_q == '0));
        h_evict : assert ((state[watched_q] == PASS || watched_wait_evict == '0)
                          && watched_wait_evict == (evict_waiting_q
                                                    ? EVICTIONS'(1) << evict_index_q : '0)
                          && (!evict_waiting_q || (evict_time_q != '0
                                                   && evict_time_q < evict_limit_q)));
        h_budget : assert (age_q + need <= bound);
      end else begin
        h_idle : assert (respond_time_q == '0 && pick_time_q == '0 && place_time_q == '0
                         && !evict_waiting_q);
      end
    end
  end

  // PROPERTY
  // The watched entry leaves the buffer within its bound, its last cycle included
  always_comb begin
    if (reset_done_q && rst_n) begin
      a_victim_leaves : assert (!watched_valid || age_q < bound);
    end
  end

endmodule
