// SF victim line moves: dirty data of a back-invalidated line into the SLC or downstream.
module jun_wflow_victim
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type pass_result_t = jun_pkg::pass_result_t,
    localparam int unsigned VictimIndexWidth = $clog2(SF_VICTIM_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Victim pass results. Only the placement of the line is read here.
    input logic         result_valid,
    // verilator lint_off UNUSEDSIGNAL
    input pass_result_t result,
    // verilator lint_on UNUSEDSIGNAL

    // SN and SLC requests, their grants and completions
    output logic      [SF_VICTIM_MAX-1:0]                  sn_wants,
    output logic      [SF_VICTIM_MAX-1:0]                  slc_wants,
    output logic      [SF_VICTIM_MAX-1:0]                  slc_merge,
    output logic      [SF_VICTIM_MAX-1:0][LINE_ADDR_W-1:0] line,
    output logic      [SF_VICTIM_MAX-1:0][  SLC_SET_W-1:0] slc_set,
    output logic      [SF_VICTIM_MAX-1:0][  SLC_WAY_W-1:0] slc_way,
    input  logic      [SF_VICTIM_MAX-1:0]                  sn_accept,
    input  logic      [SF_VICTIM_MAX-1:0]                  slc_accept,
    input  logic      [SF_VICTIM_MAX-1:0]                  slc_done,
    input  logic                                           sn_event_valid,
    input  sn_event_e                                      sn_event_kind,
    input  logic      [  DBUF_LINE_W-1:0]                  sn_event_owner,
    input  logic                                           sn_write_read_valid,
    input  logic      [  DBUF_LINE_W-1:0]                  sn_write_read_owner,
    input  logic                                           sn_abort_valid,
    input  logic      [  DBUF_LINE_W-1:0]                  sn_abort_owner,
    input  logic                                           sn_retry_valid,
    input  logic      [  DBUF_LINE_W-1:0]                  sn_retry_owner,

    // SF victim buffer
    output logic                        release_valid,
    output logic [VictimIndexWidth-1:0] release_index
);

  localparam int unsigned Victims = CFG.sf_victim_depth;

  // Partial data on a hit reads the SLC line under it first. The victim-buffer entry is freed
  // once its move is done.
  logic [SF_VICTIM_MAX-1:0] active_q;
  logic [SF_VICTIM_MAX-1:0] act_sn_q;
  logic [SF_VICTIM_MAX-1:0] act_slc_q;
  logic [SF_VICTIM_MAX-1:0] wait_q;
  logic [SF_VICTIM_MAX-1:0] wait_data_q;
  logic [SF_VICTIM_MAX-1:0] result_hit;
  logic [SF_VICTIM_MAX-1:0] done;
  logic [SF_VICTIM_MAX-1:0] pick;
  logic [SF_VICTIM_MAX-1:0] sn_comp;
  logic [SF_VICTIM_MAX-1:0] sn_read;
  logic [SF_VICTIM_MAX-1:0] sn_retry;

  always_comb begin
    for (int k = 0; k < SF_VICTIM_MAX; k++) begin
      result_hit[k] = result_valid && result.kind == PASS_SF_VICTIM
          && result.owner == DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + k);
      done[k] = active_q[k] && !act_sn_q[k] && !act_slc_q[k] && !wait_q[k] && !wait_data_q[k];
      sn_comp[k] = sn_event_valid && sn_event_kind == SN_EVENT_COMP
          && sn_event_owner == DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + k);
      sn_read[k] = sn_write_read_valid
          && sn_write_read_owner == DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + k);
      sn_retry[k] = sn_retry_valid && sn_retry_owner == DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + k);
    end
    pick = done & (~done + 1'b1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= '0;
      slc_merge   <= '0;
      act_sn_q    <= '0;
      act_slc_q   <= '0;
      wait_q      <= '0;
      wait_data_q <= '0;
    end else begin
      for (int k = 0; k < SF_VICTIM_MAX; k++) begin
        if (result_hit[k]) begin
          active_q[k]  <= 1'b1;
          slc_merge[k] <= result.place == PLACE_SLC_MERGE;
          act_slc_q[k] <= result.place inside {PLACE_SLC, PLACE_SLC_MERGE};
          act_sn_q[k]  <= result.place == PLACE_DOWN;
        end
        if (sn_accept[k]) begin
          act_sn_q[k]    <= 1'b0;
          wait_q[k]      <= 1'b1;
          wait_data_q[k] <= 1'b1;
        end
        if (slc_accept[k]) begin
          act_slc_q[k] <= 1'b0;
          wait_q[k]    <= 1'b1;
        end
        if (sn_comp[k] || slc_done[k]) wait_q[k] <= 1'b0;
        if (sn_abort_valid && sn_abort_owner == DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + k)) begin
          wait_q[k] <= 1'b0;
        end
        // The SN sends the write again after a first failure, and a resent write gives no Comp
        // event, so the line then waits only for the done of the reissue (wait_data_q).
        if (sn_retry[k]) wait_q[k] <= 1'b0;
        if (slc_done[k] && slc_merge[k]) begin
          slc_merge[k] <= 1'b0;
          act_slc_q[k] <= 1'b1;
        end
        if (sn_read[k]) wait_data_q[k] <= 1'b0;
        if (pick[k]) active_q[k] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SF_VICTIM_MAX; k++) begin
      if (result_hit[k]) begin
        line[k]    <= result.line_addr;
        slc_set[k] <= result.slc_set;
        slc_way[k] <= result.slc_way;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < SF_VICTIM_MAX; k++) begin
      sn_wants[k]  = act_sn_q[k] && k < Victims;
      slc_wants[k] = act_slc_q[k] && k < Victims;
    end
  end

  // RELEASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
      release_index <= '0;
    end else begin
      release_valid <= pick != '0;
      release_index <= '0;
      for (int k = 0; k < SF_VICTIM_MAX; k++) begin
        if (pick[k]) release_index <= VictimIndexWidth'(k);
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_victim_result_known :
  assert property (result_valid && result.kind == PASS_SF_VICTIM
                   |-> result.owner >= DBUF_LINE_W'(DBUF_SF_VICTIM_BASE)
                   && result.owner < DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + Victims)
                   && !active_q[result.owner[VictimIndexWidth-1:0]])
  else $error("jun_wflow_victim: victim pass result for line %0d", result.owner);

  a_retry_of_waiting_write :
  assert property ((sn_retry & ~(active_q & wait_data_q)) == '0)
  else $error("jun_wflow_victim: first failure reported for a line with no write waiting");

  a_grant_requested :
  assert property ((sn_accept & ~sn_wants) == '0 && (slc_accept & ~slc_wants) == '0)
  else $error("jun_wflow_victim: grant without a request");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
