// Round-robin arbiter whose pointer moves only when the grant is taken.
module jun_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [N-1:0] request,
    input logic         advance,  // grant taken this cycle

    output logic [         N-1:0] grant,
    output logic [IndexWidth-1:0] grant_index,
    output logic                  grant_valid
);

  logic [N-1:0] after_last_q;  // requesters behind the last taken grant
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_below;
  logic [N-1:0] request_below;
  logic         use_masked;

  localparam int unsigned Group = 8;
  localparam int unsigned Groups = (N + Group - 1) / Group;

  // Bit i of the result is set when a bit of the argument under i is set. The OR is split into
  // groups of eight and the groups below, because a plain prefix OR was rebuilt by synthesis as a
  // ripple chain through all N bits.
  function automatic logic [N-1:0] any_below(input logic [N-1:0] bits);
    logic [Groups-1:0] group_any;
    logic [Groups-1:0] group_below;
    logic [     N-1:0] below;
    group_any   = '0;
    group_below = '0;
    below       = '0;

    for (int unsigned index = 0; index < N; index++) begin
      group_any[index/Group] |= bits[index];
    end

    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned lower = 0; lower < group; lower++) begin
        group_below[group] |= group_any[lower];
      end
    end

    for (int unsigned index = 0; index < N; index++) begin
      below[index] = group_below[index/Group];
      for (int unsigned lower = (index / Group) * Group; lower < index; lower++) begin
        below[index] |= bits[lower];
      end
    end
    return below;
  endfunction

  // PRIORITY SELECT
  // Two lowest-set-bit picks run in parallel, one over the requesters behind the pointer and one
  // over all of them, in place of a rotate. Each pick is built from ORs, because a decrement here
  // was built as a ripple borrow chain that missed the clock at N=64.
  assign masked_request = request & after_last_q;
  assign masked_below = any_below(masked_request);
  assign request_below = any_below(request);
  assign use_masked = (masked_request != '0);
  assign grant = use_masked ? (masked_request & ~masked_below) : (request & ~request_below);
  assign grant_valid = (request != '0);

  always_comb begin
    grant_index = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (grant[index]) begin
        grant_index |= IndexWidth'(index);
      end
    end
  end

  // POINTER
  // The requesters behind the grant are those with a requester under them in the chosen vector.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_last_q <= '1;
    end else if (advance && grant_valid) begin
      after_last_q <= use_masked ? masked_below : request_below;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (N == 0) begin : gen_size_check
    $error("jun_rr_arb: N must be at least 1");
  end

  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Inputs and grant
  controls_known :
  assert property (!$isunknown({request, advance}))
  else $error("jun_rr_arb: request or advance unknown");

  grant_one_hot :
  assert property ($onehot0(grant) && (grant_valid == (grant != '0)))
  else $error("jun_rr_arb: grant %b is not one-hot", grant);

  grant_within_request :
  assert property ((grant & ~request) == '0)
  else $error("jun_rr_arb: grant %b outside request %b", grant, request);

  index_matches_grant :
  assert property (grant_valid |-> grant[grant_index])
  else $error("jun_rr_arb: index %0d does not match grant %b", grant_index, grant);

  advance_needs_grant :
  assert property (advance |-> grant_valid)
  else $error("jun_rr_arb: advance without a grant");

  // Fairness
  // A requester that holds its request is passed over by fewer than N taken grants.
  logic [N-1:0][IndexWidth:0] passed_over_q;
  logic [N-1:0]               passed_over_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over_q <= '0;
    end else begin
      for (int unsigned index = 0; index < N; index++) begin
        if (!request[index] || (advance && grant[index])) begin
          passed_over_q[index] <= '0;
        end else if (advance && !passed_over_limit[index]) begin
          passed_over_q[index] <= passed_over_q[index] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      passed_over_limit[index] = 32'(passed_over_q[index]) >= N;
    end
  end

  round_robin_fair :
  assert property (passed_over_limit == '0)
  else $error("jun_rr_arb: requesters %b passed over %0d times", passed_over_limit, N);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
