// Transmit side of one credited link channel.
module jun_link_tx #(
    parameter type FLIT_T = logic [7:0],
    parameter int unsigned MAX_CREDITS = 15
) (
    input logic clk,
    input logic rst_n,

    input  logic  in_valid,
    output logic  in_ready,  // a credit is held
    input  FLIT_T in_flit,

    output logic  flit_valid,
    output FLIT_T flit,
    input  logic  credit_return
);

  localparam int unsigned CreditWidth = $clog2(MAX_CREDITS + 1);
  localparam logic [CreditWidth-1:0] MaxCredits = CreditWidth'(MAX_CREDITS);

  logic [CreditWidth-1:0] credits_q;
  logic                   send;

  // CREDITS
  assign in_ready = (credits_q != '0);
  assign send     = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= '0;
    end else if (credit_return && !send) begin
      credits_q <= credits_q + 1'b1;
    end else if (send && !credit_return) begin
      credits_q <= credits_q - 1'b1;
    end
  end

  // FLIT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_valid <= 1'b0;
    end else begin
      flit_valid <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      flit <= in_flit;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (MAX_CREDITS == 0) begin : gen_credit_check
    $error("jun_link_tx: MAX_CREDITS must be at least 1");
  end

  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Inputs and credits
  controls_known :
  assert property (!$isunknown({in_valid, credit_return}))
  else $error("jun_link_tx: in_valid or credit_return unknown");

  no_credit_overflow :
  assert property (credit_return && !send |-> credits_q < MaxCredits)
  else $error("jun_link_tx: credit returned with %0d already held", credits_q);

  send_needs_credit :
  assert property (send |-> credits_q != '0)
  else $error("jun_link_tx: flit sent without a credit");

  // Credits held are those returned less those spent since reset
  logic [31:0] returned_less_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returned_less_sent_q <= '0;
    end else begin
      returned_less_sent_q <= returned_less_sent_q + 32'(credit_return) - 32'(send);
    end
  end

  credits_counted :
  assert property (32'(credits_q) == returned_less_sent_q)
  else
    $error(
        "jun_link_tx: %0d credits held, %0d returned and not spent", credits_q, returned_less_sent_q
    );
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
