// Egress arbitration and flit build for TXRSP, TXDAT and TXSNP.
module jun_tx #(
    parameter jun_pkg::jun_cfg_t CFG = jun_pkg::JUN_CFG_DEFAULT,
    parameter type rsp_flit_t = jun_pkg::rsp_flit_t,
    parameter type dat_flit_t = jun_pkg::dat_flit_t,
    parameter type snp_flit_t = jun_pkg::snp_flit_t,
    parameter int unsigned DBUF_READ_LATENCY = 2
) (
    input logic clk,
    input logic rst_n,

    // TXRSP, TXDAT and TXSNP links
    output logic      txrsp_flit_valid,
    output rsp_flit_t txrsp_flit,
    input  logic      txrsp_credit_return,
    output logic      txdat_flit_valid,
    output dat_flit_t txdat_flit,
    input  logic      txdat_credit_return,
    output logic      txsnp_flit_valid,
    output snp_flit_t txsnp_flit,
    input  logic      txsnp_credit_return,

    // Tracker entries. Only the requester, TxnID and QoS are read here.
    // verilator lint_off UNUSEDSIGNAL
    input jun_pkg::req_info_t entry_info[jun_pkg::TRACKER_MAX],
    // verilator lint_on UNUSEDSIGNAL

    // RetryAck, PCrdGrant and error completions from rxreq
    input  logic      rxreq_rsp_valid,
    output logic      rxreq_rsp_ready,
    input  rsp_flit_t rxreq_rsp_flit,

    // Per-entry responses
    input  logic                 [jun_pkg::TRACKER_MAX-1:0] rsp_request,
    input  jun_pkg::rsp_opcode_e                            rsp_opcode     [jun_pkg::TRACKER_MAX],
    input  jun_pkg::resp_err_e                              rsp_resp_err   [jun_pkg::TRACKER_MAX],
    input  logic                 [                     2:0] rsp_resp       [jun_pkg::TRACKER_MAX],
    output logic                                            rsp_grant_valid,
    output logic                 [    jun_pkg::ENTRY_W-1:0] rsp_grant_entry,

    // Per-entry CompData
    input  logic               [jun_pkg::TRACKER_MAX-1:0] dat_request,
    input  jun_pkg::resp_e                                dat_resp       [jun_pkg::TRACKER_MAX],
    input  jun_pkg::resp_err_e                            dat_resp_err   [jun_pkg::TRACKER_MAX],
    output logic                                          dat_grant_valid,
    output logic               [    jun_pkg::ENTRY_W-1:0] dat_grant_entry,
    output logic                                          dat_done_valid,
    output logic               [    jun_pkg::ENTRY_W-1:0] dat_done_entry,

    // dbuf read port
    output logic                                           dbuf_read_valid,
    input  logic                                           dbuf_read_ready,
    output logic                [jun_pkg::DBUF_LINE_W-1:0] dbuf_read_line,
    input  jun_pkg::dbuf_beat_t                            dbuf_read_data,       // beat 0
    input  jun_pkg::dbuf_beat_t                            dbuf_read_data_upper, // beat 1

    // Snoops from jun_snp
    input  logic      snp_valid,
    output logic      snp_ready,
    input  snp_flit_t snp_flit
);
  import jun_pkg::*;

  localparam int unsigned LINK_CREDITS = 15;
  localparam int unsigned LINE_FIFO_DEPTH = DBUF_READ_LATENCY + 2;
  localparam int unsigned LINE_COUNT_W = $clog2(LINE_FIFO_DEPTH + 1);
  localparam logic [NODE_ID_W-1:0] HN_NODE_ID = NODE_ID_W'(CFG.hn_node_id);

  // Entries beyond the configured tracker never request
  localparam logic [TRACKER_MAX-1:0] ENTRY_MASK =
      TRACKER_MAX'((65'd1 << CFG.tracker_depth) - 65'd1);

  // TXRSP ENTRY ARBITER
  logic [TRACKER_MAX-1:0] rsp_entry_grant;
  logic [ENTRY_W-1:0] rsp_entry;
  logic rsp_entry_valid;
  logic rsp_entry_taken;

  jun_tx_arb #(
      .N(TRACKER_MAX)
  ) u_rsp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rsp_request & ENTRY_MASK),
      .advance    (rsp_entry_taken),
      .grant      (rsp_entry_grant),
      .grant_index(rsp_entry),
      .grant_valid(rsp_entry_valid)
  );

  rsp_flit_t entry_rsp_flit;

  // One-hot AND-OR select, which skips the encode and decode of the grant index
  always_comb begin
    logic [$bits(rsp_opcode_e)-1:0] opcode;
    logic [  $bits(resp_err_e)-1:0] resp_err;
    entry_rsp_flit = '0;
    opcode = '0;
    resp_err = '0;
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (rsp_entry_grant[e]) begin
        entry_rsp_flit.qos |= entry_info[e].qos;
        entry_rsp_flit.tgt_id |= entry_info[e].src_id;
        entry_rsp_flit.txn_id |= entry_info[e].txn_id;
        entry_rsp_flit.resp |= rsp_resp[e];
        opcode |= rsp_opcode[e];
        resp_err |= rsp_resp_err[e];
      end
    end
    entry_rsp_flit.opcode   = rsp_opcode_e'(opcode);
    entry_rsp_flit.resp_err = resp_err_e'(resp_err);
    entry_rsp_flit.src_id   = HN_NODE_ID;

    // Only the responses that name a DBID carry the entry index
    unique case (entry_rsp_flit.opcode)
      DBID_RESP, DBID_RESP_ORD, COMP_DBID_RESP, COMP: entry_rsp_flit.dbid = DBID_W'(rsp_entry);
      default: entry_rsp_flit.dbid = '0;
    endcase
    entry_rsp_flit.tag_op = (entry_rsp_flit.opcode == TAG_MATCH) ? TAG_OP_MATCH : TAG_OP_INVALID;
  end

  // TXRSP SOURCE SELECT
  // The two sources alternate whenever both are waiting.
  logic rxreq_turn;
  logic pick_rxreq;
  logic rsp_send_valid;
  logic rsp_send_ready;
  rsp_flit_t rsp_send_flit;

  assign pick_rxreq = rxreq_rsp_valid && (rxreq_turn || !rsp_entry_valid);
  assign rsp_send_valid = rxreq_rsp_valid || rsp_entry_valid;
  assign rsp_send_flit = pick_rxreq ? rxreq_rsp_flit : entry_rsp_flit;
  assign rxreq_rsp_ready = pick_rxreq && rsp_send_ready;
  assign rsp_entry_taken = !pick_rxreq && rsp_entry_valid && rsp_send_ready;
  assign rsp_grant_valid = rsp_entry_taken;
  assign rsp_grant_entry = rsp_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rxreq_turn <= 1'b0;
    end else if (rsp_send_valid && rsp_send_ready) begin
      rxreq_turn <= !pick_rxreq;
    end
  end

  jun_link_tx #(
      .FLIT_T     (rsp_flit_t),
      .MAX_CREDITS(LINK_CREDITS)
  ) u_txrsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (rsp_send_valid),
      .in_ready     (rsp_send_ready),
      .in_flit      (rsp_send_flit),
      .flit_valid   (txrsp_flit_valid),
      .flit         (txrsp_flit),
      .credit_return(txrsp_credit_return)
  );

  // TXDAT ENTRY ARBITER
  logic [TRACKER_MAX-1:0] dat_entry_grant;
  logic [ENTRY_W-1:0] dat_entry;
  logic dat_entry_valid;
  logic dat_pick;

  jun_tx_arb #(
      .N(TRACKER_MAX)
  ) u_dat_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (dat_request & ENTRY_MASK),
      .advance    (dat_pick),
      .grant      (dat_entry_grant),
      .grant_index(dat_entry),
      .grant_valid(dat_entry_valid)
  );

  // TXDAT READER
  // The picked entry reads its whole line in one request, and the next entry is picked in the
  // cycle the read is taken. Lines wait in a FIFO, so the reader runs ahead of the link and a
  // refused read costs no link cycle.
  typedef struct packed {
    logic [ENTRY_W-1:0]   entry;
    logic [QOS_W-1:0]     qos;
    logic [NODE_ID_W-1:0] tgt_id;
    logic [TXN_ID_W-1:0]  txn_id;
    resp_e                resp;
    resp_err_e            resp_err;
  } line_header_t;

  logic reader_valid;
  line_header_t reader;
  logic read_fire;
  logic reader_frees;
  logic [$clog2(DBUF_READ_LATENCY+1)-1:0] reads_in_flight;
  logic [LINE_COUNT_W-1:0] line_fifo_count;
  logic line_space;

  // A read is issued only when its line will find room in the line FIFO
  assign line_space = LINE_COUNT_W'(reads_in_flight) + line_fifo_count <
      LINE_COUNT_W'(LINE_FIFO_DEPTH);
  assign dbuf_read_valid = reader_valid && line_space;
  assign dbuf_read_line = DBUF_LINE_W'(reader.entry);
  assign read_fire = dbuf_read_valid && dbuf_read_ready;
  assign reader_frees = !reader_valid || read_fire;
  assign dat_pick = dat_entry_valid && reader_frees;
  assign dat_grant_valid = dat_pick;
  assign dat_grant_entry = dat_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_valid <= 1'b0;
    end else if (reader_frees) begin
      reader_valid <= dat_pick;
    end
  end

  line_header_t picked;

  always_comb begin
    logic [$bits(resp_e)-1:0] resp;
    logic [$bits(resp_err_e)-1:0] resp_err;
    picked = '0;
    resp = '0;
    resp_err = '0;
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (dat_entry_grant[e]) begin
        picked.qos |= entry_info[e].qos;
        picked.tgt_id |= entry_info[e].src_id;
        picked.txn_id |= entry_info[e].txn_id;
        resp |= dat_resp[e];
        resp_err |= dat_resp_err[e];
      end
    end
    picked.resp = resp_e'(resp);
    picked.resp_err = resp_err_e'(resp_err);
    picked.entry = dat_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader <= '0;
    end else if (dat_pick) begin
      reader <= picked;
    end
  end

  // READ LATENCY PIPE
  logic         pipe_valid [DBUF_READ_LATENCY];
  line_header_t pipe_header[DBUF_READ_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DBUF_READ_LATENCY; stage++) pipe_valid[stage] <= 1'b0;
    end else begin
      pipe_valid[0] <= read_fire;
      for (int stage = 1; stage < DBUF_READ_LATENCY; stage++) begin
        pipe_valid[stage] <= pipe_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    pipe_header[0] <= reader;
    for (int stage = 1; stage < DBUF_READ_LATENCY; stage++) begin
      pipe_header[stage] <= pipe_header[stage-1];
    end
  end

  always_comb begin
    reads_in_flight = '0;
    for (int stage = 0; stage < DBUF_READ_LATENCY; stage++) begin
      reads_in_flight = reads_in_flight + pipe_valid[stage];
    end
  end

  // LINE FIFO
  typedef struct packed {
    logic [WORDS_PER_BEAT-1:0]     poison;
    logic [BE_W-1:0]               parity;
    logic [TAG_GRANULES*TAG_W-1:0] tag;
    logic [DATA_W-1:0]             data;
  } beat_payload_t;

  typedef struct packed {
    line_header_t  header;
    beat_payload_t lower;
    beat_payload_t upper;
  } line_t;

  logic  line_valid;
  line_t line_in;
  logic  line_fifo_ready;
  logic  line_out_valid;
  line_t line_out;
  logic  line_pop;

  assign line_valid = pipe_valid[DBUF_READ_LATENCY-1];

  always_comb begin
    line_in.header       = pipe_header[DBUF_READ_LATENCY-1];
    line_in.lower.poison = dbuf_read_data.poison;
    line_in.lower.parity = dbuf_read_data.parity;
    line_in.lower.tag    = dbuf_read_data.tag;
    line_in.lower.data   = dbuf_read_data.data;
    line_in.upper.poison = dbuf_read_data_upper.poison;
    line_in.upper.parity = dbuf_read_data_upper.parity;
    line_in.upper.tag    = dbuf_read_data_upper.tag;
    line_in.upper.data   = dbuf_read_data_upper.data;
  end

  // The dbuf reports the bytes present and the tag updates, which CompData does not carry
  logic [        2*BE_W-1:0] unused_byte_enable;
  logic [2*TAG_GRANULES-1:0] unused_tag_update;
  assign unused_byte_enable = {dbuf_read_data.byte_enable, dbuf_read_data_upper.byte_enable};
  assign unused_tag_update  = {dbuf_read_data.tag_update, dbuf_read_data_upper.tag_update};

  jun_fifo #(
      .T    (line_t),
      .DEPTH(LINE_FIFO_DEPTH)
  ) u_line_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (line_valid),
      .in_ready (line_fifo_ready),
      .in_data  (line_in),
      .out_valid(line_out_valid),
      .out_ready(line_pop),
      .out_data (line_out),
      .count    (line_fifo_count)
  );

  // COMPDATA BUILD
  // The FIFO head sends beat 0 and then beat 1, and leaves with beat 1.
  logic          dat_send_valid;
  logic          dat_send_ready;
  dat_flit_t     dat_send_flit;
  logic          send_upper_q;
  beat_payload_t send_payload;

  assign dat_send_valid = line_out_valid;
  assign line_pop = dat_send_valid && dat_send_ready && send_upper_q;
  assign send_payload = send_upper_q ? line_out.upper : line_out.lower;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_upper_q <= 1'b0;
    end else if (dat_send_valid && dat_send_ready) begin
      send_upper_q <= !send_upper_q;
    end
  end

  always_comb begin
    dat_send_flit = '0;
    dat_send_flit.qos = line_out.header.qos;
    dat_send_flit.tgt_id = line_out.header.tgt_id;
    dat_send_flit.src_id = HN_NODE_ID;
    dat_send_flit.txn_id = line_out.header.txn_id;
    dat_send_flit.home_nid = HN_NODE_ID;
    dat_send_flit.opcode = COMP_DATA;
    dat_send_flit.resp_err = line_out.header.resp_err;
    dat_send_flit.resp = line_out.header.resp;
    dat_send_flit.dbid = DBID_W'(line_out.header.entry);
    dat_send_flit.beat = send_upper_q;
    dat_send_flit.byte_enable = '1;
    dat_send_flit.poison = send_payload.poison;
    dat_send_flit.parity = send_payload.parity;
    dat_send_flit.tag = send_payload.tag;
    dat_send_flit.data = send_payload.data;
  end

  // TXDAT LINK
  jun_link_tx #(
      .FLIT_T     (dat_flit_t),
      .MAX_CREDITS(LINK_CREDITS)
  ) u_txdat (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (dat_send_valid),
      .in_ready     (dat_send_ready),
      .in_flit      (dat_send_flit),
      .flit_valid   (txdat_flit_valid),
      .flit         (txdat_flit),
      .credit_return(txdat_credit_return)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_done_valid <= 1'b0;
      dat_done_entry <= '0;
    end else begin
      dat_done_valid <= dat_send_valid && dat_send_ready && dat_send_flit.beat;
      dat_done_entry <= ENTRY_W'(dat_send_flit.dbid);
    end
  end

  // TXSNP LINK
  jun_link_tx #(
      .FLIT_T     (snp_flit_t),
      .MAX_CREDITS(LINK_CREDITS)
  ) u_txsnp (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (snp_valid),
      .in_ready     (snp_ready),
      .in_flit      (snp_flit),
      .flit_valid   (txsnp_flit_valid),
      .flit         (txsnp_flit),
      .credit_return(txsnp_credit_return)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); controls_known :
  assert property (!$isunknown(
      {rxreq_rsp_valid, snp_valid, rsp_request, dat_request, dbuf_read_ready}
  ))
  else $error("jun_tx: control input unknown");

  rxreq_rsp_held :
  assert property (rxreq_rsp_valid && !rxreq_rsp_ready |=> rxreq_rsp_valid && $stable(
      rxreq_rsp_flit
  ))
  else $error("jun_tx: rxreq response changed before it was taken");

  snp_held :
  assert property (snp_valid && !snp_ready |=> snp_valid && $stable(snp_flit))
  else $error("jun_tx: snoop changed before it was taken");

  dbuf_read_held :
  assert property (dbuf_read_valid && !dbuf_read_ready |=> dbuf_read_valid && $stable(
      dbuf_read_line
  ))
  else $error("jun_tx: dbuf read request changed before it was taken");

  requests_in_tracker :
  assert property (((rsp_request | dat_request) & ~ENTRY_MASK) == '0)
  else $error("jun_tx: request from an entry beyond the tracker depth");

  line_fifo_never_full :
  assert property (line_valid |-> line_fifo_ready)
  else $error("jun_tx: CompData line returned with no room in the line FIFO");

  lines_within_fifo :
  assert property (32'(reads_in_flight) + 32'(line_fifo_count) <= LINE_FIFO_DEPTH)
  else
    $error(
        "jun_tx: %0d lines read and held for a FIFO of %0d",
        reads_in_flight + line_fifo_count,
        LINE_FIFO_DEPTH
    );

  // Every line taken by dbuf reaches the FIFO, and the FIFO head leaves only with its beat 1.
  line_read_arrives :
  assert property (read_fire |-> ##DBUF_READ_LATENCY line_valid)
  else $error("jun_tx: line read for entry %0d never reached the line FIFO", reader.entry);

  beat_one_follows :
  assert property (dat_send_valid && dat_send_ready && !send_upper_q |=>
                   dat_send_valid && send_upper_q && !$past(
      line_pop
  ))
  else $error("jun_tx: beat 0 of entry %0d not followed by its beat 1", $past(dat_send_flit.dbid));

  dat_request_dropped :
  assert property (dat_grant_valid |=> !dat_request[$past(dat_grant_entry)])
  else $error("jun_tx: entry %0d still requests CompData after its grant", $past(dat_grant_entry));

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
