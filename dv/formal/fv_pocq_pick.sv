// Formal harness of the pick stage, at the tracker and buffer depths the job gives.
module fv_pocq_pick (
    input logic clk,
    input logic rst_n,

    // Free stimulus, made legal below
    input logic [  jun_pkg::TRACKER_MAX-1:0]      ready_offer,
    input logic [  jun_pkg::TRACKER_MAX-1:0]      second_offer,
    input logic [  jun_pkg::TRACKER_MAX-1:0][1:0] line_offer,
    input logic [jun_pkg::SF_VICTIM_MAX-1:0]      victim_offer,
    input logic [jun_pkg::SF_VICTIM_MAX-1:0][1:0] victim_line_offer,
    input logic [    jun_pkg::EVICT_MAX-1:0]      putback_offer,
    input logic [    jun_pkg::EVICT_MAX-1:0][1:0] putback_line_offer,
    input logic                                   direct_offer,
    input logic [                       1:0]      direct_line_offer,
    input logic [      jun_pkg::ENTRY_W-1:0]      watched_offer
);

  import jun_pkg::*;

  // The requesters of the default build: 64 entries, 8 SF victim and 8 eviction entries
`ifdef FV_PICK_DEFAULT
  localparam jun_cfg_t CFG = fv_cfg_pkg::fv_cfg_pick(64, 8, 8);
`else
  localparam jun_cfg_t CFG = fv_cfg_pkg::FV_CFG;
