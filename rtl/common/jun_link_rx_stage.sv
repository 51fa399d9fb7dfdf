// Receive side of one credited link channel followed by a register stage for the popped flit.
module jun_link_rx_stage #(
    parameter type FLIT_T = logic [7:0],
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic enable,  // credits are given only while high

    input  logic  flit_valid,
    input  FLIT_T flit,
    output logic  credit_return,

    // Head of the buffer, popped in a cycle where ready is high
    input  logic  ready,
    output logic  head_valid,
    output FLIT_T head_flit,
    output logic  pop,

    // Flit popped in the cycle before
    output logic  taken_valid,
    output FLIT_T taken_flit
);

  jun_link_rx #(
      .FLIT_T(FLIT_T),
      .DEPTH (DEPTH)
  ) u_rx (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .flit_valid   (flit_valid),
      .flit         (flit),
      .credit_return(credit_return),
      .out_valid    (head_valid),
      .out_ready    (ready),
      .out_flit     (head_flit)
  );

  assign pop = head_valid && ready;

  // STAGE
  // The flit register has no reset, because taken_valid qualifies it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
    end else begin
      taken_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      taken_flit <= head_flit;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); taken_follows_pop :
  assert property (taken_valid == $past(pop))
  else $error("jun_link_rx_stage: taken flit without a pop");

  ready_known :
  assert property (!$isunknown(ready))
  else $error("jun_link_rx_stage: ready unknown");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
