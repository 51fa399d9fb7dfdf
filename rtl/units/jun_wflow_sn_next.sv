// SN events of one flow entry: accepted requests, completions, aborted waits and failed writes.
module jun_wflow_sn_next
  import jun_pkg::*;
#(
    parameter type state_t = jun_pkg::flow_state_t
) (
    input logic clk,
    input logic rst_n,

    // Only the SN wait flags of the registered state are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  state_t       state,
    // verilator lint_on UNUSEDSIGNAL
    input  state_t       state_in,    // next state before the SN events
    output state_t       state_out,
    input  logic         data_in,
    input  logic         tag_match,   // the request carries TagOp Match
    input  resperr_map_t resperr_map,

    // SN requests and events
    input logic                     sn_accept,
    input logic      [TXN_ID_W-1:0] sn_accept_txn_id,
    input logic                     sn_comp_valid,
    input resp_err_e                sn_resp_err,
    input logic                     sn_notice_valid,
    input logic                     sn_read_done,
    input resp_err_e                sn_read_resp_err,
    input logic                     sn_write_read,
    input resp_err_e                sn_done_resp_err,

    // Aborted waits and failed writes
    input logic      sn_abort,
    input logic      sn_abort_dbid_notice,
    input logic      sn_abort_data_notice,
    input logic      sn_persist_notice,  // with an abort or a retry, the SN sent Persist
    input logic      sn_comp_arrived,  // with an abort or a retry, the SN's Comp had arrived
    input logic      sn_retry,
    input resp_err_e sn_retry_resp_err,
    input logic      sn_retry_aborted
);

  // SN ERROR MAPPING
  function automatic resp_err_e sn_mapped(input resp_err_e resp_err);
    unique case (resp_err)
      RESP_ERR_NDERR: return resperr_map.sn_nderr;
      RESP_ERR_DERR:  return resperr_map.sn_derr;
      default:        return RESP_ERR_OK;
    endcase
  endfunction

  // The SN sends TagMatch with its Comp only for a plain write that carries the requester's
  // TagOp Match and ReturnNID, so an aborted wait for that Comp leaves the TagMatch to Home.
  // A CompDBIDResp went with the SN's TagMatch even when Home's data never left and the wait
  // for the Comp is still open, so Home owes it only if neither Comp nor CompDBIDResp arrived.
  logic tag_match_write;

  assign tag_match_write = tag_match && state.sn_direct
      && state.sn_opcode inside {WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL, WRITE_NO_SNP_DEF};

  always_comb begin
    state_out = state_in;

    // SN requests and events
    if (sn_accept) begin
      state_out.act_sn = 1'b0;
      if (state.sn_opcode == READ_NO_SNP) begin
        state_out.wait_direct  = state.sn_direct;
        state_out.wait_sn_read = !state.sn_direct;
        state_out.sn_sent      = 1'b1;
        state_out.sn_txn_id    = sn_accept_txn_id;
      end else begin
        state_out.wait_sn_comp = 1'b1;
        state_out.wait_sn_data = !state.sn_dwt && state.sn_opcode != WRITE_NO_SNP_ZERO;
      end
    end
    // A Comp that Home answers with data frees the requester's Comp only once the data has left.
    if (sn_comp_valid) begin
      state_out.wait_sn_comp = 1'b0;
      if (!state.wait_sn_data) state_out.comp_after_sn = 1'b0;
      state_out.sn_err = worse_resp_err(state_out.sn_err, sn_mapped(sn_resp_err));
    end
    if (sn_notice_valid) state_out.wait_direct = 1'b0;
    if (sn_read_done) begin
      state_out.wait_sn_read = 1'b0;
      state_out.read_in = 1'b1;
      state_out.sn_err = worse_resp_err(state_out.sn_err, sn_mapped(sn_read_resp_err));
      state_out.sn_failed    = state_out.sn_failed
          || sn_read_resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR};
    end
    // The SN reports each request complete once all its messages are in and any write data has
    // left, so a CompDBIDResp counts for the steps below only after the data.
    if (sn_write_read && state.wait_reissue) begin
      state_out.wait_reissue = 1'b0;
    end else if (sn_write_read) begin
      state_out.wait_sn_data  = 1'b0;
      state_out.comp_after_sn = 1'b0;
      if (state.cmo_write_wait) begin
        state_out.cmo_write_wait  = 1'b0;
        state_out.write_down_done = 1'b1;
        state_out.sn_err          = worse_resp_err(state_out.sn_err, sn_mapped(sn_done_resp_err));
        if (state.cmo_combined) state_out.cmo_down_done = 1'b1;
        else state_out.cmo_alone_pending = 1'b1;
      end else if (state.cmo_alone_wait) begin
        state_out.cmo_alone_wait = 1'b0;
        state_out.cmo_down_done  = 1'b1;
        state_out.sn_err         = worse_resp_err(state_out.sn_err, sn_mapped(sn_done_resp_err));
      end
    end

    // Aborted SN wait
    // Home sends what the SN still owed. A direct read gets CompData from Home, whose buffer line
    // reads as poisoned. A DWT write without a DBIDResp notice gets DBIDResp from Home, and its
    // data is taken and dropped before Comp. A CMO that waited on the aborted request is not sent
    // alone afterwards, and its responses go with the error.
    if (sn_abort && !state.wait_reissue) begin
      state_out.sn_failed         = 1'b1;
      state_out.sn_err            = worse_resp_err(state_out.sn_err, resperr_map.sn_timeout);
      state_out.wait_sn_comp      = 1'b0;
      state_out.wait_sn_data      = 1'b0;
      state_out.comp_after_sn     = 1'b0;
      state_out.cmo_write_wait    = 1'b0;
      state_out.cmo_alone_wait    = 1'b0;
      state_out.cmo_alone_pending = 1'b0;
      if (state.cmo_write_wait || state.cmo_alone_wait) begin
        state_out.write_down_done = 1'b1;
        state_out.cmo_down_done   = 1'b1;
      end
      if (state.wait_sn_read) begin
        state_out.wait_sn_read = 1'b0;
        state_out.read_in      = 1'b1;
        state_out.sn_err       = worse_resp_err(state_out.sn_err, resperr_map.poison);
      end
      if (state.wait_direct && !sn_abort_data_notice) begin
        state_out.sn_err      = worse_resp_err(state_out.sn_err, resperr_map.poison);
        state_out.wait_direct = 1'b0;
        state_out.read_source = READ_MEMORY;
        state_out.sn_direct   = 1'b0;
        state_out.read_in     = 1'b1;
        state_out.owe_data    = 1'b1;
      end
      if (state.wait_sn_comp && state.sn_dwt && !sn_abort_dbid_notice) begin
        state_out.resp_err      = worse_resp_err(state.resp_err, resperr_map.sn_timeout);
        state_out.owe_dbid      = 1'b1;
        state_out.expect_data   = 1'b1;
        state_out.place         = PLACE_DROP;
        state_out.comp_after_sn = 1'b1;
      end
    end
    if (state.sn_failed && state.sn_dwt && data_in) state_out.comp_after_sn = 1'b0;
    if (((sn_abort && !state.wait_reissue) || (sn_retry && sn_retry_aborted))
        && state.wait_sn_comp && tag_match_write && !sn_comp_arrived) begin
      state_out.owe_tag_match = 1'b1;
    end

    // Persist that the SN was to send the requester for a persist CMO comes from Home when the
    // CMO or the write before it failed without a Persist notice.
    if (((sn_abort && !state.wait_reissue) || sn_retry) && !sn_persist_notice
        && state.cmo_opcode == CLEAN_SHARED_PERSIST_SEP
        && (state.cmo_write_wait || state.cmo_alone_wait)) begin
      state_out.owe_persist = 1'b1;
    end

    // First failure of a write of Home's data
    // What the requester is still owed goes now with the error, and the entry keeps the line
    // until the SN has taken the reissue or the line is parked in the SLC. A CMO that the write
    // carried or was to follow is not sent.
    if (sn_retry) begin
      state_out.wait_reissue = 1'b1;
      state_out.wait_sn_comp = 1'b0;
      state_out.wait_sn_data = 1'b0;
      state_out.comp_after_sn = 1'b0;
      state_out.sn_err = worse_resp_err(state_out.sn_err, sn_retry_aborted ?
                                        resperr_map.sn_timeout : sn_mapped(sn_retry_resp_err));
      if (state.cmo_write_wait) begin
        state_out.cmo_write_wait  = 1'b0;
        state_out.write_down_done = 1'b1;
        state_out.cmo_down_done   = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_retry_of_own_write :
  assert property (sn_retry |-> state.wait_sn_data && !state.wait_reissue)
  else $error("jun_wflow_sn_next: first failure reported with no write of Home's data waiting");

  a_no_tag_match_after_sn_comp :
  assert property ((sn_abort || sn_retry) && sn_comp_arrived |->
                   state_out.owe_tag_match == state_in.owe_tag_match)
  else $error("jun_wflow_sn_next: TagMatch owed although the SN sent its own with its Comp");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
