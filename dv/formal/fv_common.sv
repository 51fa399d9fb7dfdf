// Formal harness of the shared FIFO and round-robin arbiter.
module fv_common (
    input logic clk,
    input logic rst_n,

    // FIFO stimulus
    input logic in_valid,
    input logic out_ready,

    // Arbiter stimulus
    input logic [7:0] request_offer,
    input logic       advance_offer
);

  localparam int unsigned FIFO_DEPTH = 3;
  localparam int unsigned ARB_N = 8;

  // RESET
  logic reset_done_q;

  fv_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_done(reset_done_q)
  );

  // FIFO
  // Each pushed word is its push number, so the pops must count up one by one.
  logic       in_ready;
  logic       out_valid;
  logic [7:0] out_data;
  logic [1:0] count;
  logic [7:0] pushed_q;
  logic [7:0] popped_q;
  logic       push;
  logic       pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  jun_fifo #(
      .T    (logic [7:0]),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (pushed_q),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      if (push) pushed_q <= pushed_q + 1'b1;
      if (pop) popped_q <= popped_q + 1'b1;
    end
  end

  logic [7:0] held;

  assign held = pushed_q - popped_q;

  always_comb begin
    if (reset_done_q && rst_n) begin
      // Words leave in push order, each exactly once
      if (out_valid) a_fifo_order : assert (out_data == popped_q);

      // Every held word is counted and shown, and room is refused only when full
      a_fifo_count : assert (held <= 8'(FIFO_DEPTH) && 8'(count) == held);
      a_fifo_flags : assert (out_valid == (held != '0) && in_ready == (held != 8'(FIFO_DEPTH)));
    end
  end

  // ARBITER
  // The arbiter is advanced only on a grant. A requester that holds its request is
  // passed over by at most N - 1 taken grants.
  logic [ARB_N-1:0] grant;
  logic [2:0]       grant_index;
  logic             grant_valid;
  logic             advance;
  logic [ARB_N-1:0][3:0] passed_over_q;

  assign advance = advance_offer && grant_valid;

  jun_rr_arb #(
      .N(ARB_N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request_offer),
      .advance    (advance),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over_q <= '0;
    end else begin
      for (int i = 0; i < ARB_N; i++) begin
        if (!request_offer[i] || (advance && grant[i])) passed_over_q[i] <= '0;
        else if (advance && passed_over_q[i] != '1) passed_over_q[i] <= passed_over_q[i] + 1'b1;
      end
    end
  end

  always_comb begin
    if (reset_done_q && rst_n) begin
      a_arb_grant : assert ((grant & ~request_offer) == '0 && (grant & (grant - 1'b1)) == '0
                            && grant_valid == (request_offer != '0));
      if (grant_valid) a_arb_index : assert (grant[grant_index]);
      for (int i = 0; i < ARB_N; i++) begin
        assert (int'(passed_over_q[i]) < ARB_N);
      end
    end
  end

endmodule