`endif

  localparam int unsigned DEPTH = CFG.tracker_depth;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned VICTIMS = CFG.sf_victim_depth;
  localparam int unsigned EVICTIONS = CFG.evict_depth;
  localparam int unsigned ARB_N = TRACKER_MAX + VICTIMS + EVICTIONS;
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUPS = (ARB_N + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned WAIT_W = 10;
  localparam int unsigned HOLD_CYCLES = 6;  // cycles a turn can last, its pick included

  // RESET
  logic reset_done_q;

  fv_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_done(reset_done_q)
  );

  // REQUESTERS
  // Written from jun_pocq: a waiting entry is ready until its first pass is picked, and a
  // passed entry asks for a second pass until it is granted. An entry's line is that of its
  // request, so it changes only while the entry asks for nothing. The SF victim and eviction
  // entries hold their request and line in the same way, and nothing asks before the init sweep
  // is done. Lines differ in their low two bits, four sets in two banks.
  logic [DEPTH-1:0]                  ready_q;
  logic [DEPTH-1:0]                  second_q;
  logic [DEPTH-1:0][LINE_ADDR_W-1:0] line_q;
  logic [VICTIMS-1:0]                    victim_q;
  logic [VICTIMS-1:0][LINE_ADDR_W-1:0]    victim_line_q;
  logic [EVICTIONS-1:0]                  putback_q;
  logic [EVICTIONS-1:0][LINE_ADDR_W-1:0] putback_line_q;

  logic [TRACKER_MAX-1:0] request_pick;
  logic                   second_grant_valid;
  logic [    ENTRY_W-1:0] second_grant_entry;
  logic                   victim_grant_valid;
  logic                   putback_grant_valid;
  logic [$clog2(SF_VICTIM_MAX)-1:0] victim_grant_index;
  logic [$clog2(EVICT_MAX)-1:0]     putback_grant_index;
  logic                   init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q   <= '0;
      second_q  <= '0;
      victim_q  <= '0;
      putback_q <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        if (ready_q[e]) begin
          ready_q[e] <= !request_pick[e];
        end else if (second_q[e]) begin
          second_q[e] <= !(second_grant_valid && second_grant_entry == ENTRY_W'(e));
        end else begin
          ready_q[e]  <= init_done && ready_offer[e];
          second_q[e] <= init_done && !ready_offer[e] && second_offer[e];
        end
      end
      for (int k = 0; k < VICTIMS; k++) begin
        if (victim_q[k]) victim_q[k] <= !(victim_grant_valid && int'(victim_grant_index) == k);
        else victim_q[k] <= init_done && victim_offer[k];
      end
      for (int k = 0; k < EVICTIONS; k++) begin
        if (putback_q[k]) putback_q[k] <= !(putback_grant_valid && int'(putback_grant_index) == k);
        else putback_q[k] <= init_done && putback_offer[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (!ready_q[e] && !second_q[e]) line_q[e] <= LINE_ADDR_W'(line_offer[e]);
    end
    for (int k = 0; k < VICTIMS; k++) begin
      if (!victim_q[k]) victim_line_q[k] <= LINE_ADDR_W'(victim_line_offer[k]);
    end
    for (int k = 0; k < EVICTIONS; k++) begin
      if (!putback_q[k]) putback_line_q[k] <= LINE_ADDR_W'(putback_line_offer[k]);
    end
  end

  // DUT
  logic                [TRACKER_MAX-1:0]                  entry_ready;
  logic                [TRACKER_MAX-1:0]                  second_request;
  pass_kind_e          [TRACKER_MAX-1:0]                  second_kind;
  logic                [TRACKER_MAX-1:0][LINE_ADDR_W-1:0] entry_line;
  logic                                                   direct_valid;
  logic                [    LINE_ADDR_W-1:0]              direct_line;
  logic                                                   direct_open;
  logic                                                   direct_taken;
  logic                                                   pass_valid;
  pass_req_t                                              pass_req;
  logic                                                   stage1_valid;
  logic                [       SF_SET_W-1:0]              stage1_sf_set;
  logic                [      SLC_SET_W-1:0]              stage1_slc_set;
  logic                                                   stage3_valid;
  pass_kind_e                                             stage3_kind;
  logic                [    DBUF_LINE_W-1:0]              stage3_owner;
  logic                [                7:0]              pass_count;
  logic                [                7:0]              idle_count;
  logic                [                7:0]              hazard_stall_count;

  always_comb begin
    entry_ready = '0;
    second_request = '0;
    second_kind = '{default: PASS_UNDO};
    entry_line = '0;
    entry_ready[DEPTH-1:0] = ready_q;
    second_request[DEPTH-1:0] = second_q;
    for (int e = 0; e < DEPTH; e++) entry_line[e] = line_q[e];
  end

  // A direct load is an allocation whose line is clear, offered in any cycle
  assign direct_valid = direct_offer;
  assign direct_line  = LINE_ADDR_W'(direct_line_offer);

  jun_pocq_pick #(
      .CFG      (CFG),
      .COUNTER_W(8)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_ready        (entry_ready),
      .second_request     (second_request),
      .second_kind        (second_kind),
      .entry_line         (entry_line),
      .victim_request     (victim_q),
      .victim_line        (victim_line_q),
      .putback_request    (putback_q),
      .putback_line       (putback_line_q),
      .direct_valid       (direct_valid),
      .direct_entry       ('0),
      .direct_line        (direct_line),
      .request_pick       (request_pick),
      .direct_open        (direct_open),
      .direct_taken       (direct_taken),
      .second_grant_valid (second_grant_valid),
      .second_grant_entry (second_grant_entry),
      .victim_grant_valid (victim_grant_valid),
      .victim_grant_index (victim_grant_index),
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

  // TURN HOLD
  // Consecutive cycles before this one in which the requester now holding the turn held it
  // without being picked
  logic             turn_waits;
  logic [ARB_N-1:0] holder_q;
  logic [      3:0] hold_q;

  logic [ARB_N-1:0] requesting_all;
  logic             turn_kept;  // the unit holds the turn for the requester that waited
  logic [ARB_N-1:0] turn_holder;

  assign turn_kept = u_dut.turn_mask_q != '1;
  assign turn_holder = turn_kept ? u_dut.turn_mask_q : '0;

  assign turn_waits = u_dut.turn_valid && !u_dut.turn_served;
  assign requesting_all = {putback_q, victim_q, entry_ready | second_request};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holder_q <= '0;
      hold_q   <= '0;
    end else begin
      holder_q <= turn_waits ? u_dut.turn_grant : '0;
      if (!turn_waits) hold_q <= '0;
      else if (u_dut.turn_grant == holder_q) hold_q <= (hold_q == '1) ? hold_q : hold_q + 1'b1;
      else hold_q <= 4'd1;
    end
  end

`ifdef FV_PICK_WAIT
  // WATCHED ENTRY
  // One entry, chosen freely in the reset cycle, is watched through the run. The wait counts
  // the cycles before this one in which it was ready and not picked, and the groups are those
  // that held a requester in any cycle of the wait, this one included.
  logic [INDEX_W-1:0]       watched_q;
  logic [ARB_N-1:0]         requesting;
  logic [GROUPS-1:0]        group_busy;
  logic [GROUPS-1:0]        wait_groups_q;
  logic [GROUPS-1:0]        groups_met;
  logic [3:0]               groups_seen;
  logic [WAIT_W-1:0]        wait_q;
  logic                     watched_ready;

  always_ff @(posedge clk) begin
    if (!reset_done_q) watched_q <= INDEX_W'(watched_offer);
  end

  always_comb begin
    requesting = requesting_all;
    for (int g = 0; g < GROUPS; g++) begin
      group_busy[g] = 1'b0;
      for (int i = g * GROUP_SIZE; i < (g + 1) * GROUP_SIZE && i < ARB_N; i++) begin
        if (requesting[i]) group_busy[g] = 1'b1;
      end
    end
    groups_met = wait_groups_q | group_busy;
    groups_seen = '0;
    for (int g = 0; g < GROUPS; g++) groups_seen += 4'(groups_met[g]);
  end

  assign watched_ready = int'(watched_q) < DEPTH && ready_q[watched_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q        <= '0;
      wait_groups_q <= '0;
    end else if (!watched_ready || request_pick[watched_q]) begin
      wait_q        <= '0;
      wait_groups_q <= '0;
    end else begin
      wait_q        <= (wait_q == '1) ? wait_q : wait_q + 1'b1;
      wait_groups_q <= groups_met;
    end
  end

  // TURNS IN THE WAIT
  // Turns served in the wait, those of the watched entry's group, the other groups served since
  // that group was last served, and the cycles since the last turn was served
  localparam int unsigned MEMBER_W = $clog2(GROUP_SIZE);

  logic [GROUPS-1:0]       watched_group;
  logic [MEMBER_W-1:0]     watched_member;
  logic [GROUPS-1:0]       served_group;
  logic [7:0]              serves_q;
  logic [3:0]              visits_q;
  logic [GROUPS-1:0]       round_q;
  logic [3:0]              since_q;

  assign watched_group = GROUPS'(1) << (watched_q / GROUP_SIZE);
  assign watched_member = MEMBER_W'(watched_q % GROUP_SIZE);
  assign served_group = u_dut.turn_served ? u_dut.group_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serves_q <= '0;
      visits_q <= '0;
      round_q  <= '0;
      since_q  <= '0;
    end else if (!watched_ready || request_pick[watched_q]) begin
      serves_q <= '0;
      visits_q <= '0;
      round_q  <= '0;
      since_q  <= '0;
    end else begin
      serves_q <= serves_q + 8'(u_dut.turn_served);
      since_q  <= u_dut.turn_served ? '0 : since_q + 1'b1;
      if ((served_group & watched_group) != '0) begin
        visits_q <= visits_q + 1'b1;
        round_q  <= '0;
      end else begin
        round_q <= round_q | served_group;
      end
    end
  end

  // INDUCTION HELPERS
  // Each arbiter's pointer is the set of requesters above the last one served. The groups
  // served since the watched group lie between that group and the group pointer, and the
  // members of the watched group that are still ahead of the entry bound its visits.
  logic [GROUPS-1:0][GROUP_SIZE-1:0] member_after;
  logic [GROUPS-1:0]                 group_after;
  logic [GROUP_SIZE-1:0]             watched_after;
  logic                              pointers_sane;
  logic [GROUPS-1:0]                 between;  // groups from the watched one to the last served
  logic [3:0]                        ahead;  // members of the watched group served before it
  logic [3:0]                        round_count;
  logic [GROUPS-1:0]                 holder_group;
  logic [GROUP_SIZE-1:0]             holder_member;
  logic                              holder_ahead;
  logic                              init_sane;  // the one init pass is issued before it shows

  for (genvar g = 0; g < GROUPS; g++) begin : gen_after
    assign member_after[g] = u_dut.gen_turn_group[g].u_member_arb.after_last_q;
  end

  assign group_after = u_dut.u_group_arb.after_last_q;
  assign watched_after = member_after[watched_q/GROUP_SIZE];

  always_comb begin
    pointers_sane = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      for (int i = 0; i + 1 < GROUP_SIZE; i++) begin
        if (member_after[g][i] && !member_after[g][i+1]) pointers_sane = 1'b0;
      end
      if (g + 1 < GROUPS && group_after[g] && !group_after[g+1]) pointers_sane = 1'b0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      if ((group_after & watched_group) == '0) begin
        between[g] = (GROUPS'(1) << g) > watched_group && !group_after[g];
      end else begin
        between[g] = (GROUPS'(1) << g) > watched_group || !group_after[g];
      end
    end
    ahead = '0;
    for (int i = 0; i < GROUP_SIZE; i++) begin
      if (MEMBER_W'(i) != watched_member) begin
        if (watched_after[watched_member]) begin
          ahead += 4'(watched_after[i] && MEMBER_W'(i) < watched_member);
        end else begin
          ahead += 4'(watched_after[i] || MEMBER_W'(i) < watched_member);
        end
      end
    end
    init_sane = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (u_dut.stage_valid_q[k] && u_dut.stage_req_q[k].kind == PASS_INIT && !u_dut.init_issued_q) begin
        init_sane = 1'b0;
      end
    end
    round_count = '0;
    for (int g = 0; g < GROUPS; g++) round_count += 4'(round_q[g]);
    holder_group = '0;
    holder_member = '0;
    for (int i = 0; i < ARB_N; i++) begin
      if (turn_holder[i]) begin
        holder_group[i/GROUP_SIZE] = 1'b1;
        holder_member[i%GROUP_SIZE] = 1'b1;
      end
    end
    // The holder is the watched entry or comes before it in the round
    holder_ahead = (holder_group & between) == '0;
    if (holder_group == watched_group) begin
      for (int i = 0; i < GROUP_SIZE; i++) begin
        if (holder_member[i] && MEMBER_W'(i) != watched_member) begin
          if (watched_after[watched_member]) begin
            holder_ahead = holder_ahead && watched_after[i] && MEMBER_W'(i) < watched_member;
          end else begin
            holder_ahead = holder_ahead && (watched_after[i] || MEMBER_W'(i) < watched_member);
          end
        end
      end
    end
  end
`endif

  // PROPERTIES
  always_comb begin
    if (reset_done_q && rst_n) begin
`ifndef FV_PICK_WAIT
      // A requester that waited with the turn keeps it while it asks, and is picked within six
      // cycles of taking it
      a_turn_kept : assert ((requesting_all & holder_q) == '0 || u_dut.turn_grant == holder_q);
      a_turn_hold : assert (!turn_waits || int'(hold_q) < HOLD_CYCLES - 1);
`else
      // The two properties above, proved by pocq_pick_turn on this harness, are taken as given.
      m_turn_kept : assume ((requesting_all & holder_q) == '0 || u_dut.turn_grant == holder_q);
      m_turn_hold : assume (!turn_waits || int'(hold_q) < HOLD_CYCLES - 1);

      h_holder : assert (hold_q <= 4'(HOLD_CYCLES - 1)
                         && (turn_kept ? holder_q == turn_holder : holder_q == '0)
                         && turn_kept == (holder_q != '0) && turn_kept == (hold_q != '0) && (holder_q & (holder_q - 1'b1)) == '0
                         && (holder_q & ~requesting_all) == '0 && pointers_sane
                         && (ready_q & second_q) == '0 && init_sane && u_dut.init_set_q == '0 && (!init_done || u_dut.init_issued_q)
                         && (init_done || requesting_all == '0));
      if (watched_ready) begin
        h_wait : assert (32'(wait_q) <= HOLD_CYCLES * 32'(serves_q) + 32'(since_q)
                         && since_q <= hold_q);
        h_serves : assert (32'(serves_q) <= 32'(visits_q) * 32'(groups_seen) + 32'(round_count)
                           && 32'(visits_q) + 32'(round_count) <= 32'(serves_q)
                           && (round_q & ~wait_groups_q) == '0 && (round_q & watched_group) == '0
                           && (round_q & ~between) == '0);
        h_visits : assert (32'(visits_q) + 32'(ahead) <= GROUP_SIZE - 1);
        h_lock : assert (!turn_kept || serves_q == '0 || holder_ahead);
      end

      // Pick wait of the interface specification, 48 cycles per group holding a requester
      a_pick_wait : assert (!watched_ready || int'(wait_q) + 1 <= 48 * int'(groups_seen));
`endif
    end
  end

endmodule
