// Formal harness of jun_pocq with eight entries and the victim and eviction buffers idle.
module fv_pocq (
    input logic clk,
    input logic rst_n,

    // Free stimulus, made legal below
    input logic                                           alloc_offer,
    input jun_pkg::alloc_req_t                            alloc_req,
    input logic                                           release_offer,
    input logic                [    jun_pkg::ENTRY_W-1:0] release_entry,
    input logic                [jun_pkg::TRACKER_MAX-1:0] second_offer,
    input logic                [jun_pkg::TRACKER_MAX-1:0] second_place,
    input logic                                           dbid_ord_sent_offer,
    input logic                [    jun_pkg::ENTRY_W-1:0] dbid_ord_sent_entry,
    input logic                                           observed_offer,
    input logic                [    jun_pkg::ENTRY_W-1:0] observed_entry,
    input logic                                           replay
);

  import jun_pkg::*;

  localparam jun_cfg_t CFG = fv_cfg_pkg::FV_CFG;

  localparam int unsigned DEPTH = CFG.tracker_depth;
  localparam int unsigned INDEX_W = $clog2(DEPTH);

  // RESET
  logic reset_done_q;

  fv_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_done(reset_done_q)
  );

  // DUT
  alloc_req_t                                          alloc_offered;
  logic                                                alloc_valid;
  logic       [              ENTRY_W-1:0]              alloc_entry;
  logic                                                release_valid;
  logic                                                released_valid;
  logic       [              CLASS_W-1:0]              released_class;
  logic       [          TRACKER_MAX-1:0]              entry_valid;
  req_info_t  [          TRACKER_MAX-1:0]              entry_info;
  logic       [          TRACKER_MAX-1:0][CLASS_W-1:0] entry_class;
  logic       [          TRACKER_MAX-1:0]              dbid_ord_request;
  logic                                                dbid_ord_sent_valid;
  logic       [          TRACKER_MAX-1:0]              stream_pred_observed;
  logic                                                observed_valid;
  logic       [          TRACKER_MAX-1:0]              second_pass_request;
  pass_kind_e [          TRACKER_MAX-1:0]              second_pass_kind;
  logic                                                second_pass_grant_valid;
  logic       [              ENTRY_W-1:0]              second_pass_grant_entry;
  logic                                                sf_victim_pass_grant_valid;
  logic       [$clog2(SF_VICTIM_MAX)-1:0]              sf_victim_pass_grant_index;
  logic                                                putback_grant_valid;
  logic       [    $clog2(EVICT_MAX)-1:0]              putback_grant_index;
  logic                                                pass_valid;
  pass_req_t                                           pass_req;
  logic                                                init_done;
  logic                                                pass_done_valid;
  pass_kind_e                                          pass_done_kind;
  logic       [              ENTRY_W-1:0]              pass_done_entry;
  logic                                                pass_done_replay;
  logic       [          CFG.sf_ways-1:0]              sf_held_ways;
  logic       [         CFG.slc_ways-1:0]              slc_held_ways;
  logic       [                     31:0]              pass_count;
  logic       [                     31:0]              idle_count;
  logic       [                     31:0]              hazard_stall_count;

  jun_pocq #(
      .CFG(CFG)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .alloc_valid               (alloc_valid),
      .alloc_req                 (alloc_offered),
      .alloc_entry               (alloc_entry),
      .release_valid             (release_valid),
      .release_entry             (release_entry),
      .released_valid            (released_valid),
      .released_class            (released_class),
      .entry_valid               (entry_valid),
      .entry_info                (entry_info),
      .entry_class               (entry_class),
      .dbid_ord_request          (dbid_ord_request),
      .dbid_ord_sent_valid       (dbid_ord_sent_valid),
      .dbid_ord_sent_entry       (dbid_ord_sent_entry),
      .stream_pred_observed      (stream_pred_observed),
      .observed_valid            (observed_valid),
      .observed_entry            (observed_entry),
      .sf_victim_valid           ('0),
      .sf_victim_line            ('0),
      .sf_victim_free            ('0),
      .sf_victim_pass_request    ('0),
      .sf_victim_pass_grant_valid(sf_victim_pass_grant_valid),
      .sf_victim_pass_grant_index(sf_victim_pass_grant_index),
      .evict_valid               ('0),
      .evict_line                ('0),
      .evict_free                ('0),
      .putback_request           ('0),
      .putback_grant_valid       (putback_grant_valid),
      .putback_grant_index       (putback_grant_index),
      .second_pass_request       (second_pass_request),
      .second_pass_kind          (second_pass_kind),
      .second_pass_grant_valid   (second_pass_grant_valid),
      .second_pass_grant_entry   (second_pass_grant_entry),
      .pass_valid                (pass_valid),
      .pass_req                  (pass_req),
      .init_done                 (init_done),
      .pass_done_valid           (pass_done_valid),
      .pass_done_kind            (pass_done_kind),
      .pass_done_entry           (pass_done_entry),
      .pass_done_replay          (pass_done_replay),
      .pass_done_blocked         (1'b0),
      .pass_done_blocked_evict   (1'b0),
      .pass_done_blocked_index   ('0),
      .pass_done_sf_held_valid   (1'b0),
      .pass_done_sf_set          ('0),
      .pass_done_sf_way          ('0),
      .pass_done_slc_held_valid  (1'b0),
      .pass_done_slc_set         ('0),
      .pass_done_slc_way         ('0),
      .sf_held_ways              (sf_held_ways),
      .slc_held_ways             (slc_held_ways),
      .pass_count                (pass_count),
      .idle_count                (idle_count),
      .hazard_stall_count        (hazard_stall_count)
  );

  // SHADOW TRACKER
  // Written from the interface: an entry is live from its allocation to its release, a
  // request pass shows in P0 and ends in P3, and writes from one source with Order 0b10 or
  // 0b11 form one ordered stream.
  logic [DEPTH-1:0]                  live_q;
  logic [DEPTH-1:0]                  in_pass_q;
  logic [DEPTH-1:0]                  passed_q;
  logic [DEPTH-1:0]                  ordered_q;
  logic [DEPTH-1:0]                  observed_q;
  logic [DEPTH-1:0][LINE_ADDR_W-1:0] line_q;
  logic [DEPTH-1:0][  NODE_ID_W-1:0] source_q;
  logic [DEPTH-1:0][      DEPTH-1:0] older_q;  // older_q[e][f]: f was live when e came

  function automatic logic spec_ordered(input req_info_t info);
    return info.order[1] && info.info.flow inside {FLOW_IMMEDIATE, FLOW_WRITE_ZERO, FLOW_COPY_BACK};
  endfunction

  // PIPELINE COPY
  logic      [3:1] stage_valid_q;
  pass_req_t [3:1] stage_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_req_q   <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[2:1], pass_valid};
      stage_req_q   <= {stage_req_q[2:1], pass_req};
    end
  end

  assign pass_done_valid  = stage_valid_q[3];
  assign pass_done_kind   = stage_req_q[3].kind;
  assign pass_done_entry  = stage_req_q[3].owner[ENTRY_W-1:0];
  assign pass_done_replay = replay && stage_req_q[3].kind == PASS_REQUEST;

  // LEGAL STIMULUS
  // rxreq offers only after the init sweep and only while an entry is free. wflow releases
  // a passed entry, an ordered one once observed and after its DBIDRespOrd.
  logic [$clog2(DEPTH+1)-1:0] free_count;
  logic                       release_legal;

  always_comb begin
    free_count = $bits(free_count)'(DEPTH);
    for (int e = 0; e < DEPTH; e++) free_count = free_count - $bits(free_count)'(live_q[e]);
  end

  // Lines differ in their low three bits only, four sets of two lines each
  always_comb begin
    alloc_offered = alloc_req;
    alloc_offered.req.info = op_info(alloc_req.req.opcode);
    alloc_offered.req.addr = {
      {(ADDR_W - LINE_OFFSET_W - 3) {1'b0}},
      alloc_req.req.addr[LINE_OFFSET_W+:3],
      alloc_req.req.addr[LINE_OFFSET_W-1:0]
    };
  end

  assign alloc_valid = alloc_offer && init_done && free_count != '0;

  always_comb begin
    release_legal = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      if (release_entry == ENTRY_W'(e) && live_q[e] && passed_q[e]
          && (!ordered_q[e] || (observed_q[e] && !dbid_ord_request[e]))) begin
        release_legal = 1'b1;
      end
    end
  end

  assign release_valid = release_offer && release_legal;

  // wflow asks for at most one second pass (undo or place) between a pass and the release
  logic [DEPTH-1:0] second_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_used_q <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (release_valid && release_entry == ENTRY_W'(e)) second_used_q[e] <= 1'b0;
        else if (second_pass_grant_valid && second_pass_grant_entry == ENTRY_W'(e)) begin
          second_used_q[e] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    second_pass_request = '0;
    second_pass_kind = '{default: PASS_UNDO};
    for (int e = 0; e < DEPTH; e++) begin
      second_pass_request[e] = second_offer[e] && live_q[e] && passed_q[e] && !second_used_q[e];
      second_pass_kind[e] = second_place[e] ? PASS_PLACE : PASS_UNDO;
    end
  end

  assign dbid_ord_sent_valid = dbid_ord_sent_offer && dbid_ord_request[dbid_ord_sent_entry]
      && int'(dbid_ord_sent_entry) < DEPTH && passed_q[dbid_ord_sent_entry[INDEX_W-1:0]];
  assign observed_valid = observed_offer && int'(observed_entry) < DEPTH
      && stream_pred_observed[observed_entry] && ordered_q[observed_entry[INDEX_W-1:0]]
      && passed_q[observed_entry[INDEX_W-1:0]] && !observed_q[observed_entry[INDEX_W-1:0]];

  // SHADOW UPDATE
  logic               first_pass_seen;
  logic [ENTRY_W-1:0] first_pass_entry;
  logic               request_done;

  assign first_pass_seen = pass_valid && pass_req.kind == PASS_REQUEST;
  assign first_pass_entry = pass_req.owner[ENTRY_W-1:0];
  assign request_done = pass_done_valid && pass_done_kind == PASS_REQUEST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q     <= '0;
      in_pass_q  <= '0;
      passed_q   <= '0;
      ordered_q  <= '0;
      observed_q <= '0;
      older_q    <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (first_pass_seen && first_pass_entry == ENTRY_W'(e)) in_pass_q[e] <= 1'b1;
        if (request_done && pass_done_entry == ENTRY_W'(e)) begin
          in_pass_q[e] <= 1'b0;
          if (!pass_done_replay) passed_q[e] <= 1'b1;
        end
        if (observed_valid && observed_entry == ENTRY_W'(e)) observed_q[e] <= 1'b1;
        if (release_valid && release_entry == ENTRY_W'(e)) begin
          live_q[e]     <= 1'b0;
          passed_q[e]   <= 1'b0;
          ordered_q[e]  <= 1'b0;
          observed_q[e] <= 1'b0;
          for (int f = 0; f < DEPTH; f++) older_q[f][e] <= 1'b0;
        end
      end
      if (alloc_valid && int'(alloc_entry) < DEPTH) begin
        live_q[alloc_entry[INDEX_W-1:0]]    <= 1'b1;
        ordered_q[alloc_entry[INDEX_W-1:0]] <= spec_ordered(alloc_offered.req);
        for (int f = 0; f < DEPTH; f++) begin
          older_q[alloc_entry[INDEX_W-1:0]][f] <= live_q[f]
              && !(release_valid && release_entry == ENTRY_W'(f));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid && int'(alloc_entry) < DEPTH) begin
      line_q[alloc_entry[INDEX_W-1:0]]   <= alloc_offered.req.addr[ADDR_W-1:LINE_OFFSET_W];
      source_q[alloc_entry[INDEX_W-1:0]] <= alloc_offered.req.src_id;
    end
  end

  // INDUCTION HELPERS
  // The unit's entries against the shadow: validity, phase, pipeline place, line, and the
  // same-line and stream links, each the youngest older live entry it must wait for
  logic [DEPTH-1:0] at_pick;  // first pass in P0
  logic [DEPTH-1:0] in_stage;  // first pass in P1 to P3
  logic [DEPTH-1:0] entry_sane;
  logic [DEPTH-1:0] line_sane;
  logic [DEPTH-1:0] stream_sane;
  logic [DEPTH-1:0][DEPTH-1:0] pair_sane;
  logic unused_clear;
  logic [3:0] stage_sane;

  function automatic logic same_stream(input int e, input int f);
    return live_q[e] && live_q[f] && ordered_q[e] && ordered_q[f] && source_q[e] == source_q[f];
  endfunction

  always_comb begin
    unused_clear = 1'b1;
    for (int e = DEPTH; e < TRACKER_MAX; e++) begin
      if (u_dut.entry_q[e] != '0 || u_dut.ready_q[e]) unused_clear = 1'b0;
    end
    for (int k = 0; k < 4; k++) begin
      stage_sane[k] = !u_dut.u_pick.stage_valid_q[k] || u_dut.u_pick.stage_req_q[k].kind == PASS_INIT
          || (u_dut.u_pick.stage_req_q[k].kind inside {PASS_REQUEST, PASS_UNDO, PASS_PLACE}
              && int'(u_dut.u_pick.stage_req_q[k].owner) < DEPTH);
    end
    for (int e = 0; e < DEPTH; e++) begin
      at_pick[e] = u_dut.u_pick.stage_valid_q[0] && u_dut.u_pick.stage_req_q[0].kind == PASS_REQUEST
          && u_dut.u_pick.stage_req_q[0].owner == DBUF_LINE_W'(e);
      in_stage[e] = 1'b0;
      for (int k = 1; k < 4; k++) begin
        if (u_dut.u_pick.stage_valid_q[k] && u_dut.u_pick.stage_req_q[k].kind == PASS_REQUEST
            && u_dut.u_pick.stage_req_q[k].owner == DBUF_LINE_W'(e)) begin
          if (in_stage[e]) stage_sane = '0;  // one first pass of an entry at a time
          in_stage[e] = 1'b1;
        end
      end
    end
    for (int e = 0; e < DEPTH; e++) begin
      entry_sane[e] = u_dut.entry_q[e].valid == live_q[e]
          && (!live_q[e] || ((u_dut.entry_q[e].phase == 2'd1) == (in_pass_q[e] || at_pick[e])
                             && (u_dut.entry_q[e].phase == 2'd2) == passed_q[e]
                             && u_dut.entry_q[e].phase != 2'd3))
          && in_pass_q[e] == in_stage[e] && !(in_pass_q[e] && at_pick[e])
          && (!at_pick[e] || live_q[e]) && (!in_pass_q[e] || live_q[e]) && !(in_pass_q[e] && passed_q[e])
          && (!passed_q[e] || live_q[e]) && (!ordered_q[e] || live_q[e])
          && (!u_dut.ready_q[e] || (live_q[e] && u_dut.entry_q[e].phase == 2'd0
                                    && !u_dut.entry_q[e].line_pred_valid
                                    && (!u_dut.entry_q[e].stream_pred_valid
                                        || u_dut.entry_q[e].stream_pred_passed)))
          && (!live_q[e] || (u_dut.info_q[e].addr[ADDR_W-1:LINE_OFFSET_W] == line_q[e]
                             && u_dut.info_q[e].src_id == source_q[e]
                             && u_dut.entry_q[e].ordered == ordered_q[e]
                             && u_dut.entry_q[e].wait_victim == '0 && u_dut.entry_q[e].wait_evict == '0
                             && !older_q[e][e]
                             && (!u_dut.entry_q[e].line_pred_valid || u_dut.entry_q[e].phase == 2'd0)));
      line_sane[e] = !live_q[e] || !u_dut.entry_q[e].line_pred_valid
          || (int'(u_dut.entry_q[e].line_pred) < DEPTH
              && live_q[u_dut.entry_q[e].line_pred[INDEX_W-1:0]]
              && line_q[u_dut.entry_q[e].line_pred[INDEX_W-1:0]] == line_q[e]
              && older_q[e][u_dut.entry_q[e].line_pred[INDEX_W-1:0]]);
      stream_sane[e] = !live_q[e] || !u_dut.entry_q[e].stream_pred_valid
          || (int'(u_dut.entry_q[e].stream_pred) < DEPTH && ordered_q[e]
              && same_stream(e, int'(u_dut.entry_q[e].stream_pred[INDEX_W-1:0]))
              && older_q[e][u_dut.entry_q[e].stream_pred[INDEX_W-1:0]]
              && u_dut.entry_q[e].stream_pred_passed == passed_q[u_dut.entry_q[e].stream_pred[INDEX_W-1:0]]);
    end
    for (int e = 0; e < DEPTH; e++) begin
      for (int f = 0; f < DEPTH; f++) begin
        logic both;
        logic [INDEX_W-1:0] line_pred;
        logic [INDEX_W-1:0] stream_pred;
        both = live_q[e] && live_q[f] && e != f;
        line_pred = u_dut.entry_q[e].line_pred[INDEX_W-1:0];
        stream_pred = u_dut.entry_q[e].stream_pred[INDEX_W-1:0];
        pair_sane[e][f] = 1'b1;
        // Only live entries are older than another. One of two live entries is the older, and
        // age is transitive.
        if (!live_q[f] && older_q[e][f]) pair_sane[e][f] = 1'b0;
        if (both && older_q[e][f] == older_q[f][e]) pair_sane[e][f] = 1'b0;
        for (int g = 0; g < DEPTH; g++) begin
          if (both && live_q[g] && older_q[e][f] && older_q[f][g] && !older_q[e][g]) begin
            pair_sane[e][f] = 1'b0;
          end
        end
        // An entry with an older live entry on its line waits on the youngest of them
        if (both && line_q[e] == line_q[f] && older_q[e][f]
            && !(u_dut.entry_q[e].line_pred_valid
                 && (int'(line_pred) == f || older_q[line_pred][f]))) begin
          pair_sane[e][f] = 1'b0;
        end
        // The line tail is the youngest live entry on its line
        if (both && line_q[e] == line_q[f] && older_q[f][e] && u_dut.entry_q[e].line_tail) begin
          pair_sane[e][f] = 1'b0;
        end
        if (live_q[e] && !u_dut.entry_q[e].line_tail && !(|younger_on_line(e))) pair_sane[e][f] = 1'b0;
        // The same for streams, where older entries that have passed need no wait
        if (e != f && same_stream(e, f) && older_q[e][f] && !passed_q[f]
            && !(u_dut.entry_q[e].stream_pred_valid
                 && (int'(stream_pred) == f || older_q[stream_pred][f]))) begin
          pair_sane[e][f] = 1'b0;
        end
        if (e != f && same_stream(e, f) && older_q[e][f] && !passed_q[f]
            && u_dut.entry_q[e].phase != 2'd0) begin
          pair_sane[e][f] = 1'b0;
        end
        if (e != f && same_stream(e, f) && older_q[f][e] && u_dut.entry_q[e].stream_tail) begin
          pair_sane[e][f] = 1'b0;
        end
        if (live_q[e] && ordered_q[e] && !u_dut.entry_q[e].stream_tail && !passed_q[e]
            && !(|younger_in_stream(e))) begin
          pair_sane[e][f] = 1'b0;
        end
      end
    end
  end

  function automatic logic [DEPTH-1:0] younger_on_line(input int e);
    logic [DEPTH-1:0] found;
    for (int f = 0; f < DEPTH; f++) begin
      found[f] = f != e && live_q[f] && line_q[f] == line_q[e] && older_q[f][e];
    end
    return found;
  endfunction

  function automatic logic [DEPTH-1:0] younger_in_stream(input int e);
    logic [DEPTH-1:0] found;
    for (int f = 0; f < DEPTH; f++) found[f] = f != e && same_stream(e, f) && older_q[f][e];
    return found;
  endfunction

`ifdef FV_COVER
  // REACH
  // The stimulus fills the tracker, replays a pass and gives a released entry out again.
  logic [DEPTH-1:0] released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (release_valid && release_entry == ENTRY_W'(e)) released_q[e] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (reset_done_q && rst_n) begin
      c_full : cover (live_q == '1);
      c_replay : cover (request_done && pass_done_replay);
      c_reuse : cover (alloc_valid && int'(alloc_entry) < DEPTH && released_q[alloc_entry[INDEX_W-1:0]]);
    end
  end
`endif

  // PROPERTIES
  logic [DEPTH-1:0] lowest_free;

  always_comb begin
    lowest_free = ~live_q & (live_q + 1'b1);
  end

  always_comb begin
    h_start : assert (reset_done_q || !rst_n);
    if (reset_done_q && rst_n) begin
`ifdef FV_INDUCTION
      h_entries : assert (unused_clear && stage_sane == '1 && entry_sane == '1 && line_sane == '1 && stream_sane == '1);
      h_pairs : assert (pair_sane == '1);
      h_stages : assert (stage_valid_q == u_dut.u_pick.stage_valid_q[3:1]
                         && stage_req_q[1] == u_dut.u_pick.stage_req_q[1]
                         && stage_req_q[2] == u_dut.u_pick.stage_req_q[2]
                         && stage_req_q[3] == u_dut.u_pick.stage_req_q[3]);
`endif
`ifdef FV_TRACKER
      // A DBID goes to one entry at a time, the lowest free one
      if (alloc_valid) begin
        a_alloc_fresh : assert (int'(alloc_entry) < DEPTH && !live_q[alloc_entry[INDEX_W-1:0]]);
        a_alloc_lowest : assert (lowest_free[alloc_entry[INDEX_W-1:0]]);
      end

      // Entries leave only by release
      a_entries_kept : assert (entry_valid == TRACKER_MAX'(live_q));

      // A first pass is taken by a waiting entry and carries its line
      if (first_pass_seen) begin
        a_first_pass_waiting :
        assert (int'(first_pass_entry) < DEPTH
            && live_q[first_pass_entry[INDEX_W-1:0]] && !in_pass_q[first_pass_entry[INDEX_W-1:0]]
            && !passed_q[first_pass_entry[INDEX_W-1:0]]);
        a_first_pass_line : assert (pass_req.line_addr == line_q[first_pass_entry[INDEX_W-1:0]]);
      end

      // Same-line serialization in acceptance order
      for (int e = 0; e < DEPTH; e++) begin
        for (int f = 0; f < DEPTH; f++) begin
          if (e != f && live_q[e] && live_q[f] && line_q[e] == line_q[f]
              && (in_pass_q[e] || passed_q[e])) begin
            assert (!in_pass_q[f] && !passed_q[f] && older_q[f][e]);
          end
        end
      end
`endif
`ifdef FV_ORDER
      // An ordered write passes only behind the passes of the older writes of its stream
      if (first_pass_seen && int'(first_pass_entry) < DEPTH && ordered_q[first_pass_entry[INDEX_W-1:0]]) begin
        for (int f = 0; f < DEPTH; f++) begin
          if (live_q[f] && ordered_q[f] && source_q[f] == source_q[first_pass_entry[INDEX_W-1:0]]
              && older_q[first_pass_entry[INDEX_W-1:0]][f]) begin
            assert (passed_q[f]);
          end
        end
      end
`endif
    end
  end

endmodule
