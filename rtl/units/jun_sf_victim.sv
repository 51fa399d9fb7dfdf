// Snoop filter victim buffer, which back-invalidates evicted lines.
module jun_sf_victim
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type sf_way_t = jun_pkg::sf_way_t,
    localparam int unsigned Depth = CFG.sf_victim_depth,
    localparam int unsigned IndexWidth = $clog2(SF_VICTIM_MAX),
    localparam int unsigned ArbIndexWidth = $clog2(CFG.sf_victim_depth),
    localparam int unsigned CountWidth = $clog2(SF_VICTIM_MAX + 1),
    localparam int unsigned EvictDepth = CFG.evict_depth,
    localparam int unsigned EvictIndexWidth = $clog2(EVICT_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Push of an evicted way
    input logic    push_valid,
    input sf_way_t push_way,

    // Occupancy and hazard view
    output logic [CountWidth-1:0]                  count,
    output logic                                   full,
    output logic [     Depth-1:0]                  entry_valid,
    output logic [     Depth-1:0][LINE_ADDR_W-1:0] entry_line,
    output logic [     Depth-1:0]                  entry_owner_valid,
    output logic [     Depth-1:0][    RN_ID_W-1:0] entry_owner,
    output logic [     Depth-1:0]                  free,

    // Line compare for the pass in P2
    input  logic                   compare_valid,
    input  logic [LINE_ADDR_W-1:0] compare_line,
    input  logic                   compare_own,        // the pass belongs to an entry
    input  logic [ IndexWidth-1:0] compare_own_index,
    output logic                   match,
    output logic [ IndexWidth-1:0] match_index,

    // Back-invalidation snoop
    output logic                          snoop_valid,
    input  logic                          snoop_ready,
    output logic        [LINE_ADDR_W-1:0] snoop_line,
    output logic        [     RN_MAX-1:0] snoop_targets,
    output snp_opcode_e                   snoop_opcode,
    output logic        [DBUF_LINE_W-1:0] snoop_id,

    input logic                   snoop_done_valid,
    input logic [DBUF_LINE_W-1:0] snoop_done_id,
    input logic                   snoop_done_dirty,

    // Victim pass
    output logic [     Depth-1:0] pass_request,
    input  logic                  pass_grant_valid,
    input  logic [IndexWidth-1:0] pass_grant_index,

    input logic                       replay_valid,
    input logic [     IndexWidth-1:0] replay_index,
    input logic                       replay_wait_evict,
    input logic [EvictIndexWidth-1:0] replay_evict_index,
    input logic [     EvictDepth-1:0] evict_free,

    input logic                  release_valid,
    input logic [IndexWidth-1:0] release_index
);

  typedef enum logic [2:0] {
    VICTIM_FREE  = 3'd0,
    VICTIM_SNOOP = 3'd1,  // snoop not yet taken by the snoop engine
    VICTIM_WAIT  = 3'd2,  // snoop responses outstanding
    VICTIM_PASS  = 3'd3,  // dirty data waits for its pass
    VICTIM_PLACE = 3'd4   // pass taken, data being placed
  } victim_state_e;

  victim_state_e [Depth-1:0]                 state_q;
  logic          [Depth-1:0][    RN_MAX-1:0] presence_q;
  logic          [Depth-1:0]                 owner_valid_q;
  logic          [Depth-1:0][   RN_ID_W-1:0] owner_q;
  logic          [Depth-1:0][EvictDepth-1:0] wait_evict_q;
  logic          [Depth-1:0]                 free_q;

  // ALLOCATION AND LINE COMPARE
  logic          [Depth-1:0]                 free_entries;
  logic          [Depth-1:0]                 push_onehot;

  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      free_entries[k] = (state_q[k] == VICTIM_FREE);
    end
  end

  jun_buffer_queue #(
      .DEPTH  (Depth),
      .INDEX_W(IndexWidth),
      .COUNT_W(CountWidth)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_free        (free_entries),
      .entry_valid       (entry_valid),
      .push_valid        (push_valid),
      .push_line         (push_way.line_addr),
      .push_onehot       (push_onehot),
      .count             (count),
      .full              (full),
      .entry_line        (entry_line),
      .compare_valid     (compare_valid),
      .compare_line      (compare_line),
      .compare_skip      (compare_own),
      .compare_skip_index(compare_own_index),
      .match             (match),
      .match_index       (match_index)
  );

  // SNOOP ISSUE
  // The offered snoop is held in a register until taken, so its fields stay stable while
  // snoop_valid is high.
  logic [        Depth-1:0] snoop_candidates;
  logic [ArbIndexWidth-1:0] snoop_index;
  logic                     snoop_take;

  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      snoop_candidates[k] = (state_q[k] == VICTIM_SNOOP);
    end
  end

  jun_buffer_offer #(
      .N(Depth)
  ) u_snoop_offer (
      .clk       (clk),
      .rst_n     (rst_n),
      .candidates(snoop_candidates),
      .valid     (snoop_valid),
      .ready     (snoop_ready),
      .index     (snoop_index),
      .take      (snoop_take)
  );

  assign snoop_line    = entry_line[snoop_index];
  assign snoop_targets = presence_q[snoop_index];
  assign snoop_opcode  = SNP_CLEAN_INVALID;
  assign snoop_id      = DBUF_LINE_W'(DBUF_SF_VICTIM_BASE) + DBUF_LINE_W'(snoop_index);

  // ENTRY STATE
  logic [DBUF_LINE_W-1:0] done_offset;

  assign done_offset = snoop_done_id - DBUF_LINE_W'(DBUF_SF_VICTIM_BASE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= '{default: VICTIM_FREE};
      presence_q    <= '0;
      owner_valid_q <= '0;
      owner_q       <= '0;
      wait_evict_q  <= '0;
      free_q        <= '0;
    end else begin
      free_q <= '0;
      for (int k = 0; k < Depth; k++) begin
        wait_evict_q[k] <= wait_evict_q[k] & ~evict_free;

        unique case (state_q[k])
          VICTIM_FREE: begin
            if (push_onehot[k]) begin
              state_q[k]       <= VICTIM_SNOOP;
              presence_q[k]    <= push_way.presence;
              owner_valid_q[k] <= push_way.owner_valid;
              owner_q[k]       <= push_way.owner;
              wait_evict_q[k]  <= '0;
            end
          end
          VICTIM_SNOOP: begin
            if (snoop_take && snoop_index == ArbIndexWidth'(k)) begin
              state_q[k] <= VICTIM_WAIT;
            end
          end
          VICTIM_WAIT: begin
            if (snoop_done_valid && done_offset == DBUF_LINE_W'(k)) begin
              if (snoop_done_dirty) begin
                state_q[k] <= VICTIM_PASS;
              end else begin
                state_q[k] <= VICTIM_FREE;
                free_q[k]  <= 1'b1;
              end
            end
          end
          VICTIM_PASS: begin
            if (pass_grant_valid && pass_grant_index == IndexWidth'(k)) begin
              state_q[k] <= VICTIM_PLACE;
            end
          end
          VICTIM_PLACE: begin
            if (replay_valid && replay_index == IndexWidth'(k)) begin
              state_q[k] <= VICTIM_PASS;
              if (replay_wait_evict) begin
                wait_evict_q[k] <= (EvictDepth'(1) << replay_evict_index) & ~evict_free;
              end
            end else if (release_valid && release_index == IndexWidth'(k)) begin
              state_q[k] <= VICTIM_FREE;
              free_q[k]  <= 1'b1;
            end
          end
          default: state_q[k] <= VICTIM_FREE;
        endcase
      end
    end
  end

  // OUTPUTS
  always_comb begin
    for (int k = 0; k < Depth; k++) begin
      pass_request[k] = (state_q[k] == VICTIM_PASS) && (wait_evict_q[k] == '0);
    end
  end

  assign entry_owner_valid = owner_valid_q;
  assign entry_owner       = owner_q;
  assign free              = free_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_push_valid_way :
  assert property (push_valid |-> push_way.valid && push_way.presence != '0)
  else $error("jun_sf_victim: pushed way %p has no presence", push_way);

  a_snoop_stable :
  assert property (snoop_valid && !snoop_ready |=> snoop_valid && $stable(
      {snoop_line, snoop_targets, snoop_id}
  ))
  else $error("jun_sf_victim: snoop request dropped or changed while waiting");

  a_snoop_offer_state :
  assert property (snoop_valid |-> state_q[snoop_index] == VICTIM_SNOOP)
  else $error("jun_sf_victim: offered snoop of entry %0d not in the snoop state", snoop_index);

  a_done_expected :
  assert property (snoop_done_valid && snoop_done_id >= DBUF_LINE_W'(DBUF_SF_VICTIM_BASE)
                   && done_offset < DBUF_LINE_W'(Depth) |-> state_q[done_offset] == VICTIM_WAIT)
  else $error("jun_sf_victim: snoop completion for id %0d not awaited", snoop_done_id);

  a_grant_requested :
  assert property (pass_grant_valid |-> pass_request[pass_grant_index])
  else $error("jun_sf_victim: pass granted to entry %0d without a request", pass_grant_index);

  a_replay_placing :
  assert property (replay_valid |-> state_q[replay_index] == VICTIM_PLACE)
  else $error("jun_sf_victim: replay of entry %0d with no pass", replay_index);

  a_release_placing :
  assert property (release_valid |-> state_q[release_index] == VICTIM_PLACE
                   && !(replay_valid && replay_index == release_index))
  else $error("jun_sf_victim: release of entry %0d that is not placing", release_index);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
