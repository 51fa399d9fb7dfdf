// Reset held in the first cycle of a proof and never again.
module fv_reset (
    input  logic clk,
    input  logic rst_n,
    output logic reset_done
);

  logic reset_done_q = 1'b0;

  always_ff @(posedge clk) reset_done_q <= 1'b1;

  always_comb begin
    if (!reset_done_q) assume (!rst_n);
    else assume (rst_n);
  end

  assign reset_done = reset_done_q;

endmodule
