// TAG, TAGMATCH AND PARTIAL SNOOP DATA TESTS

// SN requests of one line as they crossed the port
class tb_sn_request_log;
  int cycle[$];
  int txn_id[$];
  req_opcode_e opcode[$];
  logic [1:0] tag_op[$];
  int return_nid[$];

  function void add(int now, req_flit_t flit);
    cycle.push_back(now);
    txn_id.push_back(flit.txn_id);
    opcode.push_back(flit.opcode);
    tag_op.push_back(flit.tag_op);
    return_nid.push_back(flit.return_nid);
  endfunction
endclass

class jun_tag_tests;
  jun_env   env;
  jun_tests base;
  jun_cfg_t cfg;

  localparam logic [31:0] WatchdogTick = 32'd4;
  localparam logic [31:0] WatchdogLimit = 32'd40;
  localparam int CompleteWait = 3000;  // cycles, far past an abort after 40 ticks of 4
  localparam logic [1:0] TimeoutResperr = RESP_ERR_NDERR;  // apart from the DERR of the others
  localparam logic [5:0] PartialAlloc = 6'h1A;  // read fills off
  localparam int CreditHold = 280;  // cycles, past the abort at 40 ticks of 4

  function new(jun_env env, jun_tests base);
    this.env = env;
    this.base = base;
    cfg = env.cfg;
  endfunction

  // Lines of these tests sit above those of the other tests
  function logic [ADDR_W-1:0] line_address(int index);
    return base.line_address(8000 + index);
  endfunction

  // DISPATCH

  task automatic run(string name, output bit found);
    found = 1;
    case (name)
      "tag_write_through": tag_write_through();
      "tag_match_silent_sn": tag_match_silent_sn();
      "partial_snoop_read_once": partial_snoop_read_once(0);
      "partial_snoop_poisoned_memory": partial_snoop_read_once(1);
      "partial_snoop_sn_derr": partial_snoop_read_once(2);
      "tag_copy_back_full": begin
        tag_copy_back(0);
        tag_copy_back(1);
        tag_copy_back(3);
      end
      "tag_copy_back_dirty_partial": tag_copy_back(2);
      "tag_match_answered_write": tag_match_answered_write();
      "tag_copy_back_dropped_snoop_kept": tag_copy_back_dropped_snoop_kept();
      default: found = 0;
    endcase
  endtask

  // HELPERS

  function void check(bit good, string text);
    if (good) env.scoreboard.checks++;
    else env.error(text);
  endfunction

  // Every granule gets a tag and the update flags differ by beat, so lost tags show
  function tb_beat_tags_t [1:0] random_tags();
    tb_beat_tags_t [1:0] tags;
    tags = '0;
    for (int beat = 0; beat < 2; beat++) begin
      tags[beat].tag = 8'($urandom_range(1, 15)) | (8'($urandom_range(1, 15)) << 4);
      tags[beat].tag_update = beat == 0 ? 2'b01 : 2'b10;
    end
    return tags;
  endfunction

  function string tags_text(tb_beat_tags_t [1:0] tags);
    return $sformatf("TagOp %0d/%0d, tags %h/%h, updates %b/%b", tags[0].tag_op, tags[1].tag_op,
                     tags[0].tag, tags[1].tag, tags[0].tag_update, tags[1].tag_update);
  endfunction

  // Starts a write with a TagOp and tags, and returns the RN's record of it. The data
  // leaves only after the DBID response, so the tags are in place in time.
  task automatic issue_tagged(int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr,
                              tag_op_e tag_op, tb_beat_tags_t [1:0] tags,
                              output tb_rn_request handle);
    req_flit_t flit;
    tb_line_t data;
    flit = env.rns[rn].make_request(opcode, addr);
    flit.tag_op = tag_op;
    data = tb_random::line(op_info(opcode).full_line);
    handle = null;
    fork
      env.rns[rn].transact(flit, data);
    join_none
    while (handle == null) begin
      foreach (env.rns[rn].outstanding[txn_id])
      if (env.rns[rn].outstanding[txn_id].flit.addr == addr &&
          env.rns[rn].outstanding[txn_id].flit.opcode == opcode)
        handle = env.rns[rn].outstanding[txn_id];
      if (handle == null) #1;
    end
    handle.write_tags = tags;
  endtask

  task automatic wait_done(tb_rn_request handle, int limit, output bit done);
    for (int waited = 0; waited < limit && !handle.done; waited++) @(env.vif.cb);
    done = handle.done;
  endtask

  // Writes the SN took in for one line, from the index first of its record on
  function void line_writes(line_addr_t line, int first, output tb_sn_write_record_t found[$]);
    found = {};
    for (int index = first; index < env.sn.write_records.size(); index++)
    if (env.sn.write_records[index].line == line) found.push_back(env.sn.write_records[index]);
  endfunction

  tb_sn_request_log requests[line_addr_t];
  bit watching;

  task automatic watch_sn_requests();
    while (watching) begin
      @(env.vif.mon);
      if (env.vif.mon.sn_txreq_flit_valid) begin
        req_flit_t flit;
        line_addr_t line;
        flit = env.vif.mon.sn_txreq_flit;
        line = line_of(flit.addr);
        if (!requests.exists(line)) requests[line] = new();
        requests[line].add(env.cycle, flit);
      end
    end
  endtask

  function string requests_text(line_addr_t line);
    string text;
    if (!requests.exists(line)) return "none";
    text = "";
    foreach (requests[line].cycle[index])
    text = {
      text,
      $sformatf(
          "%s%s TxnID %0d TagOp %0d ReturnNID %0d at cycle %0d",
          index == 0 ? "" : ", ",
          requests[line].opcode[index].name(),
          requests[line].txn_id[index],
          requests[line].tag_op[index],
          requests[line].return_nid[index],
          requests[line].cycle[index]
      )
    };
    return text;
  endfunction

  // TAGS TO THE SN

  // Writes with each carried TagOp, with and without DWT, then a read of the line from
  // Home, whose CompData the model checks for zero tags. The last round fails the
  // first write with NDERR, so its reissue carries TagOp Invalid and no tags.
  task automatic tag_write_through();
    req_opcode_e writes[3] = '{WRITE_UNIQUE_FULL, WRITE_NO_SNP_FULL, WRITE_NO_SNP_PTL};
    tag_op_e tag_ops[3] = '{TAG_OP_TRANSFER, TAG_OP_UPDATE, TAG_OP_MATCH};
    int index;
    index = 0;
    watching = 1;
    fork
      watch_sn_requests();
    join_none
    for (int dwt = 0; dwt < 2; dwt++)
    foreach (writes[write])
    foreach (tag_ops[op]) begin
      tagged_write(writes[write], tag_ops[op], dwt, line_address(index), 0);
      index++;
    end
    tagged_write(WRITE_NO_SNP_FULL, TAG_OP_TRANSFER, 0, line_address(index), 1);
    watching = 0;
    base.set_mode(MODE_RESET);
  endtask

  task automatic tagged_write(req_opcode_e opcode, tag_op_e tag_op, bit dwt,
                              logic [ADDR_W-1:0] addr, bit fail_first);
    mode_t mode;
    line_addr_t line;
    tb_rn_request handle;
    tb_beat_tags_t [1:0] tags;
    tb_beat_tags_t [1:0] expected;
    tb_sn_write_record_t seen[$];
    string what;
    int first;
    bit done;
    mode = MODE_RESET;
    mode.dwt = dwt;
    base.set_mode(mode);
    line = line_of(addr);
    what = $sformatf("%s TagOp %s%s line %h", opcode.name(), tag_op.name(), dwt ? " with DWT" : "",
                     line);
    first = env.sn.write_records.size();
    if (fail_first) env.sn.line_fault[line] = SN_FAULT_NDERR;

    // Write with tags
    tags = random_tags();
    issue_tagged(0, opcode, addr, tag_op, tags, handle);
    wait_done(handle, CompleteWait, done);
    if (!done) begin
      env.error($sformatf("%s: the write did not complete in %0d cycles, SN requests %s", what,
                          CompleteWait, requests_text(line)));
      return;
    end
    env.drain();

    // What the SN took in
    expected = tags;
    expected[0].tag_op = tag_op;
    expected[1].tag_op = tag_op;
    // Home's write data carries tag_update with TagOp Update only, and DWT data is the RN's own
    if (tag_op != TAG_OP_UPDATE && !dwt) begin
      expected[0].tag_update = '0;
      expected[1].tag_update = '0;
    end
    line_writes(line, first, seen);
    check(seen.size() == (fail_first ? 2 : 1), $sformatf(
          "%s: %0d SN writes with data, expected %0d, SN requests %s", what, seen.size(),
          fail_first ? 2 : 1, requests_text(line)));
    if (seen.size() > 0) begin
      check(seen[0].request_tag_op == tag_op && seen[0].do_dwt == dwt, $sformatf(
            "%s: SN %s TxnID %0d with TagOp %0d DoDWT %0d, expected TagOp %0d DoDWT %0d", what,
            seen[0].opcode.name(), seen[0].sn_txn_id, seen[0].request_tag_op, seen[0].do_dwt,
            tag_op, dwt));
      check(seen[0].tags == expected, $sformatf("%s: SN write data for TxnID %0d with %s, sent %s",
                                                what, seen[0].sn_txn_id, tags_text(seen[0].tags),
                                                tags_text(expected)));
      check(seen[0].return_nid == (tag_op == TAG_OP_MATCH || dwt ? 0 : cfg.hn_node_id), $sformatf(
            "%s: SN %s ReturnNID %0d", what, seen[0].opcode.name(), seen[0].return_nid));
    end
    if (fail_first && seen.size() > 1)
      check(seen[1].request_tag_op == TAG_OP_INVALID && seen[1].tags == '0 &&
            seen[1].return_nid == cfg.hn_node_id, $sformatf(
            "%s: reissued %s TxnID %0d with TagOp %0d ReturnNID %0d, data %s", what,
            seen[1].opcode.name(), seen[1].sn_txn_id, seen[1].request_tag_op, seen[1].return_nid,
            tags_text(seen[1].tags)));
    if (tag_op == TAG_OP_MATCH)
      check(handle.tag_matches == 1 && handle.tag_matches_home == 0, $sformatf(
            "%s: %0d TagMatch, %0d of them from Home, expected one from the SN", what,
            handle.tag_matches, handle.tag_matches_home));

    // Read back through Home, which fills the SLC from memory
    base.request(1, op_info(opcode).snoopable ? READ_SHARED : READ_NO_SNP, addr);
    env.drain();
    if (fail_first) base.expect_records(ERR_SN_NDERR, line, 1);
  endtask

  // TAGMATCH AFTER AN ABORTED WAIT

  // Writes with TagOp Match whose SN stays silent, then ones it answers. Home owes a
  // failed TagMatch after an abort and nothing when the SN answered, and the reissue of
  // a write of Home's data brings no second TagMatch.
  task automatic tag_match_silent_sn();
    req_opcode_e opcodes[6] = '{
        WRITE_NO_SNP_FULL,
        WRITE_NO_SNP_FULL,
        WRITE_NO_SNP_PTL,
        WRITE_UNIQUE_FULL,
        WRITE_NO_SNP_FULL,
        WRITE_NO_SNP_FULL
    };
    bit dwt[6] = '{0, 1, 1, 0, 0, 1};
    int fault[6] = '{SN_FAULT_SILENT, SN_FAULT_SILENT, SN_FAULT_SILENT_AFTER_DBID, SN_FAULT_SILENT,
                     -1, -1};
    logic [31:0] resperr_map;
    resperr_map = RESPERR_MAP_RESET;
    resperr_map[2*ERR_SN_TIMEOUT+:2] = TimeoutResperr;
    env.apb_write(REG_RESPERR_MAP, resperr_map);
    env.apb_write(REG_WDOG_TICK, WatchdogTick);
    env.apb_write(REG_WDOG_LIMIT, WatchdogLimit);
    watching = 1;
    fork
      watch_sn_requests();
    join_none
    foreach (opcodes[round]) begin
      bit finished;
      match_round(opcodes[round], dwt[round], fault[round], line_address(100 + round), finished);
      if (!finished) break;
    end
    watching = 0;
    base.set_mode(MODE_RESET);
    env.apb_write(REG_RESPERR_MAP, RESPERR_MAP_RESET);
  endtask

  task automatic match_round(req_opcode_e opcode, bit dwt, int fault, logic [ADDR_W-1:0] addr,
                             output bit finished);
    mode_t mode;
    line_addr_t line;
    tb_rn_request handle;
    tb_sn_write_record_t seen[$];
    string what;
    int first;
    bit done;
    bit silent;
    tb_sn_fault_e fault_kind;
    finished = 0;
    mode = MODE_RESET;
    mode.dwt = dwt;
    base.set_mode(mode);
    line = line_of(addr);
    silent = fault >= 0;
    fault_kind = tb_sn_fault_e'(fault);
    what = $sformatf("%s TagOp Match%s line %h, SN %s", opcode.name(), dwt ? " with DWT" : "",
                     line, silent ? fault_kind.name() : "answering");
    first = env.sn.write_records.size();
    if (silent) env.sn.line_fault[line] = fault_kind;

    // The write waits for its TagMatch
    issue_tagged(0, opcode, addr, TAG_OP_MATCH, random_tags(), handle);
    wait_done(handle, CompleteWait, done);
    if (!done) begin
      env.error($sformatf(
                "%s: no TagMatch reached RN0 txn %0d within %0d cycles of the request, SN requests %s, Comp %0s, %0d TagMatch",
                what, handle.flit.txn_id, CompleteWait, requests_text(line),
                handle.comp_seen ? "seen" : "not seen", handle.tag_matches));
      return;
    end
    env.drain();

    // Exactly one TagMatch, from Home only after an abort
    check(handle.tag_matches == 1 && handle.tag_matches_home == (silent ? 1 : 0), $sformatf(
          "%s: %0d TagMatch, %0d from Home, expected one from %s, SN requests %s", what,
          handle.tag_matches, handle.tag_matches_home, silent ? "Home" : "the SN",
          requests_text(line)));
    if (silent) begin
      check(handle.tag_match_resp == RESP_I && handle.tag_match_resp_err == TimeoutResperr,
            $sformatf("%s: TagMatch from Home at cycle %0d with Resp %0d RespErr %0d, expected 0 and %0d",
                      what, handle.tag_match_cycle, handle.tag_match_resp,
                      handle.tag_match_resp_err, TimeoutResperr));
      base.expect_records(ERR_SN_TIMEOUT, line, 1);
    end

    // A write of Home's data goes again, with Home's return IDs and TagOp Invalid
    line_writes(line, first, seen);
    if (silent && !dwt) begin
      check(seen.size() == 1 && seen[0].request_tag_op == TAG_OP_INVALID &&
            seen[0].return_nid == cfg.hn_node_id && seen[0].tags == '0, $sformatf(
            "%s: %0d SN writes with data after the abort, expected the reissue alone with TagOp Invalid, SN requests %s",
            what, seen.size(), requests_text(line)));
    end
    finished = 1;
  endtask

  // PARTIAL SNOOP DATA ON AN SLC MISS

  // RN2 holds the line in UDP, the SLC does not hold it and read fills are off, and RN10
  // reads it with ReadOnce. Only the snooped bytes go down, as WriteNoSnpPtl. Variant 1
  // poisons words 0, 5 and 6 of memory, and the owner writes all of word 5 and part of
  // word 6. Variant 2 has the SN answer the memory read with DERR under sn_error_poison.
  task automatic partial_snoop_read_once(int variant);
    logic [ADDR_W-1:0] addr;
    line_addr_t line;
    tb_line_t old_memory;
    tb_line_t dirty;
    tb_line_t expected;
    tb_line_t model_memory;
    tb_sn_write_record_t seen[$];
    string what;
    string why;
    int first;
    addr = line_address(200 + variant);
    line = line_of(addr);
    what = $sformatf("ReadOnce line %h%s", line,
                     variant == 1 ? ", memory poisoned" : variant == 2 ? ", SN DERR" : "");

    // Known memory content, poisoned in variant 1
    base.write_memory_line(3, addr);
    if (variant == 1) begin
      old_memory = env.sn.read_memory(line);
      old_memory.poison = 8'b0110_0001;
      env.sn.memory[line] = old_memory;
      env.model.preload_memory(line, old_memory);
    end
    env.apb_write(REG_ALLOC, 32'(PartialAlloc));
    env.apb_write(REG_POISON_POLICY, 32'h3);

    // RN2 in UCE, then a partial store
    base.request(2, READ_SHARED, addr);
    base.request(3, READ_SHARED, addr);
    base.request(3, CLEAN_UNIQUE, addr);
    base.request(2, CLEAN_UNIQUE, addr);
    env.drain();
    if (env.rns[2].line_state(line) != RN_UCE) begin
      env.error($sformatf("%s: RN2 holds the line in %s, not UCE", what,
                          env.rns[2].line_state(line).name()));
      return;
    end
    dirty = tb_random::line();
    dirty.valid = '0;
    if (variant == 1) begin
      for (int byte_index = 40; byte_index <= 47; byte_index++) dirty.valid[byte_index] = 1'b1;
      for (int byte_index = 50; byte_index <= 52; byte_index++) dirty.valid[byte_index] = 1'b1;
    end else begin
      for (int byte_index = 41; byte_index <= 46; byte_index++) dirty.valid[byte_index] = 1'b1;
    end
    env.rns[2].state[line] = RN_UDP;
    env.rns[2].cache[line] = dirty;

    // The read
    old_memory = env.sn.read_memory(line);
    first = env.sn.write_records.size();
    if (variant == 2) env.sn.line_fault[line] = SN_FAULT_DERR;
    base.request(10, READ_ONCE, addr);

    // The SN write of the snooped bytes, given time to arrive
    for (int waited = 0; waited < 400; waited++) begin
      line_writes(line, first, seen);
      if (seen.size() > 0 && env.sn.waiting_data.size() == 0) break;
      @(env.vif.cb);
    end
    check(seen.size() == 1, $sformatf("%s: %0d SN writes, expected one", what, seen.size()));
    if (seen.size() > 0)
      check(seen[0].opcode == WRITE_NO_SNP_PTL && seen[0].data.valid == dirty.valid, $sformatf(
            "%s: SN %s TxnID %0d at cycle %0d with enables %h, expected WRITE_NO_SNP_PTL with %h",
            what, seen[0].opcode.name(), seen[0].sn_txn_id, seen[0].cycle, seen[0].data.valid,
            dirty.valid));
    env.drain();

    // Memory holds the owner's bytes over the old line. A word keeps the poison of
    // memory only where the owner left some of its bytes.
    expected = merge_line(old_memory, dirty);
    expected.valid = '1;
    if (!lines_match(expected, env.sn.read_memory(line), why))
      env.error($sformatf("%s: SN memory: %s", what, why));
    else env.scoreboard.checks++;
    if (!env.model.expected_memory(line, model_memory))
      env.error($sformatf("%s: the model gives no expected memory content", what));
    else if (!lines_match(expected, model_memory, why))
      env.error($sformatf("%s: the model's memory is not the merged line: %s", what, why));
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  // TAGGED COPYBACK

  function int memory_read_count(line_addr_t line);
    int count;
    count = 0;
    if (requests.exists(line))
      foreach (requests[line].opcode[index]) count += requests[line].opcode[index] == READ_NO_SNP;
    return count;
  endfunction

  // RN0 copies a line back with tags: 0 WriteBackFull with TagOp Transfer over a clean
  // SLC copy, 1 the same with TagOp Update, 2 WriteBackPtl over a dirty copy, 3
  // WriteBackFull on an SLC miss with copy_back allocation on. The data is written
  // through with its TagOp and tags, a dirty copy is merged under it, and the SLC keeps
  // no copy, so a later read goes to memory.
  task automatic tag_copy_back(int variant);
    logic [ADDR_W-1:0] addr;
    line_addr_t line;
    tag_op_e tag_op;
    req_opcode_e opcode;
    slc_model_state_e copy;
    tb_beat_tags_t [1:0] tags;
    tb_beat_tags_t [1:0] expected_tags;
    logic [15:0] memory_tags;
    tb_line_t dirty_copy;
    tb_line_t owned;
    tb_line_t expected;
    tb_line_state state;
    tb_rn_request handle;
    tb_rn_request read;
    tb_sn_write_record_t seen[$];
    req_flit_t flit;
    string what;
    string why;
    int first;
    int reads_before;
    int memory_reads;
    bit done;
    addr = line_address(300 + variant);
    line = line_of(addr);
    tag_op = variant == 1 ? TAG_OP_UPDATE : TAG_OP_TRANSFER;
    opcode = variant == 2 ? WRITE_BACK_PTL : WRITE_BACK_FULL;
    copy = variant == 2 ? SLC_ST_DIRTY : variant == 3 ? SLC_ST_INVALID : SLC_ST_CLEAN;
    what = $sformatf("%s TagOp %s line %h, SLC %s", opcode.name(), tag_op.name(), line,
                     copy.name());
    base.set_mode(MODE_RESET);
    watching = 1;
    fork
      watch_sn_requests();
    join_none

    // SLC copy, and RN0 the owner
    case (variant)
      2: begin
        dirty_copy = tb_random::line();
        base.request(3, WRITE_UNIQUE_FULL, addr, dirty_copy);
        base.request(0, READ_UNIQUE, addr);
        owned = tb_random::line();
        owned.valid = '0;
        owned.valid[23:8] = '1;
        owned.valid[47:40] = '1;
        env.rns[0].state[line] = RN_UDP;
        env.rns[0].cache[line] = owned;
      end
      3: begin
        env.apb_write(REG_ALLOC, 32'(PartialAlloc));
        base.make_dirty(0, addr);
        env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
      end
      default: base.make_dirty(0, addr);
    endcase
    env.drain();
    state = env.model.line_state(line);
    if (state.slc != copy || state.slc_maybe ||
        !(env.rns[0].line_state(line) inside {RN_UD, RN_UDP})) begin
      env.error($sformatf("%s: set-up left SLC %s and RN0 in %s", what, state.slc.name(),
                          env.rns[0].line_state(line).name()));
      watching = 0;
      return;
    end

    // The CopyBack
    tags = '0;
    tags[0].tag = 8'h5A;
    tags[1].tag = 8'hA5;
    tags[0].tag_update = 2'b01;
    tags[1].tag_update = 2'b10;
    owned = env.rns[0].cache[line];
    if (variant != 2) owned.valid = '1;
    first = env.sn.write_records.size();
    issue_tagged(0, opcode, addr, tag_op, tags, handle);
    wait_done(handle, CompleteWait, done);
    if (!done) begin
      env.error($sformatf("%s: the CopyBack did not complete in %0d cycles", what, CompleteWait));
      watching = 0;
      return;
    end
    for (int waited = 0; waited < 1000; waited++) begin
      line_writes(line, first, seen);
      if (seen.size() > 0 && env.sn.waiting_data.size() == 0) break;
      @(env.vif.cb);
    end

    // One write through to the SN with the requester's TagOp and tags
    expected = variant == 2 ? merge_line(dirty_copy, owned) : owned;
    expected_tags = tags;
    for (int beat = 0; beat < 2; beat++) begin
      expected_tags[beat].tag_op = tag_op;
      if (tag_op != TAG_OP_UPDATE) expected_tags[beat].tag_update = '0;
    end
    check(seen.size() == 1, $sformatf("%s: %0d SN writes with data, expected one, SN requests %s",
                                      what, seen.size(), requests_text(line)));
    if (seen.size() > 0) begin
      check(seen[0].opcode == (line_full(expected) ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL) &&
            seen[0].request_tag_op == tag_op && seen[0].return_nid == cfg.hn_node_id &&
            !seen[0].do_dwt, $sformatf(
            "%s: SN %s TxnID %0d with TagOp %0d ReturnNID %0d DoDWT %0d, expected %s with TagOp %0d",
            what, seen[0].opcode.name(), seen[0].sn_txn_id, seen[0].request_tag_op,
            seen[0].return_nid, seen[0].do_dwt,
            line_full(expected) ? "WRITE_NO_SNP_FULL" : "WRITE_NO_SNP_PTL", tag_op));
      check(seen[0].tags == expected_tags, $sformatf("%s: SN write data with %s, expected %s", what,
                                                     tags_text(seen[0].tags),
                                                     tags_text(expected_tags)));
      check(lines_match(expected, seen[0].data, why) && seen[0].data.valid == expected.valid,
            $sformatf("%s: SN write data: %s, enables %h expected %h", what, why,
                      seen[0].data.valid, expected.valid));
    end
    memory_tags = tag_op == TAG_OP_TRANSFER ? {tags[1].tag, tags[0].tag} :
        {tags[1].tag[7:4], 8'h00, tags[0].tag[3:0]};
    check(env.sn.tags.exists(line) && env.sn.tags[line] == memory_tags, $sformatf(
          "%s: SN memory tags %h, expected %h", what,
          env.sn.tags.exists(line) ? env.sn.tags[line] : 16'h0, memory_tags));
    env.drain(CompleteWait);

    // No copy left, so the read goes to memory
    reads_before = memory_read_count(line);
    flit = env.rns[1].make_request(READ_ONCE, addr);
    env.rns[1].transact_request(flit, '0, 0, read);
    memory_reads = memory_read_count(line) - reads_before;
    check(memory_reads == 1, $sformatf(
          "%s: the ReadOnce after the CopyBack made %0d memory reads, expected one as the SLC keeps no copy",
          what, memory_reads));
    expected.valid = '1;
    check(lines_match(expected, read.comp_data, why), $sformatf(
          "%s: the ReadOnce after the CopyBack: %s", what, why));
    watching = 0;
    env.drain();
  endtask

  // TAGMATCH OF A WRITE WHOSE DATA IS HELD

  // The SN gives no TXDAT credit from a reset before a WriteNoSnpFull with TagOp Match
  // until 280 cycles after it, so Home's data cannot leave before the watchdog ends the
  // wait. In round 0 the SN answers at once with CompDBIDResp and its TagMatch, and in
  // round 1 it stays silent. Either way the write is reissued, and RN0 gets exactly one
  // TagMatch: the SN's, or Home's with the SN_TIMEOUT RespErr when the SN sent none.
  task automatic tag_match_answered_write();
    watching = 1;
    fork
      watch_sn_requests();
    join_none
    for (int round = 0; round < 2; round++) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      tb_rn_request handle;
      tb_sn_write_record_t seen[$];
      string what;
      int sn_txn_id;
      int records;
      bit answered;
      bit done;
      addr = line_address(400 + round);
      line = line_of(addr);
      what = $sformatf("WriteNoSnpFull TagOp Match line %h with SN TXDAT credits held, SN %s", line,
                       round == 0 ? "answering with CompDBIDResp" : "silent");

      // Home left with no SN TXDAT credit
      env.drain();
      env.sn.txdat_cap = 0;
      env.reset();
      env.wait_init_done();
      env.records.delete();
      env.apb_write(REG_WDOG_TICK, WatchdogTick);
      env.apb_write(REG_WDOG_LIMIT, WatchdogLimit);
      if (round == 0) env.sn.early_tag_match[line] = 1;
      else env.sn.line_fault[line] = SN_FAULT_SILENT;
      fork
        begin
          repeat (CreditHold) @(env.vif.cb);
          env.sn.txdat_cap = -1;
        end
      join_none
      issue_tagged(0, WRITE_NO_SNP_FULL, addr, TAG_OP_MATCH, random_tags(), handle);

      // The model learns of the abort from the test once it has seen the SN's answer,
      // as it does from the SN model when the SN is silent
      if (round == 0) begin
        answered = 0;
        for (int waited = 0; waited < CreditHold && !answered; waited++) begin
          @(env.vif.cb);
          if (requests.exists(line) && requests[line].txn_id.size() > 0) begin
            sn_txn_id = requests[line].txn_id[0];
            answered = env.model.by_sn_txn.exists(sn_txn_id) &&
                env.model.by_sn_txn[sn_txn_id].comp_seen;
          end
        end
        if (!answered) begin
          env.error($sformatf("%s: no SN CompDBIDResp within %0d cycles, SN requests %s", what,
                              CreditHold, requests_text(line)));
          break;
        end
        env.scoreboard.sn_silent(sn_txn_id, 0);
      end
      wait_done(handle, CompleteWait, done);
      if (!done) begin
        env.error($sformatf("%s: the write did not complete in %0d cycles, SN requests %s, %0d TagMatch",
                            what, CompleteWait, requests_text(line), handle.tag_matches));
        break;
      end
      env.drain();

      // Exactly one TagMatch, and the CompDBIDResp of the pass with OK
      check(handle.tag_matches == 1 && handle.tag_matches_home == round, $sformatf(
            "%s: %0d TagMatch, %0d from Home, expected one from %s, SN requests %s", what,
            handle.tag_matches, handle.tag_matches_home, round == 0 ? "the SN" : "Home",
            requests_text(line)));
      if (round == 1)
        check(handle.tag_match_resp == RESP_I &&
              handle.tag_match_resp_err == env.model.mapped(ERR_SN_TIMEOUT), $sformatf(
              "%s: TagMatch from Home with Resp %0d RespErr %0d, expected 0 and %0d", what,
              handle.tag_match_resp, handle.tag_match_resp_err, env.model.mapped(ERR_SN_TIMEOUT)));
      check(handle.resp_err == RESP_ERR_OK, $sformatf(
            "%s: CompDBIDResp with RespErr %0d, expected OK", what, handle.resp_err));

      if (!requests.exists(line)) begin
        env.error($sformatf("%s: no SN request of the line", what));
        break;
      end

      // One SN_TIMEOUT record for the first write, marked as reissued
      env.sweep_records();
      records = 0;
      foreach (env.records[index])
      if (env.records[index].err_type == ERR_SN_TIMEOUT) begin
        records++;
        check(env.records[index].addr == {line, 6'b0} &&
              env.records[index].source == 7'(cfg.hn_node_id) &&
              env.records[index].syndrome[9:0] == {2'b01, 8'(requests[line].txn_id[0])},
              $sformatf("%s: SN_TIMEOUT record with address %h, source %0d, syndrome %h", what,
                        env.records[index].addr, env.records[index].source,
                        env.records[index].syndrome));
      end
      check(records == 1, $sformatf("%s: %0d SN_TIMEOUT records, expected one", what, records));

      line_writes(line, 0, seen);
      $display("tag_match_answered_write: %s, %0d TagMatch (%0d from Home), SN writes with data %0d, SN requests %s",
               what, handle.tag_matches, handle.tag_matches_home, seen.size(), requests_text(line));

      // The reissue goes with Home's return IDs and TagOp Invalid
      check(requests[line].opcode.size() == 2 && requests[line].opcode[1] == WRITE_NO_SNP_FULL &&
            requests[line].tag_op[1] == TAG_OP_INVALID &&
            requests[line].return_nid[1] == cfg.hn_node_id, $sformatf(
            "%s: SN requests %s, expected the write and its reissue with TagOp Invalid", what,
            requests_text(line)));
    end
    watching = 0;
  endtask

  // TAGS OF DROPPED COPYBACK DATA

  // RN0 takes a line dirty and RN1 takes it over, then stores to all of it or, from
  // UCE, to bytes 8 to 27. RN0's CopyBack with CleanShared at Home comes after that,
  // as one sent from UD would if the mesh held it past RN1's snoop, with TagOp Transfer
  // and tags. Its data carries Resp I and is dropped with its tags, and RN1's dirty
  // snoop data misses the SLC and goes down with TagOp Invalid and no tags.
  task automatic tag_copy_back_dropped_snoop_kept();
    req_opcode_e copy_backs[3] = '{WRITE_BACK_FULL_CLEAN_SH, WRITE_CLEAN_FULL_CLEAN_SH,
                                   WRITE_BACK_FULL_CLEAN_SH};
    bit partial[3] = '{0, 0, 1};
    base.set_mode(MODE_RESET);
    env.apb_write(REG_ALLOC, 32'h0);  // nothing allocates, so every line misses the SLC
    watching = 1;
    fork
      watch_sn_requests();
    join_none
    foreach (copy_backs[round])
      dropped_copy_back_round(copy_backs[round], partial[round], line_address(300 + round));
    watching = 0;
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  task automatic dropped_copy_back_round(req_opcode_e opcode, bit partial,
                                         logic [ADDR_W-1:0] addr);
    line_addr_t line;
    tb_rn_request handle;
    tb_beat_tags_t [1:0] tags;
    tb_line_t dirty;
    tb_line_t expected;
    tb_sn_write_record_t seen[$];
    logic [2:0] data_resp;
    bit data_seen;
    int first_request;
    int first;
    bit done;
    string what;
    string why;
    line = line_of(addr);
    what = $sformatf("%s TagOp Transfer from RN0 in I, line %h, RN1 %s", opcode.name(), line,
                     partial ? "in UDP" : "in UD");

    // RN1 the owner of a line RN0 held dirty
    base.make_dirty(0, addr);
    if (partial) begin
      base.request(1, READ_SHARED, addr);
      base.request(2, READ_SHARED, addr);
      base.request(2, CLEAN_UNIQUE, addr);
      base.request(1, CLEAN_UNIQUE, addr);
    end else base.request(1, READ_UNIQUE, addr);
    env.drain();
    if (env.rns[0].line_state(line) != RN_I || (partial && env.rns[1].line_state(line) != RN_UCE) ||
        (!partial && !(env.rns[1].line_state(line) inside {RN_UC, RN_UD}))) begin
      env.error($sformatf("%s: set-up left RN0 in %s and RN1 in %s", what,
                          env.rns[0].line_state(line).name(), env.rns[1].line_state(line).name()));
      return;
    end
    dirty = tb_random::line();
    dirty.poison = '0;
    if (partial) begin
      dirty.valid = '0;
      dirty.valid[27:8] = '1;
    end
    env.rns[1].state[line] = partial ? RN_UDP : RN_UD;
    env.rns[1].cache[line] = dirty;
    expected = merge_line(env.sn.read_memory(line), dirty);
    expected.valid = '1;

    // The CopyBack, and the Resp of its data
    first = env.sn.write_records.size();
    first_request = requests.exists(line) ? requests[line].cycle.size() : 0;
    tags = random_tags();
    data_seen = 0;
    data_resp = RESP_UD_PD;
    fork
      while (!data_seen) begin
        @(env.vif.mon);
        if (env.vif.mon.rxdat_flit_valid && env.vif.mon.rxdat_flit.src_id == NODE_ID_W'(0) &&
            env.vif.mon.rxdat_flit.opcode == COPY_BACK_WR_DATA) begin
          data_resp = env.vif.mon.rxdat_flit.resp;
          data_seen = 1;
        end
      end
      begin
        issue_tagged(0, opcode, addr, TAG_OP_TRANSFER, tags, handle);
        wait_done(handle, CompleteWait, done);
        data_seen = 1;
      end
    join
    if (!done) begin
      env.error($sformatf("%s: the CopyBack did not complete in %0d cycles, SN requests %s", what,
                          CompleteWait, requests_text(line)));
      return;
    end
    env.drain();
    check(data_resp == RESP_I, $sformatf("%s: CopyBack data Resp %0d, expected I", what,
                                         data_resp));

    // Every SN request of the line with TagOp Invalid
    if (requests.exists(line))
      for (int index = first_request; index < requests[line].cycle.size(); index++)
        check(requests[line].tag_op[index] == TAG_OP_INVALID, $sformatf(
              "%s: SN %s TxnID %0d at cycle %0d with TagOp %0d, expected Invalid", what,
              requests[line].opcode[index].name(), requests[line].txn_id[index],
              requests[line].cycle[index], requests[line].tag_op[index]));

    // RN1's bytes go down alone, without tags
    line_writes(line, first, seen);
    check(seen.size() == 1, $sformatf("%s: %0d SN writes with data, expected one, SN requests %s",
                                      what, seen.size(), requests_text(line)));
    if (seen.size() > 0) begin
      check(seen[0].opcode == (partial ? WRITE_NO_SNP_PTL : WRITE_NO_SNP_FULL) &&
            seen[0].data.valid == dirty.valid, $sformatf(
            "%s: SN %s TxnID %0d with enables %h, expected %s with %h", what,
            seen[0].opcode.name(), seen[0].sn_txn_id, seen[0].data.valid,
            partial ? "WRITE_NO_SNP_PTL" : "WRITE_NO_SNP_FULL", dirty.valid));
      check(seen[0].request_tag_op == TAG_OP_INVALID && seen[0].tags == '0, $sformatf(
            "%s: SN %s TxnID %0d with TagOp %0d, data %s, expected TagOp Invalid and no tags (RN0's tags %h/%h)",
            what, seen[0].opcode.name(), seen[0].sn_txn_id, seen[0].request_tag_op,
            tags_text(seen[0].tags), tags[0].tag, tags[1].tag));
      check(lines_match(dirty, seen[0].data, why), $sformatf("%s: SN write data: %s", what, why));
    end
    check(lines_match(expected, env.sn.read_memory(line), why), $sformatf("%s: SN memory: %s",
                                                                          what, why));
  endtask
endclass
