// Formal harness of jun_sn with two request slots and a free-running subordinate.
module fv_sn (
    input logic clk,
    input logic rst_n,

    // Free stimulus, made legal below
    input logic                                  req_offer,
    input logic [                           2:0] req_kind,
    input logic                                  req_dwt_offer,
    input logic                                  req_direct_offer,
    input logic [                           1:0] req_owner_pick,
    input logic [                           1:0] req_line_pick,
    input logic                                  evict_offer,
    input logic                                  evict_index_pick,
    input logic [                           1:0] evict_line_pick,
    input logic                                  evict_reissue_offer,
    input logic                                  release_offer,
    input logic [                           1:0] release_pick,
    input logic                                  rsp_offer,
    input logic [                           2:0] rsp_kind,
    input logic [     jun_pkg::TXN_ID_W-1:0]     rsp_txn_id,
    input logic [                           2:0] rsp_resp,
    input jun_pkg::resp_err_e                    rsp_resp_err,
    input logic [                           1:0] rsp_dbid,
    input logic                                  rsp_data_fault,
    input logic                                  dat_offer,
    input logic                                  dat_is_read_data,
    input logic [     jun_pkg::TXN_ID_W-1:0]     dat_txn_id,
    input logic                                  dat_beat,
    input jun_pkg::resp_err_e                    dat_resp_err,
    input logic                                  txreq_credit_offer,
    input logic                                  txdat_credit_offer,
    input logic                                  dbuf_read_ready,
    input logic                                  dbuf_write_ready,
    input logic                                  error_poison,
    input logic [                           1:0] wait_abort,
    input logic                                  put_back_done_offer,
    input logic [                           1:0] credit_wait_offer
);

  import jun_pkg::*;
  import fv_cfg_pkg::*;

  localparam jun_cfg_t SnSlotsCfg = fv_cfg_sn(2, 2);

  localparam int unsigned SLOTS = SnSlotsCfg.sn_slots;
  localparam int unsigned TX_CREDITS = 2;  // credits the subordinate gives each TX link
  localparam int unsigned COUNT_W = 4;

  // RESET
  logic reset_done_q;

  fv_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_done(reset_done_q)
  );

  // REQUESTS
  // The flow sequencer holds a request until it is taken. Owners are tracker entries 0 to 2 and
  // SF victim line 64. Only DWT writes, direct reads and the persist CMOs name the requester.
  localparam req_opcode_e KIND_OPCODE[8] = '{
      READ_NO_SNP,
      WRITE_NO_SNP_FULL,
      WRITE_NO_SNP_PTL,
      WRITE_NO_SNP_ZERO,
      CLEAN_SHARED,
      WRITE_NO_SNP_FULL_CLEAN_SH,
      CLEAN_SHARED_PERSIST_SEP,
      WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP
  };

  logic    req_valid;
  logic    req_ready;
  sn_req_t req;
  sn_req_t req_offered;
  logic    req_held_q;
  sn_req_t req_q;
  logic    [TXN_ID_W-1:0] req_txn_id;

  always_comb begin
    req_offered = '0;
    req_offered.opcode = KIND_OPCODE[req_kind];
    req_offered.do_dwt = req_dwt_offer && req_kind inside {3'd1, 3'd2, 3'd5, 3'd7};
    req_offered.direct = req_offered.do_dwt || (req_kind == 3'd0 && req_direct_offer)
        || req_kind inside {3'd6, 3'd7};
    req_offered.owner = req_owner_pick == 2'd3 ? DBUF_LINE_W'(DBUF_SF_VICTIM_BASE)
                                               : DBUF_LINE_W'(req_owner_pick);
    req_offered.addr = ADDR_W'({req_line_pick, LINE_OFFSET_W'(0)});
    req_offered.size = SIZE_W'(LINE_OFFSET_W);
  end

  assign req_valid = req_offer;
  assign req = req_offered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_held_q <= 1'b0;
      req_q      <= '0;
    end else begin
      req_held_q <= req_valid && !req_ready;
      req_q      <= req;
    end
  end

  always_comb begin
    if (reset_done_q && req_held_q) assume (req_offer && req_offered == req_q);
  end

  // EVICTION WRITE-BACKS
  // An eviction entry sends one write at a time and waits for its completion.
  logic                             evict_write_valid;
  logic                             evict_write_ready;
  logic [$clog2(EVICT_MAX)-1:0]     evict_write_index;
  logic [LINE_ADDR_W-1:0]           evict_write_line;
  logic                             evict_write_reissue;
  logic                             evict_held_q;
  logic                             evict_index_q;
  logic [1:0]                       evict_line_q;
  logic                             evict_reissue_q;
  logic [1:0]                       evict_out_q;
  logic                             evict_done_valid;
  logic [$clog2(EVICT_MAX)-1:0]     evict_done_index;
  logic                             evict_done_error;
  err_report_t                      evict_done_report;

  assign evict_write_valid = evict_offer && (evict_held_q || !evict_out_q[evict_index_pick]);
  assign evict_write_index = $bits(evict_write_index)'(evict_index_pick);
  assign evict_write_line = LINE_ADDR_W'(evict_line_pick);
  assign evict_write_reissue = evict_reissue_offer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_held_q    <= 1'b0;
      evict_index_q   <= 1'b0;
      evict_line_q    <= '0;
      evict_reissue_q <= 1'b0;
      evict_out_q     <= '0;
    end else begin
      evict_held_q    <= evict_write_valid && !evict_write_ready;
      evict_index_q   <= evict_index_pick;
      evict_line_q    <= evict_line_pick;
      evict_reissue_q <= evict_reissue_offer;
      for (int k = 0; k < 2; k++) begin
        if (evict_write_valid && evict_write_ready && evict_write_index == 3'(k)) begin
          evict_out_q[k] <= 1'b1;
        end else if (evict_done_valid && evict_done_index == 3'(k)) begin
          evict_out_q[k] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (reset_done_q && evict_held_q) begin
      assume (evict_offer && evict_index_pick == evict_index_q && evict_line_pick == evict_line_q
              && evict_reissue_offer == evict_reissue_q);
    end
  end

  // SUBORDINATE
  // It sends any message with a credit, and returns up to two credits on each TX link.
  logic                   rsp_flit_valid;
  rsp_flit_t              rsp_flit;
  logic                   rsp_credit_return;
  logic                   dat_flit_valid;
  dat_flit_t              dat_flit;
  logic                   dat_credit_return;
  logic [COUNT_W-1:0]     rsp_credits_q;
  logic [COUNT_W-1:0]     dat_credits_q;
  logic                   txreq_flit_valid;
  req_flit_t              txreq_flit;
  logic                   txreq_credit_return;
  logic                   txdat_flit_valid;
  dat_flit_t              txdat_flit;
  logic                   txdat_credit_return;
  logic [COUNT_W-1:0]     txreq_given_q;
  logic [COUNT_W-1:0]     txdat_given_q;

  localparam rsp_opcode_e RSP_OPCODE[8] = '{
      COMP, COMP_DBID_RESP, DBID_RESP, COMP_CMO, SN_NOTICE, SN_NOTICE, RSP_LCRD_RETURN, COMP_ACK
  };

  always_comb begin
    rsp_flit = '0;
    rsp_flit.src_id = NODE_ID_W'(SnSlotsCfg.sn_node_id);
    rsp_flit.txn_id = rsp_txn_id;
    rsp_flit.opcode = RSP_OPCODE[rsp_kind];
    rsp_flit.resp = rsp_resp;
    rsp_flit.resp_err = rsp_resp_err;
    rsp_flit.dbid = DBID_W'(rsp_dbid);
    rsp_flit.data_fault = rsp_data_fault;
    dat_flit = '0;
    dat_flit.src_id = NODE_ID_W'(SnSlotsCfg.sn_node_id);
    dat_flit.txn_id = dat_txn_id;
    dat_flit.opcode = dat_is_read_data ? COMP_DATA : NON_COPY_BACK_WR_DATA;
    dat_flit.beat = dat_beat;
    dat_flit.resp_err = dat_resp_err;
    dat_flit.byte_enable = '1;
  end

  assign rsp_flit_valid = rsp_offer && rsp_credits_q != '0;
  assign dat_flit_valid = dat_offer && dat_credits_q != '0;
  assign txreq_credit_return = txreq_credit_offer && txreq_given_q < COUNT_W'(TX_CREDITS);
  assign txdat_credit_return = txdat_credit_offer && txdat_given_q < COUNT_W'(TX_CREDITS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_credits_q <= '0;
      dat_credits_q <= '0;
      txreq_given_q <= '0;
      txdat_given_q <= '0;
    end else begin
      rsp_credits_q <= rsp_credits_q + COUNT_W'(rsp_credit_return) - COUNT_W'(rsp_flit_valid);
      dat_credits_q <= dat_credits_q + COUNT_W'(dat_credit_return) - COUNT_W'(dat_flit_valid);
      txreq_given_q <= txreq_given_q + COUNT_W'(txreq_credit_return) - COUNT_W'(txreq_flit_valid);
      txdat_given_q <= txdat_given_q + COUNT_W'(txdat_credit_return) - COUNT_W'(txdat_flit_valid);
    end
  end

  // DATA BUFFER
  // Write data is read with the fixed latency of two cycles.
  logic        dbuf_read_valid;
  logic [DBUF_LINE_W-1:0] dbuf_read_line;
  logic        dbuf_read_beat;
  logic [1:0]  dbuf_read_taken_q;
  logic        dbuf_write_valid;
  dbuf_write_t dbuf_write;
  dbuf_beat_t  dbuf_read_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dbuf_read_taken_q <= '0;
    else dbuf_read_taken_q <= {dbuf_read_taken_q[0], dbuf_read_valid && dbuf_read_ready};
  end

  always_comb begin
    dbuf_read_data = '0;
    dbuf_read_data.byte_enable = '1;
  end

  // PUT-BACK
  logic                   put_back_valid;
  logic [DBUF_LINE_W-1:0] put_back_owner;
  logic [LINE_ADDR_W-1:0] put_back_line;
  err_report_t            put_back_report;
  logic                   put_back_done;

  assign put_back_done = put_back_done_offer && put_back_valid;

  // DUT
  logic                   event_valid;
  logic [DBUF_LINE_W-1:0] event_owner;
  logic                   event_comp;
  logic                   event_dbid;
  logic                   event_comp_cmo;
  logic                   event_dbid_notice;
  logic                   event_data_notice;
  logic                   event_persist_notice;
  resp_err_e              event_resp_err;
  logic                   event_data_fault;
  logic                   done_valid;
  logic [DBUF_LINE_W-1:0] done_owner;
  resp_err_e              done_resp_err;
  logic                   done_aborted;
  logic                   done_read_data;
  logic                   done_comp;
  logic                   done_comp_cmo;
  logic                   done_dbid_notice;
  logic                   done_data_notice;
  logic                   done_persist_notice;
  logic                   done_data_fault;
  logic                   done_put_back;
  logic                   retry_valid;
  logic [DBUF_LINE_W-1:0] retry_owner;
  resp_err_e              retry_resp_err;
  logic                   retry_aborted;
  logic [SLOTS-1:0]       wait_start;
  logic [SLOTS-1:0]       wait_stop;
  logic [SN_SLOT_W:0]     free_slots;
  logic [3:0]             error_valid;
  err_report_t [3:0]      error_report;
  logic                   owner_release_valid;
  logic [ENTRY_W-1:0]     owner_release_entry;

  assign owner_release_valid = release_offer;
  assign owner_release_entry = ENTRY_W'(release_pick);

  jun_sn #(
      .CFG(SnSlotsCfg)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .link_enable           (1'b1),
      .sn_txreq_flit_valid   (txreq_flit_valid),
      .sn_txreq_flit         (txreq_flit),
      .sn_txreq_credit_return(txreq_credit_return),
      .sn_txdat_flit_valid   (txdat_flit_valid),
      .sn_txdat_flit         (txdat_flit),
      .sn_txdat_credit_return(txdat_credit_return),
      .sn_rxrsp_flit_valid   (rsp_flit_valid),
      .sn_rxrsp_flit         (rsp_flit),
      .sn_rxrsp_credit_return(rsp_credit_return),
      .sn_rxdat_flit_valid   (dat_flit_valid),
      .sn_rxdat_flit         (dat_flit),
      .sn_rxdat_credit_return(dat_credit_return),
      .sn_error_poison       (error_poison),
      .req_valid             (req_valid),
      .req_ready             (req_ready),
      .req                   (req),
      .req_reissue           (1'b0),
      .req_txn_id            (req_txn_id),
      .owner_release_valid   (owner_release_valid),
      .owner_release_entry   (owner_release_entry),
      .evict_write_valid     (evict_write_valid),
      .evict_write_ready     (evict_write_ready),
      .evict_write_index     (evict_write_index),
      .evict_write_line      (evict_write_line),
      .evict_write_reissue   (evict_write_reissue),
      .evict_done_valid      (evict_done_valid),
      .evict_done_index      (evict_done_index),
      .evict_done_error      (evict_done_error),
      .evict_done_report     (evict_done_report),
      .dbuf_read_valid       (dbuf_read_valid),
      .dbuf_read_ready       (dbuf_read_ready),
      .dbuf_read_line        (dbuf_read_line),
      .dbuf_read_beat        (dbuf_read_beat),
      .dbuf_read_rsp_valid   (dbuf_read_taken_q[1]),
      .dbuf_read_data        (dbuf_read_data),
      .dbuf_write_valid      (dbuf_write_valid),
      .dbuf_write_ready      (dbuf_write_ready),
      .dbuf_write            (dbuf_write),
      .event_valid           (event_valid),
      .event_owner           (event_owner),
      .event_comp            (event_comp),
      .event_dbid            (event_dbid),
      .event_comp_cmo        (event_comp_cmo),
      .event_dbid_notice     (event_dbid_notice),
      .event_data_notice     (event_data_notice),
      .event_persist_notice  (event_persist_notice),
      .event_resp_err        (event_resp_err),
      .event_data_fault      (event_data_fault),
      .done_valid            (done_valid),
      .done_owner            (done_owner),
      .done_resp_err         (done_resp_err),
      .done_aborted          (done_aborted),
      .done_read_data        (done_read_data),
      .done_comp             (done_comp),
      .done_comp_cmo         (done_comp_cmo),
      .done_dbid_notice      (done_dbid_notice),
      .done_data_notice      (done_data_notice),
      .done_persist_notice   (done_persist_notice),
      .done_data_fault       (done_data_fault),
      .done_put_back         (done_put_back),
      .retry_valid           (retry_valid),
      .retry_owner           (retry_owner),
      .retry_resp_err        (retry_resp_err),
      .retry_aborted         (retry_aborted),
      .put_back_valid        (put_back_valid),
      .put_back_owner        (put_back_owner),
      .put_back_line         (put_back_line),
      .put_back_report       (put_back_report),
      .put_back_done         (put_back_done),
      .wait_start            (wait_start),
      .wait_stop             (wait_stop),
      .wait_abort            (wait_abort),
      .free_slots            (free_slots),
      .error_valid           (error_valid),
      .error_report          (error_report)
  );

  // SLOT CHECKER
  // The properties and the shadow they use are those the top-level tests bind into jun_sn.
  jun_tb_sn_slots #(
      .CFG(SnSlotsCfg)
  ) u_check (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_valid          (req_valid),
      .req_ready          (req_ready),
      .req                (req),
      .req_txn_id         (req_txn_id),
      .evict_write_ready  (evict_write_ready),
      .evict_write_index  (evict_write_index),
      .evict_write_line   (evict_write_line),
      .evict_write_reissue(evict_write_reissue),
      .open_valid         (u_dut.open_valid),
      .open_resend        (u_dut.open_resend),
      .open_slot          (u_dut.alloc_slot),
      .open_txn           (u_dut.u_issue.open_txn),
      .owner_release_valid(owner_release_valid),
      .owner_release_entry(owner_release_entry),
      .rsp_take           (u_dut.rsp_take),
      .rsp_slot           (u_dut.rsp_slot),
      .rsp                (u_dut.rsp_q),
      .dat_take           (u_dut.dat_take),
      .dat_slot           (u_dut.dat_slot),
      .dat                (u_dut.dat_q),
      .send_take_valid    (u_dut.send_take_valid),
      .send_take_slot     (u_dut.send_take_slot),
      .sent_hits          (u_dut.sent_hits),
      .abort_taken        (u_dut.abort_taken),
      .report_valid       (u_dut.report_valid),
      .report_slot        (u_dut.report_slot),
      .put_back_valid     (put_back_valid),
      .put_back_slot      (u_dut.put_back_slot_q),
      .put_back_owner     (put_back_owner),
      .put_back_line      (put_back_line),
      .put_back_done      (put_back_done),
      .slot_free          (u_dut.slot_free),
      .info               (u_dut.info_q),
      .free_slots         (free_slots),
      .done_valid         (done_valid),
      .done_owner         (done_owner),
      .done_aborted       (done_aborted),
      .done_put_back      (done_put_back),
      .retry_valid        (retry_valid),
      .retry_owner        (retry_owner),
      .evict_done_valid   (evict_done_valid),
      .evict_done_index   (evict_done_index),
      .dbuf_read_valid    (dbuf_read_valid),
      .dbuf_read_line     (dbuf_read_line),
      .dbuf_write_valid   (dbuf_write_valid),
      .dbuf_write         (dbuf_write)
  );

  // INDUCTION HELPERS
  // Each slot's state, generation, expectations and progress against the shadow, the put-back
  // request against the parked slot, and the write data sequencer against the attempts it
  // serves: a beat of a slot's current attempt is in flight only after its data started and
  // before its last beat left, and at most one last beat of it is in flight.
`ifdef FV_INDUCTION
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned BEAT_PLACES = OUT_DEPTH + 3;  // output queue, buffer read, message
  localparam logic [2:0] PHASE_FREE = 3'd0;  // shadow phases, as the checker numbers them
  localparam logic [2:0] PHASE_OUT = 3'd1;
  localparam logic [2:0] PHASE_HOLD = 3'd2;
  localparam logic [2:0] PHASE_RESEND = 3'd3;
  localparam logic [2:0] PHASE_PARK = 3'd4;

  logic [SLOTS-1:0] slot_released;
  logic [SLOTS-1:0] slot_held;  // direct read reported, owner not yet released
  logic [SLOTS-1:0] slot_sane;
  logic [SLOTS-1:0] flight_sane;
  logic             out_pointers_sane;
  logic             put_back_sane;
  logic             message_sane;
  logic       [BEAT_PLACES-1:0] beat_valid;
  sn_txn_id_t [BEAT_PLACES-1:0] beat_txn;
  logic       [BEAT_PLACES-1:0] beat_last;

  for (genvar s = 0; s < SLOTS; s++) begin : gen_peek
    assign slot_released[s] = u_dut.gen_slot[s].gen_held.u_slot.released_q;
    assign slot_held[s] = u_dut.gen_slot[s].gen_held.u_slot.state_q == 3'd3;
  end

  function automatic logic slot_txn(input sn_txn_id_t txn, input int s);
    return txn.slot == SN_SLOT_W'(s);
  endfunction

  always_comb begin
    logic [2:0] last_beats;
    logic [2:0] first_beats;
    logic       any_beat;
    logic       stale_beat;
    logic       first_issued;  // a first beat has left the message register
    logic       misordered;  // a first beat behind a last
    logic [1:0] place;
    out_pointers_sane = u_dut.u_txdat.u_out.count_q <= 3'(OUT_DEPTH)
        && u_dut.u_txdat.u_out.write_pointer_q
           == 2'(u_dut.u_txdat.u_out.read_pointer_q + u_dut.u_txdat.u_out.count_q)
        && u_dut.u_txdat.out_claimed <= 4'(OUT_DEPTH);
    for (int k = 0; k < OUT_DEPTH; k++) begin
      place = 2'(u_dut.u_txdat.u_out.read_pointer_q + 2'(k));
      if (3'(k) < u_dut.u_txdat.u_out.count_q
          && u_dut.u_txdat.u_out.storage[place].last
             != (u_dut.u_txdat.u_out.storage[place].flit.opcode != WRITE_DATA_CANCEL
                 && u_dut.u_txdat.u_out.storage[place].flit.beat)) begin
        out_pointers_sane = 1'b0;
      end
    end
    message_sane = !u_dut.u_txdat.message_valid_q || u_dut.u_txdat.message_q.cancel
        || u_dut.u_txdat.message_line_q == u_check.send_owner_q;
    put_back_sane = !u_dut.put_back_slot_valid_q || (int'(u_dut.put_back_slot_q) < SLOTS
        && u_check.phase_q[u_dut.put_back_slot_q[0]] == PHASE_PARK);
    for (int k = 0; k < OUT_DEPTH; k++) begin
      place = 2'(u_dut.u_txdat.u_out.read_pointer_q + 2'(k));
      beat_valid[k] = 3'(k) < u_dut.u_txdat.u_out.count_q
          && u_dut.u_txdat.u_out.storage[place].flit.opcode != WRITE_DATA_CANCEL;
      beat_txn[k] = u_dut.u_txdat.u_out.storage[place].txn;
      beat_last[k] = u_dut.u_txdat.u_out.storage[place].last;
    end
    for (int k = 0; k < 2; k++) begin
      beat_valid[OUT_DEPTH+k] = u_dut.u_txdat.flight_valid_q[1-k] && !u_dut.u_txdat.flight_q[1-k].cancel;
      beat_txn[OUT_DEPTH+k] = u_dut.u_txdat.flight_q[1-k].txn;
      beat_last[OUT_DEPTH+k] = u_dut.u_txdat.flight_q[1-k].beat;
    end
    beat_valid[BEAT_PLACES-1] = u_dut.u_txdat.message_valid_q && !u_dut.u_txdat.message_q.cancel;
    beat_txn[BEAT_PLACES-1] = u_dut.u_txdat.message_q.txn;
    beat_last[BEAT_PLACES-1] = u_dut.u_txdat.message_q.beat;
    for (int s = 0; s < SLOTS; s++) begin
      slot_sane[s] = u_dut.generation_q[s] == u_check.generation_q[s]
          && u_dut.slot_free[s] == (u_check.phase_q[s] == PHASE_FREE)
          && u_dut.slot_busy[s] == (u_check.phase_q[s] == PHASE_OUT && !u_check.finished[s])
          && u_dut.slot_done[s] == (u_check.phase_q[s] == PHASE_OUT && u_check.finished[s])
          && u_dut.slot_resend[s] == (u_check.phase_q[s] == PHASE_RESEND)
          && u_dut.slot_park[s] == (u_check.phase_q[s] == PHASE_PARK)
          && slot_held[s] == (u_check.phase_q[s] == PHASE_HOLD)
          && (u_check.phase_q[s] inside {PHASE_FREE, PHASE_RESEND}
              || u_dut.expect_q[s] == expect_of(u_dut.info_q[s].opcode, u_dut.info_q[s].do_dwt,
                                                u_dut.info_q[s].direct))
          && (!(u_check.phase_q[s] == PHASE_RESEND || u_check.again_q[s])
              || (u_dut.info_q[s].opcode inside {WRITE_NO_SNP_FULL, WRITE_NO_SNP_PTL}
                  && !u_dut.info_q[s].do_dwt && !u_dut.info_q[s].direct))
          && (u_check.phase_q[s] == PHASE_FREE
              || ($bits(expect_t)'(u_dut.expect_q[s]) == $bits(expect_t)'(u_check.wants_q[s])
                  && $bits(slot_got_t)'(u_dut.got_q[s]) == $bits(slot_got_t)'(u_check.seen_q[s])
                  && u_dut.resp_err_q[s] == u_check.worst_q[s]
                  && u_dut.aborted_q[s] == u_check.aborted_q[s]
                  && u_dut.parked_q[s] == u_check.parked_q[s]
                  && slot_released[s] == u_check.released_q[s]
                  && u_check.owner_q[s] < DBUF_LINE_W'(DBUF_EVICT_BASE + SnSlotsCfg.evict_depth)
                  && u_dut.info_q[s].reissue
                     == (u_check.again_q[s] || u_check.phase_q[s] == PHASE_RESEND)));

      // Beats of the slot's writes in the sequencer, oldest first: a write's first beat leaves
      // ahead of its last, and only one write of the slot is on its way
      last_beats = '0;
      first_beats = '0;
      any_beat = 1'b0;
      stale_beat = 1'b0;
      first_issued = 1'b0;
      misordered = 1'b0;
      for (int k = 0; k < BEAT_PLACES; k++) begin
        if (beat_valid[k] && beat_txn[k].slot == SN_SLOT_W'(s)) begin
          any_beat = 1'b1;
          stale_beat |= beat_txn[k].generation != u_check.generation_q[s];
          if (!beat_last[k] && last_beats != '0) misordered = 1'b1;
          if (!beat_last[k] && k != BEAT_PLACES - 1) first_issued = 1'b1;
          last_beats += 3'(beat_last[k]);
          first_beats += 3'(!beat_last[k]);
        end
      end
      flight_sane[s] = u_dut.u_txdat.in_flight_q[s] == any_beat && last_beats <= 3'd1
          && first_beats <= 3'd1 && (!first_issued || last_beats == 3'd1) && !misordered
          && (!u_check.seen_q[s].data_sent || u_check.seen_q[s].data_started)
          && (!u_check.seen_q[s].data_started
              || (u_check.wants_q[s].dbid && u_check.seen_q[s].dbid))
          && (!(u_check.phase_q[s] == PHASE_OUT && !u_check.finished[s]
                && u_check.seen_q[s].data_started)
              || (u_check.seen_q[s].data_sent ? !any_beat : (any_beat && !stale_beat)));
    end
  end

  // A Comp that came before the write's data waits in the slot until the data has left, and
  // its late event goes out at most a cycle later, because SN RXRSP is held meanwhile. The
  // beats of one message sit next to each other in the sequencer, first ahead of last, so the
  // beat after a write's last is never another last and two slots never hold a late event at
  // once.
  typedef struct packed {
    logic       valid;
    logic       beat;
    logic       cancel;
    sn_txn_id_t txn;
    logic [DBID_W-1:0] dbid;
  } place_t;

  localparam int unsigned PLACES = OUT_DEPTH + 3;

  place_t [PLACES-1:0] places;
  place_t              popped_q;  // last entry taken from the output queue
  logic                pairs_sane;
  logic [SLOTS-1:0]    late_sane;
  logic [SLOTS-1:0]    late_ready;
  logic [SLOTS-1:0]    late_old_q;  // late event held back a cycle

  function automatic logic same_message(input place_t first, input place_t second);
    return first.cancel == second.cancel && first.txn == second.txn && first.dbid == second.dbid;
  endfunction

  always_comb begin
    logic [1:0] place;
    place_t     previous;
    logic       any_place;
    for (int k = 0; k < OUT_DEPTH; k++) begin
      place = 2'(u_dut.u_txdat.u_out.read_pointer_q + 2'(k));
      places[k].valid = 3'(k) < u_dut.u_txdat.u_out.count_q;
      places[k].beat = u_dut.u_txdat.u_out.storage[place].flit.beat;
      places[k].cancel = u_dut.u_txdat.u_out.storage[place].flit.opcode == WRITE_DATA_CANCEL;
      places[k].txn = u_dut.u_txdat.u_out.storage[place].txn;
      places[k].dbid = u_dut.u_txdat.u_out.storage[place].flit.txn_id;
    end
    for (int k = 0; k < 2; k++) begin
      places[OUT_DEPTH+k].valid = u_dut.u_txdat.flight_valid_q[1-k];
      places[OUT_DEPTH+k].beat = u_dut.u_txdat.flight_q[1-k].beat;
      places[OUT_DEPTH+k].cancel = u_dut.u_txdat.flight_q[1-k].cancel;
      places[OUT_DEPTH+k].txn = u_dut.u_txdat.flight_q[1-k].txn;
      places[OUT_DEPTH+k].dbid = u_dut.u_txdat.flight_q[1-k].dbid;
    end
    places[PLACES-1].valid = u_dut.u_txdat.message_valid_q;
    places[PLACES-1].beat = u_dut.u_txdat.message_q.beat;
    places[PLACES-1].cancel = u_dut.u_txdat.message_q.cancel;
    places[PLACES-1].txn = u_dut.u_txdat.message_q.txn;
    places[PLACES-1].dbid = u_dut.u_txdat.message_q.dbid;
    pairs_sane = 1'b1;
    any_place = 1'b0;
    previous = popped_q;
    for (int k = 0; k < PLACES; k++) begin
      if (places[k].valid) begin
        any_place = 1'b1;
        if (places[k].beat && !(previous.valid && !previous.beat && same_message(previous, places[k]))) begin
          pairs_sane = 1'b0;
        end
        if (!places[k].beat && previous.valid && !previous.beat) pairs_sane = 1'b0;
        previous = places[k];
      end
    end
    // The message register holds a message until its last beat issues
    if ((any_place || popped_q.valid) && !previous.beat && !places[PLACES-1].valid) begin
      pairs_sane = 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      late_ready[s] = u_dut.comp_owed_q[s] && u_dut.got_q[s].data_sent;
      late_sane[s] = (!u_dut.comp_owed_q[s]
                      || (u_check.phase_q[s] == PHASE_OUT && u_check.seen_q[s].comp
                          && u_check.wants_q[s].dbid && !u_check.aborted_q[s]))
          && (!late_ready[s] || late_old_q[s]
              || (popped_q.valid && popped_q.beat && !popped_q.cancel
                  && popped_q.txn.slot == SN_SLOT_W'(s)))
          && (!(late_ready[s] && late_old_q[s])
              || (!u_dut.rsp_valid_q && u_dut.late_emit && u_dut.late_slot == SN_SLOT_W'(s)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q <= '0;
    end else if (u_dut.u_txdat.u_out.pop) begin
      popped_q <= places[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) late_old_q <= '0;
    else late_old_q <= late_ready & ~(u_dut.late_emit ? (SLOTS'(1) << u_dut.late_slot) : '0);
  end

  always_comb begin
    if (reset_done_q && rst_n) begin
`ifdef JUN_FV_BOUND
      h_late : assert (&late_sane && $countones(late_ready) <= 1);
      h_pairs : assert (pairs_sane);
`endif
      h_slots : assert (&slot_sane);
      h_flight : assert (&flight_sane);
      h_out_pointers : assert (out_pointers_sane);
      h_message : assert (message_sane);
      h_put_back : assert (put_back_sane);
    end
  end
`endif

`ifdef FV_RESEND
  // RESEND WAIT
  // The subordinate returns a TXREQ credit at the latest in the CREDIT-th cycle in which the
  // slice has held none, CREDIT chosen freely from 1 to 4 in the reset cycle. A write owed a
  // second attempt is then sent again within two credits, one for the other slot's write. New
  // requests wait while a write is owed, so the lower slot can go ahead of a higher one only
  // once, with its own first attempt.
  localparam logic [2:0] OUT_PHASE = 3'd1;  // shadow phases, as the checker numbers them
  localparam logic [2:0] RESEND_PHASE = 3'd3;

  logic [2:0] credit_limit_q;
  logic [2:0] dry_q;  // cycles the slice has held no TXREQ credit before this one
  logic [SLOTS-1:0][4:0] resend_time_q;
  logic [SLOTS-1:0] resending;
  logic [SLOTS-1:0] steal;  // may still send again ahead of a higher slot
  logic [4:0] resend_bound;

  always_ff @(posedge clk) begin
    if (!reset_done_q) credit_limit_q <= 3'(credit_wait_offer) + 1'b1;
  end

  for (genvar s = 0; s < SLOTS; s++) begin : gen_resending
    assign resending[s] = u_check.phase_q[s] == RESEND_PHASE;
    assign steal[s] = resending[s] || (u_check.phase_q[s] == OUT_PHASE && !u_check.again_q[s]
                                       && !u_check.parked_q[s]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dry_q         <= '0;
      resend_time_q <= '0;
    end else begin
      dry_q <= (txreq_given_q == '0 && !txreq_credit_return) ? dry_q + 1'b1 : '0;
      for (int s = 0; s < SLOTS; s++) begin
        resend_time_q[s] <= resending[s] ? resend_time_q[s] + 1'b1 : '0;
      end
    end
  end

  assign resend_bound = 5'(2) * (5'(credit_limit_q) + 5'd2);

  always_comb begin
    if (reset_done_q) begin
      m_credit : assume (txreq_given_q != '0 || txreq_credit_offer
                         || dry_q + 1'b1 < credit_limit_q);
    end
  end

  // Cycles to the next send with the credits held, and to the one after it
  logic [3:0] link_credits;
  logic       link_flit;
  logic [4:0] first_send;
  logic [4:0] second_send;

  assign link_credits = u_dut.u_issue.u_link.credits_q;
  assign link_flit = u_dut.u_issue.u_link.flit_valid;

  always_comb begin
    if (link_credits != '0) first_send = 5'd1;
    else if (link_flit) first_send = 5'(credit_limit_q) + 5'd2;
    else first_send = 5'(credit_limit_q) - 5'(dry_q) + 5'd1;
    second_send = first_send + ((link_credits > 4'd1) ? 5'd1 : 5'(credit_limit_q) + 5'd2);
  end

  always_comb begin
    if (reset_done_q && rst_n) begin
      h_credit : assert (credit_limit_q inside {[1 : 4]} && dry_q < credit_limit_q
                         && (txreq_given_q == '0 || dry_q == '0)
                         && 32'(txreq_given_q) == 32'(link_credits) + 32'(link_flit));
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : gen_resend
    always_comb begin
      if (reset_done_q && rst_n) begin
        if (resending[s]) begin
          h_resend : assert (resend_time_q[s] + ((s > 0 && steal[0]) ? second_send
                                                                       : first_send)
                             <= resend_bound);
        end
        a_resend_sent : assert (!resending[s] || resend_time_q[s] < resend_bound);
      end
    end
  end
`endif

  // REACH
  always_comb begin
    h_start : assert (reset_done_q || !rst_n);
`ifdef FV_COVER
    if (reset_done_q && rst_n) begin
      c_done : cover (done_valid);
      c_evict_done : cover (evict_done_valid);
      c_retry : cover (retry_valid);
      c_put_back : cover (put_back_done);
      c_parked_done : cover (done_valid && done_put_back);
      c_hold_freed : cover (u_check.phase_q[0] == 3'd2 && u_check.release_hit[0]);
      c_both_busy : cover (free_slots == '0);
      c_sent : cover (u_dut.sent_hits != '0);
    end
`endif
  end

endmodule
