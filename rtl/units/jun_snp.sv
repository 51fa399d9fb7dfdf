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
    input logic [VictimDepth-1:0][LINE_ADDR_W-1:0] victim_line,

    output logic [Ids-1:0] waiting,  // responses outstanding

    output logic        [Reports-1:0] error_valid,
    output err_report_t [Reports-1:0] error_report
);

  localparam int unsigned IdWidth = DBUF_LINE_W;
  localparam int unsigned IdSpace = 2 ** IdWidth;  // state arrays cover every id a flit can name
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

  // Collection state of one snoop
  typedef struct packed {
    logic [RN_MAX-1:0]         pending;
    logic [RN_MAX-1:0]         kept;
    logic [RN_ID_W-1:0]        data_rn;
    logic [BEATS_PER_LINE-1:0] beats;     // beats of data_rn seen while its message is open
    logic [RN_MAX-1:0]         dropping;  // a later data message has one beat in
    logic                      data;
    logic                      dirty;
    logic                      partial;
    logic                      poisoned;
    logic                      error;
  } row_t;

  function automatic logic id_exists(input int unsigned id);
    return (id < CFG.tracker_depth) || ((id >= DBUF_SF_VICTIM_BASE) &&
        (id < DBUF_SF_VICTIM_BASE + CFG.sf_victim_depth));
  endfunction

  // Resp values each snoop allows, by message kind
  function automatic logic resp_allowed(input snp_opcode_e opcode, input logic ret_to_src,
                                        input logic data, input logic partial,
                                        input logic [2:0] resp);
    logic allowed;
    allowed = 1'b0;
    if (partial) begin
      allowed = (opcode != SNP_MAKE_INVALID) && (resp == RESP_I_PD);
    end else if (!data) begin
      unique case (opcode)
        SNP_CLEAN, SNP_NOT_SHARED_DIRTY, SNP_SHARED:
        allowed = (resp == RESP_I) || ((resp == RESP_SC) && !ret_to_src);
        SNP_ONCE: allowed = (resp == RESP_I) || ((resp inside {RESP_SC, RESP_UC}) && !ret_to_src);
        SNP_CLEAN_SHARED: allowed = resp inside {RESP_I, RESP_SC, RESP_UC};
        default: allowed = (resp == RESP_I);
      endcase
    end else begin
      unique case (opcode)
        SNP_CLEAN, SNP_NOT_SHARED_DIRTY, SNP_SHARED:
        allowed = (resp inside {RESP_SC_PD, RESP_I_PD}) || ((resp inside {RESP_I, RESP_SC}) &&
                                                              ret_to_src);
        SNP_ONCE:
        allowed = (resp inside {RESP_SC_PD, RESP_I_PD}) ||
            ((resp inside {RESP_I, RESP_SC, RESP_UC}) && ret_to_src);
        SNP_UNIQUE, SNP_CLEAN_INVALID:
        allowed = (resp == RESP_I_PD) || ((resp == RESP_I) && ret_to_src);
        SNP_CLEAN_SHARED: allowed = resp inside {RESP_SC_PD, RESP_I_PD};
        default: allowed = 1'b0;
      endcase
    end
    return allowed;
  endfunction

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

  function automatic err_report_t protocol_report(
      input logic [LINE_ADDR_W-1:0] line, input logic [NODE_ID_W-1:0] source,
      input logic [TXN_ID_W-1:0] txn_id, input proto_reason_e reason, input rx_channel_e channel);
    err_report_t report;
    report.err_type = ERR_PROTOCOL;
    report.severity = SEV_INFO;
    report.addr     = {line, LINE_OFFSET_W'(0)};
    report.source   = source;
    report.syndrome = {channel, reason, txn_id};
    return report;
  endfunction

  // LINK RECEIVERS
  // RXRSP is popped every cycle, because every message on it is sunk. RXDAT is popped only while
  // the data buffer is ready, which holds back its credits instead of losing a beat there. A
  // popped beat reaches the data buffer two cycles later, as a snoop beat or as the flow
  // sequencer's own write.
  logic      rsp_in_valid;
  rsp_flit_t rsp_in;
  logic      dat_in_valid;
  logic      dat_in_pop;
  dat_flit_t dat_in;

  jun_link_rx #(
      .FLIT_T(rsp_flit_t),
      .DEPTH (CFG.link_depth)
  ) u_rxrsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (link_enable),
      .flit_valid   (rxrsp_flit_valid),
      .flit         (rxrsp_flit),
      .credit_return(rxrsp_credit_return),
      .out_valid    (rsp_in_valid),
      .out_ready    (1'b1),
      .out_flit     (rsp_in)
  );

  jun_link_rx #(
      .FLIT_T(dat_flit_t),
      .DEPTH (CFG.link_depth)
  ) u_rxdat (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (link_enable),
      .flit_valid   (rxdat_flit_valid),
      .flit         (rxdat_flit),
      .credit_return(rxdat_credit_return),
      .out_valid    (dat_in_valid),
      .out_ready    (dbuf_write_ready),
      .out_flit     (dat_in)
  );

  assign dat_in_pop = dat_in_valid && dbuf_write_ready;

  // ROUTING
  route_e    rsp_in_route;
  route_e    dat_in_route;
  logic      rsp_valid_q;
  route_e    rsp_route_q;
  rsp_flit_t rsp_q;
  logic      dat_valid_q;
  route_e    dat_route_q;
  dat_flit_t dat_q;

  always_comb begin
    unique case (rsp_in.opcode)
      SNP_RESP:        rsp_in_route = ROUTE_SNOOP;
      COMP_ACK:        rsp_in_route = ROUTE_FORWARD;
      RSP_LCRD_RETURN: rsp_in_route = ROUTE_ZERO;
      default:         rsp_in_route = ROUTE_OTHER;
    endcase

    unique case (dat_in.opcode)
      SNP_RESP_DATA, SNP_RESP_DATA_PTL: dat_in_route = ROUTE_SNOOP;
      COPY_BACK_WR_DATA, NON_COPY_BACK_WR_DATA, NCB_WR_DATA_COMP_ACK, WRITE_DATA_CANCEL:
      dat_in_route = ROUTE_FORWARD;
      DAT_LCRD_RETURN: dat_in_route = ROUTE_ZERO;
      default: dat_in_route = ROUTE_OTHER;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_route_q <= ROUTE_ZERO;
      dat_valid_q <= 1'b0;
      dat_route_q <= ROUTE_ZERO;
    end else begin
      rsp_valid_q <= rsp_in_valid;
      rsp_route_q <= rsp_in_route;
      dat_valid_q <= dat_in_pop;
      dat_route_q <= dat_in_route;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_in_valid) begin
      rsp_q <= rsp_in;
    end
    if (dat_in_pop) begin
      dat_q <= dat_in;
    end
  end

  assign ack_valid   = rsp_valid_q && (rsp_route_q == ROUTE_FORWARD);
  assign ack_flit    = rsp_q;
  assign wdata_valid = dat_valid_q && (dat_route_q == ROUTE_FORWARD);
  assign wdata_flit  = dat_q;

  // SNOOP STATE
  logic        [IdSpace-1:0] busy_q;  // issued, completion not yet reported
  logic        [IdSpace-1:0] done;  // every response in
  row_t        [IdSpace-1:0] row_q;
  snp_opcode_e [IdSpace-1:0] opcode_q;
  logic        [IdSpace-1:0] ret_to_src_q;
  logic        [IdSpace-1:0] live;

  // Completion is read off the pending bits a cycle after the last response, which keeps the
  // zero test off the response path.
  always_comb begin
    for (int id = 0; id < IdSpace; id++) begin
      done[id] = busy_q[id] && (row_q[id].pending == '0);
    end
  end

  assign live    = busy_q & ~done;
  assign waiting = live[Ids-1:0];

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
  row_t                            open_row;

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

  always_comb begin
    open_row         = '0;
    open_row.pending = open_targets;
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
  // A beat and a SnpResp for one snoop can meet here. The beat is applied first and the SnpResp
  // to its result. A SnpResp from the RN whose beat arrives in the same cycle is refused whether
  // or not the beat is taken, which keeps the beat check off the SnpResp path.
  // Only the first data message of a snoop is kept. Data from a second RN is illegal, and it is
  // dropped and logged but still counts as that RN's response once both its beats are in, so
  // the snoop completes and no late beat can reach a reused id.
  logic [       IdWidth-1:0] rsp_id;
  logic [       IdWidth-1:0] dat_id;
  logic                      rsp_is_snoop;
  logic                      dat_is_snoop;
  logic                      rsp_known;
  logic                      dat_known;
  logic                      rsp_from_rn;
  logic                      dat_from_rn;
  logic [       RN_ID_W-1:0] rsp_rn;
  logic [       RN_ID_W-1:0] dat_rn;
  row_t                      rsp_row;
  row_t                      dat_row;
  logic                      same_row;
  logic                      same_responder;
  logic                      dat_take;
  logic                      dat_drop;
  logic                      dat_apply;
  logic                      rsp_take;
  logic                      dat_partial;
  logic                      dat_resp_ok;
  logic                      rsp_resp_ok;
  logic [WORDS_PER_BEAT-1:0] dat_poison;
  row_t                      dat_new;
  row_t                      rsp_new;
  logic                      dat_closes;

  assign rsp_is_snoop = rsp_valid_q && (rsp_route_q == ROUTE_SNOOP);
  assign dat_is_snoop = dat_valid_q && (dat_route_q == ROUTE_SNOOP);
  assign rsp_id = rsp_q.txn_id[IdWidth-1:0];
  assign dat_id = dat_q.txn_id[IdWidth-1:0];
  assign rsp_known = (rsp_q.txn_id < TXN_ID_W'(IdSpace)) && live[rsp_id];
  assign dat_known = (dat_q.txn_id < TXN_ID_W'(IdSpace)) && live[dat_id];
  assign rsp_from_rn = (rsp_q.src_id < NODE_ID_W'(CFG.rn_count));
  assign dat_from_rn = (dat_q.src_id < NODE_ID_W'(CFG.rn_count));
  assign rsp_rn = rsp_q.src_id[RN_ID_W-1:0];
  assign dat_rn = dat_q.src_id[RN_ID_W-1:0];
  assign rsp_row = row_q[rsp_id];
  assign dat_row = row_q[dat_id];
  assign dat_partial = (dat_q.opcode == SNP_RESP_DATA_PTL);
  assign same_row = dat_apply && (dat_id == rsp_id);
  assign same_responder = dat_is_snoop && (dat_id == rsp_id) && (dat_q.src_id == rsp_q.src_id);

  // RespErr DERR or NDERR on snoop data poisons the whole beat
  assign dat_poison = dat_q.poison | {WORDS_PER_BEAT{dat_q.resp_err[1]}};

  assign dat_take = dat_is_snoop && dat_known && dat_from_rn && dat_row.pending[dat_rn] &&
      (!dat_row.data || ((dat_row.beats != '0) && (dat_row.data_rn == dat_rn)
                         && !dat_row.beats[dat_q.beat]));
  assign dat_drop = dat_is_snoop && dat_known && dat_from_rn && dat_row.pending[dat_rn] &&
      dat_row.data && !((dat_row.beats != '0) && (dat_row.data_rn == dat_rn));
  assign dat_apply = dat_take || dat_drop;

  assign rsp_take = rsp_is_snoop && rsp_known && rsp_from_rn && rsp_row.pending[rsp_rn] &&
      !((rsp_row.beats != '0) && (rsp_row.data_rn == rsp_rn)) && !rsp_row.dropping[rsp_rn] &&
      !same_responder;

  assign dat_resp_ok = resp_allowed(
      opcode_q[dat_id], ret_to_src_q[dat_id], 1'b1, dat_partial, dat_q.resp
  );
  assign rsp_resp_ok = resp_allowed(opcode_q[rsp_id], ret_to_src_q[rsp_id], 1'b0, 1'b0, rsp_q.resp);
  assign dat_closes = (dat_row.beats != '0);

  always_comb begin
    dat_new = dat_row;
    if (dat_drop) begin
      dat_new.dropping[dat_rn] = !dat_row.dropping[dat_rn];
      if (dat_row.dropping[dat_rn]) begin
        dat_new.pending[dat_rn] = 1'b0;
        dat_new.kept[dat_rn]    = (dat_q.resp[1:0] != 2'b00);
      end
      dat_new.error = 1'b1;
    end else begin
      if (dat_closes) begin
        dat_new.pending[dat_rn] = 1'b0;
        dat_new.kept[dat_rn]    = (dat_q.resp[1:0] != 2'b00);
        dat_new.beats           = '0;
      end else begin
        dat_new.data_rn           = dat_rn;
        dat_new.beats[dat_q.beat] = 1'b1;
      end
      dat_new.data     = 1'b1;
      dat_new.dirty    = dat_row.dirty || dat_q.resp[2];
      dat_new.partial  = dat_row.partial || dat_partial;
      dat_new.poisoned = dat_row.poisoned || (dat_poison != '0);
      dat_new.error    = dat_row.error || !dat_resp_ok;
    end

    rsp_new                 = same_row ? dat_new : rsp_row;
    rsp_new.pending[rsp_rn] = 1'b0;
    rsp_new.kept[rsp_rn]    = (rsp_q.resp[1:0] != 2'b00);
    rsp_new.error           = rsp_new.error || !rsp_resp_ok;
  end

  // COMPLETION REPORT
  logic [    Ids-1:0] report_grant;
  logic [IdWidth-1:0] report_index;
  logic               report_valid;

  jun_rr_arb #(
      .N(Ids)
  ) u_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (done[Ids-1:0]),
      .advance    (report_valid),
      .grant      (report_grant),
      .grant_index(report_index),
      .grant_valid(report_valid)
  );

  // STATE UPDATE
  for (genvar id = 0; id < IdSpace; id++) begin : gen_id
    if (id_exists(id)) begin : gen_held
      logic open_hit;
      logic rsp_hit;
      logic dat_hit;
      logic report_hit;

      assign open_hit   = open_valid && (open_id == IdWidth'(id));
      assign dat_hit    = dat_apply && (dat_id == IdWidth'(id));
      assign rsp_hit    = rsp_take && (rsp_id == IdWidth'(id));
      assign report_hit = report_valid && (report_index == IdWidth'(id));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q[id]       <= 1'b0;
          row_q[id]        <= '0;
          opcode_q[id]     <= SNP_LCRD_RETURN;
          ret_to_src_q[id] <= 1'b0;
        end else if (open_hit) begin
          busy_q[id]       <= 1'b1;
          row_q[id]        <= open_row;
          opcode_q[id]     <= open_flit.opcode;
          ret_to_src_q[id] <= open_flit.ret_to_src;
        end else if (rsp_hit) begin
          row_q[id] <= rsp_new;
        end else if (dat_hit) begin
          row_q[id] <= dat_new;
        end else if (report_hit) begin
          busy_q[id] <= 1'b0;
        end
      end
    end else begin : gen_absent
      assign busy_q[id]       = 1'b0;
      assign row_q[id]        = '0;
      assign opcode_q[id]     = SNP_LCRD_RETURN;
      assign ret_to_src_q[id] = 1'b0;
    end
  end

  // COMPLETION EVENT
  // Pending bits and open beats are all clear by now, so only the summary is kept.
  typedef struct packed {
    logic [RN_MAX-1:0]  kept;
    logic [RN_ID_W-1:0] data_rn;
    logic               data;
    logic               dirty;
    logic               partial;
    logic               poisoned;
    logic               error;
  } summary_t;

  logic                   event_valid_q;
  logic     [IdWidth-1:0] event_id_q;
  summary_t               event_q;
  // verilator lint_off UNUSEDSIGNAL
  row_t                   report_row;
  // verilator lint_on UNUSEDSIGNAL

  // One-hot select, because the arbiter and this select share a cycle.
  always_comb begin
    report_row = '0;
    for (int id = 0; id < Ids; id++) begin
      report_row |= report_grant[id] ? row_q[id] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_id_q    <= '0;
      event_q       <= '0;
    end else begin
      event_valid_q <= report_valid;
      if (report_valid) begin
        event_id_q <= report_index;
        event_q <= '{
            kept: report_row.kept,
            data_rn: report_row.data_rn,
            data: report_row.data,
            dirty: report_row.dirty,
            partial: report_row.partial,
            poisoned: report_row.poisoned,
            error: report_row.error
        };
      end
    end
  end

  assign snoop_done_valid    = event_valid_q && (event_id_q < IdWidth'(TRACKER_MAX));
  assign snoop_done_entry    = event_id_q[ENTRY_W-1:0];
  assign snoop_done_data     = event_q.data;
  assign snoop_done_dirty    = event_q.dirty;
  assign snoop_done_partial  = event_q.partial;
  assign snoop_done_poisoned = event_q.poisoned;
  assign snoop_done_data_rn  = event_q.data_rn;
  assign snoop_done_kept     = event_q.kept;
  assign snoop_done_error    = event_q.error;

  assign victim_done_valid   = event_valid_q && (event_id_q >= IdWidth'(DBUF_SF_VICTIM_BASE));
  assign victim_done_id      = event_id_q;
  assign victim_done_dirty   = event_q.dirty;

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
      dbuf_write_valid <= dat_take || own_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_take) begin
      dbuf_write <= snoop_write;
    end else if (own_write_valid) begin
      dbuf_write <= own_write;
    end
  end

  // ERROR REPORTS
  logic          rsp_error;
  proto_reason_e rsp_reason;
  logic          dat_error;
  proto_reason_e dat_reason;
  logic          poison_error;
  err_report_t   poison_report;

  always_comb begin
    rsp_error  = rsp_valid_q && (rsp_route_q != ROUTE_FORWARD);
    rsp_reason = PROTO_UNEXPECTED;
    if (rsp_route_q == ROUTE_ZERO) begin
      rsp_reason = PROTO_OPCODE_ZERO;
    end else if (rsp_route_q == ROUTE_SNOOP) begin
      if (!rsp_known) begin
        rsp_reason = PROTO_UNKNOWN_ID;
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
      if (!dat_known) begin
        dat_reason = PROTO_UNKNOWN_ID;
      end else if (!dat_take) begin
        dat_reason = PROTO_UNEXPECTED;
      end else begin
        dat_error  = dat_valid_q && !dat_resp_ok;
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
        rsp_known ? line_of(rsp_id) : '0, rsp_q.src_id, rsp_q.txn_id, rsp_reason, CHAN_RXRSP
    );
    error_report[1] <= protocol_report(
        dat_known ? line_of(dat_id) : '0, dat_q.src_id, dat_q.txn_id, dat_reason, CHAN_RXDAT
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

  open_id_held :
  assert property (open_valid |-> id_exists(int'(open_id)))
  else $error("jun_snp: snoop id %0d does not exist in this build", open_id);

  open_id_free :
  assert property (open_valid |-> !busy_q[open_id])
  else $error("jun_snp: snoop id %0d reused before its completion", open_id);

  open_has_targets :
  assert property (open_valid |-> open_targets != '0)
  else $error("jun_snp: snoop id %0d has no target", open_id);

  open_opcode_known :
  assert property (open_valid |-> open_flit.opcode inside {[SNP_SHARED : SNP_MAKE_INVALID]})
  else $error("jun_snp: snoop id %0d has opcode %0d", open_id, open_flit.opcode);

  own_write_in_slot :
  assert property (own_write_valid |-> wdata_valid)
  else $error("jun_snp: own data write outside the cycle of its forwarded beat");

  one_completion :
  assert property (!(snoop_done_valid && victim_done_valid))
  else $error("jun_snp: completion id %0d reported to both owners", event_id_q);


  write_after_ready :
  assert property (dbuf_write_valid |-> $past(dbuf_write_ready, 2))
  else $error("jun_snp: data buffer write from a beat popped while the buffer was not ready");

  take_or_drop :
  assert property (!(dat_take && dat_drop))
  else $error("jun_snp: snoop beat of id %0d both taken and dropped", dat_id);

  drop_after_data :
  assert property (dat_drop |-> dat_row.data && dat_row.pending[dat_rn])
  else $error("jun_snp: snoop beat of id %0d dropped before any data", dat_id);

  queue_bounded :
  assert property (queue_count <= QueueCountWidth'(QueueDepth))
  else $error("jun_snp: snoop queue count %0d", queue_count);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
