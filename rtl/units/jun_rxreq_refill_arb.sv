// Round-robin pick over the overflowed retry pairs, with log-depth lowest-bit selects.
module jun_rxreq_refill_arb #(
    parameter int unsigned N = 64,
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

  // The pick is that of jun_rr_arb. The lowest-set-bit selects are built from prefix ORs in
  // log2(N) levels instead of a decrement, because synthesis turned the decrement into a ripple
  // chain that missed the clock ahead of the retry queue write.
  localparam int unsigned Levels = IndexWidth;

  logic [N-1:0] after_last_q;  // requesters behind the last taken grant
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_below;
  logic [N-1:0] request_below;
  logic         use_masked;

  // Bit i of the result is set when a bit of the argument under i is set
  function automatic logic [N-1:0] any_below(input logic [N-1:0] bits);
    logic [N-1:0] prefix;
    prefix = bits;
    for (int unsigned level = 0; level < Levels; level++) begin
      prefix = prefix | (prefix << (1 << level));
    end
    return prefix << 1;
  endfunction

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
  // The requesters above the grant are those with a requester below them in the chosen vector.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_last_q <= '1;
    end else if (advance && grant_valid) begin
      after_last_q <= use_masked ? masked_below : request_below;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); controls_known :
  assert property (!$isunknown({request, advance}))
  else $error("jun_rxreq_refill_arb: request or advance unknown");

  grant_one_hot :
  assert property ($onehot0(grant) && (grant_valid == (grant != '0)))
  else $error("jun_rxreq_refill_arb: grant %b is not one-hot", grant);

  grant_within_request :
  assert property ((grant & ~request) == '0)
  else $error("jun_rxreq_refill_arb: grant %b outside request %b", grant, request);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
