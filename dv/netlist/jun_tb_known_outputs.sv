// Checks the control outputs of a netlist run for unknown values in every cycle.
module jun_tb_known_outputs (
    input logic        clk,
    input logic        rst_n,
    input logic [12:0] controls  // flit valids, credit returns, pready, pslverr, irq_err
);

  localparam int unsigned REPORT_LIMIT = 10;
  localparam string NAMES[13] = '{
      "txrsp_flit_valid",
      "txdat_flit_valid",
      "txsnp_flit_valid",
      "sn_txreq_flit_valid",
      "sn_txdat_flit_valid",
      "rxreq_credit_return",
      "rxrsp_credit_return",
      "rxdat_credit_return",
      "sn_rxrsp_credit_return",
      "sn_rxdat_credit_return",
      "pready",
      "pslverr",
      "irq_err"
  };

  int unsigned checks;
  int unsigned errors;
  bit          reset_seen;

  function automatic void report(string text);
    errors++;
    if (errors <= REPORT_LIMIT) $error("%0t: %s", $time, text);
  endfunction

  // Outputs are sampled half a cycle after the edge that changed them. Checking starts
  // when rst_n first falls, because the outputs are unknown until then.
  always @(negedge clk) begin
    if (rst_n === 1'b0) reset_seen = 1;
    if (reset_seen) begin
      if ($isunknown(rst_n)) report("rst_n unknown");
      for (int index = 0; index < 13; index++) begin
        logic value;
        value = controls[12-index];
        if ($isunknown(value)) report($sformatf("%s is %b", NAMES[index], value));
        else if (rst_n === 1'b0 && value) report($sformatf("%s high in reset", NAMES[index]));
        checks++;
      end
    end
  end
endmodule
