// Receive side of one credited link channel.
module jun_link_rx #(
    parameter type FLIT_T = logic [7:0],
    parameter int unsigned DEPTH = 8,
    parameter bit HEAD_REGISTER = 1'b0  // head flit held in a register, for a long decode behind it
) (
    input logic clk,
    input logic rst_n,

    input logic enable,  // credits are given only while high

    input  logic  flit_valid,
    input  FLIT_T flit,
    output logic  credit_return, // one pulse per credit

    output logic  out_valid,
    input  logic  out_ready,
    output FLIT_T out_flit
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam logic [CountWidth-1:0] Slots = CountWidth'(DEPTH);

  logic [CountWidth-1:0] owed_q;  // buffer slots not yet offered to the transmitter
  logic [CountWidth-1:0] buffer_count;
  logic                  buffer_ready;
  logic                  issue;
  logic                  pop;

  // BUFFER
  if (HEAD_REGISTER) begin : gen_head_register
    jun_fifo_head #(
        .T    (FLIT_T),
        .DEPTH(DEPTH)
    ) u_buffer (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (flit_valid),
        .in_ready (buffer_ready),
        .in_data  (flit),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_flit),
        .count    (buffer_count)
    );
  end else begin : gen_buffer
    jun_fifo #(
        .T    (FLIT_T),
        .DEPTH(DEPTH)
    ) u_buffer (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (flit_valid),
        .in_ready (buffer_ready),
        .in_data  (flit),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_flit),
        .count    (buffer_count)
    );
  end

  assign pop   = out_valid && out_ready;

  // CREDITS
  // Reset leaves every slot owed, so DEPTH credits go out one per cycle once enable rises. A slot
  // freed by a pop is offered in the same cycle, which keeps one cycle off the credit loop.
  assign issue = enable && (owed_q != '0 || pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q        <= Slots;
      credit_return <= 1'b0;
    end else begin
      credit_return <= issue;
      if (issue && !pop) begin
        owed_q <= owed_q - 1'b1;
      end else if (pop && !issue) begin
        owed_q <= owed_q + 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (DEPTH == 0 || DEPTH > 15) begin : gen_depth_check
    $error("jun_link_rx: DEPTH must be 1 to 15");
  end

  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Inputs and credits
  controls_known :
  assert property (!$isunknown({enable, flit_valid}))
  else $error("jun_link_rx: enable or flit_valid unknown");

  flit_needs_credit :
  assert property (flit_valid |-> 32'(owed_q) + 32'(buffer_count) < DEPTH && buffer_ready)
  else $error("jun_link_rx: flit arrived with no credit outstanding");

  credits_conserved :
  assert property (32'(owed_q) + 32'(buffer_count) <= DEPTH)
  else $error("jun_link_rx: %0d owed and %0d buffered exceed depth", owed_q, buffer_count);

  // Every buffer place is owed, on its way, held by the transmitter or filled. The transmitter
  // holds the credits returned less the flits received.
  logic [31:0] partner_credits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partner_credits_q <= '0;
    end else begin
      partner_credits_q <= partner_credits_q + 32'(credit_return) - 32'(flit_valid);
    end
  end

  credits_accounted :
  assert property (32'(owed_q) + 32'(credit_return) + partner_credits_q + 32'(buffer_count)
                   == DEPTH)
  else
    $error(
        "jun_link_rx: %0d owed, %0d on the link and %0d buffered for a depth of %0d",
        owed_q,
        partner_credits_q + 32'(credit_return),
        buffer_count,
        DEPTH
    );

  owed_credit_sent :
  assert property (enable && owed_q != '0 |=> credit_return)
  else $error("jun_link_rx: owed credit held back while enabled");

  credit_after_enable :
  assert property (credit_return |-> $past(enable))
  else $error("jun_link_rx: credit returned while not enabled");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
