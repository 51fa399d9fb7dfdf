// DIRECTED FAULT TESTS

class jun_fault_tests;
  jun_env   env;
  jun_tests base;
  jun_cfg_t cfg;

  localparam mode_t ModeHome = MODE_RESET;  // 0x40, CMOs reach Home
  localparam logic [3:0] CmoQos = 4'd5;

  // SN requests of one line while a test watches, with the cycle of the first
  tb_flag watching;
  int sn_requests;
  int first_sn_cycle;
  req_opcode_e first_sn_opcode;

  function new(jun_env env, jun_tests base);
    this.env = env;
    this.base = base;
    cfg = env.cfg;
    watching = new();
  endfunction

  // Way-th line of one SLC set, clear of the lines of the other tests
  function logic [ADDR_W-1:0] set_line(int set_index, int way);
    return base.base + ADDR_W'(6000 * cfg.slc_sets + set_index) * 64 +
        ADDR_W'(way) * 64 * ADDR_W'(cfg.slc_sets);
  endfunction

  // DISPATCH

  task automatic run(string name, output bit found);
    found = 1;
    case (name)
      "poisoned_copy_full_write_cmo": poisoned_copy_full_write_cmo();
      "poisoned_copy_partial_write_cmo": poisoned_copy_partial_write_cmo();
      "poisoned_copy_copy_back_cmo": poisoned_copy_copy_back_cmo();
      "poisoned_copy_persist_from_sn": poisoned_copy_persist_from_sn();
      "poisoned_copy_cancelled_write_cmo": poisoned_copy_cancelled_write_cmo();
      "poisoned_copy_dropped_copy_back_cmo": poisoned_copy_dropped_copy_back_cmo();
      "poisoned_copy_snoop_full_cmo": poisoned_copy_snoop_full_cmo();
      "poisoned_copy_snoop_partial_cmo": poisoned_copy_snoop_partial_cmo();
      "poisoned_copy_cancel_snoop_cmo": poisoned_copy_cancel_snoop_cmo();
      "home_cmo_holds_way": home_cmo_holds_way();
      "free_entry_messages": free_entry_messages();
      "sn_comp_before_data": sn_comp_before_data();
      "partial_snoop_read_aborted": partial_snoop_read_aborted();
      "direct_ack_names_nothing": direct_ack_names_nothing();
      "poisoned_copy_cancelled_full_write": poisoned_copy_cancelled_full_write();
      "poisoned_copy_cancel_snoop_partial": poisoned_copy_cancel_snoop_partial();
      "poisoned_copy_clean_snoop_cmo": poisoned_copy_clean_snoop_cmo();
      "poisoned_copy_partial_write_snoop": poisoned_copy_partial_write_snoop();
      default: found = 0;
    endcase
  endtask

  // HELPERS

  task automatic issue(int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr, tb_line_t data,
                       output tb_rn_request done, input int qos = -1);
    req_flit_t flit;
    flit = env.rns[rn].make_request(opcode, addr);
    if (qos >= 0) flit.qos = 4'(qos);
    env.rns[rn].transact_request(flit, data, 0, done);
  endtask

  task automatic set_mode_value(logic [7:0] value);
    base.set_mode(mode_t'(value));
  endtask

  // Counts SN requests of one line until watching is cleared
  task automatic watch_sn(logic [ADDR_W-1:0] addr);
    sn_requests = 0;
    first_sn_cycle = -1;
    watching.value = 1;
    fork
      while (watching.value) begin
        @(env.vif.mon);
        if (env.vif.mon.sn_txreq_flit_valid &&
            line_of(env.vif.mon.sn_txreq_flit.addr) == line_of(addr)) begin
          if (sn_requests == 0) begin
            first_sn_cycle  = env.cycle;
            first_sn_opcode = env.vif.mon.sn_txreq_flit.opcode;
          end
          sn_requests++;
        end
      end
    join_none
  endtask

  task automatic stop_watch();
    watching.value = 0;
    @(env.vif.mon);
  endtask

  // A line of dirty data whose downstream write and reissue both fail during a
  // CleanShared to memory, so the SLC keeps it poisoned
  task automatic park_poisoned(logic [ADDR_W-1:0] addr, req_opcode_e write = WRITE_NO_SNP_FULL);
    tb_rn_request done;
    tb_line_state state;
    env.apb_write(REG_ALLOC, 32'h3E);
    set_mode_value(8'h40);
    issue(0, write, addr, tb_random::line(), done);
    env.drain();
    set_mode_value(8'h44);
    env.sn.line_write_failures = 2;
    env.sn.failing_line_known = 1;
    env.sn.failing_line = line_of(addr);
    issue(0, CLEAN_SHARED, addr, '0, done);
    env.drain();
    env.sn.line_write_failures = 0;
    env.sn.failing_line_known = 0;
    state = env.model.line_state(line_of(addr));
    if (state.slc != SLC_ST_POISONED || state.park_unsure || state.slc_maybe)
      env.error($sformatf("line %h is not parked poisoned after two failed writes (SLC %s)",
                          line_of(addr), state.slc.name()));
  endtask

  // CompCMO or CompPersist to one RN, with its RespErr
  task automatic watch_cmo_comp(int rn, tb_flag seen, ref logic [1:0] resp_err);
    while (!seen.value) begin
      @(env.vif.mon);
      if (env.vif.mon.txrsp_flit_valid && env.vif.mon.txrsp_flit.tgt_id == NODE_ID_W'(rn) &&
          env.vif.mon.txrsp_flit.opcode inside {COMP_CMO, COMP_PERSIST}) begin
        resp_err   = env.vif.mon.txrsp_flit.resp_err;
        seen.value = 1;
      end
    end
  endtask

  // POISONED SLC COPY UNDER A WRITE WITH A CMO TO MEMORY

  // A full write with CleanShared to memory over a parked poisoned line ends its
  // poisoned state, so a later read returns the written data without poison
  task automatic poisoned_copy_full_write_cmo();
    logic [ADDR_W-1:0] addr;
    tb_line_t written;
    tb_rn_request done;
    string why;
    addr = set_line(1, 0);
    park_poisoned(addr);

    written = tb_random::line();
    issue(1, WRITE_NO_SNP_FULL_CLEAN_SH, addr, written, done);
    env.drain();
    issue(2, READ_NO_SNP, addr, '0, done);
    if (!lines_match(written, done.comp_data, why))
      env.error($sformatf("read after the full write with CleanShared: %s", why));
    else env.scoreboard.checks++;
    if (done.resp_err != RESP_ERR_OK)
      env.error($sformatf("read after the full write with CleanShared: RespErr %0d, expected OK",
                          done.resp_err));
    else env.scoreboard.checks++;
  endtask

  // Partial writes with a CMO to memory over a parked poisoned line. Nothing goes
  // downstream, the copy stays poisoned and the CMO's completion carries the poison
  // RespErr.
  task automatic poisoned_copy_partial_write_cmo();
    req_opcode_e forms[$] = '{
        WRITE_NO_SNP_PTL_CLEAN_SH,
        WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
        WRITE_NO_SNP_PTL_CLEAN_INV_POPA
    };
    foreach (forms[form]) begin
      logic [ADDR_W-1:0] addr;
      tb_line_t written;
      tb_rn_request done;
      tb_flag cmo_seen;
      logic [1:0] cmo_resp_err;
      logic [1:0] poison_err;
      addr = set_line(2 + form, 0);
      park_poisoned(addr);
      poison_err = env.model.mapped(ERR_POISON);

      // Bytes 16 to 31
      written = tb_random::line();
      written.valid = '0;
      written.valid[31:16] = '1;
      cmo_seen = new();
      watch_sn(addr);
      fork
        watch_cmo_comp(1, cmo_seen, cmo_resp_err);
        begin
          issue(1, forms[form], addr, written, done);
          env.drain();
          cmo_seen.value = 1;
        end
      join
      stop_watch();
      if (sn_requests != 0)
        env.error($sformatf("%s over a poisoned copy: %0d SN requests of the line, the first %s at cycle %0d",
                            forms[form].name(), sn_requests, first_sn_opcode.name(),
                            first_sn_cycle));
      else env.scoreboard.checks++;
      if (cmo_resp_err != poison_err)
        env.error($sformatf("%s over a poisoned copy: CMO completion RespErr %0d, expected %0d",
                            forms[form].name(), cmo_resp_err, poison_err));
      else env.scoreboard.checks++;

      issue(2, READ_NO_SNP, addr, '0, done);
      if (done.comp_data.poison != '1 || done.resp_err != poison_err)
        env.error($sformatf("%s over a poisoned copy: read has poison %02h and RespErr %0d",
                            forms[form].name(), done.comp_data.poison, done.resp_err));
      else env.scoreboard.checks++;
    end
  endtask

  // A full WriteBackFullCleanSh to memory from the owner over a parked poisoned line
  // ends the poisoned state, as a full write does
  task automatic poisoned_copy_copy_back_cmo();
    logic [ADDR_W-1:0] addr;
    tb_rn_request done;
    tb_line_t written;
    string why;
    addr = set_line(5, 0);
    park_poisoned(addr, WRITE_UNIQUE_FULL);
    base.make_dirty(1, addr);
    written = env.rns[1].cache[line_of(addr)];
    issue(1, WRITE_BACK_FULL_CLEAN_SH, addr, '0, done);
    env.drain();
    issue(2, READ_ONCE, addr, '0, done);
    if (!lines_match(written, done.comp_data, why))
      env.error($sformatf("read after the full CopyBack with CleanShared: %s", why));
    else env.scoreboard.checks++;
    if (done.resp_err != RESP_ERR_OK)
      env.error($sformatf("read after the full CopyBack with CleanShared: RespErr %0d, expected OK",
                          done.resp_err));
    else env.scoreboard.checks++;
  endtask

  // PERSIST CMO OVER A POISONED SLC COPY

  // Persist and CompPersist to one RN, counted, with the first one's source and RespErr
  task automatic watch_persist(int rn, tb_flag stop, ref int count, ref rsp_opcode_e opcode,
                               ref int source, ref logic [1:0] resp_err);
    count = 0;
    while (!stop.value) begin
      @(env.vif.mon);
      if (env.vif.mon.txrsp_flit_valid && env.vif.mon.txrsp_flit.tgt_id == NODE_ID_W'(rn) &&
          env.vif.mon.txrsp_flit.opcode inside {PERSIST, COMP_PERSIST}) begin
        if (count == 0) begin
          opcode   = env.vif.mon.txrsp_flit.opcode;
          source   = int'(env.vif.mon.txrsp_flit.src_id);
          resp_err = env.vif.mon.txrsp_flit.resp_err;
        end
        count++;
      end
    end
  endtask

  // With persist_from_sn set, a persist CMO over a parked poisoned line never reaches
  // the SN, so Home must send the Persist, or CompPersist under rsp_combined, with the
  // poison RespErr. The partial write leaves the copy poisoned.
  task automatic poisoned_copy_persist_from_sn();
    req_opcode_e forms[$] = '{CLEAN_SHARED_PERSIST_SEP, WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP};
    logic [7:0] modes[$] = '{8'h54, 8'h14};  // rsp_combined set, then clear
    foreach (forms[form])
    foreach (modes[mode]) begin
      logic [ADDR_W-1:0] addr;
      tb_line_t written;
      tb_rn_request done;
      tb_flag stop;
      int persists;
      rsp_opcode_e persist_opcode;
      rsp_opcode_e expected_opcode;
      int persist_source;
      logic [1:0] persist_resp_err;
      logic [1:0] poison_err;
      string label;
      addr = set_line(40 + 2 * form + mode, 0);
      label = $sformatf("%s in MODE 0x%02h over a poisoned copy", forms[form].name(), modes[mode]);
      park_poisoned(addr);
      set_mode_value(modes[mode]);
      poison_err = env.model.mapped(ERR_POISON);
      if (poison_err == RESP_ERR_OK) env.error("RESPERR_MAP gives OK for poison");
      expected_opcode = modes[mode][6] ? COMP_PERSIST : PERSIST;

      // Bytes 16 to 31 for the write
      written = '0;
      if (forms[form] != CLEAN_SHARED_PERSIST_SEP) begin
        written = tb_random::line();
        written.valid = '0;
        written.valid[31:16] = '1;
      end
      stop = new();
      persist_source = -1;
      persist_resp_err = RESP_ERR_OK;
      watch_sn(addr);
      fork
        watch_persist(1, stop, persists, persist_opcode, persist_source, persist_resp_err);
        begin
          issue(1, forms[form], addr, written, done);
          env.drain();
          stop.value = 1;
        end
      join
      stop_watch();

      // Persist from Home
      if (persists != 1)
        env.error($sformatf("%s: %0d Persist or CompPersist messages from Home, expected one",
                            label, persists));
      else if (persist_opcode != expected_opcode || persist_source != cfg.hn_node_id ||
               persist_resp_err != poison_err)
        env.error($sformatf("%s: %s from node %0d with RespErr %0d, expected %s from node %0d with RespErr %0d",
                            label, persist_opcode.name(), persist_source, persist_resp_err,
                            expected_opcode.name(), cfg.hn_node_id, poison_err));
      else env.scoreboard.checks++;
      if (forms[form] == CLEAN_SHARED_PERSIST_SEP) begin
        if (done.resp_err != poison_err)
          env.error($sformatf("%s: completion RespErr %0d, expected %0d", label, done.resp_err,
                              poison_err));
        else env.scoreboard.checks++;
      end

      // Nothing downstream
      if (sn_requests != 0)
        env.error($sformatf("%s: %0d SN requests of the line, the first %s at cycle %0d", label,
                            sn_requests, first_sn_opcode.name(), first_sn_cycle));
      else env.scoreboard.checks++;

      // Still poisoned
      issue(2, READ_NO_SNP, addr, '0, done);
      if (done.comp_data.poison != '1 || done.resp_err != poison_err)
        env.error($sformatf("%s: read has poison %02h and RespErr %0d", label,
                            done.comp_data.poison, done.resp_err));
      else env.scoreboard.checks++;
    end
  endtask

  // CMO TO MEMORY DECIDED BY THE DATA OF ITS FLOW

  // SN requests of one line in order, and for each write the cycle by which the SN's
  // Comp had come and Home's last data beat had left (-1 until both)
  req_opcode_e traced_opcodes[$];
  int traced_cycles[$];
  int traced_done[$];
  int trace_serial;

  task automatic trace_sn(logic [ADDR_W-1:0] addr);
    int serial;
    traced_opcodes.delete();
    traced_cycles.delete();
    traced_done.delete();
    serial = ++trace_serial;
    fork
      begin
        int by_txn_id[int];
        int by_dbid[int];
        int comp_cycle[int];
        int data_cycle[int];
        int beats[int];
        while (trace_serial == serial) begin
          @(env.vif.mon);
          if (trace_serial != serial) break;
          if (env.vif.mon.sn_txreq_flit_valid &&
              line_of(env.vif.mon.sn_txreq_flit.addr) == line_of(addr)) begin
            by_txn_id[int'(env.vif.mon.sn_txreq_flit.txn_id)] = traced_opcodes.size();
            traced_opcodes.push_back(env.vif.mon.sn_txreq_flit.opcode);
            traced_cycles.push_back(env.cycle);
            traced_done.push_back(-1);
          end
          if (env.vif.mon.sn_rxrsp_flit_valid &&
              by_txn_id.exists(int'(env.vif.mon.sn_rxrsp_flit.txn_id))) begin
            int index;
            index = by_txn_id[int'(env.vif.mon.sn_rxrsp_flit.txn_id)];
            if (env.vif.mon.sn_rxrsp_flit.opcode inside {DBID_RESP, COMP_DBID_RESP})
              by_dbid[int'(env.vif.mon.sn_rxrsp_flit.dbid)] = index;
            if (env.vif.mon.sn_rxrsp_flit.opcode inside {COMP, COMP_DBID_RESP})
              comp_cycle[index] = env.cycle;
          end
          if (env.vif.mon.sn_txdat_flit_valid &&
              by_dbid.exists(int'(env.vif.mon.sn_txdat_flit.txn_id))) begin
            int index;
            index = by_dbid[int'(env.vif.mon.sn_txdat_flit.txn_id)];
            beats[index]++;
            if (beats[index] == 2) data_cycle[index] = env.cycle;
          end
          foreach (data_cycle[index])
          if (traced_done[index] < 0 && comp_cycle.exists(index))
            traced_done[index] = comp_cycle[index] > data_cycle[index] ? comp_cycle[index] :
                data_cycle[index];
        end
      end
    join_none
  endtask

  task automatic stop_trace();
    trace_serial++;
    @(env.vif.mon);
  endtask

  function string traced_text();
    string text;
    if (traced_opcodes.size() == 0) return "none";
    text = "";
    foreach (traced_opcodes[index])
      text = {text, index > 0 ? ", " : "", $sformatf("%s at cycle %0d",
              traced_opcodes[index].name(), traced_cycles[index])};
    return text;
  endfunction

  task automatic set_watchdog();
    env.apb_write(REG_WDOG_TICK, 32'd4);
    env.apb_write(REG_WDOG_LIMIT, 32'd40);
  endtask

  task automatic issue_write(int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr, tb_line_t data,
                             bit cancel, output tb_rn_request done);
    req_flit_t flit;
    flit = env.rns[rn].make_request(opcode, addr);
    env.rns[rn].transact_request(flit, data, cancel, done);
  endtask

  // ReadUnique of a parked poisoned line, then a store of all 64 bytes
  task automatic own_dirty(int rn, logic [ADDR_W-1:0] addr, string label, output tb_line_t written);
    tb_rn_request done;
    line_addr_t line;
    line = line_of(addr);
    issue(rn, READ_UNIQUE, addr, '0, done);
    if (done.comp_data.poison != '1 || done.resp_err != env.model.mapped(ERR_POISON))
      env.error($sformatf("%s: ReadUnique of the poisoned copy has poison %02h and RespErr %0d",
                          label, done.comp_data.poison, done.resp_err));
    else env.scoreboard.checks++;
    written = tb_random::line();
    env.rns[rn].state[line] = RN_UD;
    env.rns[rn].cache[line] = written;
  endtask

  // The line went down once, as WriteNoSnpFull of the expected data, and the CMO
  // followed alone once the SN had completed that write
  function void expect_write_then_cmo(string label, logic [ADDR_W-1:0] addr, req_opcode_e cmo,
                                      tb_line_t expected, int first_record);
    tb_sn_write_record_t writes[$];
    string why;
    if (traced_opcodes.size() != 2 || traced_opcodes[0] != WRITE_NO_SNP_FULL ||
        traced_opcodes[1] != cmo) begin
      env.error($sformatf("%s: SN requests of the line %s, expected WRITE_NO_SNP_FULL then %s",
                          label, traced_text(), cmo.name()));
      return;
    end
    env.scoreboard.checks++;
    if (traced_done[0] < 0 || traced_cycles[1] <= traced_done[0])
      env.error($sformatf("%s: %s at cycle %0d, the write completed at cycle %0d", label,
                          cmo.name(), traced_cycles[1], traced_done[0]));
    else env.scoreboard.checks++;
    for (int index = first_record; index < env.sn.write_records.size(); index++)
    if (env.sn.write_records[index].line == line_of(addr))
      writes.push_back(env.sn.write_records[index]);
    if (writes.size() != 1)
      env.error($sformatf("%s: %0d SN writes of the line with data, expected one", label,
                          writes.size()));
    else if (!lines_match(expected, writes[0].data, why))
      env.error($sformatf("%s: SN write data: %s", label, why));
    else env.scoreboard.checks++;
  endfunction

  // A read of the line, with the SN requests it makes. The copy is either poisoned in
  // every word with the poison RespErr, or holds the expected line with OK.
  task automatic check_read(string label, int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr,
                            bit poisoned, tb_line_t expected, int sn_reads);
    tb_rn_request done;
    logic [1:0] poison_err;
    string why;
    poison_err = env.model.mapped(ERR_POISON);
    trace_sn(addr);
    issue(rn, opcode, addr, '0, done);
    env.drain();
    stop_trace();
    if (poisoned && (done.comp_data.poison != '1 || done.resp_err != poison_err))
      env.error($sformatf("%s: %s has poison %02h and RespErr %0d, expected %02h and %0d", label,
                          opcode.name(), done.comp_data.poison, done.resp_err, 8'hFF, poison_err));
    else if (!poisoned && !lines_match(expected, done.comp_data, why))
      env.error($sformatf("%s: %s: %s", label, opcode.name(), why));
    else if (!poisoned && done.resp_err != RESP_ERR_OK)
      env.error($sformatf("%s: %s RespErr %0d, expected OK", label, opcode.name(), done.resp_err));
    else env.scoreboard.checks++;
    if (traced_opcodes.size() != sn_reads)
      env.error($sformatf("%s: %s made SN requests %s, expected %0d", label, opcode.name(),
                          traced_text(), sn_reads));
    else env.scoreboard.checks++;
  endtask

  // Full writes with a CMO to memory over a parked poisoned line, each cancelled with
  // WriteDataCancel. No data of the flow comes, so nothing goes downstream and the copy
  // stays poisoned. The persist forms get Persist from Home with persist_from_sn set.
  task automatic poisoned_copy_cancelled_write_cmo();
    req_opcode_e forms[$] = '{
        WRITE_NO_SNP_FULL_CLEAN_SH,
        WRITE_NO_SNP_FULL_CLEAN_INV,
        WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP,
        WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP
    };
    logic [7:0] modes[$] = '{8'h44, 8'h44, 8'h54, 8'h14};
    foreach (forms[form]) begin
      logic [ADDR_W-1:0] addr;
      tb_rn_request done;
      tb_flag cmo_seen;
      tb_flag stop;
      logic [1:0] cmo_resp_err;
      int persists;
      rsp_opcode_e persist_opcode;
      int persist_source;
      logic [1:0] persist_resp_err;
      logic [1:0] poison_err;
      string label;
      addr = set_line(50 + form, 0);
      label = $sformatf("cancelled %s in MODE 0x%02h", forms[form].name(), modes[form]);
      park_poisoned(addr);
      set_mode_value(modes[form]);
      set_watchdog();
      poison_err = env.model.mapped(ERR_POISON);

      cmo_seen = new();
      stop = new();
      cmo_resp_err = RESP_ERR_OK;
      persist_source = -1;
      persist_resp_err = RESP_ERR_OK;
      trace_sn(addr);
      fork
        watch_cmo_comp(1, cmo_seen, cmo_resp_err);
        watch_persist(1, stop, persists, persist_opcode, persist_source, persist_resp_err);
        begin
          issue_write(1, forms[form], addr, tb_random::line(), 1, done);
          env.drain();
          cmo_seen.value = 1;
          stop.value = 1;
        end
      join
      stop_trace();

      // Nothing downstream, Comp OK and the CMO's completion poisoned
      if (traced_opcodes.size() != 0)
        env.error($sformatf("%s: SN requests of the line %s, expected none", label, traced_text()));
      else env.scoreboard.checks++;
      if (done.resp_err != RESP_ERR_OK)
        env.error($sformatf("%s: Comp RespErr %0d, expected OK", label, done.resp_err));
      else env.scoreboard.checks++;
      if (cmo_resp_err != poison_err)
        env.error($sformatf("%s: CMO completion RespErr %0d, expected %0d", label, cmo_resp_err,
                            poison_err));
      else env.scoreboard.checks++;

      // Persist from Home
      if (op_info(forms[form]).cmo == CMO_PERSIST_SEP) begin
        rsp_opcode_e expected_opcode;
        expected_opcode = modes[form][6] ? COMP_PERSIST : PERSIST;
        if (persists != 1)
          env.error($sformatf("%s: %0d Persist or CompPersist messages from Home, expected one",
                              label, persists));
        else if (persist_opcode != expected_opcode || persist_source != cfg.hn_node_id ||
                 persist_resp_err != poison_err)
          env.error($sformatf("%s: %s from node %0d with RespErr %0d, expected %s from node %0d with RespErr %0d",
                              label, persist_opcode.name(), persist_source, persist_resp_err,
                              expected_opcode.name(), cfg.hn_node_id, poison_err));
        else env.scoreboard.checks++;
      end

      check_read(label, 2, READ_NO_SNP, addr, 1, '0, 0);
    end
  endtask

  // RN1 reads a parked poisoned line clean and copies it back with a CMO to memory.
  // The CopyBack data carries Resp UC and is dropped, so no data of the flow comes,
  // nothing goes downstream and the copy stays poisoned.
  task automatic poisoned_copy_dropped_copy_back_cmo();
    req_opcode_e forms[$] = '{
        WRITE_BACK_FULL_CLEAN_SH,
        WRITE_CLEAN_FULL_CLEAN_SH,
        WRITE_BACK_FULL_CLEAN_INV,
        WRITE_BACK_FULL_CLEAN_SH_PER_SEP
    };
    logic [7:0] modes[$] = '{8'h44, 8'h44, 8'h44, 8'h54};
    foreach (forms[form]) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      tb_rn_request done;
      tb_flag cmo_seen;
      tb_flag stop;
      tb_flag data_seen;
      logic [1:0] cmo_resp_err;
      int persists;
      rsp_opcode_e persist_opcode;
      int persist_source;
      logic [1:0] persist_resp_err;
      logic [2:0] data_resp;
      logic [1:0] poison_err;
      string label;
      addr = set_line(54 + form, 0);
      line = line_of(addr);
      label = $sformatf("%s from UC in MODE 0x%02h", forms[form].name(), modes[form]);
      park_poisoned(addr, WRITE_UNIQUE_FULL);
      set_mode_value(modes[form]);
      set_watchdog();
      poison_err = env.model.mapped(ERR_POISON);
      issue(1, READ_CLEAN, addr, '0, done);
      if (env.rns[1].line_state(line) != RN_UC) begin
        env.error($sformatf("%s: RN1 holds the line in %s after ReadClean, not UC", label,
                            env.rns[1].line_state(line).name()));
        continue;
      end

      cmo_seen = new();
      stop = new();
      data_seen = new();
      cmo_resp_err = RESP_ERR_OK;
      persist_source = -1;
      persist_resp_err = RESP_ERR_OK;
      data_resp = RESP_I;
      trace_sn(addr);
      fork
        watch_cmo_comp(1, cmo_seen, cmo_resp_err);
        watch_persist(1, stop, persists, persist_opcode, persist_source, persist_resp_err);
        watch_copy_back_resp(1, data_seen, data_resp);
        begin
          issue(1, forms[form], addr, '0, done);
          env.drain();
          cmo_seen.value = 1;
          stop.value = 1;
          data_seen.value = 1;
        end
      join
      stop_trace();

      if (data_resp != RESP_UC)
        env.error($sformatf("%s: CopyBack data Resp %s, expected UC", label, resp_name(data_resp)));
      if (traced_opcodes.size() != 0)
        env.error($sformatf("%s: SN requests of the line %s, expected none", label, traced_text()));
      else env.scoreboard.checks++;
      if (cmo_resp_err != poison_err)
        env.error($sformatf("%s: CMO completion RespErr %0d, expected %0d", label, cmo_resp_err,
                            poison_err));
      else env.scoreboard.checks++;
      if (op_info(forms[form]).cmo == CMO_PERSIST_SEP) begin
        if (persists != 1 || persist_opcode != COMP_PERSIST || persist_source != cfg.hn_node_id ||
            persist_resp_err != poison_err)
          env.error($sformatf("%s: %0d Persist or CompPersist messages from Home, the first %s from node %0d with RespErr %0d, expected one COMP_PERSIST with RespErr %0d",
                              label, persists, persist_opcode.name(), persist_source,
                              persist_resp_err, poison_err));
        else env.scoreboard.checks++;
      end

      // WriteCleanFull leaves RN1 in UC, and it drops the line so the read finds the SLC
      env.rns[1].state.delete(line);
      check_read(label, 2, READ_ONCE, addr, 1, '0, 0);
    end
  endtask

  // Resp of the first CopyBack data beat from one RN
  task automatic watch_copy_back_resp(int rn, tb_flag seen, ref logic [2:0] resp);
    while (!seen.value) begin
      @(env.vif.mon);
      if (env.vif.mon.rxdat_flit_valid && env.vif.mon.rxdat_flit.src_id == NODE_ID_W'(rn) &&
          env.vif.mon.rxdat_flit.opcode == COPY_BACK_WR_DATA) begin
        resp = env.vif.mon.rxdat_flit.resp;
        seen.value = 1;
      end
    end
  endtask

  // RN1 holds a parked poisoned line dirty with all 64 bytes written, and RN2 sends a
  // dataless CMO to memory. RN1's full line comes as snoop data and ends the poisoned
  // state: it goes down, the CMO follows alone, and the line reads back as RN1 wrote it.
  task automatic poisoned_copy_snoop_full_cmo();
    req_opcode_e forms[$] = '{CLEAN_SHARED, CLEAN_INVALID, CLEAN_SHARED_PERSIST_SEP};
    logic [7:0] modes[$] = '{8'h44, 8'h44, 8'h54};
    env.rns[1].snoop_keeps_shared = 1;
    foreach (forms[form]) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      tb_line_t written;
      tb_rn_request done;
      tb_flag stop;
      int persists;
      rsp_opcode_e persist_opcode;
      int persist_source;
      logic [1:0] persist_resp_err;
      logic [1:0] poison_err;
      int first_record;
      bit invalidating;
      string label;
      string why;
      addr = set_line(58 + form, 0);
      line = line_of(addr);
      label = $sformatf("%s in MODE 0x%02h over RN1's full dirty line", forms[form].name(),
                        modes[form]);
      invalidating = forms[form] == CLEAN_INVALID;
      park_poisoned(addr, WRITE_UNIQUE_FULL);
      set_mode_value(8'h40);
      own_dirty(1, addr, label, written);
      set_mode_value(modes[form]);
      set_watchdog();
      poison_err = env.model.mapped(ERR_POISON);

      stop = new();
      persist_source = -1;
      persist_resp_err = RESP_ERR_OK;
      first_record = env.sn.write_records.size();
      trace_sn(addr);
      fork
        watch_persist(2, stop, persists, persist_opcode, persist_source, persist_resp_err);
        begin
          issue(2, forms[form], addr, '0, done);
          env.drain();
          stop.value = 1;
        end
      join
      stop_trace();

      expect_write_then_cmo(label, addr, forms[form], written, first_record);
      if (done.resp_err != poison_err)
        env.error($sformatf("%s: Comp RespErr %0d, expected %0d", label, done.resp_err, poison_err));
      else env.scoreboard.checks++;
      if (forms[form] == CLEAN_SHARED_PERSIST_SEP) begin
        if (persists != 0 || !done.persist_seen)
          env.error($sformatf("%s: %0d Persist messages from Home, Persist %0sseen, expected the SN's only",
                              label, persists, done.persist_seen ? "" : "not "));
        else env.scoreboard.checks++;
      end
      if (invalidating && env.rns[1].line_state(line) != RN_I)
        env.error($sformatf("%s: RN1 holds the line in %s", label,
                            env.rns[1].line_state(line).name()));
      if (!lines_match(written, env.sn.read_memory(line), why))
        env.error($sformatf("%s: SN memory: %s", label, why));
      else env.scoreboard.checks++;

      // RN1 drops its clean copy, and the read hits the clean SLC copy or, after
      // CleanInvalid, reads memory
      env.rns[1].state.delete(line);
      check_read(label, 3, READ_ONCE, addr, 0, written, invalidating ? 1 : 0);
    end
    env.rns[1].snoop_keeps_shared = 0;
  endtask

  // RN1 holds a parked poisoned line in UDP with bytes 8 to 27 written, and RN3 sends
  // a dataless CMO to memory. The partial snoop data merges into the copy, which stays
  // poisoned in every word, and nothing goes downstream.
  task automatic poisoned_copy_snoop_partial_cmo();
    req_opcode_e forms[$] = '{CLEAN_SHARED, CLEAN_INVALID, CLEAN_SHARED_PERSIST_SEP};
    logic [7:0] modes[$] = '{8'h44, 8'h44, 8'h14};
    foreach (forms[form]) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      tb_line_t dirty;
      tb_rn_request done;
      tb_flag stop;
      int persists;
      rsp_opcode_e persist_opcode;
      int persist_source;
      logic [1:0] persist_resp_err;
      logic [1:0] poison_err;
      string label;
      addr = set_line(61 + form, 0);
      line = line_of(addr);
      label = $sformatf("%s in MODE 0x%02h over RN1's partial dirty line", forms[form].name(),
                        modes[form]);
      park_poisoned(addr, WRITE_UNIQUE_FULL);
      set_mode_value(8'h40);

      // RN1 in UCE once RN2 has taken its copy, then a partial store
      issue(1, READ_SHARED, addr, '0, done);
      issue(2, READ_SHARED, addr, '0, done);
      issue(2, CLEAN_UNIQUE, addr, '0, done);
      issue(1, CLEAN_UNIQUE, addr, '0, done);
      env.drain();
      if (env.rns[1].line_state(line) != RN_UCE) begin
        env.error($sformatf("%s: RN1 holds the line in %s, not UCE", label,
                            env.rns[1].line_state(line).name()));
        continue;
      end
      dirty = tb_random::line();
      dirty.valid = '0;
      dirty.valid[27:8] = '1;
      env.rns[1].state[line] = RN_UDP;
      env.rns[1].cache[line] = dirty;
      set_mode_value(modes[form]);
      set_watchdog();
      poison_err = env.model.mapped(ERR_POISON);

      stop = new();
      persist_source = -1;
      persist_resp_err = RESP_ERR_OK;
      trace_sn(addr);
      fork
        watch_persist(3, stop, persists, persist_opcode, persist_source, persist_resp_err);
        begin
          issue(3, forms[form], addr, '0, done);
          env.drain();
          stop.value = 1;
        end
      join
      stop_trace();

      if (traced_opcodes.size() != 0)
        env.error($sformatf("%s: SN requests of the line %s, expected none", label, traced_text()));
      else env.scoreboard.checks++;
      if (done.resp_err != poison_err)
        env.error($sformatf("%s: Comp RespErr %0d, expected %0d", label, done.resp_err, poison_err));
      else env.scoreboard.checks++;
      if (env.rns[1].line_state(line) != RN_I)
        env.error($sformatf("%s: RN1 holds the line in %s after its partial snoop data", label,
                            env.rns[1].line_state(line).name()));
      if (forms[form] == CLEAN_SHARED_PERSIST_SEP) begin
        if (persists != 1 || persist_opcode != PERSIST || persist_source != cfg.hn_node_id ||
            persist_resp_err != poison_err)
          env.error($sformatf("%s: %0d Persist or CompPersist messages from Home, the first %s from node %0d with RespErr %0d, expected one PERSIST with RespErr %0d",
                              label, persists, persist_opcode.name(), persist_source,
                              persist_resp_err, poison_err));
        else env.scoreboard.checks++;
      end

      // Words 1 and 2, which the snoop data covered whole, stay poisoned too
      check_read(label, 4, READ_ONCE, addr, 1, '0, 0);
    end
  endtask

  // RN1 holds a parked poisoned line dirty with all 64 bytes written, and RN2 sends a
  // WriteUnique with a CMO to memory. SnpUnique brings RN1's full line, which ends the
  // poisoned state whether RN2 cancels or sends bytes 16 to 31: the line goes down, the
  // CMO follows alone, and the line reads back with RN2's bytes, if any, over RN1's.
  task automatic poisoned_copy_cancel_snoop_cmo();
    req_opcode_e forms[$] = '{
        WRITE_UNIQUE_FULL_CLEAN_SH,
        WRITE_UNIQUE_PTL_CLEAN_SH,
        WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP
    };
    logic [7:0] modes[$] = '{8'h44, 8'h44, 8'h54};
    bit cancels[$] = '{1, 0, 1};
    req_opcode_e downstream[$] = '{CLEAN_SHARED, CLEAN_SHARED, CLEAN_SHARED_PERSIST_SEP};
    foreach (forms[form]) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      tb_line_t written;
      tb_line_t own;
      tb_line_t expected;
      tb_rn_request done;
      tb_flag cmo_seen;
      tb_flag stop;
      logic [1:0] cmo_resp_err;
      int persists;
      rsp_opcode_e persist_opcode;
      int persist_source;
      logic [1:0] persist_resp_err;
      logic [1:0] poison_err;
      int first_record;
      string label;
      string why;
      addr = set_line(64 + form, 0);
      line = line_of(addr);
      label = $sformatf("%s%s in MODE 0x%02h over RN1's full dirty line",
                        cancels[form] ? "cancelled " : "", forms[form].name(), modes[form]);
      park_poisoned(addr, WRITE_UNIQUE_FULL);
      set_mode_value(8'h40);
      own_dirty(1, addr, label, written);
      set_mode_value(modes[form]);
      set_watchdog();
      poison_err = env.model.mapped(ERR_POISON);

      // Bytes 16 to 31 for the write that is not cancelled
      own = tb_random::line();
      own.valid = '0;
      own.valid[31:16] = '1;
      expected = cancels[form] ? written : merge_line(written, own);
      cmo_seen = new();
      stop = new();
      cmo_resp_err = RESP_ERR_OK;
      persist_source = -1;
      persist_resp_err = RESP_ERR_OK;
      first_record = env.sn.write_records.size();
      trace_sn(addr);
      fork
        watch_cmo_comp(2, cmo_seen, cmo_resp_err);
        watch_persist(2, stop, persists, persist_opcode, persist_source, persist_resp_err);
        begin
          issue_write(2, forms[form], addr, own, cancels[form], done);
          env.drain();
          cmo_seen.value = 1;
          stop.value = 1;
        end
      join
      stop_trace();

      expect_write_then_cmo(label, addr, downstream[form], expected, first_record);
      if (done.resp_err != RESP_ERR_OK)
        env.error($sformatf("%s: Comp RespErr %0d, expected OK", label, done.resp_err));
      else env.scoreboard.checks++;
      if (cmo_resp_err != poison_err)
        env.error($sformatf("%s: CompCMO RespErr %0d, expected %0d", label, cmo_resp_err,
                            poison_err));
      else env.scoreboard.checks++;
      if (op_info(forms[form]).cmo == CMO_PERSIST_SEP) begin
        if (persists != 0 || !done.persist_seen)
          env.error($sformatf("%s: %0d Persist messages from Home, Persist %0sseen, expected the SN's only",
                              label, persists, done.persist_seen ? "" : "not "));
        else env.scoreboard.checks++;
      end
      if (!lines_match(expected, env.sn.read_memory(line), why))
        env.error($sformatf("%s: SN memory: %s", label, why));
      else env.scoreboard.checks++;

      // The clean SLC copy serves the read
      check_read(label, 3, READ_ONCE, addr, 0, expected, 0);
    end
  endtask

  // SLC WAY HELD FROM PASS TO RELEASE

  // A CMO at Home or a CleanUnique hits a dirty line L and waits for a snoop answer
  // held 400 cycles, while 16 full writes to other lines of L's set allocate. L's
  // way is held, so L must not be written to the SN before the request completes.
  task automatic home_cmo_holds_way();
    req_opcode_e flows[$] = '{CLEAN_INVALID, CLEAN_UNIQUE, CLEAN_SHARED};
    foreach (flows[flow]) begin
      logic [ADDR_W-1:0] line;
      tb_line_t data;
      tb_rn_request done;
      tb_line_state state;
      tb_bad_snoop held;
      tb_flag snooped;
      tb_flag cmo_done;
      int evictions;
      int request_cycle;
      string why;
      env.drain();
      set_mode_value(8'(ModeHome));
      env.apb_write(REG_ALLOC, 32'h3F);

      // Sixteen dirty lines, L the first, and RN 0 holding L clean
      line = set_line(10 + flow, 0);
      data = tb_random::line();
      issue(3, WRITE_UNIQUE_FULL, line, data, done);
      for (int way = 1; way < cfg.slc_ways; way++)
        issue(3, WRITE_UNIQUE_FULL, set_line(10 + flow, way), tb_random::line(), done);
      if (flows[flow] == CLEAN_UNIQUE) begin
        issue(0, READ_SHARED, line, '0, done);
        issue(1, READ_SHARED, line, '0, done);
        // The snoop may have left RN 0 in I, and its SF bit with it
        if (env.rns[0].line_state(line_of(line)) == RN_I) issue(0, READ_SHARED, line, '0, done);
      end else issue(0, READ_UNIQUE, line, '0, done);
      env.drain();
      state = env.model.line_state(line_of(line));
      if (state.slc != SLC_ST_DIRTY || state.slc_maybe || !state.presence[0] ||
          (flows[flow] == CLEAN_UNIQUE && env.rns[1].line_state(line_of(line)) != RN_SC)) begin
        env.error($sformatf("%s: set-up left line %h with SLC %s and presence %h",
                            flows[flow].name(), line_of(line), state.slc.name(), state.presence));
        continue;
      end

      // Snoop answer held, then the writes once the snoop is out
      held = new();
      held.delay = 400;
      env.rns[0].bad_snoop[line_of(line)] = held;
      snooped = new();
      cmo_done = new();
      evictions = 0;
      watch_sn(line);
      request_cycle = env.cycle;
      fork
        begin
          issue(1, flows[flow], line, '0, done, CmoQos);
          cmo_done.value = 1;
        end
        begin
          while (!snooped.value && !cmo_done.value) begin
            @(env.vif.mon);
            if (env.vif.mon.txsnp_flit_valid && env.vif.mon.txsnp_flit.line_addr == line_of(line))
              snooped.value = 1;
          end
          fork
            while (!cmo_done.value) begin
              @(env.vif.mon);
              if (env.vif.mon.sn_txreq_flit_valid &&
                  env.vif.mon.sn_txreq_flit.opcode == WRITE_NO_SNP_FULL &&
                  line_of(env.vif.mon.sn_txreq_flit.addr) != line_of(line))
                evictions++;
            end
          join_none
          for (int rn = 2; rn < 6; rn++)
          fork
            automatic int writer = rn;
            for (int index = 0; index < 4; index++)
              base.write_line(writer, WRITE_UNIQUE_FULL,
                              set_line(10 + flow, cfg.slc_ways + 4 * (writer - 2) + index));
          join_none
        end
      join
      stop_watch();
      $display("home_cmo_holds_way: %s of %h issued at cycle %0d, done at cycle %0d, %0d evictions meanwhile",
               flows[flow].name(), line_of(line), request_cycle, env.cycle, evictions);
      if (held.snoop_id < 0) env.error($sformatf("%s: RN 0 was not snooped", flows[flow].name()));
      if (evictions < cfg.slc_ways - 1)
        env.error($sformatf("%s: only %0d evictions while the request waited", flows[flow].name(),
                            evictions));
      if (sn_requests != 0)
        env.error($sformatf("%s: line %h sent to the SN (%s at cycle %0d) before the request completed",
                            flows[flow].name(), line_of(line), first_sn_opcode.name(),
                            first_sn_cycle));
      else env.scoreboard.checks++;
      env.drain();

      // L keeps its data
      issue(6, READ_ONCE, line, '0, done);
      if (!lines_match(data, done.comp_data, why))
        env.error($sformatf("%s: read of line %h after the writes: %s", flows[flow].name(),
                            line_of(line), why));
      else env.scoreboard.checks++;
    end
  endtask

  // MESSAGES NAMING A FREE TRACKER ENTRY

  // CompAck and write data from RN 1 naming free tracker entries, one of which served
  // a read, must be logged PROTOCOL reason 5 with address 0. A CompAck from the wrong
  // RN naming a live entry is reason 4 with its line.
  task automatic free_entry_messages();
    int free_ids[$] = '{0, 3, 63};
    int ack_ids[$];
    int data_ids[$];
    bit used[int];
    tb_rn_request done;
    tb_flag read_seen;
    logic [ADDR_W-1:0] live_addr;
    int served_entry;
    int live_entry;
    read_seen = new();
    fork
      watch_comp_data(1, read_seen, served_entry);
      for (int index = 0; index < 4; index++) issue(1, READ_SHARED, set_line(20, index), '0, done);
    join
    env.drain();
    repeat (50) @(env.vif.cb);
    env.sweep_records();
    env.records.delete();

    // Every entry is free once the slice is idle
    ack_ids.push_back(served_entry);
    foreach (free_ids[index])
    if (free_ids[index] != served_entry && free_ids[index] < cfg.tracker_depth)
      ack_ids.push_back(free_ids[index]);
    data_ids = '{5, cfg.tracker_depth - 2};
    foreach (ack_ids[index]) begin
      send_comp_ack(1, ack_ids[index]);
      repeat (20) @(env.vif.cb);
    end
    foreach (data_ids[index]) begin
      dat_flit_t header;
      dat_flit_t beats[2];
      tb_line_t line;
      line = tb_random::line();
      header = '0;
      header.tgt_id = NODE_ID_W'(cfg.hn_node_id);
      header.src_id = NODE_ID_W'(1);
      header.txn_id = TXN_ID_W'(data_ids[index]);
      header.opcode = NON_COPY_BACK_WR_DATA;
      beats[0] = line_to_beat(header, line, 0);
      beats[1] = line_to_beat(header, line, 1);
      env.mesh.send_dat(beats);
      repeat (20) @(env.vif.cb);
    end
    repeat (50) @(env.vif.cb);
    env.sweep_records();
    foreach (ack_ids[index]) expect_protocol(used, 1, ack_ids[index], 1, 5, '0);
    foreach (data_ids[index]) expect_protocol(used, 1, data_ids[index], 2, 5, '0);

    // A live read whose CompAck is late, and a CompAck for it from RN 2
    live_addr = set_line(20, 8);
    env.rns[0].comp_ack_delay = 300;
    read_seen = new();
    fork
      issue(0, READ_SHARED, live_addr, '0, done);
      begin
        watch_comp_data(0, read_seen, live_entry);
        repeat (20) @(env.vif.cb);
        send_comp_ack(2, live_entry);
      end
    join
    env.rns[0].comp_ack_delay = 0;
    env.drain();
    repeat (50) @(env.vif.cb);
    env.sweep_records();
    expect_protocol(used, 2, live_entry, 1, 4, {line_of(live_addr), 6'b0});

    foreach (env.records[index])
    if (!used.exists(index))
      env.error($sformatf("unexpected %s record, address %h, source %0d, syndrome %h",
                          env.records[index].err_type.name(), env.records[index].addr,
                          env.records[index].source, env.records[index].syndrome));
  endtask

  // DBID of the first CompData to one RN, which names its tracker entry
  task automatic watch_comp_data(int rn, tb_flag seen, output int entry);
    entry = -1;
    while (!seen.value) begin
      @(env.vif.mon);
      if (env.vif.mon.txdat_flit_valid && env.vif.mon.txdat_flit.tgt_id == NODE_ID_W'(rn) &&
          env.vif.mon.txdat_flit.opcode == COMP_DATA) begin
        entry = int'(env.vif.mon.txdat_flit.dbid);
        seen.value = 1;
      end
    end
  endtask

  task automatic send_comp_ack(int rn, int txn_id);
    rsp_flit_t ack;
    ack = '0;
    ack.tgt_id = NODE_ID_W'(cfg.hn_node_id);
    ack.src_id = NODE_ID_W'(rn);
    ack.txn_id = TXN_ID_W'(txn_id);
    ack.opcode = COMP_ACK;
    env.mesh.send_rsp(ack);
  endtask

  // The matching PROTOCOL records, one for a response. Write data may be logged once
  // per beat, so up to two are taken for it.
  function void expect_protocol(ref bit used[int], input int source, int txn_id, int channel,
                                int reason, logic [51:0] addr);
    int found;
    found = 0;
    foreach (env.records[index]) begin
      if (used.exists(index) || env.records[index].err_type != ERR_PROTOCOL) continue;
      if (env.records[index].source != 7'(source)) continue;
      if (env.records[index].syndrome[7:0] != 8'(txn_id)) continue;
      if (env.records[index].syndrome[15:13] != 3'(channel)) continue;
      if (found == (channel == 2 ? 2 : 1)) continue;
      used[index] = 1;
      found++;
      if (env.records[index].syndrome[12:8] != 5'(reason) || env.records[index].addr !== addr)
        env.error($sformatf("PROTOCOL record for TxnID %0d from node %0d on channel %0d: reason %0d, address %h, expected reason %0d, address %h",
                            txn_id, source, channel, env.records[index].syndrome[12:8],
                            env.records[index].addr, reason, addr));
      else env.scoreboard.checks++;
    end
    if (found == 0)
      env.error($sformatf("no PROTOCOL record for TxnID %0d from node %0d on channel %0d", txn_id,
                          source, channel));
  endfunction

  // SN COMP AHEAD OF HOME'S WRITE DATA

  // CMOs to memory over a dirty SLC copy, with the SN answering Home's write with
  // DBIDResp and then Comp before the data arrives. Memory must end with the line.
  task automatic sn_comp_before_data();
    req_opcode_e forms[$] = '{CLEAN_INVALID, CLEAN_SHARED};
    set_mode_value(8'h44);
    foreach (forms[form]) begin
      logic [ADDR_W-1:0] addr;
      tb_line_t data;
      tb_rn_request done;
      string why;
      addr = set_line(30 + form, 0);
      data = tb_random::line();
      issue(1, WRITE_UNIQUE_FULL, addr, data, done);
      env.drain();
      if (env.model.line_state(line_of(addr)).slc != SLC_ST_DIRTY)
        env.error($sformatf("line %h is not dirty in the SLC", line_of(addr)));
      env.sn.early_comp[line_of(addr)] = 1;
      issue(0, forms[form], addr, '0, done);
      env.drain();
      if (env.sn.early_comp.exists(line_of(addr)))
        env.error($sformatf("%s: Home wrote no data of line %h to the SN", forms[form].name(),
                            line_of(addr)));
      if (!lines_match(data, env.sn.read_memory(line_of(addr)), why))
        env.error($sformatf("%s: memory of line %h: %s", forms[form].name(), line_of(addr), why));
      else env.scoreboard.checks++;
      issue(2, READ_ONCE, addr, '0, done);
      if (!lines_match(data, done.comp_data, why))
        env.error($sformatf("%s: read of line %h: %s", forms[form].name(), line_of(addr), why));
      else env.scoreboard.checks++;
    end
  endtask

  // PARTIAL SNOOP DATA AFTER AN ABORTED READ

  // RN1 holds a line UDP with bytes 30 to 41 and the SLC misses, with ALLOC 0x1A. RN2's
  // ReadOnce snoops it, and the SN never answers the ReadNoSnp for the other bytes, so
  // the watchdog aborts the read and RN2 gets CompData poisoned in every word. The
  // snooped bytes still go down as WriteNoSnpPtl with only their enables and no
  // poison, because no byte of the aborted read is in the write.
  task automatic partial_snoop_read_aborted();
    logic [ADDR_W-1:0] addr;
    line_addr_t line;
    tb_line_t old_memory;
    tb_line_t dirty;
    tb_line_t expected;
    tb_rn_request done;
    tb_sn_write_record_t seen[$];
    string why;
    int first;
    addr = set_line(50, 0);
    line = line_of(addr);
    set_mode_value(8'h40);
    base.write_memory_line(3, addr);
    env.apb_write(REG_ALLOC, 32'h1A);
    env.apb_write(REG_WDOG_TICK, 32'd4);
    env.apb_write(REG_WDOG_LIMIT, 32'd40);

    // RN1 in UCE, then a partial store
    issue(1, READ_SHARED, addr, '0, done);
    issue(3, READ_SHARED, addr, '0, done);
    issue(3, CLEAN_UNIQUE, addr, '0, done);
    issue(1, CLEAN_UNIQUE, addr, '0, done);
    env.drain();
    if (env.rns[1].line_state(line) != RN_UCE) begin
      env.error($sformatf("line %h: RN1 holds it in %s, not UCE", line,
                          env.rns[1].line_state(line).name()));
      return;
    end
    dirty = tb_random::line();
    dirty.valid = '0;
    dirty.valid[41:30] = '1;
    env.rns[1].state[line] = RN_UDP;
    env.rns[1].cache[line] = dirty;

    // The read, its memory read left unanswered
    old_memory = env.sn.read_memory(line);
    first = env.sn.write_records.size();
    env.sn.line_fault[line] = SN_FAULT_SILENT;
    issue(2, READ_ONCE, addr, '0, done);
    if (done.comp_data.poison != '1 || done.resp_err != env.model.mapped(ERR_SN_TIMEOUT))
      env.error($sformatf("ReadOnce of line %h after the abort: poison %02h RespErr %0d, expected %02h and %0d",
                          line, done.comp_data.poison, done.resp_err, 8'hFF,
                          env.model.mapped(ERR_SN_TIMEOUT)));
    else env.scoreboard.checks++;
    for (int waited = 0; waited < 1000; waited++) begin
      seen = {};
      for (int index = first; index < env.sn.write_records.size(); index++)
      if (env.sn.write_records[index].line == line) seen.push_back(env.sn.write_records[index]);
      if (seen.size() > 0 && env.sn.waiting_data.size() == 0) break;
      @(env.vif.cb);
    end

    // The snooped bytes alone, unpoisoned
    if (seen.size() != 1)
      env.error($sformatf("ReadOnce of line %h after the abort: %0d SN writes, expected one", line,
                          seen.size()));
    else if (seen[0].opcode != WRITE_NO_SNP_PTL || seen[0].data.valid != dirty.valid ||
             seen[0].data.poison != '0)
      env.error($sformatf("ReadOnce of line %h after the abort: SN %s TxnID %0d with enables %h poison %02h, expected WRITE_NO_SNP_PTL with enables %h and no poison",
                          line, seen[0].opcode.name(), seen[0].sn_txn_id, seen[0].data.valid,
                          seen[0].data.poison, dirty.valid));
    else if (!lines_match(dirty, seen[0].data, why))
      env.error($sformatf("ReadOnce of line %h after the abort: SN write data: %s", line, why));
    else env.scoreboard.checks++;
    env.drain();

    // Memory holds the snooped bytes over its old ones, and one record tells of the abort
    expected = merge_line(old_memory, dirty);
    if (!lines_match(expected, env.sn.read_memory(line), why))
      env.error($sformatf("ReadOnce of line %h after the abort: SN memory: %s", line, why));
    else env.scoreboard.checks++;
    base.expect_records(ERR_SN_TIMEOUT, line, 1);
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  // COMPACK NAMING NO SN REQUEST

  // With the slice idle after a read, CompAcks from RN1 with TxnIDs 100, 133 and 255,
  // which lie in the SN TxnID range but name no live SN request, are logged PROTOCOL
  // reason 5 with address 0 and dropped. Then a CompAck from RN2 with the TxnID of
  // RN0's live direct read, whose CompData the SN holds back, is reason 4 with the
  // read's line, and the read still completes.
  task automatic direct_ack_names_nothing();
    int ack_ids[$] = '{100, 133, 255};
    bit used[int];
    tb_rn_request done;
    logic [ADDR_W-1:0] live_addr;
    line_addr_t live_line;
    int sn_txn_id;
    bit direct;
    string why;

    // Idle after a read
    issue(1, READ_SHARED, set_line(60, 0), '0, done);
    env.drain();
    repeat (50) @(env.vif.cb);
    env.sweep_records();
    env.records.delete();
    foreach (ack_ids[index]) begin
      send_comp_ack(1, ack_ids[index]);
      repeat (20) @(env.vif.cb);
    end
    repeat (50) @(env.vif.cb);
    env.sweep_records();
    foreach (ack_ids[index]) expect_ack_record(used, 1, ack_ids[index], 5, '0);

    // The slice still serves a read
    issue(1, READ_SHARED, set_line(60, 1), '0, done);
    if (!lines_match(env.sn.read_memory(line_of(set_line(60, 1))), done.comp_data, why))
      env.error($sformatf("read after the stray CompAcks: %s", why));
    else env.scoreboard.checks++;

    // A live direct read whose CompData the SN holds, and a CompAck for it from RN2
    env.apb_write(REG_ALLOC, 32'h1A);
    live_addr = set_line(60, 2);
    live_line = line_of(live_addr);
    env.sn.line_fault[live_line] = SN_FAULT_HOLD;
    sn_txn_id = -1;
    direct = 0;
    fork
      issue(0, READ_SHARED, live_addr, '0, done);
      begin
        for (int waited = 0; waited < 2000 && sn_txn_id < 0; waited++) begin
          @(env.vif.mon);
          if (env.vif.mon.sn_txreq_flit_valid && env.vif.mon.sn_txreq_flit.opcode == READ_NO_SNP &&
              line_of(env.vif.mon.sn_txreq_flit.addr) == live_line) begin
            sn_txn_id = int'(env.vif.mon.sn_txreq_flit.txn_id);
            direct = env.vif.mon.sn_txreq_flit.return_nid != NODE_ID_W'(cfg.hn_node_id);
          end
        end
        if (sn_txn_id >= 0) begin
          repeat (20) @(env.vif.cb);
          send_comp_ack(2, sn_txn_id);
        end
      end
    join
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
    if (sn_txn_id < 0 || !direct) begin
      env.error($sformatf("ReadShared of line %h: %s", live_line,
                          sn_txn_id < 0 ? "no SN ReadNoSnp seen" : "the SN ReadNoSnp was not direct"));
      return;
    end
    if (!lines_match(env.sn.read_memory(live_line), done.comp_data, why) ||
        done.resp_err != RESP_ERR_OK)
      env.error($sformatf("direct read of line %h with a stray CompAck: %s, RespErr %0d", live_line,
                          why, done.resp_err));
    else env.scoreboard.checks++;
    env.drain();
    repeat (50) @(env.vif.cb);
    env.sweep_records();
    expect_ack_record(used, 2, sn_txn_id, 4, {live_line, 6'b0});

    foreach (env.records[index])
    if (!used.exists(index))
      env.error($sformatf("unexpected %s record, address %h, source %0d, syndrome %h",
                          env.records[index].err_type.name(), env.records[index].addr,
                          env.records[index].source, env.records[index].syndrome));
  endtask

  // The PROTOCOL record of one CompAck, compared whole: TxnID, reason, channel 1
  function void expect_ack_record(ref bit used[int], input int source, int txn_id, int reason,
                                  logic [51:0] addr);
    logic [15:0] syndrome;
    syndrome = {3'd1, 5'(reason), 8'(txn_id)};
    foreach (env.records[index]) begin
      if (used.exists(index) || env.records[index].err_type != ERR_PROTOCOL) continue;
      if (env.records[index].source != 7'(source) || env.records[index].syndrome[7:0] != 8'(txn_id))
        continue;
      used[index] = 1;
      if (env.records[index].syndrome != syndrome || env.records[index].addr !== addr)
        env.error($sformatf("PROTOCOL record of the CompAck with TxnID %0d from node %0d: syndrome %h, address %h, expected syndrome %h, address %h",
                            txn_id, source, env.records[index].syndrome, env.records[index].addr,
                            syndrome, addr));
      else env.scoreboard.checks++;
      return;
    end
    env.error($sformatf("no PROTOCOL record of the CompAck with TxnID %0d from node %0d", txn_id,
                        source));
  endfunction

  // WRITE WITHOUT A CMO OVER A POISONED SLC COPY

  // WriteNoSnpFull and WriteNoSnpPtl from RN1 over a parked poisoned line, cancelled
  // with WriteDataCancel, then a CleanShared to memory. The cancelled write leaves the
  // copy poisoned, so nothing goes downstream and the CleanShared gets the poison
  // RespErr. In the last round the full write's data comes, which ends the poisoned
  // state, and the CleanShared writes RN1's line down and completes with OK.
  task automatic poisoned_copy_cancelled_full_write();
    req_opcode_e writes[3] = '{WRITE_NO_SNP_FULL, WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL};
    bit cancels[3] = '{1, 1, 0};
    foreach (writes[round]) begin
      logic [ADDR_W-1:0] addr;
      tb_line_t written;
      tb_rn_request done;
      logic [1:0] poison_err;
      int first_record;
      string label;
      string why;
      addr = set_line(70 + round, 0);
      label = $sformatf("%s%s in MODE 0x44 over a poisoned copy", cancels[round] ? "cancelled " : "",
                        writes[round].name());
      park_poisoned(addr);
      set_mode_value(8'h44);
      poison_err = env.model.mapped(ERR_POISON);
      if (poison_err == RESP_ERR_OK) env.error("RESPERR_MAP gives OK for poison");

      // The write, bytes 16 to 31 for the partial form
      written = tb_random::line();
      written.poison = '0;
      if (writes[round] == WRITE_NO_SNP_PTL) begin
        written.valid = '0;
        written.valid[31:16] = '1;
      end
      trace_sn(addr);
      issue_write(1, writes[round], addr, written, cancels[round], done);
      env.drain();
      stop_trace();
      if (traced_opcodes.size() != 0)
        env.error($sformatf("%s: SN requests of the line %s during the write, expected none",
                            label, traced_text()));
      else env.scoreboard.checks++;
      if (done.resp_err != RESP_ERR_OK)
        env.error($sformatf("%s: Comp RespErr %0d, expected OK", label, done.resp_err));
      else env.scoreboard.checks++;

      // CleanShared to memory
      first_record = env.sn.write_records.size();
      trace_sn(addr);
      issue(2, CLEAN_SHARED, addr, '0, done);
      env.drain();
      stop_trace();
      if (cancels[round]) begin
        if (traced_opcodes.size() != 0)
          env.error($sformatf("%s: CleanShared made SN requests of the line %s, expected none",
                              label, traced_text()));
        else env.scoreboard.checks++;
        if (done.resp_err != poison_err)
          env.error($sformatf("%s: CleanShared Comp RespErr %0d, expected %0d", label,
                              done.resp_err, poison_err));
        else env.scoreboard.checks++;
        check_read(label, 3, READ_NO_SNP, addr, 1, '0, 0);
        continue;
      end

      // The copy is no longer poisoned at the CleanShared's pass
      expect_write_then_cmo(label, addr, CLEAN_SHARED, written, first_record);
      if (done.resp_err != RESP_ERR_OK)
        env.error($sformatf("%s: CleanShared Comp RespErr %0d, expected OK", label, done.resp_err));
      else env.scoreboard.checks++;
      if (!lines_match(written, env.sn.read_memory(line_of(addr)), why))
        env.error($sformatf("%s: SN memory: %s", label, why));
      else env.scoreboard.checks++;
      check_read(label, 3, READ_NO_SNP, addr, 0, written, 0);
    end
  endtask

  // CANCELLED WRITE WITH SNOOP DATA OVER A POISONED SLC COPY

  // RN1 holds a parked poisoned line in UDP with bytes 8 to 27 written, or in UD with
  // the whole line written, and RN2 sends a WriteUniqueFull without CMO that it cancels.
  // The SnpUnique data is still kept. Partial data merges into the copy, which stays
  // poisoned, so a CleanShared to memory sends nothing down and gets the poison
  // RespErr. A full line ends the poisoned state, so the CleanShared writes it down.
  task automatic poisoned_copy_cancel_snoop_partial();
    logic [7:0] modes[3] = '{8'h40, 8'h44, 8'h44};
    bit partial[3] = '{1, 1, 0};
    foreach (modes[round]) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      tb_line_t dirty;
      tb_rn_request done;
      logic [1:0] poison_err;
      int first_record;
      string label;
      string why;
      addr = set_line(80 + round, 0);
      line = line_of(addr);
      label = $sformatf("cancelled WRITE_UNIQUE_FULL in MODE 0x%02h over RN1's %s dirty line",
                        modes[round], partial[round] ? "partial" : "full");
      park_poisoned(addr, WRITE_UNIQUE_FULL);
      set_mode_value(8'h40);
      poison_err = env.model.mapped(ERR_POISON);
      if (poison_err == RESP_ERR_OK) env.error("RESPERR_MAP gives OK for poison");

      // RN1 dirty, in UDP from UCE or in UD
      if (partial[round]) begin
        issue(1, READ_SHARED, addr, '0, done);
        issue(2, READ_SHARED, addr, '0, done);
        issue(2, CLEAN_UNIQUE, addr, '0, done);
        issue(1, CLEAN_UNIQUE, addr, '0, done);
        env.drain();
        if (env.rns[1].line_state(line) != RN_UCE) begin
          env.error($sformatf("%s: RN1 holds the line in %s, not UCE", label,
                              env.rns[1].line_state(line).name()));
          continue;
        end
        dirty = tb_random::line();
        dirty.valid = '0;
        dirty.valid[27:8] = '1;
        env.rns[1].state[line] = RN_UDP;
        env.rns[1].cache[line] = dirty;
      end else begin
        own_dirty(1, addr, label, dirty);
      end
      set_mode_value(modes[round]);
      set_watchdog();

      // The cancelled write
      trace_sn(addr);
      issue_write(2, WRITE_UNIQUE_FULL, addr, tb_random::line(), 1, done);
      env.drain();
      stop_trace();
      if (traced_opcodes.size() != 0)
        env.error($sformatf("%s: SN requests of the line %s during the write, expected none",
                            label, traced_text()));
      else env.scoreboard.checks++;
      if (done.resp_err != RESP_ERR_OK)
        env.error($sformatf("%s: Comp RespErr %0d, expected OK", label, done.resp_err));
      else env.scoreboard.checks++;
      if (env.rns[1].line_state(line) != RN_I)
        env.error($sformatf("%s: RN1 holds the line in %s after SnpUnique", label,
                            env.rns[1].line_state(line).name()));

      // CleanShared to memory
      set_mode_value(8'h44);
      first_record = env.sn.write_records.size();
      trace_sn(addr);
      issue(3, CLEAN_SHARED, addr, '0, done);
      env.drain();
      stop_trace();
      if (partial[round]) begin
        if (traced_opcodes.size() != 0)
          env.error($sformatf("%s: CleanShared made SN requests of the line %s, expected none",
                              label, traced_text()));
        else env.scoreboard.checks++;
        if (done.resp_err != poison_err)
          env.error($sformatf("%s: CleanShared Comp RespErr %0d, expected %0d", label,
                              done.resp_err, poison_err));
        else env.scoreboard.checks++;

        // Words 1 and 2, which the snoop data covered whole, stay poisoned too
        check_read(label, 4, READ_ONCE, addr, 1, '0, 0);
        continue;
      end

      // RN1's full line is a dirty copy that is no longer poisoned
      expect_write_then_cmo(label, addr, CLEAN_SHARED, dirty, first_record);
      if (done.resp_err != RESP_ERR_OK)
        env.error($sformatf("%s: CleanShared Comp RespErr %0d, expected OK", label, done.resp_err));
      else env.scoreboard.checks++;
      if (!lines_match(dirty, env.sn.read_memory(line), why))
        env.error($sformatf("%s: SN memory: %s", label, why));
      else env.scoreboard.checks++;
      check_read(label, 4, READ_ONCE, addr, 0, dirty, 0);
    end
  endtask

  // CLEAN SNOOP DATA BESIDE A WRITE WITH A CMO OVER A POISONED SLC COPY

  // RN1 reads a parked poisoned line with ReadShared and keeps it clean in UC. RN2 then
  // sends a WriteUnique with CleanShared to memory, whose SnpUnique RN1 answers with
  // SnpRespData_I. Clean data is not data of the flow. RN2's full line ends the poisoned
  // state and goes down with the CMO after it. RN2's partial write merges into the copy,
  // and a cancelled full write leaves it as it was, so in both the copy stays poisoned
  // and nothing goes down. The CompCMO carries the poison RespErr in every round.
  task automatic poisoned_copy_clean_snoop_cmo();
    req_opcode_e forms[3] = '{
        WRITE_UNIQUE_FULL_CLEAN_SH, WRITE_UNIQUE_PTL_CLEAN_SH, WRITE_UNIQUE_FULL_CLEAN_SH
    };
    bit cancels[3] = '{0, 0, 1};
    foreach (forms[round]) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      tb_line_t own;
      tb_rn_request done;
      tb_bad_snoop answer;
      tb_flag cmo_seen;
      logic [1:0] cmo_resp_err;
      logic [1:0] poison_err;
      bit full;
      int first_record;
      string label;
      string why;
      addr = set_line(83 + round, 0);
      line = line_of(addr);
      full = op_info(forms[round]).full_line && !cancels[round];
      label = $sformatf("%s%s in MODE 0x44 beside clean snoop data", cancels[round] ?
                        "cancelled " : "", forms[round].name());
      park_poisoned(addr, WRITE_UNIQUE_FULL);
      set_mode_value(8'h40);
      poison_err = env.model.mapped(ERR_POISON);
      if (poison_err == RESP_ERR_OK) env.error("RESPERR_MAP gives OK for poison");

      // RN1 reads the poisoned line, in UC because no other RN holds it
      issue(1, READ_SHARED, addr, '0, done);
      if (done.comp_data.poison != '1 || done.resp_err != poison_err ||
          env.rns[1].line_state(line) != RN_UC)
        env.error($sformatf("%s: ReadShared has poison %02h and RespErr %0d and leaves RN1 in %s, expected %02h, %0d and UC",
                            label, done.comp_data.poison, done.resp_err,
                            env.rns[1].line_state(line).name(), 8'hFF, poison_err));
      else env.scoreboard.checks++;
      env.drain();
      set_mode_value(8'h44);
      set_watchdog();

      // RN1 answers the SnpUnique with its clean copy
      answer = new();
      answer.clean_data = 1;
      env.rns[1].bad_snoop[line] = answer;

      // RN2's line, or bytes 16 to 31 of it
      own = tb_random::line();
      own.poison = '0;
      if (!op_info(forms[round]).full_line) begin
        own.valid = '0;
        own.valid[31:16] = '1;
      end
      cmo_seen = new();
      cmo_resp_err = RESP_ERR_OK;
      first_record = env.sn.write_records.size();
      trace_sn(addr);
      fork
        watch_cmo_comp(2, cmo_seen, cmo_resp_err);
        begin
          issue_write(2, forms[round], addr, own, cancels[round], done);
          env.drain();
          cmo_seen.value = 1;
        end
      join
      stop_trace();

      if (answer.snoop_id < 0 || answer.resp != RESP_I)
        env.error($sformatf("%s: RN1 sent no SnpRespData_I", label));
      if (done.resp_err != RESP_ERR_OK)
        env.error($sformatf("%s: Comp RespErr %0d, expected OK", label, done.resp_err));
      else env.scoreboard.checks++;
      if (cmo_resp_err != poison_err)
        env.error($sformatf("%s: CompCMO RespErr %0d, expected %0d", label, cmo_resp_err,
                            poison_err));
      else env.scoreboard.checks++;
      if (!full) begin
        if (traced_opcodes.size() != 0)
          env.error($sformatf("%s: SN requests of the line %s, expected none", label,
                              traced_text()));
        else env.scoreboard.checks++;
        check_read(label, 3, READ_ONCE, addr, 1, '0, 0);
        continue;
      end

      // RN2's line down, then the CMO, and the clean SLC copy serves the read
      expect_write_then_cmo(label, addr, CLEAN_SHARED, own, first_record);
      if (!lines_match(own, env.sn.read_memory(line), why))
        env.error($sformatf("%s: SN memory: %s", label, why));
      else env.scoreboard.checks++;
      check_read(label, 3, READ_ONCE, addr, 0, own, 0);
    end
  endtask

  // PARTIAL WRITE WITH SNOOP DATA OVER A POISONED SLC COPY

  // RN1 holds a parked poisoned line in UD with the whole line written, or in UDP with
  // bytes 8 to 27 written, and RN2 sends a WriteUniquePtl of bytes 16 to 31 without CMO.
  // The write is placed with the SnpUnique data under it. RN1's full line with RN2's
  // bytes over it, or RN1's full line alone when RN2 cancels, ends the poisoned state,
  // so the read returns it and a CleanShared to memory writes it down. Bytes 8 to 31
  // leave the copy poisoned, so the read returns every word poisoned and the
  // CleanShared sends nothing down and gets the poison RespErr.
  task automatic poisoned_copy_partial_write_snoop();
    bit partial[3] = '{0, 1, 0};
    bit cancels[3] = '{0, 0, 1};
    foreach (partial[round]) begin
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      tb_line_t dirty;
      tb_line_t own;
      tb_line_t expected;
      tb_rn_request done;
      logic [1:0] poison_err;
      bit poisoned;
      int first_record;
      string label;
      string why;
      addr = set_line(86 + round, 0);
      line = line_of(addr);
      poisoned = partial[round];
      label = $sformatf("%sWRITE_UNIQUE_PTL over RN1's %s dirty line",
                        cancels[round] ? "cancelled " : "", partial[round] ? "partial" : "full");
      park_poisoned(addr, WRITE_UNIQUE_FULL);
      set_mode_value(8'h40);
      poison_err = env.model.mapped(ERR_POISON);
      if (poison_err == RESP_ERR_OK) env.error("RESPERR_MAP gives OK for poison");

      // RN1 dirty, in UDP from UCE or in UD
      if (partial[round]) begin
        issue(1, READ_SHARED, addr, '0, done);
        issue(2, READ_SHARED, addr, '0, done);
        issue(2, CLEAN_UNIQUE, addr, '0, done);
        issue(1, CLEAN_UNIQUE, addr, '0, done);
        env.drain();
        if (env.rns[1].line_state(line) != RN_UCE) begin
          env.error($sformatf("%s: RN1 holds the line in %s, not UCE", label,
                              env.rns[1].line_state(line).name()));
          continue;
        end
        dirty = tb_random::line();
        dirty.valid = '0;
        dirty.valid[27:8] = '1;
        env.rns[1].state[line] = RN_UDP;
        env.rns[1].cache[line] = dirty;
      end else begin
        own_dirty(1, addr, label, dirty);
      end
      set_watchdog();

      // RN2's bytes 16 to 31
      own = tb_random::line();
      own.poison = '0;
      own.valid = '0;
      own.valid[31:16] = '1;
      expected = cancels[round] ? dirty : merge_line(dirty, own);
      trace_sn(addr);
      issue_write(2, WRITE_UNIQUE_PTL, addr, own, cancels[round], done);
      env.drain();
      stop_trace();
      if (traced_opcodes.size() != 0)
        env.error($sformatf("%s: SN requests of the line %s during the write, expected none",
                            label, traced_text()));
      else env.scoreboard.checks++;
      if (done.resp_err != RESP_ERR_OK)
        env.error($sformatf("%s: Comp RespErr %0d, expected OK", label, done.resp_err));
      else env.scoreboard.checks++;
      if (env.rns[1].line_state(line) != RN_I)
        env.error($sformatf("%s: RN1 holds the line in %s after SnpUnique", label,
                            env.rns[1].line_state(line).name()));

      // The SLC copy serves the read either way
      check_read(label, 3, READ_ONCE, addr, poisoned, expected, 0);

      // CleanShared to memory
      set_mode_value(8'h44);
      first_record = env.sn.write_records.size();
      trace_sn(addr);
      issue(4, CLEAN_SHARED, addr, '0, done);
      env.drain();
      stop_trace();
      if (poisoned) begin
        if (traced_opcodes.size() != 0)
          env.error($sformatf("%s: CleanShared made SN requests of the line %s, expected none",
                              label, traced_text()));
        else env.scoreboard.checks++;
        if (done.resp_err != poison_err)
          env.error($sformatf("%s: CleanShared Comp RespErr %0d, expected %0d", label,
                              done.resp_err, poison_err));
        else env.scoreboard.checks++;
        continue;
      end
      expect_write_then_cmo(label, addr, CLEAN_SHARED, expected, first_record);
      if (done.resp_err != RESP_ERR_OK)
        env.error($sformatf("%s: CleanShared Comp RespErr %0d, expected OK", label, done.resp_err));
      else env.scoreboard.checks++;
      if (!lines_match(expected, env.sn.read_memory(line), why))
        env.error($sformatf("%s: SN memory: %s", label, why));
      else env.scoreboard.checks++;
    end
  endtask
endclass
