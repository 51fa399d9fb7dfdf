// ENVIRONMENT AND TESTS

typedef class jun_coherence_tests;
typedef class jun_pressure_tests;

class jun_env;
  virtual jun_hn_if vif;
  jun_cfg_t cfg;
  tb_settings settings;
  jun_ref_model model;
  jun_mesh_model mesh;
  jun_rn_model rns[$];
  jun_sn_model sn;
  jun_scoreboard scoreboard;
  int cycle;
  int last_progress;
  bit failed;
  string not_runnable;  // reason a test cannot run on this build
  jun_coverage coverage;
  tb_ram_backdoor ram_backdoor;  // null until jun_hn exposes its RAMs
  bit apb_busy;  // one APB access at a time between threads
  realtime apb_idle_time = -1;  // when the last access set the bus idle
  std::process apb_idle_owner;  // and the thread that did
  bit traffic_hold;  // random threads wait while a register changes
  int traffic_active;
  tb_err_record_t records[$];  // records read and freed by the poller
  bit polling;

  function new(virtual jun_hn_if vif, jun_cfg_t cfg, tb_settings settings);
    this.vif = vif;
    this.cfg = cfg;
    this.settings = settings;
    model = new(cfg);
    mesh = new(vif, settings, cfg);
    sn = new(vif, cfg, settings, mesh);
    coverage = new();
    model.coverage = coverage;
    scoreboard = new(model);
    scoreboard.sn = sn;
    scoreboard.mesh = mesh;
    sn.scoreboard = scoreboard;
    mesh.sn = sn;
    for (int rn = 0; rn < cfg.rn_count; rn++) begin
      jun_rn_model node;
      node = new(rn, cfg, settings, mesh, vif);
      rns.push_back(node);
      mesh.rns.push_back(node);
      scoreboard.rns.push_back(node);
    end
  endfunction

  // MONITOR

  task automatic monitor();
    bit trace;
    int idle_cycles;
    line_addr_t watched;
    bit watching;
    string watched_state;
    trace = $test$plusargs("trace");
    watching = $value$plusargs("watch_line=%h", watched);
    forever begin
      @(vif.mon);
      cycle++;
      if (!vif.mon.rst_n) continue;
      idle_cycles = busy() ? 0 : idle_cycles + 1;
      if (idle_cycles == 64) scoreboard.idle_check();
      scoreboard.watch_lines(cycle);
      if (trace) trace_flits();
      if (vif.mon.rxreq_flit_valid) scoreboard.rxreq(vif.mon.rxreq_flit);
      if (vif.mon.rxrsp_flit_valid) scoreboard.rxrsp(vif.mon.rxrsp_flit);
      if (vif.mon.rxdat_flit_valid) scoreboard.rxdat(vif.mon.rxdat_flit);
      if (vif.mon.sn_rxrsp_flit_valid) scoreboard.sn_rxrsp(vif.mon.sn_rxrsp_flit);
      if (vif.mon.sn_rxdat_flit_valid) scoreboard.sn_rxdat(vif.mon.sn_rxdat_flit);
      if (vif.mon.txsnp_flit_valid) scoreboard.txsnp(vif.mon.txsnp_flit);
      if (vif.mon.sn_txreq_flit_valid) scoreboard.sn_txreq(vif.mon.sn_txreq_flit);
      if (vif.mon.sn_txdat_flit_valid) scoreboard.sn_txdat(vif.mon.sn_txdat_flit);
      if (vif.mon.txrsp_flit_valid) scoreboard.txrsp(vif.mon.txrsp_flit);
      if (vif.mon.txdat_flit_valid) scoreboard.txdat(vif.mon.txdat_flit);
      if (vif.mon.txrsp_flit_valid || vif.mon.txdat_flit_valid || vif.mon.txsnp_flit_valid ||
          vif.mon.sn_txreq_flit_valid || vif.mon.sn_txdat_flit_valid)
        last_progress = cycle;
      if (watching && model.line_summary(watched) != watched_state) begin
        watched_state = model.line_summary(watched);
        $display("%0d MODEL  %s", cycle, watched_state);
      end
    end
  endtask

  // One line per flit, for debugging with +trace
  function void trace_flits();
    if (vif.mon.rxreq_flit_valid)
      $display(
          "%0d RXREQ  %s src %0d txn %0d addr %h ar %0d qos %0d order %0d",
          cycle,
          vif.mon.rxreq_flit.opcode.name(),
          vif.mon.rxreq_flit.src_id,
          vif.mon.rxreq_flit.txn_id,
          vif.mon.rxreq_flit.addr,
          vif.mon.rxreq_flit.allow_retry,
          vif.mon.rxreq_flit.qos,
          vif.mon.rxreq_flit.order
      );
    if (vif.mon.rxrsp_flit_valid)
      $display(
          "%0d RXRSP  %s src %0d txn %0d resp %0d",
          cycle,
          vif.mon.rxrsp_flit.opcode.name(),
          vif.mon.rxrsp_flit.src_id,
          vif.mon.rxrsp_flit.txn_id,
          vif.mon.rxrsp_flit.resp
      );
    if (vif.mon.rxdat_flit_valid)
      $display(
          "%0d RXDAT  %s src %0d txn %0d resp %0d beat %0d be %h err %0d",
          cycle,
          vif.mon.rxdat_flit.opcode.name(),
          vif.mon.rxdat_flit.src_id,
          vif.mon.rxdat_flit.txn_id,
          vif.mon.rxdat_flit.resp,
          vif.mon.rxdat_flit.beat,
          vif.mon.rxdat_flit.byte_enable,
          vif.mon.rxdat_flit.resp_err
      );
    if (vif.mon.txrsp_flit_valid)
      $display(
          "%0d TXRSP  %s tgt %0d txn %0d resp %0d dbid %0d err %0d",
          cycle,
          vif.mon.txrsp_flit.opcode.name(),
          vif.mon.txrsp_flit.tgt_id,
          vif.mon.txrsp_flit.txn_id,
          vif.mon.txrsp_flit.resp,
          vif.mon.txrsp_flit.dbid,
          vif.mon.txrsp_flit.resp_err
      );
    if (vif.mon.txdat_flit_valid)
      $display(
          "%0d TXDAT  %s tgt %0d txn %0d resp %0d dbid %0d beat %0d err %0d poison %h",
          cycle,
          vif.mon.txdat_flit.opcode.name(),
          vif.mon.txdat_flit.tgt_id,
          vif.mon.txdat_flit.txn_id,
          vif.mon.txdat_flit.resp,
          vif.mon.txdat_flit.dbid,
          vif.mon.txdat_flit.beat,
          vif.mon.txdat_flit.resp_err,
          vif.mon.txdat_flit.poison
      );
    if (vif.mon.txsnp_flit_valid)
      $display(
          "%0d TXSNP  %s mask %h txn %0d line %h ret %0d",
          cycle,
          vif.mon.txsnp_flit.opcode.name(),
          vif.mon.txsnp_flit.tgt_mask,
          vif.mon.txsnp_flit.txn_id,
          vif.mon.txsnp_flit.line_addr,
          vif.mon.txsnp_flit.ret_to_src
      );
    if (vif.mon.sn_txreq_flit_valid)
      $display(
          "%0d SNREQ  %s txn %0d addr %h ret %0d/%0d dwt %0d qos %0d",
          cycle,
          vif.mon.sn_txreq_flit.opcode.name(),
          vif.mon.sn_txreq_flit.txn_id,
          vif.mon.sn_txreq_flit.addr,
          vif.mon.sn_txreq_flit.return_nid,
          vif.mon.sn_txreq_flit.return_txn_id,
          vif.mon.sn_txreq_flit.do_dwt,
          vif.mon.sn_txreq_flit.qos
      );
    if (vif.mon.sn_txdat_flit_valid)
      $display(
          "%0d SNTXD  %s txn %0d beat %0d be %h",
          cycle,
          vif.mon.sn_txdat_flit.opcode.name(),
          vif.mon.sn_txdat_flit.txn_id,
          vif.mon.sn_txdat_flit.beat,
          vif.mon.sn_txdat_flit.byte_enable
      );
    if (vif.mon.sn_rxrsp_flit_valid)
      $display(
          "%0d SNRSP  %s txn %0d resp %0d dbid %0d err %0d",
          cycle,
          vif.mon.sn_rxrsp_flit.opcode.name(),
          vif.mon.sn_rxrsp_flit.txn_id,
          vif.mon.sn_rxrsp_flit.resp,
          vif.mon.sn_rxrsp_flit.dbid,
          vif.mon.sn_rxrsp_flit.resp_err
      );
    if (vif.mon.sn_rxdat_flit_valid)
      $display(
          "%0d SNRXD  %s txn %0d beat %0d err %0d",
          cycle,
          vif.mon.sn_rxdat_flit.opcode.name(),
          vif.mon.sn_rxdat_flit.txn_id,
          vif.mon.sn_rxdat_flit.beat,
          vif.mon.sn_rxdat_flit.resp_err
      );
  endfunction

  task automatic start();
    fork
      monitor();
      mesh.drive_rx();
      mesh.serve_tx();
      sn.run();
    join_none
  endtask

  // RESET AND REGISTERS

  // Assertion is asynchronous and release goes through the clocking block. The
  // first call comes at time 0, so rst_n is never unknown at a clock edge.
  task automatic reset(int cycles = 8);
    // A simulator may start rst_n at 0, which gives the output flops no falling
    // edge, so the first call raises it briefly before the first clock edge.
    if ($time == 0) begin
      vif.rst_n = 1'b1;
      #1;
    end
    vif.rst_n <= 1'b0;
    vif.cb.rst_n <= 1'b0;
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= 1'b0;
    vif.cb.paddr <= '0;
    vif.cb.pwdata <= '0;
    vif.cb.pprot <= '0;
    repeat (cycles) @(vif.cb);
    mesh.reset();
    sn.reset();
    scoreboard.reset();
    foreach (rns[rn]) rns[rn].reset();
    begin
      bit open_lines[line_addr_t];
      model.in_flight_lines(open_lines);
      model = new(cfg);
      model.coverage = coverage;
      scoreboard.model = model;

      // Lines written before the reset keep what the SN holds, and lines whose
      // writes were in flight are not compared
      foreach (sn.memory[line]) model.preload_memory(line, sn.memory[line]);
      foreach (open_lines[line]) model.mark_memory_unknown(line);
    end
    vif.cb.rst_n <= 1'b1;
  endtask

  // A thread takes the bus a clock after another thread set it idle. Verilator can apply the
  // clocking drives of two threads in one time step out of order, which left penable without psel.
  task automatic apb_acquire();
    while (apb_busy || (apb_idle_time == $realtime && apb_idle_owner != std::process::self()))
      @(vif.cb);
    apb_busy = 1;
  endtask

  // The access phase is driven only after an edge that saw the setup phase on the bus. A thread
  // woken at an edge by a flag set in the clocking event had its setup drive applied an edge
  // late in Verilator, while its next wait ended on time, so psel and penable rose together and
  // the read returned the data of an idle cycle.
  task automatic await_setup_edge();
    do @(vif.cb); while (!(vif.psel && !vif.penable));
  endtask

  function automatic void apb_release();
    apb_busy       = 0;
    apb_idle_time  = $realtime;
    apb_idle_owner = std::process::self();
  endfunction

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    apb_acquire();
    vif.cb.psel <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= 1'b1;
    vif.cb.paddr <= addr;
    vif.cb.pwdata <= data;
    await_setup_edge();
    vif.cb.penable <= 1'b1;
    do @(vif.cb); while (!vif.cb.pready);
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    case (addr)
      REG_MODE: model.write_mode(mode_t'(data[7:0]));
      REG_ALLOC: model.write_alloc(alloc_policy_t'(data[5:0]));
      REG_RESPERR_MAP: model.write_resperr_map(data);
      REG_POISON_POLICY: model.write_poison_policy(data[1:0]);
      default: ;
    endcase
    apb_release();
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output bit slverr);
    apb_acquire();
    vif.cb.psel <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= 1'b0;
    vif.cb.paddr <= addr;
    await_setup_edge();
    vif.cb.penable <= 1'b1;
    do @(vif.cb); while (!vif.cb.pready);
    data   = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    apb_release();
  endtask

  task automatic wait_init_done(int limit = 20000);
    logic [31:0] status;
    bit slverr;
    for (int tries = 0; tries < limit; tries++) begin
      apb_read(REG_STATUS, status, slverr);
      if (status[0]) return;
    end
    error("init sweep did not end");
  endtask

  task automatic read_record(int index, output bit valid, output tb_err_record_t record);
    logic [31:0] word;
    bit slverr;
    apb_read(REG_ERR_BASE + 12'(16 * index), word, slverr);
    valid = word[0];
    record.overflow = word[1];
    record.err_type = err_type_e'(word[7:4]);
    record.severity = err_severity_e'(word[9:8]);
    apb_read(REG_ERR_BASE + 12'(16 * index + 4), word, slverr);
    record.addr[31:0] = word;
    apb_read(REG_ERR_BASE + 12'(16 * index + 8), word, slverr);
    record.addr[51:32] = word[19:0];
    apb_read(REG_ERR_BASE + 12'(16 * index + 12), word, slverr);
    record.syndrome = word[15:0];
    record.source   = word[22:16];
  endtask

  // ERROR RECORDS

  // Reads every valid record into records and frees it, so faults never overflow
  task automatic sweep_records();
    for (int index = 0; index < cfg.error_records; index++) begin
      bit valid;
      tb_err_record_t record;
      logic [31:0] status;
      bit slverr;
      apb_read(REG_ERR_BASE + 12'(16 * index), status, slverr);
      if (!status[0]) continue;
      read_record(index, valid, record);
      records.push_back(record);
      apb_write(REG_ERR_BASE + 12'(16 * index), 32'h1);
    end
  endtask

  task automatic poll_records(int interval = 64);
    polling = 1;
    while (polling) begin
      sweep_records();
      repeat (interval) @(vif.cb);
    end
  endtask

  // Marks and returns the first unmatched record that a fault must have left. An SF
  // or SLC tag flip is found by the first pass that reads its set, and the record
  // names that pass's line, so a record of the flipped line is taken first and any
  // other line of the set after it.
  function bit take_record(tb_fault fault, ref bit used[int]);
    for (int round = 0; round < 2; round++) begin
      foreach (records[index]) begin
        line_addr_t line;
        if (used.exists(index) || records[index].err_type != fault.err_type) continue;
        line = line_addr_t'(records[index].addr >> 6);
        if (round == 0 && line != fault.line) continue;
        if (round == 1 && !same_flip_set(fault, line)) continue;
        if (records[index].source != fault.source) continue;
        if (fault.sn_txn_id >= 0 && fault.err_type inside {ERR_SN_NDERR, ERR_SN_DERR,
                                                            ERR_SN_TIMEOUT, ERR_DIRECT_DATA} &&
            records[index].syndrome[7:0] != fault.sn_txn_id[7:0])
          continue;
        if (fault.err_type == ERR_PARITY && records[index].syndrome[5] != fault.on_sn_rxdat) continue;
        used[index] = 1;
        return 1;
      end
    end
    return 0;
  endfunction

  function bit same_flip_set(tb_fault fault, line_addr_t line);
    if (fault.err_type inside {ERR_SF_CE, ERR_SF_UE})
      return model.sf_set_of(line) == model.sf_set_of(fault.line);
    if (fault.err_type == ERR_SLC_TAG) return model.slc_set_of(line) == model.slc_set_of(fault.line);
    return 0;
  endfunction

  // Looks for a valid record of one type, optionally on one line
  task automatic expect_record(err_type_e err_type, logic [51:0] addr, bit match_addr);
    bit valid;
    tb_err_record_t record;
    for (int index = 0; index < cfg.error_records; index++) begin
      read_record(index, valid, record);
      if (valid && record.err_type == err_type && (!match_addr || record.addr == addr)) begin
        scoreboard.checks++;
        return;
      end
    end
    error($sformatf("no %s record", err_type.name()));
  endtask

  // DRAIN

  // Every RN idle, every accepted request finished and every victim write
  // answered by the SN, or the watchdog fires. A dirty victim chosen by the last
  // passes can reach the SN after the rest has gone quiet, so the slice must stay
  // idle for 50 cycles.
  task automatic drain(int limit = 100000);
    int start;
    int quiet;
    start = cycle;
    quiet = 0;
    while (quiet < 50) begin
      quiet = busy() ? 0 : quiet + 1;
      if (cycle - start > limit) begin
        error($sformatf(
              "drain: %0d transactions still live after %0d cycles", model.live_count(), limit));
        break;
      end
      @(vif.cb);
    end
  endtask

  // A request still waiting for its first response counts too, so a request the
  // slice never answers trips the watchdog
  function bit busy();
    if (model.live_count() != 0 || model.downstream_live_count() != 0) return 1;
    foreach (rns[rn]) if (rns[rn].outstanding.size() != 0) return 1;
    return 0;
  endfunction

  function void error(string text);
    failed = 1;
    $error("test: %s", text);
  endfunction
endclass

// TESTS

class jun_tests;
  jun_env env;
  jun_cfg_t cfg;
  logic [ADDR_W-1:0] base = 52'h0_1234_0000_0000;
  jun_reach_tests reach;
  bit carried_only;  // random traffic without CMOs, Write Zero or mode changes

  jun_coherence_tests coherence;
  jun_trace_tests trace;
  jun_cover_tests cover_tests;
  jun_tag_tests tag_tests;
  jun_register_tests registers;
  jun_check_tests checks;
  jun_pressure_tests pressure;
  jun_fault_tests faults;

  function new(jun_env env);
    this.env = env;
    cfg = env.cfg;
    reach = new(env, this);
    coherence = new(env, this);
    registers = new(env, this);
    checks = new(env, this);
  endfunction

  // With set_pressure set, consecutive indices go round that many SLC sets, 512 lines apart
  int unsigned set_pressure = 0;
  // With sf_pressure set, they go round that many SF sets instead, sf_sets lines apart
  int unsigned sf_pressure = 0;

  function logic [ADDR_W-1:0] line_address(int index);
    if (sf_pressure != 0) begin
      return base + ADDR_W'(index % sf_pressure) * 64 +
          ADDR_W'(index / sf_pressure) * 64 * ADDR_W'(cfg.sf_sets);
    end
    if (set_pressure != 0) begin
      return base + ADDR_W'(index % set_pressure) * 64 + ADDR_W'(index / set_pressure) * 64 * 512;
    end
    return base + ADDR_W'(index) * 64;
  endfunction

  // Soak runs lengthen the random tests with +transactions=N
  function int transactions(int fallback);
    int count;
    if (!$value$plusargs("transactions=%d", count)) count = fallback;
    return count;
  endfunction

  // Lines that share one SLC set, 512 lines apart
  function logic [ADDR_W-1:0] same_slc_set(int index);
    return base + ADDR_W'(index) * 64 * 512;
  endfunction

  task automatic set_mode(mode_t mode);
    env.apb_write(REG_MODE, 32'(mode));
  endtask

  task automatic request(int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr, tb_line_t data = '0,
                         bit cancel = 0, int order = 0, bit cah = 0, bit exp_comp_ack = 0);
    req_flit_t flit;
    rn = rn % cfg.rn_count;
    flit = env.rns[rn].make_request(opcode, addr);
    flit.order = order_e'(order);
    flit.cah = cah;
    if (exp_comp_ack) flit.exp_comp_ack = 1'b1;
    env.rns[rn].transact(flit, data, cancel);
  endtask

  task automatic write_line(int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr, bit full = 1);
    request(rn, opcode, addr, tb_random::line(full));
  endtask

  // Takes a line to UD in an RN: ReadUnique, then a store
  task automatic make_dirty(int rn, logic [ADDR_W-1:0] addr);
    line_addr_t line;
    line = line_of(addr);
    rn = rn % cfg.rn_count;
    request(rn, READ_UNIQUE, addr);
    env.rns[rn].state[line] = RN_UD;
    env.rns[rn].cache[line] = tb_random::line();
  endtask

  // DISPATCH

  task automatic run(string name);
    case (name)
      "write_unique_full_miss": write_unique_full_miss();
      "flow_reads": flow_reads();
      "flow_dataless": flow_dataless();
      "flow_writes": flow_writes();
      "flow_write_zero": flow_write_zero();
      "flow_copy_back": flow_copy_back();
      "flow_cmo": flow_cmo();
      "mode_sweep": mode_sweep();
      "cancel_after_snoop": cancel_after_snoop();
      "write_back_race": write_back_race();
      "evict_or_evict_comp": evict_or_evict_comp();
      "dwt_persist_poison": dwt_persist_poison();
      "retry_storm": retry_storm();
      "ordered_stream_set_fill": ordered_stream_set_fill();
      "silent_sn_after_dbid": silent_sn_after_dbid();
      "victim_write_fail": victim_write_fail();
      "put_back_race": put_back_race();
      "put_back_queue_full": put_back_queue_full();
      "sf_victim_slc_meet": sf_victim_slc_meet();
      "slc_read_held": slc_read_held();
      "sf_double_bit": sf_double_bit();
      "dbuf_bit_flip": dbuf_bit_flip();
      "persist_cancel_dirty_owner": persist_cancel_dirty_owner();
      "persist_cancel_dirty_slc": persist_cancel_dirty_slc();
      "cancel_allocating_miss": cancel_allocating_miss();
      "copy_back_resp_i_miss": copy_back_resp_i_miss();
      "parity_rxdat": parity_rxdat();
      "poison_snoop_data": poison_snoop_data();
      "poison_clean_copy_back": poison_clean_copy_back();
      "recovery": recovery(transactions(4000), 64);
      "recovery_sn_choices": begin
        env.settings.sn_all_choices = 1;
        recovery(transactions(4000), 64, "recovery_sn_choices");
      end
      "slc_bit_flip": slc_bit_flip();
      "scrub_single_bit": scrub_single_bit();
      "scrub_double_bit": scrub_double_bit();
      "silent_sn_dwt": silent_sn_dwt();
      "silent_sn_dmt": silent_sn_dmt();
      "late_dbid_dead_slot": late_dbid_dead_slot();
      "rn_timeout": rn_timeout();
      "rn_timeout_reused_entry": rn_timeout_reused_entry();
      "resperr_map": resperr_map();
      "poison_policy": poison_policy();
      "own_write_fail": own_write_fail();
      "poison_write_data": poison_write_data();
      "direct_data_faults": direct_data_faults();
      "late_dbid_newer_write": late_dbid_newer_write();
      "sf_lost_owner_copy_back": sf_lost_owner_copy_back();
      "dirty_victim_parked": dirty_victim_parked();
      "sf_victim_write_silent": sf_victim_write_silent();
      "sf_victim_reissue_fail": sf_victim_reissue_fail();
      "eviction_reissue_fail": eviction_reissue_fail();
      "silent_sn_after_dbid_messages": silent_sn_after_dbid_messages();
      "silent_sn_write_def": silent_sn_write_def();
      "write_zero_sn_error": write_zero_sn_error();
      "ram_flip_sweep": ram_flip_sweep();
      "random": begin
        random_traffic(transactions(2000), 64);
        check_cmo_mix();
      end
      "random_small": random_traffic(transactions(2000), 16);
      "random_set_pressure": begin
        set_pressure = 4;
        random_traffic(transactions(2000), 64);
      end
      "reset_mid_traffic": reset_mid_traffic();
      "reset_direct_dbid": reset_direct_dbid();
      "latency": latency();
      "bandwidth": bandwidth();
      "random_carried", "reset_first_cycle", "reset_carried_traffic", "tx_credit_edges":
        reach.run(name);
      default: begin
        bit found;
        coherence.run(name, found);
        if (!found) registers.run(name, found);
        if (!found) checks.run(name, found);
        // Built here, not in new, so the random streams of the other tests stay as they were
        if (!found) begin
          pressure = new(env, this);
          pressure.run(name, found);
        end
        // Made only for its own tests, because a new object draws on the random
        // stream of the other tests
        if (!found) begin
          trace = new(env, this);
          trace.run(name, found);
        end
        if (!found) begin
          cover_tests = new(env, this);
          cover_tests.run(name, found);
        end
        if (!found) begin
          faults = new(env, this);
          faults.run(name, found);
        end
        if (!found) begin
          tag_tests = new(env, this);
          tag_tests.run(name, found);
        end
        if (!found) env.error($sformatf("no test named %s", name));
      end
    endcase
  endtask

  function void needs_backdoor(string what);
    env.not_runnable = $sformatf("%s needs a backdoor into jun_hn that does not exist yet", what);
    env.error(env.not_runnable);
  endfunction

  // DIRECTED FLOWS

  task automatic write_unique_full_miss();
    write_line(0, WRITE_UNIQUE_FULL, line_address(0));
    request(1, READ_ONCE, line_address(0));
  endtask

  task automatic flow_reads();
    req_opcode_e reads[$] = '{
        READ_NO_SNP,
        READ_ONCE,
        READ_CLEAN,
        READ_NOT_SHARED_DIRTY,
        READ_SHARED,
        READ_UNIQUE,
        READ_PREFER_UNIQUE
    };
    foreach (reads[index]) begin
      // Empty, then Shared or Self, then Owned
      request(0, reads[index], line_address(10 + index));
      request(1, reads[index], line_address(10 + index));
      make_dirty(2, line_address(30 + index));
      request(3, reads[index], line_address(30 + index));
    end
    request(4, READ_SHARED, line_address(50));
    request(4, MAKE_READ_UNIQUE, line_address(50));
    request(5, MAKE_READ_UNIQUE, line_address(50));
  endtask

  task automatic flow_dataless();
    request(0, READ_SHARED, line_address(60));
    request(1, READ_SHARED, line_address(60));
    request(0, CLEAN_UNIQUE, line_address(60));
    request(1, MAKE_UNIQUE, line_address(60));
    request(1, EVICT, line_address(60));
    request(2, MAKE_INVALID, line_address(60));
  endtask

  task automatic flow_writes();
    req_opcode_e writes[$] = '{
        WRITE_NO_SNP_PTL,
        WRITE_NO_SNP_FULL,
        WRITE_NO_SNP_DEF,
        WRITE_UNIQUE_PTL,
        WRITE_UNIQUE_FULL,
        WRITE_UNIQUE_PTL_STASH,
        WRITE_UNIQUE_FULL_STASH
    };
    foreach (writes[index]) begin
      bit full;
      full = op_info(writes[index]).full_line;
      write_line(0, writes[index], line_address(70 + index), full);
      request(1, READ_SHARED, line_address(70 + index));
      write_line(2, writes[index], line_address(70 + index), full);
      request(3, READ_ONCE, line_address(70 + index));
    end
  endtask

  task automatic flow_write_zero();
    request(0, WRITE_NO_SNP_ZERO, line_address(80));
    request(1, READ_SHARED, line_address(81));
    request(2, WRITE_UNIQUE_ZERO, line_address(81));
    request(3, READ_ONCE, line_address(81));
  endtask

  task automatic flow_copy_back();
    req_opcode_e copy_backs[$] = '{
        WRITE_BACK_FULL,
        WRITE_CLEAN_FULL,
        WRITE_BACK_FULL_CLEAN_INV,
        WRITE_BACK_FULL_CLEAN_SH,
        WRITE_CLEAN_FULL_CLEAN_SH,
        WRITE_BACK_FULL_CLEAN_INV_POPA,
        WRITE_BACK_FULL_CLEAN_SH_PER_SEP,
        WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP
    };
    foreach (copy_backs[index]) begin
      make_dirty(0, line_address(90 + index));
      request(0, copy_backs[index], line_address(90 + index));
      request(1, READ_ONCE, line_address(90 + index));
    end
    request(2, READ_UNIQUE, line_address(99));
    request(2, WRITE_EVICT_FULL, line_address(99));
    request(3, READ_SHARED, line_address(98));
    request(4, READ_SHARED, line_address(98));
    request(3, WRITE_EVICT_OR_EVICT, line_address(98));
    coherence.copy_back_forms();
  endtask

  task automatic flow_cmo();
    req_opcode_e maintenance[$] = '{
        CLEAN_SHARED,
        CLEAN_SHARED_PERSIST,
        CLEAN_SHARED_PERSIST_SEP,
        CLEAN_INVALID,
        CLEAN_INVALID_POPA
    };
    req_opcode_e write_maintenance[$] = '{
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
    foreach (maintenance[index]) begin
      make_dirty(0, line_address(100 + index));
      request(1, maintenance[index], line_address(100 + index));
    end
    foreach (write_maintenance[index])
      write_line(2, write_maintenance[index], line_address(110 + index), op_info(
                 write_maintenance[index]).full_line);
    coherence.cmo_states();
  endtask

  // Every Home choice of the mode register, each over a mix of flows. The allocation
  // register steps through its 64 values alongside, four times over.
  task automatic mode_sweep();
    int step;
    step = 0;
    for (int value = 0; value < 256; value += 1) begin
      mode_t mode;
      mode = mode_t'(value);
      if (mode.cah_policy == 2'd3 && value > 3) continue;
      env.drain();
      set_mode(mode);
      env.apb_write(REG_ALLOC, 32'(step % 64));
      step++;

      // a read that keeps an owner's dirty data, and both Write Zero forms
      make_dirty(10, line_address(3100 + value * 2));
      request(11, READ_SHARED, line_address(3100 + value * 2));
      request(12, value % 2 ? WRITE_NO_SNP_ZERO : WRITE_UNIQUE_ZERO,
              line_address(3101 + value * 2));
      write_line(0, WRITE_UNIQUE_FULL, line_address(200 + value % 8));
      write_line(1, WRITE_NO_SNP_PTL_CLEAN_SH, line_address(210 + value % 8), 0);
      write_line(2, WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP, line_address(220 + value % 8));
      request(3, READ_SHARED, line_address(230 + value % 8));
      request(3, WRITE_EVICT_OR_EVICT, line_address(230 + value % 8), '0, 0, 0, 1);
      request(4, CLEAN_SHARED_PERSIST_SEP, line_address(200 + value % 8));
      coherence.mode_sweep_forms(value);
    end
    env.drain();
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  // CORNER CASES

  task automatic cancel_after_snoop();
    request(1, READ_SHARED, line_address(300));
    request(2, READ_SHARED, line_address(300));
    request(0, WRITE_UNIQUE_PTL, line_address(300), tb_random::line(0), 1);
    make_dirty(3, line_address(301));
    request(0, WRITE_UNIQUE_PTL, line_address(301), tb_random::line(0), 1);
    request(4, READ_ONCE, line_address(301));
  endtask

  // The snooping read is accepted first and takes the dirty line
  task automatic write_back_race();
    make_dirty(0, line_address(310));
    fork
      request(1, READ_SHARED, line_address(310));
      begin
        @(env.vif.cb);
        request(0, WRITE_BACK_FULL, line_address(310));
      end
    join
    make_dirty(0, line_address(311));
    fork
      request(1, READ_UNIQUE, line_address(311));
      begin
        @(env.vif.cb);
        request(0, WRITE_BACK_FULL, line_address(311));
      end
    join
    request(2, READ_ONCE, line_address(310));
    request(2, READ_ONCE, line_address(311));
  endtask

  task automatic evict_or_evict_comp();
    mode_t mode;
    mode = MODE_RESET;
    mode.cah_policy = CAH_ALWAYS_COMP;
    set_mode(mode);
    request(0, READ_SHARED, line_address(320));
    request(0, WRITE_EVICT_OR_EVICT, line_address(320));
    request(1, READ_UNIQUE, line_address(320));
  endtask

  task automatic dwt_persist_poison();
    mode_t mode;
    tb_line_t data;
    mode = MODE_RESET;
    mode.dwt = 1;
    for (int variant = 0; variant < 4; variant++) begin
      mode.persist_from_sn = variant[0];
      mode.pcmo_alone = variant[1];
      env.drain();
      set_mode(mode);
      data = tb_random::line();
      data.poison[variant*2] = 1'b1;
      request(0, WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP, line_address(330 + variant), data);
      request(1, READ_NO_SNP, line_address(330 + variant));
    end
    env.drain();
    env.expect_record(ERR_DIRECT_DATA, 0, 0);
  endtask

  // Class 0 floods a full tracker three times. A slow SN holds the entries, and each
  // round sends the tracker's worth of requests and 64 more, so no more than 64
  // retries are pending. The reference model times each grant against 64.
  task automatic retry_storm();
    int total;
    int retries;
    int grants;
    int sn_latency;
    bit sn_fixed;
    int unsigned counts[string];
    total = cfg.tracker_depth + 64;
    sn_latency = env.settings.sn_latency_min;
    sn_fixed = env.settings.sn_fixed_latency;
    env.apb_write(REG_QOS_RESERVE, 32'h0000_0000);
    reach.clear_events();
    retries = env.mesh.retry_acks;
    grants = env.mesh.grants;
    env.settings.sn_fixed_latency = 1;
    env.settings.sn_latency_min = 400;

    // The outer fork keeps wait fork off the environment's own threads
    for (int round = 0; round < 3; round++)
    fork
      begin
        for (int index = 0; index < total; index++)
        fork
          automatic int node = index % cfg.rn_count;
          automatic int line = 400 + round * 128 + index;
          begin
            req_flit_t flit;
            flit = env.rns[node].make_request(READ_ONCE, line_address(line));
            flit.qos = 4'h0;
            env.rns[node].transact(flit);
          end
        join_none
        wait fork;
      end
    join
    env.settings.sn_fixed_latency = sn_fixed;
    env.settings.sn_latency_min = sn_latency;
    env.drain();

    // Port counts against the event counters
    retries = env.mesh.retry_acks - retries;
    grants = env.mesh.grants - grants;
    reach.read_events(counts);
    if (retries == 0) env.error("retry storm: the tracker never filled, no RetryAck seen");
    else env.scoreboard.checks++;
    if (counts["retries"] != retries || counts["grants"] != grants)
      env.error($sformatf("EVT_RETRIES %0d and EVT_GRANTS %0d, ports carried %0d and %0d",
                          counts["retries"], counts["grants"], retries, grants));
    else env.scoreboard.checks++;
    if (env.model.max_grant_distance > 64)
      env.error($sformatf("grant distance %0d, target 64", env.model.max_grant_distance));
    $display("retry storm: %0d retries, %0d grants, longest wait %0d grants (target 64)", retries,
             grants, env.model.max_grant_distance);
  endtask

  // REVIEW CASES

  // Later stream writes fill every way of the set the first one needs. Each write
  // goes out after the previous DBIDRespOrd, so a retry cannot reorder the stream.
  task automatic ordered_stream_set_fill();
    fork
      begin
        for (int way = 0; way < 20; way++) begin
          int previous;
          previous = env.rns[0].ordered_dbids;
          fork
            automatic int index = way;
            request(0, WRITE_UNIQUE_FULL, same_slc_set(index), tb_random::line(), 0, ORDER_REQUEST);
          join_none
          wait (env.rns[0].ordered_dbids > previous);
        end
        wait fork;
      end
    join
  endtask

  // Dirty victims fail downstream twice and are parked poisoned, so reads get the
  // POISON RespErr until a full write replaces each line. Once every way holds a
  // parked line, the lines that still fail are dropped. The record file overflows
  // during the cascade, so records are matched to the failures seen on SN RXRSP.
  task automatic victim_write_fail();
    int races;
    park_cascade(0, 4, races);
  endtask

  // Twice-failed lines of one set race for its last free ways, and their put-back passes
  // need not follow the order of the failures. Fresh sets repeat the cascade until a line
  // whose reissue failed ahead of a parked line's is the one dropped.
  task automatic put_back_race();
    localparam int MaxRounds = 64;
    int races;
    int rounds;
    races  = 0;
    rounds = 0;
    while (rounds < MaxRounds && races == 0) begin
      int found;
      rounds++;
      park_cascade(rounds, 6, found);
      races += found;
    end
    $display("put_back_race: %0d rounds, %0d dropped lines failed ahead of a parked one", rounds,
             races);
    if (races == 0)
      env.error($sformatf("no dropped line failed ahead of a parked one in %0d rounds", rounds));
    else env.scoreboard.checks++;
  endtask

  // Eight dirty victims fail twice at once, so their lines fill the eviction queue while
  // they wait for their put-back passes, and each put-back evicts another dirty line.
  task automatic put_back_queue_full();
    int races;
    park_cascade(0, 8, races);
  endtask

  // The cascade of victim_write_fail on SLC set SET, with EXTRA writes in the failing phase.
  // RACES counts the dropped lines whose reissue failed ahead of a parked line's.
  task automatic park_cascade(int set, int extra, output int races);
    tb_sn_failure_log log;
    tb_record_sweep sweep;
    bit dropped[line_addr_t];
    tb_flag observing;
    int parked;
    int reissue_failed_at[line_addr_t];
    logic [31:0] status;
    bit slverr;
    logic [ADDR_W-1:0] lines[$];
    for (int way = 0; way < 16 + extra; way++)
      lines.push_back(same_slc_set(way) + ADDR_W'(set) * 64);
    for (int way = 0; way < 16; way++) write_line(0, WRITE_UNIQUE_FULL, lines[way]);
    env.drain();
    env.apb_write(REG_IRQ_STATUS, '1);

    // Failures as Home sees them, in arrival order
    log = new();
    observing = new();
    observing.value = 1;
    fork
      while (observing.value) begin
        @(env.vif.mon);
        log.observe(env.cycle, env.vif.mon.sn_txreq_flit_valid, env.vif.mon.sn_txreq_flit,
                    env.vif.mon.sn_rxrsp_flit_valid, env.vif.mon.sn_rxrsp_flit);
      end
    join_none
    sweep = new();
    sweep.polling = 1;
    fork
      while (sweep.polling) begin
        sweep_timed(sweep);
        repeat (64) @(env.vif.cb);
      end
    join_none

    env.settings.sn_nderr_percent = 100;
    for (int way = 16; way < 16 + extra; way++) write_line(0, WRITE_UNIQUE_FULL, lines[way]);
    env.drain();

    // drain does not wait for reissues and put-backs, so the failing phase ends once no
    // failure has come for a while
    while (log.failures.size() == 0 || env.cycle - log.failures[$].cycle < 1000) @(env.vif.cb);
    env.settings.sn_nderr_percent = 0;

    // A parked line reads poisoned with the POISON RespErr, a dropped one reads memory
    parked = 0;
    foreach (lines[way]) begin
      tb_rn_request handle;
      line_addr_t line;
      line = line_of(lines[way]);
      env.rns[1].transact_request(env.rns[1].make_request(READ_ONCE, lines[way]), '0, 0, handle);
      if (!log.fail_count.exists(line)) continue;
      if (handle.comp_data.poison == '1 && handle.resp_err == RESP_ERR_DERR) begin
        parked++;
        continue;
      end
      if (handle.comp_data.poison != '0 || handle.resp_err != RESP_ERR_OK)
        env.error($sformatf("line %h after two failures: poison %h RespErr %0d, neither parked nor dropped",
                            line, handle.comp_data.poison, handle.resp_err));
      dropped[line] = 1;
    end

    // The writes of this phase end long before the first put-back, so no way is held when a
    // line is dropped, and every way then holds a parked line
    if (dropped.size() != 0 && parked != cfg.slc_ways)
      env.error($sformatf("%0d lines dropped while only %0d of %0d ways hold parked lines",
                          dropped.size(), parked, cfg.slc_ways));
    else env.scoreboard.checks++;
    sweep.polling = 0;
    repeat (100) @(env.vif.cb);
    sweep_timed(sweep);
    env.apb_read(REG_IRQ_STATUS, status, slverr);
    observing.value = 0;
    check_failure_records(log, sweep, dropped, status);

    // A dropped line whose reissue failed ahead of a parked line's
    races = 0;
    foreach (log.failures[index])
    if (log.failures[index].reissue)
      reissue_failed_at[log.failures[index].line] = log.failures[index].cycle;
    foreach (dropped[line]) begin
      bit ahead;
      ahead = 0;
      foreach (reissue_failed_at[other])
      if (!dropped.exists(other) && reissue_failed_at.exists(line) &&
          reissue_failed_at[line] < reissue_failed_at[other])
        ahead = 1;
      races += ahead;
    end

    // A full write ends the poisoned state
    foreach (lines[way]) write_line(2, WRITE_UNIQUE_FULL, lines[way]);
    foreach (lines[way]) request(3, READ_ONCE, lines[way]);
  endtask

  // Reads and frees every valid record, noting when its overflow bit was read and when
  // it was freed
  task automatic sweep_timed(tb_record_sweep sweep);
    for (int index = 0; index < cfg.error_records; index++) begin
      logic [31:0] word;
      bit slverr;
      bit valid;
      tb_err_record_t record;
      env.apb_read(REG_ERR_BASE + 12'(16 * index), word, slverr);
      if (!word[0]) continue;
      sweep.sampled_at.push_back(env.cycle);
      env.read_record(index, valid, record);
      env.apb_write(REG_ERR_BASE + 12'(16 * index), 32'h1);
      sweep.seen.push_back(record);
      sweep.freed_at.push_back(env.cycle);
    end
  endtask

  // The record rules applied to the failures in arrival order. A record is written
  // within RECORD_SLACK cycles of its failure reaching Home, so a failure counts as
  // lost while a record was certainly valid only outside that slack.
  localparam int RECORD_SLACK = 32;

  task automatic check_failure_records(tb_sn_failure_log log, tb_record_sweep sweep,
                                       bit dropped[line_addr_t], logic [31:0] status);
    int matched[int];  // record index to failure index
    bit taken[int];
    int lost;
    int expect_severity;
    if (log.failures.size() == 0) begin
      env.error("no downstream write failed");
      return;
    end

    // Each line fails twice: the write and its one reissue
    foreach (log.fail_count[line])
    if (log.fail_count[line] != 2)
      env.error($sformatf("line %h failed downstream %0d times, expected 2", line, log.fail_count[line]));
    if (dropped.size() == 0) env.error("no line was dropped, so the uncontained path was not reached");

    // Every record names one failure: line, SN TxnID, reissue bits and severity
    foreach (sweep.seen[record]) begin
      bit found;
      if (sweep.seen[record].err_type != ERR_SN_NDERR) begin
        env.error($sformatf("unexpected %s record", sweep.seen[record].err_type.name()));
        continue;
      end
      found = 0;
      foreach (log.failures[index])
      if (!taken.exists(index) && sweep.seen[record].addr == {log.failures[index].line, 6'b0} &&
          sweep.seen[record].syndrome[7:0] == log.failures[index].txn_id[7:0] &&
          sweep.seen[record].syndrome[9:8] == (log.failures[index].reissue ? 2'b10 : 2'b01)) begin
        taken[index] = 1;
        matched[record] = index;
        found = 1;
        break;
      end
      if (!found) begin
        env.error($sformatf("SN_NDERR record on %h, syndrome %h, matches no failure", sweep.seen[record].addr,
                            sweep.seen[record].syndrome));
        continue;
      end
      expect_severity = log.failures[matched[record]].reissue &&
          dropped.exists(log.failures[matched[record]].line) ? SEV_UNCONTAINED : SEV_DEFERRED;
      if (sweep.seen[record].source != 7'(cfg.sn_node_id) || sweep.seen[record].severity != expect_severity)
        env.error($sformatf("SN_NDERR record on %h, syndrome %h: source %0d severity %0d, expected %0d and %0d",
                            sweep.seen[record].addr, sweep.seen[record].syndrome, sweep.seen[record].source,
                            sweep.seen[record].severity, cfg.sn_node_id, expect_severity));
      else env.scoreboard.checks++;
    end

    // A failure without a record found the file full: every record valid then is of
    // the same type and takes the overflow bit
    lost = 0;
    foreach (log.failures[index]) begin
      int possibly_valid;
      if (taken.exists(index)) continue;
      lost++;
      possibly_valid = 0;
      foreach (sweep.seen[record]) begin
        int written;
        if (!matched.exists(record)) continue;
        written = log.failures[matched[record]].cycle;
        // A bit set after the record was read is not sweep.seen
        if (written <= log.failures[index].cycle + RECORD_SLACK &&
            sweep.freed_at[record] >= log.failures[index].cycle - RECORD_SLACK &&
            (sweep.seen[record].overflow || log.failures[index].cycle + RECORD_SLACK >= sweep.sampled_at[record]))
          possibly_valid++;
        if (written + RECORD_SLACK <= log.failures[index].cycle &&
            log.failures[index].cycle + RECORD_SLACK <= sweep.sampled_at[record] && !sweep.seen[record].overflow)
          env.error($sformatf("record on %h, syndrome %h, was valid when the failure on %h found no free record, but has no overflow bit",
                              sweep.seen[record].addr, sweep.seen[record].syndrome, log.failures[index].line));
      end
      if (possibly_valid < cfg.error_records)
        env.error($sformatf("failure on %h at cycle %0d has no record, but only %0d records with the overflow bit were valid then",
                            log.failures[index].line, log.failures[index].cycle, possibly_valid));
      else env.scoreboard.checks++;
    end

    // An overflow bit needs a lost failure while its record was valid
    foreach (sweep.seen[record]) begin
      bit explained;
      if (!sweep.seen[record].overflow || !matched.exists(record)) continue;
      explained = 0;
      foreach (log.failures[index])
      if (!taken.exists(index) &&
          log.failures[index].cycle >= log.failures[matched[record]].cycle - RECORD_SLACK &&
          log.failures[index].cycle <= sweep.sampled_at[record] + RECORD_SLACK)
        explained = 1;
      if (!explained)
        env.error($sformatf("record on %h, syndrome %h, has the overflow bit with no lost failure",
                            sweep.seen[record].addr, sweep.seen[record].syndrome));
    end

    if (status[8] != 1'b1 || status[16] != (dropped.size() != 0) || status[17] != (lost != 0))
      env.error($sformatf("IRQ_STATUS %h: SN_NDERR, uncontained and overflow bits expected 1, %0d and %0d",
                          status, dropped.size() != 0, lost != 0));
    else env.scoreboard.checks++;
    $display("victim_write_fail: %0d failures on %0d lines, %0d records, %0d lost to overflow, %0d lines dropped",
             log.failures.size(), log.fail_count.size(), matched.size(), lost, dropped.size());
  endtask

  // Sixteen owners fill one SF set, and their read fills one SLC set (lines 4,096 apart). Reads
  // of the first eight make their SLC copies the newest while they stay the oldest in the SF.
  // Sixteen new owners then evict them from the SF, with slow CompAcks and snoop answers, so the
  // dirty victims hit the SLC while the new owners' read fills hold or take the other ways.
  // Steered rounds follow, in which a write's pLRU choice is the way held for an SF victim.
  task automatic sf_victim_slc_meet();
    for (int index = 0; index < 16; index++)
      make_dirty(index % cfg.rn_count, same_slc_set(index * 8));
    env.drain();
    for (int index = 0; index < 8; index++)
      request((index + 8) % cfg.rn_count, READ_ONCE, same_slc_set(index * 8));
    env.drain();
    env.settings.rn_delay_max = 300;
    fork
      begin
        for (int rn = 0; rn < 8; rn++)
        fork
          automatic int node = rn;
          begin
            make_dirty(node, same_slc_set((16 + node) * 8));
            make_dirty(node, same_slc_set((24 + node) * 8));
          end
        join_none
        wait fork;
      end
    join
    env.drain();
    env.settings.rn_delay_max = 8;
    for (int index = 0; index < 32; index++)
      request((index + 3) % cfg.rn_count, READ_ONCE, same_slc_set(index * 8));
    env.drain();
    checks.steered_victim_meets(16);
  endtask

  // A ReadOnce hits the SLC while its snoop to a slow owner is out, and full-line writes
  // allocate into the same SLC set until pseudo-LRU reaches the way the read is still to read.
  task automatic slc_read_held();
    for (int round = 0; round < 4; round++) begin
      logic [ADDR_W-1:0] line;
      line = same_slc_set(100 * round);
      write_line(0, WRITE_UNIQUE_FULL, line);
      request(1, READ_SHARED, line);
      env.drain();
      env.settings.rn_delay_max = 300;
      fork
        request(2, READ_ONCE, line);
        begin
          repeat (20) @(env.vif.cb);
          for (int rn = 3; rn < cfg.rn_count; rn++)
          fork
            automatic int node = rn;
            begin
              write_line(node, WRITE_UNIQUE_FULL, same_slc_set(100 * round + node));
              write_line(node, WRITE_UNIQUE_FULL, same_slc_set(100 * round + 50 + node));
            end
          join_none
          wait fork;
        end
      join
      env.drain();
      env.settings.rn_delay_max = 8;
    end
  endtask

  // RANDOM

  // A CMO opcode not yet sent is chosen one time in four, so that the mix check below holds on
  // every seed, including the opcodes offered only from the rarer line states.
  function req_opcode_e pick_from(req_opcode_e choices[$]);
    req_opcode_e unsent[$];
    foreach (choices[index]) begin
      if ((op_info(choices[index]).cmo != CMO_NONE || choices[index] == MAKE_INVALID) &&
          !env.scoreboard.opcodes_seen.exists(int'(choices[index])))
        unsent.push_back(choices[index]);
    end
    if (unsent.size() != 0 && tb_random::chance(25)) return unsent[$urandom%unsent.size()];
    return choices[$urandom%choices.size()];
  endfunction

  function req_opcode_e pick_opcode(rn_state_e current);
    case (current)
      RN_I: begin
        req_opcode_e choices[$] = '{
            READ_ONCE,
            READ_CLEAN,
            READ_SHARED,
            READ_UNIQUE,
            READ_NOT_SHARED_DIRTY,
            MAKE_UNIQUE,
            WRITE_UNIQUE_FULL,
            WRITE_UNIQUE_PTL,
            CLEAN_SHARED,
            CLEAN_INVALID,
            WRITE_UNIQUE_ZERO,
            CLEAN_SHARED_PERSIST_SEP,
            READ_PREFER_UNIQUE,
            CLEAN_SHARED_PERSIST,
            CLEAN_INVALID_POPA,
            MAKE_INVALID,
            WRITE_UNIQUE_PTL_STASH,
            WRITE_UNIQUE_FULL_STASH,
            WRITE_UNIQUE_PTL_CLEAN_SH,
            WRITE_UNIQUE_FULL_CLEAN_SH,
            WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP,
            WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP
        };
        return pick_from(choices);
      end
      RN_SC: begin
        req_opcode_e choices[$] = '{
            READ_UNIQUE,
            CLEAN_UNIQUE,
            EVICT,
            WRITE_EVICT_OR_EVICT,
            MAKE_READ_UNIQUE,
            CLEAN_SHARED,
            READ_PREFER_UNIQUE,
            CLEAN_SHARED_PERSIST,
            CLEAN_SHARED_PERSIST_SEP,
            WRITE_BACK_FULL,
            WRITE_BACK_FULL_CLEAN_SH,
            WRITE_BACK_FULL_CLEAN_INV,
            WRITE_BACK_FULL_CLEAN_SH_PER_SEP
        };
        return pick_from(choices);
      end
      RN_UC: begin
        req_opcode_e choices[$] = '{
            WRITE_BACK_FULL,
            WRITE_CLEAN_FULL,
            WRITE_EVICT_FULL,
            EVICT,
            WRITE_EVICT_OR_EVICT,
            CLEAN_SHARED,
            WRITE_BACK_FULL_CLEAN_SH,
            WRITE_BACK_FULL_CLEAN_INV,
            WRITE_BACK_FULL_CLEAN_INV_POPA,
            WRITE_BACK_FULL_CLEAN_SH_PER_SEP,
            WRITE_CLEAN_FULL_CLEAN_SH,
            WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP
        };
        return pick_from(choices);
      end
      RN_UD: begin
        req_opcode_e choices[$] = '{
            WRITE_BACK_FULL,
            WRITE_CLEAN_FULL,
            WRITE_BACK_FULL_CLEAN_SH,
            WRITE_BACK_FULL_CLEAN_INV,
            WRITE_BACK_FULL_CLEAN_INV_POPA,
            WRITE_BACK_FULL_CLEAN_SH_PER_SEP,
            WRITE_CLEAN_FULL_CLEAN_SH,
            WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP
        };
        return pick_from(choices);
      end
      RN_UCE: return tb_random::chance(50) ? EVICT : CLEAN_SHARED;
      RN_UDP: return WRITE_BACK_PTL;
      default: return EVICT;
    endcase
  endfunction

  // Every standalone CMO and every write or CopyBack with a CMO went to Home
  function void check_cmo_mix();
    req_opcode_e opcode;
    opcode = opcode.first();
    forever begin
      if (op_info(opcode).cmo != CMO_NONE || opcode == MAKE_INVALID) begin
        if (!env.scoreboard.opcodes_seen.exists(int'(opcode)))
          env.error($sformatf("random traffic sent no %s", opcode.name()));
        else env.scoreboard.checks++;
      end
      if (opcode == opcode.last()) break;
      opcode = opcode.next();
    end
  endfunction

  // Each RN keeps one request a line, on a small pool of lines
  // The fork keeps the wait fork in random_threads off the environment's own threads
  task automatic random_traffic(int count, int pool);
    fork
      random_threads(count, pool);
    join
  endtask

  task automatic random_threads(int count, int pool);
    for (int rn = 0; rn < cfg.rn_count; rn++)
    fork
      automatic int node = rn;
      begin
        bit busy_line[int];
        for (int index = 0; index < count / cfg.rn_count; index++) begin
          int pick;
          line_addr_t line;
          rn_state_e current;
          req_opcode_e opcode;
          pick = $urandom % pool;
          line = line_of(line_address(pick));
          current = env.rns[node].line_state(line);
          opcode = pick_opcode(current);
          while (carried_only && !reach.carried(opcode)) opcode = pick_opcode(current);
          if (tb_random::chance(5) && !env.traffic_hold && !carried_only) begin
            // Other threads stop issuing, so the mode changes with nothing live
            env.traffic_hold = 1;
            wait (env.traffic_active == 0);
            env.drain();
            set_mode(mode_t'($urandom));
            env.traffic_hold = 0;
          end
          wait (!env.traffic_hold);
          env.traffic_active++;

          // A snoop may have taken the line during the hold, so the store and the
          // opcode follow the state the RN has now
          if (env.rns[node].line_state(line) != current) begin
            current = env.rns[node].line_state(line);
            opcode = pick_opcode(current);
            while (carried_only && !reach.carried(opcode)) opcode = pick_opcode(current);
          end
          if (current == RN_UC && tb_random::chance(40)) begin
            env.rns[node].state[line] = RN_UD;
            env.rns[node].cache[line] = tb_random::line();
            current = RN_UD;
            opcode = pick_opcode(current);
            while (carried_only && !reach.carried(opcode)) opcode = pick_opcode(current);
          end
          if (current == RN_UCE && tb_random::chance(50)) begin
            env.rns[node].state[line] = RN_UDP;
            env.rns[node].cache[line] = tb_random::line(0);
            opcode = WRITE_BACK_PTL;
          end
          // Exclusive pairs on the shared lines, and non-snoopable lines beside them
          if (tb_random::chance(12) && current inside {RN_I, RN_SC}) begin
            coherence.exclusive_pair(node, line_address(pick), $urandom % 4);
            env.traffic_active--;
            continue;
          end
          if (tb_random::chance(15) && !carried_only) begin
            coherence.non_snoopable(node, line_address(3000 + pick));
            env.traffic_active--;
            continue;
          end
          request(node, opcode, line_address(pick), tb_random::line(op_info(opcode).full_line),
                  tb_random::chance(env.settings.cancel_percent) && op_info(opcode
                  ).flow == FLOW_IMMEDIATE, 0, current inside {RN_UC, RN_SC} && tb_random::chance(
                  env.settings.cah_percent));
          env.traffic_active--;
        end
      end
    join_none
    wait fork;
  endtask

  // Reset under traffic, then an access in the first cycle after the sweep
  task automatic reset_mid_traffic();
    // The inner fork keeps disable fork off the environment's own threads
    fork
      begin
        fork
          random_traffic(400, 32);
        join_none
        repeat (tb_random::range(200, 2000)) @(env.vif.cb);
        disable fork;
      end
    join
    env.traffic_active = 0;
    env.traffic_hold   = 0;
    env.reset();
    env.wait_init_done();
    write_line(0, WRITE_UNIQUE_FULL, line_address(600));
    request(1, READ_ONCE, line_address(600));
  endtask

  // Resets that fall in the time step where the SN's direct DBIDResp reaches the writer.
  // The write data that answer would start belongs to the old epoch and must never
  // reach the SN. The SN answers after a fixed 12 edges and the direct path after a
  // fixed latency, so the model reset lands on the delivery edge. The path is longer
  // than the reset, so the delivery waits on the clock from before the reset starts,
  // which is the order the race needs in an event-ordered simulator. The rounds vary
  // the path and start the reset off the edge in half of them.
  task automatic reset_direct_dbid();
    localparam int SnLatency = 12;
    mode_t mode;
    mode = MODE_RESET;
    mode.dwt = 1;
    env.settings.sn_fixed_latency = 1;
    env.settings.sn_latency_min = SnLatency;
    for (int round = 0; round < 8; round++) begin
      int path;
      path = 9 + round / 2;
      env.settings.direct_latency_min = path;
      env.settings.direct_latency_max = path;
      set_mode(mode);
      fork
        begin
          fork
            write_line(round, WRITE_NO_SNP_FULL, line_address(520 + round));
          join_none
          @(env.vif.cb iff (env.vif.cb.sn_txreq_flit_valid && env.vif.cb.sn_txreq_flit.do_dwt));
          if (round % 2 == 1) #1;
          repeat (SnLatency + path - 8) @(env.vif.cb);
          disable fork;
        end
      join
      env.reset();
      env.wait_init_done();
      repeat (100) @(env.vif.cb);
    end
    env.settings.direct_latency_min = 1;
    env.settings.direct_latency_max = 16;
    set_mode(mode);
    write_line(0, WRITE_NO_SNP_FULL, line_address(530));
    request(1, READ_NO_SNP, line_address(530));
  endtask

  // TARGETS

  task automatic latency();
    int accepted;
    int answered;
    mode_t mode;
    mode = MODE_RESET;
    set_mode(mode);
    env.drain();
    env.mesh.credits_frozen = 0;
    fork
      write_line(0, WRITE_UNIQUE_FULL, line_address(700));
      begin
        wait (env.vif.mon.rxreq_flit_valid);
        accepted = env.cycle;
        wait (env.vif.mon.txrsp_flit_valid && env.vif.mon.txrsp_flit.opcode == COMP_DBID_RESP);
        answered = env.cycle;
      end
    join
    $display("latency: CompDBIDResp %0d cycles after the request", answered - accepted);
    if (answered - accepted > 8)
      env.error($sformatf("latency %0d cycles, target 8", answered - accepted));
  endtask

  // WriteBackFull from 8 RNs hitting the SLC, 40-cycle memory. Each RN works like an L2
  // over 64 lines of its own, half of them held dirty. A worker writes back the RN's
  // oldest dirty line, then takes back with ReadUnique the line written back longest ago
  // and stores the whole line. A read hit leaves the SLC copy as it is, so every line
  // stays in the SLC and every WriteBackFull hits once warm. Sixteen workers per RN share
  // the RN's limit of 8 requests in flight (+outstanding=N sets it).
  //
  // The run is warm once the warm-up has written back every line of the working set.
  // From then on the pass outcome of every WriteBackFull is counted in the design, and
  // the run fails on a miss, on a count that differs from the WriteBackFull requests the
  // workers completed, and on a figure under the target.
  task automatic bandwidth();
    localparam int Lines = 64;
    localparam int Workers = 16;
    localparam real Target = 0.9;
    logic [ADDR_W-1:0] dirty[8][$];
    logic [ADDR_W-1:0] written[8][$];  // written back, oldest first
    tb_flag measured;
    int limit;
    int write_backs;
    int warm[2];
    int passes;
    real figure;
    env.settings.sn_fixed_latency = 1;
    env.settings.sn_latency_min = 40;
    env.settings.rn_delay_max = 0;
    env.settings.rx_latency_max = 0;

    // WARM UP
    // Every line is written back once, so the SLC holds it, and half are taken back
    fork
      begin
        for (int rn = 0; rn < 8; rn++)
        fork
          automatic int node = rn;
          for (int index = 0; index < Lines; index++) begin
            logic [ADDR_W-1:0] addr;
            addr = line_address(800 + node * Lines + index);
            make_dirty(node, addr);
            request(node, WRITE_BACK_FULL, addr);
            if (index % 2 == 0) written[node].push_back(addr);
            else begin
              take_line(node, addr);
              dirty[node].push_back(addr);
            end
          end
        join_none
        wait fork;
      end
    join
    env.drain();
    if (!$value$plusargs("outstanding=%d", limit)) limit = 8;
    for (int rn = 0; rn < 8; rn++) env.rns[rn].outstanding_limit = limit;
    warm[0] = checks.cover_count("write_back_full_slc_hits");
    warm[1] = checks.cover_count("write_back_full_slc_misses");
    write_backs = 0;

    measured = new();
    fork
      begin
        // Window opens with the first RXREQ flit
        wait (env.vif.mon.rxreq_flit_valid);
        reach.measure_bandwidth(20000, figure);
        measured.value = 1;
      end
      begin
        for (int rn = 0; rn < 8; rn++)
        for (int worker = 0; worker < Workers; worker++)
        fork
          automatic int node = rn;
          while (!measured.value) begin
            logic [ADDR_W-1:0] victim;
            victim = dirty[node].pop_front();
            request(node, WRITE_BACK_FULL, victim);
            write_backs++;
            written[node].push_back(victim);
            victim = written[node].pop_front();
            take_line(node, victim);
            dirty[node].push_back(victim);
          end
        join_none
        wait fork;
      end
    join
    for (int rn = 0; rn < 8; rn++) env.rns[rn].outstanding_limit = 0;

    // WARM RUN CHECKS
    passes = checks.cover_count("write_back_full_slc_hits") - warm[0]
        + checks.cover_count("write_back_full_slc_misses") - warm[1];
    $display("bandwidth: %0d WriteBackFull after the warm-up, %0d SLC misses", write_backs,
             checks.cover_count("write_back_full_slc_misses") - warm[1]);
    if (checks.cover_count("write_back_full_slc_misses") != warm[1])
      env.error($sformatf("bandwidth: %0d WriteBackFull missed the SLC after the warm-up",
                          checks.cover_count("write_back_full_slc_misses") - warm[1]));
    else env.scoreboard.checks++;
    if (passes != write_backs)
      env.error($sformatf("bandwidth: %0d WriteBackFull passes seen for %0d WriteBackFull",
                          passes, write_backs));
    else env.scoreboard.checks++;
    if (figure < Target)
      env.error($sformatf("bandwidth: %0.3f beats a cycle, under the target of %0.1f", figure,
                          Target));
    else env.scoreboard.checks++;
  endtask

  // ReadUnique, then a store of the whole line
  task automatic take_line(int rn, logic [ADDR_W-1:0] addr);
    line_addr_t line;
    line = line_of(addr);
    request(rn, READ_UNIQUE, addr);
    if (env.rns[rn].line_state(line) inside {RN_UC, RN_UD}) begin
      env.rns[rn].state[line] = RN_UD;
      env.rns[rn].cache[line] = tb_random::line();
    end else env.error($sformatf("RN%0d holds line %h in %s after ReadUnique", rn, line,
                                 env.rns[rn].line_state(line).name()));
  endtask

  // R5: WRITEDATACANCEL ON PERSIST WRITES

  // The owner's dirty data must reach memory before Persist or CompPersist
  task automatic persist_cancel_dirty_owner();
    mode_t mode;
    for (int variant = 0; variant < 4; variant++) begin
      mode = MODE_RESET;
      mode.rsp_combined = variant[0];
      mode.persist_from_sn = variant[1];
      env.drain();
      set_mode(mode);
      make_dirty(0, line_address(900 + variant));
      request(1, WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP, line_address(900 + variant), tb_random::line(),
              1);
      request(2, READ_ONCE, line_address(900 + variant));
    end
  endtask

  // A dirty SLC copy under a cancelled persist write goes down before the CMO
  task automatic persist_cancel_dirty_slc();
    mode_t mode;
    for (int variant = 0; variant < 4; variant++) begin
      mode = MODE_RESET;
      mode.rsp_combined = variant[0];
      mode.persist_from_sn = variant[1];
      env.drain();
      set_mode(mode);
      write_line(0, WRITE_UNIQUE_FULL, line_address(910 + variant));
      request(1, WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP, line_address(910 + variant), tb_random::line(0),
              1);
      request(2, READ_ONCE, line_address(910 + variant));
    end
  endtask

  // R7: UNDONE ALLOCATIONS

  // Fills one SLC set with dirty lines, so the next allocation there takes a dirty victim
  task automatic fill_set_dirty(int first);
    for (int way = 0; way < 16; way++)
      write_line(way % cfg.rn_count, WRITE_UNIQUE_FULL, same_slc_set(first + way));
    env.drain();
  endtask

  // Known memory content for a line, written past the SLC
  task automatic write_memory_line(int rn, logic [ADDR_W-1:0] addr);
    alloc_policy_t alloc;
    alloc = ALLOC_RESET;
    alloc.write_no_snp = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));
    request(rn, WRITE_NO_SNP_FULL, addr, tb_random::line());
    env.drain();
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  // WriteUniqueFull misses, allocates over a dirty victim and is cancelled
  task automatic cancel_allocating_miss();
    logic [ADDR_W-1:0] target;
    target = same_slc_set(40);
    write_memory_line(1, target);
    fill_set_dirty(20);
    request(0, WRITE_UNIQUE_FULL, target, tb_random::line(), 1);
    env.drain();
    request(2, READ_ONCE, target);
    request(3, READ_SHARED, target);
  endtask

  // WriteBackFull allocates on a miss, then its data comes with Resp I
  task automatic copy_back_resp_i_miss();
    logic [ADDR_W-1:0] target;
    alloc_policy_t alloc;
    target = same_slc_set(60);
    write_memory_line(1, target);
    alloc = ALLOC_RESET;
    alloc.read_fill = 0;
    env.apb_write(REG_ALLOC, 32'(alloc));
    request(0, READ_UNIQUE, target);
    env.drain();
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
    fill_set_dirty(70);
    env.rns[0].drop_before_data[line_of(target)] = 1;
    request(0, WRITE_BACK_FULL, target);
    env.drain();
    request(2, READ_ONCE, target);
  endtask

  // PARITY AND POISON

  function tb_data_fault_t no_fault();
    tb_data_fault_t fault;
    fault.parity_flip = '{default: '0};
    fault.err_beat = '{default: 0};
    fault.poison = '0;
    return fault;
  endfunction

  task automatic count_records(err_type_e err_type, int expected);
    int found;
    env.sweep_records();
    found = 0;
    foreach (env.records[index]) if (env.records[index].err_type == err_type) found++;
    if (found != expected)
      env.error($sformatf("%0d %s records, expected %0d", found, err_type.name(), expected));
    else env.scoreboard.checks++;
  endtask

  // Bad parity poisons its word, or only logs with parity_poison clear, and a byte
  // whose enable is clear is not checked
  task automatic parity_rxdat();
    tb_data_fault_t fault;
    tb_line_t partial;
    fault = no_fault();
    fault.parity_flip[0][9] = 1'b1;
    env.rns[0].write_fault[line_of(line_address(950))] = fault;
    write_line(0, WRITE_UNIQUE_FULL, line_address(950));
    request(1, READ_ONCE, line_address(950));
    env.drain();
    count_records(ERR_PARITY, 1);
    env.apb_write(REG_POISON_POLICY, 32'h2);
    fault = no_fault();
    fault.parity_flip[1][31] = 1'b1;
    env.rns[0].write_fault[line_of(line_address(951))] = fault;
    write_line(0, WRITE_UNIQUE_FULL, line_address(951));
    request(1, READ_ONCE, line_address(951));
    env.drain();
    count_records(ERR_PARITY, 2);
    env.apb_write(REG_POISON_POLICY, 32'h3);
    partial = tb_random::line();
    partial.valid[5] = 1'b0;
    fault = no_fault();
    fault.parity_flip[0][5] = 1'b1;
    env.rns[0].write_fault[line_of(line_address(952))] = fault;
    request(0, WRITE_UNIQUE_PTL, line_address(952), partial);
    request(1, READ_ONCE, line_address(952));
    env.drain();
    count_records(ERR_PARITY, 2);
  endtask

  // Dirty snoop data with a poisoned word, and with RespErr DERR on one beat. Poisoned
  // data that an RN sends on, also after Home gave it out poisoned, is logged per beat.
  task automatic poison_snoop_data();
    tb_data_fault_t fault;
    int poisoned_beats;
    poisoned_beats = 0;
    fork
      count_poisoned_beats(poisoned_beats);
    join_none
    make_dirty(0, line_address(960));
    fault = no_fault();
    fault.poison[2] = 1'b1;
    env.rns[0].snoop_fault[line_of(line_address(960))] = fault;
    request(1, READ_SHARED, line_address(960));
    request(2, READ_ONCE, line_address(960));
    make_dirty(3, line_address(961));
    fault = no_fault();
    fault.err_beat[1] = 1;
    env.rns[3].snoop_fault[line_of(line_address(961))] = fault;
    request(4, READ_UNIQUE, line_address(961));
    request(5, READ_ONCE, line_address(961));
    env.drain();
    if (poisoned_beats < 2) env.error($sformatf("%0d poisoned beats on RXDAT", poisoned_beats));
    count_records(ERR_POISON, poisoned_beats);
  endtask

  // A sharing snoop takes the owner's dirty line, with a poisoned word, ahead of the owner's
  // CopyBack. The CopyBack data then comes with Resp SC and is dropped, so the poisoned copy
  // at Home must reach memory or stay in the SLC poisoned, whether the CMO reaches Home or
  // memory.
  task automatic poison_clean_copy_back();
    req_opcode_e copy_backs[$] = '{WRITE_BACK_FULL_CLEAN_SH, WRITE_CLEAN_FULL_CLEAN_SH,
                                   WRITE_BACK_FULL_CLEAN_SH_PER_SEP, WRITE_BACK_FULL};
    req_opcode_e reads[$] = '{READ_CLEAN, READ_SHARED};
    tb_data_fault_t fault;
    mode_t mode;
    int clean_beats;
    int poisoned_beats;
    int variants;
    clean_beats = 0;
    poisoned_beats = 0;
    variants = 0;
    fork
      count_clean_copy_back_beats(clean_beats);
      count_poisoned_beats(poisoned_beats);
    join_none
    env.rns[0].snoop_keeps_shared = 1;
    foreach (copy_backs[copy_back])
    for (int variant = 0; variant < 4; variant++) begin
      logic [ADDR_W-1:0] addr;
      addr = line_address(980 + variants);
      env.drain();
      mode = MODE_RESET;
      mode.observer = variant[0];
      set_mode(mode);
      make_dirty(0, addr);
      fault = no_fault();
      fault.poison[5] = 1'b1;
      env.rns[0].snoop_fault[line_of(addr)] = fault;
      fork
        request(1, reads[variant/2], addr);
        begin
          wait_for_request(1, addr);
          request(0, copy_backs[copy_back], addr);
        end
      join
      request(2, READ_ONCE, addr);
      variants++;
      env.drain();
      env.sweep_records();
    end
    env.rns[0].snoop_keeps_shared = 0;
    set_mode(MODE_RESET);
    if (clean_beats != 2 * variants)
      env.error($sformatf("%0d clean CopyBack beats, expected %0d", clean_beats, 2 * variants));
    else env.scoreboard.checks++;
    if (poisoned_beats < variants)
      env.error($sformatf("%0d poisoned beats on RXDAT, expected %0d or more", poisoned_beats,
                          variants));
    count_records(ERR_POISON, poisoned_beats);
  endtask

  // Returns once an RN's request for the line has been seen at RXREQ
  task automatic wait_for_request(int rn, logic [ADDR_W-1:0] addr);
    do @(env.vif.mon);
    while (!(env.vif.mon.rxreq_flit_valid && env.vif.mon.rxreq_flit.src_id == NODE_ID_W'(rn) &&
             line_of(env.vif.mon.rxreq_flit.addr) == line_of(addr)));
  endtask

  task automatic count_clean_copy_back_beats(ref int beats);
    forever begin
      @(env.vif.mon);
      if (env.vif.mon.rxdat_flit_valid && env.vif.mon.rxdat_flit.opcode == COPY_BACK_WR_DATA &&
          env.vif.mon.rxdat_flit.resp inside {RESP_UC, RESP_SC})
        beats++;
    end
  endtask

  // SF DOUBLE-BIT ERROR

  task automatic sf_double_bit();
    if (env.ram_backdoor == null) begin
      needs_backdoor("SF way corruption");
      return;
    end
    request(0, READ_SHARED, line_address(970));
    request(1, READ_SHARED, line_address(970));
    if (!env.ram_backdoor.flip_sf_way(line_of(line_address(970)), 2)) begin
      env.error("SF backdoor found no way for the line");
      return;
    end
    $display("sf_double_bit: %s", ram().last.describe());
    env.model.mark_imprecise(env.model.sf_set_of(line_of(line_address(970))));
    begin
      tb_line_state state;
      state = env.model.line_state(line_of(line_address(970)));
      state.presence = '0;
      state.owner_valid = 0;
    end
    request(2, READ_UNIQUE, line_address(970));
    env.drain();
    expect_records(ERR_SF_UE, line_of(line_address(970)), 1);
  endtask

  // RECOVERY

  // Random traffic with faults on 0.5% of data messages and SN requests, and SRAM
  // flips in every array on 0.5% of the transactions, about 1% of transactions in all.
  // Every fault must leave its record, and every request it hits must end within
  // 4,096 cycles of the later of its issue and the fault.
  task automatic recovery(int count, int pool, string label = "recovery");
    if (ram() == null) env.error("SRAM flips need the RAM backdoor");
    env.settings.fault_permille = 5;
    fork
      env.poll_records();
    join_none
    fork
      random_traffic(count, pool);
      if (ram() != null) ram_fault_thread(count / 200 > 10 ? count / 200 : 10, 0, 1);
    join
    add_missing_data_faults();
    add_missing_sn_faults();
    env.settings.fault_permille = 0;
    env.drain();
    env.polling = 0;
    repeat (200) @(env.vif.cb);
    check_late_sn_timeouts();
    check_fault_log(label);
  endtask

  `include "jun_tb_tests_recovery.svh"
endclass
