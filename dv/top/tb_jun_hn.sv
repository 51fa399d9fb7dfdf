// Top-level testbench of the home node slice, one test per run chosen by +test=NAME.
`ifndef JUN_TB_RN_COUNT
`define JUN_TB_RN_COUNT 16
`endif
`ifndef JUN_TB_TRACKER_DEPTH
`define JUN_TB_TRACKER_DEPTH 64
`endif
`ifndef JUN_TB_SF_SETS
`define JUN_TB_SF_SETS 4096
`endif

// The bind below names it too, because a netlist's jun_hn has no CFG of its own
`define JUN_TB_CFG '{ \
    rn_count: `JUN_TB_RN_COUNT, \
    tracker_depth: `JUN_TB_TRACKER_DEPTH, \
    sf_sets: `JUN_TB_SF_SETS, \
    sf_ways: jun_pkg::JUN_CFG_DEFAULT.sf_ways, \
    sf_banks: jun_pkg::JUN_CFG_DEFAULT.sf_banks, \
    sf_victim_depth: jun_pkg::JUN_CFG_DEFAULT.sf_victim_depth, \
    slc_sets: jun_pkg::JUN_CFG_DEFAULT.slc_sets, \
    slc_ways: jun_pkg::JUN_CFG_DEFAULT.slc_ways, \
    slc_tag_banks: jun_pkg::JUN_CFG_DEFAULT.slc_tag_banks, \
    slc_data_banks: jun_pkg::JUN_CFG_DEFAULT.slc_data_banks, \
    evict_depth: jun_pkg::JUN_CFG_DEFAULT.evict_depth, \
    sn_slots: jun_pkg::JUN_CFG_DEFAULT.sn_slots, \
    link_depth: jun_pkg::JUN_CFG_DEFAULT.link_depth, \
    excl_entries: jun_pkg::JUN_CFG_DEFAULT.excl_entries, \
    error_records: jun_pkg::JUN_CFG_DEFAULT.error_records, \
    hn_node_id: jun_pkg::JUN_CFG_DEFAULT.hn_node_id, \
    sn_node_id: jun_pkg::JUN_CFG_DEFAULT.sn_node_id, \
    init_sets: jun_pkg::JUN_CFG_DEFAULT.init_sets \
}

