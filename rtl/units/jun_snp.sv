// Snoop engine with the RXRSP and RXDAT routers.
module jun_snp
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type rsp_flit_t = jun_pkg::rsp_flit_t,
    parameter type dat_flit_t = jun_pkg::dat_flit_t,
    parameter type snp_flit_t = jun_pkg::snp_flit_t,
    parameter type req_info_t = jun_pkg::req_info_t,
    parameter type write_t = jun_pkg::dbuf_write_t,
    localparam int unsigned Ids = TRACKER_MAX + SF_VICTIM_MAX,
    localparam int unsigned VictimDepth = CFG.sf_victim_depth,
    localparam int unsigned Reports = 3
) (
    input logic clk,
    input logic rst_n,
    input logic link_enable, // init sweep done

    // RXRSP and RXDAT links
    input  logic      rxrsp_flit_valid,
    input  rsp_flit_t rxrsp_flit,
    output logic      rxrsp_credit_return,
    input  logic      rxdat_flit_valid,
    input  dat_flit_t rxdat_flit,
    output logic      rxdat_credit_return,

    // CompAck and write data for the flow sequencer
    output logic      ack_valid,
    output rsp_flit_t ack_flit,
    output logic      wdata_valid,
    output dat_flit_t wdata_flit,

    // Shared RXDAT writer port of the data buffer
    input  logic   own_write_valid,
    input  write_t own_write,
    output logic   dbuf_write_valid,
    input  logic   dbuf_write_ready,  // RXDAT may be popped this cycle
    output write_t dbuf_write,

    // Zero line of a tracker entry, held until both beats are taken
    input  logic               zero_valid,
    input  logic [ENTRY_W-1:0] zero_line,
    output logic               zero_done,

    // Transaction snoops
    input  logic                          snoop_req_valid,
    output logic                          snoop_req_ready,
    input  logic        [    ENTRY_W-1:0] snoop_req_entry,
    input  snp_opcode_e                   snoop_req_opcode,
    input  logic        [     RN_MAX-1:0] snoop_req_targets,
    input  logic        [LINE_ADDR_W-1:0] snoop_req_line,
    input  logic                          snoop_req_ns,
    input  logic        [      QOS_W-1:0] snoop_req_qos,
    input  logic                          snoop_req_ret_to_src,

    // Back-invalidation snoops
    input  logic                          victim_snoop_valid,
    output logic                          victim_snoop_ready,
    input  logic        [LINE_ADDR_W-1:0] victim_snoop_line,
    input  logic        [     RN_MAX-1:0] victim_snoop_targets,
    input  snp_opcode_e                   victim_snoop_opcode,
    input  logic        [DBUF_LINE_W-1:0] victim_snoop_id,

    // TXSNP
    output logic      snp_valid,
    input  logic      snp_ready,
    output snp_flit_t snp_flit,

    // Transaction snoop completions
    output logic               snoop_done_valid,
    output logic [ENTRY_W-1:0] snoop_done_entry,
    output logic               snoop_done_data,      // data came, clean or dirty
    output logic               snoop_done_dirty,     // data came with PD set
    output logic               snoop_done_partial,
    output logic               snoop_done_poisoned,
    output logic [RN_ID_W-1:0] snoop_done_data_rn,
    output logic [ RN_MAX-1:0] snoop_done_kept,      // responders left in SC or UC
    output logic               snoop_done_error,     // a response carried a Resp the snoop forbids

    // Back-invalidation completions
    output logic                   victim_done_valid,
    output logic [DBUF_LINE_W-1:0] victim_done_id,
    output logic                   victim_done_dirty,

    // Line of each snoop id, for error records. Only the address is read.
    // verilator lint_off UNUSEDSIGNAL
    input req_info_t [TRACKER_MAX-1:0] entry_info,
    // verilator lint_on UNUSEDSIGNAL
    input logic [TRACKER_MAX-1:0] entry_valid,
    input logic [VictimDepth-1:0][LINE_ADDR_W-1:0] victim_line,

    output logic [Ids-1:0] waiting,  // responses outstanding

    output logic        [Reports-1:0] error_valid,
    output err_report_t [Reports-1:0] error_report
);

  localparam int unsigned IdWidth = DBUF_LINE_W;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned VictimIndexWidth = $clog2(SF_VICTIM_MAX);
  localparam logic [NODE_ID_W-1:0] HomeId = NODE_ID_W'(CFG.hn_node_id);
  localparam logic [RN_MAX-1:0] RnMask = RN_MAX'((33'd1 << CFG.rn_count) - 33'd1);

  typedef enum logic [1:0] {
    ROUTE_SNOOP   = 2'd0,
    ROUTE_FORWARD = 2'd1,  // CompAck or write data
    ROUTE_ZERO    = 2'd2,
    ROUTE_OTHER   = 2'd3   // not sent on this channel
  } route_e;

  function automatic logic [LINE_ADDR_W-1:0] line_of(input logic [IdWidth-1:0] id);
    logic [IdWidth-1:0] victim;
    victim = id - IdWidth'(DBUF_SF_VICTIM_BASE);
    if (id < IdWidth'(TRACKER_MAX)) begin
      return entry_info[id[ENTRY_W-1:0]].addr[ADDR_W-1:LINE_OFFSET_W];
    end else if (victim < IdWidth'(VictimDepth)) begin
      return victim_line[victim[VictimIndexWidth-1:0]];
    end
    return '0;
  endfunction

  // LINK RECEIVERS
  // RXRSP is popped every cycle, because every message on it is sunk. RXDAT is popped only while
  // the data buffer is ready, which holds back its credits instead of losing a beat there. A
  // popped beat reaches the data buffer two cycles later, as a snoop beat or as the flow
  // sequencer's own write. A zero line beat takes the place of a pop.
  logic      dat_in_ready;
  logic      rsp_valid_q;
  rsp_flit_t rsp_q;
  logic      dat_valid_q;
  dat_flit_t dat_q;
  // Only the registered flits are read here.
  // verilator lint_off UNUSEDSIGNAL
  logic      rsp_head_valid;
  rsp_flit_t rsp_head;
  logic      rsp_pop;
  logic      dat_head_valid;
  dat_flit_t dat_head;
  logic      dat_pop;
  // verilator lint_on UNUSEDSIGNAL

  jun_link_rx_stage #(
      .FLIT_T(rsp_flit_t),
      .DEPTH (CFG.link_depth)
  ) u_rxrsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (link_enable),
      .flit_valid   (rxrsp_flit_valid),
      .flit         (rxrsp_flit),
      .credit_return(rxrsp_credit_return),
      .ready        (1'b1),
      .head_valid   (rsp_head_valid),
      .head_flit    (rsp_head),
      .pop          (rsp_pop),
      .taken_valid  (rsp_valid_q),
      .taken_flit   (rsp_q)
  );

  jun_link_rx_stage #(
      .FLIT_T(dat_flit_t),
      .DEPTH (CFG.link_depth)
  ) u_rxdat (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (link_enable),
      .flit_valid   (rxdat_flit_valid),
      .flit         (rxdat_flit),
      .credit_return(rxdat_credit_return),
      .ready        (dat_in_ready),
      .head_valid   (dat_head_valid),
      .head_flit    (dat_head),
      .pop          (dat_pop),
      .taken_valid  (dat_valid_q),
      .taken_flit   (dat_q)
  );

  assign dat_in_ready = dbuf_write_ready && !zero_valid;

  // ROUTING
  // The route is decoded from the buffer head, so the registered flit carries it ready.
  route_e rsp_head_route;
  route_e dat_head_route;
  route_e rsp_route_q;
  route_e dat_route_q;

  always_comb begin
    unique case (rsp_head.opcode)
      SNP_RESP:        rsp_head_route = ROUTE_SNOOP;
      COMP_ACK:        rsp_head_route = ROUTE_FORWARD;
      RSP_LCRD_RETURN: rsp_head_route = ROUTE_ZERO;
      default:         rsp_head_route = ROUTE_OTHER;
    endcase

    unique case (dat_head.opcode)
      SNP_RESP_DATA, SNP_RESP_DATA_PTL: dat_head_route = ROUTE_SNOOP;
      COPY_BACK_WR_DATA, NON_COPY_BACK_WR_DATA, NCB_WR_DATA_COMP_ACK, WRITE_DATA_CANCEL:
      dat_head_route = ROUTE_FORWARD;
      DAT_LCRD_RETURN: dat_head_route = ROUTE_ZERO;
      default: dat_head_route = ROUTE_OTHER;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_route_q <= ROUTE_ZERO;
      dat_route_q <= ROUTE_ZERO;
    end else begin
      rsp_route_q <= rsp_head_route;
      dat_route_q <= dat_head_route;
    end
  end

  // RESPONDER DECODE
  // The responding RN is decoded one-hot from the buffer head, so the snoop rows read a register
  // instead of a decoder behind the flit register. It is zero for a source that is not an RN.
  logic [RN_MAX-1:0] rsp_rn_hot_q;
  logic [RN_MAX-1:0] dat_rn_hot_q;

  function automatic logic [RN_MAX-1:0] rn_hot(input logic [NODE_ID_W-1:0] src_id);
    logic [RN_MAX-1:0] hot;
    hot = '0;
    if (src_id < NODE_ID_W'(CFG.rn_count)) begin
      hot[src_id[RN_ID_W-1:0]] = 1'b1;
    end
    return hot;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_rn_hot_q <= '0;
      dat_rn_hot_q <= '0;
    end else begin
      if (rsp_pop) rsp_rn_hot_q <= rn_hot(rsp_head.src_id);
      if (dat_pop) dat_rn_hot_q <= rn_hot(dat_head.src_id);
    end
  end

  assign ack_valid   = rsp_valid_q && (rsp_route_q == ROUTE_FORWARD);
  assign ack_flit    = rsp_q;
  assign wdata_valid = dat_valid_q && (dat_route_q == ROUTE_FORWARD);
  assign wdata_flit  = dat_q;

  // ISSUE
  // verilator lint_off UNUSEDSIGNAL
  logic      [                1:0] issue_grant;  // the index is used instead
  // verilator lint_on UNUSEDSIGNAL
  logic                            issue_grant_index;
  logic                            issue_grant_valid;
  logic                            queue_ready;
  logic      [QueueCountWidth-1:0] queue_count;
  logic                            open_valid;
  logic                            open_victim;
  logic      [        IdWidth-1:0] open_id;
  logic      [         RN_MAX-1:0] open_targets;
  snp_flit_t                       open_flit;

  jun_rr_arb #(
      .N(2)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({victim_snoop_valid, snoop_req_valid} & {2{queue_ready}}),
      .advance    (issue_grant_valid),
      .grant      (issue_grant),
      .grant_index(issue_grant_index),
      .grant_valid(issue_grant_valid)
  );

  assign open_valid         = issue_grant_valid;
  assign open_victim        = issue_grant_index;
  assign snoop_req_ready    = open_valid && !open_victim;
  assign victim_snoop_ready = open_valid && open_victim;
  assign open_id            = open_victim ? victim_snoop_id : IdWidth'(snoop_req_entry);
  assign open_targets       = (open_victim ? victim_snoop_targets : snoop_req_targets) & RnMask;

  always_comb begin
    open_flit                 = '0;
    open_flit.qos             = open_victim ? '0 : snoop_req_qos;
    open_flit.src_id          = HomeId;
    open_flit.txn_id          = TXN_ID_W'(open_id);
    open_flit.tgt_mask        = open_targets;
    open_flit.opcode          = open_victim ? victim_snoop_opcode : snoop_req_opcode;
    open_flit.line_addr       = open_victim ? victim_snoop_line : snoop_req_line;
    open_flit.ns              = !open_victim && snoop_req_ns;
    open_flit.do_not_go_to_sd = 1'b1;
    open_flit.ret_to_src      = !open_victim && snoop_req_ret_to_src;
  end

  jun_fifo #(
      .T    (snp_flit_t),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (open_valid),
      .in_ready (queue_ready),
      .in_data  (open_flit),
      .out_valid(snp_valid),
      .out_ready(snp_ready),
      .out_data (snp_flit),
      .count    (queue_count)
  );

  // SNOOP RESPONSES
  logic                      rsp_is_snoop;
  logic                      dat_is_snoop;
  logic [WORDS_PER_BEAT-1:0] dat_poison;
  logic [       IdWidth-1:0] rsp_id;
  logic                      rsp_known;
  logic                      rsp_take;
  logic                      rsp_resp_ok;
  logic [       IdWidth-1:0] dat_id;
  logic                      dat_known;
  logic                      dat_take;
  logic                      dat_apply;
  logic                      dat_quiet;
  logic                      dat_resp_ok;
  logic                      done_valid;
  logic [       IdWidth-1:0] done_id;
  logic                      done_dirty;

  assign rsp_is_snoop = rsp_valid_q && (rsp_route_q == ROUTE_SNOOP);
  assign dat_is_snoop = dat_valid_q && (dat_route_q == ROUTE_SNOOP);

  // RespErr DERR or NDERR on snoop data poisons the whole beat
  assign dat_poison   = dat_q.poison | {WORDS_PER_BEAT{dat_q.resp_err[1]}};

  jun_snp_collect #(
      .CFG       (CFG),
      .rsp_flit_t(rsp_flit_t),
      .dat_flit_t(dat_flit_t)
  ) u_collect (
      .clk            (clk),
      .rst_n          (rst_n),
      .open_valid     (open_valid),
      .open_id        (open_id),
      .open_targets   (open_targets),
      .open_opcode    (open_flit.opcode),
      .open_ret_to_src(open_flit.ret_to_src),
      .rsp_valid      (rsp_is_snoop),
      .rsp_flit       (rsp_q),
      .rsp_rn_hot     (rsp_rn_hot_q),
      .dat_flit       (dat_q),
      .dat_rn_hot     (dat_rn_hot_q),
      .dat_valid      (dat_is_snoop),
      .dat_poison     (dat_poison),
      .rsp_id         (rsp_id),
      .rsp_known      (rsp_known),
      .rsp_take       (rsp_take),
      .rsp_resp_ok    (rsp_resp_ok),
      .dat_id         (dat_id),
      .dat_known      (dat_known),
      .dat_take       (dat_take),
      .dat_apply      (dat_apply),
      .dat_quiet      (dat_quiet),
      .dat_resp_ok    (dat_resp_ok),
      .done_valid     (done_valid),
      .done_id        (done_id),
      .done_kept      (snoop_done_kept),
      .done_data_rn   (snoop_done_data_rn),
      .done_data      (snoop_done_data),
      .done_dirty     (done_dirty),
      .done_partial   (snoop_done_partial),
      .done_poisoned  (snoop_done_poisoned),
      .done_error     (snoop_done_error),
      .waiting        (waiting)
  );

  assign snoop_done_valid  = done_valid && (done_id < IdWidth'(TRACKER_MAX));
  assign snoop_done_entry  = done_id[ENTRY_W-1:0];
  assign snoop_done_dirty  = done_dirty;

  assign victim_done_valid = done_valid && (done_id >= IdWidth'(DBUF_SF_VICTIM_BASE));
  assign victim_done_id    = done_id;
  assign victim_done_dirty = done_dirty;

  // ZERO LINE
  // Beat 0 then beat 1, each in a cycle with no pop, so it meets neither RXDAT writer
  logic   zero_take;
  logic   zero_beat_q;
  logic   zero_write_valid_q;
  write_t zero_write;
  write_t zero_write_q;

  assign zero_take = zero_valid && dbuf_write_ready;
  assign zero_done = zero_take && zero_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_beat_q        <= 1'b0;
      zero_write_valid_q <= 1'b0;
    end else begin
      if (zero_take) zero_beat_q <= !zero_beat_q;
      zero_write_valid_q <= zero_take;
    end
  end

  always_comb begin
    zero_write             = '0;
    zero_write.line        = DBUF_LINE_W'(zero_line);
    zero_write.beat        = zero_beat_q;
    zero_write.source      = DBUF_SRC_OWN;
    zero_write.byte_enable = '1;
  end

  always_ff @(posedge clk) begin
    if (zero_take) begin
      zero_write_q <= zero_write;
    end
  end

  // DATA BUFFER WRITE
  // A write data beat from the flow sequencer comes one cycle after wdata_valid, in the cycle its
  // flit would have occupied here, so the two writers never meet.
  write_t snoop_write;

  always_comb begin
    snoop_write              = '0;
    snoop_write.line         = dat_id;
    snoop_write.beat         = dat_q.beat;
    snoop_write.source       = DBUF_SRC_SNOOP;
    snoop_write.check_parity = 1'b1;
    snoop_write.byte_enable  = dat_q.byte_enable;
    snoop_write.poison       = dat_poison;
    snoop_write.parity       = dat_q.parity;
    snoop_write.tag          = dat_q.tag;
    snoop_write.data         = dat_q.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_write_valid <= 1'b0;
    end else begin
      dbuf_write_valid <= dat_take || own_write_valid || zero_write_valid_q;
    end
  end

  // The snoop beat is loaded whether or not it is taken, because dbuf_write_valid alone says
  // whether the data buffer writes it. That keeps the row check off the data register enables.
  always_ff @(posedge clk) begin
    if (dat_is_snoop) begin
      dbuf_write <= snoop_write;
    end else if (own_write_valid) begin
      dbuf_write <= own_write;
    end else if (zero_write_valid_q) begin
      dbuf_write <= zero_write_q;
    end
  end

  // ERROR REPORTS
  // A snoop response naming a closed snoop of a live tracker entry names a live transaction. A
  // data message is one fault, so its protocol record is written at its first beat (DataID 0).
  logic          rsp_entry_live;
  logic          dat_entry_live;
  logic          dat_first_beat;
  logic          rsp_error;
  proto_reason_e rsp_reason;
  logic          dat_error;
  proto_reason_e dat_reason;
  logic          poison_error;
  err_report_t   poison_report;

  assign rsp_entry_live = (rsp_q.txn_id < TXN_ID_W'(TRACKER_MAX)) &&
      entry_valid[rsp_q.txn_id[ENTRY_W-1:0]];
  assign dat_entry_live = (dat_q.txn_id < TXN_ID_W'(TRACKER_MAX)) &&
      entry_valid[dat_q.txn_id[ENTRY_W-1:0]];
  assign dat_first_beat = (dat_q.beat == '0);

  always_comb begin
    rsp_error  = rsp_valid_q && (rsp_route_q != ROUTE_FORWARD);
    rsp_reason = PROTO_UNEXPECTED;
    if (rsp_route_q == ROUTE_ZERO) begin
      rsp_reason = PROTO_OPCODE_ZERO;
    end else if (rsp_route_q == ROUTE_SNOOP) begin
      if (!rsp_known) begin
        rsp_reason = rsp_entry_live ? PROTO_UNEXPECTED : PROTO_UNKNOWN_ID;
      end else if (!rsp_take) begin
        rsp_reason = PROTO_UNEXPECTED;
      end else begin
        rsp_error  = rsp_valid_q && !rsp_resp_ok;
        rsp_reason = PROTO_BAD_FIELD;
      end
    end

    dat_error  = dat_valid_q && (dat_route_q != ROUTE_FORWARD);
    dat_reason = PROTO_UNEXPECTED;
    if (dat_route_q == ROUTE_ZERO) begin
      dat_reason = PROTO_OPCODE_ZERO;
    end else if (dat_route_q == ROUTE_SNOOP) begin
      dat_error = dat_valid_q && dat_first_beat;
      if (!dat_known) begin
        dat_reason = dat_entry_live ? PROTO_UNEXPECTED : PROTO_UNKNOWN_ID;
      end else if (!dat_take && !dat_quiet) begin
        dat_reason = dat_resp_ok ? PROTO_UNEXPECTED : PROTO_BAD_FIELD;
      end else begin
        dat_error  = dat_valid_q && dat_first_beat && !dat_resp_ok;
        dat_reason = PROTO_BAD_FIELD;
      end
    end

    poison_error           = dat_apply && (dat_poison != '0);
    poison_report.err_type = ERR_POISON;
    poison_report.severity = SEV_DEFERRED;
    poison_report.addr     = {line_of(dat_id), LINE_OFFSET_W'(0)};
    poison_report.source   = dat_q.src_id;
    poison_report.syndrome = {10'd0, 1'b0, dat_q.beat, dat_poison};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid <= '0;
    end else begin
      error_valid <= {poison_error, dat_error, rsp_error};
    end
  end

  always_ff @(posedge clk) begin
    error_report[0] <= protocol_report(
        (rsp_known || rsp_entry_live) ? line_of(rsp_id) : '0, rsp_q.src_id, rsp_q.txn_id,
        rsp_reason, CHAN_RXRSP
    );
    error_report[1] <= protocol_report(
        (dat_known || dat_entry_live) ? line_of(dat_id) : '0, dat_q.src_id, dat_q.txn_id,
        dat_reason, CHAN_RXDAT
    );
    error_report[2] <= poison_report;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); snoop_request_held :
  assert property (snoop_req_valid && !snoop_req_ready |=> snoop_req_valid && $stable(
      {snoop_req_entry, snoop_req_opcode, snoop_req_targets, snoop_req_line}
  ))
  else $error("jun_snp: snoop request of entry %0d dropped or changed", snoop_req_entry);

  victim_request_held :
  assert property (victim_snoop_valid && !victim_snoop_ready |=> victim_snoop_valid && $stable(
      {victim_snoop_id, victim_snoop_opcode, victim_snoop_targets, victim_snoop_line}
  ))
  else $error("jun_snp: back-invalidation %0d dropped or changed", victim_snoop_id);

  open_has_targets :
  assert property (open_valid |-> open_targets != '0)
  else $error("jun_snp: snoop id %0d has no target", open_id);

  open_opcode_known :
  assert property (open_valid |-> open_flit.opcode inside {[SNP_SHARED : SNP_MAKE_INVALID]})
  else $error("jun_snp: snoop id %0d has opcode %0d", open_id, open_flit.opcode);

  own_write_in_slot :
  assert property (own_write_valid |-> wdata_valid)
  else $error("jun_snp: own data write outside the cycle of its forwarded beat");

  zero_write_alone :
  assert property (zero_write_valid_q |-> !dat_valid_q)
  else $error("jun_snp: zero line beat in the slot of a popped RXDAT beat");

  zero_request_held :
  assert property (zero_valid && !zero_done |=> zero_valid && $stable(zero_line))
  else $error("jun_snp: zero line request of entry %0d dropped or changed", zero_line);

  one_completion :
  assert property (!(snoop_done_valid && victim_done_valid))
  else $error("jun_snp: completion id %0d reported to both owners", done_id);


  write_after_ready :
  assert property (dbuf_write_valid |-> $past(dbuf_write_ready, 2))
  else $error("jun_snp: data buffer write from a beat popped while the buffer was not ready");

  queue_bounded :
  assert property (queue_count <= QueueCountWidth'(QueueDepth))
  else $error("jun_snp: snoop queue count %0d", queue_count);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
