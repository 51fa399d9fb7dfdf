// Subordinate requester: SN request slots, response matching and the SN links.
module jun_sn
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type req_flit_t = jun_pkg::req_flit_t,
    parameter type rsp_flit_t = jun_pkg::rsp_flit_t,
    parameter type dat_flit_t = jun_pkg::dat_flit_t,
    parameter type sn_req_t = jun_pkg::sn_req_t,
    parameter type write_t = jun_pkg::dbuf_write_t,
    parameter type beat_t = jun_pkg::dbuf_beat_t,
    parameter int unsigned DBUF_READ_LATENCY = 2,
    localparam int unsigned Slots = CFG.sn_slots,
    localparam int unsigned EvictIndexWidth = $clog2(EVICT_MAX),
    localparam int unsigned FreeWidth = SN_SLOT_W + 1,
    localparam int unsigned Reports = 4
) (
    input logic clk,
    input logic rst_n,
    input logic link_enable, // init sweep done

    // SN links
    output logic      sn_txreq_flit_valid,
    output req_flit_t sn_txreq_flit,
    input  logic      sn_txreq_credit_return,
    output logic      sn_txdat_flit_valid,
    output dat_flit_t sn_txdat_flit,
    input  logic      sn_txdat_credit_return,
    input  logic      sn_rxrsp_flit_valid,
    input  rsp_flit_t sn_rxrsp_flit,
    output logic      sn_rxrsp_credit_return,
    input  logic      sn_rxdat_flit_valid,
    input  dat_flit_t sn_rxdat_flit,
    output logic      sn_rxdat_credit_return,

    input logic sn_error_poison,  // poison SN read data that carries DERR or NDERR

    // Requests of the flow sequencer
    input  logic    req_valid,
    output logic    req_ready,
    input  sn_req_t req,
    input  logic    req_reissue,  // second attempt of a failed write
    output logic    [TXN_ID_W-1:0] req_txn_id,  // SN TxnID of the request taken with req_ready

    // Tracker entry releases, which free the slots of direct reads
    input logic               owner_release_valid,
    input logic [ENTRY_W-1:0] owner_release_entry,

    // TxnID of a requester's CompAck, looked up in the slot table
    input  logic [   TXN_ID_W-1:0] lookup_txn_id,
    output logic                   lookup_live,    // a slot is live under the whole TxnID
    output logic [LINE_ADDR_W-1:0] lookup_line,

    // Eviction queue write-backs
    input  logic                              evict_write_valid,
    output logic                              evict_write_ready,
    input  logic        [EvictIndexWidth-1:0] evict_write_index,
    input  logic        [    LINE_ADDR_W-1:0] evict_write_line,
    input  logic                              evict_write_reissue,
    output logic                              evict_done_valid,
    output logic        [EvictIndexWidth-1:0] evict_done_index,
    output logic                              evict_done_error,
    output err_report_t                       evict_done_report,

    // Data buffer: write data reader and read data writer
    output logic                     dbuf_read_valid,
    input  logic                     dbuf_read_ready,
    output logic   [DBUF_LINE_W-1:0] dbuf_read_line,
    output logic                     dbuf_read_beat,
    input  logic                     dbuf_read_rsp_valid,
    input  beat_t                    dbuf_read_data,
    output logic                     dbuf_write_valid,
    input  logic                     dbuf_write_ready,     // SN RXDAT may be popped this cycle
    output write_t                   dbuf_write,

    // Response events
    output logic event_valid,
    output logic [DBUF_LINE_W-1:0] event_owner,
    output logic event_comp,  // Comp, counted once the write data has left
    output logic event_dbid,  // DBID response to Home, data follows
    output logic event_comp_cmo,
    output logic event_dbid_notice,  // requester got the SN's DBIDResp
    output logic event_data_notice,  // requester got direct CompData
    output logic event_persist_notice,  // requester got Persist
    output resp_err_e event_resp_err,
    output logic event_data_fault,

    // Slot completions: nothing more is accepted for the request
    output logic                        done_valid,
    output logic      [DBUF_LINE_W-1:0] done_owner,
    output resp_err_e                   done_resp_err,        // worst RespErr of the request
    output logic                        done_aborted,
    output logic                        done_read_data,       // both read beats are in the line
    output logic                        done_comp,
    output logic                        done_comp_arrived,    // any Comp or CompDBIDResp taken
    output logic                        done_comp_cmo,
    output logic                        done_dbid_notice,
    output logic                        done_data_notice,
    output logic                        done_persist_notice,
    output logic                        done_data_fault,
    output logic                        done_put_back,        // the line went to the SLC poisoned

    // First failure of a write of Home's data, which goes again before its completion
    output logic                        retry_valid,
    output logic      [DBUF_LINE_W-1:0] retry_owner,
    output resp_err_e                   retry_resp_err,
    output logic                        retry_aborted,

    // Put-back of a line whose write of Home's data failed twice, into the SLC as poisoned. The
    // owner number is also the buffer line that holds the data.
    output logic                          put_back_valid,
    output logic        [DBUF_LINE_W-1:0] put_back_owner,
    output logic        [LINE_ADDR_W-1:0] put_back_line,
    output err_report_t                   put_back_report,  // record of the failed reissue
    input  logic                          put_back_done,    // line placed in the SLC, or dropped

    // Watchdog, one wait per slot
    output logic [Slots-1:0] wait_start,
    output logic [Slots-1:0] wait_stop,
    input  logic [Slots-1:0] wait_abort,

    output logic [FreeWidth-1:0] free_slots,

    output logic        [Reports-1:0] error_valid,
    output err_report_t [Reports-1:0] error_report
);

  localparam int unsigned SlotSpace = 2 ** SN_SLOT_W;  // slot arrays cover every slot a TxnID names

  // SLOT STATE
  logic       [SlotSpace-1:0]               slot_free;
  logic       [SlotSpace-1:0]               slot_busy;
  logic       [SlotSpace-1:0]               slot_done;
  logic       [SlotSpace-1:0]               slot_resend;
  logic       [SlotSpace-1:0]               slot_park;
  logic       [SlotSpace-1:0][SN_GEN_W-1:0] generation_q;
  expect_t    [SlotSpace-1:0]               expect_q;
  slot_got_t  [SlotSpace-1:0]               got_q;
  slot_info_t [SlotSpace-1:0]               info_q;
  logic       [SlotSpace-1:0][  DBID_W-1:0] dbid_q;
  resp_err_e  [SlotSpace-1:0]               resp_err_q;
  logic       [SlotSpace-1:0]               data_fault_q;
  logic       [SlotSpace-1:0]               aborted_q;
  logic       [SlotSpace-1:0]               comp_owed_q;  // Comp taken, its event not yet sent
  resp_err_e  [SlotSpace-1:0]               comp_err_q;
  logic       [SlotSpace-1:0]               resent_q;  // second attempt, sent from this slot
  logic       [SlotSpace-1:0]               parked_q;  // put-back done, completion owed
  logic       [SlotSpace-1:0]               free_slot;
  logic       [SlotSpace-1:0]               busy_slot;
  logic       [SlotSpace-1:0]               live_slot;
  logic                                     report_valid;  // completion of report_slot taken
  logic       [SN_SLOT_W-1:0]               report_slot;

  always_comb begin
    for (int slot = 0; slot < SlotSpace; slot++) begin
      free_slot[slot] = (slot < Slots) && slot_free[slot];
      busy_slot[slot] = slot_busy[slot];
      live_slot[slot] = (slot < Slots) && !slot_free[slot];
    end
  end

  // TXNID LOOKUP
  // A direct read keeps its slot until its owner entry is released, so a live slot of a direct
  // read also means a live tracker entry. TxnIDs below 64 carry generation 0 or 1 and never match.
  sn_txn_id_t lookup_txn;

  assign lookup_txn = sn_txn_id_t'(lookup_txn_id);
  assign lookup_live = live_slot[lookup_txn.slot]
      && (generation_q[lookup_txn.slot] == lookup_txn.generation);
  assign lookup_line = info_q[lookup_txn.slot].line;

  // REQUEST ISSUE
  logic                       open_valid;
  logic                       open_resend;
  logic       [SN_SLOT_W-1:0] alloc_slot;
  expect_t                    open_expect;
  slot_info_t                 open_info;

  jun_sn_issue #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .sn_req_t  (sn_req_t)
  ) u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_valid          (req_valid),
      .req_ready          (req_ready),
      .req                (req),
      .req_reissue        (req_reissue),
      .req_txn_id         (req_txn_id),
      .evict_write_valid  (evict_write_valid),
      .evict_write_ready  (evict_write_ready),
      .evict_write_index  (evict_write_index),
      .evict_write_line   (evict_write_line),
      .evict_write_reissue(evict_write_reissue),
      .resend             (slot_resend),
      .info               (info_q),
      .free_slot          (free_slot),
      .generation         (generation_q),
      .open_valid         (open_valid),
      .open_resend        (open_resend),
      .open_slot          (alloc_slot),
      .open_expect        (open_expect),
      .open_info          (open_info),
      .flit_valid         (sn_txreq_flit_valid),
      .flit               (sn_txreq_flit),
      .credit_return      (sn_txreq_credit_return)
  );

  // RECEIVE SIDE
  logic                      rsp_in_ready;
  logic                      rsp_valid_q;
  // QoS, target and the fields the SN never fills in these messages are not read.
  // verilator lint_off UNUSEDSIGNAL
  rsp_flit_t                 rsp_q;
  dat_flit_t                 dat_q;
  // verilator lint_on UNUSEDSIGNAL
  logic      [SN_SLOT_W-1:0] rsp_slot;
  logic                      rsp_named;
  logic                      rsp_live;
  logic                      rsp_take;
  logic                      rsp_keep_dbid;
  logic                      rsp_cancel;
  slot_got_t                 rsp_set;
  logic                      rsp_comp;
  logic                      rsp_cmo;
  logic                      rsp_notice;
  logic                      rsp_kind_ok;
  logic                      rsp_comp_now;
  logic                      dat_valid_q;
  logic      [SN_SLOT_W-1:0] dat_slot;
  logic                      dat_named;
  logic                      dat_live;
  logic                      dat_take;

  jun_sn_rx #(
      .CFG       (CFG),
      .rsp_flit_t(rsp_flit_t),
      .dat_flit_t(dat_flit_t),
      .write_t   (write_t)
  ) u_rx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .link_enable           (link_enable),
      .sn_rxrsp_flit_valid   (sn_rxrsp_flit_valid),
      .sn_rxrsp_flit         (sn_rxrsp_flit),
      .sn_rxrsp_credit_return(sn_rxrsp_credit_return),
      .sn_rxdat_flit_valid   (sn_rxdat_flit_valid),
      .sn_rxdat_flit         (sn_rxdat_flit),
      .sn_rxdat_credit_return(sn_rxdat_credit_return),
      .sn_error_poison       (sn_error_poison),
      .rsp_ready             (rsp_in_ready),
      .busy_slot             (busy_slot),
      .generation            (generation_q),
      .expected              (expect_q),
      .got                   (got_q),
      .info                  (info_q),
      .rsp_valid             (rsp_valid_q),
      .rsp                   (rsp_q),
      .rsp_slot              (rsp_slot),
      .rsp_named             (rsp_named),
      .rsp_live              (rsp_live),
      .rsp_take              (rsp_take),
      .rsp_keep_dbid         (rsp_keep_dbid),
      .rsp_cancel            (rsp_cancel),
      .rsp_set               (rsp_set),
      .rsp_comp              (rsp_comp),
      .rsp_cmo               (rsp_cmo),
      .rsp_notice            (rsp_notice),
      .rsp_kind_ok           (rsp_kind_ok),
      .rsp_comp_now          (rsp_comp_now),
      .dat_valid             (dat_valid_q),
      .dat                   (dat_q),
      .dat_slot              (dat_slot),
      .dat_named             (dat_named),
      .dat_live              (dat_live),
      .dat_take              (dat_take),
      .dbuf_write_ready      (dbuf_write_ready),
      .dbuf_write_valid      (dbuf_write_valid),
      .dbuf_write            (dbuf_write)
  );

  // WRITE DATA
  logic                       send_take_valid;
  logic       [SN_SLOT_W-1:0] send_take_slot;
  logic                       sent_valid;
  sn_txn_id_t                 sent_txn;
  logic                       sent_partial;
  logic                       cancel_valid;
  logic       [   DBID_W-1:0] cancel_dbid;
  logic                       cancel_ready;
  logic                       cancel_room;
  logic       [SlotSpace-1:0] abort_pending;

  jun_sn_txdat #(
      .CFG              (CFG),
      .dat_flit_t       (dat_flit_t),
      .beat_t           (beat_t),
      .DBUF_READ_LATENCY(DBUF_READ_LATENCY)
  ) u_txdat (
      .clk                (clk),
      .rst_n              (rst_n),
      .busy               (busy_slot),
      .expected           (expect_q),
      .got                (got_q),
      .info               (info_q),
      .dbid               (dbid_q),
      .generation         (generation_q),
      .abort_pending      (abort_pending),
      .send_take_valid    (send_take_valid),
      .send_take_slot     (send_take_slot),
      .cancel_valid       (cancel_valid),
      .cancel_dbid        (cancel_dbid),
      .cancel_ready       (cancel_ready),
      .cancel_room        (cancel_room),
      .sent_valid         (sent_valid),
      .sent_txn           (sent_txn),
      .partial_valid      (sent_partial),
      .dbuf_read_valid    (dbuf_read_valid),
      .dbuf_read_ready    (dbuf_read_ready),
      .dbuf_read_line     (dbuf_read_line),
      .dbuf_read_beat     (dbuf_read_beat),
      .dbuf_read_rsp_valid(dbuf_read_rsp_valid),
      .dbuf_read_data     (dbuf_read_data),
      .flit_valid         (sn_txdat_flit_valid),
      .flit               (sn_txdat_flit),
      .credit_return      (sn_txdat_credit_return)
  );

  // WAITS AND ABORTS
  logic [SlotSpace-1:0] abort_taken;
  logic [SlotSpace-1:0] complete_now;
  logic [SlotSpace-1:0] sent_hits;
  logic [SlotSpace-1:0] partial_hits;

  jun_sn_wait #(
      .CFG(CFG)
  ) u_wait (
      .clk         (clk),
      .rst_n       (rst_n),
      .wait_start  (wait_start),
      .wait_stop   (wait_stop),
      .wait_abort  (wait_abort),
      .open_valid  (open_valid),
      .open_slot   (alloc_slot),
      .sent        (sent_hits),
      .busy        (busy_slot),
      .complete_now(complete_now),
      .expected    (expect_q),
      .got         (got_q),
      .dbid        (dbid_q),
      .rsp_cancel  (rsp_cancel),
      .rsp_dbid    (rsp_q.dbid),
      .pending     (abort_pending),
      .taken       (abort_taken),
      .cancel_valid(cancel_valid),
      .cancel_dbid (cancel_dbid),
      .cancel_ready(cancel_ready)
  );

  // RESPONSE EVENTS
  logic                 late_any;
  logic                 late_emit;
  logic [SN_SLOT_W-1:0] late_slot;
  logic                 rsp_for_flow;

  jun_sn_event u_event (
      .clk                 (clk),
      .rst_n               (rst_n),
      .comp_owed           (comp_owed_q),
      .got                 (got_q),
      .info                (info_q),
      .comp_err            (comp_err_q),
      .data_fault          (data_fault_q),
      .resent              (resent_q),
      .rsp_take            (rsp_take),
      .rsp_slot            (rsp_slot),
      .rsp_set             (rsp_set),
      .rsp_comp_now        (rsp_comp_now),
      .rsp_cmo             (rsp_cmo),
      .rsp_resp_err        (rsp_q.resp_err),
      .rsp_data_fault      (rsp_q.data_fault),
      .rsp_for_flow        (rsp_for_flow),
      .late_any            (late_any),
      .late_emit           (late_emit),
      .late_slot           (late_slot),
      .event_valid         (event_valid),
      .event_owner         (event_owner),
      .event_comp          (event_comp),
      .event_dbid          (event_dbid),
      .event_comp_cmo      (event_comp_cmo),
      .event_dbid_notice   (event_dbid_notice),
      .event_data_notice   (event_data_notice),
      .event_persist_notice(event_persist_notice),
      .event_resp_err      (event_resp_err),
      .event_data_fault    (event_data_fault)
  );

  assign rsp_in_ready = cancel_room && !late_any;

  // PUT-BACK REQUEST
  logic                 put_back_slot_valid_q;
  logic [SN_SLOT_W-1:0] put_back_slot_q;

  jun_sn_put_back #(
      .CFG(CFG)
  ) u_put_back (
      .clk            (clk),
      .rst_n          (rst_n),
      .park           (slot_park),
      .info           (info_q),
      .generation     (generation_q),
      .resp_err       (resp_err_q),
      .aborted        (aborted_q),
      .slot_valid     (put_back_slot_valid_q),
      .slot           (put_back_slot_q),
      .put_back_valid (put_back_valid),
      .put_back_owner (put_back_owner),
      .put_back_line  (put_back_line),
      .put_back_report(put_back_report),
      .put_back_done  (put_back_done)
  );

  // SLOT UPDATE
  // Each slot matches a read beat against its own state, which is dat_take for that slot, so its
  // update does not wait on the slot table reads behind dat_take.
  logic       [SlotSpace-1:0] retry_slots;
  logic       [SlotSpace-1:0] dat_hits;
  sn_txn_id_t                 dat_txn;

  assign dat_txn = sn_txn_id_t'(dat_q.txn_id);

  for (genvar slot = 0; slot < SlotSpace; slot++) begin : gen_slot
    if (slot < Slots) begin : gen_held
      // A write whose data has not started takes no beat, which may be left from an aborted
      // write of the same TxnID.
      assign sent_hits[slot] = sent_valid && busy_slot[slot] && got_q[slot].data_started &&
          (sent_txn.slot == SN_SLOT_W'(slot)) && (sent_txn.generation == generation_q[slot]);
      assign partial_hits[slot] = sent_partial && busy_slot[slot] && got_q[slot].data_started &&
          (sent_txn.slot == SN_SLOT_W'(slot)) && (sent_txn.generation == generation_q[slot]);
      assign dat_hits[slot] = dat_valid_q && dat_named && (dat_txn.slot == SN_SLOT_W'(slot)) &&
          busy_slot[slot] && (dat_txn.generation == generation_q[slot]) &&
          (dat_q.opcode == COMP_DATA) && expect_q[slot].read_data && !got_q[slot].beats[dat_q.beat];

      jun_sn_slot u_slot (
          .clk(clk),
          .rst_n(rst_n),
          .open_hit(open_valid && (alloc_slot == SN_SLOT_W'(slot))),
          .open_expect(open_expect),
          .open_info(open_info),
          .open_resend(open_resend),
          .rsp_hit(rsp_take && (rsp_slot == SN_SLOT_W'(slot))),
          .rsp_set(rsp_set),
          .rsp_resp_err(rsp_q.resp_err),
          .rsp_data_fault(rsp_q.data_fault),
          .rsp_keep_dbid(rsp_keep_dbid),
          .rsp_dbid(rsp_q.dbid),
          .rsp_comp(rsp_comp),
          .rsp_comp_now(rsp_comp_now),
          .rsp_for_flow(rsp_for_flow),
          .dat_hit(dat_hits[slot]),
          .dat_beat(dat_q.beat),
          .dat_resp_err(dat_q.resp_err),
          .take_hit(send_take_valid && (send_take_slot == SN_SLOT_W'(slot))),
          .sent_hit(sent_hits[slot]),
          .partial_hit(partial_hits[slot]),
          .late_hit(late_emit && (late_slot == SN_SLOT_W'(slot))),
          .abort_taken(abort_taken[slot]),
          .report_hit(report_valid && (report_slot == SN_SLOT_W'(slot))),
          .put_back_hit       (put_back_done && put_back_slot_valid_q &&
                               (put_back_slot_q == SN_SLOT_W'(slot))),
          .owner_release_valid(owner_release_valid),
          .owner_release_entry(owner_release_entry),
          .slot_free(slot_free[slot]),
          .slot_busy(slot_busy[slot]),
          .slot_done(slot_done[slot]),
          .slot_resend(slot_resend[slot]),
          .slot_park(slot_park[slot]),
          .complete_now(complete_now[slot]),
          .retry(retry_slots[slot]),
          .generation_q(generation_q[slot]),
          .expect_q(expect_q[slot]),
          .got_q(got_q[slot]),
          .info_q(info_q[slot]),
          .dbid_q(dbid_q[slot]),
          .resp_err_q(resp_err_q[slot]),
          .data_fault_q(data_fault_q[slot]),
          .aborted_q(aborted_q[slot]),
          .comp_owed_q(comp_owed_q[slot]),
          .comp_err_q(comp_err_q[slot]),
          .resent_q(resent_q[slot]),
          .parked_q(parked_q[slot])
      );
    end else begin : gen_absent
      assign slot_free[slot]    = 1'b0;
      assign slot_busy[slot]    = 1'b0;
      assign slot_done[slot]    = 1'b0;
      assign slot_resend[slot]  = 1'b0;
      assign slot_park[slot]    = 1'b0;
      assign generation_q[slot] = SN_GEN_W'(SN_GEN_FIRST);
      assign expect_q[slot]     = '0;
      assign got_q[slot]        = '0;
      assign info_q[slot]       = '0;
      assign dbid_q[slot]       = '0;
      assign resp_err_q[slot]   = RESP_ERR_OK;
      assign data_fault_q[slot] = 1'b0;
      assign aborted_q[slot]    = 1'b0;
      assign comp_owed_q[slot]  = 1'b0;
      assign comp_err_q[slot]   = RESP_ERR_OK;
      assign resent_q[slot]     = 1'b0;
      assign parked_q[slot]     = 1'b0;
      assign retry_slots[slot]  = 1'b0;
      assign complete_now[slot] = 1'b0;
      assign sent_hits[slot]    = 1'b0;
      assign partial_hits[slot] = 1'b0;
      assign dat_hits[slot]     = 1'b0;
    end
  end

  // FREE COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_slots <= FreeWidth'(Slots);
    end else begin
      free_slots <= FreeWidth'($countones(free_slot));
    end
  end

  // COMPLETION REPORT
  // A slot reports only after its Comp event, so the flow sequencer sees the event first.
  logic        [Slots-1:0] done_slots;
  logic                    failure_valid;
  err_report_t             failure_report;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      done_slots[slot] = slot_done[slot] && !comp_owed_q[slot];
    end
  end

  jun_sn_report #(
      .CFG(CFG)
  ) u_report (
      .clk                (clk),
      .rst_n              (rst_n),
      .done_slots         (done_slots),
      .generation         (generation_q),
      .expected           (expect_q),
      .got                (got_q),
      .info               (info_q),
      .resp_err           (resp_err_q),
      .data_fault         (data_fault_q),
      .aborted            (aborted_q),
      .parked             (parked_q),
      .retry_slots        (retry_slots),
      .report_valid       (report_valid),
      .report_slot        (report_slot),
      .done_valid         (done_valid),
      .done_owner         (done_owner),
      .done_resp_err      (done_resp_err),
      .done_aborted       (done_aborted),
      .done_read_data     (done_read_data),
      .done_comp          (done_comp),
      .done_comp_arrived  (done_comp_arrived),
      .done_comp_cmo      (done_comp_cmo),
      .done_dbid_notice   (done_dbid_notice),
      .done_data_notice   (done_data_notice),
      .done_persist_notice(done_persist_notice),
      .done_data_fault    (done_data_fault),
      .done_put_back      (done_put_back),
      .retry_valid        (retry_valid),
      .retry_owner        (retry_owner),
      .retry_resp_err     (retry_resp_err),
      .retry_aborted      (retry_aborted),
      .evict_done_valid   (evict_done_valid),
      .evict_done_index   (evict_done_index),
      .evict_done_error   (evict_done_error),
      .evict_done_report  (evict_done_report),
      .failure_valid      (failure_valid),
      .failure_report     (failure_report)
  );

  // ERROR REPORTS
  jun_sn_errors #(
      .rsp_flit_t(rsp_flit_t),
      .dat_flit_t(dat_flit_t)
  ) u_errors (
      .clk           (clk),
      .rst_n         (rst_n),
      .rsp_valid     (rsp_valid_q),
      .rsp           (rsp_q),
      .rsp_take      (rsp_take),
      .rsp_named     (rsp_named),
      .rsp_live      (rsp_live),
      .rsp_bad_kind  (rsp_notice && !rsp_kind_ok),
      .rsp_comp      (rsp_comp),
      .rsp_line      (info_q[rsp_slot].line),
      .rsp_requester (info_q[rsp_slot].direct ? info_q[rsp_slot].return_nid : rsp_q.src_id),
      .dat_valid     (dat_valid_q),
      .dat           (dat_q),
      .dat_take      (dat_take),
      .dat_named     (dat_named),
      .dat_live      (dat_live),
      .dat_line      (info_q[dat_slot].line),
      .failure_valid (failure_valid),
      .failure_report(failure_report),
      .error_valid   (error_valid),
      .error_report  (error_report)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  if (Slots > SlotSpace || Slots < 2) begin : gen_slots_check
    $error("jun_sn: sn_slots %0d outside 2 to %0d", Slots, SlotSpace);
  end

  sent_only_busy :
  assert property (send_take_valid |-> busy_slot[send_take_slot])
  else $error("jun_sn: write data of slot %0d started while the slot is idle", send_take_slot);

  dat_hit_is_take :
  assert property ($countones(dat_hits) == int'(dat_take) && (!dat_take || dat_hits[dat_slot]))
  else $error("jun_sn: read beat of slot %0d matched %b", dat_slot, dat_hits);


  write_after_ready :
  assert property (dbuf_write_valid |-> $past(dbuf_write_ready, 2))
  else $error("jun_sn: data buffer write from a beat popped while the buffer was not ready");

  free_count_bounded :
  assert property (free_slots <= FreeWidth'(Slots))
  else $error("jun_sn: %0d free slots", free_slots);





  // verilator lint_on SYNCASYNCNET
`endif

endmodule
