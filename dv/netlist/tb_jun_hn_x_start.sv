// Reset of the synthesized slice from unknown state, with every input held idle.
module tb_jun_hn_x_start;
  import jun_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RUN_CYCLES = 4500;  // past the 4,112-cycle init sweep and its credits
  localparam int unsigned RECEIVE_CHANNELS = 5;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic txrsp_flit_valid;
  logic txdat_flit_valid;
  logic txsnp_flit_valid;
  logic sn_txreq_flit_valid;
  logic sn_txdat_flit_valid;
  logic [RECEIVE_CHANNELS-1:0] credit_returns;
  rsp_flit_t txrsp_flit;
  dat_flit_t txdat_flit;
  snp_flit_t txsnp_flit;
  req_flit_t sn_txreq_flit;
  dat_flit_t sn_txdat_flit;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq_err;

  // DESIGN

  jun_hn dut (
      .clk(clk),
      .rst_n(rst_n),
      .rxreq_flit_valid(1'b0),
      .rxreq_flit('0),
      .rxreq_credit_return(credit_returns[0]),
      .rxrsp_flit_valid(1'b0),
      .rxrsp_flit('0),
      .rxrsp_credit_return(credit_returns[1]),
      .rxdat_flit_valid(1'b0),
      .rxdat_flit('0),
      .rxdat_credit_return(credit_returns[2]),
      .txrsp_flit_valid(txrsp_flit_valid),
      .txrsp_flit(txrsp_flit),
      .txrsp_credit_return(1'b0),
      .txdat_flit_valid(txdat_flit_valid),
      .txdat_flit(txdat_flit),
      .txdat_credit_return(1'b0),
      .txsnp_flit_valid(txsnp_flit_valid),
      .txsnp_flit(txsnp_flit),
      .txsnp_credit_return(1'b0),
      .sn_txreq_flit_valid(sn_txreq_flit_valid),
      .sn_txreq_flit(sn_txreq_flit),
      .sn_txreq_credit_return(1'b0),
      .sn_txdat_flit_valid(sn_txdat_flit_valid),
      .sn_txdat_flit(sn_txdat_flit),
      .sn_txdat_credit_return(1'b0),
      .sn_rxrsp_flit_valid(1'b0),
      .sn_rxrsp_flit('0),
      .sn_rxrsp_credit_return(credit_returns[3]),
      .sn_rxdat_flit_valid(1'b0),
      .sn_rxdat_flit('0),
      .sn_rxdat_credit_return(credit_returns[4]),
      .psel(1'b0),
      .penable(1'b0),
      .pwrite(1'b0),
      .paddr('0),
      .pwdata('0),
      .pprot('0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq_err(irq_err)
  );

  jun_tb_known_outputs u_known_outputs (
      .clk(clk),
      .rst_n(rst_n),
      .controls({
        txrsp_flit_valid,
        txdat_flit_valid,
        txsnp_flit_valid,
        sn_txreq_flit_valid,
        sn_txdat_flit_valid,
        credit_returns,
        pready,
        pslverr,
        irq_err
      })
  );

  // STIMULUS
  // rst_n itself starts unknown and falls after 1 ns, before the first clock edge

  int unsigned credits[RECEIVE_CHANNELS];
  int unsigned errors;
  int unsigned checks;
  int unsigned edge_count;  // rising edges with rst_n high, edge 1 the first

  initial begin
    rst_n = 1'bx;
    #1 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (RUN_CYCLES) @(negedge clk);
    finish();
  end

  // Credits given after the init sweep, and pready from edge 3
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (edge_count >= 3 && pready !== 1'b1) begin
        errors++;
        if (errors <= 10) $error("%0t: pready %b at edge %0d", $time, pready, edge_count);
      end
      if (edge_count < 3 && pready !== 1'b0) begin
        errors++;
        if (errors <= 10) $error("%0t: pready %b before edge 3", $time, pready);
      end
      checks++;
      foreach (credits[channel]) if (credit_returns[channel] === 1'b1) credits[channel]++;
    end
  end

  always @(posedge clk) if (rst_n === 1'b1) edge_count++;

  task automatic finish();
    string channels[RECEIVE_CHANNELS] = '{"RXREQ", "RXRSP", "RXDAT", "SN RXRSP", "SN RXDAT"};
    foreach (credits[channel]) begin
      if (credits[channel] != JUN_CFG_DEFAULT.link_depth) begin
        errors++;
        $error("%s returned %0d credits after reset, expected %0d", channels[channel],
               credits[channel], JUN_CFG_DEFAULT.link_depth);
      end
      checks++;
    end
    errors += u_known_outputs.errors;
    checks += u_known_outputs.checks;
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask
endmodule
