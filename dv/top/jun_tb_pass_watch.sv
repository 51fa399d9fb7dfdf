// Logs every pass that reads the SF and SLC tag rows, for the flip tests.
module jun_tb_pass_watch (
    input logic clk,
    input logic rst_n
);
  import jun_pkg::*;
  import jun_tb_pkg::*;

  initial pass_log = new();

  // The pick register drives the row addresses in P0, and the rows are read at
  // the edge that ends P0. Init passes read nothing.
  always @(posedge clk) begin
    pass_log.edge_count++;
    if (rst_n && tb_jun_hn.dut.u_sf.pass_valid && tb_jun_hn.dut.u_sf.pass_req.kind != PASS_INIT)
      pass_log.add(tb_jun_hn.dut.u_sf.pass_req.kind, tb_jun_hn.dut.u_sf.pass_req.line_addr);
  end
endmodule
