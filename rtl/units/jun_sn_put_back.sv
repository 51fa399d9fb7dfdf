// SN put-back request of a parked slot, held until the SLC side reports it done.
module jun_sn_put_back
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    localparam int unsigned SlotSpace = 2 ** SN_SLOT_W
) (
    input logic clk,
    input logic rst_n,

    // Slot table
    input logic [SlotSpace-1:0] park,  // put-back owed
    // Only the owner and line of a slot are read.
    // verilator lint_off UNUSEDSIGNAL
    input slot_info_t [SlotSpace-1:0] info,
    // verilator lint_on UNUSEDSIGNAL
    input logic [SlotSpace-1:0][SN_GEN_W-1:0] generation,
    input resp_err_e [SlotSpace-1:0] resp_err,
    input logic [SlotSpace-1:0] aborted,

    // Slot of the request shown
    output logic                 slot_valid,
    output logic [SN_SLOT_W-1:0] slot,

    // Put-back request
    output logic                          put_back_valid,
    output logic        [DBUF_LINE_W-1:0] put_back_owner,
    output logic        [LINE_ADDR_W-1:0] put_back_line,
    output err_report_t                   put_back_report,
    input  logic                          put_back_done
);

  // SLOT PICK
  logic [SN_SLOT_W-1:0] park_pick;

  always_comb begin
    park_pick = '0;
    for (int index = SlotSpace - 1; index >= 0; index--) begin
      if (park[index]) begin
        park_pick = SN_SLOT_W'(index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      slot       <= '0;
    end else if (slot_valid) begin
      slot_valid <= !put_back_done;
    end else if (park != '0) begin
      slot_valid <= 1'b1;
      slot       <= park_pick;
    end
  end

  // REQUEST AND RECORD
  assign put_back_valid = slot_valid;
  assign put_back_owner = info[slot].owner;
  assign put_back_line  = info[slot].line;

  always_comb begin
    put_back_report.err_type = aborted[slot] ? ERR_SN_TIMEOUT :
        ((resp_err[slot] == RESP_ERR_NDERR) ? ERR_SN_NDERR : ERR_SN_DERR);
    put_back_report.severity = SEV_DEFERRED;
    put_back_report.addr = {info[slot].line, LINE_OFFSET_W'(0)};
    put_back_report.source = aborted[slot] ? NODE_ID_W'(CFG.hn_node_id) :
        NODE_ID_W'(CFG.sn_node_id);
    put_back_report.syndrome = {
      6'd0, 1'b1, 1'b0, sn_txn_id_t'{generation: generation[slot], slot: slot}
    };
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); put_back_held :
  assert property (put_back_valid && !put_back_done |=> put_back_valid && $stable(
      {put_back_owner, put_back_line}
  ))
  else
    $error(
        "jun_sn_put_back: put-back request of owner %0d dropped or changed", $past(put_back_owner)
    );

  put_back_answered :
  assert property (put_back_done |-> put_back_valid)
  else $error("jun_sn_put_back: put-back done with no request");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
