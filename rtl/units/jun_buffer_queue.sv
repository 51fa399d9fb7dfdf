// Entry allocation, stored lines and line compare of the SF victim buffer and the eviction queue.
module jun_buffer_queue
  import jun_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned INDEX_W = 3,  // widths of an index and a count outside the queue
    parameter int unsigned COUNT_W = 4
) (
    input logic clk,
    input logic rst_n,

    // Entry states of the owning unit
    input  logic [DEPTH-1:0] entry_free,
    output logic [DEPTH-1:0] entry_valid,

    // Push of a line into the lowest free entry
    input  logic                   push_valid,
    input  logic [LINE_ADDR_W-1:0] push_line,
    output logic [      DEPTH-1:0] push_onehot,

    // Occupancy
    output logic [COUNT_W-1:0]                  count,
    output logic                                   full,
    output logic [     DEPTH-1:0][LINE_ADDR_W-1:0] entry_line,

    // Line compare, which may leave out one entry
    input  logic                   compare_valid,
    input  logic [LINE_ADDR_W-1:0] compare_line,
    input  logic                   compare_skip,
    input  logic [    INDEX_W-1:0] compare_skip_index,
    output logic                   match,
    output logic [    INDEX_W-1:0] match_index
);

  logic [DEPTH-1:0][LINE_ADDR_W-1:0] line_q;

  // ALLOCATION
  assign entry_valid = ~entry_free;
  assign push_onehot = push_valid ? (entry_free & (~entry_free + DEPTH'(1))) : '0;

  always_comb begin
    count = '0;
    for (int k = 0; k < DEPTH; k++) begin
      count += COUNT_W'(!entry_free[k]);
    end
  end

  assign full = (entry_free == '0);

  // LINES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        if (push_onehot[k]) line_q[k] <= push_line;
      end
    end
  end

  assign entry_line = line_q;

  // LINE COMPARE
  logic [DEPTH-1:0] line_hits;

  always_comb begin
    match_index = '0;
    for (int k = 0; k < DEPTH; k++) begin
      line_hits[k] = compare_valid && entry_valid[k] && line_q[k] == compare_line
          && !(compare_skip && compare_skip_index == INDEX_W'(k));
      if (line_hits[k]) match_index |= INDEX_W'(k);
    end
  end

  assign match = (line_hits != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  if (DEPTH > (1 << INDEX_W) || DEPTH < 2) begin : gen_depth_check
    $error("jun_buffer_queue: depth %0d outside 2 to %0d", DEPTH, 1 << INDEX_W);
  end

  logic push_duplicate;

  always_comb begin
    push_duplicate = 1'b0;
    for (int k = 0; k < DEPTH; k++) begin
      if (entry_valid[k] && line_q[k] == push_line) push_duplicate = 1'b1;
    end
  end

  a_push_not_full :
  assert property (push_valid |-> !full)
  else $error("%m: push into a full queue");

  a_line_unique :
  assert property (push_valid |-> !push_duplicate)
  else $error("%m: line %h pushed while the queue holds it", push_line);

  a_one_match :
  assert property ($onehot0(line_hits))
  else $error("%m: line %h held by two entries", compare_line);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
