// Small flop-based FIFO with valid/ready on both sides.
module jun_fifo #(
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

  localparam int unsigned PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [CountWidth-1:0] Full = CountWidth'(DEPTH);
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(DEPTH - 1);

  T                        storage         [DEPTH];
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [  CountWidth-1:0] count_q;
  logic                    push;
  logic                    pop;

  // HANDSHAKE
  assign in_ready  = (count_q != Full);
  assign out_valid = (count_q != '0);
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign out_data  = storage[read_pointer_q];
  assign count     = count_q;

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_pointer_q] <= in_data;
    end
  end

  // POINTERS AND COUNT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LastEntry) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == LastEntry) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (DEPTH == 0) begin : gen_depth_check
    $error("jun_fifo: DEPTH must be at least 1");
  end

  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Inputs and count
  controls_known :
  assert property (!$isunknown({in_valid, out_ready}))
  else $error("jun_fifo: in_valid or out_ready unknown");

  no_push_when_full :
  assert property (push |-> count_q < Full)
  else $error("jun_fifo: push accepted while full");

  no_pop_when_empty :
  assert property (pop |-> count_q != '0)
  else $error("jun_fifo: pop while empty");

  count_follows_handshakes :
  assert property (1'b1 |=> count_q == $past(count_q) + $past(push) - $past(pop))
  else $error("jun_fifo: count does not follow push and pop");

  output_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("jun_fifo: head entry changed before it was taken");

  // Only where the count register can hold a value above DEPTH.
  if (DEPTH < 2 ** CountWidth - 1) begin : gen_count_bound
    count_in_range :
    assert property (count_q <= Full)
    else $error("jun_fifo: count %0d above depth %0d", count_q, DEPTH);
  end

  // Order
  // A reference queue holds the pushed words, so every pop must return its oldest word.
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

  words_in_order :
  assert property (out_valid |-> model_size != 0 && out_data == model_head)
  else $error("jun_fifo: head word is not the oldest pushed word");

  words_counted :
  assert property (model_size == 32'(count_q))
  else $error("jun_fifo: count %0d, %0d words pushed and not popped", count_q, model_size);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
