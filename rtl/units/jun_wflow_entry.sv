// Flow state of one tracker entry: owed responses, awaited messages and data moves.
module jun_wflow_entry
  import jun_pkg::*;
#(
    parameter type pass_result_t = jun_pkg::pass_result_t
) (
    input logic clk,
    input logic rst_n,

    // Request of the entry, and its place in an ordered stream
    input flow_e flow,
    input logic  dbid_ord_pending,
    input logic  stream_pred_observed,
    input logic  line_full,
    input logic  line_poisoned,
    input logic  tracker_valid,
    input logic  receipt_due,  // ordered ReadNoSnp or ReadOnce
    input logic  tag_match,    // TagOp Match

    // Pass results and second-pass handling
    input  logic         result_valid,
    // The owner and line belong to the victim moves and the pass itself.
    // verilator lint_off UNUSEDSIGNAL
    input  pass_result_t result,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         second_replay,
    input  logic         second_grant,
    output logic         second_request,
    output pass_kind_e   second_kind,

    // Requester messages, already checked against the flags below
    output logic                 data_allowed,
    output logic                 clean_data_kept,
    output logic                 ack_allowed,
    output logic                 direct_ack_allowed,
    output logic  [TXN_ID_W-1:0] sn_txn_id,
    input  logic                 beat_valid,
    input  logic                 beat_index,
    input  logic                 beat_cancel,
    input  logic                 beat_with_ack,
    input  resp_e                beat_resp,
    input  logic                 ack_valid,

    // TXRSP
    output logic              rsp_request,
    output rsp_opcode_e       rsp_opcode,
    output resp_err_e         rsp_resp_err,
    output logic        [2:0] rsp_resp,
    input  logic              rsp_grant,
    output logic              dbid_ord_sent,
    output logic              observed,

    // TXDAT
    output logic      dat_request,
    output resp_e     dat_resp,
    output resp_err_e dat_resp_err,
    input  logic      dat_grant,
    input  logic      dat_done,

    // SN requests and events
    output logic                       sn_request,
    output req_opcode_e                sn_opcode,
    output logic                       sn_dwt,
    output logic                       sn_direct,
    output logic                       sn_own_data,  // the request carries the requester's data
    input  logic                       sn_accept,
    input  logic        [TXN_ID_W-1:0] sn_accept_txn_id,
    output logic                       sn_comp_expected,
    output logic                       sn_notice_expected,
    input  logic                       sn_comp_valid,
    input  logic                       sn_notice_valid,
    input  resp_err_e                  sn_resp_err,
    input  logic                       sn_read_done,
    input  resp_err_e                  sn_read_resp_err,
    input  logic                       sn_write_read,
    input  resp_err_e                  sn_done_resp_err,

    // Error mapping and aborted SN waits
    input  resperr_map_t resperr_map,
    input  logic         sn_abort,
    input  logic         sn_abort_dbid_notice,
    input  logic         sn_abort_data_notice,
    input  logic         sn_persist_notice,  // with an abort or a retry, the SN sent Persist
    input  logic         sn_comp_arrived,  // with an abort or a retry, the SN's Comp had arrived
    input  logic         sn_retry,  // first failure of a write of Home's data
    input  resp_err_e    sn_retry_resp_err,
    input  logic         sn_retry_aborted,
    output logic         sn_read_wait,

    // RN waits: write data, CompAck, snoop responses
    output logic [RN_WAIT_KINDS-1:0] rn_wait_start,
    output logic [RN_WAIT_KINDS-1:0] rn_wait_stop,

    // Transaction snoop and its completion summary
    output logic                     snoop_request,
    output snp_opcode_e              snoop_opcode,
    output logic        [RN_MAX-1:0] snoop_targets,
    output logic                     snoop_ret_to_src,
    input  logic                     snoop_accept,
    input  logic                     snoop_done,
    input  logic                     snoop_data,
    input  logic                     snoop_dirty,
    input  logic                     snoop_partial,
    input  logic                     snoop_poisoned,
    output logic                     snoop_full,
    output place_pass_e              place_pass,

    // SLC data requests and completions
    output logic                 slc_request,
    output logic                 slc_write,
    output logic [SLC_SET_W-1:0] slc_set,
    output logic [SLC_WAY_W-1:0] slc_way,
    input  logic                 slc_accept,
    input  logic                 slc_done,
    input  logic                 slc_done_uncorrectable,

    // Zero line written into the buffer line
    output logic zero_request,
    input  logic zero_done,

    // Release
    output logic release_request,
    input  logic release_grant,

    // Faults found in the data of a write
    output logic          fault_valid,
    output proto_reason_e fault_reason
);

  // STATE
  flow_state_t state_q;
  flow_state_t state_d;  // next state before the SN events
  flow_state_t state_next;

  // RESPONSE CHOICE
  logic        data_in;
  offer_e      offer;
  logic        offer_valid;
  resp_err_e   home_err;

  assign data_in = state_q.beat_seen == 2'b11;

  jun_wflow_offer u_offer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flow                (flow),
      .state               (state_q),
      .dbid_ord_pending    (dbid_ord_pending),
      .stream_pred_observed(stream_pred_observed),
      .offer_valid         (offer_valid),
      .offer               (offer),
      .home_err            (home_err),
      .poison_err          (resperr_map.poison),
      .timeout_err         (resperr_map.sn_timeout),
      .rsp_opcode          (rsp_opcode),
      .rsp_resp_err        (rsp_resp_err),
      .rsp_resp            (rsp_resp)
  );

  assign rsp_request   = offer_valid;
  assign dbid_ord_sent = rsp_grant && offer == OFFER_DBID_ORD;
  assign observed      = rsp_grant && offer == OFFER_COMP && state_q.ordered;

  // COMPDATA
  logic read_ready;

  assign read_ready = state_q.read_source == READ_NONE || state_q.read_in;
  assign dat_request = state_q.active && state_q.owe_data && read_ready;
  assign dat_resp = state_q.data_resp;
  assign dat_resp_err = worse_resp_err(home_err, line_poisoned ? resperr_map.poison : RESP_ERR_OK);

  // REQUESTER MESSAGE CHECKS
  assign data_allowed = state_q.dbid_sent && !data_in
      && flow inside {FLOW_IMMEDIATE, FLOW_COPY_BACK};
  assign clean_data_kept = state_q.copy_back && state_q.allocated;
  assign ack_allowed = state_q.active && state_q.expect_ack && !state_q.ack_seen
      && (state_q.comp_sent || state_q.data_sent);
  assign direct_ack_allowed = state_q.active && state_q.expect_ack && !state_q.ack_seen
      && state_q.read_source == READ_DIRECT && state_q.sn_sent;
  assign sn_txn_id = state_q.sn_txn_id;

  assign sn_read_wait = state_q.wait_sn_read || state_q.wait_direct;

  // RN WAITS
  // Each wait starts as the message it answers is granted and stops when the answer is in or the
  // entry is released. A second start restarts the timer, which only reports.
  logic       data_started;
  logic       ack_started;
  logic [1:0] beats_after;

  assign beats_after = state_q.beat_seen | (beat_valid ? (2'b01 << beat_index) : 2'b00);
  assign data_started = rsp_grant && !state_q.dbid_sent
      && offer inside {OFFER_DBID_ORD, OFFER_DBID, OFFER_COMP_DBID}
      && flow inside {FLOW_IMMEDIATE, FLOW_COPY_BACK};
  assign ack_started = state_q.expect_ack && !state_q.ack_seen
      && ((rsp_grant && offer inside {OFFER_COMP, OFFER_COMP_DBID}) || dat_done
          || (sn_notice_valid && state_q.read_source == READ_DIRECT));

  always_comb begin
    rn_wait_start = '0;
    rn_wait_stop  = '0;
    rn_wait_start[RN_WAIT_DATA]  = data_started;
    rn_wait_stop[RN_WAIT_DATA]   = release_grant || (beat_valid && beats_after == 2'b11);
    rn_wait_start[RN_WAIT_ACK]   = ack_started;
    rn_wait_stop[RN_WAIT_ACK]    = release_grant || ack_valid || (beat_valid && beat_with_ack);
    rn_wait_start[RN_WAIT_SNOOP] = snoop_accept;
    rn_wait_stop[RN_WAIT_SNOOP]  = release_grant || snoop_done;
  end

  // ACTION REQUESTS
  logic down_partial;

  assign down_partial = !state_q.sn_dwt && !line_full;

  assign sn_request = state_q.act_sn;
  assign sn_opcode = down_partial ? partial_form(state_q.sn_opcode) : state_q.sn_opcode;
  assign sn_dwt = state_q.sn_dwt;
  assign sn_direct = state_q.sn_direct;
  assign sn_comp_expected = state_q.wait_sn_comp;
  assign sn_notice_expected = state_q.wait_direct;
  assign slc_request = state_q.act_slc;
  assign slc_write = state_q.act_slc_write;
  assign slc_set = state_q.slc_set;
  assign slc_way = state_q.slc_way;
  assign zero_request = state_q.act_zero;
  assign snoop_request = state_q.act_snoop;
  assign snoop_opcode = state_q.snoop_opcode;
  assign snoop_targets = state_q.snoop_targets;
  assign snoop_ret_to_src = state_q.snoop_ret_to_src;
  assign snoop_full = state_q.snoop_kept_full;
  assign second_request = state_q.act_second;
  assign second_kind = state_q.second_place ? PASS_PLACE : PASS_UNDO;

  assign release_request = state_q.active && !offer_valid && !dbid_ord_pending
      && !state_q.owe_comp && !state_q.owe_cmo && !state_q.owe_persist && !state_q.owe_data
      && !state_q.owe_tag_match
      && (!state_q.expect_data || (data_in && state_q.placed))
      && (!state_q.fill || state_q.placed) && (!state_q.second_placing || state_q.placed)
      && (!state_q.zero_fill || state_q.placed)
      && (!state_q.expect_ack || state_q.ack_seen)
      && !state_q.act_sn && !state_q.act_slc && !state_q.act_second && !state_q.second_in_flight
      && !state_q.wait_sn_comp && !state_q.wait_sn_read && !state_q.wait_direct
      && !state_q.wait_sn_data && !state_q.wait_reissue && !state_q.wait_slc && !state_q.wait_dat
      && !state_q.act_snoop && !state_q.wait_snoop && !state_q.snoop_kept
      && !state_q.place_after_undo && !state_q.cmo_gather && !state_q.cmo_write_wait
      && !state_q.cmo_alone_pending && !state_q.cmo_alone_wait;

  // PLACEMENT
  logic   place_now;
  logic   fill_now;
  logic   cancelled;
  place_e place_go;
  logic   undo_go;
  logic   own_data;
  logic   cmo_write;
  logic   cmo_go;
  logic   cmo_combine_now;
  logic   cmo_poison_go;

  jun_wflow_place u_place (
      .clk            (clk),
      .rst_n          (rst_n),
      .flow           (flow),
      .state          (state_q),
      .line_full      (line_full),
      .data_in        (data_in),
      .place_now      (place_now),
      .fill_now       (fill_now),
      .cancelled      (cancelled),
      .place_go       (place_go),
      .undo_go        (undo_go),
      .place_pass     (place_pass),
      .fault_valid    (fault_valid),
      .fault_reason   (fault_reason),
      .own_data       (own_data),
      .cmo_write      (cmo_write),
      .cmo_go         (cmo_go),
      .cmo_combine_now(cmo_combine_now),
      .cmo_poison_go  (cmo_poison_go)
  );

  assign sn_own_data = state_q.sn_dwt || own_data;

  // NEXT STATE
  // CompData comes from Home unless the read goes straight to memory, and with a snoop that is
  // only known once the responses are in.
  logic home_data;

  assign home_data = result.comp_data && (result.read_source != READ_DIRECT || result.snoop);

  always_comb begin
    state_d = state_q;

    // Pass results
    if (result_valid) begin
      unique case (result.kind)
        PASS_REQUEST: begin
          state_d.active           = 1'b1;
          state_d.resp_err         = result.resp_err;
          state_d.sn_err           = RESP_ERR_OK;
          state_d.owe_dbid         = result.rsp_dbid;
          state_d.owe_comp_dbid    = result.rsp_comp_dbid;
          state_d.owe_comp         = result.rsp_comp;
          state_d.owe_cmo          = result.rsp_comp_cmo;
          state_d.owe_persist      = result.rsp_persist;
          state_d.owe_data         = home_data;
          state_d.comp_resp        = result.comp_resp;
          state_d.data_resp        = result.data_resp;
          state_d.comp_after_sn    = result.comp_after_sn;
          state_d.ordered          = result.ordered;
          state_d.expect_data      = result.expect_data;
          state_d.copy_back        = result.copy_back;
          state_d.expect_ack       = result.expect_ack;
          state_d.ack_seen         = 1'b0;
          state_d.read_source      = result.read_source;
          state_d.read_in          = 1'b0;
          state_d.fill             = result.fill;
          state_d.place            = result.place;
          state_d.placed           = 1'b0;
          state_d.allocated        = result.allocated;
          state_d.zero_fill        = result.zero_fill;
          state_d.act_zero         = result.zero_fill;
          state_d.slc_set          = result.slc_set;
          state_d.slc_way          = result.slc_way;
          state_d.sn_opcode        = result.sn_opcode;
          state_d.sn_dwt           = result.sn_dwt;
          state_d.sn_direct        = result.sn_direct;
          state_d.act_sn           = result.sn_now;
          state_d.act_slc          = result.slc_read_now;
          state_d.act_slc_write    = 1'b0;
          state_d.slc_poisoned     = result.slc_poisoned;
          state_d.act_snoop        = result.snoop;
          state_d.wait_snoop       = result.snoop;
          state_d.snoop_opcode     = result.snoop_opcode;
          state_d.snoop_targets    = result.snoop_targets;
          state_d.snoop_ret_to_src = result.snoop_ret_to_src;
          state_d.snoop_pass_dirty = result.snoop_pass_dirty;
          state_d.cmo_down         = result.cmo_down;
          state_d.cmo_gather       = result.cmo_gather;
          state_d.cmo_combined     = result.cmo_combined;
          state_d.cmo_opcode       = result.cmo_opcode;
          state_d.cmo_slc_clean    = result.cmo_slc_clean;
          state_d.cmo_dirty_home   = result.cmo_dirty_home;
          state_d.cmo_poison_copy  = result.cmo_poison_copy;
          state_d.cmo_poisoned     = result.cmo_poisoned;
          state_d.cmo_write_wait   = result.cmo_write_now;
          state_d.comp_wait_write  = result.comp_wait_write;
          state_d.comp_wait_cmo    = result.comp_wait_cmo;
          state_d.comp_persist     = result.comp_persist;
          state_d.cmo_persist      = result.cmo_persist;
        end
        PASS_PLACE: begin
          state_d.second_in_flight = 1'b0;
          state_d.second_placing   = 1'b1;
          state_d.place            = result.place;
          state_d.placed           = 1'b0;
          state_d.copy_back        = 1'b0;
          state_d.allocated        = 1'b0;
          state_d.slc_set          = result.slc_set;
          state_d.slc_way          = result.slc_way;
          state_d.sn_dwt           = 1'b0;
          state_d.act_slc          = result.slc_read_now;
          if (state_q.cmo_poison_pass) state_d.cmo_poison_copy = result.cmo_poison_copy;
          // A write-through keeps the opcode and target of its first pass
          if (place_pass != PLACE_PASS_THROUGH) begin
            state_d.sn_opcode = WRITE_NO_SNP_FULL;
            state_d.sn_direct = 1'b0;
          end
          state_d.act_slc_write    = 1'b0;
        end
        default: begin
          state_d.second_in_flight = 1'b0;
          if (state_q.place_after_undo) begin
            state_d.place_after_undo = 1'b0;
            state_d.act_second       = 1'b1;
            state_d.second_place     = 1'b1;
          end
        end
      endcase
    end

    // Snoop
    if (snoop_accept) state_d.act_snoop = 1'b0;
    if (snoop_done) begin
      state_d.wait_snoop      = 1'b0;
      state_d.snoop_kept_full = snoop_data && snoop_dirty && !snoop_partial;
      state_d.snoop_kept      = snoop_dirty && !state_q.snoop_pass_dirty && !state_q.cmo_gather;
      state_d.cmo_snoop_dirty = snoop_dirty;
      state_d.cmo_snoop_clean = snoop_data && !snoop_dirty;
      if (state_q.read_source != READ_NONE) begin
        if (snoop_dirty && state_q.snoop_pass_dirty) state_d.data_resp = RESP_UD_PD;
        if (snoop_poisoned) state_d.sn_err = worse_resp_err(state_d.sn_err, resperr_map.poison);
        if (snoop_data && !snoop_partial) begin
          state_d.read_in = 1'b1;
        end else if (state_q.read_source == READ_SLC) begin
          state_d.act_slc = 1'b1;
          if (state_q.slc_poisoned) begin
            state_d.sn_err = worse_resp_err(state_d.sn_err, resperr_map.poison);
          end
        end else if (snoop_data || state_q.read_source == READ_MEMORY) begin
          // Partial snoop data is merged over memory data, which then comes through Home.
          state_d.read_source = READ_MEMORY;
          state_d.sn_direct   = 1'b0;
          state_d.act_sn      = 1'b1;
        end else begin
          state_d.owe_data = 1'b0;
          state_d.act_sn   = 1'b1;
        end
      end
    end
    if (state_q.snoop_kept && !state_q.expect_data && !state_q.wait_snoop
        && (state_q.read_source == READ_NONE || state_q.read_in)
        && !state_q.act_second && !state_q.second_in_flight) begin
      state_d.snoop_kept   = 1'b0;
      state_d.act_second   = 1'b1;
      state_d.second_place = 1'b1;
    end

    // Second passes
    if (second_grant) begin
      state_d.act_second       = 1'b0;
      state_d.second_in_flight = 1'b1;
    end
    if (second_replay) begin
      state_d.act_second       = 1'b1;
      state_d.second_in_flight = 1'b0;
    end

    // Placement
    if (place_now || fill_now) state_d.placed = 1'b1;
    if (data_in && cancelled) state_d.comp_after_sn = 1'b0;
    if (place_now && !state_q.second_placing) begin
      state_d.snoop_kept       = 1'b0;
      state_d.place_after_undo = (cancelled || (state_q.copy_back
          && state_q.copy_back_resp == RESP_I)) && state_q.snoop_kept && state_q.allocated;
    end
    if (undo_go) begin
      state_d.act_second   = 1'b1;
      state_d.second_place = 1'b0;
    end
    unique case (place_go)
      PLACE_SLC, PLACE_SLC_MERGE: begin
        state_d.act_slc       = 1'b1;
        state_d.act_slc_write = 1'b1;
      end
      PLACE_DOWN, PLACE_DOWN_MERGE: state_d.act_sn = 1'b1;
      PLACE_SECOND, PLACE_THROUGH: begin
        state_d.act_second   = 1'b1;
        state_d.second_place = 1'b1;
      end
      default: ;
    endcase

    // CMO to memory
    if (cmo_poison_go) begin
      state_d.cmo_poison_pass = 1'b1;
      state_d.act_second      = 1'b1;
      state_d.second_place    = 1'b1;
    end
    if (cmo_go) begin
      state_d.cmo_gather = 1'b0;
      if (cmo_write) begin
        state_d.act_sn = 1'b1;
        state_d.sn_dwt = 1'b0;
        state_d.sn_direct = cmo_combine_now && state_q.cmo_opcode == CLEAN_SHARED_PERSIST_SEP;
        state_d.sn_opcode = cmo_combine_now ? write_with_cmo(state_q.cmo_opcode, 1'b1) :
            WRITE_NO_SNP_FULL;
        state_d.cmo_combined = cmo_combine_now;
        state_d.cmo_write_wait = 1'b1;
        if (state_q.cmo_slc_clean && (own_data || state_q.cmo_snoop_dirty)) begin
          state_d.act_slc       = 1'b1;
          state_d.act_slc_write = 1'b1;
        end
        // The SN now sees the persist CMO, so the Persist planned from Home is dropped
        if (state_q.cmo_poison_pass && state_q.cmo_opcode == CLEAN_SHARED_PERSIST_SEP) begin
          state_d.owe_persist  = 1'b0;
          state_d.comp_persist = 1'b0;
          state_d.cmo_persist  = 1'b0;
        end
      end else begin
        state_d.write_down_done   = 1'b1;
        state_d.cmo_down_done     = state_q.cmo_poison_copy;
        state_d.cmo_alone_pending = !state_q.cmo_poison_copy;
      end
    end
    if (state_q.cmo_alone_pending && !state_q.act_sn) begin
      state_d.cmo_alone_pending = 1'b0;
      state_d.cmo_alone_wait    = 1'b1;
      state_d.act_sn            = 1'b1;
      state_d.sn_dwt            = 1'b0;
      state_d.sn_direct         = state_q.cmo_opcode == CLEAN_SHARED_PERSIST_SEP;
      state_d.sn_opcode         = state_q.cmo_opcode;
    end

    // Responses
    if (rsp_grant) begin
      unique case (offer)
        OFFER_DBID_ORD:  state_d.dbid_sent = 1'b1;
        OFFER_RECEIPT:   state_d.owe_receipt = 1'b0;
        OFFER_DBID: begin
          state_d.owe_dbid  = 1'b0;
          state_d.dbid_sent = 1'b1;
        end
        OFFER_COMP_DBID: begin
          state_d.owe_comp_dbid = 1'b0;
          state_d.dbid_sent     = 1'b1;
          state_d.comp_sent     = 1'b1;
        end
        OFFER_COMP: begin
          state_d.owe_comp  = 1'b0;
          state_d.comp_sent = 1'b1;
        end
        OFFER_CMO:       state_d.owe_cmo = 1'b0;
        OFFER_TAG_MATCH: state_d.owe_tag_match = 1'b0;
        default:         state_d.owe_persist = 1'b0;
      endcase
    end
    if (dat_grant) begin
      state_d.owe_data  = 1'b0;
      state_d.data_sent = 1'b1;
      state_d.wait_dat  = 1'b1;
    end
    if (dat_done) state_d.wait_dat = 1'b0;

    // Requester messages
    if (beat_valid) begin
      state_d.beat_seen[beat_index] = 1'b1;
      if (beat_cancel) state_d.beat_cancel[beat_index] = 1'b1;
      else state_d.copy_back_resp = beat_resp;
      if (beat_with_ack && state_q.expect_ack) state_d.ack_seen = 1'b1;
    end
    if (ack_valid) state_d.ack_seen = 1'b1;
  end

  // SN EVENTS
  flow_state_t state_sn;

  jun_wflow_sn_next u_sn_next (
      .clk                 (clk),
      .rst_n               (rst_n),
      .state               (state_q),
      .state_in            (state_d),
      .state_out           (state_sn),
      .data_in             (data_in),
      .tag_match           (tag_match),
      .resperr_map         (resperr_map),
      .sn_accept           (sn_accept),
      .sn_accept_txn_id    (sn_accept_txn_id),
      .sn_comp_valid       (sn_comp_valid),
      .sn_resp_err         (sn_resp_err),
      .sn_notice_valid     (sn_notice_valid),
      .sn_read_done        (sn_read_done),
      .sn_read_resp_err    (sn_read_resp_err),
      .sn_write_read       (sn_write_read),
      .sn_done_resp_err    (sn_done_resp_err),
      .sn_abort            (sn_abort),
      .sn_abort_dbid_notice(sn_abort_dbid_notice),
      .sn_abort_data_notice(sn_abort_data_notice),
      .sn_persist_notice   (sn_persist_notice),
      .sn_comp_arrived     (sn_comp_arrived),
      .sn_retry            (sn_retry),
      .sn_retry_resp_err   (sn_retry_resp_err),
      .sn_retry_aborted    (sn_retry_aborted)
  );

  // Zero line, SLC data, ReadReceipt and release come after the SN events
  always_comb begin
    state_next = state_sn;


    // Zero line
    if (zero_done) begin
      state_next.act_zero = 1'b0;
      state_next.zero_in  = 1'b1;
    end

    // SLC data
    if (slc_accept) begin
      state_next.act_slc  = 1'b0;
      state_next.wait_slc = 1'b1;
    end
    if (slc_done) begin
      state_next.wait_slc = 1'b0;
      if (state_q.read_source == READ_SLC) state_next.read_in = 1'b1;
      if (slc_done_uncorrectable && state_q.read_source == READ_SLC) begin
        state_next.sn_err = worse_resp_err(state_next.sn_err, resperr_map.poison);
      end
    end

    // ReadReceipt as soon as the tracker holds the request. A released entry stays leaving
    // until the tracker has freed it, so that the old request is not taken as a new one.
    if (!tracker_valid) state_next.leaving = 1'b0;
    if (tracker_valid && receipt_due && !state_q.leaving && !state_q.receipt_noted) begin
      state_next.owe_receipt   = 1'b1;
      state_next.receipt_noted = 1'b1;
    end

    if (release_grant) begin
      state_next         = '0;
      state_next.leaving = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else begin
      state_q <= state_next;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_first_result_once :
  assert property (result_valid && result.kind == PASS_REQUEST |-> !state_q.active)
  else $error("jun_wflow_entry: second request pass result for a live flow");

  a_second_result_expected :
  assert property (result_valid && result.kind inside {PASS_UNDO, PASS_PLACE}
                   |-> state_q.second_in_flight)
  else $error("jun_wflow_entry: %s result with no second pass in flight", result.kind.name());

  a_grant_requested :
  assert property ((rsp_grant |-> rsp_request) and (dat_grant |-> dat_request)
                   and (sn_accept |-> sn_request) and (slc_accept |-> slc_request)
                   and (second_grant |-> second_request)
                   and (release_grant |-> release_request))
  else $error("jun_wflow_entry: grant without a request");

  a_snoop_done_expected :
  assert property (snoop_done |-> state_q.wait_snoop && !state_q.act_snoop)
  else $error("jun_wflow_entry: snoop completion with no snoop outstanding");

  a_zero_done_expected :
  assert property (zero_done |-> state_q.act_zero)
  else $error("jun_wflow_entry: zero line written for an entry that asked for none");

  a_one_slc_access :
  assert property (!(state_q.act_slc && state_q.wait_slc))
  else $error("jun_wflow_entry: SLC access requested while one is outstanding");

  a_comp_data_once :
  assert property (dat_grant |=> !dat_request)
  else $error("jun_wflow_entry: CompData requested again after its grant");

  // Only the requester's own data, in and kept, goes down with its TagOp
  a_own_data_kept :
  assert property (sn_accept && sn_own_data && !state_q.sn_dwt |-> data_in && !cancelled
                   && (flow != FLOW_COPY_BACK || state_q.copy_back_resp == RESP_UD_PD))
  else $error("jun_wflow_entry: SN request with the requester's TagOp but no data of its own");

  a_no_event_after_release :
  assert property (release_grant |-> !beat_valid && !ack_valid && !sn_comp_valid
                   && !sn_read_done && !slc_done)
  else $error("jun_wflow_entry: message for an entry in its release cycle");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
