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
      tb_jun_hn.dut.u_slc_tag.u_store.held_write_q && !tb_jun_hn.dut.u_slc_tag.u_store.held_stored)
    hits["tag_write_waits"]++;

  cover property (@(posedge clk) disable iff (!rst_n) tb_jun_hn.dut.u_slc_tag.u_store.p2_bypass_q)
    hits["tag_read_bypass"]++;

  // line of the passes in P1 and P2, from the pass in P0
  logic [LINE_ADDR_W-1:0] p1_line;
  logic [LINE_ADDR_W-1:0] p2_line;
  always_ff @(posedge clk) begin
    p1_line <= tb_jun_hn.dut.u_slc_tag.pass_req.line_addr;
    p2_line <= p1_line;
  end

  // the pLRU choice of a pass in P2 is a held way, counted per line too
  cover property (@(posedge clk) disable iff (!rst_n) tb_jun_hn.dut.u_slc_tag.held_ways[plru_victim(
      tb_jun_hn.dut.u_slc_tag.p2_tree, '1
  )]) begin
    hits["slc_victim_held"]++;
    hits[$sformatf("slc_victim_held %h", $sampled(p2_line))]++;
  end

  // TRACKER OCCUPANCY
  // Entries stay valid past their last message at the ports, so occupancy is summed
  // from the tracker's own valid vector

  cover property (@(posedge clk) disable iff (!rst_n) tb_jun_hn.dut.u_pocq.entry_valid != '0) begin
    hits["tracker_busy_cycles"]++;
    hits["tracker_entry_cycles"] += $countones($sampled(tb_jun_hn.dut.u_pocq.entry_valid));
  end

  cover property (@(posedge clk) disable iff (!rst_n) $countones(
      tb_jun_hn.dut.u_pocq.entry_valid
  ) == tb_jun_hn.CFG.tracker_depth)
    hits["tracker_full_cycles"]++;

  class counts_of_dut extends tb_cover_counts;
    virtual function int count(string name);
      return hits.exists(name) ? hits[name] : 0;
    endfunction
  endclass

  counts_of_dut counts = new();
endmodule
