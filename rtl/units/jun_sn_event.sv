// SN response events to the flow sequencer, with the late Comp events of writes.
module jun_sn_event
  import jun_pkg::*;
#(
    localparam int unsigned SlotSpace = 2 ** SN_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // Slot table
    input logic       [SlotSpace-1:0] comp_owed,
    // Only the write data progress of a slot is read.
    // verilator lint_off UNUSEDSIGNAL
    input slot_got_t  [SlotSpace-1:0] got,
    // Only the owner of a slot is read.
    input slot_info_t [SlotSpace-1:0] info,
    // verilator lint_on UNUSEDSIGNAL
    input resp_err_e  [SlotSpace-1:0] comp_err,
    input logic       [SlotSpace-1:0] data_fault,
    input logic       [SlotSpace-1:0] resent,

    // Response taken on SN RXRSP
    input  logic                      rsp_take,
    input  logic      [SN_SLOT_W-1:0] rsp_slot,
    // Only the messages that raise an event are read.
    // verilator lint_off UNUSEDSIGNAL
    input  slot_got_t                 rsp_set,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      rsp_comp_now,
    input  logic                      rsp_cmo,
    input  resp_err_e                 rsp_resp_err,
    input  logic                      rsp_data_fault,
    output logic                      rsp_for_flow,    // owner is a tracker entry

    // Late Comp pick
    output logic                 late_any,
    output logic                 late_emit,
    output logic [SN_SLOT_W-1:0] late_slot,

    output logic                        event_valid,
    output logic      [DBUF_LINE_W-1:0] event_owner,
    output logic                        event_comp,
    output logic                        event_dbid,
    output logic                        event_comp_cmo,
    output logic                        event_dbid_notice,
    output logic                        event_data_notice,
    output logic                        event_persist_notice,
    output resp_err_e                   event_resp_err,
    output logic                        event_data_fault
);

  // LATE COMP EVENTS
  // A Comp that reaches a write before its data has left, CompDBIDResp in particular, counts only
  // once both beats are on SN TXDAT. Its event then goes out in a cycle the SN RXRSP path leaves
  // free, and SN RXRSP is held while one waits, so it waits at most one cycle. A write sent again
  // sends no events, because its owner answered the requester at the first failure and waits
  // only for the completion report.
  logic [SlotSpace-1:0] late_ready;
  logic                 rsp_event;

  always_comb begin
    late_slot = '0;
    for (int slot = SlotSpace - 1; slot >= 0; slot--) begin
      late_ready[slot] = comp_owed[slot] && got[slot].data_sent;
      if (late_ready[slot]) begin
        late_slot = SN_SLOT_W'(slot);
      end
    end
  end

  assign late_any = (late_ready != '0);
  assign rsp_for_flow = info[rsp_slot].owner < DBUF_LINE_W'(DBUF_EVICT_BASE);
  assign rsp_event = rsp_take && rsp_for_flow && !resent[rsp_slot];
  assign late_emit = late_any && !rsp_event;

  // RESPONSE EVENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= rsp_event || late_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_event) begin
      event_owner          <= info[rsp_slot].owner;
      event_comp           <= rsp_comp_now;
      event_dbid           <= rsp_set.dbid;
      event_comp_cmo       <= rsp_cmo;
      event_dbid_notice    <= rsp_set.dbid_notice;
      event_data_notice    <= rsp_set.data_notice;
      event_persist_notice <= rsp_set.persist_notice;
      event_resp_err       <= rsp_resp_err;
      event_data_fault     <= rsp_comp_now && rsp_data_fault;
    end else if (late_emit) begin
      event_owner          <= info[late_slot].owner;
      event_comp           <= 1'b1;
      event_dbid           <= 1'b0;
      event_comp_cmo       <= 1'b0;
      event_dbid_notice    <= 1'b0;
      event_data_notice    <= 1'b0;
      event_persist_notice <= 1'b0;
      event_resp_err       <= comp_err[late_slot];
      event_data_fault     <= data_fault[late_slot];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); late_event_waits_one :
  assert property (late_any && !late_emit |=> late_emit)
  else $error("jun_sn_event: late Comp event of slot %0d held back twice", late_slot);

  // A Comp taken before its write data has left raises an event of no kind, and its own event
  // follows as a late Comp.
  logic event_comp_later;

  always_ff @(posedge clk) begin
    if (rsp_event) event_comp_later <= rsp_set.comp && !rsp_comp_now;
    else if (late_emit) event_comp_later <= 1'b0;
  end

  event_has_kind :
  assert property (event_valid |-> event_comp || event_dbid || event_comp_cmo || event_dbid_notice
                   || event_data_notice || event_persist_notice || event_comp_later)
  else $error("jun_sn_event: event for owner %0d with no kind", event_owner);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
