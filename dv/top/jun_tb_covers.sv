// Cover properties on internal signals of the slice that directed tests must reach.
module jun_tb_covers #(
    parameter jun_pkg::jun_cfg_t CFG = jun_pkg::JUN_CFG_DEFAULT
) (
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

  // PASS OUTCOME OF COPYBACKS AND READS
  // SLC hit or miss of every request pass that is not replayed, as jun_pass decides it in P3

  cover property (@(posedge clk) disable iff (!rst_n) tb_jun_hn.dut.u_pass.result_valid
      && tb_jun_hn.dut.u_pass.kind == PASS_REQUEST
      && tb_jun_hn.dut.u_pass.opcode inside {WRITE_BACK_FULL, READ_UNIQUE}) begin
    string name;
    name = $sampled(tb_jun_hn.dut.u_pass.opcode) == WRITE_BACK_FULL ? "write_back_full" : "read_unique";
    if ($sampled(tb_jun_hn.dut.u_pass.slc_hit)) hits[{name, "_slc_hits"}]++;
    else hits[{name, "_slc_misses"}]++;
  end

  // SLC DATA PATH
  // Cycles the shared request port waits on a full bank queue, and what each bank head waits on

  cover property (@(posedge clk) disable iff (!rst_n)
      tb_jun_hn.dut.slc_req_valid && !tb_jun_hn.dut.slc_req_ready)
    hits["slc_port_blocked"]++;

  cover property (@(posedge clk) disable iff (!rst_n)
      tb_jun_hn.dut.u_slc_data.store_req_valid && !tb_jun_hn.dut.u_slc_data.store_req_ready)
    hits["slc_fetch_blocked"]++;

  for (genvar bank = 0; bank < CFG.slc_data_banks; bank++) begin : gen_slc_bank
    // a head write whose line has not arrived
    cover property (@(posedge clk) disable iff (!rst_n)
        tb_jun_hn.dut.u_slc_data.head_valid[bank] && tb_jun_hn.dut.u_slc_data.head[bank].write
        && !tb_jun_hn.dut.u_slc_data.gen_bank[bank].busy_q
        && !tb_jun_hn.dut.u_slc_data.gen_bank[bank].line_in_q)
      hits["slc_write_line_waits"]++;

    // a head read behind both of the bank's return registers
    cover property (@(posedge clk) disable iff (!rst_n)
        tb_jun_hn.dut.u_slc_data.head_valid[bank] && !tb_jun_hn.dut.u_slc_data.head[bank].write
        && !tb_jun_hn.dut.u_slc_data.gen_bank[bank].busy_q
        && !tb_jun_hn.dut.u_slc_data.return_room[bank])
      hits["slc_read_return_waits"]++;

    cover property (@(posedge clk) disable iff (!rst_n)
        !tb_jun_hn.dut.u_slc_data.head_valid[bank])
      hits["slc_bank_empty"]++;
  end

  // RN TIMEOUT RECORDS
  // A report of an ended RN wait taken after its tracker entry was released, and after the
  // entry was given out again. Each entry is followed from the end of a wait to the next take
  // of its report.

  logic [TRACKER_MAX-1:0] wait_ended_q;
  logic [TRACKER_MAX-1:0] released_q;
  logic [TRACKER_MAX-1:0] reused_q;
  logic [TRACKER_MAX-1:0] report_taken;

  always_comb begin
    for (int entry = 0; entry < TRACKER_MAX; entry++) begin
      report_taken[entry] = tb_jun_hn.dut.u_ras.timeout_valid && tb_jun_hn.dut.u_ras.timeout_ready
          && 32'(tb_jun_hn.dut.u_ras.timeout_owner) == entry;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < TRACKER_MAX; entry++) begin
      if (!rst_n || report_taken[entry]) begin
        wait_ended_q[entry] <= 1'b0;
        released_q[entry]   <= 1'b0;
        reused_q[entry]     <= 1'b0;
      end else begin
        if (tb_jun_hn.dut.u_ras.u_wdog.rn_expire[entry] != '0) wait_ended_q[entry] <= 1'b1;
        if (tb_jun_hn.dut.release_valid && 32'(tb_jun_hn.dut.release_entry) == entry &&
            (wait_ended_q[entry] || tb_jun_hn.dut.u_ras.u_wdog.rn_expire[entry] != '0))
          released_q[entry] <= 1'b1;
        if (tb_jun_hn.dut.alloc_valid && 32'(tb_jun_hn.dut.alloc_entry) == entry && released_q[entry])
          reused_q[entry] <= 1'b1;
      end
    end
  end

  cover property (@(posedge clk) disable iff (!rst_n) (report_taken & released_q) != '0)
    hits["rn_timeout_entry_released"]++;

  cover property (@(posedge clk) disable iff (!rst_n) (report_taken & reused_q) != '0)
    hits["rn_timeout_entry_reused"]++;

  class counts_of_dut extends tb_cover_counts;
    virtual function int count(string name);
      return hits.exists(name) ? hits[name] : 0;
    endfunction
  endclass

  counts_of_dut counts = new();
endmodule
