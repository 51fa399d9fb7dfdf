// Read return registers of one system cache data bank, two lines deep and drained in issue order.
module jun_slc_data_return #(
    parameter type access_t = logic,
    parameter int unsigned CODE_W = 1
) (
    input logic clk,
    input logic rst_n,

    // Bank side
    output logic                 room,          // a read may issue
    input  logic                 issue,
    input  access_t              issue_access,
    input  logic                 arrive,        // RAM data of the oldest read in flight
    input  logic    [CODE_W-1:0] arrive_code,

    // Fill side
    output logic                 head_valid,
    output logic                 head_beat,
    output logic    [CODE_W-1:0] head_code,
    output access_t              head_access,
    output logic                 head_uncorrectable,
    input  logic                 send,                // head beat taken
    input  logic                 send_poisoned
);

  localparam int unsigned Slots = 2;

  logic    [Slots-1:0]             reserved_q;  // from issue to the send of beat 1
  logic    [Slots-1:0]             valid_q;  // from arrival to the send of beat 1
  logic    [Slots-1:0]             beat_q;
  logic    [Slots-1:0]             uncorrectable_q;
  logic    [Slots-1:0][CODE_W-1:0] code_q;
  access_t                         access_q                                        [Slots];
  logic                            issue_slot_q;
  logic                            arrive_slot_q;
  logic                            head_slot_q;
  logic                            release_head;

  assign room = !reserved_q[issue_slot_q];
  assign head_valid = valid_q[head_slot_q];
  assign head_beat = beat_q[head_slot_q];
  assign head_code = code_q[head_slot_q];
  assign head_access = access_q[head_slot_q];
  assign head_uncorrectable = uncorrectable_q[head_slot_q];
  assign release_head = send && head_beat;

  // SLOT POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_slot_q  <= 1'b0;
      arrive_slot_q <= 1'b0;
      head_slot_q   <= 1'b0;
    end else begin
      if (issue) begin
        issue_slot_q <= !issue_slot_q;
      end
      if (arrive) begin
        arrive_slot_q <= !arrive_slot_q;
      end
      if (release_head) begin
        head_slot_q <= !head_slot_q;
      end
    end
  end

  // SLOT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q      <= '0;
      valid_q         <= '0;
      beat_q          <= '0;
      uncorrectable_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (issue && (issue_slot_q == 1'(slot))) begin
          reserved_q[slot] <= 1'b1;
        end else if (release_head && (head_slot_q == 1'(slot))) begin
          reserved_q[slot] <= 1'b0;
        end

        if (arrive && (arrive_slot_q == 1'(slot))) begin
          valid_q[slot]         <= 1'b1;
          beat_q[slot]          <= 1'b0;
          uncorrectable_q[slot] <= 1'b0;
        end else if (send && (head_slot_q == 1'(slot))) begin
          valid_q[slot]         <= !head_beat;
          beat_q[slot]          <= 1'b1;
          uncorrectable_q[slot] <= uncorrectable_q[slot] || send_poisoned;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (issue && (issue_slot_q == 1'(slot))) begin
        access_q[slot] <= issue_access;
      end
      if (arrive && (arrive_slot_q == 1'(slot))) begin
        code_q[slot] <= arrive_code;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); issue_needs_room :
  assert property (issue |-> room)
  else $error("jun_slc_data_return: read issued with both return registers reserved");

  // A line arrives only into a register reserved for it and not yet filled, so none is lost or
  // written twice.
  arrive_into_reserved :
  assert property (arrive |-> reserved_q[arrive_slot_q] && !valid_q[arrive_slot_q])
  else $error("jun_slc_data_return: read data arrived with no register waiting for it");

  send_needs_line :
  assert property (send |-> head_valid)
  else $error("jun_slc_data_return: beat sent from an empty return register");

  valid_within_reserved :
  assert property ((valid_q & ~reserved_q) == '0)
  else $error("jun_slc_data_return: registers %b hold data without a read", valid_q & ~reserved_q);

  // Issue, arrival and release each go round the slots in turn, so the pointers stay in order.
  pointers_in_order :
  assert property ((issue_slot_q != head_slot_q) == ($countones(
      reserved_q
  ) == 1) && (arrive_slot_q == (head_slot_q ^ ($countones(
      valid_q
  ) == 1))))
  else $error("jun_slc_data_return: slot pointers out of step with the registers");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
