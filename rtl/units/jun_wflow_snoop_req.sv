// Snoop and zero-line requests of the flow entries: held round-robin grants and field selects.
module jun_wflow_snoop_req
  import jun_pkg::*;
#(
    parameter type req_info_t = jun_pkg::req_info_t
) (
    input logic clk,
    input logic rst_n,

    // Only the address, NS and QoS fields are read here.
    // verilator lint_off UNUSEDSIGNAL
    input req_info_t [TRACKER_MAX-1:0] entry_info,
    // verilator lint_on UNUSEDSIGNAL

    // Transaction snoops
    input  logic        [TRACKER_MAX-1:0]             snoop_wants,
    output logic        [TRACKER_MAX-1:0]             snoop_grant,
    output logic                                      snoop_take,
    input  snp_opcode_e [TRACKER_MAX-1:0]             entry_snoop_opcode,
    input  logic        [TRACKER_MAX-1:0][RN_MAX-1:0] entry_snoop_targets,
    input  logic        [TRACKER_MAX-1:0]             entry_snoop_ret,
    output logic                                      snoop_req_valid,
    input  logic                                      snoop_req_ready,
    output logic        [    ENTRY_W-1:0]             snoop_req_entry,
    output snp_opcode_e                               snoop_req_opcode,
    output logic        [     RN_MAX-1:0]             snoop_req_targets,
    output logic        [LINE_ADDR_W-1:0]             snoop_req_line,
    output logic                                      snoop_req_ns,
    output logic        [      QOS_W-1:0]             snoop_req_qos,
    output logic                                      snoop_req_ret_to_src,

    // Zero line writes through the snoop engine's buffer port
    input  logic [TRACKER_MAX-1:0] zero_wants,
    output logic                   zero_valid,
    output logic [    ENTRY_W-1:0] zero_line,
    input  logic                   zero_done
);

  // SNOOP ARBITER
  // A waiting request keeps its grant, as on the SN port, because the snoop engine may take a
  // back-invalidation first.
  logic [    ENTRY_W-1:0] snoop_grant_index;
  logic                   snoop_grant_valid;
  logic                   snoop_hold_q;
  logic [TRACKER_MAX-1:0] snoop_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_hold_q <= 1'b0;
    end else begin
      snoop_hold_q <= snoop_grant_valid && !snoop_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (snoop_grant_valid) snoop_held_q <= snoop_grant;
  end

  jun_rr_arb #(
      .N(TRACKER_MAX)
  ) u_snoop_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (snoop_hold_q ? (snoop_wants & snoop_held_q) : snoop_wants),
      .advance    (snoop_take),
      .grant      (snoop_grant),
      .grant_index(snoop_grant_index),
      .grant_valid(snoop_grant_valid)
  );

  assign snoop_take      = snoop_grant_valid && snoop_req_ready;
  assign snoop_req_valid = snoop_grant_valid;
  assign snoop_req_entry = snoop_grant_index;

  always_comb begin
    logic [$bits(snp_opcode_e)-1:0] opcode;
    opcode               = '0;
    snoop_req_targets    = '0;
    snoop_req_line       = '0;
    snoop_req_ns         = 1'b0;
    snoop_req_qos        = '0;
    snoop_req_ret_to_src = 1'b0;
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (snoop_grant[e]) begin
        opcode |= entry_snoop_opcode[e];
        snoop_req_targets |= entry_snoop_targets[e];
        snoop_req_line |= entry_info[e].addr[ADDR_W-1:LINE_OFFSET_W];
        snoop_req_ns |= entry_info[e].ns;
        snoop_req_qos |= entry_info[e].qos;
        snoop_req_ret_to_src |= entry_snoop_ret[e];
      end
    end
    snoop_req_opcode = snp_opcode_e'(opcode);
  end

  // ZERO LINE ARBITER
  // One line at a time is registered for the snoop engine, which writes its two beats and
  // answers with zero_done. An entry drops its request in the cycle after that.
  // verilator lint_off UNUSEDSIGNAL
  logic [TRACKER_MAX-1:0] zero_grant;  // the index is used instead
  // verilator lint_on UNUSEDSIGNAL
  logic [    ENTRY_W-1:0] zero_grant_index;
  logic                   zero_grant_valid;
  logic                   zero_pick;

  jun_rr_arb #(
      .N(TRACKER_MAX)
  ) u_zero_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (zero_valid ? '0 : zero_wants),
      .advance    (zero_pick),
      .grant      (zero_grant),
      .grant_index(zero_grant_index),
      .grant_valid(zero_grant_valid)
  );

  assign zero_pick = zero_grant_valid && !zero_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_valid <= 1'b0;
    end else if (zero_pick) begin
      zero_valid <= 1'b1;
    end else if (zero_done) begin
      zero_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (zero_pick) zero_line <= zero_grant_index;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_snoop_request_held :
  assert property (snoop_req_valid && !snoop_req_ready |=> snoop_req_valid && $stable(
      {snoop_req_entry, snoop_req_opcode, snoop_req_targets, snoop_req_line, snoop_req_ret_to_src}
  ))
  else $error("jun_wflow_snoop_req: snoop request changed before it was taken");

  a_zero_done_requested :
  assert property (zero_done |-> zero_valid)
  else $error("jun_wflow_snoop_req: zero line done with no request outstanding");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
