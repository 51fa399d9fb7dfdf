// Exclusive monitor, looked up along the request pipeline and updated by the P3 decision.
module jun_rxreq_excl
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type pass_req_t = jun_pkg::pass_req_t,
    parameter type req_info_t = jun_pkg::req_info_t
) (
    input logic clk,
    input logic rst_n,

    // Pick register, valid in P0. Only the kind, entry and line are read.
    input logic      pass_valid,
    // verilator lint_off UNUSEDSIGNAL
    input pass_req_t pass_req,
    // verilator lint_on UNUSEDSIGNAL

    // Tracker entries, read in P1
    input req_info_t [TRACKER_MAX-1:0] entry_info,

    // P3 result and update
    output excl_result_t excl_result,
    input  logic         excl_update   // the request pass in P3 is taken
);

  localparam int unsigned Entries = CFG.excl_entries;

  typedef struct packed {
    excl_agent_t            agent;
    logic [LINE_ADDR_W-1:0] line;
    excl_kind_e             kind;
    logic                   clears;
  } key_t;

  // MONITOR STATE
  logic        [    Entries-1:0]                  valid_q;
  excl_agent_t [    Entries-1:0]                  agent_q;
  logic        [    Entries-1:0][LINE_ADDR_W-1:0] line_q;
  logic        [    Entries-1:0][    Entries-1:0] older_q;  // [i][j]: i was set before j

  // P1: TRACKER READ
  logic                                           p1_valid_q;
  logic        [    ENTRY_W-1:0]                  p1_entry_q;
  logic        [LINE_ADDR_W-1:0]                  p1_line_q;
  // verilator lint_off UNUSEDSIGNAL
  req_info_t                                      p1_info;
  // verilator lint_on UNUSEDSIGNAL
  key_t                                           p1_key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= pass_valid && pass_req.kind == PASS_REQUEST;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_valid) begin
      p1_entry_q <= pass_req.owner[ENTRY_W-1:0];
      p1_line_q  <= pass_req.line_addr;
    end
  end

  always_comb begin
    p1_info = entry_info[p1_entry_q];
    p1_key = '{
        agent: '{rn: p1_info.src_id[RN_ID_W-1:0], lpid: p1_info.lpid},
        line: p1_line_q,
        kind: excl_kind(p1_info.opcode, p1_info.info.flow, p1_info.info.snoopable, p1_info.excl),
        clears: excl_store_clears(p1_info.opcode, p1_info.info.flow)
    };
  end

  // P2: CAM COMPARE
  logic               p2_valid_q;
  key_t               p2_q;
  logic [Entries-1:0] agent_match;
  logic [Entries-1:0] line_match;
  logic               p3_valid_q;
  key_t               p3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid_q) p2_q <= p1_key;
  end

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      agent_match[i] = valid_q[i] && agent_q[i] == p2_q.agent;
      line_match[i]  = valid_q[i] && line_q[i] == p2_q.line;
    end
  end

  // P2: PASS AHEAD
  // The pass in P3 writes at the end of this cycle. Its writes are folded into the result both
  // ways, and its update strobe, which comes late from the replay decision, only picks one.
  logic [Entries-1:0] write_set;  // entry the pass in P3 sets, if it is taken
  logic [Entries-1:0] write_any;  // entries it sets or clears
  logic               update;
  logic               ahead_agent;
  logic               ahead_line;
  logic [Entries-1:0] own_after;
  logic [Entries-1:0] on_line_after;
  logic               hit_before;
  logic               hit_after;

  assign ahead_agent = p3_q.agent == p2_q.agent;
  assign ahead_line  = p3_q.line == p2_q.line;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      own_after[i]     = write_any[i] ? write_set[i] && ahead_agent : agent_match[i];
      on_line_after[i] = write_any[i] ? write_set[i] && ahead_line : line_match[i];
    end
  end

  assign hit_before = (agent_match & line_match) != '0;
  assign hit_after  = (own_after & on_line_after) != '0;

  // P3: RESULT
  logic [Entries-1:0] own_q;  // the agent's entry
  logic [Entries-1:0] on_line_q;  // entries holding the line
  logic               hit_q;
  logic               own_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_q      <= p2_q;
      own_q     <= update ? own_after : agent_match;
      on_line_q <= update ? on_line_after : line_match;
      hit_q     <= update ? hit_after : hit_before;
    end
  end

  assign own_valid = own_q != '0;
  assign excl_result = '{
          load: p3_valid_q && p3_q.kind == EXCL_LOAD,
          store: p3_valid_q && p3_q.kind == EXCL_STORE,
          hit: p3_valid_q && hit_q
      };

  // P3: UPDATE
  // Clears are applied before the set, so an exclusive load that also clears may take an entry
  // it freed instead of replacing the oldest. The writes are chosen without the update strobe,
  // which only gates them.
  logic               store_passes;
  logic               store_fails;
  logic               sets;
  logic [Entries-1:0] clear_line;
  logic [Entries-1:0] clear_all;
  logic [Entries-1:0] free;
  logic [Entries-1:0] first_free;
  logic [Entries-1:0] oldest;
  logic [Entries-1:0] set_target;
  logic [Entries-1:0] set_mask;
  logic [Entries-1:0] clear_mask;

  assign update       = excl_update && p3_valid_q;
  assign store_passes = p3_q.kind == EXCL_STORE && hit_q;
  assign store_fails  = p3_q.kind == EXCL_STORE && !hit_q;
  assign sets         = p3_q.kind == EXCL_LOAD || store_fails;

  assign clear_line   = (p3_q.clears && !store_fails) ? on_line_q & ~own_q : '0;
  assign clear_all    = clear_line | (store_passes ? own_q : '0);
  // Only a load sets an entry and clears others at once
  assign free         = ~valid_q | ((p3_q.kind == EXCL_LOAD) ? clear_line : '0);

  always_comb begin
    first_free = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (free[i]) first_free = {{(Entries - 1) {1'b0}}, 1'b1} << i;
    end
    for (int i = 0; i < Entries; i++) begin
      oldest[i] = 1'b1;
      for (int j = 0; j < Entries; j++) begin
        if (j != i && older_q[j][i]) oldest[i] = 1'b0;
      end
    end
  end

  assign set_target = own_valid ? own_q : (free != '0 ? first_free : oldest);
  assign write_set  = sets ? set_target : '0;
  assign write_any  = write_set | clear_all;
  assign set_mask   = update ? write_set : '0;
  assign clear_mask = update ? clear_all : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      for (int i = 0; i < Entries; i++) begin
        for (int j = 0; j < Entries; j++) older_q[i][j] <= i < j;
      end
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (set_mask[i]) begin
          valid_q[i] <= 1'b1;
          for (int j = 0; j < Entries; j++) begin
            if (j != i) begin
              older_q[i][j] <= 1'b0;
              older_q[j][i] <= 1'b1;
            end
          end
        end else if (clear_mask[i]) begin
          valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (set_mask[i]) begin
        agent_q[i] <= p3_q.agent;
        line_q[i]  <= p3_q.line;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); one_entry_per_agent :
  assert property (p2_valid_q |-> $onehot0(agent_match))
  else $error("jun_rxreq_excl: agent %h holds entries %b", p2_q.agent, agent_match);

  update_in_pass :
  assert property (excl_update |-> p3_valid_q)
  else $error("jun_rxreq_excl: update without a request pass in P3");

  one_set :
  assert property (update && sets |-> $onehot(set_mask))
  else $error("jun_rxreq_excl: set writes entries %b", set_mask);

  one_oldest :
  assert property ($onehot(oldest))
  else $error("jun_rxreq_excl: age order names oldest entries %b", oldest);

  pass_clears_own :
  assert property (update && store_passes |-> set_mask == '0 && (clear_mask & own_q) == own_q)
  else $error("jun_rxreq_excl: passing store keeps its entry");

  // Reference monitor
  // One line per agent and no capacity. An agent that the monitor dropped for room may
  // fail where the reference would pass, but never the other way round.
  localparam int unsigned Agents = 2 ** $bits(excl_agent_t);

  logic [Agents-1:0]                  model_held_q;
  logic [LINE_ADDR_W-1:0]             model_line_q [Agents];
  logic                               model_own;

  assign model_own = model_held_q[p3_q.agent] && model_line_q[p3_q.agent] == p3_q.line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_held_q <= '0;
    end else if (update) begin
      for (int a = 0; a < Agents; a++) begin
        if (a != int'(p3_q.agent) && p3_q.clears && !store_fails
            && model_line_q[a] == p3_q.line) begin
          model_held_q[a] <= 1'b0;
        end
      end
      if (sets) begin
        model_held_q[p3_q.agent] <= 1'b1;
      end else if (store_passes) begin
        model_held_q[p3_q.agent] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update && sets) model_line_q[p3_q.agent] <= p3_q.line;
  end

  // The entry written by the last failing store
  logic                   failed_q;
  excl_agent_t            failed_agent_q;
  logic [LINE_ADDR_W-1:0] failed_line_q;
  logic                   failed_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) failed_q <= 1'b0;
    else failed_q <= update && store_fails;
  end

  always_ff @(posedge clk) begin
    failed_agent_q <= p3_q.agent;
    failed_line_q  <= p3_q.line;
  end

  always_comb begin
    failed_held = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (valid_q[i] && agent_q[i] == failed_agent_q && line_q[i] == failed_line_q) begin
        failed_held = 1'b1;
      end
    end
  end

  store_passes_on_own_entry :
  assert property (excl_result.store && excl_result.hit |-> model_own)
  else $error("jun_rxreq_excl: store of agent %h passes without its entry", p3_q.agent);

  failing_store_sets_own :
  assert property (failed_q |-> failed_held)
  else $error("jun_rxreq_excl: failing store of agent %h left no entry", failed_agent_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
