// Request register of a buffer: round robin over its ready entries, held until taken.
module jun_buffer_offer #(
    parameter int unsigned N = 8,
    localparam int unsigned IndexWidth = $clog2(N)
) (
    input logic clk,
    input logic rst_n,

    input logic [N-1:0] candidates,  // entries whose request is not yet taken

    output logic                  valid,
    input  logic                  ready,
    output logic [IndexWidth-1:0] index,
    output logic                  take
);

  // verilator lint_off UNUSEDSIGNAL
  logic [         N-1:0] grant;  // the index is used instead
  // verilator lint_on UNUSEDSIGNAL
  logic [         N-1:0] waiting;
  logic [IndexWidth-1:0] grant_index;
  logic                  grant_valid;
  logic                  offer_q;
  logic [IndexWidth-1:0] index_q;
  logic                  load;

  assign take = offer_q && ready;

  // The entry on offer is left out until it is taken
  always_comb begin
    for (int k = 0; k < N; k++) begin
      waiting[k] = candidates[k] && !(offer_q && index_q == IndexWidth'(k));
    end
  end

  jun_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (waiting),
      .advance    (load),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign load = grant_valid && (!offer_q || take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q <= 1'b0;
      index_q <= '0;
    end else if (load) begin
      offer_q <= 1'b1;
      index_q <= grant_index;
    end else if (take) begin
      offer_q <= 1'b0;
    end
  end

  assign valid = offer_q;
  assign index = index_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(index))
  else $error("%m: offer dropped or changed while waiting");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
