// Response choice of one flow entry: the earliest response its flow allows, with its fields.
module jun_wflow_offer
  import jun_pkg::*;
#(
    parameter type state_t = jun_pkg::flow_state_t
) (
    input logic clk,
    input logic rst_n,

    // Entry state
    input flow_e  flow,
    // Only the response and wait flags are read here.
    // verilator lint_off UNUSEDSIGNAL
    input state_t state,
    // verilator lint_on UNUSEDSIGNAL
    input logic   dbid_ord_pending,
    input logic   stream_pred_observed,
    input resp_err_e poison_err,  // RESPERR_MAP value for poisoned data
    input resp_err_e timeout_err,  // RESPERR_MAP value for an aborted SN wait

    // Offer to TXRSP
    output logic              offer_valid,
    output offer_e            offer,
    output resp_err_e         home_err,
    output rsp_opcode_e       rsp_opcode,
    output resp_err_e         rsp_resp_err,
    output logic        [2:0] rsp_resp
);

  // READINESS
  logic      ord_pending;
  logic      data_in;
  logic      snoop_gate;
  logic      down_done;
  logic      comp_ready;
  logic      cmo_ready;
  logic      persist_ready;
  resp_err_e cmo_err;
  resp_err_e comp_err;

  // The tracker drops its DBIDRespOrd request a cycle after the grant reaches it.
  assign ord_pending = dbid_ord_pending && !state.dbid_sent;
  assign data_in = state.beat_seen == 2'b11;
  assign home_err = worse_resp_err(state.resp_err, state.sn_err);
  assign cmo_err = worse_resp_err(home_err, state.cmo_poisoned ? poison_err : RESP_ERR_OK);
  // EXOKAY is for the completion of a store that took place, so DBIDResp and the Comp of a
  // cancelled write carry OK instead.
  assign comp_err = (home_err == RESP_ERR_EXOKAY && state.beat_cancel != 2'b00) ? RESP_ERR_OK
      : home_err;
  assign down_done = !state.cmo_down || (state.write_down_done && state.cmo_down_done);

  // WriteDataCancel frees Comp from the snoop, whose responses are still collected.
  assign snoop_gate = state.wait_snoop && !(data_in && state.beat_cancel != 2'b00);
  assign comp_ready = !state.owe_dbid && !ord_pending && !state.comp_after_sn && !snoop_gate
      && (!state.ordered || stream_pred_observed)
      && (!state.comp_wait_write || state.write_down_done)
      && (!state.comp_wait_cmo || (state.cmo_down_done && !state.owe_persist));

  // CompCMO follows Comp, the snoops and the write data (CompAck after Comp alone). Where the
  // CMO reaches memory it also waits for the write down and the SN's answer to the CMO.
  assign cmo_ready = state.comp_sent && !state.wait_snoop && down_done
      && (state.expect_data ? data_in : (flow != FLOW_COPY_BACK || state.ack_seen));
  assign persist_ready = (state.comp_sent || state.comp_wait_cmo) && !state.owe_cmo && down_done;

  // CHOICE
  always_comb begin
    offer_valid = 1'b1;
    offer       = OFFER_DBID_ORD;
    if (ord_pending) begin
      offer = OFFER_DBID_ORD;
    end else if (state.owe_receipt) begin
      offer = OFFER_RECEIPT;
    end else if (!state.active) begin
      offer_valid = 1'b0;
    end else if (state.owe_dbid) begin
      offer = OFFER_DBID;
    end else if (state.owe_comp_dbid && !state.wait_snoop) begin
      offer = OFFER_COMP_DBID;
    end else if (state.owe_persist && persist_ready) begin
      offer = OFFER_PERSIST;
    end else if (state.owe_comp && comp_ready) begin
      offer = OFFER_COMP;
    end else if (state.owe_cmo && cmo_ready) begin
      offer = OFFER_CMO;
    end else if (state.owe_tag_match && state.comp_sent) begin
      offer = OFFER_TAG_MATCH;
    end else begin
      offer_valid = 1'b0;
    end
  end

  // FIELDS
  always_comb begin
    rsp_resp     = RESP_I;
    rsp_resp_err = home_err;
    unique case (offer)
      OFFER_DBID_ORD: begin
        rsp_opcode   = DBID_RESP_ORD;
        rsp_resp_err = RESP_ERR_OK;
      end
      OFFER_RECEIPT: begin
        rsp_opcode   = READ_RECEIPT;
        rsp_resp_err = RESP_ERR_OK;
      end
      OFFER_DBID: begin
        rsp_opcode   = DBID_RESP;
        rsp_resp_err = (state.resp_err == RESP_ERR_EXOKAY) ? RESP_ERR_OK : state.resp_err;
      end
      OFFER_COMP_DBID: rsp_opcode = COMP_DBID_RESP;
      OFFER_COMP: begin
        rsp_opcode   = state.comp_persist ? COMP_PERSIST : COMP;
        rsp_resp     = state.comp_resp;
        rsp_resp_err = comp_err;
      end
      OFFER_CMO: begin
        rsp_opcode   = state.cmo_persist ? COMP_PERSIST : COMP_CMO;
        rsp_resp_err = cmo_err;
      end
      OFFER_PERSIST: begin
        rsp_opcode   = PERSIST;
        rsp_resp_err = cmo_err;
      end
      OFFER_TAG_MATCH: begin
        rsp_opcode   = TAG_MATCH;
        rsp_resp_err = timeout_err;
      end
      default: rsp_opcode = COMP;
    endcase
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_cmo_after_comp :
  assert property (offer_valid && offer == OFFER_CMO |-> state.comp_sent)
  else $error("jun_wflow_offer: CompCMO offered before Comp");

  a_cmo_after_memory :
  assert property (offer_valid && offer inside {OFFER_CMO, OFFER_PERSIST} && state.cmo_down
                   |-> state.write_down_done && state.cmo_down_done)
  else $error("jun_wflow_offer: %s offered before the data reached memory", offer.name());

  a_dataless_comp_last :
  assert property (offer_valid && offer == OFFER_COMP && state.comp_wait_cmo
                   |-> !state.owe_persist && state.cmo_down_done)
  else $error("jun_wflow_offer: Comp of a CMO offered before its downstream CMO finished");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
