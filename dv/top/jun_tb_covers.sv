// Cover properties on internal signals of the slice that directed tests must reach.
module jun_tb_covers (
    input logic clk,
    input logic rst_n
);
  import jun_pkg::*;
  import jun_tb_pkg::*;

  int hits[string];

  // SLC TAG PIPELINE

  // a tag write waits in the held slot while a P0 read has its bank
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_jun_hn.dut.u_slc_tag.held_write_q && !tb_jun_hn.dut.u_slc_tag.held_stored)
    hits["tag_write_waits"]++;

  cover property (@(posedge clk) disable iff (!rst_n) tb_jun_hn.dut.u_slc_tag.p2_bypass_q)
    hits["tag_read_bypass"]++;

  class counts_of_dut extends tb_cover_counts;
    virtual function int count(string name);
      return hits.exists(name) ? hits[name] : 0;
    endfunction
  endclass

  counts_of_dut counts = new();
endmodule
