// COHERENCE, EXCLUSIVE AND RACE TESTS

class jun_coherence_tests;
  jun_env env;
  jun_tests base;
  jun_cfg_t cfg;

  function new(jun_env env, jun_tests base);
    this.env = env;
    this.base = base;
    cfg = env.cfg;
  endfunction

  // Lines of these tests sit above those of the other tests
  function logic [ADDR_W-1:0] line_address(int index);
    return base.line_address(4000 + index);
  endfunction

  // Lines that share one SF set with line_address(index), and so one SLC set too
  function logic [ADDR_W-1:0] same_sf_set(int index, int way);
    return line_address(index) + ADDR_W'(way) * 64 * ADDR_W'(cfg.sf_sets);
  endfunction

  function logic [ADDR_W-1:0] same_slc_set(int index, int way);
    return line_address(index) + ADDR_W'(way) * 64 * 512;
  endfunction

  // DISPATCH

  task automatic run(string name, output bit found);
    found = 1;
    case (name)
      "excl_clean_unique": excl_clean_unique();
      "excl_make_read_unique": excl_make_read_unique();
      "excl_write_no_snp": excl_write_no_snp();
      "excl_monitor_full": excl_monitor_full();
      "excl_local_load_store": excl_local_load_store();
      "excl_race": excl_race();
      "shared_line_flows": shared_line_flows(0);
      "shared_line_cmo": shared_line_flows(1);
      "copy_back_snoop_race": copy_back_snoop_race(0);
      "copy_back_cmo_race": copy_back_snoop_race(1);
      "evict_snoop_race": evict_snoop_race();
      "read_unique_copy_back": read_unique_copy_back();
      "clean_copy_back_snoop_race": clean_copy_back_snoop_race();
      "dmt_late_comp_ack": dmt_late_comp_ack();
      "lost_write_after_comp": lost_write_after_comp();
      "back_invalidation_evict_queue": back_invalidation_evict_queue();
      "persist_copy_back_lost_line": persist_copy_back_lost_line();
      "observed_cmo_cancel": observed_cmo_cancel();
      "snoop_data_extra": snoop_data_extra();
      "write_zero_forms": write_zero_forms();
      "requester_held_flows": requester_held_flows();
      "silent_persist_owed": silent_persist_owed();
      "ordered_read_receipt": ordered_read_receipt();
      "partial_snoop_read_miss": partial_snoop_read_miss();
      default: found = 0;
    endcase
  endtask

  // HELPERS

  task automatic issue(int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr, bit excl, int lpid,
                       output tb_rn_request done, input tb_line_t data = '0, input bit cancel = 0);
    req_flit_t flit;
    flit = env.rns[rn].make_request(opcode, addr);
    flit.excl = excl;
    flit.lpid = LPID_W'(lpid);
    if (data.valid == '0 && op_info(opcode).flow == FLOW_IMMEDIATE)
      data = tb_random::line(op_info(opcode).full_line);
    env.rns[rn].transact_request(flit, data, cancel, done);
  endtask

  task automatic plain(int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr);
    tb_rn_request done;
    issue(rn, opcode, addr, 0, 0, done);
  endtask

  // RespErr and Resp that the specification gives for the step
  function void expect_outcome(tb_rn_request done, logic [1:0] resp_err, int resp, string what);
    if (done.resp_err != resp_err)
      env.error($sformatf("%s: RespErr %0d, expected %0d", what, done.resp_err, resp_err));
    if (resp >= 0 && done.comp_resp != 3'(resp))
      env.error($sformatf("%s: Resp %s, expected %s", what, resp_name(done.comp_resp), resp_name(
                          3'(resp))));
  endfunction

  // A store by the RN itself: full lines make UD, and a partial store in UCE makes UDP
  function void store_local(int rn, logic [ADDR_W-1:0] addr, bit full = 1);
    line_addr_t line;
    rn_state_e current;
    line = line_of(addr);
    current = env.rns[rn].line_state(line);
    if (!(current inside {RN_UC, RN_UCE, RN_UD, RN_UDP})) begin
      env.error($sformatf("RN%0d stores to line %h in %s", rn, line, current.name()));
      return;
    end
    if (current == RN_UCE && !full) begin
      env.rns[rn].state[line] = RN_UDP;
      env.rns[rn].cache[line] = tb_random::line(0);
    end else if (current != RN_UDP) begin
      env.rns[rn].state[line] = RN_UD;
      env.rns[rn].cache[line] = tb_random::line();
    end
  endfunction

  // EXCLUSIVE STORES

  task automatic excl_clean_unique();
    tb_rn_request done;

    // Pass: load and store with the line shared
    plain(1, READ_SHARED, line_address(0));
    issue(0, READ_SHARED, line_address(0), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_SC, "exclusive ReadShared");
    issue(0, CLEAN_UNIQUE, line_address(0), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_UC, "exclusive CleanUnique after its load");
    store_local(0, line_address(0));

    // Fail: another agent's store came first and took the copy
    plain(1, READ_SHARED, line_address(1));
    issue(2, READ_SHARED, line_address(1), 1, 0, done);
    issue(3, READ_SHARED, line_address(1), 1, 0, done);
    issue(2, CLEAN_UNIQUE, line_address(1), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_UC, "first exclusive CleanUnique");
    store_local(2, line_address(1));
    issue(3, CLEAN_UNIQUE, line_address(1), 1, 0, done);
    expect_outcome(done, RESP_ERR_OK, RESP_I, "exclusive CleanUnique after losing the copy");

    // The failing store set the entry, so the retried pair passes
    issue(3, READ_SHARED, line_address(1), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_SC, "reload after a failing store");
    issue(3, CLEAN_UNIQUE, line_address(1), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_UC, "retried exclusive CleanUnique");
    store_local(3, line_address(1));

    // An ordinary store of another RN clears the entry
    plain(4, READ_SHARED, line_address(2));
    issue(5, READ_SHARED, line_address(2), 1, 3, done);
    plain(6, WRITE_UNIQUE_PTL, line_address(2));
    issue(5, CLEAN_UNIQUE, line_address(2), 1, 3, done);
    expect_outcome(done, RESP_ERR_OK, RESP_I, "exclusive CleanUnique after a WriteUniquePtl");
  endtask

  task automatic excl_make_read_unique();
    tb_rn_request done;

    // Present, pass
    issue(0, READ_SHARED, line_address(10), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_UC, "exclusive ReadShared alone");
    plain(1, READ_SHARED, line_address(10));
    issue(0, MAKE_READ_UNIQUE, line_address(10), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_UC, "exclusive MakeReadUnique, requester present");
    store_local(0, line_address(10));

    // Present, fail, then pass on the second attempt
    plain(0, READ_SHARED, line_address(11));
    plain(1, READ_SHARED, line_address(11));
    issue(0, MAKE_READ_UNIQUE, line_address(11), 1, 0, done);
    expect_outcome(done, RESP_ERR_OK, RESP_SC, "exclusive MakeReadUnique without a load");
    issue(0, MAKE_READ_UNIQUE, line_address(11), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_UC, "second exclusive MakeReadUnique");
    store_local(0, line_address(11));

    // Absent, fail: served as ReadShared, the owner is snooped and both share
    issue(2, READ_SHARED, line_address(12), 1, 0, done);
    issue(3, READ_SHARED, line_address(12), 1, 0, done);
    issue(3, MAKE_READ_UNIQUE, line_address(12), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_UC, "exclusive MakeReadUnique that snoops");
    issue(2, MAKE_READ_UNIQUE, line_address(12), 1, 0, done);
    expect_outcome(done, RESP_ERR_OK, RESP_SC, "failing exclusive MakeReadUnique without a copy");

    // Absent, pass: a CleanInvalid takes the copies but is no store
    issue(4, READ_SHARED, line_address(13), 1, 0, done);
    plain(5, READ_SHARED, line_address(13));
    plain(6, CLEAN_INVALID, line_address(13));
    issue(4, MAKE_READ_UNIQUE, line_address(13), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_UC, "exclusive MakeReadUnique without a copy");
    store_local(4, line_address(13));
  endtask

  // Non-snoopable lines, ReadNoSnp and WriteNoSnp pairs
  task automatic excl_write_no_snp();
    tb_rn_request done;
    issue(0, READ_NO_SNP, line_address(20), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_I, "exclusive ReadNoSnp");
    issue(0, WRITE_NO_SNP_FULL, line_address(20), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, -1, "exclusive WriteNoSnpFull");

    issue(0, READ_NO_SNP, line_address(21), 1, 0, done);
    issue(1, READ_NO_SNP, line_address(21), 1, 0, done);
    issue(1, WRITE_NO_SNP_PTL, line_address(21), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, -1, "first exclusive WriteNoSnpPtl");
    issue(0, WRITE_NO_SNP_FULL, line_address(21), 1, 0, done);
    expect_outcome(done, RESP_ERR_OK, -1, "exclusive WriteNoSnpFull after another store");
    plain(2, READ_NO_SNP, line_address(21));
    issue(0, WRITE_NO_SNP_FULL, line_address(21), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, -1, "exclusive WriteNoSnpFull after a failing one");
    plain(2, READ_NO_SNP, line_address(21));

    // A cancelled exclusive store leaves the line as it was. Its Comp may go before
    // the cancel arrives, so the model decides between EXOKAY and OK.
    issue(3, READ_NO_SNP, line_address(22), 1, 1, done);
    issue(3, WRITE_NO_SNP_FULL, line_address(22), 1, 1, done, tb_random::line(), 1);
    plain(2, READ_NO_SNP, line_address(22));
  endtask

  // 33 agents load, so the first agent's entry is replaced
  task automatic excl_monitor_full();
    tb_rn_request done;
    for (int agent = 0; agent < 33; agent++) begin
      issue(agent / 8, READ_NO_SNP, line_address(30 + agent), 1, agent % 8, done);
      expect_outcome(done, RESP_ERR_EXOKAY, RESP_I, $sformatf("exclusive load of agent %0d", agent));
    end

    // Agent 0 lost its entry. Its failing store sets it again and so replaces agent 1,
    // and each passing store frees its own entry.
    issue(0, WRITE_NO_SNP_FULL, line_address(30), 1, 0, done);
    expect_outcome(done, RESP_ERR_OK, -1, "store of the replaced agent 0");
    for (int agent = 2; agent < 33; agent++) begin
      issue(agent / 8, WRITE_NO_SNP_FULL, line_address(30 + agent), 1, agent % 8, done);
      expect_outcome(done, RESP_ERR_EXOKAY, -1, $sformatf("store of agent %0d", agent));
    end
    issue(0, WRITE_NO_SNP_FULL, line_address(31), 1, 1, done);
    expect_outcome(done, RESP_ERR_OK, -1, "store of agent 1, replaced by agent 0");
    issue(0, WRITE_NO_SNP_FULL, line_address(30), 1, 0, done);
    expect_outcome(done, RESP_ERR_EXOKAY, -1, "second store of agent 0");
  endtask

  // A store after a load that hit the RN's own copy fails once and then passes
  task automatic excl_local_load_store();
    tb_rn_request done;
    plain(0, READ_SHARED, line_address(70));
    plain(1, READ_SHARED, line_address(70));
    issue(0, CLEAN_UNIQUE, line_address(70), 1, 2, done);
    expect_outcome(done, RESP_ERR_OK, RESP_SC, "CleanUnique after a local load");
    issue(0, CLEAN_UNIQUE, line_address(70), 1, 2, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_UC, "CleanUnique on the second attempt");
    store_local(0, line_address(70));

    plain(2, READ_SHARED, line_address(71));
    plain(3, READ_SHARED, line_address(71));
    issue(3, MAKE_READ_UNIQUE, line_address(71), 1, 2, done);
    expect_outcome(done, RESP_ERR_OK, RESP_SC, "MakeReadUnique after a local load");
    issue(3, MAKE_READ_UNIQUE, line_address(71), 1, 2, done);
    expect_outcome(done, RESP_ERR_EXOKAY, RESP_UC, "MakeReadUnique on the second attempt");
    store_local(3, line_address(71));
  endtask

  // Two RNs race exclusive pairs on one line. Each must store three times within
  // 32 attempts.
  task automatic excl_race();
    fork
      race_thread(0);
      race_thread(1);
    join
  endtask

  task automatic race_thread(int rn);
    tb_rn_request done;
    line_addr_t line;
    int successes;
    int attempts;
    line = line_of(line_address(80));
    while (successes < 3) begin
      rn_state_e current;
      attempts++;
      if (attempts > 32) begin
        env.error($sformatf("RN%0d stored %0d times in 32 exclusive attempts", rn, successes));
        return;
      end
      current = env.rns[rn].line_state(line);
      if (current == RN_I) begin
        issue(rn, tb_random::chance(50) ? READ_SHARED : READ_CLEAN, line_address(80), 1, 0, done);
        if (done.resp_err != RESP_ERR_EXOKAY) env.error($sformatf("RN%0d exclusive load not EXOKAY",
                                                                  rn));
        current = env.rns[rn].line_state(line);
      end
      repeat (tb_random::range(0, 20)) @(env.vif.cb);
      current = env.rns[rn].line_state(line);
      if (current inside {RN_UC, RN_UD}) begin
        store_local(rn, line_address(80));
        successes++;
        continue;
      end
      issue(rn, tb_random::chance(50) ? CLEAN_UNIQUE : MAKE_READ_UNIQUE, line_address(80), 1, 0,
            done);
      if (done.resp_err == RESP_ERR_EXOKAY) begin
        store_local(rn, line_address(80));
        successes++;
      end
    end
  endtask

  // RANDOM TRAFFIC PARTS

  // An exclusive load unless the RN holds the line, then an exclusive store unless
  // the line is already unique
  task automatic exclusive_pair(int rn, logic [ADDR_W-1:0] addr, int lpid);
    req_opcode_e loads[$] = '{READ_SHARED, READ_CLEAN, READ_NOT_SHARED_DIRTY, READ_PREFER_UNIQUE};
    tb_rn_request done;
    line_addr_t line;
    line = line_of(addr);
    if (env.rns[rn].line_state(line) == RN_I)
      issue(rn, loads[$urandom%loads.size()], addr, 1, lpid, done);
    if (env.rns[rn].line_state(line) inside {RN_UC, RN_UD}) begin
      store_local(rn, addr);
      return;
    end
    issue(rn, tb_random::chance(50) ? CLEAN_UNIQUE : MAKE_READ_UNIQUE, addr, 1, lpid, done);
    if (done.resp_err == RESP_ERR_EXOKAY && env.rns[rn].line_state(line) != RN_I)
      store_local(rn, addr);
  endtask

  // Non-snoopable requests, exclusive pairs among them
  task automatic non_snoopable(int rn, logic [ADDR_W-1:0] addr);
    req_opcode_e requests[$] = '{
        READ_NO_SNP,
        WRITE_NO_SNP_PTL,
        WRITE_NO_SNP_FULL,
        WRITE_NO_SNP_DEF,
        WRITE_NO_SNP_ZERO,
        WRITE_NO_SNP_PTL_CLEAN_INV,
        WRITE_NO_SNP_PTL_CLEAN_SH,
        WRITE_NO_SNP_FULL_CLEAN_INV,
        WRITE_NO_SNP_FULL_CLEAN_SH,
        WRITE_NO_SNP_PTL_CLEAN_INV_POPA,
        WRITE_NO_SNP_FULL_CLEAN_INV_POPA,
        WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
        WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP
    };
    tb_rn_request done;
    req_opcode_e opcode;
    opcode = requests[$urandom%requests.size()];
    if (tb_random::chance(25)) begin
      issue(rn, READ_NO_SNP, addr, 1, $urandom % 4, done);
      issue(rn, tb_random::chance(50) ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL, addr, 1,
            done.flit.lpid, done);
      return;
    end
    issue(rn, opcode, addr, 0, 0, done, '0,
          op_info(opcode).flow == FLOW_IMMEDIATE && tb_random::chance(env.settings.cancel_percent));
  endtask

  // CMO AND PERSIST

  // Dataless CMOs on each SF and SLC state, and writes with CMO on each state, with and
  // without an observer
  task automatic cmo_states();
    req_opcode_e maintenance[$] = '{
        CLEAN_SHARED,
        CLEAN_SHARED_PERSIST,
        CLEAN_SHARED_PERSIST_SEP,
        CLEAN_INVALID,
        CLEAN_INVALID_POPA
    };
    req_opcode_e unique_writes[$] = '{
        WRITE_UNIQUE_PTL_CLEAN_SH,
        WRITE_UNIQUE_FULL_CLEAN_SH,
        WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP,
        WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP
    };
    mode_t mode;
    int index;
    index = 600;
    for (int observer = 0; observer < 2; observer++) begin
      env.drain();
      mode = MODE_RESET;
      mode.observer = observer;
      base.set_mode(mode);
      foreach (maintenance[cmo])
      for (int holders = 0; holders < 5; holders++) begin
        logic [ADDR_W-1:0] addr;
        addr = line_address(index++);
        if (holders == 4 && op_info(maintenance[cmo]).cmo == CMO_CLEAN_INVALID)
          cmo_holders(0, addr);
        else cmo_holders(holders, addr);
        plain(1, maintenance[cmo], addr);
        plain(2, READ_ONCE, addr);
      end
      foreach (unique_writes[write])
      for (int holders = 0; holders < 5; holders++) begin
        logic [ADDR_W-1:0] addr;
        tb_rn_request done;
        addr = line_address(index++);
        cmo_holders(holders, addr);
        issue(4, unique_writes[write], addr, 0, 0, done, '0, holders == 4);
        plain(2, READ_ONCE, addr);
      end
    end
  endtask

  // Empty, an owner with dirty data, a dirty SLC copy, two sharers, and RN1 in SC,
  // which is the requester of the dataless CMOs
  task automatic cmo_holders(int holders, logic [ADDR_W-1:0] addr);
    case (holders)
      1: base.make_dirty(3, addr);
      2: base.write_line(3, WRITE_UNIQUE_FULL, addr);
      4: plain(1, READ_SHARED, addr);
      3: begin
        plain(3, READ_SHARED, addr);
        plain(5, READ_SHARED, addr);
      end
      default: ;
    endcase
  endtask

  // Every CopyBack form from each state it may be sent from, with and without CAH
  task automatic copy_back_forms();
    req_opcode_e with_cmo[$] = '{
        WRITE_BACK_FULL_CLEAN_INV,
        WRITE_BACK_FULL_CLEAN_SH,
        WRITE_CLEAN_FULL_CLEAN_SH,
        WRITE_BACK_FULL_CLEAN_INV_POPA,
        WRITE_BACK_FULL_CLEAN_SH_PER_SEP,
        WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP
    };
    mode_t mode;
    int index;
    index = 800;

    // WriteBackPtl from UDP
    for (int round = 0; round < 2; round++) begin
      logic [ADDR_W-1:0] addr;
      addr = line_address(index++);
      hold_line(4, addr);
      plain(1, WRITE_BACK_PTL, addr);
      plain(2, READ_ONCE, addr);
    end

    for (int policy = 0; policy < 3; policy++)
    for (int observer = 0; observer < 2; observer++) begin
      env.drain();
      mode = MODE_RESET;
      mode.cah_policy = cah_policy_e'(policy);
      mode.observer = observer;
      base.set_mode(mode);
      foreach (with_cmo[form])
      for (int clean = 0; clean < 2; clean++) begin
        logic [ADDR_W-1:0] addr;
        addr = line_address(index++);
        if (clean) plain(0, READ_UNIQUE, addr);
        else base.make_dirty(0, addr);
        base.request(0, with_cmo[form], addr, '0, 0, 0, clean);
        plain(1, READ_ONCE, addr);
      end
      begin
        logic [ADDR_W-1:0] addr;
        addr = line_address(index++);
        plain(2, READ_SHARED, addr);
        plain(3, READ_SHARED, addr);
        if (env.rns[2].line_state(line_of(addr)) != RN_I)
          base.request(2, WRITE_EVICT_OR_EVICT, addr, '0, 0, 0, 1);
        base.request(3, WRITE_BACK_FULL, addr, '0, 0, 0, 1);
        plain(1, READ_ONCE, addr);
      end
    end
  endtask

  // One mode of the sweep: three writes with CMO, two CopyBacks with CMO and two
  // dataless CMOs, rotating through the forms and the states before them
  task automatic mode_sweep_forms(int value);
    req_opcode_e write_forms[$] = '{
        WRITE_NO_SNP_PTL_CLEAN_INV,
        WRITE_NO_SNP_PTL_CLEAN_SH,
        WRITE_NO_SNP_FULL_CLEAN_INV,
        WRITE_NO_SNP_FULL_CLEAN_SH,
        WRITE_UNIQUE_PTL_CLEAN_SH,
        WRITE_UNIQUE_FULL_CLEAN_SH,
        WRITE_NO_SNP_PTL_CLEAN_INV_POPA,
        WRITE_NO_SNP_FULL_CLEAN_INV_POPA,
        WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
        WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP,
        WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP,
        WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP
    };
    req_opcode_e copy_back_forms[$] = '{
        WRITE_BACK_FULL_CLEAN_INV,
        WRITE_BACK_FULL_CLEAN_SH,
        WRITE_CLEAN_FULL_CLEAN_SH,
        WRITE_BACK_FULL_CLEAN_INV_POPA,
        WRITE_BACK_FULL_CLEAN_SH_PER_SEP,
        WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP
    };
    req_opcode_e dataless[$] = '{
        CLEAN_SHARED,
        CLEAN_SHARED_PERSIST,
        CLEAN_SHARED_PERSIST_SEP,
        CLEAN_INVALID,
        CLEAN_INVALID_POPA
    };
    int first;
    first = 1000 + value * 8;
    for (int slot = 0; slot < 3; slot++) begin
      logic [ADDR_W-1:0] addr;
      req_opcode_e opcode;
      tb_rn_request done;
      opcode = write_forms[(value * 3 + slot) % write_forms.size()];
      addr = line_address(first + slot);
      if (op_info(opcode).snoopable)
        case ((value + slot) % 3)
          1: base.make_dirty(5, addr);
          2: plain(5, READ_SHARED, addr);
          default: ;
        endcase
      else if ((value + slot) % 3 != 0) base.write_line(5, WRITE_NO_SNP_FULL, addr);
      issue(6, opcode, addr, 0, 0, done, '0, tb_random::chance(20));
    end
    for (int slot = 0; slot < 2; slot++) begin
      logic [ADDR_W-1:0] addr;
      bit clean;
      addr = line_address(first + 3 + slot);
      clean = (value + slot) % 2;
      if (clean) plain(7, READ_UNIQUE, addr);
      else base.make_dirty(7, addr);
      base.request(7, copy_back_forms[(value * 2 + slot) % copy_back_forms.size()], addr, '0, 0,
                   0, clean);
    end
    for (int slot = 0; slot < 2; slot++) begin
      logic [ADDR_W-1:0] addr;
      addr = line_address(first + 5 + slot);
      case ((value + slot) % 3)
        0: base.make_dirty(9, addr);
        1: base.write_line(9, WRITE_UNIQUE_FULL, addr);
        default: plain(9, READ_SHARED, addr);
      endcase
      plain(8, dataless[(value * 2 + slot) % dataless.size()], addr);
    end
  endtask

  // SHARED LINES

  // Every read and dataless request from RN0 on a line that others hold in each
  // state, the CMOs apart
  task automatic shared_line_flows(bit maintenance);
    req_opcode_e flows[$] = '{
        READ_ONCE,
        READ_CLEAN,
        READ_NOT_SHARED_DIRTY,
        READ_SHARED,
        READ_UNIQUE,
        READ_PREFER_UNIQUE,
        MAKE_READ_UNIQUE,
        CLEAN_UNIQUE,
        MAKE_UNIQUE,
        MAKE_INVALID,
        EVICT
    };
    req_opcode_e maintenance_ops[$] = '{
        CLEAN_SHARED,
        CLEAN_SHARED_PERSIST,
        CLEAN_SHARED_PERSIST_SEP,
        CLEAN_INVALID,
        CLEAN_INVALID_POPA
    };
    req_opcode_e requests[$];
    int index;
    if (maintenance) requests = maintenance_ops;
    else requests = flows;
    index = maintenance ? 200 : 100;
    for (int holders = 0; holders < 7; holders++)
    foreach (requests[request]) begin
      logic [ADDR_W-1:0] addr;
      addr = line_address(index++);
      hold_line(holders, addr);
      if (requests[request] inside {MAKE_READ_UNIQUE, CLEAN_UNIQUE, EVICT})
        plain(0, READ_SHARED, addr);
      plain(0, requests[request], addr);
      if (requests[request] == MAKE_UNIQUE) store_local(0, addr);
      plain(7, READ_ONCE, addr);
    end
  endtask

  // Every request RN0 may send while it holds the line itself: SC beside one or two
  // sharers, SC or UC as the owner after a SnpOnce, UC alone and UCE
  task automatic requester_held_flows();
    req_opcode_e requests[$] = '{
        READ_UNIQUE,
        READ_PREFER_UNIQUE,
        MAKE_READ_UNIQUE,
        CLEAN_UNIQUE,
        MAKE_UNIQUE,
        EVICT,
        CLEAN_SHARED,
        CLEAN_SHARED_PERSIST,
        CLEAN_SHARED_PERSIST_SEP
    };
    int index;
    index = 700;
    for (int holders = 0; holders < 5; holders++)
    foreach (requests[request]) begin
      logic [ADDR_W-1:0] addr;
      rn_state_e current;
      addr = line_address(index++);
      hold_with_requester(holders, addr);
      current = env.rns[0].line_state(line_of(addr));

      // Only the SnpOnce of the third setup leaves a choice to RN0
      if (holders != 2 && current != (holders < 2 ? RN_SC : holders == 3 ? RN_UC : RN_UCE))
        env.error($sformatf("setup %0d left RN0 in %s", holders, current.name()));
      if (!legal_from(requests[request], current)) continue;
      plain(0, requests[request], addr);
      if (requests[request] == MAKE_UNIQUE) store_local(0, addr);
      plain(7, READ_ONCE, addr);
    end
  endtask

  // The states each request may be sent from, as the flows list them
  function bit legal_from(req_opcode_e opcode, rn_state_e current);
    case (opcode)
      READ_UNIQUE, READ_PREFER_UNIQUE, MAKE_UNIQUE: return current inside {RN_I, RN_SC};
      MAKE_READ_UNIQUE, CLEAN_UNIQUE: return current inside {RN_I, RN_SC};
      EVICT: return current inside {RN_SC, RN_UC, RN_UCE};
      default: return current inside {RN_I, RN_SC, RN_UC, RN_UCE};
    endcase
  endfunction

  // RN0 among the holders: SC beside RN1 (SC or I), the same with RN2 in SC too, the
  // owner after another RN's ReadOnce, UC alone, and UCE after RN2 took the copy
  task automatic hold_with_requester(int holders, logic [ADDR_W-1:0] addr);
    case (holders)
      0, 1: begin
        plain(1, READ_SHARED, addr);
        plain(0, READ_SHARED, addr);
        if (holders == 1) plain(2, READ_SHARED, addr);
      end
      2: begin
        plain(0, READ_UNIQUE, addr);
        plain(2, READ_ONCE, addr);
      end
      3: plain(0, READ_UNIQUE, addr);
      default: begin
        plain(0, READ_SHARED, addr);
        plain(2, READ_SHARED, addr);
        plain(2, CLEAN_UNIQUE, addr);
        plain(0, CLEAN_UNIQUE, addr);
      end
    endcase
  endtask

  // Holders: two sharers, UC, UD, UCE, UDP, an owner downgraded by SnpOnce, and three
  // sharers
  task automatic hold_line(int holders, logic [ADDR_W-1:0] addr);
    case (holders)
      0: begin
        plain(1, READ_SHARED, addr);
        plain(2, READ_SHARED, addr);
      end
      1: plain(1, READ_UNIQUE, addr);
      2: base.make_dirty(1, addr);
      3, 4: begin
        // RN1 loses its copy to RN2's CleanUnique, then its own CleanUnique leaves UCE
        plain(1, READ_SHARED, addr);
        plain(2, READ_SHARED, addr);
        plain(2, CLEAN_UNIQUE, addr);
        plain(1, CLEAN_UNIQUE, addr);
        if (holders == 4) store_local(1, addr, 0);
      end
      5: begin
        plain(1, READ_UNIQUE, addr);
        plain(2, READ_ONCE, addr);
      end
      default: begin
        plain(1, READ_SHARED, addr);
        plain(2, READ_SHARED, addr);
        plain(3, READ_SHARED, addr);
      end
    endcase
  endtask

  // PARTIAL SNOOP DATA ON AN SLC MISS

  // RN1 holds a line in UDP that the SLC does not hold, with read fills off, and RN0
  // reads it. RN1 answers SnpRespDataPtl_I_PD, so Home merges the snooped bytes over
  // a memory read, and the dirty bytes go downstream.
  task automatic partial_snoop_read_miss();
    req_opcode_e reads[$] = '{READ_NOT_SHARED_DIRTY, READ_SHARED, READ_CLEAN};
    alloc_policy_t alloc;
    tb_snoop_data_trace answers;
    tb_sn_line_trace downstream;

    // Known memory content
    foreach (reads[variant]) base.write_memory_line(3, line_address(1100 + variant));
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));

    // Snoop answers and SN requests, logged as they cross the ports
    answers = new();
    answers.label = "partial_snoop_read_miss";
    downstream = new();
    fork
      while (answers.running) begin
        @(env.vif.mon);
        answers.observe(env.vif.mon.txsnp_flit_valid, env.vif.mon.txsnp_flit,
                        env.vif.mon.rxdat_flit_valid, env.vif.mon.rxdat_flit);
        downstream.observe(env.mesh.cycle, env.vif.mon.sn_txreq_flit_valid,
                           env.vif.mon.sn_txreq_flit, env.vif.mon.sn_rxrsp_flit_valid,
                           env.vif.mon.sn_rxrsp_flit);
        if (env.vif.mon.sn_txreq_flit_valid)
          $display("%s: line %h SN request %s TxnID %0d", answers.label,
                   line_of(env.vif.mon.sn_txreq_flit.addr),
                   env.vif.mon.sn_txreq_flit.opcode.name(), env.vif.mon.sn_txreq_flit.txn_id);
        if (env.vif.mon.sn_txdat_flit_valid)
          $display("%s: SN write data TxnID %0d beat %0d, %0d bytes enabled", answers.label,
                   env.vif.mon.sn_txdat_flit.txn_id, env.vif.mon.sn_txdat_flit.beat,
                   $countones(env.vif.mon.sn_txdat_flit.byte_enable));
      end
    join_none

    foreach (reads[variant]) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      tb_line_t old_memory;
      tb_line_t dirty;
      tb_line_t merged;
      tb_line_t expected;
      string what;
      string why;
      string requests;
      int answer_from;
      int answer_count;
      int request_from;
      bit read_seen;
      bit write_seen;
      addr = line_address(1100 + variant);
      line = line_of(addr);
      what = $sformatf("%s line %h", reads[variant].name(), line);
      old_memory = env.sn.read_memory(line);

      // RN1 in UDP
      hold_line(4, addr);
      env.drain();
      if (env.rns[1].line_state(line) != RN_UDP) begin
        env.error($sformatf("%s: RN1 holds the line in %s, not UDP", what,
                            env.rns[1].line_state(line).name()));
        continue;
      end
      dirty = env.rns[1].cache[line];
      answer_from = answers.opcode.exists(line) ? answers.opcode[line].size() : 0;
      request_from = downstream.request_opcode.exists(line) ?
          downstream.request_opcode[line].size() : 0;

      // Read from RN0
      plain(0, reads[variant], addr);
      env.drain();

      // A write the model does not expect is not awaited by drain, so the SN is given
      // time to take its data before memory is read.
      for (int waited = 0; waited < 400; waited++) begin
        if (waited >= 20 && env.sn.waiting_data.size() == 0 && env.sn.assembly.size() == 0)
          break;
        @(env.vif.cb);
      end

      // Snoop answer
      answer_count = answers.opcode.exists(line) ? answers.opcode[line].size() - answer_from : 0;
      if (answer_count != 1)
        env.error($sformatf("%s: %0d snoop data answers, expected one from RN1", what,
                            answer_count));
      else if (answers.opcode[line][answer_from] != SNP_RESP_DATA_PTL ||
               answers.resp[line][answer_from] != RESP_I_PD ||
               answers.src_id[line][answer_from] != env.rns[1].id)
        env.error($sformatf("%s: snoop answer %s %s from node %0d, expected %s", what,
                            answers.opcode[line][answer_from].name(),
                            resp_name(answers.resp[line][answer_from]),
                            answers.src_id[line][answer_from], "SnpRespDataPtl_I_PD from RN1"));
      else
        $display("%s: %s: RN1 answered SnpRespDataPtl_I_PD, %0d of 64 bytes dirty",
                 answers.label, what, $countones(dirty.valid));

      // Downstream requests
      requests = "";
      read_seen = 0;
      write_seen = 0;
      if (downstream.request_opcode.exists(line))
        for (int index = request_from; index < downstream.request_opcode[line].size();
             index++) begin
          req_opcode_e opcode;
          opcode = downstream.request_opcode[line][index];
          requests = {requests, " ", opcode.name()};
          if (opcode == READ_NO_SNP) read_seen = 1;
          if (opcode inside {WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL}) write_seen = 1;
        end
      $display("%s: %s: SN requests%s", answers.label, what, requests == "" ? " none" : requests);
      if (!read_seen)
        env.error($sformatf("%s: no SN read of the line, so the SLC did not miss", what));
      if (!write_seen) env.error($sformatf("%s: no SN write of the snooped dirty bytes", what));

      // Memory holds the dirty bytes over the old line
      merged = merge_line(old_memory, dirty);
      merged.valid = '1;
      if (!env.model.expected_memory(line, expected))
        env.error($sformatf("%s: the model gives no expected memory content", what));
      else if (!lines_match(merged, expected, why))
        env.error($sformatf("%s: the model's memory is not the merged line: %s", what, why));
      else if (!lines_match(expected, env.sn.read_memory(line), why))
        env.error($sformatf("%s: SN memory: %s", what, why));
    end
    answers.running = 0;
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  // RACES

  // CopyBack from RN0 racing RN1's sharing or invalidating read, or a CMO, both orders
  task automatic copy_back_snoop_race(bit maintenance);
    req_opcode_e copy_backs[$] = '{WRITE_BACK_FULL, WRITE_CLEAN_FULL, WRITE_EVICT_FULL};
    req_opcode_e reads[$] = '{READ_SHARED, READ_UNIQUE, READ_ONCE, MAKE_INVALID};
    req_opcode_e maintenance_ops[$] = '{CLEAN_INVALID, CLEAN_SHARED};
    req_opcode_e snoopers[$];
    int index;
    if (maintenance) snoopers = maintenance_ops;
    else snoopers = reads;
    index = maintenance ? 360 : 300;
    foreach (copy_backs[copy_back])
    foreach (snoopers[snooper])
    for (int gap = -2; gap <= 4; gap += 2) begin
      logic [ADDR_W-1:0] addr;
      addr = line_address(index++);
      if (copy_backs[copy_back] == WRITE_EVICT_FULL) plain(0, READ_UNIQUE, addr);
      else base.make_dirty(0, addr);
      fork
        begin
          if (gap < 0) repeat (-gap) @(env.vif.cb);
          plain(1, snoopers[snooper], addr);
        end
        begin
          if (gap > 0) repeat (gap) @(env.vif.cb);
          plain(0, copy_backs[copy_back], addr);
        end
      join
      plain(2, READ_ONCE, addr);
    end
  endtask

  task automatic evict_snoop_race();
    for (int variant = 0; variant < 8; variant++) begin
      logic [ADDR_W-1:0] addr;
      addr = line_address(400 + variant);
      plain(0, READ_SHARED, addr);
      if (variant[0]) plain(3, READ_SHARED, addr);
      fork
        plain(1, variant[1] ? READ_UNIQUE : READ_SHARED, addr);
        begin
          repeat (variant[2] ? 2 : 0) @(env.vif.cb);
          // Evict only from a valid copy, which RN3's read may have taken
          if (env.rns[0].line_state(line_of(addr)) != RN_I) plain(0, EVICT, addr);
        end
      join
      plain(2, READ_ONCE, addr);
    end
  endtask

  // The CopyBack is accepted first, so the read must see its data
  task automatic read_unique_copy_back();
    for (int variant = 0; variant < 6; variant++) begin
      logic [ADDR_W-1:0] addr;
      addr = line_address(420 + variant);
      base.make_dirty(0, addr);
      fork
        plain(0, variant[0] ? WRITE_CLEAN_FULL : WRITE_BACK_FULL, addr);
        begin
          repeat (1 + variant / 2) @(env.vif.cb);
          plain(1, READ_UNIQUE, addr);
        end
      join
      plain(2, READ_ONCE, addr);
    end
  endtask

  // WriteCleanFull with CAH from a UC copy, answered with Comp alone, racing another RN's
  // read whose snoop leaves the copy in SC. The requester keeps the state the snoop left,
  // so the line never has a unique copy beside the new sharer.
  task automatic clean_copy_back_snoop_race();
    req_opcode_e copy_backs[$] = '{WRITE_CLEAN_FULL, WRITE_CLEAN_FULL_CLEAN_SH,
                                   WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP};
    req_opcode_e reads[$] = '{READ_SHARED, READ_CLEAN, READ_ONCE};
    mode_t mode;
    int index;
    index = 900;
    mode = MODE_RESET;
    mode.cah_policy = CAH_ALWAYS_COMP;
    base.set_mode(mode);
    foreach (copy_backs[copy_back])
    foreach (reads[read])
    for (int gap = 0; gap <= 4; gap += 2) begin
      logic [ADDR_W-1:0] addr;
      addr = line_address(index++);
      plain(0, READ_UNIQUE, addr);
      fork
        plain(1, reads[read], addr);
        begin
          repeat (gap) @(env.vif.cb);
          base.request(0, copy_backs[copy_back], addr, '0, 0, 0, 1);
        end
      join
      env.drain();
      env.scoreboard.check_ownership();
      plain(2, READ_UNIQUE, addr);
    end
    env.drain();
    base.set_mode(MODE_RESET);
  endtask

  // A read with DMT and ExpCompAck whose CompAck comes 400 cycles late. The next
  // request's snoop must wait for it.
  task automatic dmt_late_comp_ack();
    alloc_policy_t alloc;
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));
    env.rns[0].comp_ack_delay = 400;
    for (int variant = 0; variant < 3; variant++) begin
      logic [ADDR_W-1:0] addr;
      addr = line_address(440 + variant);
      fork
        plain(0, variant == 0 ? READ_UNIQUE : variant == 1 ? READ_SHARED : READ_CLEAN, addr);
        begin
          repeat (30) @(env.vif.cb);
          plain(1, READ_UNIQUE, addr);
        end
      join
    end
    env.rns[0].comp_ack_delay = 0;
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  // PROTOCOL MODEL COUNTEREXAMPLES

  // A downstream write of Home's own data fails after Comp went with OK. It is
  // reissued once, and if that fails too the line is parked poisoned in the SLC.
  task automatic lost_write_after_comp();
    mode_t mode;
    env.apb_write(REG_WDOG_LIMIT, 32'd16);
    for (int variant = 0; variant < 4; variant++) begin
      logic [ADDR_W-1:0] addr;
      int silent_before;
      addr = line_address(460 + variant);
      env.drain();
      mode = MODE_RESET;
      mode.observer = variant >= 2;
      base.set_mode(mode);
      if (variant >= 2) begin
        // A dirty SLC copy that the CleanShared makes clean and writes downstream
        base.write_line(3, WRITE_UNIQUE_FULL, addr);
        env.drain();
      end
      silent_before = env.sn.silent_count;
      env.settings.sn_silent_percent = 100;
      fork
        begin
          if (variant >= 2) plain(2, CLEAN_SHARED, addr);
          else base.write_line(2, WRITE_UNIQUE_PTL, addr, 0);
        end
        begin
          // Odd variants let the reissue through
          if (variant % 2 == 1) begin
            wait (env.sn.silent_count > silent_before);
            env.settings.sn_silent_percent = 0;
          end
        end
      join
      env.drain();
      env.settings.sn_silent_percent = 0;
      plain(4, READ_ONCE, addr);
      env.drain();
      env.expect_record(ERR_SN_TIMEOUT, addr, 1);
    end
  endtask

  // With Persist from the SN, the SN goes silent on the request that would have sent
  // Persist: a CleanSharedPersistSep alone, a plain write with the persist CMO to
  // follow, and a DWT write with the persist CMO to follow. Home owes the requester
  // its Persist with the time-out RespErr, and the requester finishes only with it.
  task automatic silent_persist_owed();
    mode_t mode;
    bit finished;
    env.apb_write(REG_WDOG_TICK, 32'd16);
    env.apb_write(REG_WDOG_LIMIT, 32'd16);
    for (int step = 0; step < 3; step++) begin
      logic [ADDR_W-1:0] addr;
      tb_rn_request done;
      int variant;
      variant = (step + 1) % 3;
      addr = line_address(540 + variant);
      env.drain();
      mode = MODE_RESET;
      mode.persist_from_sn = 1;
      mode.pcmo_alone = 1;
      mode.dwt = variant == 2;
      base.set_mode(mode);
      env.sn.line_fault[line_of(addr)] = SN_FAULT_SILENT;
      finished = 0;
      fork
        begin
          issue(0, variant == 0 ? CLEAN_SHARED_PERSIST_SEP : WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP,
                addr, 0, 0, done);
          finished = 1;
        end
      join_none

      // The watchdog ends the SN wait within about 300 cycles
      for (int waited = 0; waited < 4000 && !finished; waited++) @(env.vif.cb);
      if (!finished) begin
        env.error($sformatf("variant %0d: the requester still waits for Persist", variant));
        return;
      end
      env.drain();
      env.expect_record(ERR_SN_TIMEOUT, {line_of(addr), 6'b0}, 1);
      plain(1, READ_NO_SNP, addr);
    end
  endtask

  // ReadNoSnp and ReadOnce with each Order value, each behind an earlier read of the
  // line whose CompAck comes 300 cycles late. ReadReceipt must come exactly once, at
  // allocation, so before that CompAck lets the earlier read finish.
  task automatic ordered_read_receipt();
    for (int variant = 0; variant < 4; variant++) begin
      logic [ADDR_W-1:0] addr;
      tb_rn_request done;
      req_flit_t flit;
      req_opcode_e opcode;
      int first_done;
      addr = line_address(760 + variant);
      opcode = variant[0] ? READ_ONCE : READ_NO_SNP;
      env.drain();
      env.rns[1].comp_ack_delay = 300;
      fork
        begin
          flit = env.rns[1].make_request(variant[0] ? READ_SHARED : READ_NO_SNP, addr);
          flit.exp_comp_ack = 1'b1;
          env.rns[1].transact(flit);
          first_done = env.mesh.cycle;
        end
        begin
          req_flit_t ordered;
          repeat (20) @(env.vif.cb);
          ordered = env.rns[2].make_request(opcode, addr);
          ordered.order = variant[1] ? ORDER_ENDPOINT : ORDER_REQUEST;
          env.rns[2].transact_request(ordered, '0, 0, done);
        end
      join
      env.rns[1].comp_ack_delay = 0;
      if (done.receipts != 1)
        env.error($sformatf("%s ordered: %0d ReadReceipts", opcode.name(), done.receipts));
      else if (done.receipt_cycle >= first_done + 300)
        env.error($sformatf("%s ordered: ReadReceipt at cycle %0d, after the earlier read's CompAck at %0d or later",
                            opcode.name(), done.receipt_cycle, first_done + 300));
      else env.scoreboard.checks++;
    end
  endtask

  // RN0 holds D1 dirty while the SLC holds D0 dirty. Both sets are full with the line
  // the oldest, then one read evicts it from the SF and one write from the SLC, at a
  // gap that varies by round, so the back-invalidation meets the SLC victim.
  task automatic back_invalidation_evict_queue();
    alloc_policy_t alloc;
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));
    for (int round = 0; round < 6; round++) begin
      logic [ADDR_W-1:0] addr;
      int gap;
      addr = line_address(480 + round);
      gap = round * 6 - 6;
      base.write_line(1, WRITE_UNIQUE_FULL, addr);
      plain(0, READ_UNIQUE, addr);
      store_local(0, addr);
      for (int way = 1; way < 16; way++)
      base.write_line(4, WRITE_UNIQUE_FULL, same_slc_set(480 + round, 8 * way + 1));
      for (int way = 1; way < 16; way++) plain(2 + way % 2, READ_SHARED, same_sf_set(480 + round,
                                                                                    way));
      fork
        begin
          if (gap < 0) repeat (-gap) @(env.vif.cb);
          plain(2, READ_SHARED, same_sf_set(480 + round, 16));
        end
        begin
          if (gap > 0) repeat (gap) @(env.vif.cb);
          base.write_line(5, WRITE_UNIQUE_FULL, same_slc_set(480 + round, 8 * 16 + 1));
        end
      join
      env.drain();
      plain(6, READ_ONCE, addr);
    end
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  // RN1's WriteBackFullCleanShPerSep races RN0's ReadUnique. Whichever goes first,
  // the line persisted must be RN1's dirty data.
  task automatic persist_copy_back_lost_line();
    mode_t mode;
    for (int variant = 0; variant < 8; variant++) begin
      logic [ADDR_W-1:0] addr;
      tb_line_t dirty;
      string why;
      addr = line_address(500 + variant);
      env.drain();
      mode = MODE_RESET;
      mode.persist_from_sn = variant[0];
      mode.observer = variant[1];
      base.set_mode(mode);
      base.make_dirty(1, addr);
      dirty = env.rns[1].cache[line_of(addr)];
      fork
        plain(0, READ_UNIQUE, addr);
        begin
          repeat (variant[2] ? 3 : 1) @(env.vif.cb);
          plain(1, WRITE_BACK_FULL_CLEAN_SH_PER_SEP, addr);
        end
      join
      env.drain();
      if (!env.sn.persisted.exists(line_of(addr)))
        env.error($sformatf("line %h never persisted", line_of(addr)));
      else if (!lines_match(dirty, env.sn.persisted[line_of(addr)], why))
        env.error($sformatf("line %h persisted without RN1's dirty data: %s", line_of(addr), why));
      plain(2, READ_ONCE, addr);
    end
  endtask

  // A cancelled write with a CMO under an observer still sends the CMO downstream
  // and gets CompCMO
  task automatic observed_cmo_cancel();
    req_opcode_e writes[$] = '{
        WRITE_UNIQUE_FULL_CLEAN_SH,
        WRITE_UNIQUE_PTL_CLEAN_SH,
        WRITE_NO_SNP_FULL_CLEAN_SH,
        WRITE_NO_SNP_FULL_CLEAN_INV,
        WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP
    };
    mode_t mode;
    foreach (writes[index])
    for (int variant = 0; variant < 4; variant++) begin
      logic [ADDR_W-1:0] addr;
      tb_rn_request done;
      addr = line_address(520 + index * 4 + variant);
      env.drain();
      mode = MODE_RESET;
      mode.observer = 1;
      mode.down_combined = variant[0];
      mode.rsp_combined = variant[1];
      base.set_mode(mode);
      // A dirty copy at Home on odd lines, from the SLC or an owner
      if (variant[0] && op_info(writes[index]).snoopable) base.make_dirty(3, addr);
      else if (variant[0]) base.write_line(3, WRITE_NO_SNP_FULL, addr);
      issue(2, writes[index], addr, 0, 0, done, tb_random::line(op_info(writes[index]).full_line),
            1);
      if (!done.cmo_seen) env.error($sformatf("%s cancelled: no CompCMO", writes[index].name()));
      plain(4, op_info(writes[index]).snoopable ? READ_ONCE : READ_NO_SNP, addr);
    end
  endtask

  // SNOOP DATA OUT OF THE PROTOCOL

  // RN2 and RN3 share the line and answer RN0's ReadUnique with data although
  // RetToSrc is clear, one of them claiming dirty data. Later variants split one data
  // message around the other and send a second data message for one snoop, while
  // the snoop is open and after it closed. Home keeps only the dirty data of the
  // first message, logs each response the snoop does not allow and each duplicate,
  // and finishes the request.
  task automatic snoop_data_extra();
    for (int variant = 0; variant < 6; variant++) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      tb_bad_snoop first;
      tb_bad_snoop second;
      tb_rn_request done;
      int sources[$];
      tb_bad_snoop logged[$];
      int reasons[$];
      string why;
      addr = line_address(560 + variant);
      line = line_of(addr);
      env.drain();
      env.sweep_records();
      env.records.delete();
      first = new();
      second = new();
      first.dirty_line = tb_random::line();
      if (variant < 5) begin
        // RN2 and RN3 end in SC, and RN1 in SC or I
        plain(1, READ_SHARED, addr);
        plain(2, READ_SHARED, addr);
        plain(3, READ_SHARED, addr);
      end else base.make_dirty(1, addr);
      case (variant)
        0: begin
          first.clean_data = 1;
          second.clean_data = 1;
        end
        1: begin
          first.dirty_data = 1;
          second.clean_data = 1;
          second.delay = 30;
        end
        2: begin
          first.dirty_data = 1;
          first.delay = 30;
          second.clean_data = 1;
        end
        3: begin
          first.dirty_data = 1;
          first.delay = 0;
          first.split = 24;
          second.clean_data = 1;
          second.delay = 6;
        end
        4: begin
          first.dirty_data = 1;
          first.delay = 0;
          first.twice = 1;
          second.delay = 80;
        end
        default: begin
          first.delay = 0;
          first.twice = 1;
          first.twice_gap = 40;
        end
      endcase
      if (variant < 5) begin
        env.rns[2].bad_snoop[line] = first;
        env.rns[3].bad_snoop[line] = second;
        issue(0, READ_UNIQUE, addr, 0, 0, done);
      end else begin
        // CompAck comes late, so the duplicate names a live transaction
        env.rns[1].bad_snoop[line] = first;
        env.rns[0].comp_ack_delay = 300;
        issue(0, READ_SHARED, addr, 0, 0, done);
        env.rns[0].comp_ack_delay = 0;
      end
      env.drain();

      // The data the requester got, from the first dirty message or from Home
      if (variant < 5) begin
        expect_outcome(done, RESP_ERR_OK, variant == 0 ? RESP_UC : RESP_UD_PD,
                       $sformatf("ReadUnique of variant %0d", variant));
        if (variant > 0 && !lines_match(first.dirty_line, done.comp_data, why))
          env.error($sformatf("variant %0d: CompData is not RN2's dirty data: %s", variant, why));
      end else begin
        expect_outcome(done, RESP_ERR_OK, RESP_SC, "ReadShared with a duplicate snoop answer");
        if (!lines_match(first.sent_line, done.comp_data, why))
          env.error($sformatf("CompData is not the first snoop data: %s", why));
      end
      if (first.snoop_id < 0 || (variant < 5 && second.snoop_id < 0))
        env.error($sformatf("variant %0d: a misbehaving RN was not snooped", variant));

      // One PROTOCOL record on RXDAT for each clean data answer and each duplicate
      case (variant)
        0: begin
          sources = '{2, 3};
          logged = '{first, second};
          reasons = '{8, 8};
        end
        1, 2, 3: begin
          sources = '{3};
          logged = '{second};
          reasons = '{8};
        end
        4: begin
          sources = '{2};
          logged = '{first};
          reasons = '{4};
        end
        default: begin
          sources = '{1};
          logged = '{first};
          reasons = '{4};
        end
      endcase
      expect_protocol_records(line, sources, logged, reasons, $sformatf("variant %0d", variant));

      // The owner's data reaches memory, and later readers see it
      if (env.rns[0].line_state(line) inside {RN_UC, RN_UD}) plain(0, WRITE_BACK_FULL, addr);
      plain(4, READ_ONCE, addr);
      env.drain();
      env.scoreboard.check_ownership();
    end
  endtask

  // Every record since the last sweep is one of the PROTOCOL records listed, each
  // found once with the snoop's line, the RN as source, the snoop ID and RXDAT
  task automatic expect_protocol_records(line_addr_t line, int sources[$],
                                         tb_bad_snoop snoops[$], int reasons[$], string what);
    bit used[int];
    env.sweep_records();
    foreach (sources[item]) begin
      bit found;
      found = 0;
      foreach (env.records[index]) begin
        if (found || used.exists(index) || env.records[index].err_type != ERR_PROTOCOL) continue;
        if (env.records[index].source != 7'(sources[item])) continue;
        if (env.records[index].addr != {line, 6'b0}) continue;
        if (env.records[index].syndrome[7:0] != 8'(snoops[item].snoop_id)) continue;
        if (env.records[index].syndrome[12:8] != 5'(reasons[item])) continue;
        if (env.records[index].syndrome[15:13] != 3'd2) continue;
        used[index] = 1;
        found = 1;
      end
      if (!found)
        env.error($sformatf("%s: no PROTOCOL record with reason %0d for RN%0d, snoop %0d", what,
                            reasons[item], sources[item], snoops[item].snoop_id));
      else env.scoreboard.checks++;
    end
    foreach (env.records[index])
    if (!used.exists(index))
      env.error($sformatf("%s: unexpected %s record, address %h, source %0d, syndrome %h", what,
                          env.records[index].err_type.name(), env.records[index].addr,
                          env.records[index].source, env.records[index].syndrome));
    env.records.delete();
  endtask

  // WRITE ZERO

  // Both Write Zero forms to normal memory with EWA set and clear, and WriteNoSnpZero
  // to device memory as well, each on an SLC hit and a miss, under both values of
  // write_zero and rsp_combined. A read of every line follows and must return zeros.
  task automatic write_zero_forms();
    req_opcode_e forms[$] = '{WRITE_NO_SNP_ZERO, WRITE_UNIQUE_ZERO};
    int index;
    index = 600;
    for (int setting = 0; setting < 4; setting++) begin
      mode_t mode;
      alloc_policy_t alloc;
      env.drain();
      mode = MODE_RESET;
      mode.rsp_combined = setting[0];
      alloc = ALLOC_RESET;
      alloc.write_zero = setting[1];
      base.set_mode(mode);
      env.apb_write(REG_ALLOC, 32'(alloc));
      foreach (forms[form])
      for (int memory = 0; memory < 4; memory++)
      for (int hit = 0; hit < 2; hit++) begin
        logic [ADDR_W-1:0] addr;
        mem_attr_t attr;
        tb_rn_request done;
        bit snoopable;
        string why;
        snoopable = op_info(forms[form]).snoopable;
        // Device memory is never snoopable
        if (snoopable && memory >= 2) continue;
        addr = line_address(index++);
        attr = '{allocate: 1'b1, cacheable: 1'b1, device: 1'b0, early_write_ack: 1'b1};
        if (memory >= 2) attr = '{allocate: 1'b0, cacheable: 1'b0, device: 1'b1,
                                  early_write_ack: 1'b1};
        attr.early_write_ack = memory % 2 == 0;

        // A dirty SLC copy and an owner to invalidate, or a clean SLC copy
        if (hit && snoopable) begin
          base.write_line(1, WRITE_UNIQUE_FULL, addr);
          plain(2, READ_SHARED, addr);
        end else if (hit) plain(1, READ_NO_SNP, addr);
        else if (snoopable) plain(2, READ_UNIQUE, addr);
        issue_with_attr(0, forms[form], addr, attr, done);
        if (done.resp_err != RESP_ERR_OK)
          env.error($sformatf("%s, memory %0d: RespErr %0d", forms[form].name(), memory,
                              done.resp_err));
        issue_with_attr(3, snoopable ? READ_ONCE : READ_NO_SNP, addr,
                        '{allocate: 1'b1, cacheable: 1'b1, device: 1'b0, early_write_ack: 1'b1},
                        done);
        if (!lines_match(zero_line(), done.comp_data, why))
          env.error($sformatf("%s, memory %0d, hit %0d: read after it: %s", forms[form].name(),
                              memory, hit, why));
        else env.scoreboard.checks++;
      end
    end
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
    base.set_mode(MODE_RESET);
  endtask

  task automatic issue_with_attr(int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr,
                                 mem_attr_t attr, output tb_rn_request done);
    req_flit_t flit;
    tb_line_t  data;
    flit = env.rns[rn].make_request(opcode, addr);
    flit.mem_attr = attr;
    // An Immediate write carries bytes of its own, all of them for the Full forms
    data = '0;
    if (op_info(opcode).flow == FLOW_IMMEDIATE) data = tb_random::line(op_info(opcode).full_line);
    env.rns[rn].transact_request(flit, data, 0, done);
  endtask
endclass