module tb_jun_hn;
  import jun_pkg::*;
  import jun_tb_pkg::*;

  localparam jun_cfg_t CFG = `JUN_TB_CFG;

  localparam int unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned IDLE_LIMIT = 20_000;  // past the 4,096-cycle recovery bound

  logic clk = 1'b0;
  always #5 clk = ~clk;

  jun_hn_if bus (.clk(clk));

  // DESIGN

`ifdef JUN_TB_NETLIST
  jun_hn dut (
`else
  jun_hn #(
      .CFG(CFG)
  ) dut (
`endif
      .clk(clk),
      .rst_n(bus.rst_n),
      .rxreq_flit_valid(bus.rxreq_flit_valid),
      .rxreq_flit(bus.rxreq_flit),
      .rxreq_credit_return(bus.rxreq_credit_return),
      .rxrsp_flit_valid(bus.rxrsp_flit_valid),
      .rxrsp_flit(bus.rxrsp_flit),
      .rxrsp_credit_return(bus.rxrsp_credit_return),
      .rxdat_flit_valid(bus.rxdat_flit_valid),
      .rxdat_flit(bus.rxdat_flit),
      .rxdat_credit_return(bus.rxdat_credit_return),
      .txrsp_flit_valid(bus.txrsp_flit_valid),
      .txrsp_flit(bus.txrsp_flit),
      .txrsp_credit_return(bus.txrsp_credit_return),
      .txdat_flit_valid(bus.txdat_flit_valid),
      .txdat_flit(bus.txdat_flit),
      .txdat_credit_return(bus.txdat_credit_return),
      .txsnp_flit_valid(bus.txsnp_flit_valid),
      .txsnp_flit(bus.txsnp_flit),
      .txsnp_credit_return(bus.txsnp_credit_return),
      .sn_txreq_flit_valid(bus.sn_txreq_flit_valid),
      .sn_txreq_flit(bus.sn_txreq_flit),
      .sn_txreq_credit_return(bus.sn_txreq_credit_return),
      .sn_txdat_flit_valid(bus.sn_txdat_flit_valid),
      .sn_txdat_flit(bus.sn_txdat_flit),
      .sn_txdat_credit_return(bus.sn_txdat_credit_return),
      .sn_rxrsp_flit_valid(bus.sn_rxrsp_flit_valid),
      .sn_rxrsp_flit(bus.sn_rxrsp_flit),
      .sn_rxrsp_credit_return(bus.sn_rxrsp_credit_return),
      .sn_rxdat_flit_valid(bus.sn_rxdat_flit_valid),
      .sn_rxdat_flit(bus.sn_rxdat_flit),
      .sn_rxdat_credit_return(bus.sn_rxdat_credit_return),
      .psel(bus.psel),
      .penable(bus.penable),
      .pwrite(bus.pwrite),
      .paddr(bus.paddr),
      .pwdata(bus.pwdata),
      .pprot(bus.pprot),
      .prdata(bus.prdata),
      .pready(bus.pready),
      .pslverr(bus.pslverr),
      .irq_err(bus.irq_err)
  );

  bind jun_hn jun_hn_checker #(
      .CFG(`JUN_TB_CFG)
  ) u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .rxreq_flit_valid(rxreq_flit_valid),
      .rxreq_flit(rxreq_flit),
      .rxreq_credit_return(rxreq_credit_return),
      .rxrsp_flit_valid(rxrsp_flit_valid),
      .rxrsp_flit(rxrsp_flit),
      .rxrsp_credit_return(rxrsp_credit_return),
      .rxdat_flit_valid(rxdat_flit_valid),
      .rxdat_flit(rxdat_flit),
      .rxdat_credit_return(rxdat_credit_return),
      .txrsp_flit_valid(txrsp_flit_valid),
      .txrsp_flit(txrsp_flit),
      .txrsp_credit_return(txrsp_credit_return),
      .txdat_flit_valid(txdat_flit_valid),
      .txdat_flit(txdat_flit),
      .txdat_credit_return(txdat_credit_return),
      .txsnp_flit_valid(txsnp_flit_valid),
      .txsnp_flit(txsnp_flit),
      .txsnp_credit_return(txsnp_credit_return),
      .sn_txreq_flit_valid(sn_txreq_flit_valid),
      .sn_txreq_flit(sn_txreq_flit),
      .sn_txreq_credit_return(sn_txreq_credit_return),
      .sn_txdat_flit_valid(sn_txdat_flit_valid),
      .sn_txdat_flit(sn_txdat_flit),
      .sn_txdat_credit_return(sn_txdat_credit_return),
      .sn_rxrsp_flit_valid(sn_rxrsp_flit_valid),
      .sn_rxrsp_flit(sn_rxrsp_flit),
      .sn_rxrsp_credit_return(sn_rxrsp_credit_return),
      .sn_rxdat_flit_valid(sn_rxdat_flit_valid),
      .sn_rxdat_flit(sn_rxdat_flit),
      .sn_rxdat_credit_return(sn_rxdat_credit_return),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq_err(irq_err)
  );

  // NETLIST RUNS
  // A netlist keeps neither the RAM wrappers nor the signals that the backdoor and
  // the covers name, so its runs have neither and check the control outputs for x.
`ifdef JUN_TB_NETLIST
  jun_tb_known_outputs u_known_outputs (
      .clk     (clk),
      .rst_n   (bus.rst_n),
      .controls({
        bus.txrsp_flit_valid,
        bus.txdat_flit_valid,
        bus.txsnp_flit_valid,
        bus.sn_txreq_flit_valid,
        bus.sn_txdat_flit_valid,
        bus.rxreq_credit_return,
        bus.rxrsp_credit_return,
        bus.rxdat_credit_return,
        bus.sn_rxrsp_credit_return,
        bus.sn_rxdat_credit_return,
        bus.pready,
        bus.pslverr,
        bus.irq_err
      })
  );
`else
  bind jun_pocq_pick jun_tb_pick_wait #(
      .CFG(CFG)
  ) u_pick_wait (
      .clk(clk),
      .rst_n(rst_n),
      .entry_ready(entry_ready),
      .second_request(second_request),
      .victim_request(victim_request),
      .putback_request(putback_request),
      .request_pick(request_pick)
  );

  bind jun_sn jun_tb_sn_slots #(
      .CFG(CFG)
  ) u_sn_slots (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_valid          (req_valid),
      .req_ready          (req_ready),
      .req                (req),
      .req_txn_id         (req_txn_id),
      .evict_write_ready  (evict_write_ready),
      .evict_write_index  (evict_write_index),
      .evict_write_line   (evict_write_line),
      .evict_write_reissue(evict_write_reissue),
      .open_valid         (open_valid),
      .open_resend        (open_resend),
      .open_slot          (alloc_slot),
      .open_txn           (u_issue.open_txn),
      .owner_release_valid(owner_release_valid),
      .owner_release_entry(owner_release_entry),
      .rsp_take           (rsp_take),
      .rsp_slot           (rsp_slot),
      .rsp                (rsp_q),
      .dat_take           (dat_take),
      .dat_slot           (dat_slot),
      .dat                (dat_q),
      .send_take_valid    (send_take_valid),
      .send_take_slot     (send_take_slot),
      .sent_hits          (sent_hits),
      .abort_taken        (abort_taken),
      .report_valid       (report_valid),
      .report_slot        (report_slot),
      .put_back_valid     (put_back_valid),
      .put_back_slot      (put_back_slot_q),
      .put_back_owner     (put_back_owner),
      .put_back_line      (put_back_line),
      .put_back_done      (put_back_done),
      .slot_free          (slot_free),
      .info               (info_q),
      .free_slots         (free_slots),
      .done_valid         (done_valid),
      .done_owner         (done_owner),
      .done_aborted       (done_aborted),
      .done_put_back      (done_put_back),
      .retry_valid        (retry_valid),
      .retry_owner        (retry_owner),
      .evict_done_valid   (evict_done_valid),
      .evict_done_index   (evict_done_index),
      .dbuf_read_valid    (dbuf_read_valid),
      .dbuf_read_line     (dbuf_read_line),
      .dbuf_write_valid   (dbuf_write_valid),
      .dbuf_write         (dbuf_write)
  );

  bind jun_wflow_down jun_tb_slc_wait #(
      .CFG(CFG)
  ) u_slc_wait (
      .clk(clk),
      .rst_n(rst_n),
      .slc_wants(slc_wants),
      .slc_grant(slc_grant),
      .slc_take(slc_take),
      .entry_slc_set(entry_slc_set),
      .victim_set(victim_set),
      .slc_bank_room(slc_bank_room)
  );

  bind jun_sf_victim jun_tb_victim_wait #(
      .CFG(CFG)
  ) u_victim_wait (
      .clk(clk),
      .rst_n(rst_n),
      .entry_valid(entry_valid),
      .snoop_valid(snoop_valid),
      .snoop_ready(snoop_ready),
      .snoop_id(snoop_id),
      .snoop_done_valid(snoop_done_valid),
      .snoop_done_id(snoop_done_id),
      .pass_request(pass_request),
      .pass_grant_valid(pass_grant_valid),
      .pass_grant_index(pass_grant_index),
      .replay_valid(replay_valid),
      .replay_index(replay_index),
      .replay_wait_evict(replay_wait_evict),
      .replay_evict_index(replay_evict_index),
      .evict_free(evict_free),
      .release_valid(release_valid),
      .release_index(release_index)
  );

  bind jun_slc_tag_evict jun_tb_evict_wait #(
      .CFG(CFG)
  ) u_evict_wait (
      .clk(clk),
      .rst_n(rst_n),
      .push_onehot(push_onehot),
      .owner_push(owner_push),
      .read_valid(read_valid),
      .read_ready(read_ready),
      .read_buffer_line(read_buffer_line),
      .read_putback(read_putback),
      .read_done_valid(read_done_valid),
      .read_done_buffer_line(read_done_buffer_line),
      .write_valid(write_valid),
      .write_ready(write_ready),
      .write_index(write_index),
      .write_done_valid(write_done_valid),
      .write_done_index(write_done_index),
      .write_done_error(write_done_error)
  );

  jun_tb_ram_backdoor u_ram_backdoor ();
  jun_tb_pass_watch u_pass_watch (
      .clk  (clk),
      .rst_n(bus.rst_n)
  );
  jun_tb_covers #(
      .CFG(CFG)
  ) u_covers (
      .clk  (clk),
      .rst_n(bus.rst_n)
  );
  // SF BACKDOOR
  // Reads the SF rows behind jun_ram_sp without disturbing them. A stored way is
  // {check, tag, presence, owner_valid, owner}, and a way is valid when a presence bit is set.
  localparam int unsigned SfSetWidth = $clog2(CFG.sf_sets);
  localparam int unsigned SfTagWidth = LINE_ADDR_W - SfSetWidth;
  localparam int unsigned SfDataWidth = SfTagWidth + RN_MAX + 1 + RN_ID_W;
  localparam int unsigned SfCodeWidth = SfDataWidth + secded_check_width(SfDataWidth);

  function automatic logic [2047:0] sf_row(input int bank, input int row);
    return 2048'(u_ram_backdoor.rows.peek(RAM_SF, bank, row));
  endfunction

  class tb_sf_peek extends tb_sf_backdoor;
    function bit read_line(input line_addr_t line, output logic [RN_MAX-1:0] presence,
                           output bit owner_valid, output int owner);
      logic [2047:0] row;
      int set;
      bit found;
      set = int'(line & line_addr_t'(CFG.sf_sets - 1));
      row = sf_row(set % CFG.sf_banks, set / CFG.sf_banks);
      presence = '0;
      owner_valid = 0;
      owner = 0;
      found = 0;
      for (int way = 0; way < CFG.sf_ways; way++) begin
        logic [SfDataWidth-1:0] data;
        logic [RN_MAX-1:0] way_presence;
        data = row[way*SfCodeWidth+:SfDataWidth];
        way_presence = data[RN_ID_W+1+:RN_MAX];
        if (way_presence == '0 || data[SfDataWidth-1-:SfTagWidth] != line[LINE_ADDR_W-1:SfSetWidth])
          continue;
        if (found) $error("SF backdoor: line %h held in two ways of set %0d", line, set);
        found = 1;
        presence = way_presence;
        owner_valid = data[RN_ID_W];
        owner = int'(data[RN_ID_W-1:0]);
      end
      return found;
    endfunction
  endclass
`endif

  // TEST

  jun_env     env;
  jun_tests   tests;
  tb_settings settings;
  string      test_name;

  initial begin
    int unsigned seed;
    tb_ram_flipper flipper;
    settings = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "write_unique_full_miss";
    if ($value$plusargs("seed=%d", seed)) settings.seed = seed;
    void'($urandom(settings.seed));
    settings.rn_count = CFG.rn_count;
    if ($test$plusargs("backpressure")) settings.credit_percent = 30;
    env   = new(bus, CFG, settings);
`ifdef JUN_TB_NETLIST
    env.scoreboard.netlist = 1;
`else
    flipper = new(u_ram_backdoor.rows, CFG);
    env.ram_backdoor = flipper;
    env.scoreboard.flipper = flipper;
    begin
      tb_sf_peek sf_peek;
      sf_peek = new();
      env.scoreboard.sf_backdoor = sf_peek;
    end
`endif
    tests = new(env);
`ifndef JUN_TB_NETLIST
    tests.checks.covers = u_covers.counts;
`endif
    $display("test %s, seed %0d, %0d RNs, tracker %0d, SF sets %0d", test_name, settings.seed,
             CFG.rn_count, CFG.tracker_depth, CFG.sf_sets);

    env.start();
    env.reset();
    env.wait_init_done();
    tests.run(test_name);
    env.drain();
    env.scoreboard.final_check();
    finish();
  end

  // WATCHDOG
  // A run ends when nothing leaves the slice for IDLE_LIMIT cycles while work is
  // outstanding, or at CYCLE_LIMIT.
  initial begin
    wait (env != null);
    forever begin
      @(posedge clk);
      if (env.cycle > CYCLE_LIMIT) begin
        env.error($sformatf("watchdog: %0d cycles", CYCLE_LIMIT));
        finish();
      end
      if (env.busy() && env.cycle - env.last_progress > IDLE_LIMIT) begin
        // A request the model has not yet seen accepted is not live in the model, so the RNs'
        // own count is given too
        int unanswered;
        unanswered = 0;
        foreach (env.rns[rn]) unanswered += env.rns[rn].outstanding.size();
        env.error($sformatf(
                  "watchdog: no progress for %0d cycles with work open, %0d transactions live, %0d requests unanswered at the RNs",
                  IDLE_LIMIT,
                  env.model.live_count() + env.model.downstream_live_count(),
                  unanswered
                  ));
        finish();
      end
    end
  end

  task automatic finish();
    int errors;
    int checks;
    errors = env.scoreboard.total_errors() + env.failed + int'(bound_check_errors);
    checks = env.scoreboard.total_checks();
`ifdef JUN_TB_NETLIST
    errors += u_known_outputs.errors;
    checks += u_known_outputs.checks;
`endif
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask
endmodule
