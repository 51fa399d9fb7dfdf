// Placement choice of one flow entry: when its data is placed, undone or sent down with a CMO.
module jun_wflow_place
  import jun_pkg::*;
#(
    parameter type state_t = jun_pkg::flow_state_t
) (
    input logic clk,
    input logic rst_n,

    // Entry state
    input flow_e  flow,
    // Only the placement, data and CMO flags are read here.
    // verilator lint_off UNUSEDSIGNAL
    input state_t state,
    // verilator lint_on UNUSEDSIGNAL
    input logic   line_full,
    input logic   data_in,

    // Placement
    output logic          place_now,
    output logic          fill_now,
    output logic          cancelled,
    output place_e        place_go,
    output logic          undo_go,
    output place_pass_e   place_pass,
    output logic          fault_valid,
    output proto_reason_e fault_reason,

    // CMO to memory
    output logic own_data,
    output logic cmo_write,
    output logic cmo_go,
    output logic cmo_combine_now,
    output logic cmo_poison_go
);

  // PLACEMENT
  // Write data is placed once both beats and the snoop responses are in and any SLC line it
  // merges with has been read. A fill is written into the SLC once the memory data is in, or
  // undone if the read failed. A place pass result is carried out as it stands.
  logic merge_pending;
  logic zero_ready;
  logic mismatch;

  assign merge_pending = state.place inside {PLACE_SLC_MERGE, PLACE_DOWN_MERGE}
      && (state.act_slc || state.wait_slc);
  assign zero_ready = state.zero_fill && state.zero_in && line_full;
  assign place_now     = state.active && !state.placed && !merge_pending
      && !state.wait_snoop
      && (state.second_placing || (state.expect_data && data_in) || zero_ready);
  assign fill_now = state.active && state.fill && state.read_in && !state.placed;
  assign cancelled = state.beat_cancel != 2'b00;

  always_comb begin
    place_pass = PLACE_PASS_DIRTY;
    // Dirty snoop data kept for a CopyBack whose own data was dropped is placed as usual
    if (state.place == PLACE_THROUGH && own_data) begin
      place_pass = PLACE_PASS_THROUGH;
    end else if (state.copy_back && state.allocated
                 && state.copy_back_resp inside {RESP_UC, RESP_SC}) begin
      place_pass = PLACE_PASS_CLEAN;
    end
    // Clean snoop data can fill bytes of the line that no data of the flow covers. It comes only
    // beside a full dirty line or none, so then only the requester's own data can be full.
    if (state.cmo_poison_copy) begin
      if (!state.cmo_snoop_clean || state.snoop_kept_full) place_pass = PLACE_PASS_POISON_CMO;
      else if (own_data) place_pass = PLACE_PASS_POISON_OWN;
      else place_pass = PLACE_PASS_POISON_MERGE;
    end
  end
  assign mismatch = state.beat_cancel != 2'b00 && state.beat_cancel != 2'b11;

  always_comb begin
    place_go     = PLACE_DROP;
    undo_go      = 1'b0;
    fault_valid  = 1'b0;
    fault_reason = PROTO_UNEXPECTED;
    if (place_now && state.second_placing) begin
      place_go = state.place;
    end else if (place_now) begin
      if (mismatch) begin
        fault_valid  = 1'b1;
        fault_reason = PROTO_BEAT_MISMATCH;
      end
      if (cancelled) begin
        // Dirty snoop data keeps the line value of before the write. An allocated way is
        // undone first, so that the place pass does not merge over a stale way.
        undo_go = state.allocated;
        if (state.snoop_kept && !state.allocated) place_go = PLACE_SECOND;
        if (state.copy_back) fault_valid = 1'b1;
      end else if (!state.copy_back) begin
        place_go = state.place;
      end else begin
        // Dirty snoop data of the CMO's snoops can come with clean or no CopyBack data when
        // another RN took the line first, and still needs its place pass.
        unique case (state.copy_back_resp)
          RESP_UD_PD: place_go = state.place;
          // The way was allocated dirty, so a place pass marks it clean
          RESP_UC, RESP_SC: begin
            place_go = (state.allocated || state.snoop_kept) ? PLACE_SECOND : PLACE_DROP;
          end
          RESP_I: begin
            undo_go = state.allocated;
            if (state.snoop_kept && !state.allocated) place_go = PLACE_SECOND;
          end
          default: begin
            undo_go      = state.allocated;
            fault_valid  = 1'b1;
            fault_reason = PROTO_BAD_FIELD;
            if (state.snoop_kept && !state.allocated) place_go = PLACE_SECOND;
          end
        endcase
      end
    end else if (fill_now) begin
      if (!state.sn_failed) place_go = PLACE_SLC;
      else undo_go = 1'b1;
    end
  end

  // CMO TO MEMORY
  // Once the snoops, the write data and any SLC read are in, the merged line goes down if it
  // holds the requester's data or dirty data of Home, and the CMO follows alone after the
  // write's completion. A cancelled write never uses the combined form.
  logic cmo_ready;
  logic cmo_flow_data;

  // The requester's data, neither cancelled nor dropped. The request's flow rather than the
  // copy_back flag, which a place pass clears, tells CopyBack data with a Resp that drops it.
  assign own_data = state.expect_data && !cancelled
      && (flow != FLOW_COPY_BACK || state.copy_back_resp == RESP_UD_PD);
  assign cmo_ready = state.active && state.cmo_gather && !state.act_snoop
      && !state.wait_snoop && !state.act_slc && !state.wait_slc
      && (state.expect_data ? data_in : (flow != FLOW_COPY_BACK || state.ack_seen));
  assign cmo_combine_now = state.cmo_combined && !cancelled;

  // Over a poisoned copy the buffer line holds only the flow's data, and a place pass judges it
  // once the line has settled. A full line replaces the copy and then goes down, so that a
  // put-back after a failed write finds the way already replaced. Less merges into the copy,
  // which keeps it from the SN together with the CMO.
  assign cmo_flow_data = own_data || state.cmo_snoop_dirty;
  assign cmo_poison_go = cmo_ready && state.cmo_poison_copy && cmo_flow_data
      && !state.cmo_poison_pass;
  assign cmo_go = cmo_ready && !cmo_poison_go
      && (!state.cmo_poison_pass || (state.second_placing && state.placed));
  assign cmo_write = !state.cmo_poison_copy
      && (own_data || state.cmo_snoop_dirty || state.cmo_dirty_home);

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_undo_places_nothing :
  assert property (undo_go |-> place_go == PLACE_DROP)
  else $error("jun_wflow_place: undo pass together with a placement");

  // Dirty snoop data kept at Home is never dropped when the write data settles
  a_kept_snoop_data_placed :
  assert property (place_now && !state.second_placing && state.snoop_kept |->
                   place_go != PLACE_DROP || (undo_go && cancelled))
  else $error("jun_wflow_place: dirty snoop data dropped with the write data");

  a_poisoned_copy_replaced_first :
  assert property (cmo_go && cmo_write && state.cmo_poisoned |-> state.cmo_poison_pass)
  else $error("jun_wflow_place: line written down over a poisoned copy not yet replaced");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
