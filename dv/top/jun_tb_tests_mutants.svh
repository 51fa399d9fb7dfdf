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
endclass
