// SN TXDAT sequencer for write data from the data buffer and WriteDataCancel.
module jun_sn_txdat
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type dat_flit_t = jun_pkg::dat_flit_t,
    parameter type beat_t = jun_pkg::dbuf_beat_t,
    parameter int unsigned DBUF_READ_LATENCY = 2,
    localparam int unsigned Slots = CFG.sn_slots,
    localparam int unsigned SlotSpace = 2 ** SN_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // Slot table
    input  logic       [SlotSpace-1:0]               busy,
    // Only the DBID, write data progress, owner, QoS and tag operation of a slot are read.
    // verilator lint_off UNUSEDSIGNAL
    input  expect_t    [SlotSpace-1:0]               expected,
    input  slot_got_t  [SlotSpace-1:0]               got,
    input  slot_info_t [SlotSpace-1:0]               info,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [SlotSpace-1:0][  DBID_W-1:0] dbid,
    input  logic       [SlotSpace-1:0][SN_GEN_W-1:0] generation,
    input  logic       [SlotSpace-1:0]               abort_pending,    // starts no write data
    output logic                                     send_take_valid,
    output logic       [SN_SLOT_W-1:0]               send_take_slot,

    // WriteDataCancel for a DBID response that reached no live slot
    input  logic              cancel_valid,
    input  logic [DBID_W-1:0] cancel_dbid,
    output logic              cancel_ready,
    output logic              cancel_room,   // two places free

    // Last beat of a write handed to the link
    output logic       sent_valid,
    output sn_txn_id_t sent_txn,
    output logic       partial_valid, // a data beat with some bytes disabled, for sent_txn

    // Data buffer reader
    output logic                    dbuf_read_valid,
    input  logic                    dbuf_read_ready,
    output logic  [DBUF_LINE_W-1:0] dbuf_read_line,
    output logic                    dbuf_read_beat,
    input  logic                    dbuf_read_rsp_valid,
    input  beat_t                   dbuf_read_data,

    // SN TXDAT link
    output logic      flit_valid,
    output dat_flit_t flit,
    input  logic      credit_return
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned CancelCountWidth = $clog2(Slots + 1);
  localparam int unsigned Latency = DBUF_READ_LATENCY;
  localparam logic [NODE_ID_W-1:0] HomeId = NODE_ID_W'(CFG.hn_node_id);
  localparam logic [NODE_ID_W-1:0] SnId = NODE_ID_W'(CFG.sn_node_id);

  // One beat on its way through the buffer read
  typedef struct packed {
    logic              cancel;
    sn_txn_id_t        txn;
    logic [DBID_W-1:0] dbid;
    logic [QOS_W-1:0]  qos;
    tag_op_e           tag_op;
    logic              beat;
  } beat_desc_t;

  typedef struct packed {
    dat_flit_t  flit;
    sn_txn_id_t txn;
    logic       last;     // second beat of a write
    logic       partial;  // write data beat with some bytes disabled
  } out_entry_t;

  // SEND REQUESTS
  // A slot asks to send once its DBID has come and until its first beat starts. It waits while
  // beats of an earlier write of the slot, aborted after its data started, are still on their
  // way, because the generation of its TxnID may have come round to theirs.
  logic    [Slots-1:0]                  in_flight_q;  // a write of the slot has beats to send
  logic    [Slots-1:0]                  send_request;
  logic    [Slots-1:0][DBUF_LINE_W-1:0] send_line;
  logic    [Slots-1:0][     DBID_W-1:0] send_dbid;
  logic    [Slots-1:0][      QOS_W-1:0] send_qos;
  tag_op_e [Slots-1:0]                  send_tag_op;
  logic    [Slots-1:0][   SN_GEN_W-1:0] send_generation;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      send_request[slot] = busy[slot] && expected[slot].dbid && got[slot].dbid &&
          !got[slot].data_started && !abort_pending[slot] && !in_flight_q[slot];
      send_line[slot] = info[slot].owner;
      send_dbid[slot] = dbid[slot];
      send_qos[slot] = info[slot].qos;
      send_tag_op[slot] = info[slot].tag_op;
      send_generation[slot] = generation[slot];
    end
  end

  // CANCEL QUEUE
  // The queue is never offered a cancel it cannot hold. SN RXRSP is popped only while two places
  // are free (one for the message already popped), and an abort waits for a free place.
  logic                        cancel_head_valid;
  logic [          DBID_W-1:0] cancel_head;
  logic                        cancel_pop;
  logic [CancelCountWidth-1:0] cancel_count;

  jun_fifo #(
      .T    (logic [DBID_W-1:0]),
      .DEPTH(Slots)
  ) u_cancel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cancel_valid),
      .in_ready (cancel_ready),
      .in_data  (cancel_dbid),
      .out_valid(cancel_head_valid),
      .out_ready(cancel_pop),
      .out_data (cancel_head),
      .count    (cancel_count)
  );

  assign cancel_room = (cancel_count <= CancelCountWidth'(Slots - 2));

  // MESSAGE SELECT
  logic       [      Slots-1:0] send_grant;
  logic       [  SN_SLOT_W-1:0] send_grant_index;
  logic                         send_grant_valid;
  logic                         message_valid_q;
  beat_desc_t                   message_q;
  logic       [DBUF_LINE_W-1:0] message_line_q;
  logic                         issue;
  logic                         message_free;
  logic                         load_cancel;
  logic                         load_send;

  jun_rr_arb #(
      .N(Slots)
  ) u_send_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (send_request),
      .advance    (load_send),
      .grant      (send_grant),
      .grant_index(send_grant_index),
      .grant_valid(send_grant_valid)
  );

  // One-hot select, because the arbiter and this select share a cycle.
  beat_desc_t                   granted;
  logic       [DBUF_LINE_W-1:0] granted_line;
  logic       [            1:0] granted_tag_op;

  always_comb begin
    granted          = '0;
    granted_line     = '0;
    granted_tag_op   = '0;
    granted.txn.slot = send_grant_index;
    for (int slot = 0; slot < Slots; slot++) begin
      if (send_grant[slot]) begin
        granted.txn.generation |= send_generation[slot];
        granted.dbid |= send_dbid[slot];
        granted.qos |= send_qos[slot];
        granted_tag_op |= send_tag_op[slot];
        granted_line |= send_line[slot];
      end
    end
    granted.tag_op = tag_op_e'(granted_tag_op);
  end

  // A new message loads as the second beat of the last one issues, so writes go back to back.
  assign message_free    = !message_valid_q || (issue && message_q.beat);
  assign load_cancel     = message_free && cancel_head_valid;
  assign load_send       = message_free && !cancel_head_valid && send_grant_valid;
  assign cancel_pop      = load_cancel;
  assign send_take_valid = load_send;
  assign send_take_slot  = send_grant_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      message_valid_q <= 1'b0;
      message_q       <= '0;
      message_line_q  <= '0;
    end else if (load_cancel) begin
      message_valid_q <= 1'b1;
      message_q <= '{
          cancel: 1'b1,
          txn: '0,
          dbid: cancel_head,
          qos: '0,
          tag_op: TAG_OP_INVALID,
          beat: 1'b0
      };
      message_line_q <= '0;
    end else if (load_send) begin
      message_valid_q <= 1'b1;
      message_q       <= granted;
      message_line_q  <= granted_line;
    end else if (issue) begin
      message_valid_q <= !message_q.beat;
      message_q.beat  <= 1'b1;
    end
  end

  // BEAT ISSUE
  // A beat issues only if the output queue can hold it with every beat already in flight, so the
  // fixed-latency buffer answer always has a place.
  logic       [      Latency-1:0] flight_valid_q;
  beat_desc_t [      Latency-1:0] flight_q;
  logic       [OutCountWidth-1:0] out_count;
  logic       [  OutCountWidth:0] out_claimed;
  logic                           room;

  always_comb begin
    out_claimed = (OutCountWidth + 1)'(out_count);
    for (int stage = 0; stage < Latency; stage++) begin
      out_claimed += (OutCountWidth + 1)'(flight_valid_q[stage]);
    end
  end

  assign room            = (out_claimed < (OutCountWidth + 1)'(OutDepth));
  assign dbuf_read_valid = message_valid_q && !message_q.cancel && room;
  assign dbuf_read_line  = message_line_q;
  assign dbuf_read_beat  = message_q.beat;
  assign issue           = message_valid_q && room && (message_q.cancel || dbuf_read_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
      flight_q       <= '0;
    end else begin
      flight_valid_q[0] <= issue;
      flight_q[0]       <= message_q;
      for (int stage = 1; stage < Latency; stage++) begin
        flight_valid_q[stage] <= flight_valid_q[stage-1];
        flight_q[stage]       <= flight_q[stage-1];
      end
    end
  end

  // FLIT BUILD
  beat_desc_t arrive;
  out_entry_t arrive_entry;
  logic       out_ready;
  logic       out_valid;
  out_entry_t out_entry;
  logic       link_ready;

  assign arrive = flight_q[Latency-1];

  always_comb begin
    arrive_entry               = '0;
    arrive_entry.txn           = arrive.txn;
    arrive_entry.last          = !arrive.cancel && arrive.beat;
    arrive_entry.flit.qos      = arrive.qos;
    arrive_entry.flit.tgt_id   = SnId;
    arrive_entry.flit.src_id   = HomeId;
    arrive_entry.flit.txn_id   = arrive.dbid;
    arrive_entry.flit.resp_err = RESP_ERR_OK;
    arrive_entry.flit.resp     = RESP_I;
    arrive_entry.flit.beat     = arrive.beat;
    if (arrive.cancel) begin
      arrive_entry.flit.opcode = WRITE_DATA_CANCEL;
      arrive_entry.flit.tag_op = TAG_OP_INVALID;
    end else begin
      arrive_entry.flit.opcode = NON_COPY_BACK_WR_DATA;
      arrive_entry.flit.tag_op = arrive.tag_op;
      arrive_entry.flit.tag = (arrive.tag_op != TAG_OP_INVALID) ? dbuf_read_data.tag : '0;
      arrive_entry.flit.tag_update  = (arrive.tag_op == TAG_OP_UPDATE) ?
          dbuf_read_data.tag_update : '0;
      arrive_entry.flit.byte_enable = dbuf_read_data.byte_enable;
      arrive_entry.partial = !(&dbuf_read_data.byte_enable);
      arrive_entry.flit.poison = dbuf_read_data.poison;
      arrive_entry.flit.parity = dbuf_read_data.parity;
      arrive_entry.flit.data = dbuf_read_data.data;
    end
  end

  jun_fifo #(
      .T    (out_entry_t),
      .DEPTH(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flight_valid_q[Latency-1]),
      .in_ready (out_ready),
      .in_data  (arrive_entry),
      .out_valid(out_valid),
      .out_ready(link_ready),
      .out_data (out_entry),
      .count    (out_count)
  );

  // LINK
  jun_link_tx #(
      .FLIT_T     (dat_flit_t),
      .MAX_CREDITS(15)
  ) u_link (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (out_valid),
      .in_ready     (link_ready),
      .in_flit      (out_entry.flit),
      .flit_valid   (flit_valid),
      .flit         (flit),
      .credit_return(credit_return)
  );

  assign sent_valid = out_valid && link_ready && out_entry.last;
  assign sent_txn = out_entry.txn;
  assign partial_valid = out_valid && link_ready && out_entry.partial;

  // WRITES IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (load_send && send_grant_index == SN_SLOT_W'(slot)) begin
          in_flight_q[slot] <= 1'b1;
        end else if (sent_valid && sent_txn.slot == SN_SLOT_W'(slot)) begin
          in_flight_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); cancel_kept :
  assert property (cancel_valid |-> cancel_ready)
  else $error("jun_sn_txdat: WriteDataCancel for DBID %0d lost, queue full", cancel_dbid);

  cancel_bounded :
  assert property (cancel_count <= CancelCountWidth'(Slots))
  else $error("jun_sn_txdat: cancel queue count %0d", cancel_count);

  take_requested :
  assert property (send_take_valid |-> send_request[send_take_slot])
  else $error("jun_sn_txdat: slot %0d taken without a request", send_take_slot);

  grant_one_hot :
  assert property ($onehot0(send_grant))
  else $error("jun_sn_txdat: send grant %b", send_grant);

  read_held :
  assert property (dbuf_read_valid && !dbuf_read_ready |=> dbuf_read_valid && $stable(
      {dbuf_read_line, dbuf_read_beat}
  ))
  else $error("jun_sn_txdat: buffer read dropped or changed while waiting");

  read_answered :
  assert property (flight_valid_q[Latency-1] && !arrive.cancel |-> dbuf_read_rsp_valid)
  else $error("jun_sn_txdat: no buffer data for slot %0d beat %0d", arrive.txn.slot, arrive.beat);

  out_has_room :
  assert property (flight_valid_q[Latency-1] |-> out_ready)
  else $error("jun_sn_txdat: output queue full at a buffer answer");

  logic                open_beat_q;  // beat 0 sent, beat 1 not yet
  logic [TXN_ID_W-1:0] open_txn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_beat_q <= 1'b0;
      open_txn_q  <= '0;
    end else if (flit_valid) begin
      open_beat_q <= !flit.beat;
      open_txn_q  <= flit.txn_id;
    end
  end

  beats_in_order :
  assert property (flit_valid |-> flit.beat == open_beat_q &&
                   (!open_beat_q || flit.txn_id == open_txn_q))
  else $error("jun_sn_txdat: beat %0d of TxnID %0d out of order", flit.beat, flit.txn_id);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
