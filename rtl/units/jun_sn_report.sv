// SN slot completion report: one finished slot a cycle to its owner, with its failure record.
module jun_sn_report
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    localparam int unsigned Slots = CFG.sn_slots,
    localparam int unsigned SlotSpace = 2 ** SN_SLOT_W,
    localparam int unsigned EvictIndexWidth = $clog2(EVICT_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Slot table
    input logic       [    Slots-1:0]               done_slots,  // finished, ready to report
    input logic       [SlotSpace-1:0][SN_GEN_W-1:0] generation,
    input expect_t    [SlotSpace-1:0]               expected,
    input slot_got_t  [SlotSpace-1:0]               got,
    input slot_info_t [SlotSpace-1:0]               info,
    input resp_err_e  [SlotSpace-1:0]               resp_err,
    input logic       [SlotSpace-1:0]               data_fault,
    input logic       [SlotSpace-1:0]               aborted,
    input logic       [SlotSpace-1:0]               parked,
    input logic       [SlotSpace-1:0]               retry_slots, // failed write to send again

    output logic                 report_valid,
    output logic [SN_SLOT_W-1:0] report_slot,

    // Completions to the flow sequencer
    output logic                        done_valid,
    output logic      [DBUF_LINE_W-1:0] done_owner,
    output resp_err_e                   done_resp_err,
    output logic                        done_aborted,
    output logic                        done_read_data,
    output logic                        done_comp,
    output logic                        done_comp_arrived,
    output logic                        done_comp_cmo,
    output logic                        done_dbid_notice,
    output logic                        done_data_notice,
    output logic                        done_persist_notice,
    output logic                        done_data_fault,
    output logic                        done_put_back,

    // First failures of writes of Home's data
    output logic                        retry_valid,
    output logic      [DBUF_LINE_W-1:0] retry_owner,
    output resp_err_e                   retry_resp_err,
    output logic                        retry_aborted,

    // Completions to the eviction queue
    output logic                       evict_done_valid,
    output logic [EvictIndexWidth-1:0] evict_done_index,
    output logic                       evict_done_error,
    output err_report_t                evict_done_report,  // record of a failed write

    // Failure record, in the cycle of the report
    output logic        failure_valid,
    output err_report_t failure_report
);

  localparam logic [NODE_ID_W-1:0] HomeId = NODE_ID_W'(CFG.hn_node_id);
  localparam logic [NODE_ID_W-1:0] SnId = NODE_ID_W'(CFG.sn_node_id);

  // ARBITER
  logic [Slots-1:0] report_grant;

  jun_rr_arb #(
      .N(Slots)
  ) u_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (done_slots),
      .advance    (report_valid),
      .grant      (report_grant),
      .grant_index(report_slot),
      .grant_valid(report_valid)
  );

  // REPORT FIELDS
  logic       report_evict;
  logic       report_retry;
  // A finished request needs neither its write data fields nor its progress bits.
  // verilator lint_off UNUSEDSIGNAL
  slot_info_t report_info;
  slot_got_t  report_got;
  // verilator lint_on UNUSEDSIGNAL
  resp_err_e  report_resp_err;
  logic       report_failed;
  logic       report_parked;
  logic       report_home_data;
  sn_txn_id_t report_txn;

  assign report_info     = info[report_slot];
  assign report_got      = got[report_slot];
  assign report_resp_err = resp_err[report_slot];

  // The owner kind and the retry come from one-hot selects, because the arbiter and these tests
  // share a cycle.
  always_comb begin
    report_evict = 1'b0;
    report_retry = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      report_evict |= report_grant[slot] && (info[slot].owner >= DBUF_LINE_W'(DBUF_EVICT_BASE));
      report_retry |= report_grant[slot] && retry_slots[slot];
    end
  end

  assign report_parked    = parked[report_slot];
  assign report_failed    = aborted[report_slot] || report_resp_err[1];
  assign report_home_data = expected[report_slot].dbid;
  assign report_txn       = '{generation: generation[report_slot], slot: report_slot};

  // FAILURE RECORD
  // A failed reissue of Home's data is recorded once its line is put back or dropped, because
  // a dropped line makes the record uncontained. The record goes out with the eviction queue's
  // completion or is built again from the parked slot.
  always_comb begin
    failure_report.err_type = aborted[report_slot] ? ERR_SN_TIMEOUT :
        ((report_resp_err == RESP_ERR_NDERR) ? ERR_SN_NDERR : ERR_SN_DERR);
    failure_report.severity = SEV_DEFERRED;
    failure_report.addr = {report_info.line, LINE_OFFSET_W'(0)};
    failure_report.source = aborted[report_slot] ? HomeId : SnId;
    failure_report.syndrome = {
      6'd0,
      report_home_data && report_info.reissue,
      report_home_data && !report_info.reissue,
      report_txn
    };
  end

  assign failure_valid = report_valid && report_failed && !report_parked &&
      !(report_home_data && report_info.reissue);

  // OUTPUTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid       <= 1'b0;
      evict_done_valid <= 1'b0;
      retry_valid      <= 1'b0;
    end else begin
      done_valid       <= report_valid && !report_evict && !report_retry;
      evict_done_valid <= report_valid && report_evict;
      retry_valid      <= report_valid && report_retry && !report_info.reissue;
    end
  end

  always_ff @(posedge clk) begin
    if (report_valid) begin
      done_owner <= report_info.owner;
      done_resp_err <= report_resp_err;
      done_aborted <= aborted[report_slot];
      done_read_data <= expected[report_slot].read_data && (&report_got.beats);
      done_comp <= report_got.comp && (!expected[report_slot].dbid || report_got.data_sent);
      done_comp_arrived <= report_got.comp;
      done_comp_cmo <= report_got.comp_cmo;
      done_dbid_notice <= report_got.dbid_notice;
      done_data_notice <= report_got.data_notice;
      done_persist_notice <= report_got.persist_notice;
      done_data_fault <= data_fault[report_slot];
      done_put_back <= report_parked;
      retry_owner <= report_info.owner;
      retry_resp_err <= report_resp_err;
      retry_aborted <= aborted[report_slot];
      evict_done_index <= EvictIndexWidth'(report_info.owner - DBUF_LINE_W'(DBUF_EVICT_BASE));
      evict_done_error <= report_failed;
      evict_done_report <= failure_report;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); report_of_done :
  assert property (report_valid |-> done_slots[report_slot])
  else $error("jun_sn_report: slot %0d reported while not finished", report_slot);

  one_completion :
  assert property (!(done_valid && evict_done_valid))
  else $error("jun_sn_report: completion reported to two owners");

  retry_not_evict :
  assert property (report_valid && report_retry |-> !report_evict)
  else $error("jun_sn_report: eviction write of slot %0d sent again here", report_slot);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
