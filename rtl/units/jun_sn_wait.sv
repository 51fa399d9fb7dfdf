// SN slot waits for the watchdog, and the aborts it orders with the WriteDataCancel they need.
module jun_sn_wait
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    localparam int unsigned Slots = CFG.sn_slots,
    localparam int unsigned SlotSpace = 2 ** SN_SLOT_W
) (
    input logic clk,
    input logic rst_n,
    // Watchdog, one wait per slot
    output logic [Slots-1:0] wait_start,
    output logic [Slots-1:0] wait_stop,
    input logic [Slots-1:0] wait_abort,

    // Slot table
    input logic open_valid,
    input logic [SN_SLOT_W-1:0] open_slot,
    input logic [SlotSpace-1:0] sent,  // last beat of the slot's write data left
    input logic [SlotSpace-1:0] busy,
    input logic [SlotSpace-1:0] complete_now,
    // Only the DBID and write data progress of a slot are read.
    // verilator lint_off UNUSEDSIGNAL
    input expect_t [SlotSpace-1:0] expected,
    input slot_got_t [SlotSpace-1:0] got,
    // verilator lint_on UNUSEDSIGNAL
    input logic [SlotSpace-1:0][DBID_W-1:0] dbid,

    // Cancel of a late DBID response, which goes first
    input logic              rsp_cancel,
    input logic [DBID_W-1:0] rsp_dbid,

    output logic [SlotSpace-1:0] pending,  // abort owed, no write data starts
    output logic [SlotSpace-1:0] taken,

    // WriteDataCancel queue
    output logic              cancel_valid,
    output logic [DBID_W-1:0] cancel_dbid,
    input  logic              cancel_ready
);

  // PICK
  // Aborts are taken one a cycle, and not in a cycle where a late DBID response already uses the
  // cancel queue or the queue is full. A slot that completes in the cycle its abort is taken counts
  // as complete. A slot with an abort pending starts no write data, so the cancel decision below
  // needs no bypass.
  logic [SlotSpace-1:0] request;
  logic [SlotSpace-1:0] onehot;
  logic [SlotSpace-1:0] candidates;
  logic                 pick_valid;
  logic [SN_SLOT_W-1:0] pick;
  logic                 abort_cancel;

  assign candidates = pending & busy;
  assign pick_valid = (candidates != '0) && !rsp_cancel && cancel_ready;

  always_comb begin
    pick = '0;
    for (int slot = SlotSpace - 1; slot >= 0; slot--) begin
      if (candidates[slot]) begin
        pick = SN_SLOT_W'(slot);
      end
    end
  end

  always_comb begin
    onehot = '0;
    onehot[pick] = pick_valid;
    request = '0;
    request[Slots-1:0] = wait_abort;
  end

  assign taken = onehot & ~complete_now;

  // CANCEL
  // The DBID has come but no beat has left, so the SN still waits for data. Such a slot cannot
  // complete in this cycle, so its abort is always taken.
  assign abort_cancel = pick_valid && expected[pick].dbid && got[pick].dbid &&
      !got[pick].data_started;

  assign cancel_valid = rsp_cancel || abort_cancel;
  assign cancel_dbid = rsp_cancel ? rsp_dbid : dbid[pick];

  // PENDING ABORTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= (pending | request) & busy & ~onehot;
    end
  end

  // WAITS
  // The watchdog sees each wait start and stop one cycle late, which its coarse ticks absorb.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_start <= '0;
      wait_stop  <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        wait_start[slot] <= (open_valid && (open_slot == SN_SLOT_W'(slot))) || sent[slot];
        wait_stop[slot]  <= complete_now[slot] || taken[slot];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); abort_cancel_taken :
  assert property (abort_cancel |-> taken[pick])
  else $error("jun_sn_wait: cancel for slot %0d whose abort was not taken", pick);

  cancel_never_lost :
  assert property (cancel_valid |-> cancel_ready)
  else $error("jun_sn_wait: WriteDataCancel for DBID %0d offered to a full queue", cancel_dbid);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
