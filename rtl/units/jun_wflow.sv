// Transaction sequencer: per-entry flow state, message checks and the action arbiters.
module jun_wflow
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type req_info_t = jun_pkg::req_info_t,
    parameter type rsp_flit_t = jun_pkg::rsp_flit_t,
    parameter type dat_flit_t = jun_pkg::dat_flit_t,
    parameter type dbuf_write_t = jun_pkg::dbuf_write_t,
    parameter type err_report_t = jun_pkg::err_report_t,
    parameter type pass_result_t = jun_pkg::pass_result_t,
    parameter type sn_req_t = jun_pkg::sn_req_t,
    localparam int unsigned ErrorSlots = 5,
    localparam int unsigned SlcDoneSlots = CFG.slc_data_banks + 1,
    localparam int unsigned VictimIndexWidth = $clog2(SF_VICTIM_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Tracker
    input  req_info_t [TRACKER_MAX-1:0] entry_info,
    input  logic      [TRACKER_MAX-1:0] entry_valid,
    input  logic      [TRACKER_MAX-1:0] dbid_ord_request,
    output logic                        dbid_ord_sent_valid,
    output logic      [    ENTRY_W-1:0] dbid_ord_sent_entry,
    input  logic      [TRACKER_MAX-1:0] stream_pred_observed,
    output logic                        observed_valid,
    output logic      [    ENTRY_W-1:0] observed_entry,
    output logic                        release_valid,
    output logic      [    ENTRY_W-1:0] release_entry,

    // Second passes
    output logic       [TRACKER_MAX-1:0] second_pass_request,
    output pass_kind_e [TRACKER_MAX-1:0] second_pass_kind,
    input  logic                         second_pass_grant_valid,
    input  logic       [    ENTRY_W-1:0] second_pass_grant_entry,

    // Pass outcome and result in P3
    input logic                       pass_done_valid,
    input pass_kind_e                 pass_done_kind,
    input logic         [ENTRY_W-1:0] pass_done_entry,
    input logic                       pass_done_replay,
    input logic                       result_valid,
    input pass_result_t               result,

    // CompAck from RXRSP, and write data from RXDAT with its write into the data buffer. Only
    // the fields that identify a message and the payload are read here.
    input  logic                             rxrsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  rsp_flit_t                        rxrsp_flit,
    input  logic                             rxdat_valid,
    input  dat_flit_t                        rxdat_flit,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             dbuf_write_valid,
    output dbuf_write_t                      dbuf_write,
    // The eviction-queue lines are not read here.
    // verilator lint_off UNUSEDSIGNAL
    input  logic        [DBUF_LINES_MAX-1:0] dbuf_full,
    // verilator lint_on UNUSEDSIGNAL
    // Only the poison of the tracker lines is read here.
    // verilator lint_off UNUSEDSIGNAL
    input  logic        [DBUF_LINES_MAX-1:0] dbuf_poisoned,
    // verilator lint_on UNUSEDSIGNAL

    // TXRSP
    output logic        [TRACKER_MAX-1:0] rsp_request,
    output rsp_opcode_e                   rsp_opcode     [TRACKER_MAX],
    output resp_err_e                     rsp_resp_err   [TRACKER_MAX],
    output logic        [            2:0] rsp_resp       [TRACKER_MAX],
    input  logic                          rsp_grant_valid,
    input  logic        [    ENTRY_W-1:0] rsp_grant_entry,

    // TXDAT
    output logic      [TRACKER_MAX-1:0] dat_request,
    output resp_e                       dat_resp       [TRACKER_MAX],
    output resp_err_e                   dat_resp_err   [TRACKER_MAX],
    input  logic                        dat_grant_valid,
    input  logic      [    ENTRY_W-1:0] dat_grant_entry,
    input  logic                        dat_done_valid,
    input  logic      [    ENTRY_W-1:0] dat_done_entry,

    // Subordinate requester
    output logic                        sn_req_valid,
    input  logic                        sn_req_ready,
    output sn_req_t                     sn_req,
    input  logic      [   TXN_ID_W-1:0] sn_req_txn_id,
    input  logic                        sn_ack_live,           // CompAck TxnID names a live SN slot
    input  logic      [LINE_ADDR_W-1:0] sn_ack_line,
    input  logic                        sn_event_valid,
    input  sn_event_e                   sn_event_kind,
    input  logic      [DBUF_LINE_W-1:0] sn_event_owner,
    input  resp_err_e                   sn_event_resp_err,
    input  logic                        sn_read_done_valid,
    input  logic      [DBUF_LINE_W-1:0] sn_read_done_owner,
    input  resp_err_e                   sn_read_done_resp_err,
    input  logic                        sn_write_read_valid,
    input  logic      [DBUF_LINE_W-1:0] sn_write_read_owner,
    input  logic                        sn_retry_valid,       // first failure of Home's write
    input  logic      [DBUF_LINE_W-1:0] sn_retry_owner,
    input  resp_err_e                   sn_retry_resp_err,
    input  logic                        sn_retry_aborted,

    // Error mapping, aborted SN waits and waits on RNs
    input  resperr_map_t                                   resperr_map,
    input  logic                                           sn_abort_valid,
    input  logic         [                DBUF_LINE_W-1:0] sn_abort_owner,
    input  logic                                           sn_abort_dbid_notice,
    input  logic                                           sn_abort_data_notice,
    input  logic                                           sn_persist_notice,
    input  logic                                           sn_comp_arrived,
    output logic                                           dbuf_poison_valid,
    output logic         [                DBUF_LINE_W-1:0] dbuf_poison_line,
    output logic                                           dbuf_merge_poison_valid,
    output logic         [                DBUF_LINE_W-1:0] dbuf_merge_poison_line,
    output logic         [TRACKER_MAX-1:0][RN_WAIT_KINDS-1:0] rn_wait_start,
    output logic         [TRACKER_MAX-1:0][RN_WAIT_KINDS-1:0] rn_wait_stop,

    // Transaction snoops
    output logic                          snoop_req_valid,
    input  logic                          snoop_req_ready,
    output logic        [    ENTRY_W-1:0] snoop_req_entry,
    output snp_opcode_e                   snoop_req_opcode,
    output logic        [     RN_MAX-1:0] snoop_req_targets,
    output logic        [LINE_ADDR_W-1:0] snoop_req_line,
    output logic                          snoop_req_ns,
    output logic        [      QOS_W-1:0] snoop_req_qos,
    output logic                          snoop_req_ret_to_src,
    input  logic                          snoop_done_valid,
    input  logic        [    ENTRY_W-1:0] snoop_done_entry,
    input  logic                          snoop_done_data,
    input  logic                          snoop_done_dirty,
    input  logic                          snoop_done_partial,
    input  logic                          snoop_done_poisoned,
    output logic        [TRACKER_MAX-1:0] snoop_full,
    output place_pass_e [TRACKER_MAX-1:0] place_pass,

    // SLC data array
    output logic                                     slc_req_valid,
    input  logic                                     slc_req_ready,
    input  logic [CFG.slc_data_banks-1:0]            slc_bank_room,
    output logic                                     slc_req_write,
    output logic [   SLC_SET_W-1:0]                  slc_req_set,
    output logic [   SLC_WAY_W-1:0]                  slc_req_way,
    output logic [ DBUF_LINE_W-1:0]                  slc_req_line,
    input  logic [SlcDoneSlots-1:0]                  slc_done_valid,
    input  logic [SlcDoneSlots-1:0][DBUF_LINE_W-1:0] slc_done_line,
    input  logic [SlcDoneSlots-1:0]                  slc_done_uncorrectable,

    // Zero line writes through the snoop engine's buffer port
    output logic               zero_valid,
    output logic [ENTRY_W-1:0] zero_line,
    input  logic               zero_done,

    // SF victim buffer
    output logic                        victim_release_valid,
    output logic [VictimIndexWidth-1:0] victim_release_index,

    // Protocol errors and unsupported requests
    output logic        [ErrorSlots-1:0] error_valid,
    output err_report_t                  error_report[ErrorSlots]
);

  localparam int unsigned Depth = CFG.tracker_depth;
  localparam int unsigned Requesters = TRACKER_MAX + SF_VICTIM_MAX;

  // PASS RESULT REGISTER
  logic                       result_valid_q;
  pass_result_t               result_q;
  logic                       replay_valid_q;
  logic         [ENTRY_W-1:0] replay_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      replay_valid_q <= 1'b0;
    end else begin
      result_valid_q <= result_valid;
      replay_valid_q <= pass_done_valid && pass_done_replay
          && pass_done_kind inside {PASS_UNDO, PASS_PLACE};
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) result_q <= result;
    if (pass_done_valid) replay_entry_q <= pass_done_entry;
  end

  // ENTRY FLAGS
  logic  [TRACKER_MAX-1:0]               data_allowed;
  logic  [TRACKER_MAX-1:0]               clean_data_kept;
  logic  [TRACKER_MAX-1:0]               ack_allowed;
  logic  [TRACKER_MAX-1:0]               direct_ack_allowed;
  logic  [TRACKER_MAX-1:0][TXN_ID_W-1:0] entry_sn_txn_id;
  logic  [TRACKER_MAX-1:0]               sn_comp_expected;
  logic  [TRACKER_MAX-1:0]               sn_notice_expected;
  logic  [TRACKER_MAX-1:0]               sn_abort_hit;
  logic  [TRACKER_MAX-1:0]               entry_sn_read_wait;

  // REQUESTER MESSAGES
  logic                                  rxdat_ok;
  logic  [    ENTRY_W-1:0]               rxdat_entry;
  logic                                  rxdat_in_range;
  logic                                  beat_valid_q;
  logic  [    ENTRY_W-1:0]               beat_entry_q;
  logic                                  beat_index_q;
  logic                                  beat_cancel_q;
  logic                                  beat_ack_q;
  resp_e                                 beat_resp_q;
  logic                                  ack_ok;
  logic                                  ack_is_direct;
  logic  [    ENTRY_W-1:0]               ack_entry;
  logic  [TRACKER_MAX-1:0]               ack_onehot_q;

  jun_wflow_rx #(
      .CFG         (CFG),
      .req_info_t  (req_info_t),
      .rsp_flit_t  (rsp_flit_t),
      .dat_flit_t  (dat_flit_t),
      .dbuf_write_t(dbuf_write_t)
  ) u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_info        (entry_info),
      .data_allowed      (data_allowed),
      .clean_data_kept   (clean_data_kept),
      .ack_allowed       (ack_allowed),
      .direct_ack_allowed(direct_ack_allowed),
      .entry_sn_txn_id   (entry_sn_txn_id),
      .rxdat_valid       (rxdat_valid),
      .rxdat_flit        (rxdat_flit),
      .rxdat_ok          (rxdat_ok),
      .rxdat_entry       (rxdat_entry),
      .rxdat_in_range    (rxdat_in_range),
      .dbuf_write_valid  (dbuf_write_valid),
      .dbuf_write        (dbuf_write),
      .beat_valid        (beat_valid_q),
      .beat_entry        (beat_entry_q),
      .beat_index        (beat_index_q),
      .beat_cancel       (beat_cancel_q),
      .beat_with_ack     (beat_ack_q),
      .beat_resp         (beat_resp_q),
      .rxrsp_valid       (rxrsp_valid),
      .rxrsp_flit        (rxrsp_flit),
      .ack_ok            (ack_ok),
      .ack_is_direct     (ack_is_direct),
      .ack_entry         (ack_entry),
      .ack_taken         (ack_onehot_q)
  );

  // SN EVENTS
  logic [TRACKER_MAX-1:0] sn_comp_hit;
  logic [TRACKER_MAX-1:0] sn_notice_hit;
  logic [TRACKER_MAX-1:0] sn_read_hit;
  logic [TRACKER_MAX-1:0] sn_write_read_hit;
  logic [TRACKER_MAX-1:0] sn_retry_hit;

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      sn_comp_hit[e] = sn_event_valid && sn_event_kind == SN_EVENT_COMP
          && sn_event_owner == DBUF_LINE_W'(e);
      sn_notice_hit[e] = sn_event_valid && sn_event_kind == SN_EVENT_COMP_DATA
          && sn_event_owner == DBUF_LINE_W'(e);
      sn_read_hit[e] = sn_read_done_valid && sn_read_done_owner == DBUF_LINE_W'(e);
      sn_write_read_hit[e] = sn_write_read_valid && sn_write_read_owner == DBUF_LINE_W'(e);
      sn_abort_hit[e] = sn_abort_valid && sn_abort_owner == DBUF_LINE_W'(e);
      sn_retry_hit[e] = sn_retry_valid && sn_retry_owner == DBUF_LINE_W'(e);
    end
  end

  // ABORTED READS
  // The buffer line of a read whose SN wait was aborted reads as poisoned from the next cycle,
  // before the CompData that Home now owes can be read out of it.
  always_comb begin
    dbuf_poison_valid = 1'b0;
    dbuf_poison_line  = sn_abort_owner;
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (sn_abort_hit[e] && entry_sn_read_wait[e] && !sn_abort_data_notice) begin
        dbuf_poison_valid = 1'b1;
      end
    end
  end

  // MERGES INTO POISONED COPIES
  // The buffer line of a merge into a poisoned SLC copy reads as poisoned in every word from the
  // cycle after the pass result, so the merged line goes back into the copy poisoned in every word.
  assign dbuf_merge_poison_valid = result_valid_q && result_q.slc_merge_poisoned;
  assign dbuf_merge_poison_line  = result_q.owner;

  // SLC COMPLETIONS
  logic [ Requesters-1:0] slc_done_hit;
  logic [TRACKER_MAX-1:0] slc_done_bad;

  always_comb begin
    slc_done_hit = '0;
    slc_done_bad = '0;
    for (int s = 0; s < SlcDoneSlots; s++) begin
      for (int r = 0; r < Requesters; r++) begin
        if (slc_done_valid[s] && slc_done_line[s] == DBUF_LINE_W'(r)) slc_done_hit[r] = 1'b1;
      end
      for (int e = 0; e < TRACKER_MAX; e++) begin
        if (slc_done_valid[s] && slc_done_uncorrectable[s] && slc_done_line[s] == DBUF_LINE_W'(e))
        begin
          slc_done_bad[e] = 1'b1;
        end
      end
    end
  end

  // SN AND SLC PORTS
  logic [ Requesters-1:0] sn_wants;
  logic [ Requesters-1:0] sn_grant;
  logic                   sn_take;
  logic [ Requesters-1:0] slc_wants;
  logic [ Requesters-1:0] slc_grant;
  logic                   slc_take;

  logic [TRACKER_MAX-1:0] release_wants;
  logic [TRACKER_MAX-1:0] release_grant;
  logic [    ENTRY_W-1:0] release_grant_index;
  logic                   release_grant_valid;

  jun_rr_arb #(
      .N(TRACKER_MAX)
  ) u_release_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (release_wants),
      .advance    (release_grant_valid),
      .grant      (release_grant),
      .grant_index(release_grant_index),
      .grant_valid(release_grant_valid)
  );

  // SNOOP AND ZERO-LINE REQUESTS
  logic        [TRACKER_MAX-1:0]             snoop_wants;
  logic        [TRACKER_MAX-1:0]             snoop_grant;
  logic                                      snoop_take;
  snp_opcode_e [TRACKER_MAX-1:0]             entry_snoop_opcode;
  logic        [TRACKER_MAX-1:0][RN_MAX-1:0] entry_snoop_targets;
  logic        [TRACKER_MAX-1:0]             entry_snoop_ret;
  logic        [TRACKER_MAX-1:0]             zero_wants;

  jun_wflow_snoop_req #(
      .req_info_t(req_info_t)
  ) u_snoop_req (
      .clk                 (clk),
      .rst_n               (rst_n),
      .entry_info          (entry_info),
      .snoop_wants         (snoop_wants),
      .snoop_grant         (snoop_grant),
      .snoop_take          (snoop_take),
      .entry_snoop_opcode  (entry_snoop_opcode),
      .entry_snoop_targets (entry_snoop_targets),
      .entry_snoop_ret     (entry_snoop_ret),
      .snoop_req_valid     (snoop_req_valid),
      .snoop_req_ready     (snoop_req_ready),
      .snoop_req_entry     (snoop_req_entry),
      .snoop_req_opcode    (snoop_req_opcode),
      .snoop_req_targets   (snoop_req_targets),
      .snoop_req_line      (snoop_req_line),
      .snoop_req_ns        (snoop_req_ns),
      .snoop_req_qos       (snoop_req_qos),
      .snoop_req_ret_to_src(snoop_req_ret_to_src),
      .zero_wants          (zero_wants),
      .zero_valid          (zero_valid),
      .zero_line           (zero_line),
      .zero_done           (zero_done)
  );

  // ENTRIES
  logic          [  TRACKER_MAX-1:0]                entry_sn_wants;
  logic          [  TRACKER_MAX-1:0]                entry_slc_wants;
  logic          [SF_VICTIM_MAX-1:0]                victim_sn_wants;
  logic          [SF_VICTIM_MAX-1:0]                victim_slc_wants;
  logic          [  TRACKER_MAX-1:0]                entry_observed;
  logic          [  TRACKER_MAX-1:0]                entry_dbid_ord_sent;
  logic          [  TRACKER_MAX-1:0]                entry_fault;
  proto_reason_e [  TRACKER_MAX-1:0]                entry_fault_reason;
  req_opcode_e   [  TRACKER_MAX-1:0]                entry_sn_opcode;
  logic          [  TRACKER_MAX-1:0]                entry_sn_dwt;
  logic          [  TRACKER_MAX-1:0]                entry_sn_direct;
  logic          [  TRACKER_MAX-1:0]                entry_sn_own_data;
  logic          [  TRACKER_MAX-1:0]                entry_slc_write;
  logic          [  TRACKER_MAX-1:0][SLC_SET_W-1:0] entry_slc_set;
  logic          [  TRACKER_MAX-1:0][SLC_WAY_W-1:0] entry_slc_way;

  for (genvar e = 0; e < TRACKER_MAX; e++) begin : gen_entry
    if (e < Depth) begin : gen_live
      logic own_result;
      logic own_replay;
      logic own_second_grant;
      logic own_rsp_grant;
      logic own_dat_grant;
      logic own_dat_done;
      logic own_beat;
      logic own_snoop_done;
      logic receipt_due;
      logic tag_match;

      assign own_result       = result_valid_q && result_q.owner == DBUF_LINE_W'(e)
          && result_q.kind != PASS_SF_VICTIM;
      assign own_replay = replay_valid_q && replay_entry_q == ENTRY_W'(e);
      assign own_second_grant = second_pass_grant_valid && second_pass_grant_entry == ENTRY_W'(e);
      assign own_rsp_grant = rsp_grant_valid && rsp_grant_entry == ENTRY_W'(e);
      assign own_dat_grant = dat_grant_valid && dat_grant_entry == ENTRY_W'(e);
      assign own_dat_done = dat_done_valid && dat_done_entry == ENTRY_W'(e);
      assign own_beat = beat_valid_q && beat_entry_q == ENTRY_W'(e);
      assign own_snoop_done = snoop_done_valid && snoop_done_entry == ENTRY_W'(e);
      assign receipt_due = entry_info[e].opcode inside {READ_NO_SNP, READ_ONCE}
          && entry_info[e].order != ORDER_NONE;
      assign tag_match = entry_info[e].tag_op == TAG_OP_MATCH;

      jun_wflow_entry #(
          .pass_result_t(pass_result_t)
      ) u_entry (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .flow                  (entry_info[e].info.flow),
          .dbid_ord_pending      (dbid_ord_request[e]),
          .stream_pred_observed  (stream_pred_observed[e]),
          .line_full             (dbuf_full[e]),
          .line_poisoned         (dbuf_poisoned[e]),
          .tracker_valid         (entry_valid[e]),
          .receipt_due           (receipt_due),
          .tag_match             (tag_match),
          .result_valid          (own_result),
          .result                (result_q),
          .second_replay         (own_replay),
          .second_grant          (own_second_grant),
          .second_request        (second_pass_request[e]),
          .second_kind           (second_pass_kind[e]),
          .data_allowed          (data_allowed[e]),
          .clean_data_kept       (clean_data_kept[e]),
          .ack_allowed           (ack_allowed[e]),
          .direct_ack_allowed    (direct_ack_allowed[e]),
          .sn_txn_id             (entry_sn_txn_id[e]),
          .beat_valid            (own_beat),
          .beat_index            (beat_index_q),
          .beat_cancel           (beat_cancel_q),
          .beat_with_ack         (beat_ack_q),
          .beat_resp             (beat_resp_q),
          .ack_valid             (ack_onehot_q[e]),
          .rsp_request           (rsp_request[e]),
          .rsp_opcode            (rsp_opcode[e]),
          .rsp_resp_err          (rsp_resp_err[e]),
          .rsp_resp              (rsp_resp[e]),
          .rsp_grant             (own_rsp_grant),
          .dbid_ord_sent         (entry_dbid_ord_sent[e]),
          .observed              (entry_observed[e]),
          .dat_request           (dat_request[e]),
          .dat_resp              (dat_resp[e]),
          .dat_resp_err          (dat_resp_err[e]),
          .dat_grant             (own_dat_grant),
          .dat_done              (own_dat_done),
          .sn_request            (entry_sn_wants[e]),
          .sn_opcode             (entry_sn_opcode[e]),
          .sn_dwt                (entry_sn_dwt[e]),
          .sn_direct             (entry_sn_direct[e]),
          .sn_own_data           (entry_sn_own_data[e]),
          .sn_accept             (sn_take && sn_grant[e]),
          .sn_accept_txn_id      (sn_req_txn_id),
          .sn_comp_expected      (sn_comp_expected[e]),
          .sn_notice_expected    (sn_notice_expected[e]),
          .sn_comp_valid         (sn_comp_hit[e]),
          .sn_notice_valid       (sn_notice_hit[e]),
          .sn_resp_err           (sn_event_resp_err),
          .sn_read_done          (sn_read_hit[e]),
          .sn_read_resp_err      (sn_read_done_resp_err),
          .sn_write_read         (sn_write_read_hit[e]),
          .sn_done_resp_err      (sn_read_done_resp_err),
          .resperr_map           (resperr_map),
          .sn_abort              (sn_abort_hit[e]),
          .sn_abort_dbid_notice  (sn_abort_dbid_notice),
          .sn_abort_data_notice  (sn_abort_data_notice),
          .sn_persist_notice     (sn_persist_notice),
          .sn_comp_arrived       (sn_comp_arrived),
          .sn_retry              (sn_retry_hit[e]),
          .sn_retry_resp_err     (sn_retry_resp_err),
          .sn_retry_aborted      (sn_retry_aborted),
          .sn_read_wait          (entry_sn_read_wait[e]),
          .rn_wait_start         (rn_wait_start[e]),
          .rn_wait_stop          (rn_wait_stop[e]),
          .snoop_request         (snoop_wants[e]),
          .snoop_opcode          (entry_snoop_opcode[e]),
          .snoop_targets         (entry_snoop_targets[e]),
          .snoop_ret_to_src      (entry_snoop_ret[e]),
          .snoop_accept          (snoop_take && snoop_grant[e]),
          .snoop_done            (own_snoop_done),
          .snoop_data            (snoop_done_data),
          .snoop_dirty           (snoop_done_dirty),
          .snoop_partial         (snoop_done_partial),
          .snoop_poisoned        (snoop_done_poisoned),
          .snoop_full            (snoop_full[e]),
          .place_pass            (place_pass[e]),
          .slc_request           (entry_slc_wants[e]),
          .slc_write             (entry_slc_write[e]),
          .slc_set               (entry_slc_set[e]),
          .slc_way               (entry_slc_way[e]),
          .slc_accept            (slc_take && slc_grant[e]),
          .slc_done              (slc_done_hit[e]),
          .slc_done_uncorrectable(slc_done_bad[e]),
          .zero_request          (zero_wants[e]),
          .zero_done             (zero_done && zero_line == ENTRY_W'(e)),
          .release_request       (release_wants[e]),
          .release_grant         (release_grant[e]),
          .fault_valid           (entry_fault[e]),
          .fault_reason          (entry_fault_reason[e])
      );
    end else begin : gen_absent
      assign second_pass_request[e] = 1'b0;
      assign second_pass_kind[e]    = PASS_UNDO;
      assign data_allowed[e]        = 1'b0;
      assign clean_data_kept[e]     = 1'b0;
      assign ack_allowed[e]         = 1'b0;
      assign direct_ack_allowed[e]  = 1'b0;
      assign entry_sn_txn_id[e]     = '0;
      assign rsp_request[e]         = 1'b0;
      assign rsp_opcode[e]          = COMP;
      assign rsp_resp_err[e]        = RESP_ERR_OK;
      assign rsp_resp[e]            = '0;
      assign entry_dbid_ord_sent[e] = 1'b0;
      assign entry_observed[e]      = 1'b0;
      assign dat_request[e]         = 1'b0;
      assign dat_resp[e]            = RESP_I;
      assign dat_resp_err[e]        = RESP_ERR_OK;
      assign entry_sn_wants[e]      = 1'b0;
      assign entry_sn_opcode[e]     = WRITE_NO_SNP_FULL;
      assign entry_sn_dwt[e]        = 1'b0;
      assign entry_sn_direct[e]     = 1'b0;
      assign entry_sn_own_data[e]   = 1'b0;
      assign sn_comp_expected[e]    = 1'b0;
      assign sn_notice_expected[e]  = 1'b0;
      assign entry_sn_read_wait[e]  = 1'b0;
      assign rn_wait_start[e]       = '0;
      assign rn_wait_stop[e]        = '0;
      assign snoop_wants[e]         = 1'b0;
      assign entry_snoop_opcode[e]  = SNP_CLEAN_INVALID;
      assign entry_snoop_targets[e] = '0;
      assign entry_snoop_ret[e]     = 1'b0;
      assign snoop_full[e]          = 1'b0;
      assign place_pass[e]          = PLACE_PASS_DIRTY;
      assign entry_slc_wants[e]     = 1'b0;
      assign entry_slc_write[e]     = 1'b0;
      assign entry_slc_set[e]       = '0;
      assign entry_slc_way[e]       = '0;
      assign zero_wants[e]          = 1'b0;
      assign release_wants[e]       = 1'b0;
      assign entry_fault[e]         = 1'b0;
      assign entry_fault_reason[e]  = PROTO_UNEXPECTED;
    end
  end

  // VICTIM LINE MOVES
  logic [SF_VICTIM_MAX-1:0]                  victim_sn_accept;
  logic [SF_VICTIM_MAX-1:0]                  victim_slc_accept;
  logic [SF_VICTIM_MAX-1:0]                  victim_slc_merge;
  logic [SF_VICTIM_MAX-1:0][LINE_ADDR_W-1:0] victim_line;
  logic [SF_VICTIM_MAX-1:0][  SLC_SET_W-1:0] victim_set;
  logic [SF_VICTIM_MAX-1:0][  SLC_WAY_W-1:0] victim_way;

  assign victim_sn_accept  = sn_take ? sn_grant[Requesters-1:TRACKER_MAX] : '0;
  assign victim_slc_accept = slc_take ? slc_grant[Requesters-1:TRACKER_MAX] : '0;

  jun_wflow_victim #(
      .CFG          (CFG),
      .pass_result_t(pass_result_t)
  ) u_victim (
      .clk                (clk),
      .rst_n              (rst_n),
      .result_valid       (result_valid_q),
      .result             (result_q),
      .sn_wants           (victim_sn_wants),
      .slc_wants          (victim_slc_wants),
      .slc_merge          (victim_slc_merge),
      .line               (victim_line),
      .slc_set            (victim_set),
      .slc_way            (victim_way),
      .sn_accept          (victim_sn_accept),
      .slc_accept         (victim_slc_accept),
      .slc_done           (slc_done_hit[Requesters-1:TRACKER_MAX]),
      .sn_event_valid     (sn_event_valid),
      .sn_event_kind      (sn_event_kind),
      .sn_event_owner     (sn_event_owner),
      .sn_write_read_valid(sn_write_read_valid),
      .sn_write_read_owner(sn_write_read_owner),
      .sn_abort_valid     (sn_abort_valid),
      .sn_abort_owner     (sn_abort_owner),
      .sn_retry_valid     (sn_retry_valid),
      .sn_retry_owner     (sn_retry_owner),
      .release_valid      (victim_release_valid),
      .release_index      (victim_release_index)
  );

  assign sn_wants  = {victim_sn_wants, entry_sn_wants};
  assign slc_wants = {victim_slc_wants, entry_slc_wants};

  // SN AND SLC REQUESTS
  jun_wflow_down #(
      .CFG       (CFG),
      .req_info_t(req_info_t),
      .sn_req_t  (sn_req_t)
  ) u_down (
      .clk             (clk),
      .rst_n           (rst_n),
      .entry_info      (entry_info),
      .sn_wants        (sn_wants),
      .sn_grant        (sn_grant),
      .sn_take         (sn_take),
      .entry_sn_opcode (entry_sn_opcode),
      .entry_sn_dwt    (entry_sn_dwt),
      .entry_sn_direct (entry_sn_direct),
      .entry_sn_own_data(entry_sn_own_data),
      .victim_line     (victim_line),
      .victim_full     (dbuf_full[DBUF_SF_VICTIM_BASE+:SF_VICTIM_MAX]),
      .sn_req_valid    (sn_req_valid),
      .sn_req_ready    (sn_req_ready),
      .sn_req          (sn_req),
      .slc_wants       (slc_wants),
      .slc_grant       (slc_grant),
      .slc_take        (slc_take),
      .entry_slc_write (entry_slc_write),
      .entry_slc_set   (entry_slc_set),
      .entry_slc_way   (entry_slc_way),
      .victim_slc_merge(victim_slc_merge),
      .victim_set      (victim_set),
      .victim_way      (victim_way),
      .slc_req_valid   (slc_req_valid),
      .slc_req_ready   (slc_req_ready),
      .slc_bank_room   (slc_bank_room),
      .slc_req_write   (slc_req_write),
      .slc_req_set     (slc_req_set),
      .slc_req_way     (slc_req_way),
      .slc_req_line    (slc_req_line)
  );

  // TRACKER NOTICES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid       <= 1'b0;
      release_entry       <= '0;
      dbid_ord_sent_valid <= 1'b0;
      dbid_ord_sent_entry <= '0;
      observed_valid      <= 1'b0;
      observed_entry      <= '0;
    end else begin
      release_valid       <= release_grant_valid;
      release_entry       <= release_grant_index;
      dbid_ord_sent_valid <= entry_dbid_ord_sent != '0;
      dbid_ord_sent_entry <= rsp_grant_entry;
      observed_valid      <= entry_observed != '0;
      observed_entry      <= rsp_grant_entry;
    end
  end

  // ERROR REPORTS
  jun_wflow_errors #(
      .CFG          (CFG),
      .req_info_t   (req_info_t),
      .err_report_t (err_report_t),
      .pass_result_t(pass_result_t)
  ) u_errors (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_info        (entry_info),
      .entry_valid       (entry_valid),
      .rxrsp_valid       (rxrsp_valid),
      .ack_ok            (ack_ok),
      .ack_is_direct     (ack_is_direct),
      .ack_entry         (ack_entry),
      .rxrsp_txn_id      (rxrsp_flit.txn_id),
      .rxrsp_src_id      (rxrsp_flit.src_id),
      .ack_sn_live       (sn_ack_live),
      .ack_sn_line       (sn_ack_line),
      .rxdat_valid       (rxdat_valid),
      .rxdat_ok          (rxdat_ok),
      .rxdat_in_range    (rxdat_in_range),
      .rxdat_entry       (rxdat_entry),
      .rxdat_txn_id      (rxdat_flit.txn_id),
      .rxdat_src_id      (rxdat_flit.src_id),
      .sn_event_valid    (sn_event_valid),
      .sn_event_kind     (sn_event_kind),
      .sn_event_owner    (sn_event_owner),
      .sn_comp_expected  (sn_comp_expected),
      .sn_notice_expected(sn_notice_expected),
      .result_valid      (result_valid_q),
      .result            (result_q),
      .entry_fault       (entry_fault),
      .entry_fault_reason(entry_fault_reason),
      .error_valid       (error_valid),
      .error_report      (error_report)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_snoop_done_live :
  assert property (snoop_done_valid |-> int'(snoop_done_entry) < Depth)
  else $error("jun_wflow: snoop completion for entry %0d beyond the tracker", snoop_done_entry);

  a_one_observed :
  assert property ($onehot0(entry_observed | entry_dbid_ord_sent))
  else $error("jun_wflow: several responses granted at once");

  a_release_one :
  assert property (release_valid |-> !$past(release_valid) || $past(release_entry) != release_entry)
  else $error("jun_wflow: entry %0d released twice in a row", release_entry);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
