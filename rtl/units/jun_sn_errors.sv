// SN error reports: protocol errors on SN RXRSP and SN RXDAT, direct data faults, poisoned read data
// and failed requests.
module jun_sn_errors
  import jun_pkg::*;
#(
    parameter type rsp_flit_t = jun_pkg::rsp_flit_t,
    parameter type dat_flit_t = jun_pkg::dat_flit_t,
    localparam int unsigned Reports = 4
) (
    input logic clk,
    input logic rst_n,

    // SN RXRSP message and its match
    input logic                        rsp_valid,
    // Only the fields that a report names are read.
    // verilator lint_off UNUSEDSIGNAL
    input rsp_flit_t                   rsp,
    // verilator lint_on UNUSEDSIGNAL
    input logic                        rsp_take,
    input logic                        rsp_named,     // TxnID names a slot of this build
    input logic                        rsp_live,      // and that slot waits on this generation
    input logic                        rsp_bad_kind,  // SnNotice of no known kind
    input logic                        rsp_comp,
    input logic      [LINE_ADDR_W-1:0] rsp_line,
    input logic      [  NODE_ID_W-1:0] rsp_requester,  // sender of the slot's direct write data

    // SN RXDAT beat and its match
    input logic                        dat_valid,
    // verilator lint_off UNUSEDSIGNAL
    input dat_flit_t                   dat,
    // verilator lint_on UNUSEDSIGNAL
    input logic                        dat_take,
    input logic                        dat_named,
    input logic                        dat_live,
    input logic      [LINE_ADDR_W-1:0] dat_line,

    // Failed request, from the completion report
    input logic        failure_valid,
    input err_report_t failure_report,

    // 0: SN RXRSP protocol errors and direct data faults, 1: SN RXDAT protocol errors,
    // 2: poisoned read data, 3: failed requests
    output logic        [Reports-1:0] error_valid,
    output err_report_t [Reports-1:0] error_report
);

  // REASONS
  logic          rsp_error;
  proto_reason_e rsp_reason;
  logic          rsp_fault;
  logic          dat_error;
  proto_reason_e dat_reason;
  logic          poison_error;

  always_comb begin
    rsp_error = rsp_valid && !rsp_take;
    if (rsp.opcode == RSP_LCRD_RETURN) begin
      rsp_reason = PROTO_OPCODE_ZERO;
    end else if (!rsp_named) begin
      rsp_reason = PROTO_UNKNOWN_ID;
    end else if (!rsp_live) begin
      rsp_reason = PROTO_DEAD_SLOT;
    end else if (rsp_bad_kind) begin
      rsp_reason = PROTO_BAD_FIELD;
    end else begin
      rsp_reason = PROTO_UNEXPECTED;
    end
    rsp_fault = rsp_take && rsp_comp && rsp.data_fault;

    dat_error = dat_valid && !dat_take;
    if (dat.opcode == DAT_LCRD_RETURN) begin
      dat_reason = PROTO_OPCODE_ZERO;
    end else if (!dat_named) begin
      dat_reason = PROTO_UNKNOWN_ID;
    end else if (!dat_live) begin
      dat_reason = PROTO_DEAD_SLOT;
    end else begin
      dat_reason = PROTO_UNEXPECTED;
    end
    poison_error = dat_take && (dat.poison != '0);
  end

  // RECORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid <= '0;
    end else begin
      error_valid <= {failure_valid, poison_error, dat_error, rsp_error || rsp_fault};
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_fault) begin
      error_report[0] <= '{
          err_type: ERR_DIRECT_DATA,
          severity: SEV_DEFERRED,
          addr: {rsp_line, LINE_OFFSET_W'(0)},
          source: rsp_requester,
          syndrome: {8'd0, rsp.txn_id}
      };
    end else begin
      error_report[0] <= protocol_report(rsp_live ? rsp_line : '0, rsp.src_id, rsp.txn_id,
                                         rsp_reason, CHAN_SN_RXRSP);
    end
    error_report[1] <= protocol_report(
        dat_live ? dat_line : '0, dat.src_id, dat.txn_id, dat_reason, CHAN_SN_RXDAT
    );
    error_report[2] <= '{
        err_type: ERR_POISON,
        severity: SEV_DEFERRED,
        addr: {dat_line, LINE_OFFSET_W'(0)},
        source: dat.src_id,
        syndrome: {10'd0, 1'b1, dat.beat, dat.poison}
    };
    error_report[3] <= failure_report;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); take_is_live :
  assert property (rsp_take |-> rsp_valid && rsp_live)
  else $error("jun_sn_errors: SN response taken by no live slot");

  beat_take_is_live :
  assert property (dat_take |-> dat_valid && dat_live)
  else $error("jun_sn_errors: SN read data taken by no live slot");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
