// REGISTER AND RECORD TESTS

class jun_register_tests;
  jun_env env;
  jun_tests tests;
  jun_cfg_t cfg;

  localparam logic [11:0] EVT_CTRL = 12'h200;

  function new(jun_env env, jun_tests tests);
    this.env = env;
    this.tests = tests;
    cfg = env.cfg;
  endfunction

  task automatic run(string name, output bit found);
    found = 1;
    case (name)
      "event_counter_hold": event_counter_hold();
      "error_record_fill": error_record_fill();
      "victim_waits_for_eviction": victim_waits_for_eviction();
      default: found = 0;
    endcase
  endtask

  function void check(bit good, string text);
    if (good) env.scoreboard.checks++;
    else env.error(text);
  endfunction

  // EVENT COUNTERS

  task automatic counted_traffic(int index);
    tests.write_line(0, WRITE_UNIQUE_FULL, tests.line_address(index));
    tests.request(1, READ_ONCE, tests.line_address(index));
    env.drain();
  endtask

  // Counters cleared after enable is cleared stay at zero under traffic. The clear
  // is a second write, because counting stops one cycle after the enable does.
  task automatic event_counter_hold();
    int unsigned counts[string];
    env.apb_write(EVT_CTRL, 32'h0);
    env.apb_write(EVT_CTRL, 32'h2);
    counted_traffic(1100);
    tests.reach.read_events(counts);
    foreach (counts[name]) check(counts[name] == 0, $sformatf("event %s counted %0d while disabled", name, counts[name]));

    tests.reach.clear_events();
    counted_traffic(1101);
    tests.reach.read_events(counts);
    check(counts["cycles"] != 0 && counts["requests"] != 0,
          $sformatf("events enabled again, cycles %0d, requests %0d", counts["cycles"], counts["requests"]));
  endtask

  // ERROR RECORDS

  // One parity fault a line fills the records in order. One more sets the
  // overflow bit of every record, because all hold the same type.
  task automatic error_record_fill();
    for (int index = 0; index <= cfg.error_records; index++) begin
      tb_data_fault_t fault;
      logic [ADDR_W-1:0] addr;
      addr = tests.line_address(1200 + index);
      fault = tests.no_fault();
      fault.parity_flip[index % 2][index % 32] = 1'b1;
      env.rns[0].write_fault[line_of(addr)] = fault;
      tests.write_line(0, WRITE_UNIQUE_FULL, addr);
      env.drain();
    end
    repeat (32) @(env.vif.cb);

    for (int index = 0; index < cfg.error_records; index++) begin
      logic [ADDR_W-1:0] addr;
      logic [31:0] status, addr_low, addr_high;
      bit slverr;
      addr = tests.line_address(1200 + index);
      env.apb_read(REG_ERR_BASE + 12'(16 * index), status, slverr);
      env.apb_read(REG_ERR_BASE + 12'(16 * index + 4), addr_low, slverr);
      env.apb_read(REG_ERR_BASE + 12'(16 * index + 8), addr_high, slverr);
      check(status[0] === 1'b1 && status[1] === 1'b1 && err_type_e'(status[7:4]) == ERR_PARITY,
            $sformatf("record %0d: status %h, expected a valid parity record with overflow", index, status));
      check(addr_low === addr[31:0] && addr_high === 32'(addr[ADDR_W-1:32]),
            $sformatf("record %0d: address %h_%h, expected %h", index, addr_high, addr_low, addr));
      env.apb_write(REG_ERR_BASE + 12'(16 * index), 32'h1);
    end
  endtask

  // SF VICTIM AND EVICTION QUEUE

  // The rounds of back_invalidation_evict_queue with a slow SN, so that the SF victim's
  // dirty data can meet the SLC victim of the same line in the eviction queue and wait
  // there for the SN's Comp. A pass that meets a buffer entry waits until the entry
  // leaves, so the race's two requests and its victim pass replay at most once each,
  // however long the SN takes.
  task automatic victim_waits_for_eviction();
    localparam int RacePasses = 3;
    alloc_policy_t alloc;
    int unsigned counts[string];
    int latency_min;
    bit fixed_latency;
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));
    latency_min = env.settings.sn_latency_min;
    fixed_latency = env.settings.sn_fixed_latency;
    for (int round = 0; round < 6; round++) begin
      logic [ADDR_W-1:0] addr;
      int gap;
      addr = tests.coherence.line_address(700 + round);
      gap = round * 6 - 6;
      tests.write_line(1, WRITE_UNIQUE_FULL, addr);
      tests.coherence.plain(0, READ_UNIQUE, addr);
      tests.coherence.store_local(0, addr);
      for (int way = 1; way < 16; way++)
      tests.write_line(4, WRITE_UNIQUE_FULL, tests.coherence.same_slc_set(700 + round, 8 * way + 1));
      for (int way = 1; way < 16; way++)
      tests.coherence.plain(2 + way % 2, READ_SHARED, tests.coherence.same_sf_set(700 + round, way));
      env.drain();

      env.settings.sn_fixed_latency = 1;
      env.settings.sn_latency_min = 200;
      tests.reach.clear_events();
      fork
        begin
          if (gap < 0) repeat (-gap) @(env.vif.cb);
          tests.coherence.plain(2, READ_SHARED, tests.coherence.same_sf_set(700 + round, 16));
        end
        begin
          if (gap > 0) repeat (gap) @(env.vif.cb);
          tests.write_line(5, WRITE_UNIQUE_FULL, tests.coherence.same_slc_set(700 + round, 8 * 16 + 1));
        end
      join
      env.drain();
      tests.reach.read_events(counts);
      env.settings.sn_fixed_latency = fixed_latency;
      env.settings.sn_latency_min = latency_min;
      $display("victim_waits_for_eviction: round %0d, %0d passes, %0d replays", round,
               counts["passes"], counts["replays"]);
      check(counts["replays"] <= RacePasses,
            $sformatf("round %0d: %0d passes replayed while the SN held the victim writes",
                      round, counts["replays"]));
      tests.coherence.plain(6, READ_ONCE, addr);
    end
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask
endclass
