// One SN request slot: what the request expects and has received, its errors and its state.
module jun_sn_slot
  import jun_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request opened in this slot
    input logic       open_hit,
    input expect_t    open_expect,
    input slot_info_t open_info,
    input logic       open_resend,  // second attempt of the write the slot holds

    // SN RXRSP taken for this slot
    input logic                   rsp_hit,
    input slot_got_t              rsp_set,
    input resp_err_e              rsp_resp_err,
    input logic                   rsp_data_fault,
    input logic                   rsp_keep_dbid,
    input logic      [DBID_W-1:0] rsp_dbid,
    input logic                   rsp_comp,
    input logic                   rsp_comp_now,    // the Comp counts now, its data has left
    input logic                   rsp_for_flow,    // the owner takes response events

    // SN RXDAT beat taken for this slot
    input logic      dat_hit,
    input logic      dat_beat,
    input resp_err_e dat_resp_err,

    // Write data, completion, aborts and releases
    input logic               take_hit,             // write data started
    input logic               sent_hit,             // both beats on SN TXDAT
    input logic               partial_hit,          // a beat on SN TXDAT had bytes disabled
    input logic               late_hit,             // late Comp event sent
    input logic               abort_taken,
    input logic               report_hit,           // completion reported
    input logic               put_back_hit,         // parked line put back or dropped
    input logic               owner_release_valid,
    input logic [ENTRY_W-1:0] owner_release_entry,

    output logic                      slot_free,
    output logic                      slot_busy,
    output logic                      slot_done,     // finished, completion not yet reported
    output logic                      slot_resend,
    output logic                      slot_park,
    output logic                      complete_now,
    output logic                      retry,         // failed write of Home's data
    output logic       [SN_GEN_W-1:0] generation_q,
    output expect_t                   expect_q,
    output slot_got_t                 got_q,
    output slot_info_t                info_q,
    output logic       [  DBID_W-1:0] dbid_q,
    output resp_err_e                 resp_err_q,
    output logic                      data_fault_q,
    output logic                      aborted_q,
    output logic                      comp_owed_q,   // Comp taken, its event not yet sent
    output resp_err_e                 comp_err_q,
    output logic                      resent_q,      // second attempt, sent from this slot
    output logic                      parked_q       // put-back done, completion owed
);

  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_BUSY   = 3'd1,  // request sent, messages outstanding
    SLOT_DONE   = 3'd2,  // complete or aborted, completion not yet reported
    SLOT_HOLD   = 3'd3,  // direct read reported, owner not yet released
    SLOT_RESEND = 3'd4,  // failed write of Home's data, to be sent again
    SLOT_PARK   = 3'd5   // second failure, line waits for its put-back
  } slot_state_e;

  // data_started only steers the write data sequencer.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic complete_of(input expect_t expected, input slot_got_t got);
    return (!expected.read_data || (&got.beats)) && (!expected.data_notice || got.data_notice) &&
        (!expected.dbid || (got.dbid && got.data_sent)) &&
        (!expected.dbid_notice || got.dbid_notice) && (!expected.comp || got.comp) &&
        (!expected.comp_cmo || got.comp_cmo) && (!expected.persist_notice || got.persist_notice);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // RespErr order is NDERR, DERR, then EXOKAY or OK, which is also the order of the encodings.
  function automatic resp_err_e worse(input resp_err_e first, input resp_err_e second);
    return (second > first) ? second : first;
  endfunction

  function automatic logic [SN_GEN_W-1:0] next_generation(input logic [SN_GEN_W-1:0] generation);
    return (generation == '1) ? SN_GEN_W'(SN_GEN_FIRST) : generation + 1'b1;
  endfunction

  // A failed write goes again as the plain write, which sends nothing more to the requester. The
  // CMO it carried is not repeated, since its responses went with the first failure. Full and
  // partial forms keep their size. A WriteNoSnpDef that missed carries only the requester's
  // bytes, so it goes again as WriteNoSnpFull only when every byte of the data it sent was
  // enabled, and as WriteNoSnpPtl when its data never went out.
  function automatic slot_info_t second_attempt(input slot_info_t info, input logic full_sent);
    slot_info_t again;
    again = info;
    if (info.opcode inside {WRITE_NO_SNP_PTL, WRITE_NO_SNP_PTL_CLEAN_INV, WRITE_NO_SNP_PTL_CLEAN_SH,
                            WRITE_NO_SNP_PTL_CLEAN_INV_POPA, WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP}) begin
      again.opcode = WRITE_NO_SNP_PTL;
    end else if (info.opcode inside {WRITE_NO_SNP_FULL, WRITE_NO_SNP_FULL_CLEAN_INV,
                                     WRITE_NO_SNP_FULL_CLEAN_SH, WRITE_NO_SNP_FULL_CLEAN_INV_POPA,
                                     WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP}) begin
      again.opcode = WRITE_NO_SNP_FULL;
    end else begin
      again.opcode = full_sent ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL;
    end
    again.direct  = 1'b0;
    again.tag_op  = TAG_OP_INVALID;
    again.reissue = 1'b1;
    return again;
  endfunction

  slot_state_e state_q;
  logic        released_q;  // owner entry released
  logic        release_hit;
  logic        released;
  logic        partial_q;  // some byte of the write data was disabled
  slot_got_t   got_next;

  assign slot_free = (state_q == SLOT_FREE);
  assign slot_busy = (state_q == SLOT_BUSY);
  assign slot_done = (state_q == SLOT_DONE);
  assign slot_resend = (state_q == SLOT_RESEND);
  assign slot_park = (state_q == SLOT_PARK);

  assign release_hit = owner_release_valid && expect_q.data_notice &&
      (info_q.owner == DBUF_LINE_W'(owner_release_entry));
  assign released = released_q || release_hit;

  // A failed write of Home's own data goes again from its slot, and a second failure parks
  // the line in the SLC. The eviction queue sends its own writes again, so they are left out.
  assign retry = (aborted_q || resp_err_q[1]) && expect_q.dbid &&
      (info_q.owner < DBUF_LINE_W'(DBUF_EVICT_BASE)) && !parked_q;

  always_comb begin
    got_next = got_q;
    if (rsp_hit) got_next = got_next | rsp_set;
    if (dat_hit) got_next.beats[dat_beat] = 1'b1;
    if (take_hit) got_next.data_started = 1'b1;
    if (sent_hit) got_next.data_sent = 1'b1;
  end

  assign complete_now = slot_busy && complete_of(expect_q, got_next);

  // A direct read keeps its slot, and so its TxnID, until the owner entry is released, which
  // is after the requester's CompAck. A late CompAck can then never name a reused slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= SLOT_FREE;
      generation_q <= SN_GEN_W'(SN_GEN_FIRST);
      expect_q     <= '0;
      got_q        <= '0;
      info_q       <= '0;
      dbid_q       <= '0;
      resp_err_q   <= RESP_ERR_OK;
      data_fault_q <= 1'b0;
      aborted_q    <= 1'b0;
      released_q   <= 1'b0;
      comp_owed_q  <= 1'b0;
      comp_err_q   <= RESP_ERR_OK;
      resent_q     <= 1'b0;
      parked_q     <= 1'b0;
      partial_q    <= 1'b0;
    end else if (open_hit) begin
      state_q      <= SLOT_BUSY;
      expect_q     <= open_expect;
      got_q        <= '0;
      info_q       <= open_info;
      resp_err_q   <= RESP_ERR_OK;
      data_fault_q <= 1'b0;
      aborted_q    <= 1'b0;
      released_q   <= 1'b0;
      comp_owed_q  <= 1'b0;
      comp_err_q   <= RESP_ERR_OK;
      parked_q     <= 1'b0;
      partial_q    <= 1'b0;
      if (!open_resend) begin
        resent_q <= 1'b0;
      end
    end else begin
      if (state_q != SLOT_FREE && release_hit) begin
        released_q <= 1'b1;
      end
      if (late_hit) begin
        comp_owed_q <= 1'b0;
      end
      if (slot_busy) begin
        got_q <= got_next;
        if (partial_hit) begin
          partial_q <= 1'b1;
        end
        if (rsp_hit) begin
          resp_err_q   <= worse(resp_err_q, rsp_resp_err);
          data_fault_q <= data_fault_q || (rsp_comp && rsp_data_fault);
          if (rsp_keep_dbid) begin
            dbid_q <= rsp_dbid;
          end
          if (rsp_comp) begin
            comp_err_q  <= rsp_resp_err;
            comp_owed_q <= rsp_for_flow && !rsp_comp_now && !resent_q;
          end
        end
        if (dat_hit) begin
          resp_err_q <= worse(resp_err_q, dat_resp_err);
        end
        if (complete_now) begin
          state_q <= SLOT_DONE;
        end else if (abort_taken) begin
          state_q     <= SLOT_DONE;
          aborted_q   <= 1'b1;
          comp_owed_q <= 1'b0;  // the data never left, so the Comp never counts
        end
      end else if (report_hit) begin
        if (retry && !info_q.reissue) begin
          state_q      <= SLOT_RESEND;
          generation_q <= next_generation(generation_q);
          info_q       <= second_attempt(info_q, got_q.data_sent && !partial_q);
          resent_q     <= 1'b1;
        end else if (retry) begin
          state_q <= SLOT_PARK;
        end else if (expect_q.data_notice && !released) begin
          state_q <= SLOT_HOLD;
        end else begin
          state_q      <= SLOT_FREE;
          generation_q <= next_generation(generation_q);
        end
      end else if (state_q == SLOT_PARK && put_back_hit) begin
        state_q  <= SLOT_DONE;
        parked_q <= 1'b1;
      end else if (state_q == SLOT_HOLD && released) begin
        state_q      <= SLOT_FREE;
        generation_q <= next_generation(generation_q);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); hold_is_direct_read :
  assert property (state_q == SLOT_HOLD |-> expect_q.data_notice)
  else $error("jun_sn_slot: slot held for a request that is no direct read");

  second_attempt_is_home_write :
  assert property (state_q inside {SLOT_RESEND, SLOT_PARK} |-> expect_q.dbid &&
                   info_q.owner < DBUF_LINE_W'(DBUF_EVICT_BASE))
  else $error("jun_sn_slot: slot sends again a request that carries no data of Home");

  second_attempt_is_plain_write :
  assert property (state_q inside {SLOT_RESEND, SLOT_PARK} |-> info_q.opcode inside {
                   WRITE_NO_SNP_FULL, WRITE_NO_SNP_PTL})
  else $error("jun_sn_slot: write sent again as %0h rather than the plain write", info_q.opcode);

  generation_held :
  assert property (!(state_q inside {SLOT_FREE, SLOT_RESEND}) && $past(
      state_q
  ) != SLOT_FREE |-> $stable(
      generation_q
  ))
  else $error("jun_sn_slot: generation moved while the slot is in use");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
