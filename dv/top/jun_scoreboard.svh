// SCOREBOARD

class jun_scoreboard;
  jun_ref_model  model;
  jun_rn_model   rns                                               [$];
  jun_sn_model   sn;
  jun_mesh_model mesh;
  tb_sf_backdoor sf_backdoor;
  tb_ram_flipper flipper;  // sets it flipped are left out of the quiet-line check
  bit            netlist;  // no SF rows to read, so the SF invariants are left out
  int            errors;
  int            checks;
  int            completions;  // Comp, CompDBIDResp and CompData messages seen
  int            sf_checks;
  int            opcodes_seen   [int];  // requests on RXREQ by opcode

  // beats waiting for their partner
  tb_line_t      rxdat_lines[int];
  dat_flit_t     rxdat_first[int];
  int            rxdat_cancel[int];
  int            rxdat_beats[int];
  dat_flit_t     txdat_first;
  bit            txdat_open;
  tb_line_t      txdat_line;
  dat_flit_t     sn_txdat_first;
  bit            sn_txdat_open;
  tb_line_t      sn_txdat_line;
  tb_line_t      sn_rxdat_lines[int];
  int            sn_rxdat_beats[int];

  // lines with nothing live, checked against the SF while traffic runs
  localparam int SettleCycles = 32;
  localparam int VictimBound = 8192;
  int            cycle;
  int            quiet_from[line_addr_t];  // cycle a busy line turns quiet
  int            untracked_since[line_addr_t];
  int            quiet_checks;
  int            quiet_skips;

  function new(jun_ref_model model);
    this.model = model;
  endfunction

  function void error(string text);
    errors++;
    $error("scoreboard: %s", text);
  endfunction

  function void reset();
    rxdat_lines.delete();
    rxdat_first.delete();
    rxdat_cancel.delete();
    rxdat_beats.delete();
    txdat_open = 0;
    sn_txdat_open = 0;
    sn_rxdat_lines.delete();
    sn_rxdat_beats.delete();
    quiet_from.delete();
    untracked_since.delete();
    completions = 0;
  endfunction

  // MONITOR INPUTS

  function void rxreq(req_flit_t flit);
    opcodes_seen[int'(flit.opcode)]++;
    model.observe_request(flit);
  endfunction

  function void rxrsp(rsp_flit_t flit);
    model.observe_rxrsp(flit);
  endfunction

  // RN beats may interleave, so they are joined by source and TxnID
  function void rxdat(dat_flit_t flit);
    int key;
    tb_data_msg_t message;
    key = flit.src_id * 256 + flit.txn_id;
    if (!rxdat_beats.exists(key)) begin
      rxdat_beats[key]  = 0;
      rxdat_cancel[key] = 0;
      rxdat_lines[key]  = '0;
      rxdat_first[key]  = flit;
    end
    rxdat_lines[key] = beat_to_line(flit, rxdat_lines[key]);
    rxdat_lines[key].poison[flit.beat*WORDS_PER_BEAT+:WORDS_PER_BEAT] |= beat_poison(flit);
    rxdat_cancel[key] += flit.opcode == WRITE_DATA_CANCEL;
    rxdat_beats[key]++;
    if (rxdat_beats[key] < 2) return;
    message.header = rxdat_first[key];
    message.header.data = '0;
    message.line = rxdat_lines[key];
    message.beats_disagree = rxdat_cancel[key] == 1;
    message.tags[rxdat_first[key].beat] = beat_tags(rxdat_first[key]);
    message.tags[flit.beat] = beat_tags(flit);
    if (rxdat_first[key].beat == flit.beat) error($sformatf("RXDAT beat %0d twice", flit.beat));
    rxdat_beats.delete(key);
    model.observe_rxdat(message);
  endfunction

  // Words of an RN beat that Home must treat as poisoned: those with an enabled byte
  // for RespErr DERR or NDERR, and those with a bad enabled byte while parity poisons
  function logic [WORDS_PER_BEAT-1:0] beat_poison(dat_flit_t flit);
    logic [WORDS_PER_BEAT-1:0] words;
    words = model.regs.poison_policy[0] ? parity_fault_words(flit) : '0;
    if (flit.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR})
      for (int word = 0; word < WORDS_PER_BEAT; word++)
      if (flit.byte_enable[8*word+:8] != '0) words[word] = 1'b1;
    return words;
  endfunction

  function void txrsp(rsp_flit_t flit);
    bit dataless;
    int key;
    key = model.requester_key(flit.tgt_id, flit.txn_id);
    dataless = model.by_requester.exists(key) &&
        model.by_requester[key].info.flow == FLOW_DATALESS;
    if (flit.opcode inside {PERSIST, COMP_PERSIST}) check_persisted(flit);
    if (flit.opcode == COMP_CMO || (flit.opcode == COMP && dataless)) check_cmo_persisted(flit);
    void'(model.observe_txrsp(flit));
    checks++;
    // CompPersist stands for Comp only on a dataless persist CMO
    if (flit.opcode inside {COMP, COMP_DBID_RESP} || (flit.opcode == COMP_PERSIST && dataless))
      count_completion(flit.tgt_id, flit.txn_id);
  endfunction

  // Home's own beats leave in order, beat 0 first, with nothing between
  function void txdat(dat_flit_t flit);
    tb_data_msg_t message;
    if (!txdat_open) begin
      if (flit.beat != 0) error("TXDAT message starts with beat 1");
      txdat_first = flit;
      txdat_line  = beat_to_line(flit, '0);
      txdat_open  = 1;
      return;
    end
    if (flit.beat != 1 || flit.txn_id != txdat_first.txn_id || flit.tgt_id != txdat_first.tgt_id)
      error("TXDAT beats of two messages mixed");
    txdat_open = 0;
    message.header = txdat_first;
    message.line = beat_to_line(flit, txdat_line);
    message.tags = {beat_tags(flit), beat_tags(txdat_first)};
    if (flit.resp_err != txdat_first.resp_err || flit.resp != txdat_first.resp)
      error("TXDAT beats disagree on Resp or RespErr");
    void'(model.observe_txdat(message));
    count_completion(flit.tgt_id, flit.txn_id);
  endfunction

  function void txsnp(snp_flit_t flit);
    void'(model.observe_txsnp(flit));
    untracked_since.delete(flit.line_addr);
  endfunction

  function void sn_txreq(req_flit_t flit);
    void'(model.observe_sn_txreq(flit));
  endfunction

  function void sn_txdat(dat_flit_t flit);
    tb_data_msg_t message;
    if (!sn_txdat_open) begin
      if (flit.beat != 0) error("SN TXDAT message starts with beat 1");
      sn_txdat_first = flit;
      sn_txdat_line  = beat_to_line(flit, '0);
      sn_txdat_open  = 1;
      if (flit.parity != byte_parity(flit.data)) error("SN TXDAT parity not regenerated");
      return;
    end
    if (flit.beat != 1 || flit.txn_id != sn_txdat_first.txn_id)
      error("SN TXDAT beats of two messages mixed");
    if (flit.parity != byte_parity(flit.data)) error("SN TXDAT parity not regenerated");
    sn_txdat_open  = 0;
    message.header = sn_txdat_first;
    message.line   = beat_to_line(flit, sn_txdat_line);
    message.tags   = {beat_tags(flit), beat_tags(sn_txdat_first)};
    void'(model.observe_sn_txdat(message));
  endfunction

  function void sn_rxrsp(rsp_flit_t flit);
    model.observe_sn_rxrsp(flit);
  endfunction

  function void sn_rxdat(dat_flit_t flit);
    tb_data_msg_t message;
    int key;
    key = flit.txn_id;
    if (!sn_rxdat_beats.exists(key)) begin
      sn_rxdat_beats[key] = 0;
      sn_rxdat_lines[key] = '0;
    end
    sn_rxdat_lines[key] = beat_to_line(flit, sn_rxdat_lines[key]);
    if (model.regs.poison_policy[0])
      sn_rxdat_lines[key].poison[flit.beat*WORDS_PER_BEAT+:WORDS_PER_BEAT] |= parity_fault_words(
          flit
      );
    sn_rxdat_beats[key]++;
    if (sn_rxdat_beats[key] < 2) return;
    message.header = flit;
    message.line   = sn_rxdat_lines[key];
    sn_rxdat_beats.delete(key);
    model.observe_sn_rxdat(message);
  endfunction

  function void direct_comp_data(int rn, tb_data_msg_t message);
    count_completion(rn, message.header.txn_id);
    model.observe_direct_comp_data(rn, message);
  endfunction

  function void sn_silent(int sn_txn_id, bit dbid_notice_sent);
    model.sn_went_silent(sn_txn_id, dbid_notice_sent);
  endfunction

  // INVARIANTS

  // Comp, CompDBIDResp or CompData, one per accepted request. The model checks each
  // transaction at its release, and the totals are compared at the end.
  function void count_completion(int rn, int txn_id);
    completions++;
  endfunction

  function void check_completion_total();
    if (completions != model.accepted_count)
      error($sformatf("%0d completions for %0d accepted requests", completions,
                      model.accepted_count));
    checks++;
  endfunction

  // Persist may go only once the line's data sits at the point of persistence
  function void check_persisted(rsp_flit_t flit);
    tb_txn txn;
    line_addr_t line;
    string why;
    int key;
    key = model.requester_key(flit.tgt_id, flit.txn_id);
    txn = model.by_requester.exists(key) ? model.by_requester[key] : null;
    if (txn == null) return;

    // A Persist with DERR or NDERR reports that the line was not persisted (an aborted
    // wait on the SN, say), and the model checks its RespErr
    if (flit.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR}) return;
    line = txn.line;
    if (!sn.persisted.exists(line)) begin
      error($sformatf("%s: Persist before the SN persisted the line", txn.describe()));
      return;
    end
    if (!lines_match(sn.read_memory(line), sn.persisted[line], why))
      error($sformatf(
            "%s: Persist ahead of data at the point of persistence: %s", txn.describe(), why));
    // The persisted line must hold every write the model had ordered before the CMO
    begin
      tb_line_t expected;
      if (model.lines.exists(line) && !model.lines[line].memory_unknown) begin
        expected = model.lines[line].memory;
        if (!lines_match(expected, sn.persisted[line], why))
          error($sformatf("%s: persisted line is not the latest data: %s", txn.describe(), why));
      end
    end
    checks++;
  endfunction

  // CompCMO of a CMO that reaches memory, and the Comp of such a dataless CMO, go only
  // once memory holds every write the slice has had answered for the line
  function void check_cmo_persisted(rsp_flit_t flit);
    tb_txn txn;
    tb_line_t expected;
    int key;
    string why;
    key = model.requester_key(flit.tgt_id, flit.txn_id);
    txn = model.by_requester.exists(key) ? model.by_requester[key] : null;
    if (txn == null || !txn.passed || !txn.cmo_to_memory || txn.slc_poisoned_at_pass) return;
    if (txn.sn_err != RESP_ERR_OK || !model.expected_memory(txn.line, expected)) return;
    if (!lines_match(expected, sn.read_memory(txn.line), why))
      error($sformatf("%s: %s ahead of the data at memory: %s", txn.describe(),
                      flit.opcode.name(), why));

    // CleanSharedPersist has no Persist, so its Comp says the line is persisted
    if (txn.req.opcode == CLEAN_SHARED_PERSIST && flit.opcode == COMP) begin
      if (!sn.persisted.exists(txn.line))
        error($sformatf("%s: Comp before the SN persisted the line", txn.describe()));
      else if (!lines_match(expected, sn.persisted[txn.line], why))
        error($sformatf("%s: Comp ahead of the data at the point of persistence: %s",
                        txn.describe(), why));
    end
    checks++;
  endfunction

  // At most one unique owner, and the SF names it
  function void check_ownership();
    int owners [line_addr_t];
    int holders[line_addr_t];
    foreach (rns[rn])
    foreach (rns[rn].state[line]) begin
      rn_state_e current;
      current = rns[rn].state[line];
      if (current == RN_I) continue;
      holders[line]++;
      if (current inside {RN_UC, RN_UCE, RN_UD, RN_UDP}) owners[line]++;
      if (sf_backdoor != null) check_sf_entry(rn, line, current);
    end
    foreach (owners[line]) begin
      if (owners[line] > 1) error($sformatf("line %h has %0d unique owners", line, owners[line]));
      if (owners[line] == 1 && holders[line] > 1)
        error($sformatf("line %h has a unique owner and other holders", line));
    end
    checks++;
  endfunction

  function void check_sf_entry(int rn, line_addr_t line, rn_state_e current);
    logic [RN_MAX-1:0] presence;
    bit owner_valid;
    int owner;
    // A flipped row does not read true, and an idle slice may not have read it yet
    if (flipper != null && flipper.sf_sets_flipped.exists(model.sf_set_of(line))) return;
    sf_checks++;
    if (!sf_backdoor.read_line(line, presence, owner_valid, owner)) begin
      // A set that lost a way is imprecise, so a holder may be untracked there
      if (model.imprecise_set.exists(model.sf_set_of(line))) return;
      error($sformatf("RN%0d holds line %h in %s, which the SF does not track", rn, line,
                      current.name()));
      return;
    end
    if (!presence[rn])
      error($sformatf("RN%0d holds line %h in %s without its presence bit", rn, line,
                      current.name()));
    if (current inside {RN_UC, RN_UCE, RN_UD, RN_UDP} && !(owner_valid && owner == rn))
      error($sformatf("RN%0d owns line %h in %s, the SF names %s", rn, line, current.name(),
                      owner_valid ? $sformatf("RN%0d", owner) : "no owner"));
    if (owner_valid && (presence & ~(RN_MAX'(1) << owner)) != '0)
      error($sformatf("SF names RN%0d owner of line %h with presence %h", owner, line, presence));
    checks++;
  endfunction

  // Run while nothing is in flight, so the SF rows and the RN states have settled. A
  // back-invalidation keeps an RN's copy past its SF entry, so none may be open.
  function void idle_check();
    if (model.victim_snoops.size() == 0) check_ownership();
  endfunction

  // QUIET LINES

  // Called every cycle out of reset. A line is busy while a transaction, an RN request,
  // a back-invalidation or a snoop of it is live, and for SettleCycles after, because the
  // SF row can be written a few cycles after the model releases a transaction. Each line
  // is checked when it turns quiet, and every quiet line held by an RN once in 1,024 cycles.
  function void watch_lines(int now);
    line_addr_t due[$];
    cycle = now;
    foreach (model.live[index]) quiet_from[model.live[index].line] = now + SettleCycles;
    foreach (model.unresolved[index]) quiet_from[model.unresolved[index].line] = now + SettleCycles;
    foreach (model.victim_snoops[id]) quiet_from[model.victim_snoops[id].line] = now + SettleCycles;
    foreach (rns[rn])
    foreach (rns[rn].outstanding[txn])
    quiet_from[line_of(rns[rn].outstanding[txn].flit.addr)] = now + SettleCycles;

    foreach (quiet_from[line]) if (quiet_from[line] <= now) due.push_back(line);
    foreach (due[index]) begin
      quiet_from.delete(due[index]);
      check_quiet_line(due[index]);
    end

    if (now % 1024 != 0) return;
    foreach (rns[rn])
    foreach (rns[rn].state[line])
    if (rns[rn].state[line] != RN_I && !quiet_from.exists(line)) check_quiet_line(line);
  endfunction

  // At most one unique owner, and a holder has its presence bit and, when unique, the
  // owner field. A line the SF does not hold may sit in the victim buffer until its
  // back-invalidation goes out, so it fails only when that has not happened in VictimBound.
  function void check_quiet_line(line_addr_t line);
    logic [RN_MAX-1:0] presence;
    bit owner_valid;
    int owner;
    int owners;
    int holders;
    int sf_set;
    bit tracked;
    sf_set = model.sf_set_of(line);
    if (sf_backdoor == null || model.imprecise_set.exists(sf_set) ||
        (flipper != null && flipper.sf_sets_flipped.exists(sf_set))) begin
      quiet_skips++;
      return;
    end
    tracked = sf_backdoor.read_line(line, presence, owner_valid, owner);
    if (tracked) untracked_since.delete(line);
    owners  = 0;
    holders = 0;
    foreach (rns[rn]) begin
      rn_state_e current;
      current = rns[rn].line_state(line);
      if (current == RN_I) continue;
      holders++;
      if (current inside {RN_UC, RN_UCE, RN_UD, RN_UDP}) owners++;
      if (!tracked) continue;
      if (!presence[rn])
        error($sformatf("quiet line %h: RN%0d holds it in %s without its presence bit", line, rn,
                        current.name()));
      if (current inside {RN_UC, RN_UCE, RN_UD, RN_UDP} && !(owner_valid && owner == rn))
        error($sformatf("quiet line %h: RN%0d owns it in %s, the SF names %s", line, rn,
                        current.name(), owner_valid ? $sformatf("RN%0d", owner) : "no owner"));
    end
    if (owners > 1) error($sformatf("quiet line %h has %0d unique owners", line, owners));
    if (owners == 1 && holders > 1)
      error($sformatf("quiet line %h has a unique owner and %0d other holders", line, holders - 1));
    if (tracked && owner_valid && (presence & ~(RN_MAX'(1) << owner)) != '0)
      error($sformatf("quiet line %h: SF names RN%0d owner with presence %h", line, owner, presence));
    if (!tracked && holders > 0) begin
      if (!untracked_since.exists(line)) untracked_since[line] = cycle;
      else if (cycle - untracked_since[line] > VictimBound)
        error($sformatf("quiet line %h: held by %0d RNs, untracked by the SF for %0d cycles", line,
                        holders, cycle - untracked_since[line]));
    end
    quiet_checks++;
    checks++;
  endfunction

  // END OF TEST

  function void final_check();
    model.final_check();
    check_ownership();
    check_completion_total();
    if (netlist) $display("scoreboard: SF invariants left out, a netlist keeps no SF rows to read");
    else if (sf_backdoor == null) error("no SF backdoor, so the SF invariants could not run");
    $display("scoreboard: %0d SF entries checked, %0d completions for %0d accepted requests",
             sf_checks, completions, model.accepted_count);
    $display("scoreboard: %0d quiet-line checks, %0d skipped in imprecise or flipped SF sets",
             quiet_checks, quiet_skips);
    foreach (model.lines[line]) begin
      tb_line_t expected;
      string why;
      if (!model.expected_memory(line, expected)) continue;
      if (!lines_match(expected, sn.read_memory(line), why))
        error($sformatf("memory line %h: %s", line, why));
      checks++;
    end
  endfunction

  function int total_errors();
    int total;
    total = errors + model.errors + sn.errors + mesh.errors;
    foreach (rns[rn]) total += rns[rn].errors;
    return total;
  endfunction

  function int total_checks();
    return checks + model.checks;
  endfunction
endclass
