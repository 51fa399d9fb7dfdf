// REGISTER, RAS AND FLOW CORNER TESTS

class jun_cover_tests;
  jun_env   env;
  jun_tests base;
  jun_cfg_t cfg;

  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegIrqEnable = 12'h050;
  localparam logic [11:0] RegCeCount0 = 12'h060;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] IrqEnableReset = 32'h0003_DFE4;
  localparam logic [31:0] IrqEnableMask = 32'h0003_FFFE;
  localparam logic [31:0] Config0Default = 32'h080C_4010;
  localparam logic [31:0] Config1Default = 32'h2008_3020;

  function new(jun_env env, jun_tests base);
    this.env = env;
    this.base = base;
    cfg = env.cfg;
  endfunction

  // DISPATCH

  task automatic run(string name, output bit found);
    found = 1;
    case (name)
      "register_fields": register_fields();
      "ce_counters": ce_counters();
      "resperr_exokay": resperr_exokay();
      "watchdog_off": watchdog_off();
      "late_snoop_rn_timeout": late_snoop_rn_timeout();
      "watchdog_burst": watchdog_burst();
      "rn_wait_logged_once": rn_wait_logged_once();
      "imprecise_set_flows": imprecise_set_flows();
      "imprecise_make_read_unique": imprecise_make_read_unique();
      "imprecise_set_reads": imprecise_set_reads();
      "write_through_sf_states": write_through_sf_states();
      "dropped_copy_flows": dropped_copy_flows();
      "poisoned_line_flows": poisoned_line_flows();
      "sf_state_choices": sf_state_choices();
      "imprecise_set_choices": imprecise_set_choices();
      "write_unique_self_allocate": write_unique_self_allocate();
      "copy_back_clean_fill": copy_back_clean_fill();
      "ordered_read_stream": ordered_read_stream();
      "read_shared_self": read_shared_self();
      default: found = 0;
    endcase
  endtask

  // HELPERS

  function void check(bit good, string text);
    if (good) env.scoreboard.checks++;
    else env.error(text);
  endfunction

  function logic [ADDR_W-1:0] line(int index);
    return base.line_address(6000 + index);
  endfunction

  // Lines of one SF set, sf_sets lines apart
  function logic [ADDR_W-1:0] sf_set_line(int index, int way);
    return line(index) + ADDR_W'(way) * 64 * ADDR_W'(cfg.sf_sets);
  endfunction

  function int records_of(err_type_e err_type, err_severity_e severity);
    int found;
    found = 0;
    foreach (env.records[index])
    if (env.records[index].err_type == err_type && env.records[index].severity == severity)
      found++;
    return found;
  endfunction

  task automatic read_checked(logic [11:0] addr, logic [31:0] expected, string name);
    logic [31:0] data;
    bit slverr;
    env.apb_read(addr, data, slverr);
    check(data === expected && !slverr,
          $sformatf("%s reads %h with pslverr %0b, expected %h", name, data, slverr, expected));
  endtask

  task automatic slc_data_flip(logic [ADDR_W-1:0] addr);
    base.write_line(0, WRITE_UNIQUE_FULL, addr);
    env.drain();
    check(base.ram().flip_slc_data(line_of(addr), $urandom % WORDS_PER_LINE, 1),
          $sformatf("line %h not found in the SLC data", line_of(addr)));
  endtask

  // IDENTIFICATION AND INTERRUPT ENABLES

  // VERSION and CONFIG against the register tables, IRQ_ENABLE written and read
  // back with its reserved bits, and record offsets past error_records unmapped
  task automatic register_fields();
    logic [31:0] config0, config1;
    logic [31:0] data;
    logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0001_5555, 32'h0002_AAAA, 32'h0};
    bit slverr;
    read_checked(RegVersion, VersionValue, "VERSION");
    config0 = {8'(cfg.link_depth), 8'($clog2(cfg.sf_sets)), 8'(cfg.tracker_depth), 8'(cfg.rn_count)};
    config1 = {8'(cfg.sn_slots), 8'(cfg.error_records), 1'b0, 7'(cfg.sn_node_id), 1'b0,
               7'(cfg.hn_node_id)};
    if (cfg.rn_count == 16 && cfg.tracker_depth == 64 && cfg.sf_sets == 4096) begin
      check(config0 == Config0Default, $sformatf("default build, CONFIG0 fields give %h", config0));
      check(config1 == Config1Default, $sformatf("default build, CONFIG1 fields give %h", config1));
    end
    read_checked(REG_CONFIG0, config0, "CONFIG0");
    read_checked(REG_CONFIG1, config1, "CONFIG1");

    read_checked(RegIrqEnable, IrqEnableReset, "IRQ_ENABLE at reset");
    foreach (patterns[index]) begin
      logic [31:0] value;
      value = patterns[index];
      env.apb_write(RegIrqEnable, value);
      read_checked(RegIrqEnable, value & IrqEnableMask, $sformatf("IRQ_ENABLE after %h", value));
    end
    env.apb_write(RegIrqEnable, IrqEnableReset);
    read_checked(RegIrqEnable, IrqEnableReset, "IRQ_ENABLE restored");

    // Each field of the first record past the last, and of the last the map allows
    for (int record = cfg.error_records; record < 16; record += 16 - cfg.error_records - 1)
    for (int field = 0; field < 4; field++) begin
      logic [11:0] addr;
      addr = REG_ERR_BASE + 12'(16 * record + 4 * field);
      env.apb_read(addr, data, slverr);
      check(data === 32'h0 && slverr === 1'b1,
            $sformatf("unmapped record %0d field %0d reads %h with pslverr %0b", record, field,
                      data, slverr));
      if (record == cfg.error_records - 1) break;
    end
    env.apb_write(REG_ERR_BASE + 12'(16 * cfg.error_records), 32'h1);
    read_checked(REG_ERR_BASE, 32'h0, "ERR_STATUS(0) after a write past the records");
  endtask

  // CORRECTED-ERROR COUNTERS

  // One single-bit fault of each counted class, each counter matched against the
  // corrected records of its type, then a clear by write while faults are still being
  // found. Saturation at 0xFFFF is not run, because 65,535 faults take too long.
  task automatic ce_counters();
    logic [31:0] count0, count1;
    bit slverr;
    int before_clear;
    int total;
    int issued;

    env.apb_write(RegCeCount0, 32'h0);
    env.apb_write(REG_CE_COUNT1, 32'h0);
    env.sweep_records();
    env.records.delete();

    // SLC data word
    slc_data_flip(line(0));
    base.request(1, READ_ONCE, line(0));

    // SLC tag, one copy
    base.write_line(0, WRITE_UNIQUE_FULL, line(1));
    env.drain();
    check(base.ram().flip_slc_tag(line_of(line(1)), 0, 1), "SLC tag of the line not found");
    base.request(1, READ_ONCE, line(1));

    // SF way
    base.request(2, READ_SHARED, line(2));
    check(env.ram_backdoor.flip_sf_way(line_of(line(2)), 1), "SF way of the line not found");
    base.request(3, READ_SHARED, line(2));
    env.drain();

    env.sweep_records();
    env.apb_read(RegCeCount0, count0, slverr);
    env.apb_read(REG_CE_COUNT1, count1, slverr);
    $display("ce_counters: CE_COUNT0 %h CE_COUNT1 %h", count0, count1);
    check(records_of(ERR_SLC_DATA_CE, SEV_CORRECTED) == 1, "no SLC_DATA_CE record for the flip");
    check(records_of(ERR_SF_CE, SEV_CORRECTED) == 1, "no SF_CE record for the flip");
    check(count0[15:0] == 16'(records_of(ERR_SLC_DATA_CE, SEV_CORRECTED)),
          $sformatf("CE_COUNT0.slc_data %0d", count0[15:0]));
    check(count0[31:16] == 16'(records_of(ERR_SLC_TAG, SEV_CORRECTED)),
          $sformatf("CE_COUNT0.slc_tag %0d, %0d corrected SLC_TAG records", count0[31:16],
                    records_of(ERR_SLC_TAG, SEV_CORRECTED)));
    check(count1[15:0] == 16'(records_of(ERR_SF_CE, SEV_CORRECTED)),
          $sformatf("CE_COUNT1.sf %0d", count1[15:0]));
    check(count1[31:16] == 16'(records_of(ERR_DBUF_CE, SEV_CORRECTED)),
          $sformatf("CE_COUNT1.dbuf %0d", count1[31:16]));

    // A write to one register leaves the other
    env.apb_write(REG_CE_COUNT1, 32'h0);
    read_checked(REG_CE_COUNT1, 32'h0, "CE_COUNT1 after its clear");
    read_checked(RegCeCount0, count0, "CE_COUNT0 after a clear of CE_COUNT1");

    // Three more faults, then eight read in turn with the clear after the fourth.
    // A count that missed the clear would read at least 12.
    for (int index = 0; index < 11; index++) slc_data_flip(line(10 + index));
    for (int index = 0; index < 3; index++) base.request(1, READ_ONCE, line(10 + index));
    env.drain();
    env.apb_read(RegCeCount0, count0, slverr);
    before_clear = count0[15:0];
    check(before_clear >= 4, $sformatf("CE_COUNT0.slc_data %0d after four faults", before_clear));
    issued = 0;
    fork
      for (int index = 3; index < 11; index++) begin
        base.request(1 + index % 4, READ_ONCE, line(10 + index));
        issued++;
      end
      begin
        wait (issued == 4);
        env.apb_write(RegCeCount0, 32'h0);
      end
    join
    env.drain();
    env.apb_read(RegCeCount0, count0, slverr);
    total = 8;
    $display("ce_counters: %0d before the clear, %0d after eight more with the clear among them",
             before_clear, count0[15:0]);
    check(count0[15:0] <= 16'(total) && count0[15:0] >= 1,
          $sformatf("CE_COUNT0.slc_data %0d after a clear among %0d faults", count0[15:0], total));
    check(count0[31:16] == 0, $sformatf("CE_COUNT0.slc_tag %0d after the clear", count0[31:16]));
    env.apb_write(RegCeCount0, 32'h0);
    read_checked(RegCeCount0, 32'h0, "CE_COUNT0 cleared with no traffic");
  endtask

  // ERROR POLICY

  // The EXOKAY encoding in RESPERR_MAP is handled as OK, here for poisoned read data
  // and an SN DERR
  task automatic resperr_exokay();
    logic [31:0] value;
    tb_data_fault_t fault;
    value = RESPERR_MAP_RESET;
    value[2*ERR_POISON+:2] = RESP_ERR_EXOKAY;
    value[2*ERR_SN_DERR+:2] = RESP_ERR_EXOKAY;
    env.apb_write(REG_RESPERR_MAP, value);
    read_checked(REG_RESPERR_MAP, value, "RESPERR_MAP");

    fault = base.no_fault();
    fault.poison[1] = 1'b1;
    env.rns[0].write_fault[line_of(line(30))] = fault;
    base.write_line(0, WRITE_UNIQUE_FULL, line(30));
    base.request(1, READ_ONCE, line(30));
    env.sn.line_fault[line_of(line(31))] = SN_FAULT_DERR;
    base.request(2, READ_NO_SNP, line(31));
    env.drain();
    base.expect_records(ERR_SN_DERR, line_of(line(31)), 1);
    env.apb_write(REG_RESPERR_MAP, RESPERR_MAP_RESET);
  endtask

  // WATCHDOG

  task automatic no_timeouts(string phase);
    env.sweep_records();
    foreach (env.records[index])
    check(!(env.records[index].err_type inside {ERR_SN_TIMEOUT, ERR_RN_TIMEOUT}),
          $sformatf("%s: %s record on %h", phase, env.records[index].err_type.name(),
                    env.records[index].addr));
  endtask

  // Slow SN and RNs with the limit at zero, then with a zero tick and a limit that
  // covers them. Neither may time out. A silent SN with a zero tick then times out
  // once, because a zero tick counts as one cycle.
  task automatic watchdog_off();
    int latency_min;
    bit fixed_latency;
    latency_min = env.settings.sn_latency_min;
    fixed_latency = env.settings.sn_fixed_latency;
    env.sweep_records();
    env.records.delete();

    env.apb_write(REG_WDOG_TICK, 32'd1);
    env.apb_write(REG_WDOG_LIMIT, 32'd0);
    env.settings.sn_fixed_latency = 1;
    env.settings.sn_latency_min = 300;
    env.settings.rn_delay_max = 200;
    fork
      begin
        for (int rn = 0; rn < 4; rn++)
        fork
          automatic int node = rn;
          base.write_line(node, WRITE_UNIQUE_FULL, line(40));
          base.request(node + 4, READ_ONCE, line(41 + node));
        join_none
        wait fork;
      end
    join
    env.drain();
    no_timeouts("WDOG_LIMIT 0");

    env.apb_write(REG_WDOG_TICK, 32'd0);
    env.apb_write(REG_WDOG_LIMIT, 32'd2000);
    fork
      begin
        for (int rn = 0; rn < 4; rn++)
        fork
          automatic int node = rn;
          base.write_line(node, WRITE_NO_SNP_FULL, line(50 + node));
          base.request(node + 4, READ_SHARED, line(41 + node));
        join_none
        wait fork;
      end
    join
    env.drain();
    no_timeouts("WDOG_TICK 0");

    env.settings.rn_delay_max = 8;
    env.settings.sn_fixed_latency = fixed_latency;
    env.settings.sn_latency_min = latency_min;
    env.apb_write(REG_WDOG_LIMIT, 32'd64);
    env.sn.line_fault[line_of(line(55))] = SN_FAULT_SILENT;
    base.request(0, READ_ONCE, line(55));
    env.drain();
    base.expect_records(ERR_SN_TIMEOUT, line_of(line(55)), 1);
    env.apb_write(REG_WDOG_TICK, 32'd16);
    env.apb_write(REG_WDOG_LIMIT, 32'd128);
  endtask

  // An owner that answers SnpUnique late. The RN_TIMEOUT record names Home as source
  // and the snoop response as the awaited message.
  task automatic late_snoop_rn_timeout();
    tb_bad_snoop slow;
    line_addr_t owned;
    int matching;
    owned = line_of(line(60));
    env.sweep_records();
    env.records.delete();
    base.make_dirty(1, line(60));
    env.apb_write(REG_WDOG_TICK, 32'd16);
    env.apb_write(REG_WDOG_LIMIT, 32'd4);
    slow = new();
    slow.delay = 600;
    env.rns[1].bad_snoop[owned] = slow;
    base.write_line(0, WRITE_UNIQUE_FULL, line(60));
    env.drain();
    env.sweep_records();
    matching = 0;
    foreach (env.records[index])
    if (env.records[index].err_type == ERR_RN_TIMEOUT) begin
      check(env.records[index].addr == {owned, 6'b0} && env.records[index].source == 7'(cfg.hn_node_id) &&
            env.records[index].syndrome[9:8] == 2 && env.records[index].syndrome[7:0] < cfg.tracker_depth &&
            env.records[index].severity == SEV_INFO,
            $sformatf("RN_TIMEOUT record: address %h, source %0d, syndrome %h, severity %0d",
                      env.records[index].addr, env.records[index].source, env.records[index].syndrome,
                      env.records[index].severity));
      matching++;
    end
    check(matching == 1, $sformatf("%0d RN_TIMEOUT records for one late snoop response", matching));
    base.expect_records(ERR_SN_TIMEOUT, owned, 0, 1);
    base.request(2, READ_ONCE, line(60));
    env.apb_write(REG_WDOG_LIMIT, 32'd128);
  endtask

  // Four late owners reach a two-tick limit together. The write data waits of the
  // same writes end in the same window, because no RN answers within two cycles, so
  // their reports compete for the record path. Each snoop wait writes exactly one
  // record naming Home, and each other record is a write data wait of the requester.
  task automatic watchdog_burst();
    localparam int Owners = 4;
    int snoop_waits[line_addr_t];
    logic [31:0] status;
    bit slverr;
    env.sweep_records();
    env.records.delete();
    env.apb_write(REG_IRQ_STATUS, '1);
    for (int index = 0; index < Owners; index++) begin
      tb_bad_snoop slow;
      base.make_dirty(1 + index, line(70 + index));
      slow = new();
      slow.delay = 300;
      env.rns[1 + index].bad_snoop[line_of(line(70 + index))] = slow;
    end
    env.drain();
    env.apb_write(REG_WDOG_TICK, 32'd1);
    env.apb_write(REG_WDOG_LIMIT, 32'd2);
    fork
      env.poll_records(16);
    join_none
    fork
      begin
        for (int index = 0; index < Owners; index++)
        fork
          automatic int node = index;
          base.write_line(0, WRITE_UNIQUE_FULL, line(70 + node));
        join_none
        wait fork;
      end
    join
    env.drain();
    env.apb_write(REG_WDOG_TICK, 32'd16);
    env.apb_write(REG_WDOG_LIMIT, 32'd128);
    env.polling = 0;
    repeat (100) @(env.vif.cb);
    env.sweep_records();
    env.apb_read(REG_IRQ_STATUS, status, slverr);
    check(!status[17], $sformatf("IRQ_STATUS %h: a report found no free record", status));

    foreach (env.records[index])
    if (env.records[index].err_type == ERR_RN_TIMEOUT) begin
      tb_err_record_t record;
      record = env.records[index];
      if (record.syndrome[9:8] == 2) begin
        check(record.source == 7'(cfg.hn_node_id),
              $sformatf("snoop wait record on %h names source %0d", record.addr, record.source));
        if (snoop_waits.exists(line_of(record.addr))) snoop_waits[line_of(record.addr)]++;
        else snoop_waits[line_of(record.addr)] = 1;
      end else
        check(record.syndrome[9:8] == 0 && record.source == 0,
              $sformatf("RN_TIMEOUT record on %h: source %0d, syndrome %h", record.addr,
                        record.source, record.syndrome));
    end
    for (int index = 0; index < Owners; index++) begin
      line_addr_t owned;
      owned = line_of(line(70 + index));
      check(snoop_waits.exists(owned) && snoop_waits[owned] == 1,
            $sformatf("line %h: %0d snoop wait records, expected 1", owned,
                      snoop_waits.exists(owned) ? snoop_waits[owned] : 0));
    end
    check(snoop_waits.size() == Owners, $sformatf("snoop wait records on %0d lines, expected %0d",
                                                  snoop_waits.size(), Owners));
    for (int index = 0; index < Owners; index++) base.request(6, READ_ONCE, line(70 + index));
  endtask

  // Slow RN waits logged once each, with no record freed until the end. A CompAck wait
  // past its end meets a limit written to zero and then below its count. Two CompAck
  // waits of one requester and two snoop waits of one owner follow on their own lines,
  // and further CompAck waits fill the records until one finds none free.
  task automatic rn_wait_logged_once();
    localparam int Requester = 1;
    localparam int Taker = 2;
    localparam int Owner = 3;
    localparam int Reader = 4;
    localparam int FirstFiller = 5;
    localparam int Held = 300;
    int expected[line_addr_t];
    int kinds[line_addr_t];
    int sources[line_addr_t];
    int fillers;
    int extra;
    logic [31:0] status;
    bit slverr;
    fillers = cfg.error_records - 5;
    if (fillers < 0 || cfg.rn_count < FirstFiller + fillers + 1) begin
      env.error($sformatf("rn_wait_logged_once needs 5 error records and %0d RNs",
                          FirstFiller + fillers + 1));
      return;
    end
    env.drain();
    env.sweep_records();
    env.records.delete();
    env.apb_write(REG_IRQ_STATUS, '1);
    env.apb_write(REG_WDOG_TICK, 32'd16);
    env.apb_write(REG_WDOG_LIMIT, 32'd4);

    // One wait, whose count passes a rewritten limit again after it ended
    env.rns[Requester].comp_ack_delay = 1000;
    fork
      base.request(Requester, READ_UNIQUE, line(90));
    join_none
    repeat (300) @(env.vif.cb);
    env.apb_write(REG_WDOG_LIMIT, 32'd0);
    repeat (100) @(env.vif.cb);
    env.apb_write(REG_WDOG_LIMIT, 32'd2);
    repeat (200) @(env.vif.cb);
    env.apb_write(REG_WDOG_LIMIT, 32'd4);
    env.drain();
    expect_waits(line(90), 1, 1, Requester, expected, kinds, sources);

    // Two CompAck waits of one requester on one line
    env.rns[Requester].comp_ack_delay = Held;
    base.request(Requester, READ_UNIQUE, line(91));
    base.request(Taker, READ_UNIQUE, line(91));
    base.request(Requester, READ_UNIQUE, line(91));
    env.drain();
    expect_waits(line(91), 2, 1, Requester, expected, kinds, sources);

    // Two snoop waits on one owner. SnpOnce leaves it SC, so it stores to the line again.
    for (int round = 0; round < 2; round++) begin
      tb_bad_snoop slow;
      base.make_dirty(Owner, line(92));
      env.drain();
      slow = new();
      slow.delay = Held;
      env.rns[Owner].bad_snoop[line_of(line(92))] = slow;
      base.request(Reader, READ_ONCE, line(92));
      env.drain();
    end
    expect_waits(line(92), 2, 2, cfg.hn_node_id, expected, kinds, sources);

    // Records filled, then one wait more
    for (int index = 0; index < fillers; index++) begin
      env.rns[FirstFiller + index].comp_ack_delay = Held;
      base.request(FirstFiller + index, READ_UNIQUE, line(93 + index));
      expect_waits(line(93 + index), 1, 1, FirstFiller + index, expected, kinds, sources);
    end
    env.drain();
    env.apb_read(REG_IRQ_STATUS, status, slverr);
    check(status[15] && !status[17], $sformatf(
          "IRQ_STATUS %h with %0d waits ended, expected RN_TIMEOUT set and no overflow",
          status, cfg.error_records));
    extra = FirstFiller + fillers;
    env.rns[extra].comp_ack_delay = Held;
    base.request(extra, READ_UNIQUE, line(93 + fillers));
    env.drain();
    env.apb_read(REG_IRQ_STATUS, status, slverr);
    check(status[15] && status[17], $sformatf(
          "IRQ_STATUS %h after a wait ended with every record valid, expected overflow set",
          status));

    // Every record an RN_TIMEOUT record with its overflow bit set
    env.sweep_records();
    foreach (env.records[index])
    $display("record %0d: %s on %h, source %0d, syndrome %h, overflow %0d", index,
             env.records[index].err_type.name(), env.records[index].addr, env.records[index].source,
             env.records[index].syndrome, env.records[index].overflow);
    check(env.records.size() == cfg.error_records, $sformatf(
          "%0d records valid, expected %0d", env.records.size(), cfg.error_records));
    foreach (env.records[index]) begin
      tb_err_record_t record;
      line_addr_t record_line;
      record = env.records[index];
      record_line = line_of(record.addr);
      if (record.err_type != ERR_RN_TIMEOUT || !expected.exists(record_line)) begin
        env.error($sformatf("%s record on %h names none of the slow waits",
                            record.err_type.name(), record.addr));
        continue;
      end
      check(record.syndrome[9:8] == 2'(kinds[record_line]) &&
            record.syndrome[7:0] < cfg.tracker_depth &&
            record.source == 7'(sources[record_line]) && record.addr[5:0] == 0 &&
            record.severity == SEV_INFO && record.overflow, $sformatf(
            "RN_TIMEOUT record on %h: source %0d, syndrome %h, severity %0d, overflow %0d",
            record.addr, record.source, record.syndrome, record.severity, record.overflow));
      expected[record_line]--;
    end
    foreach (expected[record_line])
    check(expected[record_line] == 0, $sformatf(
          "line %h: %0d RN_TIMEOUT records %s", record_line,
          expected[record_line] < 0 ? -expected[record_line] : expected[record_line],
          expected[record_line] < 0 ? "too many" : "missing"));

    foreach (env.rns[rn]) env.rns[rn].comp_ack_delay = 0;
    env.apb_write(REG_IRQ_STATUS, '1);
    env.apb_write(REG_WDOG_TICK, 32'd16);
    env.apb_write(REG_WDOG_LIMIT, 32'd128);
  endtask

  function void expect_waits(logic [ADDR_W-1:0] addr, int count, int kind, int source,
                             ref int expected[line_addr_t], ref int kinds[line_addr_t],
                             ref int sources[line_addr_t]);
    expected[line_of(addr)] = count;
    kinds[line_of(addr)] = kind;
    sources[line_of(addr)] = source;
  endfunction

  // FLOWS IN AN IMPRECISE SF SET

  // A double-bit flip makes one SF set imprecise. Misses in it then run the dataless,
  // Immediate and Write Zero flows under each Home choice they allow.
  task automatic imprecise_set_flows();
    mode_t mode;
    mem_attr_t through;
    tb_rn_request done;
    int way;
    base.request(0, READ_SHARED, sf_set_line(90, 0));
    base.request(1, READ_SHARED, sf_set_line(90, 0));
    if (!env.ram_backdoor.flip_sf_way(line_of(sf_set_line(90, 0)), 2)) begin
      env.error("SF backdoor found no way for the line");
      return;
    end
    env.model.mark_imprecise(env.model.sf_set_of(line_of(sf_set_line(90, 0))));
    begin
      tb_line_state state;
      state = env.model.line_state(line_of(sf_set_line(90, 0)));
      state.presence = '0;
      state.owner_valid = 0;
    end
    base.request(2, READ_UNIQUE, sf_set_line(90, 0));
    env.drain();
    base.expect_records(ERR_SF_UE, line_of(sf_set_line(90, 0)), 1);

    through = '{allocate: 1'b1, cacheable: 1'b1, device: 1'b0, early_write_ack: 1'b0};
    way = 1;
    for (int round = 0; round < 2; round++) begin
      mode = MODE_RESET;
      mode.rsp_combined = round[0];
      base.set_mode(mode);

      // Dataless
      base.request(3, CLEAN_UNIQUE, sf_set_line(90, way++));
      base.request(3, CLEAN_SHARED, sf_set_line(90, way++));
      base.request(3, CLEAN_INVALID, sf_set_line(90, way++));
      base.write_line(0, WRITE_UNIQUE_FULL, sf_set_line(90, way));
      base.request(3, CLEAN_SHARED, sf_set_line(90, way++));

      // Immediate
      base.write_line(4, WRITE_UNIQUE_FULL, sf_set_line(90, way++));
      base.write_line(4, WRITE_UNIQUE_PTL, sf_set_line(90, way++), 0);
      base.write_line(4, WRITE_UNIQUE_FULL_CLEAN_SH, sf_set_line(90, way++));
      base.coherence.issue_with_attr(4, WRITE_UNIQUE_FULL, sf_set_line(90, way++), through, done);

      // Write Zero
      base.request(5, WRITE_UNIQUE_ZERO, sf_set_line(90, way++));
      base.coherence.issue_with_attr(5, WRITE_UNIQUE_ZERO, sf_set_line(90, way++), through, done);
      env.drain();
    end
    base.set_mode(MODE_RESET);
    for (int index = 1; index < way; index++) base.request(6, READ_ONCE, sf_set_line(90, index));
  endtask

  // A MakeReadUnique from an RN whose copy another RN's CleanInvalid took, in a set
  // made imprecise, once plain and once exclusive after an exclusive ReadShared. It
  // misses, so it is served as ReadUnique in an imprecise set: SnpCleanInvalid to all
  // other RNs and CompData_UC from memory.
  task automatic imprecise_make_read_unique();
    tb_rn_request done;
    base.request(0, READ_SHARED, sf_set_line(91, 0));
    if (!env.ram_backdoor.flip_sf_way(line_of(sf_set_line(91, 0)), 2)) begin
      env.error("SF backdoor found no way for the line");
      return;
    end
    env.model.mark_imprecise(env.model.sf_set_of(line_of(sf_set_line(91, 0))));
    begin
      tb_line_state state;
      state = env.model.line_state(line_of(sf_set_line(91, 0)));
      state.presence = '0;
      state.owner_valid = 0;
    end
    base.request(2, READ_UNIQUE, sf_set_line(91, 0));
    env.drain();
    base.expect_records(ERR_SF_UE, line_of(sf_set_line(91, 0)), 1);

    for (int round = 0; round < 2; round++) begin
      logic [ADDR_W-1:0] addr;
      bit excl;
      addr = sf_set_line(91, round + 1);
      excl = round[0];
      base.coherence.issue(3, READ_SHARED, addr, excl, 1, done);
      base.request(4, CLEAN_INVALID, addr);
      base.coherence.issue(3, MAKE_READ_UNIQUE, addr, excl, 1, done);
      check(done.comp_resp == RESP_UC, $sformatf("MakeReadUnique got %s, expected UC",
                                                 resp_name(done.comp_resp)));
      check(done.resp_err == (excl ? RESP_ERR_EXOKAY : RESP_ERR_OK),
            $sformatf("MakeReadUnique RespErr %0d", done.resp_err));
    end
    env.drain();
  endtask

  // MakeReadUnique, plain and as a failing exclusive store, from RNs the SF does not
  // hold, in a set that lost a way. Each misses there, snoops all others with
  // SnpCleanInvalid and is served as a read, so it ends with CompData.
  task automatic imprecise_set_reads();
    line_addr_t flipped;
    tb_rn_request done;
    flipped = line_of(sf_set_line(95, 0));
    base.request(0, READ_SHARED, sf_set_line(95, 0));
    base.request(1, READ_SHARED, sf_set_line(95, 1));
    if (!env.ram_backdoor.flip_sf_way(flipped, 2)) begin
      env.error("SF backdoor found no way for the line");
      return;
    end
    env.model.mark_imprecise(env.model.sf_set_of(flipped));
    begin
      tb_line_state state;
      state = env.model.line_state(flipped);
      state.presence = '0;
      state.owner_valid = 0;
    end
    base.request(2, READ_UNIQUE, sf_set_line(95, 0));
    env.drain();
    base.expect_records(ERR_SF_UE, flipped, 1);

    base.request(3, MAKE_READ_UNIQUE, sf_set_line(95, 2));
    base.coherence.issue(4, MAKE_READ_UNIQUE, sf_set_line(95, 3), 1, 0, done);
    base.coherence.expect_outcome(done, RESP_ERR_OK, RESP_UC, "failing exclusive MakeReadUnique");
    base.request(5, READ_SHARED, sf_set_line(95, 4));
    base.request(3, CLEAN_INVALID, sf_set_line(95, 4));
    base.request(5, MAKE_READ_UNIQUE, sf_set_line(95, 4));
    for (int way = 0; way < 5; way++) base.request(6, READ_ONCE, sf_set_line(95, way));
  endtask

  // WRITE-THROUGH CASES BY SF STATE

  // WriteUniqueFull and WriteUniqueZero with EWA clear on lines that the SF finds
  // empty, held by the requester alone, shared and owned
  task automatic write_through_sf_states();
    mem_attr_t through;
    tb_rn_request done;
    req_opcode_e opcodes[2] = '{WRITE_UNIQUE_FULL, WRITE_UNIQUE_ZERO};
    through = '{allocate: 1'b1, cacheable: 1'b1, device: 1'b0, early_write_ack: 1'b0};
    foreach (opcodes[op]) begin
      int first;
      first = 100 + 10 * op;

      // Empty
      base.coherence.issue_with_attr(0, opcodes[op], line(first), through, done);

      // Self, after a silent eviction of a shared copy
      base.request(1, READ_SHARED, line(first + 1));
      env.rns[1].state.delete(line_of(line(first + 1)));
      base.coherence.issue_with_attr(1, opcodes[op], line(first + 1), through, done);

      // Shared
      base.request(2, READ_SHARED, line(first + 2));
      base.request(3, READ_SHARED, line(first + 2));
      base.coherence.issue_with_attr(0, opcodes[op], line(first + 2), through, done);

      // Owned
      base.make_dirty(2, line(first + 3));
      base.coherence.issue_with_attr(0, opcodes[op], line(first + 3), through, done);

      // Write Zero, plain, from the only sharer
      if (opcodes[op] == WRITE_UNIQUE_ZERO) begin
        base.request(4, READ_SHARED, line(first + 4));
        env.rns[4].state.delete(line_of(line(first + 4)));
        base.request(4, WRITE_UNIQUE_ZERO, line(first + 4));
      end
      env.drain();
      for (int index = 0; index < 5; index++) base.request(5, READ_ONCE, line(first + index));
    end
  endtask

  // FLOWS ON A COPY THAT MAY HAVE BEEN DROPPED

  // Way-th line of one SLC set
  function logic [ADDR_W-1:0] slc_set_line(int way);
    return base.base + ADDR_W'(250 + 512 * way) * 64;
  endfunction

  // More clean lines than ways in one SLC set, so that the model cannot tell which
  // clean copies the victim choices dropped. Each flow then runs on one such line,
  // under each Home choice it allows.
  task automatic dropped_copy_flows();
    mode_t mode;
    mem_attr_t through;
    tb_rn_request done;
    int way;
    through = '{allocate: 1'b1, cacheable: 1'b1, device: 1'b0, early_write_ack: 1'b0};
    for (int index = 0; index < 6; index++) base.make_dirty(1 + index, slc_set_line(index));
    env.rns[7].state.delete(line_of(slc_set_line(5)));
    base.request(7, READ_SHARED, slc_set_line(5));
    for (way = 6; way < 42; way++) base.request(0, READ_ONCE, slc_set_line(way));
    env.drain();

    // CopyBack
    base.request(1, WRITE_BACK_FULL, slc_set_line(0));
    base.request(2, WRITE_BACK_FULL_CLEAN_SH, slc_set_line(1));
    base.request(3, WRITE_BACK_FULL_CLEAN_SH_PER_SEP, slc_set_line(2));
    base.request(4, WRITE_CLEAN_FULL, slc_set_line(3));
    mode = MODE_RESET;
    mode.cah_policy = CAH_ALWAYS_COMP;
    base.set_mode(mode);
    base.request(7, WRITE_EVICT_OR_EVICT, slc_set_line(5));
    env.drain();

    way = 6;
    for (int round = 0; round < 3; round++) begin
      mode = MODE_RESET;
      mode.rsp_combined = round == 0;
      mode.dwt = round == 2;
      base.set_mode(mode);

      // Dataless
      base.request(8, CLEAN_SHARED, slc_set_line(way++));
      base.request(8, CLEAN_SHARED_PERSIST_SEP, slc_set_line(way++));
      base.request(8, MAKE_INVALID, slc_set_line(way++));

      // Immediate
      base.write_line(9, WRITE_UNIQUE_FULL, slc_set_line(way++));
      base.write_line(9, WRITE_NO_SNP_FULL, slc_set_line(way++));
      base.write_line(9, WRITE_UNIQUE_FULL_CLEAN_SH, slc_set_line(way++));
      base.coherence.issue_with_attr(9, WRITE_UNIQUE_FULL, slc_set_line(way++), through, done);

      // Write Zero
      base.request(10, WRITE_UNIQUE_ZERO, slc_set_line(way++));
      base.coherence.issue_with_attr(10, WRITE_NO_SNP_ZERO, slc_set_line(way++), through, done);
      env.drain();

      // Refill the set, so the lines left are dropped copies again
      for (int index = 0; index < 8; index++)
        base.request(0, READ_ONCE, slc_set_line(100 + 8 * round + index));
      env.drain();
    end
    base.set_mode(MODE_RESET);
    for (int index = 0; index < way; index++) base.request(11, READ_ONCE, slc_set_line(index));
  endtask

  // FLOWS ON A POISONED LINE

  // Index-th flow on a line that the SLC holds poisoned
  task automatic poisoned_flow(int index, logic [ADDR_W-1:0] addr);
    mode_t mode;
    mem_attr_t through;
    tb_rn_request done;
    through = '{allocate: 1'b1, cacheable: 1'b1, device: 1'b0, early_write_ack: 1'b0};
    mode = MODE_RESET;
    mode.rsp_combined = index != 7 && index != 10;
    base.set_mode(mode);
    case (index)
      0, 1, 2: begin
        base.make_dirty(1 + index, addr);
        base.request(1 + index, index == 0 ? WRITE_BACK_FULL :
                     index == 1 ? WRITE_BACK_FULL_CLEAN_SH : WRITE_BACK_FULL_CLEAN_SH_PER_SEP, addr);
      end
      3: base.request(4, CLEAN_SHARED, addr);
      4: base.request(4, CLEAN_SHARED_PERSIST_SEP, addr);
      5: base.request(4, MAKE_INVALID, addr);
      6, 7: base.request(5, WRITE_UNIQUE_ZERO, addr);
      8: base.coherence.issue_with_attr(5, WRITE_NO_SNP_ZERO, addr, through, done);
      9: base.coherence.issue_with_attr(6, WRITE_UNIQUE_FULL, addr, through, done);
      10: base.write_line(6, WRITE_UNIQUE_PTL, addr, 0);
      11: base.write_line(6, WRITE_UNIQUE_FULL_CLEAN_SH, addr);
      12: base.write_line(6, WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP, addr);
      13: begin
        mode.cah_policy = CAH_ALWAYS_COMP;
        base.set_mode(mode);
        base.request(7, READ_SHARED, addr);
        base.request(7, WRITE_EVICT_OR_EVICT, addr);
      end
      default: ;
    endcase
  endtask

  // Dirty victims whose writes fail twice are parked poisoned, as in
  // victim_write_fail. Each flow then runs on one line that the model knows is
  // poisoned, a set at a time until every flow has had a line.
  task automatic poisoned_line_flows();
    localparam int Flows = 14;
    int next_flow;
    next_flow = 0;
    for (int round = 0; round < 6 && next_flow < Flows; round++) begin
      logic [ADDR_W-1:0] lines[$];
      tb_err_record_t failed[$];
      bit twice_failed[line_addr_t];
      logic [31:0] status;
      bit slverr;
      for (int way = 0; way < cfg.slc_ways + 4; way++)
        lines.push_back(base.base + ADDR_W'(270 + round + 512 * way) * 64);
      for (int way = 0; way < cfg.slc_ways; way++) base.write_line(0, WRITE_UNIQUE_FULL, lines[way]);
      env.drain();

      // Failing phase, with every record kept
      env.sweep_records();
      env.records.delete();
      env.apb_write(REG_IRQ_STATUS, '1);
      // Sweep back to back. Every dirty line of the set fails twice in turn as parked
      // victims push each other out, about forty records in 500 cycles with bursts a
      // cycle apart, while a sweep takes about twelve cycles to free each record.
      fork
        env.poll_records(1);
      join_none
      env.settings.sn_nderr_percent = 100;
      for (int way = cfg.slc_ways; way < cfg.slc_ways + 4; way++)
        base.write_line(0, WRITE_UNIQUE_FULL, lines[way]);
      env.drain();
      repeat (3000) @(env.vif.cb);
      env.settings.sn_nderr_percent = 0;
      env.drain();
      env.polling = 0;
      repeat (100) @(env.vif.cb);
      env.sweep_records();
      env.apb_read(REG_IRQ_STATUS, status, slverr);
      check(!status[17], $sformatf("IRQ_STATUS %h: a failure found no free record", status));
      failed = env.records;
      foreach (lines[way]) begin
        line_addr_t line;
        line = line_of(lines[way]);
        if (env.model.line_state(line).slc == SLC_ST_POISONED || env.model.dropped.exists(line))
          twice_failed[line] = 1;
      end

      foreach (lines[way]) begin
        tb_line_state state;
        state = env.model.line_state(line_of(lines[way]));
        if (next_flow < Flows && state.slc == SLC_ST_POISONED && !state.park_unsure &&
            !state.slc_maybe) begin
          $display("poisoned_line_flows: flow %0d on line %h", next_flow, line_of(lines[way]));
          poisoned_flow(next_flow++, lines[way]);
          env.drain();
        end
      end
      base.set_mode(MODE_RESET);
      foreach (lines[way]) base.request(7, READ_ONCE, lines[way]);
      env.drain();
      check_put_back_records(twice_failed, failed);
    end
    check(next_flow == Flows, $sformatf("poisoned lines for %0d of %0d flows", next_flow, Flows));
  endtask

  // The model accepts a read that misses a line that may have been parked, and takes
  // the line as dropped. Only the record tells that apart from a read that missed a
  // parked copy, so once every line has been read, each failed reissue must have one
  // record, uncontained where the line was dropped and deferred where it was parked.
  function void check_put_back_records(bit twice_failed[line_addr_t],
                                       tb_err_record_t failed[$]);
    foreach (twice_failed[line]) begin
      int found;
      bit dropped;
      if (env.model.line_state(line).park_unsure) begin
        env.error($sformatf("line %h: no read showed whether it was parked or dropped", line));
        continue;
      end
      dropped = env.model.dropped.exists(line) && env.model.dropped[line];
      found = 0;
      foreach (failed[index])
      if (failed[index].err_type == ERR_SN_NDERR && failed[index].addr == {line, 6'b0} &&
          failed[index].syndrome[9:8] == 2'b10) begin
        found++;
        check(failed[index].severity == (dropped ? SEV_UNCONTAINED : SEV_DEFERRED),
              $sformatf("line %h %s, but its failed reissue has a record of severity %s", line,
                        dropped ? "read from memory" : "parked", failed[index].severity.name()));
      end
      check(found == 1, $sformatf("line %h failed twice and has %0d reissue records", line, found));
    end
  endfunction

  // HOME CHOICES BY SF STATE

  // CopyBack from an RN that still holds the line, sent a number of cycles after
  // another RN's request on the line, so that the other request may pass first
  task automatic copy_back_race(req_opcode_e copy_back, req_opcode_e other,
                                logic [ADDR_W-1:0] addr, int gap);
    if (copy_back == WRITE_EVICT_OR_EVICT) base.request(8, READ_SHARED, addr);
    else base.make_dirty(8, addr);
    env.drain();
    fork
      base.request(9, other, addr);
      begin
        repeat (gap) @(env.vif.cb);
        // Sent only from a valid copy, which the other request's snoop may have taken
        if (env.rns[8].line_state(line_of(addr)) != RN_I) base.request(8, copy_back, addr);
      end
    join
    base.request(10, READ_ONCE, addr);
  endtask

  // Flows on lines that the SLC does not hold, under the Home choices that each SF
  // state allows. Reads do not fill the SLC here, so every line is a miss.
  task automatic sf_state_choices();
    mode_t mode;
    alloc_policy_t alloc;
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    alloc.write_no_snp = 1;
    alloc.write_zero = 1;
    env.apb_write(REG_ALLOC, 32'(alloc));

    // Write Zero allocating with the SF empty, self, shared and owned
    base.request(0, WRITE_UNIQUE_ZERO, line(300));
    base.request(1, READ_SHARED, line(301));
    env.rns[1].state.delete(line_of(line(301)));
    base.request(1, WRITE_UNIQUE_ZERO, line(301));
    base.request(2, READ_SHARED, line(302));
    base.request(3, READ_SHARED, line(302));
    base.request(0, WRITE_UNIQUE_ZERO, line(302));
    base.make_dirty(2, line(303));
    base.request(0, WRITE_UNIQUE_ZERO, line(303));

    // Full-line writes allocating beside sharers and unsnooped, and a CopyBack
    // allocating from the named owner
    base.request(2, READ_SHARED, line(304));
    base.request(3, READ_SHARED, line(304));
    base.write_line(0, WRITE_UNIQUE_FULL, line(304));
    base.write_line(0, WRITE_NO_SNP_FULL, line(305));
    base.make_dirty(4, line(306));
    base.request(4, WRITE_BACK_FULL, line(306));
    env.drain();

    // Separate responses to the only RN present
    mode = MODE_RESET;
    mode.rsp_combined = 0;
    base.set_mode(mode);
    alloc.write_zero = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));
    base.request(5, READ_SHARED, line(307));
    env.rns[5].state.delete(line_of(line(307)));
    base.write_line(5, WRITE_UNIQUE_PTL, line(307), 0);
    base.request(5, READ_SHARED, line(308));
    env.rns[5].state.delete(line_of(line(308)));
    base.request(5, WRITE_UNIQUE_ZERO, line(308));
    env.drain();

    // CMO at Home and to memory from the only RN present
    base.set_mode(MODE_RESET);
    base.request(6, READ_SHARED, line(309));
    env.rns[6].state.delete(line_of(line(309)));
    base.write_line(6, WRITE_UNIQUE_FULL_CLEAN_SH, line(309));
    base.request(6, READ_SHARED, line(310));
    env.rns[6].state.delete(line_of(line(310)));
    base.write_line(6, WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP, line(310));
    env.drain();

    // Comp alone on a miss, and racing MakeInvalid and ReadUnique, whose passes leave
    // the SF empty or owned by another RN
    mode = MODE_RESET;
    mode.cah_policy = CAH_ALWAYS_COMP;
    base.set_mode(mode);
    base.request(7, READ_SHARED, line(311));
    base.request(7, WRITE_EVICT_OR_EVICT, line(311));
    for (int gap = 0; gap < 4; gap++) begin
      copy_back_race(WRITE_EVICT_OR_EVICT, MAKE_INVALID, line(312 + gap), gap);
      copy_back_race(WRITE_EVICT_OR_EVICT, READ_UNIQUE, line(316 + gap), gap);
      copy_back_race(WRITE_BACK_FULL_CLEAN_SH, READ_UNIQUE, line(320 + gap), gap);
    end
    env.drain();
    base.set_mode(MODE_RESET);
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
    for (int index = 300; index < 312; index++) base.request(11, READ_ONCE, line(index));
  endtask

  // HOME CHOICES IN AN IMPRECISE SF SET

  // Two bits of the line's SF way flip, and the model forgets the RNs that hold it
  task automatic lose_sf_way(logic [ADDR_W-1:0] addr);
    tb_line_state state;
    env.drain();
    check(env.ram_backdoor.flip_sf_way(line_of(addr), 2),
          $sformatf("SF backdoor found no way for line %h", line_of(addr)));
    env.model.mark_imprecise(env.model.sf_set_of(line_of(addr)));
    state = env.model.line_state(line_of(addr));
    state.presence = '0;
    state.owner_valid = 0;
  endtask

  // Lines whose SF ways are lost, so that each pass finds the set imprecise. The RNs
  // that still hold them send CopyBacks answered with Comp alone or carrying a CMO to
  // Home or to memory. Misses in the set then run a CMO to memory and an allocating
  // Write Zero.
  task automatic imprecise_set_choices();
    mode_t mode;
    alloc_policy_t alloc;
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    alloc.write_zero = 1;
    env.apb_write(REG_ALLOC, 32'(alloc));
    mode = MODE_RESET;
    mode.cah_policy = CAH_ALWAYS_COMP;
    base.set_mode(mode);

    // CopyBacks
    base.request(0, READ_SHARED, sf_set_line(97, 0));
    base.request(1, READ_SHARED, sf_set_line(97, 0));
    lose_sf_way(sf_set_line(97, 0));
    base.request(0, WRITE_EVICT_OR_EVICT, sf_set_line(97, 0));
    base.make_dirty(2, sf_set_line(97, 1));
    lose_sf_way(sf_set_line(97, 1));
    base.request(2, WRITE_BACK_FULL_CLEAN_SH, sf_set_line(97, 1));
    base.make_dirty(3, sf_set_line(97, 2));
    lose_sf_way(sf_set_line(97, 2));
    base.request(3, WRITE_BACK_FULL_CLEAN_SH_PER_SEP, sf_set_line(97, 2));
    env.drain();
    for (int way = 0; way < 3; way++)
      base.expect_records(ERR_SF_UE, line_of(sf_set_line(97, way)), 1);

    // Misses
    base.request(4, CLEAN_SHARED_PERSIST_SEP, sf_set_line(97, 3));
    base.write_line(4, WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP, sf_set_line(97, 4));
    base.request(5, WRITE_UNIQUE_ZERO, sf_set_line(97, 5));
    env.drain();
    base.set_mode(MODE_RESET);
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
    for (int way = 0; way < 6; way++) base.request(6, READ_ONCE, sf_set_line(97, way));
  endtask

  // ALLOCATION FROM THE ONLY RN PRESENT

  // The SF names the requester alone and the SLC misses, which the stimulus must reach
  function void expect_self_miss(int rn, logic [ADDR_W-1:0] addr);
    tb_line_state state;
    logic [RN_MAX-1:0] only;
    state = env.model.line_state(line_of(addr));
    only = '0;
    only[rn] = 1'b1;
    check(state.presence == only && state.slc == SLC_ST_INVALID && !state.slc_maybe,
          $sformatf("line %h: presence %h, SLC %s before the write of RN%0d", line_of(addr),
                    state.presence, state.slc.name(), rn));
  endfunction

  // WriteUniqueFull and WriteUniqueFullStash from an RN that dropped its copy silently,
  // once as the named owner and once as the last sharer, on lines the SLC does not
  // hold. The SF is Self, so the pass snoops no one and allocates under write_unique.
  // Later reads must then hit the SLC copy.
  task automatic write_unique_self_allocate();
    mode_t mode;
    alloc_policy_t alloc;
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));
    for (int round = 0; round < 2; round++) begin
      int first;
      first = 400 + 10 * round;
      mode = MODE_RESET;
      mode.rsp_combined = round == 0;
      base.set_mode(mode);

      // Owner of a copy it dropped
      base.request(1, READ_UNIQUE, line(first));
      env.rns[1].state.delete(line_of(line(first)));
      expect_self_miss(1, line(first));
      base.write_line(1, WRITE_UNIQUE_FULL, line(first));

      // Last sharer, after the other sharer's Evict
      base.request(2, READ_SHARED, line(first + 1));
      base.request(3, READ_SHARED, line(first + 1));
      base.request(3, EVICT, line(first + 1));
      env.rns[2].state.delete(line_of(line(first + 1)));
      expect_self_miss(2, line(first + 1));
      base.write_line(2, WRITE_UNIQUE_FULL, line(first + 1));

      // Stash form, from the owner
      base.request(4, READ_CLEAN, line(first + 2));
      env.rns[4].state.delete(line_of(line(first + 2)));
      expect_self_miss(4, line(first + 2));
      base.write_line(4, WRITE_UNIQUE_FULL_STASH, line(first + 2));
      env.drain();
    end
    base.set_mode(MODE_RESET);
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
    for (int round = 0; round < 2; round++)
    for (int index = 0; index < 3; index++) base.request(5, READ_ONCE, line(400 + 10 * round + index));
  endtask

  // ReadShared and ReadClean from an RN that dropped its copy silently, as the named owner
  // and as the last sharer. The SF names only the requester, so nothing is snooped and the
  // line comes UC, which the model checks against SC.
  task automatic read_shared_self();
    alloc_policy_t alloc;
    mode_t mode;
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));

    // Owner of a copy it dropped
    base.request(1, READ_UNIQUE, line(430));
    env.rns[1].state.delete(line_of(line(430)));
    expect_self_miss(1, line(430));
    base.request(1, READ_SHARED, line(430));
    check(env.rns[1].line_state(line_of(line(430))) == RN_UC, "ReadShared of the owner: not UC");

    base.request(4, READ_CLEAN, line(431));
    env.rns[4].state.delete(line_of(line(431)));
    expect_self_miss(4, line(431));
    base.request(4, READ_CLEAN, line(431));
    check(env.rns[4].line_state(line_of(line(431))) == RN_UC, "ReadClean of the owner: not UC");

    // Last sharer, after the other sharer's Evict
    base.request(2, READ_SHARED, line(432));
    base.request(3, READ_SHARED, line(432));
    base.request(3, EVICT, line(432));
    env.rns[2].state.delete(line_of(line(432)));
    expect_self_miss(2, line(432));
    base.request(2, READ_SHARED, line(432));
    check(env.rns[2].line_state(line_of(line(432))) == RN_UC,
          "ReadShared of the last sharer: not UC");
    env.drain();

    // WriteUniqueFull from an owner that dropped its copy, with combined responses and
    // no allocation
    alloc.write_unique = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));
    mode = MODE_RESET;
    mode.rsp_combined = 1;
    base.set_mode(mode);
    base.request(6, READ_UNIQUE, line(433));
    env.rns[6].state.delete(line_of(line(433)));
    expect_self_miss(6, line(433));
    base.write_line(6, WRITE_UNIQUE_FULL, line(433));
    env.drain();
    base.set_mode(MODE_RESET);

    // The new owners answer snoops as owners
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
    for (int index = 0; index < 4; index++) base.request(5, READ_UNIQUE, line(430 + index));
    env.drain();
  endtask

  // CLEAN COPYBACK DATA ALLOCATED

  // Way-th line of a second SLC set
  function logic [ADDR_W-1:0] fill_set_line(int way);
    return base.base + ADDR_W'(290 + 512 * way) * 64;
  endfunction

  // Owner's clean copy written back by a CopyBack on an SLC miss
  task automatic clean_copy_back(int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr,
                                 bit cah = 0);
    tb_line_state state;
    state = env.model.line_state(line_of(addr));
    check(state.owner_valid && state.owner == rn && state.slc == SLC_ST_INVALID &&
              env.rns[rn].line_state(line_of(addr)) inside {RN_UC, RN_SC},
          $sformatf("line %h: RN%0d in %s, owner named %0b, SLC %s before its %s", line_of(addr), rn,
                    env.rns[rn].line_state(line_of(addr)).name(), state.owner_valid,
                    state.slc.name(), opcode.name()));
    base.request(rn, opcode, addr, '0, 0, 0, cah);
  endtask

  // CopyBacks of clean data from the named owner miss the SLC and allocate under
  // copy_back, so the data's Resp UC or SC must leave the way clean. A CMO to memory on
  // half of the lines then sends nothing but the CMO, a read of every line hits, and
  // clean fills of the set evict them without a write.
  task automatic copy_back_clean_fill();
    mode_t mode;
    alloc_policy_t alloc;
    req_opcode_e opcodes[5] = '{WRITE_BACK_FULL, WRITE_EVICT_FULL, WRITE_CLEAN_FULL,
                                WRITE_EVICT_OR_EVICT, WRITE_BACK_FULL_CLEAN_SH};
    int ways;
    bit from_shared;
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));

    // From UC, the CMO form with its CMO at Home, and CAH under CAH_ALWAYS_DATA
    foreach (opcodes[index]) begin
      base.request(1 + index, READ_UNIQUE, fill_set_line(index));
      clean_copy_back(1 + index, opcodes[index], fill_set_line(index));
    end
    base.request(6, READ_UNIQUE, fill_set_line(5));
    clean_copy_back(6, WRITE_BACK_FULL, fill_set_line(5), 1);
    ways = 6;

    // From SC, an owner that a SnpOnce left in SC is still named. The RN picks its
    // answer, so lines are tried until one answer leaves SC. The others stay out of the
    // SLC, because read fills are off and clean snoop data is not allocated.
    from_shared = 0;
    for (int tries = 0; tries < 20 && !from_shared; tries++) begin
      logic [ADDR_W-1:0] addr;
      addr = fill_set_line(ways++);
      base.request(7, READ_UNIQUE, addr);
      base.request(8, READ_ONCE, addr);
      if (env.rns[7].line_state(line_of(addr)) == RN_SC) begin
        clean_copy_back(7, WRITE_BACK_FULL, addr);
        from_shared = 1;
      end else if (env.rns[7].line_state(line_of(addr)) == RN_UC) begin
        base.request(7, EVICT, addr);
      end
    end
    check(from_shared, "no SnpOnce left the owner in SC in 20 tries");
    env.drain();

    // CMO to memory on the even lines
    mode = MODE_RESET;
    mode.observer = 1;
    base.set_mode(mode);
    for (int way = 0; way < ways; way += 2) base.request(9, CLEAN_SHARED, fill_set_line(way));
    env.drain();
    base.set_mode(MODE_RESET);

    // Reads hit, then clean fills of the set evict the copies
    for (int way = 0; way < ways; way++) base.request(10, READ_ONCE, fill_set_line(way));
    env.drain();
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
    for (int way = 0; way < 2 * cfg.slc_ways; way++)
      base.request(11, READ_ONCE, fill_set_line(100 + way));
    env.drain();
    for (int way = 0; way < ways; way++) base.request(12, READ_ONCE, fill_set_line(way));
  endtask

  // ORDERED READS

  // Finished ordered reads. A class member, because Verilator 5.052 cannot write a
  // task's own queue from a process the task forked.
  tb_rn_request ordered_done[$];

  task automatic ordered_read(int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr,
                              order_e order);
    req_flit_t flit;
    tb_rn_request request;
    flit = env.rns[rn].make_request(opcode, addr);
    flit.order = order;
    env.rns[rn].transact_request(flit, '0, 0, request);
    ordered_done.push_back(request);
  endtask

  // Ordered ReadNoSnp and ReadOnce on lines with no request ahead of them, so that
  // each ReadReceipt is owed from allocation while the pass follows at once. The
  // lines hit the SLC, fill it or miss without a fill. First one read at a time, then
  // 128 reads at once from eight RNs. A slow SN keeps the misses in the tracker, so
  // that some reads are retried and entries are taken again as soon as they are freed.
  task automatic ordered_read_stream();
    localparam int Burst = 128;
    alloc_policy_t alloc;
    req_opcode_e opcodes[2] = '{READ_NO_SNP, READ_ONCE};
    int next;
    int latency_min;
    int latency_max;
    int retried;
    next = 500;
    ordered_done.delete();
    latency_min = env.settings.sn_latency_min;
    latency_max = env.settings.sn_latency_max;

    // One at a time
    foreach (opcodes[op])
    for (int source = 0; source < 3; source++)
    for (int order = 0; order < 2; order++) begin
      logic [ADDR_W-1:0] addr;
      addr = line(next++);
      alloc = ALLOC_RESET;
      alloc.read_fill = source != 2;
      env.apb_write(REG_ALLOC, 32'(alloc));
      if (source == 0) base.request(0, opcodes[op], addr);
      ordered_read(1 + order, opcodes[op], addr, order ? ORDER_ENDPOINT : ORDER_REQUEST);
    end

    // Eight RNs at once, half of the lines held by the SLC, with and without read fills
    for (int round = 0; round < 2; round++) begin
      int first;
      first = next;
      alloc = ALLOC_RESET;
      alloc.read_fill = round == 0;
      env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
      for (int index = 0; index < Burst; index += 2)
        base.request(0, opcodes[(index / 2) % 2], line(first + index));
      env.drain();
      env.apb_write(REG_ALLOC, 32'(alloc));
      env.settings.sn_latency_min = 300;
      env.settings.sn_latency_max = 400;
      next += Burst;
      fork
        begin
          for (int rn = 0; rn < 8; rn++)
          for (int index = 0; index < Burst / 8; index++) begin
            fork
              automatic int requester = 1 + rn;
              automatic int number = first + Burst / 8 * rn + index;
              automatic int pick = index;
              ordered_read(requester, opcodes[(number - first) / 2 % 2], line(number),
                           pick % 3 == 0 ? ORDER_ENDPOINT : ORDER_REQUEST);
            join_none
          end
          wait fork;
        end
      join
      env.drain();
      env.settings.sn_latency_min = latency_min;
      env.settings.sn_latency_max = latency_max;
    end

    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
    check(ordered_done.size() == 12 + 2 * Burst,
          $sformatf("%0d of %0d ordered reads finished", ordered_done.size(), 12 + 2 * Burst));
    retried = 0;
    foreach (ordered_done[index]) begin
      retried += ordered_done[index].retried;
      check(ordered_done[index].receipts == 1,
            $sformatf("%s of line %h: %0d ReadReceipts", ordered_done[index].flit.opcode.name(),
                      line_of(ordered_done[index].flit.addr), ordered_done[index].receipts));
    end
    $display("ordered_read_stream: %0d of %0d ordered reads retried", retried, ordered_done.size());
    check(retried > 0, "no ordered read was retried, so the bursts did not fill the tracker");
  endtask
endclass
