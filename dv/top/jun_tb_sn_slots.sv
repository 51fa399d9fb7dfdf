// SN slot checker: a shadow of the slot table written from the specification, bound into jun_sn.
module jun_tb_sn_slots
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type rsp_flit_t = jun_pkg::rsp_flit_t,
    parameter type dat_flit_t = jun_pkg::dat_flit_t,
    parameter type sn_req_t = jun_pkg::sn_req_t,
    parameter type write_t = jun_pkg::dbuf_write_t,
    localparam int unsigned Slots = CFG.sn_slots,
    localparam int unsigned SlotSpace = 2 ** SN_SLOT_W,
    localparam int unsigned EvictIndexWidth = $clog2(EVICT_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Requests and their slot
    input logic                            req_valid,
    input logic                            req_ready,
    input sn_req_t                         req,
    input logic           [TXN_ID_W-1:0]   req_txn_id,
    input logic                            evict_write_ready,
    input logic           [EvictIndexWidth-1:0] evict_write_index,
    input logic           [LINE_ADDR_W-1:0] evict_write_line,
    input logic                            evict_write_reissue,
    input logic                            open_valid,
    input logic                            open_resend,
    input logic           [SN_SLOT_W-1:0]  open_slot,
    input logic           [TXN_ID_W-1:0]   open_txn,
    input logic                            owner_release_valid,
    input logic           [ENTRY_W-1:0]    owner_release_entry,

    // Messages taken, write data and aborts
    input logic                            rsp_take,
    input logic           [SN_SLOT_W-1:0]  rsp_slot,
    input rsp_flit_t                       rsp,
    input logic                            dat_take,
    input logic           [SN_SLOT_W-1:0]  dat_slot,
    input dat_flit_t                       dat,
    input logic                            send_take_valid,
    input logic           [SN_SLOT_W-1:0]  send_take_slot,
    input logic           [SlotSpace-1:0]  sent_hits,
    input logic           [SlotSpace-1:0]  abort_taken,

    // Reports, put-backs and the slot table
    input logic                            report_valid,
    input logic           [SN_SLOT_W-1:0]  report_slot,
    input logic                            put_back_valid,
    input logic           [SN_SLOT_W-1:0]  put_back_slot,
    input logic           [DBUF_LINE_W-1:0] put_back_owner,
    input logic           [LINE_ADDR_W-1:0] put_back_line,
    input logic                            put_back_done,
    input logic           [SlotSpace-1:0]  slot_free,
    input slot_info_t     [SlotSpace-1:0]  info,
    input logic           [SN_SLOT_W:0]    free_slots,

    // Outputs to the owners and the data buffer
    input logic                            done_valid,
    input logic           [DBUF_LINE_W-1:0] done_owner,
    input logic                            done_aborted,
    input logic                            done_put_back,
    input logic                            retry_valid,
    input logic           [DBUF_LINE_W-1:0] retry_owner,
    input logic                            evict_done_valid,
    input logic           [EvictIndexWidth-1:0] evict_done_index,
    input logic                            dbuf_read_valid,
    input logic           [DBUF_LINE_W-1:0] dbuf_read_line,
    input logic                            dbuf_write_valid,
    input write_t                          dbuf_write
);

  localparam int unsigned IndexWidth = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned WaitWidth = 8;
  localparam int unsigned ReportBound = Slots + 1;  // cycles a finished slot waits for its report

  // MESSAGES OF A REQUEST
  // What each request waits for, from the flows specification
  typedef struct packed {
    logic read_data;
    logic data_notice;
    logic dbid;
    logic dbid_notice;
    logic comp;
    logic comp_cmo;
    logic persist_notice;
  } wants_t;

  typedef struct packed {
    logic [1:0] beats;
    logic       data_notice;
    logic       dbid;
    logic       dbid_notice;
    logic       comp;
    logic       comp_cmo;
    logic       persist_notice;
    logic       data_started;
    logic       data_sent;
  } seen_t;

  function automatic wants_t wants_of(input req_opcode_e opcode, input logic dwt,
                                      input logic direct);
    wants_t wants;
    logic   combined;
    logic   writes;
    combined = opcode inside {WRITE_NO_SNP_PTL_CLEAN_INV, WRITE_NO_SNP_PTL_CLEAN_SH,
        WRITE_NO_SNP_FULL_CLEAN_INV, WRITE_NO_SNP_FULL_CLEAN_SH, WRITE_NO_SNP_PTL_CLEAN_INV_POPA,
        WRITE_NO_SNP_FULL_CLEAN_INV_POPA, WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
        WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP};
    writes = combined || opcode inside {WRITE_NO_SNP_FULL, WRITE_NO_SNP_PTL, WRITE_NO_SNP_DEF};
    wants = '0;
    wants.read_data = opcode == READ_NO_SNP && !direct;
    wants.data_notice = opcode == READ_NO_SNP && direct;
    wants.dbid = writes && !dwt;
    wants.dbid_notice = writes && dwt;
    wants.comp = opcode != READ_NO_SNP;
    wants.comp_cmo = combined;
    wants.persist_notice = opcode inside {CLEAN_SHARED_PERSIST_SEP,
        WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP, WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP};
    return wants;
  endfunction

  function automatic logic finished_of(input wants_t wants, input seen_t seen);
    return (!wants.read_data || seen.beats == 2'b11) && (!wants.data_notice || seen.data_notice)
        && (!wants.dbid || (seen.dbid && seen.data_sent))
        && (!wants.dbid_notice || seen.dbid_notice) && (!wants.comp || seen.comp)
        && (!wants.comp_cmo || seen.comp_cmo) && (!wants.persist_notice || seen.persist_notice);
  endfunction

  function automatic logic [SN_GEN_W-1:0] generation_after(input logic [SN_GEN_W-1:0] generation);
    return (generation == '1) ? SN_GEN_W'(SN_GEN_FIRST) : generation + 1'b1;
  endfunction

  function automatic logic in_build(input logic [SN_SLOT_W-1:0] slot);
    return int'(slot) < Slots;
  endfunction

  function automatic logic [IndexWidth-1:0] index_of(input logic [SN_SLOT_W-1:0] slot);
    return IndexWidth'(slot);
  endfunction

  // SHADOW SLOTS
  // A slot is taken by a new request, keeps its owner and line, takes each message it waits
  // for once, and finishes when all have come, its wait is aborted or its line is put back.
  // Its report then frees it, sends a failed write of Home's data again from the same slot,
  // parks a second failure until its put-back, or holds a direct read until the owner's
  // release. The generation moves on at every free and every second attempt.
  typedef enum logic [2:0] {
    SHADOW_FREE,
    SHADOW_OUT,
    SHADOW_HOLD,
    SHADOW_RESEND,
    SHADOW_PARK
  } shadow_e;

  typedef enum logic [1:0] {
    OUTCOME_NONE,
    OUTCOME_DONE,
    OUTCOME_EVICT,
    OUTCOME_RETRY
  } outcome_e;

  shadow_e   [Slots-1:0]                  phase_q;
  logic      [Slots-1:0][DBUF_LINE_W-1:0] owner_q;
  logic      [Slots-1:0][LINE_ADDR_W-1:0] line_q;
  logic      [Slots-1:0][   SN_GEN_W-1:0] generation_q;
  wants_t    [Slots-1:0]                  wants_q;
  seen_t     [Slots-1:0]                  seen_q;
  resp_err_e [Slots-1:0]                  worst_q;
  logic      [Slots-1:0]                  aborted_q;
  logic      [Slots-1:0]                  again_q;  // second attempt
  logic      [Slots-1:0]                  released_q;
  logic      [Slots-1:0]                  parked_q;
  logic      [Slots-1:0][  WaitWidth-1:0] finished_wait_q;
  logic      [Slots-1:0]                  finished;
  logic      [Slots-1:0]                  failed_home;
  logic      [Slots-1:0]                  release_hit;

  // Kinds of the response taken
  sn_txn_id_t rsp_txn;
  sn_txn_id_t dat_txn;
  sn_txn_id_t open_id;
  logic       rsp_is_comp;
  logic       rsp_is_dbid;
  logic       rsp_is_cmo;
  logic       rsp_is_dbid_notice;
  logic       rsp_is_data_notice;
  logic       rsp_is_persist_notice;

  assign rsp_txn = sn_txn_id_t'(rsp.txn_id);
  assign dat_txn = sn_txn_id_t'(dat.txn_id);
  assign open_id = sn_txn_id_t'(open_txn);
  assign rsp_is_comp = rsp.opcode inside {COMP, COMP_DBID_RESP};
  assign rsp_is_dbid = rsp.opcode inside {DBID_RESP, COMP_DBID_RESP};
  assign rsp_is_cmo = rsp.opcode == COMP_CMO;
  assign rsp_is_dbid_notice = rsp.opcode == SN_NOTICE && rsp.resp == 3'(NOTICE_DBID_RESP);
  assign rsp_is_data_notice = rsp.opcode == SN_NOTICE && rsp.resp == 3'(NOTICE_COMP_DATA);
  assign rsp_is_persist_notice = rsp.opcode == SN_NOTICE && rsp.resp == 3'(NOTICE_PERSIST);

  // The request taken with a new slot
  logic                   open_new;
  logic                   open_again;
  wants_t                 open_wants;
  logic [DBUF_LINE_W-1:0] open_owner;
  logic [LINE_ADDR_W-1:0] open_line;

  assign open_new   = open_valid && !open_resend;
  assign open_again = open_valid && open_resend;

  always_comb begin
    if (evict_write_ready) begin
      open_wants = wants_of(WRITE_NO_SNP_FULL, 1'b0, 1'b0);
      open_owner = DBUF_LINE_W'(DBUF_EVICT_BASE) + DBUF_LINE_W'(evict_write_index);
      open_line  = evict_write_line;
    end else begin
      open_wants = wants_of(req.opcode, req.do_dwt, req.direct);
      open_owner = req.owner;
      open_line  = req.addr[ADDR_W-1:LINE_OFFSET_W];
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      finished[s] = aborted_q[s] || parked_q[s] || finished_of(wants_q[s], seen_q[s]);
      failed_home[s] = (aborted_q[s] || worst_q[s] inside {RESP_ERR_DERR, RESP_ERR_NDERR})
          && wants_q[s].dbid && owner_q[s] < DBUF_LINE_W'(DBUF_EVICT_BASE);
      release_hit[s] = owner_release_valid && wants_q[s].data_notice
          && owner_q[s] == DBUF_LINE_W'(owner_release_entry);
    end
  end

  // Outcome of the report of this cycle, checked on the outputs a cycle later
  outcome_e               outcome;
  outcome_e               outcome_q;
  logic [DBUF_LINE_W-1:0] outcome_owner_q;
  logic                   outcome_aborted_q;
  logic                   outcome_parked_q;

  always_comb begin
    outcome = OUTCOME_NONE;
    if (report_valid && in_build(report_slot)) begin
      if (failed_home[index_of(report_slot)] && !parked_q[index_of(report_slot)]) begin
        outcome = again_q[index_of(report_slot)] ? OUTCOME_NONE : OUTCOME_RETRY;
      end else if (owner_q[index_of(report_slot)] >= DBUF_LINE_W'(DBUF_EVICT_BASE)) begin
        outcome = OUTCOME_EVICT;
      end else begin
        outcome = OUTCOME_DONE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q           <= '{default: SHADOW_FREE};
      owner_q           <= '0;
      line_q            <= '0;
      generation_q      <= '{default: SN_GEN_W'(SN_GEN_FIRST)};
      wants_q           <= '0;
      seen_q            <= '0;
      worst_q           <= '{default: RESP_ERR_OK};
      aborted_q         <= '0;
      again_q           <= '0;
      released_q        <= '0;
      parked_q          <= '0;
      finished_wait_q   <= '0;
      outcome_q         <= OUTCOME_NONE;
      outcome_owner_q   <= '0;
      outcome_aborted_q <= 1'b0;
      outcome_parked_q  <= 1'b0;
    end else begin
      outcome_q <= outcome;
      if (report_valid && in_build(report_slot)) begin
        outcome_owner_q   <= owner_q[index_of(report_slot)];
        outcome_aborted_q <= aborted_q[index_of(report_slot)];
        outcome_parked_q  <= parked_q[index_of(report_slot)];
      end
      for (int s = 0; s < Slots; s++) begin
        if (phase_q[s] == SHADOW_OUT && finished[s]
            && !(report_valid && report_slot == SN_SLOT_W'(s))) begin
          finished_wait_q[s] <= finished_wait_q[s] + WaitWidth'(finished_wait_q[s] != '1);
        end else begin
          finished_wait_q[s] <= '0;
        end

        // Messages and write data of the attempt
        if (rsp_take && rsp_slot == SN_SLOT_W'(s)) begin
          seen_q[s].comp           <= seen_q[s].comp || rsp_is_comp;
          seen_q[s].dbid           <= seen_q[s].dbid || (rsp_is_dbid && wants_q[s].dbid);
          seen_q[s].comp_cmo       <= seen_q[s].comp_cmo || rsp_is_cmo;
          seen_q[s].dbid_notice    <= seen_q[s].dbid_notice || rsp_is_dbid_notice;
          seen_q[s].data_notice    <= seen_q[s].data_notice || rsp_is_data_notice;
          seen_q[s].persist_notice <= seen_q[s].persist_notice || rsp_is_persist_notice;
          if (rsp.resp_err > worst_q[s]) worst_q[s] <= rsp.resp_err;
        end
        if (dat_take && dat_slot == SN_SLOT_W'(s)) begin
          seen_q[s].beats[dat.beat] <= 1'b1;
          if (dat.resp_err > worst_q[s]) worst_q[s] <= dat.resp_err;
        end
        if (send_take_valid && send_take_slot == SN_SLOT_W'(s)) seen_q[s].data_started <= 1'b1;
        if (sent_hits[s]) seen_q[s].data_sent <= 1'b1;
        if (abort_taken[s]) aborted_q[s] <= 1'b1;

        // Owner release, which ends the hold of a direct read
        if (release_hit[s] && phase_q[s] != SHADOW_FREE) released_q[s] <= 1'b1;
        if (phase_q[s] == SHADOW_HOLD && release_hit[s]) begin
          phase_q[s]      <= SHADOW_FREE;
          generation_q[s] <= generation_after(generation_q[s]);
        end

        // Report
        if (report_valid && report_slot == SN_SLOT_W'(s) && phase_q[s] == SHADOW_OUT) begin
          if (failed_home[s] && !parked_q[s] && !again_q[s]) begin
            phase_q[s]      <= SHADOW_RESEND;
            generation_q[s] <= generation_after(generation_q[s]);
          end else if (failed_home[s] && !parked_q[s]) begin
            phase_q[s] <= SHADOW_PARK;
          end else if (wants_q[s].data_notice && !(released_q[s] || release_hit[s])) begin
            phase_q[s] <= SHADOW_HOLD;
          end else begin
            phase_q[s]      <= SHADOW_FREE;
            generation_q[s] <= generation_after(generation_q[s]);
          end
        end

        // Put-back of a parked line
        if (put_back_done && put_back_slot == SN_SLOT_W'(s) && phase_q[s] == SHADOW_PARK) begin
          phase_q[s]  <= SHADOW_OUT;
          parked_q[s] <= 1'b1;
        end

        // Second attempt, the plain write from the same owner and line
        if (open_again && open_slot == SN_SLOT_W'(s)) begin
          phase_q[s]    <= SHADOW_OUT;
          wants_q[s]    <= wants_of(WRITE_NO_SNP_FULL, 1'b0, 1'b0);
          seen_q[s]     <= '0;
          worst_q[s]    <= RESP_ERR_OK;
          aborted_q[s]  <= 1'b0;
          again_q[s]    <= 1'b1;
          released_q[s] <= 1'b0;
          parked_q[s]   <= 1'b0;
        end

        // New request
        if (open_new && open_slot == SN_SLOT_W'(s)) begin
          phase_q[s]    <= SHADOW_OUT;
          owner_q[s]    <= open_owner;
          line_q[s]     <= open_line;
          wants_q[s]    <= open_wants;
          seen_q[s]     <= '0;
          worst_q[s]    <= RESP_ERR_OK;
          aborted_q[s]  <= 1'b0;
          again_q[s]    <= evict_write_ready && evict_write_reissue;
          released_q[s] <= 1'b0;
          parked_q[s]   <= 1'b0;
        end
      end
    end
  end

  // Free count a cycle late, as the unit registers it
  logic [SN_SLOT_W:0] shadow_free;
  logic [SN_SLOT_W:0] shadow_free_q;

  always_comb begin
    shadow_free = '0;
    for (int s = 0; s < Slots; s++) shadow_free += (SN_SLOT_W + 1)'(phase_q[s] == SHADOW_FREE);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_free_q <= (SN_SLOT_W + 1)'(Slots);
    else shadow_free_q <= shadow_free;
  end

  // Buffer lines of the write data in progress and of the read data taken
  logic [DBUF_LINE_W-1:0] send_owner_q;
  logic                   fill_pending_q;
  logic [DBUF_LINE_W-1:0] fill_owner_q;
  logic                   fill_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_owner_q   <= '0;
      fill_pending_q <= 1'b0;
      fill_owner_q   <= '0;
      fill_beat_q    <= 1'b0;
    end else begin
      if (send_take_valid && in_build(send_take_slot)) begin
        send_owner_q <= owner_q[index_of(send_take_slot)];
      end
      fill_pending_q <= dat_take;
      if (dat_take && in_build(dat_slot)) begin
        fill_owner_q <= owner_q[index_of(dat_slot)];
        fill_beat_q  <= dat.beat;
      end
    end
  end

  // PROPERTIES
  // Each is one expression, checked every cycle out of reset.
  logic             p_open_free;        // a new request takes a free slot, on its generation
  logic             p_open_lowest;      // the lowest free one
  logic             p_txn_id_given;     // the flow sequencer gets that slot's TxnID
  logic             p_again_owed;       // only a slot owing a second attempt sends again
  logic [Slots-1:0] p_slot_free;        // free exactly while the shadow is
  logic [Slots-1:0] p_slot_owner;       // a held slot keeps its owner and line
  logic             p_free_count;
  logic             p_rsp_live;         // a response is taken only by a slot waiting for it
  logic             p_beat_live;
  logic             p_send_once;        // write data starts once an attempt, after the DBID
  logic [Slots-1:0] p_sent_once;
  logic [Slots-1:0] p_abort_live;
  logic             p_read_own_line;    // write data is read from the owner's line
  logic             p_fill_own_line;    // read data is written to it
  logic             p_report_finished;  // a report is of a finished slot
  logic             p_report_outcome;   // to its owner, with the outcome the specification gives
  logic             p_put_back_parked;  // a parked line is offered with its owner and line
  logic [Slots-1:0] p_report_bound;

  logic [IndexWidth-1:0] open_index;
  logic [IndexWidth-1:0] rsp_index;
  logic [IndexWidth-1:0] dat_index;
  logic [IndexWidth-1:0] send_index;
  logic [IndexWidth-1:0] report_index;
  logic [IndexWidth-1:0] put_back_index;

  assign open_index     = index_of(open_slot);
  assign rsp_index      = index_of(rsp_slot);
  assign dat_index      = index_of(dat_slot);
  assign send_index     = index_of(send_take_slot);
  assign report_index   = index_of(report_slot);
  assign put_back_index = index_of(put_back_slot);

  always_comb begin
    p_open_free = !open_new || (in_build(open_slot) && phase_q[open_index] == SHADOW_FREE
                                && open_id.generation == generation_q[open_index]);
    p_open_lowest = 1'b1;
    for (int s = 0; s < Slots; s++) begin
      if (open_new && SN_SLOT_W'(s) < open_slot && phase_q[s] == SHADOW_FREE) p_open_lowest = 1'b0;
    end
    p_txn_id_given = !(req_valid && req_ready) || (in_build(open_slot)
        && req_txn_id == {generation_q[open_index], open_slot});
    p_again_owed = !open_again
        || (in_build(open_slot) && phase_q[open_index] == SHADOW_RESEND
            && open_id.generation == generation_q[open_index]);

    for (int s = 0; s < Slots; s++) begin
      p_slot_free[s] = slot_free[s] == (phase_q[s] == SHADOW_FREE);
      p_slot_owner[s] = phase_q[s] == SHADOW_FREE
          || (info[s].owner == owner_q[s] && info[s].line == line_q[s]);
      p_sent_once[s] = !sent_hits[s]
          || (phase_q[s] == SHADOW_OUT && seen_q[s].data_started && !seen_q[s].data_sent);
      p_abort_live[s] = !abort_taken[s] || (phase_q[s] == SHADOW_OUT && !finished[s]);
      p_report_bound[s] = finished_wait_q[s] <= WaitWidth'(ReportBound);
    end
    p_free_count = free_slots == shadow_free_q;

    p_rsp_live = !rsp_take || (in_build(rsp_slot) && phase_q[rsp_index] == SHADOW_OUT
        && !finished[rsp_index] && rsp_txn.generation == generation_q[rsp_index]
        && (!rsp_is_comp || (wants_q[rsp_index].comp && !seen_q[rsp_index].comp))
        && (!rsp_is_dbid || (wants_q[rsp_index].dbid && !seen_q[rsp_index].dbid)
            || (rsp_is_comp && !wants_q[rsp_index].dbid))
        && (!rsp_is_cmo || (wants_q[rsp_index].comp_cmo && !seen_q[rsp_index].comp_cmo))
        && (!rsp_is_dbid_notice
            || (wants_q[rsp_index].dbid_notice && !seen_q[rsp_index].dbid_notice))
        && (!rsp_is_data_notice
            || (wants_q[rsp_index].data_notice && !seen_q[rsp_index].data_notice))
        && (!rsp_is_persist_notice
            || (wants_q[rsp_index].persist_notice && !seen_q[rsp_index].persist_notice))
        && (rsp_is_comp || rsp_is_dbid || rsp_is_cmo || rsp_is_dbid_notice
            || rsp_is_data_notice || rsp_is_persist_notice));
    p_beat_live = !dat_take || (in_build(dat_slot) && phase_q[dat_index] == SHADOW_OUT
        && !finished[dat_index] && dat_txn.generation == generation_q[dat_index]
        && wants_q[dat_index].read_data && !seen_q[dat_index].beats[dat.beat]);

    p_send_once = !send_take_valid || (in_build(send_take_slot)
        && phase_q[send_index] == SHADOW_OUT && !finished[send_index]
        && wants_q[send_index].dbid && seen_q[send_index].dbid
        && !seen_q[send_index].data_started);
    p_read_own_line = !dbuf_read_valid || dbuf_read_line == send_owner_q;
    p_fill_own_line = !dbuf_write_valid || (fill_pending_q && dbuf_write.line == fill_owner_q
                                            && dbuf_write.beat == fill_beat_q);

    p_report_finished = !report_valid || (in_build(report_slot)
        && phase_q[report_index] == SHADOW_OUT && finished[report_index]);
    p_report_outcome = retry_valid == (outcome_q == OUTCOME_RETRY)
        && done_valid == (outcome_q == OUTCOME_DONE)
        && evict_done_valid == (outcome_q == OUTCOME_EVICT)
        && (!retry_valid || retry_owner == outcome_owner_q)
        && (!done_valid || (done_owner == outcome_owner_q && done_aborted == outcome_aborted_q
                            && done_put_back == outcome_parked_q))
        && (!evict_done_valid
            || DBUF_LINE_W'(evict_done_index) + DBUF_LINE_W'(DBUF_EVICT_BASE) == outcome_owner_q);
    p_put_back_parked = !put_back_valid || (in_build(put_back_slot)
        && phase_q[put_back_index] == SHADOW_PARK && put_back_owner == owner_q[put_back_index]
        && put_back_line == line_q[put_back_index]);
  end

  // ASSERTIONS
`ifdef JUN_FV_IMMEDIATE
  // The formal tools take immediate assertions
  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) reset_done_q <= 1'b1;

  always_comb begin
    if (reset_done_q && rst_n) begin
      a_open_free : assert (p_open_free);
      a_open_lowest : assert (p_open_lowest);
      a_txn_id_given : assert (p_txn_id_given);
      a_again_owed : assert (p_again_owed);
      a_slot_free : assert (&p_slot_free);
      a_slot_owner : assert (&p_slot_owner);
      a_free_count : assert (p_free_count);
      a_rsp_live : assert (p_rsp_live);
      a_beat_live : assert (p_beat_live);
      a_send_once : assert (p_send_once);
      a_sent_once : assert (&p_sent_once);
      a_abort_live : assert (&p_abort_live);
      a_read_own_line : assert (p_read_own_line);
      a_fill_own_line : assert (p_fill_own_line);
      a_report_finished : assert (p_report_finished);
      a_report_outcome : assert (p_report_outcome);
      a_put_back_parked : assert (p_put_back_parked);
`ifdef JUN_FV_BOUND
      a_report_bound : assert (&p_report_bound);
`endif
    end
  end
`else
  // RUN SUMMARY
  int unsigned opened;
  int unsigned reported;
  int unsigned longest_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened       <= 0;
      reported     <= 0;
      longest_wait <= 0;
    end else begin
      opened   <= opened + int'(open_valid);
      reported <= reported + int'(report_valid);
      for (int s = 0; s < Slots; s++) begin
        if (int'(finished_wait_q[s]) > longest_wait) longest_wait <= int'(finished_wait_q[s]);
      end
    end
  end

  final
    $display("sn slots: %0d requests opened, %0d reports, longest report wait %0d cycles against a bound of %0d",
             opened, reported, longest_wait, ReportBound);

  // Assertion failures alone do not fail a run in every simulator, so each one is also
  // counted into the test's error total.
  default clocking @(posedge clk);
  endclocking
  default disable iff (rst_n !== 1'b1);

  `define JUN_SN_SLOT_CHECK(NAME, EXPR) \
    NAME : assert property (EXPR) \
    else begin \
      jun_tb_pkg::bound_check_errors++; \
      $error("sn slots: %s failed", `"NAME`"); \
    end

  `JUN_SN_SLOT_CHECK(a_open_free, p_open_free)
  `JUN_SN_SLOT_CHECK(a_open_lowest, p_open_lowest)
  `JUN_SN_SLOT_CHECK(a_txn_id_given, p_txn_id_given)
  `JUN_SN_SLOT_CHECK(a_again_owed, p_again_owed)
  `JUN_SN_SLOT_CHECK(a_slot_free, &p_slot_free)
  `JUN_SN_SLOT_CHECK(a_slot_owner, &p_slot_owner)
  `JUN_SN_SLOT_CHECK(a_free_count, p_free_count)
  `JUN_SN_SLOT_CHECK(a_rsp_live, p_rsp_live)
  `JUN_SN_SLOT_CHECK(a_beat_live, p_beat_live)
  `JUN_SN_SLOT_CHECK(a_send_once, p_send_once)
  `JUN_SN_SLOT_CHECK(a_sent_once, &p_sent_once)
  `JUN_SN_SLOT_CHECK(a_abort_live, &p_abort_live)
  `JUN_SN_SLOT_CHECK(a_read_own_line, p_read_own_line)
  `JUN_SN_SLOT_CHECK(a_fill_own_line, p_fill_own_line)
  `JUN_SN_SLOT_CHECK(a_report_finished, p_report_finished)
  `JUN_SN_SLOT_CHECK(a_report_outcome, p_report_outcome)
  `JUN_SN_SLOT_CHECK(a_put_back_parked, p_put_back_parked)
  `JUN_SN_SLOT_CHECK(a_report_bound, &p_report_bound)

  `undef JUN_SN_SLOT_CHECK
`endif

endmodule
