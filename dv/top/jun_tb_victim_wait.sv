// Wait bound of an SF victim buffer entry, bound into jun_sf_victim.
module jun_tb_victim_wait
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    localparam int unsigned Depth = CFG.sf_victim_depth,
    localparam int unsigned IndexWidth = $clog2(SF_VICTIM_MAX),
    localparam int unsigned EvictIndexWidth = $clog2(EVICT_MAX)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [           Depth-1:0]     entry_valid,
    input logic                            snoop_valid,
    input logic                            snoop_ready,
    input logic [     DBUF_LINE_W-1:0]     snoop_id,
    input logic                            snoop_done_valid,
    input logic [     DBUF_LINE_W-1:0]     snoop_done_id,
    input logic [           Depth-1:0]     pass_request,
    input logic                            pass_grant_valid,
    input logic [      IndexWidth-1:0]     pass_grant_index,
    input logic                            replay_valid,
    input logic [      IndexWidth-1:0]     replay_index,
    input logic                            replay_wait_evict,
    input logic [ EvictIndexWidth-1:0]     replay_evict_index,
    input logic [ CFG.evict_depth-1:0]     evict_free,
    input logic                            release_valid,
    input logic [      IndexWidth-1:0]     release_index
);

  // WAITS PER ENTRY
  // The neighbour waits of the formal bound are measured at the unit's ports in the entry's own
  // life: the longest wait of any snoop offer before its own is taken (TAKE), the cycles from
  // the take to its last snoop response (RESPOND), and over its passes the longest request
  // (PICK), the longest pass (PLACE) and the longest eviction wait from a replay to the free of
  // the eviction entry (EVICT). The life may last Depth x TAKE + RESPOND + PICK + PLACE cycles,
  // and EVICT - 1 + PICK + PLACE more for each replay.
  int unsigned offer_run;  // cycles the present offer waited before this one
  int unsigned life[Depth];
  bit          taken[Depth];
  bit          open[Depth];
  bit          placing[Depth];
  bit          evict_waiting[Depth];
  int unsigned evict_index[Depth];
  int unsigned take_wait[Depth];
  int unsigned respond[Depth];
  int unsigned pick[Depth];
  int unsigned place[Depth];
  int unsigned evict[Depth];
  int unsigned most_pick[Depth];
  int unsigned most_place[Depth];
  int unsigned most_evict[Depth];
  int unsigned replays[Depth];
  int unsigned bound[Depth];
  logic [Depth-1:0] late;
  int unsigned lives;
  int unsigned longest_life;
  int unsigned longest_life_bound;

  function automatic int unsigned most(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_run <= 0;
      foreach (life[k]) begin
        life[k]          <= 0;
        taken[k]         <= 0;
        open[k]          <= 0;
        placing[k]       <= 0;
        evict_waiting[k] <= 0;
        take_wait[k]     <= 0;
        respond[k]       <= 0;
        pick[k]          <= 0;
        place[k]         <= 0;
        evict[k]         <= 0;
        most_pick[k]     <= 0;
        most_place[k]    <= 0;
        most_evict[k]    <= 0;
        replays[k]       <= 0;
      end
    end else begin
      offer_run <= (snoop_valid && !snoop_ready) ? offer_run + 1 : 0;

      for (int k = 0; k < Depth; k++) begin
        bit took;
        bit done;
        bit granted;
        bit replayed;
        bit ended;
        bit freed;
        took = snoop_valid && snoop_ready && int'(snoop_id) == DBUF_SF_VICTIM_BASE + k;
        done = snoop_done_valid && int'(snoop_done_id) == DBUF_SF_VICTIM_BASE + k;
        granted = pass_grant_valid && int'(pass_grant_index) == k;
        replayed = replay_valid && int'(replay_index) == k;
        ended = replayed || (release_valid && int'(release_index) == k);
        freed = evict_waiting[k] && evict_free[evict_index[k]];

        // Life ended last cycle
        if (!entry_valid[k]) begin
          if (life[k] != 0) begin
            lives++;
            if (life[k] > longest_life) begin
              longest_life = life[k];
              longest_life_bound = bound[k];
            end
          end
          life[k]       <= 0;
          taken[k]      <= 0;
          take_wait[k]  <= 0;
          respond[k]    <= 0;
          pick[k]       <= 0;
          most_pick[k]  <= 0;
          most_place[k] <= 0;
          most_evict[k] <= 0;
          replays[k]    <= 0;
          continue;
        end

        life[k] <= life[k] + 1;
        if (!taken[k] && snoop_valid) take_wait[k] <= most(take_wait[k], offer_run + 1);
        if (took) taken[k] <= 1;

        if (open[k]) respond[k] <= respond[k] + 1;
        if (took) open[k] <= 1;
        if (done) open[k] <= 0;

        if (pass_request[k]) begin
          pick[k]      <= granted ? 0 : pick[k] + 1;
          most_pick[k] <= most(most_pick[k], pick[k] + 1);
        end
        if (placing[k]) begin
          place[k]      <= ended ? 0 : place[k] + 1;
          most_place[k] <= most(most_place[k], place[k] + 1);
        end
        if (granted) placing[k] <= 1;
        if (ended) placing[k] <= 0;

        // An eviction wait counts its replay cycle as the first
        if (replayed) begin
          replays[k] <= replays[k] + 1;
          most_evict[k] <= most(most_evict[k], 1);
          evict_waiting[k] <= replay_wait_evict && !evict_free[replay_evict_index];
          evict_index[k] <= int'(replay_evict_index);
          evict[k] <= 1;
        end else if (evict_waiting[k]) begin
          evict[k]         <= evict[k] + 1;
          most_evict[k]    <= most(most_evict[k], evict[k] + 1);
          evict_waiting[k] <= !freed;
        end
      end
    end
  end

  // ASSERTIONS
  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      bound[k] = Depth * take_wait[k] + respond[k] + (1 + replays[k]) * (most_pick[k]
          + most_place[k]) + replays[k] * (most_evict[k] - 1);
      late[k] = !entry_valid[k] && life[k] > bound[k];
    end
  end

  // Assertion failures alone do not fail a run in every simulator, so each one
  // is also counted into the test's error total.
  for (genvar k = 0; k < Depth; k++) begin : gen_check
    a_victim_leaves :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !late[k])
    else begin
      jun_tb_pkg::bound_check_errors++;
      $error(
          "victim wait: entry %0d valid for %0d cycles, bound %0d (offers up to %0d, %0d responding, requests up to %0d, passes up to %0d, %0d replays, eviction waits up to %0d)",
          k, $sampled(life[k]), $sampled(bound[k]), $sampled(take_wait[k]),
          $sampled(respond[k]), $sampled(most_pick[k]), $sampled(most_place[k]),
          $sampled(replays[k]), $sampled(most_evict[k]));
    end
  end

  final
    $display(
        "victim wait: %0d lives, longest %0d cycles against a bound of %0d",
        lives,
        longest_life,
        longest_life_bound
    );

endmodule
