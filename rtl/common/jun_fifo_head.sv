// FIFO whose head entry is held in a register, with the same timing as jun_fifo.
module jun_fifo_head #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data,

    output logic [CountWidth-1:0] count
);

  localparam int unsigned TailDepth = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int unsigned TailCountWidth = $clog2(TailDepth + 1);

  logic                      head_valid_q;
  T                          head_q;

  // TAIL
  // The entries behind the head wait in a FIFO whose read mux feeds only the head register, so
  // the logic reading out_data starts from a flop instead of from a read pointer.
  logic                      tail_push;
  logic                      tail_ready;
  logic                      tail_valid;
  logic                      tail_pop;
  T                          tail_data;
  logic [TailCountWidth-1:0] tail_count;

  jun_fifo #(
      .T    (T),
      .DEPTH(TailDepth)
  ) u_tail (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tail_push),
      .in_ready (tail_ready),
      .in_data  (in_data),
      .out_valid(tail_valid),
      .out_ready(tail_pop),
      .out_data (tail_data),
      .count    (tail_count)
  );

  // HEAD
  // A free head takes the oldest tail entry, or the arriving entry when the tail is empty.
  logic push;
  logic pop;
  logic head_free;
  logic load_arrival;

  assign in_ready = (DEPTH > 1) ? tail_ready : !head_valid_q;
  assign push = in_valid && in_ready;
  assign pop = head_valid_q && out_ready;
  assign head_free = !head_valid_q || pop;
  assign tail_pop = head_free && tail_valid;
  assign load_arrival = head_free && !tail_valid && push;
  assign tail_push = push && !load_arrival;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= tail_valid || push;
    end
  end

  // The head register has no reset, because head_valid_q qualifies it.
  always_ff @(posedge clk) begin
    if (tail_pop) begin
      head_q <= tail_data;
    end else if (load_arrival) begin
      head_q <= in_data;
    end
  end

  assign out_valid = head_valid_q;
  assign out_data  = head_q;
  assign count     = CountWidth'(head_valid_q) + CountWidth'(tail_count);

  // ASSERTIONS
`ifndef SYNTHESIS
  if (DEPTH == 0) begin : gen_depth_check
    $error("jun_fifo_head: DEPTH must be at least 1");
  end

  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); controls_known :
  assert property (!$isunknown({in_valid, out_ready}))
  else $error("jun_fifo_head: in_valid or out_ready unknown");

  tail_push_has_space :
  assert property (tail_push |-> tail_ready)
  else $error("jun_fifo_head: tail push while full");

  tail_behind_head :
  assert property (tail_valid |-> head_valid_q)
  else $error("jun_fifo_head: tail holds an entry while the head is empty");

  count_in_range :
  assert property (32'(count) <= DEPTH)
  else $error("jun_fifo_head: count %0d above depth %0d", count, DEPTH);

  output_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("jun_fifo_head: head entry changed before it was taken");

  // Order
  // A reference queue holds the pushed entries, so the head must be its oldest entry.
  T            model_q    [$];
  T            model_head;
  int unsigned model_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      if (pop) void'(model_q.pop_front());
      if (push) model_q.push_back(in_data);
    end
  end

  always_comb begin
    model_size = model_q.size();
    model_head = (model_size != 0) ? model_q[0] : out_data;
  end

  entries_in_order :
  assert property (out_valid |-> model_size != 0 && out_data == model_head)
  else $error("jun_fifo_head: head entry is not the oldest one pushed");

  entries_counted :
  assert property (model_size == 32'(count))
  else $error("jun_fifo_head: count %0d, %0d entries pushed and not popped", count, model_size);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
