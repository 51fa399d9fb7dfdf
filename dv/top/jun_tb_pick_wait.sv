// Pick-wait bound of a ready tracker entry, bound into jun_pocq_pick.
module jun_tb_pick_wait
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter int unsigned CYCLES_PER_GROUP = 48
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [        TRACKER_MAX-1:0] entry_ready,
    input logic [        TRACKER_MAX-1:0] second_request,
    input logic [CFG.sf_victim_depth-1:0] victim_request,
    input logic [    CFG.evict_depth-1:0] putback_request,
    input logic [        TRACKER_MAX-1:0] request_pick
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned Requesters = TRACKER_MAX + SF_VICTIM_MAX + EVICT_MAX;
  localparam int unsigned Groups = Requesters / GroupSize;
  localparam int unsigned CountW = 32;

  // REQUESTERS BY GROUP
  // Numbered as the specification gives them: entries, then SF victim buffer
  // entries, then eviction queue entries.
  logic [Requesters-1:0] requesting;
  logic [    Groups-1:0] group_busy;

  always_comb begin
    requesting = '0;
    requesting[TRACKER_MAX-1:0] = entry_ready | second_request;
    requesting[TRACKER_MAX+:CFG.sf_victim_depth] = victim_request;
    requesting[TRACKER_MAX+SF_VICTIM_MAX+:CFG.evict_depth] = putback_request;
    for (int group = 0; group < Groups; group++) begin
      group_busy[group] = requesting[group*GroupSize+:GroupSize] != '0;
    end
  end

  // WAIT PER ENTRY
  // G counts the groups that held a requester in any cycle of the wait.
  logic [TRACKER_MAX-1:0][CountW-1:0] wait_cycles;  // ready cycles before this one
  logic [TRACKER_MAX-1:0][Groups-1:0] wait_groups;
  logic [TRACKER_MAX-1:0][Groups-1:0] groups_met;
  logic [TRACKER_MAX-1:0][CountW-1:0] groups_seen;
  logic [TRACKER_MAX-1:0][CountW-1:0] bound;
  logic [TRACKER_MAX-1:0]             overdue;
  logic [TRACKER_MAX-1:0]             reported;  // once a wait
  logic [     CountW-1:0]             longest_wait;
  logic [     CountW-1:0]             longest_bound;
  logic [     CountW-1:0]             picks_waited;  // picks after a wait of a cycle or more

  always_comb begin
    for (int entry = 0; entry < TRACKER_MAX; entry++) begin
      groups_met[entry] = wait_groups[entry] | group_busy;
      groups_seen[entry] = '0;
      for (int group = 0; group < Groups; group++) begin
        groups_seen[entry] += CountW'(groups_met[entry][group]);
      end
      bound[entry] = CYCLES_PER_GROUP * groups_seen[entry];
      overdue[entry] = entry_ready[entry] && !reported[entry] && wait_cycles[entry] + 1 > bound[entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles   <= '0;
      wait_groups   <= '0;
      reported      <= '0;
      longest_wait  <= '0;
      longest_bound <= '0;
      picks_waited  <= '0;
    end else begin
      for (int entry = 0; entry < TRACKER_MAX; entry++) begin
        if (!entry_ready[entry] || request_pick[entry]) begin
          wait_cycles[entry] <= '0;
          wait_groups[entry] <= '0;
          reported[entry] <= 1'b0;
        end else begin
          wait_cycles[entry] <= wait_cycles[entry] + 1;
          wait_groups[entry] <= groups_met[entry];
          if (overdue[entry]) reported[entry] <= 1'b1;
        end
        if (entry_ready[entry] && request_pick[entry] && wait_cycles[entry] != '0) begin
          picks_waited <= picks_waited + 1;
          if (wait_cycles[entry] + 1 > longest_wait) begin
            longest_wait  <= wait_cycles[entry] + 1;
            longest_bound <= bound[entry];
          end
        end
      end
    end
  end

  final
    $display(
        "pick wait: %0d picks after a wait, longest %0d cycles against a bound of %0d",
        picks_waited,
        longest_wait,
        longest_bound
    );

  // ASSERTIONS

  logic [TRACKER_MAX-1:0][CountW-1:0] waited;  // for the message, this cycle included

  always_comb
    for (int entry = 0; entry < TRACKER_MAX; entry++) waited[entry] = wait_cycles[entry] + 1;

  // Assertion failures alone do not fail a run in every simulator, so each one
  // is also counted into the test's error total.
  for (genvar entry = 0; entry < TRACKER_MAX; entry++) begin : gen_check
    a_pick_wait :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !overdue[entry])
    else begin
      jun_tb_pkg::bound_check_errors++;
      $error("pick wait: entry %0d ready for %0d cycles, bound %0d", entry,
             $sampled(waited[entry]), $sampled(bound[entry]));
    end
  end

endmodule
