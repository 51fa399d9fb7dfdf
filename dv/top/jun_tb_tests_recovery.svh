  // ERRORS, CONTAINMENT AND RECOVERY
  // Included in the body of jun_tests.

  localparam logic [11:0] REG_SCRUB_INTERVAL = 12'h038;

  function tb_ram_flipper ram();
    tb_ram_flipper flipper;
    if (env.ram_backdoor == null || !$cast(flipper, env.ram_backdoor)) return null;
    flipper.model = env.model;
    return flipper;
  endfunction

  // Starts a request and returns the RN's record of it once it is outstanding
  task automatic issue(int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr, tb_line_t data,
                       output tb_rn_request handle, input int order = 0);
    line_addr_t line;
    line = line_of(addr);
    handle = null;
    fork
      request(rn, opcode, addr, data, 0, order);
    join_none
    while (handle == null) begin
      foreach (env.rns[rn].outstanding[txn_id])
      if (line_of(env.rns[rn].outstanding[txn_id].flit.addr) == line &&
          env.rns[rn].outstanding[txn_id].flit.opcode == opcode)
        handle = env.rns[rn].outstanding[txn_id];
      if (handle == null) #1;
    end
  endtask

  // Records of one type on one line, after a sweep
  function int records_on(err_type_e err_type, line_addr_t line, bit any_line = 0);
    int found;
    found = 0;
    foreach (env.records[index])
    if (env.records[index].err_type == err_type &&
        (any_line || env.records[index].addr == {line, 6'b0}))
      found++;
    return found;
  endfunction

  task automatic expect_records(err_type_e err_type, line_addr_t line, int expected,
                                bit any_line = 0);
    int found;
    env.sweep_records();
    found = records_on(err_type, line, any_line);
    if (found != expected)
      env.error($sformatf(
                "%0d %s records on line %h, expected %0d", found, err_type.name(), line, expected));
    else env.scoreboard.checks++;
  endtask

  // Word index of the last record of a type, or -1
  function int record_word(err_type_e err_type);
    int word;
    word = -1;
    foreach (env.records[index])
    if (env.records[index].err_type == err_type) word = env.records[index].syndrome[2:0];
    return word;
  endfunction

  task automatic set_alloc_write_no_snp(bit allocate);
    alloc_policy_t alloc;
    alloc = ALLOC_RESET;
    alloc.write_no_snp = allocate;
    env.apb_write(REG_ALLOC, 32'(alloc));
  endtask

  // The downstream write of a line whose data a flip poisoned in the write buffer
  task automatic poison_down_write(line_addr_t line, int word);
    for (int wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
      foreach (env.model.by_sn_txn[id]) begin
        tb_down down;
        down = env.model.by_sn_txn[id];
        if (down.line == line && down.kind inside {DOWN_WRITE, DOWN_WRITE_CMO} && !down.dead &&
            !(down.comp_seen && !down.data_due)) begin
          down.data.poison[word] = 1'b1;
          return;
        end
      end
      @(env.vif.cb);
    end
    env.error($sformatf("no downstream write of line %h to poison", line));
  endtask

  // WRITE BUFFER

  // A flip in the buffered data of a WriteNoSnpFull that waits for the SN's DBIDResp
  task automatic dbuf_flip_write(int rn, logic [ADDR_W-1:0] addr, int bit_count,
                                 output tb_rn_request handle, output bit flipped,
                                 input bit ordered = 0);
    tb_line_t data;
    line_addr_t line;
    int word;
    line = line_of(addr);
    data = tb_random::line();
    word = $urandom % WORDS_PER_LINE;
    env.sn.line_fault[line] = SN_FAULT_HOLD;
    issue(rn, WRITE_NO_SNP_FULL, addr, data, handle, ordered ? ORDER_REQUEST : ORDER_NONE);
    flipped = 0;
    wait (handle.data_sent || handle.done);

    // With DWT the DBID is the SN's and the data never enters the write buffer
    if (!handle.dbid_seen || handle.data_target != cfg.hn_node_id) return;

    // The flip waits a few cycles after the beat lands, so a later write of the same
    // row (a merge) cannot undo it unseen
    for (int wait_cycles = 0; wait_cycles < 200; wait_cycles++) begin
      int bank;
      bank = (word / WORDS_PER_BEAT) * 2 + handle.dbid % 2;
      if (ram().find_field(ram().rows.peek(RAM_DBUF, bank, handle.dbid / 2),
                           ram().rows.row_bits(RAM_DBUF), 64, data.data[64*word+:64]) >= 0) begin
        repeat (8) @(env.vif.cb);
        flipped = ram().flip_dbuf_word(handle.dbid, word, data.data[64*word+:64], bit_count);
        break;
      end
      @(env.vif.cb);
    end
    if (!flipped) return;
    if (bit_count == 2) poison_down_write(line, word);
  endtask

  task automatic dbuf_bit_flip();
    set_mode(MODE_RESET);
    set_alloc_write_no_snp(0);
    env.drain();
    for (int bit_count = 1; bit_count <= 2; bit_count++) begin
      logic [ADDR_W-1:0] addr;
      tb_rn_request handle;
      bit flipped;
      addr = line_address(1100 + bit_count);
      dbuf_flip_write(0, addr, bit_count, handle, flipped);
      if (!flipped) begin
        env.error($sformatf("write data of line %h never found in the write buffer", line_of(addr)));
        continue;
      end
      $display("dbuf_bit_flip: %s", ram().last.describe());
      wait (handle.done);
      env.drain();
      request(1, READ_NO_SNP, addr);
      expect_records(bit_count == 1 ? ERR_DBUF_CE : ERR_DBUF_UE, line_of(addr), 1);
    end
  endtask

  // SLC DATA AND TAGS

  // Single and double flips in the data and in each tag copy of lines the SLC holds
  task automatic slc_bit_flip();
    for (int variant = 0; variant < 6; variant++) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      int word;
      int bit_count;
      bit flipped;
      err_type_e err_type;
      addr = line_address(1120 + variant);
      line = line_of(addr);
      bit_count = variant % 2 + 1;
      word = $urandom % WORDS_PER_LINE;
      write_line(0, WRITE_UNIQUE_FULL, addr);
      env.drain();
      if (variant < 2) begin
        flipped = ram().flip_slc_data(line, word, bit_count);
        if (bit_count == 2) env.model.lines[line].slc_data.poison[word] = 1'b1;
        err_type = bit_count == 1 ? ERR_SLC_DATA_CE : ERR_SLC_DATA_UE;
      end else begin
        flipped = ram().flip_slc_tag(line, variant / 2 - 1, bit_count);
        err_type = ERR_SLC_TAG;
      end
      if (!flipped) begin
        env.error($sformatf("line %h not found for flip variant %0d", line, variant));
        continue;
      end
      $display("slc_bit_flip: %s", ram().last.describe());
      request(1, READ_ONCE, addr);
      env.drain();
      expect_records(err_type, line, 1);
      if (variant < 2 && record_word(err_type) != word)
        env.error($sformatf("%s record names word %0d, flipped %0d", err_type.name(),
                            record_word(err_type), word));
      if (variant >= 2)
        foreach (env.records[index])
        if (env.records[index].err_type == ERR_SLC_TAG && env.records[index].syndrome[4])
          env.error("SLC_TAG record marks both copies failed after a flip in one copy");
    end
  endtask

  // SCRUBBER

  // The scrubber repairs a single flip and rewrites a double flip poisoned. Either
  // is logged once, with address zero, so a later read of the line logs nothing.
  task automatic scrub_flip(int bit_count);
    logic [ADDR_W-1:0] addr;
    line_addr_t line;
    int word;
    err_type_e err_type;
    addr = line_address(1130 + bit_count);
    line = line_of(addr);
    word = $urandom % WORDS_PER_LINE;
    err_type = bit_count == 1 ? ERR_SLC_DATA_CE : ERR_SLC_DATA_UE;
    write_line(0, WRITE_UNIQUE_FULL, addr);
    env.drain();
    if (!ram().flip_slc_data(line, word, bit_count)) begin
      env.error($sformatf("line %h not found in the SLC data", line));
      return;
    end
    $display("scrub: %s", ram().last.describe());
    env.apb_write(REG_SCRUB_INTERVAL, 32'd1);

    // Every row is visited within rows x interval cycles
    for (int waited = 0; waited < 10000 && records_on(err_type, 0) == 0; waited += 64) begin
      repeat (64) @(env.vif.cb);
      env.sweep_records();
    end
    env.apb_write(REG_SCRUB_INTERVAL, 32'd0);
    expect_records(err_type, 0, 1);
    if (record_word(err_type) != word)
      env.error($sformatf("scrub record names word %0d, flipped %0d", record_word(err_type), word));
    if (bit_count == 1) begin
      int bank;
      int row;
      int offset;
      if (!ram().find_slc_word(line, env.model.lines[line].slc_data, word, bank, row, offset))
        env.error("scrubber left the corrected word unrepaired in the array");
    end else env.model.lines[line].slc_data.poison[word] = 1'b1;
    request(1, READ_ONCE, addr);
    env.drain();
    expect_records(err_type, line, 0);
    expect_records(err_type, 0, 1);
  endtask

  task automatic scrub_single_bit();
    scrub_flip(1);
  endtask

  task automatic scrub_double_bit();
    scrub_flip(2);
  endtask

  // SILENT SUBORDINATE

  task automatic short_watchdog();
    env.apb_write(REG_WDOG_TICK, 32'd16);
    env.apb_write(REG_WDOG_LIMIT, 32'd16);
  endtask

  // DWT write whose SN says nothing: Home sends DBIDResp, takes the data and completes
  task automatic silent_sn_dwt();
    mode_t mode;
    mode = MODE_RESET;
    mode.dwt = 1;
    set_mode(mode);
    short_watchdog();
    env.sn.line_fault[line_of(line_address(500))] = SN_FAULT_SILENT;
    write_line(0, WRITE_NO_SNP_FULL, line_address(500));
    env.drain();
    expect_records(ERR_SN_TIMEOUT, line_of(line_address(500)), 1);
    write_line(1, WRITE_NO_SNP_FULL, line_address(500));
    request(2, READ_NO_SNP, line_address(500));
  endtask

  // Reads the SN may answer straight to the requester, each hit by a silent SN
  task automatic silent_sn_dmt();
    int direct_reads;
    alloc_policy_t alloc;
    short_watchdog();
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));
    direct_reads = 0;
    fork
      forever begin
        @(env.vif.mon);
        if (env.vif.mon.sn_txreq_flit_valid && env.vif.mon.sn_txreq_flit.opcode == READ_NO_SNP &&
            env.vif.mon.sn_txreq_flit.return_nid != cfg.hn_node_id)
          direct_reads++;
      end
    join_none
    for (int index = 0; index < 4; index++) begin
      env.sn.line_fault[line_of(line_address(510 + index))] = SN_FAULT_SILENT;
      request(index, index % 2 ? READ_ONCE : READ_NO_SNP, line_address(510 + index));
    end
    env.drain();
    for (int index = 0; index < 4; index++)
      expect_records(ERR_SN_TIMEOUT, line_of(line_address(510 + index)), 1);
    if (direct_reads == 0) env.error("no read went to the SN with DMT");
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  // The SN sends its DBIDResp and notice for a DWT write, then nothing. Home sends only
  // the Comp, with RespErr mapped from SN_TIMEOUT, and no second DBIDResp.
  task automatic silent_sn_after_dbid();
    mode_t mode;
    mode = MODE_RESET;
    mode.dwt = 1;
    set_mode(mode);
    short_watchdog();
    for (int index = 0; index < 2; index++) begin
      env.sn.line_fault[line_of(line_address(500 + index))] = SN_FAULT_SILENT_AFTER_DBID;
      write_line(index, index == 0 ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL,
                 line_address(500 + index), index == 0);
      env.drain();
      expect_records(ERR_SN_TIMEOUT, line_of(line_address(500 + index)), 1);
    end
  endtask

  // WriteNoSnpDef without DWT whose SN stays silent before its DBIDResp, with full and
  // partial data, then one that fails with NDERR after its data went out. The first
  // two are reissued as WriteNoSnpPtl, because their data never went out, and the
  // third as WriteNoSnpFull, because every byte of the data it sent was enabled.
  // Written by the watcher tasks below. They are class members, because Verilator 5.052
  // cannot write a task's associative array from a process the task forked.
  int reissues[line_addr_t];  // WriteNoSnpPtl and WriteNoSnpFull requests per line
  req_opcode_e reissue[line_addr_t];
  bit watching;
  line_addr_t zero_lines[int];  // WriteNoSnpZero by SN TxnID
  int zero_answer_cycle[line_addr_t];

  task automatic watch_plain_writes();
    while (watching) begin
      @(env.vif.mon);
      if (env.vif.mon.sn_txreq_flit_valid &&
          env.vif.mon.sn_txreq_flit.opcode inside {WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL}) begin
        line_addr_t line;
        line = line_of(env.vif.mon.sn_txreq_flit.addr);
        reissues[line] = reissues.exists(line) ? reissues[line] + 1 : 1;
        reissue[line] = env.vif.mon.sn_txreq_flit.opcode;
      end
    end
  endtask

  task automatic watch_zero_answers();
    while (watching) begin
      @(env.vif.mon);
      if (env.vif.mon.sn_txreq_flit_valid &&
          env.vif.mon.sn_txreq_flit.opcode == WRITE_NO_SNP_ZERO)
        zero_lines[env.vif.mon.sn_txreq_flit.txn_id] = line_of(env.vif.mon.sn_txreq_flit.addr);
      if (env.vif.mon.sn_rxrsp_flit_valid &&
          env.vif.mon.sn_rxrsp_flit.opcode inside {COMP, COMP_DBID_RESP} &&
          zero_lines.exists(env.vif.mon.sn_rxrsp_flit.txn_id))
        zero_answer_cycle[zero_lines[env.vif.mon.sn_rxrsp_flit.txn_id]] = env.cycle;
    end
  endtask

  task automatic silent_sn_write_def();
    req_opcode_e expected[3] = '{WRITE_NO_SNP_PTL, WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL};
    set_mode(MODE_RESET);
    short_watchdog();
    env.drain();
    watching = 1;
    fork
      watch_plain_writes();
    join_none
    for (int index = 0; index < 3; index++) begin
      line_addr_t line;
      line = line_of(line_address(1300 + index));
      env.sn.line_fault[line] = index < 2 ? SN_FAULT_SILENT : SN_FAULT_NDERR;
      write_line(index, WRITE_NO_SNP_DEF, line_address(1300 + index), index != 1);
      env.drain();
      expect_records(index < 2 ? ERR_SN_TIMEOUT : ERR_SN_NDERR, line, 1);
      if (!reissues.exists(line) || reissues[line] != 1 || reissue[line] != expected[index])
        env.error($sformatf("WriteNoSnpDef %0d on line %h: %0d reissues, the last %s, expected one %s",
                            index, line, reissues.exists(line) ? reissues[line] : 0,
                            reissue.exists(line) ? reissue[line].name() : "none",
                            expected[index].name()));
      else env.scoreboard.checks++;
      request(3, READ_NO_SNP, line_address(1300 + index));
    end
    watching = 0;
  endtask

  // WriteUniqueZero with EWA set on an SLC miss, whose WriteNoSnpZero the SN answers
  // with DERR. The Comp waits only for the snoop response, so it carries the mapped
  // DERR when the SN's answer came first and OK when the SN answered after it.
  task automatic write_zero_sn_error();
    int home_comp_cycle;
    int orders[2];
    int saved_delay;
    int saved_latency;
    bit saved_fixed;
    saved_delay = env.settings.rn_delay_max;
    saved_latency = env.settings.sn_latency_min;
    saved_fixed = env.settings.sn_fixed_latency;
    env.drain();
    watching = 1;
    fork
      watch_zero_answers();
    join_none
    orders = '{0, 0};
    for (int variant = 0; variant < 8; variant++) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      mode_t mode;
      tb_rn_request done;
      logic [1:0] expected;
      bit sn_first;
      addr = line_address(1310 + variant);
      line = line_of(addr);
      mode = MODE_RESET;
      mode.rsp_combined = variant[1];
      set_mode(mode);

      // A copy in another RN to snoop, and no SLC copy, so the zero line goes down
      coherence.issue_with_attr(2, READ_UNIQUE, addr,
                                '{allocate: 1'b0, cacheable: 1'b1, device: 1'b0,
                                  early_write_ack: 1'b1}, done);
      env.drain();
      env.sn.line_fault[line] = SN_FAULT_DERR;
      env.settings.rn_delay_max = variant[0] ? 400 : 0;
      env.settings.sn_fixed_latency = 1;
      env.settings.sn_latency_min = variant[0] ? 4 : 200;
      fork
        begin
          coherence.issue_with_attr(0, WRITE_UNIQUE_ZERO, addr,
                                    '{allocate: 1'b1, cacheable: 1'b1, device: 1'b0,
                                      early_write_ack: 1'b1}, done);
        end
        begin
          // The Comp or CompDBIDResp to RN0 for this line
          bit seen;
          seen = 0;
          while (!seen) begin
            @(env.vif.mon);
            seen = env.vif.mon.txrsp_flit_valid && env.vif.mon.txrsp_flit.tgt_id == 0 &&
                env.vif.mon.txrsp_flit.opcode inside {COMP, COMP_DBID_RESP};
          end
          home_comp_cycle = env.cycle;
        end
      join
      env.settings.rn_delay_max = saved_delay;
      env.settings.sn_fixed_latency = saved_fixed;
      env.settings.sn_latency_min = saved_latency;
      env.drain();
      sn_first = zero_answer_cycle.exists(line) && zero_answer_cycle[line] < home_comp_cycle;
      orders[sn_first]++;
      expected = sn_first ? env.model.mapped(ERR_SN_DERR) : RESP_ERR_OK;
      if (done.resp_err != expected)
        env.error($sformatf("WriteUniqueZero variant %0d, SN answer %s the Comp: RespErr %0d, expected %0d",
                            variant, sn_first ? "before" : "after", done.resp_err, expected));
      else env.scoreboard.checks++;
      expect_records(ERR_SN_DERR, line, 1);
    end
    watching = 0;
    if (orders[0] == 0 || orders[1] == 0)
      env.error($sformatf("SN answer before the Comp in %0d variants and after it in %0d, want both",
                          orders[1], orders[0]));
    set_mode(MODE_RESET);
  endtask

  // The SN answers a write past the watchdog. Home reissues it, and answers the late
  // DBIDResp on the dead slot with WriteDataCancel.
  task automatic late_dbid_dead_slot();
    line_addr_t line;
    int cancels;
    int reason;
    line = line_of(line_address(520));
    set_mode(MODE_RESET);
    set_alloc_write_no_snp(0);
    short_watchdog();
    env.drain();
    cancels = 0;
    fork
      forever begin
        @(env.vif.mon);
        if (env.vif.mon.sn_txdat_flit_valid &&
            env.vif.mon.sn_txdat_flit.opcode == WRITE_DATA_CANCEL)
          cancels++;
      end
    join_none
    env.sn.line_fault[line] = SN_FAULT_LATE;
    write_line(0, WRITE_NO_SNP_FULL, line_address(520));
    env.drain();
    for (int waited = 0; waited < env.sn.late_cycles + 2000 && cancels < 2; waited++)
      @(env.vif.cb);
    repeat (200) @(env.vif.cb);
    if (cancels != 2)
      env.error($sformatf("%0d WriteDataCancel beats for the late DBIDResp, expected 2", cancels));
    else env.scoreboard.checks++;
    expect_records(ERR_SN_TIMEOUT, line, 1);
    reason = -1;
    foreach (env.records[index])
    if (env.records[index].err_type == ERR_PROTOCOL && env.records[index].syndrome[12:8] == 6 &&
        env.records[index].syndrome[15:13] == 3)
      reason = 6;
    if (reason != 6) env.error("no PROTOCOL record with reason 6 on SN RXRSP for the late DBIDResp");
    else env.scoreboard.checks++;
    request(1, READ_NO_SNP, line_address(520));
  endtask

  // RN WAITS

  // Slow RNs past a short watchdog are logged, never aborted, and the line goes on
  task automatic rn_timeout();
    line_addr_t line;
    int wrong;
    line = line_of(line_address(530));
    env.apb_write(REG_WDOG_TICK, 32'd16);
    env.apb_write(REG_WDOG_LIMIT, 32'd4);
    env.settings.sn_fixed_latency = 1;
    env.settings.sn_latency_min = 4;
    env.settings.rn_delay_max = 400;
    fork
      env.poll_records();
    join_none
    fork
      begin
        for (int rn = 0; rn < 4; rn++)
        fork
          automatic int node = rn;
          write_line(node, WRITE_UNIQUE_FULL, line_address(530));
        join_none
        wait fork;
      end
    join
    env.settings.rn_delay_max = 8;
    request(4, READ_ONCE, line_address(530));
    request(5, READ_UNIQUE, line_address(530));
    env.drain();
    env.polling = 0;
    env.sweep_records();
    env.settings.sn_fixed_latency = 0;
    env.apb_write(REG_WDOG_LIMIT, 32'd128);
    wrong = 0;
    foreach (env.records[index])
    if (env.records[index].err_type == ERR_RN_TIMEOUT &&
        (env.records[index].addr != {line, 6'b0} || env.records[index].syndrome[9:8] == 3))
      wrong++;
    if (records_on(ERR_RN_TIMEOUT, line) == 0) env.error("no RN_TIMEOUT record for slow RNs");
    else if (wrong != 0) env.error($sformatf("%0d RN_TIMEOUT records with a wrong field", wrong));
    else env.scoreboard.checks++;
    expect_records(ERR_SN_TIMEOUT, line, 0, 1);
  endtask

  // A CompAck that comes just after its wait ended lets the entry go before its record
  // is written. Seven reads whose CompAcks are held end their waits on the same tick
  // boundary as an eighth, whose CompAck each round sends a little later. Its entry lies
  // between theirs, so that six reports are taken ahead of it, and filler reads take
  // each freed entry at once. Every record must name a read whose CompAck was owed.
  task automatic rn_timeout_reused_entry();
    localparam int Held = 7;
    localparam int Rounds = 24;
    localparam int Fillers = 8;
    localparam int FillerLines = 64;
    localparam int SlowNode = 0;
    localparam int FillerBase = Held + 1;
    int released_before;
    int reused_before;
    bit slow_logged[Rounds];
    int first_logged;
    tb_flag stop;
    if (cfg.rn_count < FillerBase + Fillers) begin
      env.error($sformatf("rn_timeout_reused_entry needs %0d RNs", FillerBase + Fillers));
      return;
    end
    released_before = checks.cover_count("rn_timeout_entry_released");
    reused_before = checks.cover_count("rn_timeout_entry_reused");
    env.settings.rx_latency_max = 0;
    env.settings.rn_delay_max = 0;
    env.settings.direct_latency_min = 4;
    env.settings.direct_latency_max = 4;
    env.settings.sn_fixed_latency = 1;
    env.settings.sn_latency_min = 4;
    env.apb_write(REG_WDOG_LIMIT, 32'd2);
    env.apb_write(REG_IRQ_STATUS, '1);

    for (int round = 0; round < Rounds; round++) begin
      line_addr_t held[Held];
      line_addr_t slow;
      int named[line_addr_t];
      logic [31:0] status;
      bit slverr;
      env.drain();
      env.sweep_records();
      env.records.delete();
      for (int index = 0; index < Held; index++) begin
        held[index] = line_of(line_address(8000 + round * 8 + index));
        env.rns[1+index].comp_ack_delay = 200;
      end
      slow = line_of(line_address(8000 + round * 8 + Held));
      env.rns[SlowNode].comp_ack_delay = 60 + 2 * round;

      // A shorter tick restarts the prescaler at once, so each round starts on a boundary
      env.apb_write(REG_WDOG_TICK, 32'd1);
      env.apb_write(REG_WDOG_TICK, 32'd64);
      stop = new();
      fork
        begin
          for (int index = 0; index < Held; index++)
          fork
            automatic int node = 1 + index;
            automatic line_addr_t line = held[index];
            automatic bit after = index == Held - 1;
            begin
              if (after) repeat (16) @(env.vif.cb);
              request(node, READ_UNIQUE, {line, 6'b0});
            end
          join_none
          wait fork;
        end
        begin
          repeat (8) @(env.vif.cb);
          request(SlowNode, READ_UNIQUE, {slow, 6'b0});
        end
        begin
          for (int filler = 0; filler < Fillers; filler++)
          fork
            automatic int node = FillerBase + filler;
            automatic int first = 12000 + (round * Fillers + filler) * FillerLines;
            begin
              repeat (60) @(env.vif.cb);
              for (int count = 0; count < FillerLines && !stop.value; count++)
                request(node, READ_ONCE, line_address(first + count));
            end
          join_none
          wait fork;
        end
        begin
          repeat (300) @(env.vif.cb);
          stop.value = 1;
        end
      join
      env.drain();
      env.sweep_records();

      // Records against the reads of this round
      foreach (env.records[index])
      if (env.records[index].err_type == ERR_RN_TIMEOUT) begin
        tb_err_record_t record;
        int node;
        line_addr_t line;
        record = env.records[index];
        line = line_of(record.addr);
        node = -1;
        if (line == slow) node = SlowNode;
        foreach (held[held_index]) if (line == held[held_index]) node = 1 + held_index;
        if (node < 0 || record.source != 7'(node) || record.syndrome[9:8] != 1 ||
            record.addr[5:0] != 0) begin
          env.error($sformatf(
                    "round %0d: RN_TIMEOUT record on %h, source %0d, syndrome %h names no read whose CompAck was owed",
                    round, record.addr, record.source, record.syndrome));
          continue;
        end
        named[line] = named.exists(line) ? named[line] + 1 : 1;
      end
      foreach (held[index])
      if (!named.exists(held[index]) || named[held[index]] != 1)
        env.error($sformatf("round %0d: %0d records for the held read of %h, expected 1", round,
                            named.exists(held[index]) ? named[held[index]] : 0, held[index]));
      else env.scoreboard.checks++;
      if (named.exists(slow) && named[slow] > 1)
        env.error($sformatf("round %0d: %0d records for the last read", round, named[slow]));
      slow_logged[round] = named.exists(slow);
      env.apb_read(REG_IRQ_STATUS, status, slverr);
      if (status[17]) env.error($sformatf("round %0d: a report found no free record", round));
      env.apb_write(REG_IRQ_STATUS, '1);
    end

    // A later CompAck never escapes a wait that an earlier one did not
    first_logged = -1;
    foreach (slow_logged[round]) if (slow_logged[round] && first_logged < 0) first_logged = round;
    if (first_logged <= 0)
      env.error($sformatf("the last read was logged from round %0d, so no round ended its wait just before the CompAck",
                          first_logged));
    foreach (slow_logged[round])
    if (first_logged >= 0 && round > first_logged && !slow_logged[round])
      env.error($sformatf("round %0d: no record for the last read, though round %0d had one", round,
                          first_logged));
    if (checks.cover_count("rn_timeout_entry_released") == released_before)
      env.error("no report was taken after its entry had been released");
    else env.scoreboard.checks++;
    if (checks.cover_count("rn_timeout_entry_reused") == reused_before)
      env.error("no report was taken after its entry had been given out again");
    else env.scoreboard.checks++;

    foreach (env.rns[rn]) env.rns[rn].comp_ack_delay = 0;
    env.settings.rx_latency_max = 4;
    env.settings.rn_delay_max = 8;
    env.settings.direct_latency_min = 1;
    env.settings.direct_latency_max = 16;
    env.settings.sn_fixed_latency = 0;
    env.apb_write(REG_WDOG_TICK, 32'd16);
    env.apb_write(REG_WDOG_LIMIT, 32'd128);
  endtask

  // ERROR POLICY

  // RESPERR_MAP with every field moved: poison OK, SN NDERR as DERR, SN DERR and
  // time-outs as NDERR
  task automatic resperr_map();
    logic [31:0] value;
    logic [31:0] readback;
    bit slverr;
    tb_data_fault_t fault;
    value = (32'b00 << 14) | (32'b10 << 16) | (32'b11 << 18) | (32'b11 << 20);
    short_watchdog();
    env.apb_write(REG_RESPERR_MAP, value);
    env.apb_read(REG_RESPERR_MAP, readback, slverr);
    if (readback != value) env.error($sformatf("RESPERR_MAP reads %h, written %h", readback, value));
    fault = no_fault();
    fault.poison[3] = 1'b1;
    env.rns[0].write_fault[line_of(line_address(540))] = fault;
    write_line(0, WRITE_UNIQUE_FULL, line_address(540));
    request(1, READ_ONCE, line_address(540));
    env.sn.line_fault[line_of(line_address(541))] = SN_FAULT_NDERR;
    request(2, READ_ONCE, line_address(541));
    env.sn.line_fault[line_of(line_address(542))] = SN_FAULT_DERR;
    request(3, READ_NO_SNP, line_address(542));
    env.sn.line_fault[line_of(line_address(543))] = SN_FAULT_SILENT;
    request(4, READ_ONCE, line_address(543));
    env.sn.line_fault[line_of(line_address(544))] = SN_FAULT_NDERR;
    request(5, CLEAN_INVALID, line_address(544));
    env.drain();
    expect_records(ERR_SN_NDERR, line_of(line_address(541)), 1);
    expect_records(ERR_SN_DERR, line_of(line_address(542)), 1);
    expect_records(ERR_SN_TIMEOUT, line_of(line_address(543)), 1);
  endtask

  // parity_poison and sn_error_poison, each clear then set, on SN read data
  task automatic poison_policy();
    for (int policy = 0; policy < 4; policy++) begin
      logic [ADDR_W-1:0] addr;
      env.apb_write(REG_POISON_POLICY, 32'(policy));
      addr = line_address(550 + 2 * policy);
      env.sn.line_fault[line_of(addr)] = SN_FAULT_PARITY;
      request(policy, READ_ONCE, addr);
      addr = line_address(551 + 2 * policy);
      env.sn.line_fault[line_of(addr)] = SN_FAULT_DERR;
      request(policy + 4, READ_ONCE, addr);
      env.drain();
      expect_records(ERR_PARITY, line_of(line_address(550 + 2 * policy)), 1);
      expect_records(ERR_SN_DERR, line_of(line_address(551 + 2 * policy)), 1);
    end
    env.apb_write(REG_POISON_POLICY, 32'h3);
  endtask

  // POISON RECORDS

  // One POISON record a beat: RN data with a poisoned enabled word, or with RespErr
  // DERR or NDERR and an enabled byte
  task automatic count_poisoned_beats(ref int beats);
    forever begin
      @(env.vif.mon);
      if (env.vif.mon.rxdat_flit_valid) begin
        dat_flit_t flit;
        logic [WORDS_PER_BEAT-1:0] enabled;
        flit = env.vif.mon.rxdat_flit;
        for (int word = 0; word < WORDS_PER_BEAT; word++)
          enabled[word] = flit.byte_enable[8*word+:8] != '0;
        if ((flit.poison & enabled) != '0 ||
            (flit.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR} && enabled != '0))
          beats++;
      end
    end
  endtask

  // RECOVERY RUN: SRAM FLIPS

  localparam int TagSettleCycles = 16;

  // Under SF pressure the traffic shares the sets of the flipped line. A pass of it may
  // read the row before the flip and write it back after, which undoes the flip unseen,
  // and which pass reads the row first is not seen at the ports. SF and tag flips
  // therefore wait for the other threads to stop and the slice to go idle, so our own
  // request is the first pass to read the row.
  task automatic hold_traffic(output bit taken);
    taken = 0;
    if (sf_pressure == 0) return;
    taken = !env.traffic_hold;
    env.traffic_hold = 1;
    wait (env.traffic_active == 1);
    env.drain();
    while (env.busy() || env.model.victim_snoops.size() != 0) @(env.vif.cb);
  endtask

  // One flip on a line of its own, then the request that finds it. Without SF
  // pressure the lines sit outside the SF and SLC sets of the traffic pool, so an
  // imprecise SF set or a poisoned word never reaches the random traffic. Under SF
  // pressure they share the pool's sets, and the traffic meets the imprecise set.
  task automatic ram_fault(tb_ram_e target, int bit_count, logic [ADDR_W-1:0] addr, int rn_a,
                           int rn_b, output bit flipped);
    line_addr_t line;
    tb_rn_request handle;
    tb_fault fault;
    int word;
    bit hold_taken;
    logic [4095:0] tag_rows;
    int settled;
    line = line_of(addr);
    word = $urandom % WORDS_PER_LINE;
    fault = new();
    fault.line = line;
    fault.source = cfg.hn_node_id;
    fault.kind = bit_count == 1 ? "sram_single" : "sram_double";
    flipped = 0;
    hold_taken = 0;
    handle = null;
    case (target)
      RAM_SLC_DATA, RAM_TAG0, RAM_TAG1: begin
        // The random traffic may have left dwt set, and a DWT write leaves nothing in the
        // SLC to flip. An ordered write never takes DWT.
        request(rn_a, WRITE_UNIQUE_FULL, addr, tb_random::line(), 0, ORDER_REQUEST);
        if (target != RAM_SLC_DATA) hold_traffic(hold_taken);

        // The SLC write may follow the completion by some cycles. Until the data has
        // reached Home the model holds no data for the line, and a search for it would
        // match an empty row of zeros that nothing reads.
        // The way's tag is written once more a few cycles after the data, and that write
        // would replace a flip before any pass read it, so a tag flip waits until both
        // copies of the row have stood still for TagSettleCycles.
        settled = 0;
        for (int wait_cycles = 0; wait_cycles < 300 && !flipped; wait_cycles++) begin
          if (env.model.lines.exists(line) && env.model.lines[line].slc == SLC_ST_DIRTY) begin
            if (target == RAM_SLC_DATA) flipped = ram().flip_slc_data(line, word, bit_count);
            else if (settled >= TagSettleCycles)
              flipped = ram().flip_slc_tag(line, target == RAM_TAG1, bit_count);
          end
          if (!flipped) begin
            tag_rows = ram().slc_tag_rows(line);
            @(env.vif.cb);
            settled = ram().slc_tag_rows(line) == tag_rows ? settled + 1 : 0;
          end
        end
        if (!flipped) begin
          if (hold_taken) env.traffic_hold = 0;
          return;
        end
        if (target == RAM_SLC_DATA) begin
          fault.err_type = bit_count == 1 ? ERR_SLC_DATA_CE : ERR_SLC_DATA_UE;
          if (bit_count == 2) env.model.lines[line].slc_data.poison[word] = 1'b1;
        end else fault.err_type = ERR_SLC_TAG;
        fault.cycle = env.mesh.cycle;
        issue(rn_b, READ_ONCE, addr, '0, handle);
      end
      RAM_SF: begin
        request(rn_a, READ_SHARED, addr);
        hold_traffic(hold_taken);
        for (int wait_cycles = 0; wait_cycles < 100 && !flipped; wait_cycles++) begin
          flipped = ram().flip_sf_way(line, bit_count);
          if (!flipped) @(env.vif.cb);
        end
        if (!flipped) begin
          if (hold_taken) env.traffic_hold = 0;
          return;
        end
        fault.err_type = bit_count == 1 ? ERR_SF_CE : ERR_SF_UE;
        fault.cycle = env.mesh.cycle;
        // The flip takes effect when a pass reads the set, so the model must know before
        // our own ReadUnique arrives
        if (bit_count == 2) begin
          tb_line_state state;
          env.model.mark_imprecise(env.model.sf_set_of(line));
          state = env.model.line_state(line);
          state.presence = '0;
          state.owner_valid = 0;
        end
        issue(rn_b, READ_UNIQUE, addr, '0, handle);
      end
      default: begin
        // An ordered write never takes DWT, so its data enters the write buffer
        // whatever the mode
        dbuf_flip_write(rn_a, addr, bit_count, handle, flipped, env.model.regs.mode.dwt);
        if (!flipped) begin
          wait (handle.done);
          return;
        end
        fault.err_type = bit_count == 1 ? ERR_DBUF_CE : ERR_DBUF_UE;
        fault.cycle = env.mesh.cycle;
      end
    endcase
    fault.request = handle;
    env.mesh.fault_log.add(fault);
    wait (handle.done);
    if (hold_taken) env.traffic_hold = 0;
  endtask

  // Every array gets single and double flips in turn. A flip that finds no data (a
  // write that took DWT, say) is tried again on a new line.
  task automatic ram_fault_thread(int flips, int rn_a, int rn_b);
    int landed[tb_ram_e];
    int next_line;
    next_line = 0;
    for (int index = 0; index < flips; index++) begin
      tb_ram_e target;
      int bit_count;
      bit flipped;
      target = tb_ram_e'(index % 5);
      bit_count = (index / 5) % 2 + 1;
      flipped = 0;
      for (int tries = 0; tries < 3 && !flipped && next_line < 40; tries++) begin
        repeat (tb_random::range(100, 1000)) @(env.vif.cb);
        wait (!env.traffic_hold);
        env.traffic_active++;
        ram_fault(target, bit_count, line_address(2000 + next_line), rn_a, rn_b, flipped);
        env.traffic_active--;
        next_line++;
      end
      if (flipped) landed[target]++;
    end
    for (int index = 0; index < 5; index++) begin
      tb_ram_e target;
      target = tb_ram_e'(index);
      if (!landed.exists(target)) env.error($sformatf("no flip landed in %s", target.name()));
    end
  endtask

  // A short run can draw too few RN data faults for their kinds to take turns through
  // all three, so a write with each missing kind follows the traffic
  task automatic add_missing_data_faults();
    string kinds[$] = '{"poison", "parity", "rn_derr"};
    bit seen[string];
    foreach (env.mesh.fault_log.faults[index]) seen[env.mesh.fault_log.faults[index].kind] = 1;
    foreach (kinds[index]) begin
      tb_data_fault_t fault;
      logic [ADDR_W-1:0] addr;
      if (seen.exists(kinds[index])) continue;
      addr = line_address(2100 + index);
      fault = no_fault();
      case (kinds[index])
        "poison": fault.poison[0] = 1'b1;
        "parity": fault.parity_flip[0][0] = 1'b1;
        default: fault.err_beat[0] = 1;
      endcase
      env.rns[0].write_fault[line_of(addr)] = fault;
      write_line(0, WRITE_UNIQUE_FULL, addr);
    end
  endtask

  // The SN faults take turns too, and a short run may draw too few for all three, so a
  // ReadNoSnp with each missing kind follows the traffic
  task automatic add_missing_sn_faults();
    string kinds[$] = '{"sn_nderr", "sn_derr", "silent_sn"};
    tb_sn_fault_e faults[$] = '{SN_FAULT_NDERR, SN_FAULT_DERR, SN_FAULT_SILENT};
    bit seen[string];
    foreach (env.mesh.fault_log.faults[index]) seen[env.mesh.fault_log.faults[index].kind] = 1;
    foreach (kinds[index]) begin
      logic [ADDR_W-1:0] addr;
      if (seen.exists(kinds[index])) continue;
      addr = line_address(2110 + index);
      env.sn.line_fault[line_of(addr)] = faults[index];
      request(0, READ_NO_SNP, addr);
    end
  endtask

  // FAILED WRITE OF HOME'S OWN DATA

  // A WriteNoSnpFull that Home writes down itself fails twice. Its completion already
  // went with OK, so the line is parked in the SLC poisoned: reads get the POISON
  // RespErr until a full write replaces it.
  task automatic own_write_fail();
    logic [ADDR_W-1:0] addr;
    int reissued;
    int reissue_failed;
    addr = line_address(560);
    set_mode(MODE_RESET);
    set_alloc_write_no_snp(0);
    env.drain();
    env.settings.sn_nderr_percent = 100;
    write_line(0, WRITE_NO_SNP_FULL, addr);
    env.drain();
    env.settings.sn_nderr_percent = 0;
    read_outcome(1, addr, 1, "parked line");
    request(2, READ_NO_SNP, addr);
    write_line(3, WRITE_UNIQUE_PTL, addr, 0);
    read_outcome(4, addr, 1, "parked line after a partial write");
    write_line(5, WRITE_UNIQUE_FULL, addr);
    read_outcome(6, addr, 0, "parked line after a full write");
    env.drain();
    env.sweep_records();
    reissued = 0;
    reissue_failed = 0;
    foreach (env.records[index])
    if (env.records[index].err_type == ERR_SN_NDERR && env.records[index].addr == {line_of(addr), 6'b0})
    begin
      if (env.records[index].syndrome[9]) reissue_failed++;
      else if (env.records[index].syndrome[8]) reissued++;
    end
    if (reissued != 1 || reissue_failed != 1)
      env.error($sformatf("SN_NDERR records: %0d marked reissue, %0d marked reissue failed, expected 1 and 1",
                          reissued, reissue_failed));
    else env.scoreboard.checks++;
  endtask

  // SILENT SN RECORDS

  localparam int WdogTickReset = 16;
  localparam int WdogLimitReset = 128;
  localparam int RecordReadable = 16;  // cycles from detection to a readable record

  // Last cycle at which the record of a silent SN wait may still be missing, with the
  // watchdog at its reset values
  function int sn_timeout_deadline(tb_fault fault);
    return fault.wait_start + WdogLimitReset * WdogTickReset + RecordReadable;
  endfunction

  // A silent SN wait whose requester already has its completion (a Write Zero with EWA
  // set, say) keeps nothing live at the ports, so the drain can end before the watchdog
  // aborts the wait. Each record still due is read at its deadline. Polling must be
  // stopped, because the reads here and a poll would share the APB port.
  task automatic check_late_sn_timeouts();
    tb_fault due[$];
    foreach (env.mesh.fault_log.faults[index])
    if (env.mesh.fault_log.faults[index].err_type == ERR_SN_TIMEOUT &&
        sn_timeout_deadline(env.mesh.fault_log.faults[index]) > env.mesh.cycle)
      due.push_back(env.mesh.fault_log.faults[index]);

    // Earliest deadline first
    while (due.size() != 0) begin
      int next;
      bit scratch[int];
      next = 0;
      foreach (due[index]) if (due[index].wait_start < due[next].wait_start) next = index;
      while (env.mesh.cycle < sn_timeout_deadline(due[next])) @(env.vif.cb);
      env.sweep_records();
      if (!env.take_record(due[next], scratch))
        env.error($sformatf("no ERR_SN_TIMEOUT record for line %h by cycle %0d, %0d cycles after its wait began",
                            due[next].line, env.mesh.cycle, env.mesh.cycle - due[next].wait_start));
      else env.scoreboard.checks++;
      due.delete(next);
    end
  endtask

  // FAULT LOG CHECK

  // Every fault left its record, and every request it hit ended within 4,096 cycles
  // of the later of its issue and the fault. Prints the worst distance.
  // The requests a fault hits: the one it was injected on, and every request to its
  // line that was open when it was injected, which the line's serialization holds
  // behind the faulted one. Snoop data and victim writes have only the second kind.
  function void affected_requests(tb_fault fault, ref tb_rn_request affected[$]);
    affected.delete();
    if (fault.request != null) affected.push_back(fault.request);
    if (!env.mesh.requests_by_line.exists(fault.line)) return;
    foreach (env.mesh.requests_by_line[fault.line][index]) begin
      tb_rn_request request;
      request = env.mesh.requests_by_line[fault.line][index];
      if (request == fault.request || request.first_issue_cycle > fault.cycle) continue;
      if (request.done && request.done_cycle < fault.cycle) continue;
      affected.push_back(request);
    end
  endfunction

  function string request_name(tb_rn_request request);
    return $sformatf("%s from RN%0d txn %0d line %h", request.flit.opcode.name(),
                     request.flit.src_id, request.flit.txn_id, line_of(request.flit.addr));
  endfunction

  // Each fault leaves its record, and each request it hits ends within 4,096 cycles of
  // the later of its acceptance and the fault, with a RespErr that the faults on it
  // allow. A request that no fault hit may carry an error only as poison left on its
  // line by an earlier fault.
  task automatic check_fault_log(string label);
    int bound_misses;
    int worst;
    int untied;
    int tied;
    tb_fault worst_fault;
    bit used[int];
    bit allowed[tb_rn_request][int];
    tb_fault first_on_line[line_addr_t];
    env.sweep_records();
    bound_misses = 0;
    worst = 0;
    untied = 0;
    tied = 0;
    worst_fault = null;
    foreach (env.mesh.fault_log.faults[index]) begin
      tb_fault fault;
      tb_rn_request affected[$];
      fault = env.mesh.fault_log.faults[index];
      if (!env.take_record(fault, used))
        env.error($sformatf(
                  "no %s record for line %h (injected at cycle %0d)",
                  fault.err_type.name(),
                  fault.line,
                  fault.cycle
                  ));
      else env.scoreboard.checks++;
      if (!first_on_line.exists(fault.line) || first_on_line[fault.line].cycle > fault.cycle)
        first_on_line[fault.line] = fault;

      affected_requests(fault, affected);
      if (affected.size() == 0) untied++;
      foreach (affected[item]) begin
        tb_rn_request request;
        int start;
        request = affected[item];
        tied++;
        if (!allowed.exists(request)) begin
          allowed[request][int'(RESP_ERR_OK)] = 1;
          allowed[request][int'(RESP_ERR_EXOKAY)] = 1;
          allowed[request][int'(env.model.mapped(ERR_POISON))] = 1;
        end
        if (fault.err_type inside {ERR_SN_NDERR, ERR_SN_DERR, ERR_SN_TIMEOUT})
          allowed[request][int'(env.model.mapped(fault.err_type))] = 1;
        start = fault.cycle > request.issue_cycle ? fault.cycle : request.issue_cycle;
        if (request.done && request.done_cycle - start > worst) begin
          worst = request.done_cycle - start;
          worst_fault = fault;
        end
        if (!request.done || request.done_cycle - start > 4096) begin
          bound_misses++;
          env.error($sformatf(
                    "%s at cycle %0d: %s not finished within 4,096 cycles",
                    fault.err_type.name(),
                    fault.cycle,
                    request_name(
                        request
                    )
                    ));
        end else env.scoreboard.checks++;
      end
    end

    // RespErr of every finished request against the faults that hit it
    foreach (env.mesh.requests_by_line[line]) begin
      foreach (env.mesh.requests_by_line[line][index]) begin
        tb_rn_request request;
        request = env.mesh.requests_by_line[line][index];
        if (!request.done) continue;
        if (allowed.exists(request)) begin
          if (!allowed[request].exists(int'(request.resp_err)))
            env.error($sformatf("%s: RespErr %0d, which none of the faults on it gives",
                                request_name(request), request.resp_err));
          else env.scoreboard.checks++;
        end else if (request.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR}) begin
          if (request.resp_err != env.model.mapped(ERR_POISON) || !first_on_line.exists(line) ||
              first_on_line[line].cycle > request.done_cycle)
            env.error($sformatf("%s: RespErr %0d with no fault on the line before it",
                                request_name(request), request.resp_err));
          else env.scoreboard.checks++;
        end
      end
    end

    check_fault_mix(label);
    foreach (env.records[index])
      if (env.records[index].err_type inside {ERR_PROTOCOL, ERR_RN_TIMEOUT})
        env.error($sformatf(
                  "unexpected %s record, syndrome %h",
                  env.records[index].err_type.name(),
                  env.records[index].syndrome
                  ));
    $display("%s: worst fault to completion %0d cycles%s, %0d faults, %0d records, %0d over the bound",
             label, worst, worst_fault == null ? "" : $sformatf(" (%s on line %h)", worst_fault.err_type.name(),
             worst_fault.line), env.mesh.fault_log.faults.size(), env.records.size(), bound_misses);
    $display("%s: %0d requests hit by faults, %0d faults with no request open on their line",
             label, tied, untied);
  endtask

  // The recovery run injects every class, at about 1% of the accepted transactions
  // taken together
  task automatic check_fault_mix(string label);
    string kinds[$] = '{"sram_single", "sram_double", "poison", "parity", "rn_derr", "sn_nderr",
                        "sn_derr", "silent_sn"};
    int count[string];
    string text;
    int permille;
    if (label == "ram_flip_sweep") return;
    foreach (env.mesh.fault_log.faults[index]) count[env.mesh.fault_log.faults[index].kind]++;
    text = "";
    foreach (kinds[index]) begin
      if (!count.exists(kinds[index])) begin
        env.error($sformatf("no %s fault injected", kinds[index]));
        count[kinds[index]] = 0;
      end
      text = {text, $sformatf(" %s %0d", kinds[index], count[kinds[index]])};
    end
    permille = env.model.accepted_count == 0 ? 0 :
        1000 * env.mesh.fault_log.faults.size() / env.model.accepted_count;
    $display("%s mix:%s, %0d faults in %0d transactions (%0d per mille)", label, text,
             env.mesh.fault_log.faults.size(), env.model.accepted_count, permille);
    if (permille < 5 || permille > 20)
      env.error($sformatf("faults on %0d per mille of the transactions, target about 10", permille));
    else env.scoreboard.checks++;
  endtask

  // SRAM flips in every array at random times, on an otherwise quiet slice
  task automatic ram_flip_sweep();
    fork
      env.poll_records();
    join_none
    ram_fault_thread(20, 0, 1);
    env.drain();
    env.polling = 0;
    repeat (200) @(env.vif.cb);
    check_fault_log("ram_flip_sweep");
  endtask

  // POISON ON RN WRITE DATA

  // One POISON record on the line, from the RN that sent the data, naming the beat
  // and its poisoned words
  task automatic expect_poison_record(line_addr_t line, int source, bit beat,
                                      logic [WORDS_PER_BEAT-1:0] words, string what,
                                      input bit whole_beat_too = 0);
    int found;
    env.sweep_records();
    found = 0;
    foreach (env.records[index])
    if (env.records[index].err_type == ERR_POISON && env.records[index].addr == {line, 6'b0}) begin
      found++;
      if (env.records[index].source != 7'(source) ||
          !(env.records[index].syndrome[3:0] == words ||
            (whole_beat_too && env.records[index].syndrome[3:0] == '1)) ||
          env.records[index].syndrome[4] != beat || env.records[index].syndrome[5] ||
          env.records[index].severity != SEV_DEFERRED)
        env.error($sformatf(
                  "%s: POISON record source %0d syndrome %h severity %0d, expected source %0d, beat %0d, words %b, RXDAT, deferred",
                  what, env.records[index].source, env.records[index].syndrome,
                  env.records[index].severity, source, beat, words));
    end
    if (found != 1) env.error($sformatf("%s: %0d POISON records on line %h, expected 1", what, found, line));
    else env.scoreboard.checks++;
  endtask

  // Poison bits and RespErr DERR on the data of writes and CopyBacks to Home. Each is
  // logged once when the data arrives, and a RespErr on a beat with no enabled byte is not.
  task automatic poison_write_data();
    tb_data_fault_t fault;
    tb_line_t data;
    line_addr_t line;
    set_mode(MODE_RESET);
    set_alloc_write_no_snp(0);

    // WriteUniqueFull, word 3 poisoned
    line = line_of(line_address(1200));
    fault = no_fault();
    fault.poison[3] = 1'b1;
    env.rns[0].write_fault[line] = fault;
    write_line(0, WRITE_UNIQUE_FULL, line_address(1200));
    env.drain();
    expect_poison_record(line, 0, 0, 4'b1000, "WriteUniqueFull poison");

    // WriteUniquePtl, RespErr DERR on beat 1, which has enabled bytes in words 4 and 6.
    // The poison rule reads either as those two words or as the whole beat.
    line = line_of(line_address(1201));
    data = tb_random::line();
    data.valid = '0;
    data.valid[39:32] = '1;
    data.valid[55:48] = 8'h0f;
    data.valid[3:0] = '1;
    fault = no_fault();
    fault.err_beat[1] = 1;
    env.rns[1].write_fault[line] = fault;
    request(1, WRITE_UNIQUE_PTL, line_address(1201), data);
    env.drain();
    expect_poison_record(line, 1, 1, 4'b0101, "WriteUniquePtl DERR", 1);

    // WriteNoSnpFull that Home writes down, word 6 poisoned
    line = line_of(line_address(1202));
    fault = no_fault();
    fault.poison[6] = 1'b1;
    env.rns[2].write_fault[line] = fault;
    write_line(2, WRITE_NO_SNP_FULL, line_address(1202));
    env.drain();
    expect_poison_record(line, 2, 1, 4'b0100, "WriteNoSnpFull poison");

    // WriteBackFull of a dirty line, RespErr DERR on beat 0
    line = line_of(line_address(1203));
    make_dirty(3, line_address(1203));
    fault = no_fault();
    fault.err_beat[0] = 1;
    env.rns[3].write_fault[line] = fault;
    request(3, WRITE_BACK_FULL, line_address(1203));
    env.drain();
    expect_poison_record(line, 3, 0, 4'b1111, "WriteBackFull DERR");

    // DERR on a beat with no enabled byte is ignored and not logged
    line = line_of(line_address(1204));
    data = tb_random::line();
    data.valid[31:0] = '0;
    fault = no_fault();
    fault.err_beat[0] = 1;
    env.rns[4].write_fault[line] = fault;
    request(4, WRITE_UNIQUE_PTL, line_address(1204), data);
    request(5, READ_ONCE, line_address(1204));
    env.drain();
    expect_records(ERR_POISON, line, 0);
  endtask

  // REVIEW CASES

  // SN TxnID of the next request to the SN for a line, and whether it asked for DWT
  task automatic watch_sn_request(line_addr_t line, tb_sn_request_watch watch);
    while (watch.txn_id < 0) begin
      @(env.vif.mon);
      if (env.vif.mon.sn_txreq_flit_valid && line_of(env.vif.mon.sn_txreq_flit.addr) == line) begin
        watch.txn_id = env.vif.mon.sn_txreq_flit.txn_id;
        watch.dwt = env.vif.mon.sn_txreq_flit.do_dwt;
      end
    end
  endtask

  // Bad parity and a poisoned word on data the requester sends straight to the SN.
  // Each write keeps RespErr OK and leaves one DIRECT_DATA record naming the requester
  // and the SN TxnID.
  task automatic direct_data_faults();
    mode_t mode;
    mode = MODE_RESET;
    mode.dwt = 1;
    set_mode(mode);
    set_alloc_write_no_snp(0);
    env.drain();
    for (int variant = 0; variant < 2; variant++) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      tb_data_fault_t fault;
      tb_rn_request handle;
      tb_sn_request_watch watch;
      int found;
      addr = line_address(1220 + variant);
      line = line_of(addr);
      fault = no_fault();
      if (variant == 0) fault.parity_flip[1][13] = 1'b1;
      else fault.poison[2] = 1'b1;
      env.rns[variant].write_fault[line] = fault;
      watch = new();
      fork
        watch_sn_request(line, watch);
      join_none
      issue(variant, variant == 0 ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL, addr,
            tb_random::line(variant == 0), handle);
      wait (handle.done);
      env.drain();
      request(2, READ_NO_SNP, addr);
      env.sweep_records();
      if (!watch.dwt || handle.data_target != cfg.sn_node_id) begin
        env.error($sformatf("write to line %h did not take DWT", line));
        continue;
      end
      if (handle.resp_err != RESP_ERR_OK)
        env.error($sformatf("direct write with a data fault completed with RespErr %0d", handle.resp_err));
      found = 0;
      foreach (env.records[index])
      if (env.records[index].err_type == ERR_DIRECT_DATA && env.records[index].addr == {line, 6'b0}) begin
        found++;
        if (env.records[index].source != 7'(variant) ||
            env.records[index].syndrome[7:0] != 8'(watch.txn_id))
          env.error($sformatf("DIRECT_DATA record source %0d syndrome %h, expected %0d and TxnID %0d",
                              env.records[index].source, env.records[index].syndrome, variant,
                              watch.txn_id));
      end
      if (found != 1) env.error($sformatf("%0d DIRECT_DATA records on line %h, expected 1", found, line));
      else env.scoreboard.checks++;
    end
  endtask

  // The SN answers a write after the watchdog gave up on it. A newer write of the line
  // completes first, and the late DBIDResp, answered with WriteDataCancel, must not
  // bring the older data back.
  task automatic late_dbid_newer_write();
    line_addr_t line;
    tb_line_t newer;
    tb_rn_request handle;
    int cancels;
    line = line_of(line_address(1230));
    set_mode(MODE_RESET);
    set_alloc_write_no_snp(0);
    short_watchdog();
    env.drain();
    cancels = 0;
    fork
      forever begin
        @(env.vif.mon);
        if (env.vif.mon.sn_txdat_flit_valid && env.vif.mon.sn_txdat_flit.opcode == WRITE_DATA_CANCEL)
          cancels++;
      end
    join_none
    env.sn.line_fault[line] = SN_FAULT_LATE;
    write_line(0, WRITE_NO_SNP_FULL, line_address(1230));
    env.drain();
    expect_records(ERR_SN_TIMEOUT, line, 1);
    if (cancels != 0) env.error("the late DBIDResp came before the newer write");
    newer = tb_random::line();
    request(1, WRITE_NO_SNP_FULL, line_address(1230), newer);
    env.drain();
    for (int waited = 0; waited < env.sn.late_cycles + 2000 && cancels < 2; waited++)
      @(env.vif.cb);
    repeat (200) @(env.vif.cb);
    if (cancels != 2)
      env.error($sformatf("%0d WriteDataCancel beats for the late DBIDResp, expected 2", cancels));
    env.rns[2].transact_request(env.rns[2].make_request(READ_NO_SNP, line_address(1230)), '0, 0,
                                handle);
    if (handle.comp_data.data != newer.data || handle.comp_data.poison != '0 ||
        handle.resp_err != RESP_ERR_OK)
      env.error($sformatf("line %h after the late DBIDResp does not read as the newer write", line));
    else env.scoreboard.checks++;
  endtask

  // After an SF double-bit error loses the owner's way, the owner writes its dirty line
  // back. With the SLC holding an older copy the data must replace it, and without one it
  // goes to memory. A later read gets the written-back data with no error.
  task automatic sf_lost_owner_copy_back();
    for (int variant = 0; variant < 2; variant++) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      tb_line_t fresh;
      tb_rn_request handle;
      alloc_policy_t alloc;
      bit flipped;
      addr = line_address(1240 + variant);
      line = line_of(addr);
      alloc = ALLOC_RESET;
      alloc.read_fill = variant == 0;
      env.apb_write(REG_ALLOC, 32'(alloc));
      request(0, READ_UNIQUE, addr);
      env.drain();
      if (variant == 0 && !(env.model.lines.exists(line) && env.model.lines[line].slc != SLC_ST_INVALID))
        env.error($sformatf("ReadUnique left no SLC copy of line %h", line));
      env.rns[0].state[line] = RN_UD;
      env.rns[0].cache[line] = tb_random::line();
      fresh = env.rns[0].cache[line];
      flipped = 0;
      for (int wait_cycles = 0; wait_cycles < 100 && !flipped; wait_cycles++) begin
        flipped = ram().flip_sf_way(line, 2);
        if (!flipped) @(env.vif.cb);
      end
      if (!flipped) begin
        env.error($sformatf("SF backdoor found no way for line %h", line));
        continue;
      end
      $display("sf_lost_owner_copy_back: %s", ram().last.describe());
      env.model.mark_imprecise(env.model.sf_set_of(line));
      begin
        tb_line_state state;
        state = env.model.line_state(line);
        state.presence = '0;
        state.owner_valid = 0;
      end
      request(0, WRITE_BACK_FULL, addr);
      env.drain();
      env.rns[2].transact_request(env.rns[2].make_request(READ_ONCE, addr), '0, 0, handle);
      if (handle.comp_data.data != fresh.data || handle.comp_data.poison != '0 ||
          handle.resp_err != RESP_ERR_OK)
        env.error($sformatf("line %h reads stale or poisoned data after the lost owner's WriteBackFull", line));
      else env.scoreboard.checks++;
      env.drain();
      expect_records(ERR_SF_UE, line, 1);
    end
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  // One dirty victim fails downstream twice, so it is parked poisoned in another way,
  // whose own dirty line is written back. Reads get the data poisoned with the POISON
  // RespErr until a full write replaces the line, also after a partial write.
  function logic [ADDR_W-1:0] victim_set_line(int index);
    return same_slc_set(index) + 64 * 40;
  endfunction

  task automatic read_outcome(int rn, logic [ADDR_W-1:0] addr, bit poisoned, string what);
    tb_rn_request handle;
    rn = rn % cfg.rn_count;
    env.rns[rn].transact_request(env.rns[rn].make_request(READ_ONCE, addr), '0, 0, handle);
    if (poisoned && (handle.comp_data.poison != '1 || handle.resp_err != RESP_ERR_DERR))
      env.error($sformatf("%s: poison %h RespErr %0d, expected every word poisoned and DERR", what,
                          handle.comp_data.poison, handle.resp_err));
    else if (!poisoned && (handle.comp_data.poison != '0 || handle.resp_err != RESP_ERR_OK))
      env.error($sformatf("%s: poison %h RespErr %0d, expected clean data and OK", what,
                          handle.comp_data.poison, handle.resp_err));
    else env.scoreboard.checks++;
  endtask

  task automatic dirty_victim_parked();
    line_addr_t line;
    int reissued;
    int reissue_failed;
    for (int way = 0; way < 16; way++) write_line(0, WRITE_UNIQUE_FULL, victim_set_line(way));
    env.drain();
    env.sn.line_write_failures = 2;
    env.sn.failing_line_known = 0;
    write_line(0, WRITE_UNIQUE_FULL, victim_set_line(16));
    env.drain();

    // drain does not wait for the reissue of a victim's write
    for (int waited = 0; waited < 5000 && env.sn.line_write_failures != 0; waited++) @(env.vif.cb);
    repeat (300) @(env.vif.cb);
    if (!env.sn.failing_line_known || env.sn.line_write_failures != 0) begin
      env.error("no victim write failed twice");
      env.sn.line_write_failures = 0;
      return;
    end
    line = env.sn.failing_line;
    env.sweep_records();
    reissued = 0;
    reissue_failed = 0;
    foreach (env.records[index])
    if (env.records[index].err_type == ERR_SN_NDERR) begin
      if (env.records[index].addr != {line, 6'b0} || env.records[index].severity != SEV_DEFERRED)
        env.error($sformatf("SN_NDERR record on %h severity %0d, expected line %h and deferred",
                            env.records[index].addr, env.records[index].severity, line));
      if (env.records[index].syndrome[9:8] == 2'b01) reissued++;
      if (env.records[index].syndrome[9:8] == 2'b10) reissue_failed++;
    end
    if (reissued != 1 || reissue_failed != 1)
      env.error($sformatf("SN_NDERR records: %0d marked reissue, %0d marked reissue failed, expected 1 and 1",
                          reissued, reissue_failed));
    else env.scoreboard.checks++;
    read_outcome(1, {line, 6'b0}, 1, "parked victim");
    write_line(2, WRITE_UNIQUE_PTL, {line, 6'b0}, 0);
    read_outcome(3, {line, 6'b0}, 1, "parked victim after a partial write");
    write_line(4, WRITE_UNIQUE_FULL, {line, 6'b0});
    read_outcome(5, {line, 6'b0}, 0, "parked victim after a full write");
    for (int way = 0; way <= 16; way++) request(6, READ_ONCE, victim_set_line(way));
  endtask

  // The downstream write of a dirty SF victim meets a silent SN once. The aborted write is
  // sent again and succeeds, and a later request to the line must find the victim gone.
  task automatic sf_victim_write_silent();
    alloc_policy_t alloc;
    logic [ADDR_W-1:0] lines[$];
    line_addr_t victim;
    int silent;
    short_watchdog();
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));
    for (int way = 0; way <= 16; way++)
      lines.push_back(line_address(520) + ADDR_W'(way) * 64 * ADDR_W'(cfg.sf_sets));
    for (int way = 0; way < 16; way++) make_dirty(way, lines[way]);
    env.drain();
    for (int way = 0; way < 16; way++) env.sn.line_fault[line_of(lines[way])] = SN_FAULT_SILENT;
    request(0, READ_SHARED, lines[16]);
    env.drain();

    // drain does not wait for the reissue of a victim's write
    repeat (1000) @(env.vif.cb);
    silent = 0;
    for (int way = 0; way < 16; way++) begin
      if (!env.sn.line_fault.exists(line_of(lines[way]))) begin
        silent++;
        victim = line_of(lines[way]);
      end
      env.sn.line_fault.delete(line_of(lines[way]));
    end
    if (silent != 1) begin
      env.error($sformatf("%0d SF victim writes met the silent SN, expected 1", silent));
      return;
    end
    env.scoreboard.checks++;
    expect_records(ERR_SN_TIMEOUT, victim, 1);
    for (int way = 0; way <= 16; way++) request(way + 1, READ_ONCE, lines[way]);
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  // A dirty SF victim that misses the SLC meets a silent SN, and its reissue fails again,
  // once with NDERR and once silent. A read of the line waits behind the victim.
  task automatic sf_victim_reissue_fail();
    alloc_policy_t alloc;
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));
    victim_reissue_fail(1, 600, SN_FAULT_NDERR);
    victim_reissue_fail(1, 620, SN_FAULT_SILENT);
    env.drain();
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  // The same for the eviction of a dirty SLC line
  task automatic eviction_reissue_fail();
    victim_reissue_fail(0, 3, SN_FAULT_NDERR);
    victim_reissue_fail(0, 5, SN_FAULT_SILENT);
  endtask

  // Sixteen dirty lines fill one SF set (SF_VICTIM) or one SLC set, and a seventeenth
  // line pushes one out. The victim's write meets a silent SN and its reissue meets
  // SECOND. A ReadOnce of the victim line, sent while the first write is out, may pass
  // only once the line is parked poisoned.
  task automatic victim_reissue_fail(bit sf_victim, int first, tb_sn_fault_e second);
    localparam int WaitBeforeAbort = (WdogLimitReset - 1) * WdogTickReset;
    logic [ADDR_W-1:0] lines[$];
    tb_sn_line_trace trace;
    tb_rn_request waiter;
    line_addr_t victim;
    string what;
    bit second_silent;
    int victim_way;
    int waiter_rn;
    int writes[$];
    int first_id;
    int reissue_id;
    int first_at;
    int reissue_at;
    int from;
    int record_start;
    int first_records;
    int reissue_records;
    second_silent = second == SN_FAULT_SILENT;
    what = $sformatf("%s victim, reissue %s", sf_victim ? "SF" : "SLC",
                     second_silent ? "silent" : "NDERR");
    for (int way = 0; way <= 16; way++)
      lines.push_back(sf_victim ? line_address(first) + ADDR_W'(way) * 64 * ADDR_W'(cfg.sf_sets) :
                      same_slc_set(way) + ADDR_W'(first) * 64);

    // Fill the set
    for (int way = 0; way < 16; way++) begin
      if (sf_victim) make_dirty(way, lines[way]);
      else write_line(0, WRITE_UNIQUE_FULL, lines[way]);
    end
    env.drain();
    env.sweep_records();
    record_start = env.records.size();
    trace = new();
    fork
      while (trace.running) begin
        @(env.vif.mon);
        trace.observe(env.mesh.cycle, env.vif.mon.sn_txreq_flit_valid, env.vif.mon.sn_txreq_flit,
                      env.vif.mon.sn_rxrsp_flit_valid, env.vif.mon.sn_rxrsp_flit);
      end
    join_none

    // Push out a victim
    for (int way = 0; way < 16; way++) env.sn.line_fault[line_of(lines[way])] = SN_FAULT_SILENT;
    fork
      if (sf_victim) request(0, READ_SHARED, lines[16]);
      else write_line(0, WRITE_UNIQUE_FULL, lines[16]);
    join_none
    victim_way = -1;
    for (int waited = 0; waited < 4000 && victim_way < 0; waited++) begin
      @(env.vif.cb);
      for (int way = 0; way < 16; way++)
      if (!env.sn.line_fault.exists(line_of(lines[way]))) victim_way = way;
    end
    for (int way = 0; way < 16; way++)
    if (way != victim_way) env.sn.line_fault.delete(line_of(lines[way]));
    if (victim_way < 0) begin
      env.error($sformatf("%s: no victim write reached the SN", what));
      trace.running = 0;
      return;
    end
    victim = line_of(lines[victim_way]);

    // Waiting read
    env.sn.line_fault[victim] = second;
    waiter_rn = (victim_way + 1) % cfg.rn_count;
    issue(waiter_rn, READ_ONCE, lines[victim_way], '0, waiter);
    while (!waiter.done && env.mesh.cycle - waiter.first_issue_cycle < 3 * 4096) @(env.vif.cb);
    repeat (2 * RecordReadable) @(env.vif.cb);
    trace.running = 0;
    if (!waiter.done) begin
      env.error($sformatf("%s: the ReadOnce waiting on line %h has no completion after %0d cycles",
                          what, victim, 3 * 4096));
      return;
    end

    // Downstream writes before the read ended
    if (trace.request_cycle.exists(victim))
      foreach (trace.request_cycle[victim][index])
      if (trace.request_cycle[victim][index] < waiter.done_cycle) writes.push_back(index);
    if (writes.size() != 2 ||
        !(trace.request_opcode[victim][writes[0]] inside {WRITE_NO_SNP_FULL, WRITE_NO_SNP_PTL}) ||
        !(trace.request_opcode[victim][writes[1]] inside {WRITE_NO_SNP_FULL, WRITE_NO_SNP_PTL})) begin
      env.error($sformatf("%s: %0d SN requests on line %h before the waiting ReadOnce ended, expected the write and its reissue",
                          what, writes.size(), victim));
      return;
    end
    first_id = trace.request_txn_id[victim][writes[0]];
    reissue_id = trace.request_txn_id[victim][writes[1]];
    first_at = trace.request_cycle[victim][writes[0]];
    reissue_at = trace.request_cycle[victim][writes[1]];
    if (reissue_at - first_at <= WaitBeforeAbort)
      env.error($sformatf("%s: reissue %0d cycles after the first write, before its wait could end",
                          what, reissue_at - first_at));
    else env.scoreboard.checks++;

    // The read passes after the second failure
    if (!second_silent && !trace.failed_at.exists(reissue_id))
      env.error($sformatf("%s: the reissue (SN TxnID %0d) was not answered with NDERR", what,
                          reissue_id));
    else if (!second_silent && waiter.done_cycle <= trace.failed_at[reissue_id])
      env.error($sformatf("%s: the waiting ReadOnce ended at cycle %0d, before its line's reissue failed at %0d",
                          what, waiter.done_cycle, trace.failed_at[reissue_id]));
    else if (second_silent && waiter.done_cycle <= reissue_at + WaitBeforeAbort)
      env.error($sformatf("%s: the waiting ReadOnce ended %0d cycles after the reissue, before its wait could end",
                          what, waiter.done_cycle - reissue_at));
    else env.scoreboard.checks++;
    from = waiter.first_issue_cycle > reissue_at ? waiter.first_issue_cycle : reissue_at;
    if (waiter.done_cycle - from > 4096)
      env.error($sformatf("%s: the waiting ReadOnce ended %0d cycles after the reissue, past 4,096",
                          what, waiter.done_cycle - from));
    else env.scoreboard.checks++;
    if (waiter.comp_data.poison != '1 || waiter.resp_err != RESP_ERR_DERR)
      env.error($sformatf("%s: waiting ReadOnce got poison %h RespErr %0d, expected the parked line (every word poisoned, DERR)",
                          what, waiter.comp_data.poison, waiter.resp_err));
    else env.scoreboard.checks++;
    $display("%s: line %h, write at cycle %0d, reissue at %0d, waiting ReadOnce from %0d to %0d",
             what, victim, first_at, reissue_at, waiter.first_issue_cycle, waiter.done_cycle);

    // One record for each failure
    env.sweep_records();
    first_records = 0;
    reissue_records = 0;
    for (int index = record_start; index < env.records.size(); index++) begin
      tb_err_record_t record;
      bit reissue;
      record = env.records[index];
      reissue = record.syndrome[9:8] == 2'b10;
      if (record.addr != {victim, 6'b0} || !(record.syndrome[9:8] inside {2'b01, 2'b10}) ||
          record.syndrome[7:0] != 8'(reissue ? reissue_id : first_id) ||
          record.err_type != (reissue && !second_silent ? ERR_SN_NDERR : ERR_SN_TIMEOUT) ||
          record.source != 7'(reissue && !second_silent ? cfg.sn_node_id : cfg.hn_node_id) ||
          record.severity != SEV_DEFERRED) begin
        env.error($sformatf("%s: %s record on %h, syndrome %h, source %0d, severity %0d, matches neither failure (SN TxnIDs %0d and %0d on %h)",
                            what, record.err_type.name(), record.addr, record.syndrome,
                            record.source, record.severity, first_id, reissue_id, victim));
        continue;
      end
      if (reissue) reissue_records++;
      else first_records++;
    end
    if (first_records != 1 || reissue_records != 1)
      env.error($sformatf("%s: %0d records of the first failure and %0d of the reissue, expected 1 and 1",
                          what, first_records, reissue_records));
    else env.scoreboard.checks++;

    // The line stays parked until a full write
    read_outcome(waiter_rn, lines[victim_way], 1, $sformatf("%s: parked line", what));
    write_line(2, WRITE_UNIQUE_FULL, lines[victim_way]);
    read_outcome(3, lines[victim_way], 0, $sformatf("%s: parked line after a full write", what));
    env.drain();
  endtask

  // A DWT write whose SN sends the direct DBIDResp and its notice, then nothing: Home
  // sends Comp with the SN_TIMEOUT RespErr and no DBIDResp of its own
  task automatic silent_sn_after_dbid_messages();
    mode_t mode;
    mode = MODE_RESET;
    mode.dwt = 1;
    set_mode(mode);
    set_alloc_write_no_snp(0);
    short_watchdog();
    env.drain();
    for (int index = 0; index < 2; index++) begin
      logic [ADDR_W-1:0] addr;
      tb_rn_request handle;
      int home_dbids;
      addr = line_address(1250 + index);
      home_dbids = 0;
      env.sn.line_fault[line_of(addr)] = SN_FAULT_SILENT_AFTER_DBID;
      issue(index, index == 0 ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL, addr,
            tb_random::line(index == 0), handle);
      fork
        automatic int node = index;
        while (!handle.done) begin
          @(env.vif.mon);
          if (env.vif.mon.txrsp_flit_valid && env.vif.mon.txrsp_flit.tgt_id == NODE_ID_W'(node) &&
              env.vif.mon.txrsp_flit.txn_id == handle.flit.txn_id &&
              env.vif.mon.txrsp_flit.opcode inside {DBID_RESP, DBID_RESP_ORD, COMP_DBID_RESP})
            home_dbids++;
        end
      join_none
      wait (handle.done);
      env.drain();
      if (handle.data_target != cfg.sn_node_id) env.error("write data did not go to the SN");
      if (home_dbids != 0) env.error($sformatf("Home sent %0d DBID responses of its own", home_dbids));
      if (handle.resp_err != RESP_ERR_DERR)
        env.error($sformatf("Comp RespErr %0d, expected the SN_TIMEOUT map (DERR)", handle.resp_err));
      else env.scoreboard.checks++;
      expect_records(ERR_SN_TIMEOUT, line_of(addr), 1);
    end
  endtask
