// Protocol error reports of the flow sequencer: stray messages, refused requests and data faults.
module jun_wflow_errors
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type req_info_t = jun_pkg::req_info_t,
    parameter type err_report_t = jun_pkg::err_report_t,
    parameter type pass_result_t = jun_pkg::pass_result_t,
    localparam int unsigned ErrorSlots = 5
) (
    input logic clk,
    input logic rst_n,

    // Only the identifying fields of the tracker entries are read.
    // verilator lint_off UNUSEDSIGNAL
    input req_info_t [TRACKER_MAX-1:0] entry_info,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [TRACKER_MAX-1:0] entry_valid,

    // CompAck check on RXRSP
    input logic                 rxrsp_valid,
    input logic                 ack_ok,
    input logic                 ack_is_direct,
    input logic [  ENTRY_W-1:0] ack_entry,
    input logic [ TXN_ID_W-1:0] rxrsp_txn_id,
    input logic [NODE_ID_W-1:0] rxrsp_src_id,

    // SN slot that a CompAck TxnID of 64 or more names, live under the whole TxnID
    input logic                   ack_sn_live,
    input logic [LINE_ADDR_W-1:0] ack_sn_line,

    // Write data check on RXDAT
    input logic                 rxdat_valid,
    input logic                 rxdat_ok,
    input logic                 rxdat_in_range,
    input logic [  ENTRY_W-1:0] rxdat_entry,
    input logic [ TXN_ID_W-1:0] rxdat_txn_id,
    input logic [NODE_ID_W-1:0] rxdat_src_id,

    // SN events and what each entry expects
    input logic                        sn_event_valid,
    input sn_event_e                   sn_event_kind,
    input logic      [DBUF_LINE_W-1:0] sn_event_owner,
    input logic      [TRACKER_MAX-1:0] sn_comp_expected,
    input logic      [TRACKER_MAX-1:0] sn_notice_expected,

    // Pass results. Only the refusal flags, owner and line are read.
    input logic         result_valid,
    // verilator lint_off UNUSEDSIGNAL
    input pass_result_t result,
    // verilator lint_on UNUSEDSIGNAL

    // Faults in the data of writes
    input logic          [TRACKER_MAX-1:0] entry_fault,
    input proto_reason_e [TRACKER_MAX-1:0] entry_fault_reason,

    output logic        [ErrorSlots-1:0] error_valid,
    output err_report_t                  error_report[ErrorSlots]
);

  localparam int unsigned Depth = CFG.tracker_depth;
  localparam logic [NODE_ID_W-1:0] SnNodeId = NODE_ID_W'(CFG.sn_node_id);

  localparam int unsigned SlotRxrsp = 0;
  localparam int unsigned SlotRxdat = 1;
  localparam int unsigned SlotSn = 2;
  localparam int unsigned SlotPass = 3;
  localparam int unsigned SlotData = 4;

  function automatic logic [ENTRY_W-1:0] encode_entry(input logic [TRACKER_MAX-1:0] onehot);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (onehot[e]) index |= ENTRY_W'(e);
    end
    return index;
  endfunction

  // SN EVENTS NO ENTRY EXPECTS
  logic sn_event_entry;
  logic sn_event_expected;
  logic sn_misfit;

  assign sn_event_entry = sn_event_owner < DBUF_LINE_W'(TRACKER_MAX);

  always_comb begin
    sn_event_expected = 1'b1;
    if (sn_event_valid && sn_event_entry) begin
      unique case (sn_event_kind)
        SN_EVENT_COMP: sn_event_expected = sn_comp_expected[sn_event_owner[ENTRY_W-1:0]];
        SN_EVENT_COMP_DATA: begin
          sn_event_expected = sn_notice_expected[sn_event_owner[ENTRY_W-1:0]];
        end
        default: sn_event_expected = 1'b1;
      endcase
    end
  end

  assign sn_misfit = sn_event_valid && sn_event_entry && !sn_event_expected;

  // DATA FAULTS
  logic                        fault_any;
  logic          [ENTRY_W-1:0] fault_entry;
  proto_reason_e               fault_reason;

  assign fault_any   = entry_fault != '0;
  assign fault_entry = encode_entry(entry_fault);

  always_comb begin
    fault_reason = PROTO_UNEXPECTED;
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (entry_fault[e]) fault_reason = entry_fault_reason[e];
    end
  end

  // ENTRIES NAMED
  // A TxnID that names a free tracker entry names no transaction, so its record has reason 5 and
  // no address. A CompAck TxnID of 64 or more names a live transaction only while an SN slot is
  // live under it, generation included.
  logic ack_live;
  logic ack_sn_named;
  logic rxdat_live;

  assign ack_live   = !ack_is_direct && int'(rxrsp_txn_id) < Depth && entry_valid[ack_entry];
  assign rxdat_live = rxdat_in_range && entry_valid[rxdat_entry];

  assign ack_sn_named = ack_is_direct && ack_sn_live;

  // REPORTS
  logic        [ErrorSlots-1:0] error_d;
  err_report_t                  report_d[ErrorSlots];

  always_comb begin
    error_d[SlotRxrsp] = rxrsp_valid && !ack_ok;
    report_d[SlotRxrsp] = protocol_report(
      ack_live ? entry_info[ack_entry].addr[ADDR_W-1:LINE_OFFSET_W] :
          (ack_sn_named ? ack_sn_line : '0),
      rxrsp_src_id,
      rxrsp_txn_id,
      (ack_live || ack_sn_named) ? PROTO_UNEXPECTED : PROTO_UNKNOWN_ID,
      CHAN_RXRSP
    );

    error_d[SlotRxdat] = rxdat_valid && !rxdat_ok;
    report_d[SlotRxdat] = protocol_report(
      rxdat_live ? entry_info[rxdat_entry].addr[ADDR_W-1:LINE_OFFSET_W] : '0,
      rxdat_src_id,
      rxdat_txn_id,
      rxdat_live ? PROTO_UNEXPECTED : PROTO_UNKNOWN_ID,
      CHAN_RXDAT
    );

    error_d[SlotSn] = sn_misfit;
    report_d[SlotSn] = protocol_report(
      entry_info[sn_event_owner[ENTRY_W-1:0]].addr[ADDR_W-1:LINE_OFFSET_W],
      SnNodeId,
      TXN_ID_W'(sn_event_owner),
      PROTO_UNEXPECTED,
      CHAN_SN_RXRSP
    );

    error_d[SlotPass] = result_valid && result.kind == PASS_REQUEST
        && (result.unsupported || result.field_error);
    report_d[SlotPass] = protocol_report(
      result.line_addr,
      entry_info[result.owner[ENTRY_W-1:0]].src_id,
      entry_info[result.owner[ENTRY_W-1:0]].txn_id,
      result.unsupported ? PROTO_ILLEGAL_OPCODE : PROTO_BAD_FIELD,
      CHAN_RXREQ
    );

    error_d[SlotData] = fault_any;
    report_d[SlotData] = protocol_report(
      entry_info[fault_entry].addr[ADDR_W-1:LINE_OFFSET_W],
      entry_info[fault_entry].src_id,
      TXN_ID_W'(fault_entry),
      fault_reason,
      CHAN_RXDAT
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid <= '0;
    end else begin
      error_valid <= error_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < ErrorSlots; s++) begin
      if (error_d[s]) error_report[s] <= report_d[s];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_one_data_fault :
  assert property ($onehot0(entry_fault))
  else $error("jun_wflow_errors: data faults in several entries at once: %b", entry_fault);

  a_direct_ack_names_slot :
  assert property (ack_ok && ack_is_direct |-> ack_sn_live)
  else
    $error("jun_wflow_errors: CompAck %h taken with no live SN slot of that TxnID", rxrsp_txn_id);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
