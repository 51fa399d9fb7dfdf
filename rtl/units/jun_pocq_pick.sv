// Pick stage of the request pipeline, with its hazard filter and the init sweep.
module jun_pocq_pick #(
    parameter jun_pkg::jun_cfg_t CFG = jun_pkg::JUN_CFG_DEFAULT,
    parameter type pass_req_t = jun_pkg::pass_req_t,
    parameter int unsigned COUNTER_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Tracker candidates
    input logic                [jun_pkg::TRACKER_MAX-1:0]                           entry_ready,
    input logic                [jun_pkg::TRACKER_MAX-1:0]                           second_request,
    input jun_pkg::pass_kind_e [jun_pkg::TRACKER_MAX-1:0]                           second_kind,
    input logic                [jun_pkg::TRACKER_MAX-1:0][jun_pkg::LINE_ADDR_W-1:0] entry_line,

    // SF victim-buffer candidates
    input logic [CFG.sf_victim_depth-1:0]                           victim_request,
    input logic [CFG.sf_victim_depth-1:0][jun_pkg::LINE_ADDR_W-1:0] victim_line,

    // Put-back candidates of the eviction queue
    input logic [CFG.evict_depth-1:0]                           putback_request,
    input logic [CFG.evict_depth-1:0][jun_pkg::LINE_ADDR_W-1:0] putback_line,

    // Newly allocated entry
    input logic                            direct_valid,
    input logic [    jun_pkg::ENTRY_W-1:0] direct_entry,
    input logic [jun_pkg::LINE_ADDR_W-1:0] direct_line,

    // Grants, all in the pick cycle (request_pick leaves out the direct load)
    output logic [          jun_pkg::TRACKER_MAX-1:0] request_pick,
    output logic                                      direct_open,
    output logic                                      direct_taken,
    output logic                                      second_grant_valid,
    output logic [              jun_pkg::ENTRY_W-1:0] second_grant_entry,
    output logic                                      victim_grant_valid,
    output logic [$clog2(jun_pkg::SF_VICTIM_MAX)-1:0] victim_grant_index,
    output logic                                      putback_grant_valid,
    output logic [    $clog2(jun_pkg::EVICT_MAX)-1:0] putback_grant_index,

    // Pick register (P0) and its copies down the pipeline
    output logic                                           pass_valid,
    output pass_req_t                                      pass_req,
    output logic                                           stage1_valid,
    output logic                [   jun_pkg::SF_SET_W-1:0] stage1_sf_set,
    output logic                [  jun_pkg::SLC_SET_W-1:0] stage1_slc_set,
    output logic                                           stage3_valid,
    output jun_pkg::pass_kind_e                            stage3_kind,
    output logic                [jun_pkg::DBUF_LINE_W-1:0] stage3_owner,
    output logic                                           init_done,

    // Event counters
    output logic [COUNTER_W-1:0] pass_count,
    output logic [COUNTER_W-1:0] idle_count,
    output logic [COUNTER_W-1:0] hazard_stall_count
);

  import jun_pkg::*;

  localparam int unsigned VICTIM_DEPTH = CFG.sf_victim_depth;
  localparam int unsigned VICTIM_W = $clog2(SF_VICTIM_MAX);
  localparam int unsigned EVICT_DEPTH = CFG.evict_depth;
  localparam int unsigned EVICT_W = $clog2(EVICT_MAX);
  localparam int unsigned PUTBACK_BASE = TRACKER_MAX + VICTIM_DEPTH;
  localparam int unsigned ARB_N = PUTBACK_BASE + EVICT_DEPTH;
  localparam int unsigned ARB_INDEX_W = $clog2(ARB_N);
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned MEMBER_W = $clog2(GROUP_SIZE);
  localparam int unsigned GROUPS = (ARB_N + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned ALL_SETS = (CFG.sf_sets > CFG.slc_sets) ? CFG.sf_sets : CFG.slc_sets;
  localparam int unsigned INIT_PASSES = (CFG.init_sets != 0) ? CFG.init_sets : ALL_SETS;
  localparam int unsigned INIT_W = (INIT_PASSES > 1) ? $clog2(INIT_PASSES) : 1;
  localparam logic [SF_SET_W-1:0] SF_SET_MASK = SF_SET_W'(CFG.sf_sets - 1);
  localparam logic [SLC_SET_W-1:0] SLC_SET_MASK = SLC_SET_W'(CFG.slc_sets - 1);
  localparam logic [SF_SET_W-1:0] SF_BANK_MASK = SF_SET_W'(CFG.sf_banks - 1);
  localparam logic [SLC_SET_W-1:0] TAG_BANK_MASK = SLC_SET_W'(CFG.slc_tag_banks - 1);
  localparam logic [INIT_W-1:0] INIT_LAST = INIT_W'(INIT_PASSES - 1);

  function automatic logic [ARB_INDEX_W-1:0] encode_grant(input logic [ARB_N-1:0] onehot);
    logic [ARB_INDEX_W-1:0] index;
    index = '0;
    for (int i = 0; i < ARB_N; i++) begin
      if (onehot[i]) index = index | ARB_INDEX_W'(i);
    end
    return index;
  endfunction

  // PIPELINE COPIES
  // Index 0 is the pick register, so stage 0 is P0.
  logic      [3:0]                stage_valid_q;
  pass_req_t                      stage_req_q   [4];
  logic      [2:0][ SF_SET_W-1:0] ahead_sf_set;
  logic      [2:0][SLC_SET_W-1:0] ahead_slc_set;

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      ahead_sf_set[s]  = stage_req_q[s].sf_set;
      ahead_slc_set[s] = stage_req_q[s].slc_set;
    end
  end

  // HAZARD FILTER
  // Sets are the low line-address bits and banks the low set bits. A pass picked in cycle t
  // reads its RAMs at the edge ending t+1, and a pass picked in cycle u writes them at the
  // edge ending u+4. A candidate therefore must not share a set with P0, P1 or P2, and must
  // not share an SF or tag bank with P2, whose write meets its read. The pass in P3 writes
  // before the candidate reads, so it is not compared.
  function automatic logic behind_pass(input logic [SF_SET_W-1:0] sf_low,
                                       input logic [SLC_SET_W-1:0] slc_low, input logic [2:0] valid,
                                       input logic [2:0][SF_SET_W-1:0] sf_set,
                                       input logic [2:0][SLC_SET_W-1:0] slc_set);
    logic same_set;
    logic same_bank;
    same_set = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (valid[s] && (sf_set[s] == (sf_low & SF_SET_MASK)
                       || slc_set[s] == (slc_low & SLC_SET_MASK))) begin
        same_set = 1'b1;
      end
    end
    same_bank = valid[2] && (((sf_set[2] ^ sf_low) & SF_BANK_MASK) == '0
                             || ((slc_set[2] ^ slc_low) & TAG_BANK_MASK) == '0);
    return same_set || same_bank;
  endfunction

  logic [TRACKER_MAX-1:0] entry_hazard;
  logic [VICTIM_DEPTH-1:0] victim_hazard;
  logic [EVICT_DEPTH-1:0] putback_hazard;
  logic direct_hazard;
  logic init_hazard;

  logic [INIT_W-1:0] init_set_q;
  logic init_issued_q;
  logic [LINE_ADDR_W-1:0] init_line;

  assign init_line = LINE_ADDR_W'(init_set_q);

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      entry_hazard[e] = behind_pass(
        entry_line[e][SF_SET_W-1:0],
        entry_line[e][SLC_SET_W-1:0],
        stage_valid_q[2:0],
        ahead_sf_set,
        ahead_slc_set
      );
    end
    for (int k = 0; k < VICTIM_DEPTH; k++) begin
      victim_hazard[k] = behind_pass(
        victim_line[k][SF_SET_W-1:0],
        victim_line[k][SLC_SET_W-1:0],
        stage_valid_q[2:0],
        ahead_sf_set,
        ahead_slc_set
      );
    end
    for (int k = 0; k < EVICT_DEPTH; k++) begin
      putback_hazard[k] = behind_pass(
        putback_line[k][SF_SET_W-1:0],
        putback_line[k][SLC_SET_W-1:0],
        stage_valid_q[2:0],
        ahead_sf_set,
        ahead_slc_set
      );
    end
    direct_hazard = behind_pass(
      direct_line[SF_SET_W-1:0],
      direct_line[SLC_SET_W-1:0],
      stage_valid_q[2:0],
      ahead_sf_set,
      ahead_slc_set
    );
    init_hazard = behind_pass(
      init_line[SF_SET_W-1:0],
      init_line[SLC_SET_W-1:0],
      stage_valid_q[2:0],
      ahead_sf_set,
      ahead_slc_set
    );
  end

  // ROUND ROBIN
  // The turn passes round the requesters whether or not they are held by a hazard, and moves
  // on only when the requester holding it is picked. While that requester is held, the
  // lowest eligible requester takes the cycle. A plain round robin over the filtered
  // requests can lock into step with the bank hazards and pass one requester over forever.
  // A held requester keeps the turn. Otherwise a requester that rises ahead of it in the round
  // takes the turn, the held one can then leave as the lowest eligible, and a run of such
  // requesters keeps the turn from ever reaching the requesters behind them.
  logic [TRACKER_MAX-1:0] entry_wants;
  logic [ARB_N-1:0] raw_request;
  logic [ARB_N-1:0] arb_request;
  logic [ARB_N-1:0] turn_grant;
  logic [ARB_INDEX_W-1:0] turn_index;
  logic turn_valid;
  logic turn_served;
  logic [ARB_N-1:0] first_eligible;
  logic [ARB_N-1:0] arb_grant;
  logic [ARB_INDEX_W-1:0] arb_grant_index;
  logic arb_grant_valid;
  logic held_back;

  assign entry_wants = entry_ready | second_request;

  always_comb begin
    raw_request = '0;
    if (init_issued_q) raw_request = {putback_request, victim_request, entry_wants};
  end

  assign arb_request = raw_request & ~{putback_hazard, victim_hazard, entry_hazard};

  // The mask is the held requester alone, or every requester. It is kept as one flop per
  // requester so that the turn arbiters see a single gate more. A holder that stops asking
  // leaves a cycle with no turn.
  logic [ARB_N-1:0] turn_mask_q;
  logic [ARB_N-1:0] turn_request;

  assign turn_request = raw_request & turn_mask_q;

  // The turn is kept by two levels of round robin, over groups of eight requesters and
  // within the group holding the turn, so that no carry chain runs over all of them.
  logic [GROUPS-1:0][GROUP_SIZE-1:0] member_request;
  logic [GROUPS-1:0][GROUP_SIZE-1:0] member_grant;
  logic [GROUPS-1:0][MEMBER_W-1:0] member_index;
  logic [GROUPS-1:0] group_request;
  logic [GROUPS-1:0] group_grant;
  logic [GROUP_W-1:0] group_index;

  always_comb begin
    member_request = '0;
    member_request[ARB_N/GROUP_SIZE-1:0] = turn_request[ARB_N/GROUP_SIZE*GROUP_SIZE-1:0];
    for (int i = ARB_N / GROUP_SIZE * GROUP_SIZE; i < ARB_N; i++) begin
      member_request[i/GROUP_SIZE][i%GROUP_SIZE] = turn_request[i];
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : gen_turn_group
    jun_rr_arb #(
        .N(GROUP_SIZE)
    ) u_member_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (member_request[g]),
        .advance    (turn_served && group_grant[g]),
        .grant      (member_grant[g]),
        .grant_index(member_index[g]),
        .grant_valid(group_request[g])
    );
  end

  jun_rr_arb #(
      .N(GROUPS)
  ) u_group_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (group_request),
      .advance    (turn_served),
      .grant      (group_grant),
      .grant_index(group_index),
      .grant_valid(turn_valid)
  );

  always_comb begin
    turn_grant = '0;
    for (int i = 0; i < ARB_N; i++) begin
      turn_grant[i] = group_grant[i/GROUP_SIZE] && member_grant[i/GROUP_SIZE][i%GROUP_SIZE];
    end
  end

  assign turn_index = {group_index, member_index[group_index]};

  assign turn_served = turn_valid && |(turn_grant & arb_request);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_mask_q <= '1;
    end else begin
      turn_mask_q <= (turn_valid && !turn_served) ? turn_grant : '1;
    end
  end

  assign first_eligible = arb_request & (~arb_request + 1'b1);
  assign arb_grant = turn_served ? turn_grant : first_eligible;
  assign arb_grant_index = turn_served ? turn_index : encode_grant(first_eligible);
  assign arb_grant_valid = |arb_request;

  assign held_back = |(raw_request & ~arb_request) || (direct_valid && direct_hazard);

  // WINNER
  logic granted_entry;
  logic granted_victim;
  logic granted_putback;
  logic [EVICT_W-1:0] granted_putback_index;
  logic granted_first;
  logic [ENTRY_W-1:0] granted_index;
  logic [LINE_ADDR_W-1:0] granted_line;
  pass_kind_e granted_kind;

  assign granted_entry   = |arb_grant[TRACKER_MAX-1:0];
  assign granted_victim  = |arb_grant[TRACKER_MAX+:VICTIM_DEPTH];
  assign granted_putback = |arb_grant[PUTBACK_BASE+:EVICT_DEPTH];

  always_comb begin
    granted_putback_index = '0;
    for (int k = 0; k < EVICT_DEPTH; k++) begin
      if (arb_grant[PUTBACK_BASE+k]) granted_putback_index = granted_putback_index | EVICT_W'(k);
    end
  end
  assign granted_index = arb_grant_index[ENTRY_W-1:0];
  assign granted_first = |(arb_grant[TRACKER_MAX-1:0] & entry_ready);

  always_comb begin
    granted_line = '0;
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (arb_grant[e]) granted_line = granted_line | entry_line[e];
    end
    for (int k = 0; k < VICTIM_DEPTH; k++) begin
      if (arb_grant[TRACKER_MAX+k]) granted_line = granted_line | victim_line[k];
    end
    for (int k = 0; k < EVICT_DEPTH; k++) begin
      if (arb_grant[PUTBACK_BASE+k]) granted_line = granted_line | putback_line[k];
    end
  end

  // Kinds are muxed by the one-hot grant, which settles before the encoded index
  logic [$bits(pass_kind_e)-1:0] granted_kind_bits;

  always_comb begin
    granted_kind_bits = granted_putback ? PASS_PUTBACK
        : (granted_entry ? PASS_REQUEST : PASS_SF_VICTIM);
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (arb_grant[e] && !entry_ready[e]) granted_kind_bits = granted_kind_bits | second_kind[e];
    end
  end

  assign granted_kind = pass_kind_e'(granted_kind_bits);

  // PICK
  logic init_pick;
  logic pick_valid;
  pass_req_t pick_req;
  logic [LINE_ADDR_W-1:0] pick_line;

  assign init_pick = !init_issued_q && !init_hazard;
  assign direct_open = init_issued_q && !arb_grant_valid && !direct_hazard;
  assign direct_taken = direct_open && direct_valid;
  assign pick_valid = init_pick || arb_grant_valid || direct_taken;

  always_comb begin
    pick_req = '0;
    if (!init_issued_q) begin
      pick_req.kind = PASS_INIT;
      pick_line = init_line;
    end else if (arb_grant_valid) begin
      pick_req.kind = granted_kind;
      pick_req.owner = granted_entry ? DBUF_LINE_W'(granted_index)
          : (granted_putback ? DBUF_LINE_W'(DBUF_EVICT_BASE) + DBUF_LINE_W'(granted_putback_index)
          : DBUF_LINE_W'(DBUF_SF_VICTIM_BASE) + DBUF_LINE_W'(victim_grant_index));
      pick_line = granted_line;
    end else begin
      pick_req.kind = PASS_REQUEST;
      pick_req.owner = DBUF_LINE_W'(direct_entry);
      pick_line = direct_line;
    end
    pick_req.line_addr = pick_line;
    pick_req.sf_set = pick_line[SF_SET_W-1:0] & SF_SET_MASK;
    pick_req.slc_set = pick_line[SLC_SET_W-1:0] & SLC_SET_MASK;
  end

  assign request_pick = arb_grant[TRACKER_MAX-1:0] & entry_ready;
  assign second_grant_valid = granted_entry && !granted_first;
  assign second_grant_entry = granted_index;
  assign victim_grant_valid = granted_victim;
  assign victim_grant_index = arb_grant_index[VICTIM_W-1:0];
  assign putback_grant_valid = granted_putback;
  assign putback_grant_index = granted_putback_index;

  // PIPELINE REGISTERS
  // The pick register loads every cycle and only its valid bit depends on the pick, so that
  // the late accept decision of a direct load reaches one flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      for (int s = 0; s < 4; s++) stage_req_q[s] <= '0;
    end else begin
      stage_valid_q  <= {stage_valid_q[2:0], pick_valid};
      stage_req_q[0] <= pick_req;
      for (int s = 1; s < 4; s++) stage_req_q[s] <= stage_req_q[s-1];
    end
  end

  assign pass_valid = stage_valid_q[0];
  assign pass_req = stage_req_q[0];
  assign stage1_valid = stage_valid_q[1];
  assign stage1_sf_set = stage_req_q[1].sf_set;
  assign stage1_slc_set = stage_req_q[1].slc_set;
  assign stage3_valid = stage_valid_q[3];
  assign stage3_kind = stage_req_q[3].kind;
  assign stage3_owner = stage_req_q[3].owner;

  // INIT SWEEP
  // One counter walks the larger of the two set counts. The smaller array wraps and sees
  // its sets written more than once, which is harmless while nothing else runs.
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_set_q <= '0;
      init_issued_q <= 1'b0;
      init_done_q <= 1'b0;
    end else begin
      if (init_pick) begin
        if (init_set_q == INIT_LAST) init_issued_q <= 1'b1;
        else init_set_q <= init_set_q + 1'b1;
      end
      if (stage_valid_q[3] && stage_req_q[3].kind == PASS_INIT
          && stage_req_q[3].line_addr == LINE_ADDR_W'(INIT_LAST)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

  // COUNTERS
  // The pick cycle's events are registered before they are counted, so that the direct load
  // does not run into the counter carry chains. The counts trail the picks by a cycle.
  logic                 count_pass_q;
  logic                 count_idle_q;
  logic                 count_stall_q;
  logic [COUNTER_W-1:0] pass_count_q;
  logic [COUNTER_W-1:0] idle_count_q;
  logic [COUNTER_W-1:0] hazard_stall_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_pass_q  <= 1'b0;
      count_idle_q  <= 1'b0;
      count_stall_q <= 1'b0;
    end else begin
      count_pass_q  <= init_done_q && pick_valid;
      count_idle_q  <= init_done_q && !pick_valid;
      count_stall_q <= init_done_q && !pick_valid && held_back;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_count_q <= '0;
      idle_count_q <= '0;
      hazard_stall_count_q <= '0;
    end else begin
      if (count_pass_q) pass_count_q <= pass_count_q + 1'b1;
      if (count_idle_q) idle_count_q <= idle_count_q + 1'b1;
      if (count_stall_q) hazard_stall_count_q <= hazard_stall_count_q + 1'b1;
    end
  end

  assign pass_count = pass_count_q;
  assign idle_count = idle_count_q;
  assign hazard_stall_count = hazard_stall_count_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  logic [3:0][ SF_SET_W-1:0] stage_sf_set;
  logic [3:0][SLC_SET_W-1:0] stage_slc_set;

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      stage_sf_set[s]  = stage_req_q[s].sf_set;
      stage_slc_set[s] = stage_req_q[s].slc_set;
    end
  end

  if (CFG.init_sets > ALL_SETS) begin : gen_init_sets_check
    $error("jun_pocq_pick: init sweep of %0d sets, past the %0d sets of the arrays", CFG.init_sets,
           ALL_SETS);
  end

  a_one_pick_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {init_pick, arb_grant_valid, direct_taken}
  ));

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      arb_grant
  ) && (arb_grant_valid == |arb_grant));

  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_grant_valid |-> arb_grant[arb_grant_index]);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_grant & ~arb_request) == '0);

  a_no_set_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q[0] |-> !behind_pass(
      stage_sf_set[0],
      stage_slc_set[0],
      {
        1'b0, stage_valid_q[2:1]
      },
      stage_sf_set[3:1],
      stage_slc_set[3:1]
  ));

  a_no_bank_meet :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q[0] |-> !behind_pass(
      stage_sf_set[0],
      stage_slc_set[0],
      {
        stage_valid_q[3], 2'b00
      },
      stage_sf_set[3:1],
      stage_slc_set[3:1]
  ));

  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_issued_q |-> !arb_grant_valid && !direct_taken);

  a_second_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_grant_valid |-> second_request[second_grant_entry]);

  // Turn hold
  // A requester that waited with the turn keeps it while it asks, and is picked within six cycles
  // of taking it, its pick included. The count holds the cycles before this one in which the
  // present holder waited.
  logic             turn_waits;
  logic [ARB_N-1:0] waiting_holder_q;
  logic [      2:0] holder_waits_q;

  assign turn_waits = turn_valid && !turn_served;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_holder_q <= '0;
      holder_waits_q   <= '0;
    end else begin
      waiting_holder_q <= turn_waits ? turn_grant : '0;
      if (!turn_waits) holder_waits_q <= '0;
      else if (turn_grant != waiting_holder_q) holder_waits_q <= 3'd1;
      else if (holder_waits_q != '1) holder_waits_q <= holder_waits_q + 1'b1;
    end
  end

  a_turn_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (raw_request & waiting_holder_q) != '0 |-> turn_grant == waiting_holder_q);

  a_turn_hold :
  assert property (@(posedge clk) disable iff (!rst_n) turn_waits |-> holder_waits_q < 3'd5);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
