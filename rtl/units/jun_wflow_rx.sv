// Requester message checks of the flow sequencer: write data beats and CompAck.
module jun_wflow_rx
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type req_info_t = jun_pkg::req_info_t,
    parameter type rsp_flit_t = jun_pkg::rsp_flit_t,
    parameter type dat_flit_t = jun_pkg::dat_flit_t,
    parameter type dbuf_write_t = jun_pkg::dbuf_write_t
) (
    input logic clk,
    input logic rst_n,

    // Tracker entries and what each one accepts. Only the requester IDs are read.
    // verilator lint_off UNUSEDSIGNAL
    input req_info_t [TRACKER_MAX-1:0]               entry_info,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [TRACKER_MAX-1:0]               data_allowed,
    input logic      [TRACKER_MAX-1:0]               clean_data_kept,
    input logic      [TRACKER_MAX-1:0]               ack_allowed,
    input logic      [TRACKER_MAX-1:0]               direct_ack_allowed,
    input logic      [TRACKER_MAX-1:0][TXN_ID_W-1:0] entry_sn_txn_id,

    // RXDAT and the data buffer write of its beats. Only the fields that identify a message and
    // the payload are read.
    input  logic                      rxdat_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  dat_flit_t                 rxdat_flit,
    // verilator lint_on UNUSEDSIGNAL
    output logic                      rxdat_ok,
    output logic        [ENTRY_W-1:0] rxdat_entry,
    output logic                      rxdat_in_range,
    output logic                      dbuf_write_valid,
    output dbuf_write_t               dbuf_write,

    // Beat taken, a cycle later
    output logic                beat_valid,
    output logic  [ENTRY_W-1:0] beat_entry,
    output logic                beat_index,
    output logic                beat_cancel,
    output logic                beat_with_ack,
    output resp_e               beat_resp,

    // RXRSP CompAck
    input  logic                        rxrsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  rsp_flit_t                   rxrsp_flit,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        ack_ok,
    output logic                        ack_is_direct,
    output logic      [    ENTRY_W-1:0] ack_entry,
    output logic      [TRACKER_MAX-1:0] ack_taken       // a cycle later, one-hot
);

  localparam int unsigned Depth = CFG.tracker_depth;

  // RXDAT CHECK
  // A write-data beat is taken only from the requester of a live entry that has sent its DBID
  // response and still misses data. Anything else is logged and dropped.
  logic rxdat_data_opcode;
  logic rxdat_cancel;

  assign rxdat_data_opcode = rxdat_flit.opcode inside {NON_COPY_BACK_WR_DATA, COPY_BACK_WR_DATA,
                                                       WRITE_DATA_CANCEL, NCB_WR_DATA_COMP_ACK};
  assign rxdat_entry = rxdat_flit.txn_id[ENTRY_W-1:0];
  assign rxdat_in_range = int'(rxdat_flit.txn_id) < Depth;
  assign rxdat_ok          = rxdat_valid && rxdat_data_opcode && rxdat_in_range
      && data_allowed[rxdat_entry] && entry_info[rxdat_entry].src_id == rxdat_flit.src_id;
  assign rxdat_cancel = rxdat_flit.opcode == WRITE_DATA_CANCEL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= rxdat_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (rxdat_ok) begin
      beat_entry <= rxdat_entry;
      beat_index <= rxdat_flit.beat;
      beat_cancel <= rxdat_cancel;
      beat_with_ack <= rxdat_flit.opcode == NCB_WR_DATA_COMP_ACK;
      beat_resp <= rxdat_flit.resp;
    end
  end

  // The buffer write goes out in the cycle of the beat, because the snoop engine shares the
  // buffer port and registers both writers in that one slot. Data that an RN sends with an error
  // RespErr is poisoned in every word of the beat.
  // CopyBack data that its Resp drops is still checked and logged, but merges no byte, so that
  // clean data never overwrites dirty or poisoned data held at Home. Clean data is kept only to
  // fill a way allocated for it.
  logic rxdat_dropped;

  assign rxdat_dropped = rxdat_flit.opcode == COPY_BACK_WR_DATA && rxdat_flit.resp != RESP_UD_PD
      && !(rxdat_flit.resp inside {RESP_UC, RESP_SC} && clean_data_kept[rxdat_entry]);

  always_comb begin
    dbuf_write_valid = rxdat_ok && !rxdat_cancel;
    dbuf_write = '0;
    dbuf_write.line = DBUF_LINE_W'(rxdat_entry);
    dbuf_write.beat = rxdat_flit.beat;
    dbuf_write.source = rxdat_dropped ? DBUF_SRC_DROP : DBUF_SRC_OWN;
    dbuf_write.check_parity = 1'b1;
    dbuf_write.byte_enable = rxdat_flit.byte_enable;
    dbuf_write.poison       = rxdat_flit.poison
        | {WORDS_PER_BEAT{rxdat_flit.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR}}};
    dbuf_write.parity = rxdat_flit.parity;
    dbuf_write.tag = rxdat_flit.tag;
    dbuf_write.tag_update = rxdat_flit.tag_update;
    dbuf_write.data = rxdat_flit.data;
  end

  // RXRSP CHECK
  // A CompAck below TxnID 64 names the entry. One at 64 or above follows direct CompData and
  // carries the SN TxnID, which is looked up among the entries waiting for such a CompAck.
  logic [TRACKER_MAX-1:0] ack_direct_match;
  logic [TRACKER_MAX-1:0] ack_onehot;

  assign ack_is_direct = rxrsp_flit.txn_id >= TXN_ID_W'(TRACKER_MAX);
  assign ack_entry     = rxrsp_flit.txn_id[ENTRY_W-1:0];

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      ack_direct_match[e] = direct_ack_allowed[e] && entry_sn_txn_id[e] == rxrsp_flit.txn_id
          && entry_info[e].src_id == rxrsp_flit.src_id;
    end
    ack_onehot = '0;
    if (ack_is_direct) begin
      ack_onehot = ack_direct_match;
    end else if (int'(rxrsp_flit.txn_id) < Depth && ack_allowed[ack_entry]
                 && entry_info[ack_entry].src_id == rxrsp_flit.src_id) begin
      ack_onehot[ack_entry] = 1'b1;
    end
  end

  assign ack_ok = rxrsp_valid && rxrsp_flit.opcode == COMP_ACK && ack_onehot != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_taken <= '0;
    end else begin
      ack_taken <= ack_ok ? ack_onehot : '0;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_direct_ack_unique :
  assert property (rxrsp_valid && ack_is_direct |-> $onehot0(ack_direct_match))
  else $error("jun_wflow_rx: direct CompAck TxnID %h matches several entries", rxrsp_flit.txn_id);

  a_beat_for_data_entry :
  assert property (dbuf_write_valid |-> rxdat_ok && !rxdat_cancel)
  else $error("jun_wflow_rx: buffer write of a beat that was not taken");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
