// REACH TESTS

class jun_reach_tests;
  jun_env   env;
  jun_tests tests;
  jun_cfg_t cfg;

  localparam logic [31:0] ID_VALUE = 32'h4A55_4E48;
  localparam logic [31:0] WDOG_TICK_RESET = 32'h10;

  function new(jun_env env, jun_tests tests);
    this.env = env;
    this.tests = tests;
    cfg = env.cfg;
  endfunction

  task automatic run(string name);
    case (name)
      "random_carried": random_carried(tests.transactions(2000), 64);
      "reset_first_cycle": reset_first_cycle();
      "reset_carried_traffic": reset_carried_traffic();
      "tx_credit_edges": tx_credit_edges();
      default: env.error($sformatf("no test named %s", name));
    endcase
  endtask

  // Flows the slice carries today: no CMO and no Write Zero
  function bit carried(req_opcode_e opcode);
    return op_info(opcode).cmo == CMO_NONE && op_info(opcode).flow != FLOW_WRITE_ZERO;
  endfunction

  task automatic random_carried(int count, int pool);
    int cancel_percent;
    cancel_percent = env.settings.cancel_percent;
    env.settings.cancel_percent = 0;
    tests.carried_only = 1;
    tests.random_traffic(count, pool);
    env.settings.cancel_percent = cancel_percent;
    tests.carried_only = 0;
  endtask

  // EVENT COUNTERS

  localparam logic [11:0] EVT_CTRL = 12'h200;
  localparam string EVENT_NAMES[8] = '{
      "cycles",
      "passes",
      "pick_idle",
      "hazard_stalls",
      "replays",
      "requests",
      "retries",
      "grants"
  };

  // Clears every counter and leaves counting enabled
  task automatic clear_events();
    env.apb_write(EVT_CTRL, 32'h3);
  endtask

  task automatic read_events(output int unsigned counts[string]);
    foreach (EVENT_NAMES[index]) begin
      logic [31:0] value;
      bit slverr;
      env.apb_read(EVT_CTRL + 12'(4 * (index + 1)), value, slverr);
      if (slverr) env.error($sformatf("event counter %s: pslverr", EVENT_NAMES[index]));
      counts[EVENT_NAMES[index]] = value;
    end
  endtask

  // BANDWIDTH

  localparam string PORTS[6] = '{"RXREQ", "RXRSP", "RXDAT", "TXRSP", "TXDAT", "TXSNP"};
  localparam string SLC_OUTCOMES[4] = '{
      "write_back_full_slc_hits",
      "write_back_full_slc_misses",
      "read_unique_slc_hits",
      "read_unique_slc_misses"
  };
  localparam string SLC_WAITS[5] = '{
      "slc_port_blocked",
      "slc_fetch_blocked",
      "slc_write_line_waits",
      "slc_read_return_waits",
      "slc_bank_empty"
  };

  // Counts RXDAT beats of CopyBack data over a window, with what each resource did in
  // it. A request's response time runs from its RXREQ flit to the first TXRSP flit for
  // it (a RetryAck excluded), or to the first TXDAT flit for a read. Only WriteBackFull
  // and ReadUnique may arrive in the window, so every CopyBack beat counted is
  // WriteBackFull data. SLC hits and misses are the pass outcomes in the design between
  // the window's ends.
  task automatic measure_bandwidth(int window, output real figure);
    int copy_back_beats;
    int other_requests;
    longint live_sum;
    int live_max;
    longint same_line_sum;
    int port_flits[string];
    int bank_lines[4];
    int bank_reads[4];
    int slc_outcomes[string];
    int slc_waits[string];
    string busiest_port;
    int busiest_bank;
    int tracker_start[2];
    int unsigned events[string];
    int mesh_start[string];
    int arrival[int];
    int in_flight_sum;
    int responses;
    longint response_sum;
    int response_max;
    int reads;
    longint read_sum;
    int read_max;
    int beats;
    int requests;
    int retries;
    int rxdat_waits;
    int rxreq_waits;
    int empty;
    string limit;

    mesh_start["beats"] = env.mesh.rxdat_beats;
    mesh_start["requests"] = env.mesh.rxreq_flits;
    mesh_start["txrsp"] = env.mesh.txrsp_flits;
    mesh_start["retries"] = env.mesh.retry_acks;
    mesh_start["rxreq_waits"] = env.mesh.rxreq_credit_waits;
    mesh_start["rxdat_waits"] = env.mesh.rxdat_credit_waits;
    mesh_start["empty"] = env.mesh.rxdat_empty;
    mesh_start["held"] = env.mesh.rxdat_credits_held;
    foreach (SLC_OUTCOMES[index])
      slc_outcomes[SLC_OUTCOMES[index]] = tests.checks.cover_count(SLC_OUTCOMES[index]);
    foreach (SLC_WAITS[index]) slc_waits[SLC_WAITS[index]] = tests.checks.cover_count(SLC_WAITS[index]);
    clear_events();
    tracker_start[0] = tests.checks.cover_count("tracker_entry_cycles");
    tracker_start[1] = tests.checks.cover_count("tracker_full_cycles");
    in_flight_sum = 0;
    responses = 0;
    response_sum = 0;
    response_max = 0;
    reads = 0;
    read_sum = 0;
    read_max = 0;
    copy_back_beats = 0;
    other_requests = 0;
    live_sum = 0;
    live_max = 0;
    same_line_sum = 0;
    bank_lines = '{default: 0};
    bank_reads = '{default: 0};
    foreach (PORTS[index]) port_flits[PORTS[index]] = 0;
    for (int cycle = 0; cycle < window; cycle++) begin
      int key;
      int per_line[line_addr_t];
      @(env.vif.mon);
      foreach (env.rns[rn]) in_flight_sum += env.rns[rn].outstanding.size();

      // tracker entries and those waiting behind an older one of their line
      live_sum += env.model.live_count();
      if (env.model.live_count() > live_max) live_max = env.model.live_count();
      foreach (env.model.live[index]) per_line[env.model.live[index].line]++;
      foreach (per_line[line]) same_line_sum += per_line[line] - 1;

      port_flits["RXREQ"] += env.vif.mon.rxreq_flit_valid;
      port_flits["RXRSP"] += env.vif.mon.rxrsp_flit_valid;
      port_flits["RXDAT"] += env.vif.mon.rxdat_flit_valid;
      port_flits["TXRSP"] += env.vif.mon.txrsp_flit_valid;
      port_flits["TXDAT"] += env.vif.mon.txdat_flit_valid;
      port_flits["TXSNP"] += env.vif.mon.txsnp_flit_valid;
      if (env.vif.mon.rxdat_flit_valid && env.vif.mon.rxdat_flit.opcode == COPY_BACK_WR_DATA)
        copy_back_beats++;
      if (env.vif.mon.rxreq_flit_valid) begin
        if (env.vif.mon.rxreq_flit.opcode == WRITE_BACK_FULL)
          bank_lines[env.vif.mon.rxreq_flit.addr[LINE_OFFSET_W+:2]]++;
        else if (env.vif.mon.rxreq_flit.opcode == READ_UNIQUE)
          bank_reads[env.vif.mon.rxreq_flit.addr[LINE_OFFSET_W+:2]]++;
        else other_requests++;
      end
      if (env.vif.mon.rxreq_flit_valid)
        arrival[{env.vif.mon.rxreq_flit.src_id, env.vif.mon.rxreq_flit.txn_id}] = cycle;
      if (env.vif.mon.txrsp_flit_valid && env.vif.mon.txrsp_flit.opcode != PCRD_GRANT) begin
        key = {env.vif.mon.txrsp_flit.tgt_id, env.vif.mon.txrsp_flit.txn_id};
        if (env.vif.mon.txrsp_flit.opcode == RETRY_ACK) arrival.delete(key);
        else if (arrival.exists(key)) begin
          responses++;
          response_sum += cycle - arrival[key];
          if (cycle - arrival[key] > response_max) response_max = cycle - arrival[key];
          arrival.delete(key);
        end
      end
      if (env.vif.mon.txdat_flit_valid) begin
        key = {env.vif.mon.txdat_flit.tgt_id, env.vif.mon.txdat_flit.txn_id};
        if (arrival.exists(key)) begin
          reads++;
          read_sum += cycle - arrival[key];
          if (cycle - arrival[key] > read_max) read_max = cycle - arrival[key];
          arrival.delete(key);
        end
      end
    end
    read_events(events);
    foreach (SLC_OUTCOMES[index])
      slc_outcomes[SLC_OUTCOMES[index]] = tests.checks.cover_count(SLC_OUTCOMES[index])
          - slc_outcomes[SLC_OUTCOMES[index]];
    foreach (SLC_WAITS[index])
      slc_waits[SLC_WAITS[index]] = tests.checks.cover_count(SLC_WAITS[index])
          - slc_waits[SLC_WAITS[index]];

    beats = copy_back_beats;
    if (other_requests != 0)
      env.error($sformatf(
                "bandwidth: %0d requests other than WriteBackFull and ReadUnique in the window",
                other_requests
                ));
    busiest_port = "RXREQ";
    foreach (port_flits[port]) if (port_flits[port] > port_flits[busiest_port]) busiest_port = port;
    busiest_bank = 0;
    foreach (bank_lines[bank])
      if (bank_lines[bank] + bank_reads[bank] > bank_lines[busiest_bank] + bank_reads[busiest_bank])
        busiest_bank = bank;
    requests = env.mesh.rxreq_flits - mesh_start["requests"];
    retries = env.mesh.retry_acks - mesh_start["retries"];
    rxdat_waits = env.mesh.rxdat_credit_waits - mesh_start["rxdat_waits"];
    rxreq_waits = env.mesh.rxreq_credit_waits - mesh_start["rxreq_waits"];
    empty = env.mesh.rxdat_empty - mesh_start["empty"];
    figure = real'(beats) / window;

    // RXDAT waits on its credits when the write buffer holds back room, and on the
    // RNs otherwise. Entries hold the tracker until their SLC access is done, so a
    // request port held on a full bank queue comes ahead of the retries it causes. The
    // RNs wait on retries when the tracker is full, or on slow answers when responses
    // take long with the pick stage often idle or stalled.
    if (rxdat_waits > window / 10) limit = "RXDAT credits held back by the write buffer";
    else if (slc_waits["slc_port_blocked"] > window / 10)
      limit = "SLC data banks, whose full queues hold the shared request port";
    else if (env.mesh.txrsp_flits - mesh_start["txrsp"] > window * 9 / 10)
      limit = $sformatf("TXRSP, of whose flits %0d are RetryAck and PCrdGrant", 2 * retries);
    else if (retries > window / 100) limit = "tracker entries (RetryAck)";
    else if (events["hazard_stalls"] > events["cycles"] / 10)
      limit = "pick stage set and bank hazards";
    else if (responses > 0 && response_sum / responses > 16 && events["pick_idle"] > events["cycles"] / 5)
      limit = "slow answers with the pick stage idle, so requests wait outside the pick";
    else if (responses > 0 && response_sum / responses > 16) limit = "pick stage throughput";
    else limit = "requests in flight at the RNs";

    $display(
        "bandwidth: %0d RXDAT beats of WriteBackFull data in 20,000 cycles, %0d RXDAT beats in all",
        beats, env.mesh.rxdat_beats - mesh_start["beats"]);
    $display(
        "bandwidth: %0.3f beats a cycle, target 0.9, %0d WriteBackFull SLC hits and %0d misses, limited by %s",
        figure, slc_outcomes["write_back_full_slc_hits"], slc_outcomes["write_back_full_slc_misses"],
        limit);
    $display("bandwidth: %0d ReadUnique SLC hits and %0d misses",
             slc_outcomes["read_unique_slc_hits"], slc_outcomes["read_unique_slc_misses"]);
    $display(
        "bandwidth: ports %0d RXREQ flits, %0d TXRSP flits, %0d retries, %0.1f requests in flight",
        requests, env.mesh.txrsp_flits - mesh_start["txrsp"], retries,
        real'(in_flight_sum) / window);
    $display("bandwidth: response time %0.1f cycles on average, %0d at most, over %0d requests",
             responses ? real'(response_sum) / responses : 0.0, response_max, responses);
    $display("bandwidth: read data %0.1f cycles after the request on average, %0d at most, over %0d reads",
             reads ? real'(read_sum) / reads : 0.0, read_max, reads);
    $display(
        "bandwidth: RXDAT %0d cycles waiting on a credit, %0d with nothing queued, %0.1f credits held",
        rxdat_waits, empty, real'(env.mesh.rxdat_credits_held - mesh_start["held"]) / window);
    $display("bandwidth: RXREQ %0d cycles waiting on a credit", rxreq_waits);
    $display(
        "bandwidth: SLC data request port blocked %0d cycles, dbuf line fetch blocked %0d cycles",
        slc_waits["slc_port_blocked"], slc_waits["slc_fetch_blocked"]);
    $display(
        "bandwidth: SLC data bank heads over all banks, %0d cycles a write waits for its line, %0d a read for the return register, %0d queues empty",
        slc_waits["slc_write_line_waits"], slc_waits["slc_read_return_waits"],
        slc_waits["slc_bank_empty"]);
    $display(
        "bandwidth: events %0d cycles, %0d passes, %0d idle picks, %0d hazard stalls, %0d replays, %0d requests",
        events["cycles"], events["passes"], events["pick_idle"], events["hazard_stalls"],
        events["replays"], events["requests"]);
    $display("bandwidth: tracker %0.1f entries valid on average, full in %0d cycles",
             real'(tests.checks.cover_count("tracker_entry_cycles") - tracker_start[0]) / window,
             tests.checks.cover_count("tracker_full_cycles") - tracker_start[1]);
    $display(
        "bandwidth: at the ports %0.1f transactions live on average, %0d at most, %0.2f waiting on an older one of their line",
        real'(live_sum) / window, live_max, real'(same_line_sum) / window);
    $display(
        "bandwidth: busiest port %s at %0.3f flits a cycle (RXREQ %0d, RXRSP %0d, RXDAT %0d, TXRSP %0d, TXDAT %0d, TXSNP %0d)",
        busiest_port, real'(port_flits[busiest_port]) / window, port_flits["RXREQ"],
        port_flits["RXRSP"], port_flits["RXDAT"], port_flits["TXRSP"], port_flits["TXDAT"],
        port_flits["TXSNP"]);
    $display(
        "bandwidth: busiest SLC data bank %0d with %0.3f accesses a cycle, of at most 0.5 (writes %0d %0d %0d %0d, reads %0d %0d %0d %0d)",
        busiest_bank, real'(bank_lines[busiest_bank] + bank_reads[busiest_bank]) / window,
        bank_lines[0], bank_lines[1], bank_lines[2], bank_lines[3], bank_reads[0], bank_reads[1],
        bank_reads[2], bank_reads[3]);
  endtask

  // RESET

  function void check(bit good, string text);
    if (good) env.scoreboard.checks++;
    else env.error(text);
  endfunction

  // Cycles the init sweep may take at most
  function int sweep_bound();
    int data_rows;
    data_rows = 2 * cfg.slc_sets * cfg.slc_ways / cfg.slc_data_banks;
    return (cfg.sf_sets > data_rows ? cfg.sf_sets : data_rows) + 16;
  endfunction

  // Resets the slice and accesses it in the first cycles it allows. Requests are
  // queued before the release, so each goes in the cycle after its first credit.
  task automatic reset_and_check();
    int edge_count;
    int last_not_done;
    int first_done;
    int first_credit[5];
    int credit_count[5];
    bit tx_early;
    bit pready_seen[8];
    tb_flag watching;
    logic [31:0] data;
    bit slverr;

    env.reset();
    edge_count = 0;
    last_not_done = -1;
    first_done = -1;
    first_credit = '{default: -1};
    credit_count = '{default: 0};
    tx_early = 0;
    watching = new();
    watching.value = 1;
    fork
      // Port sampling, edge 1 being the first edge with rst_n high
      while (watching.value) begin
        logic [4:0] credit;
        @(env.vif.cb);
        if (!env.vif.rst_n) continue;
        edge_count++;
        if (edge_count < 8) pready_seen[edge_count] = env.vif.cb.pready;
        credit = {
          env.vif.cb.rxreq_credit_return,
          env.vif.cb.rxrsp_credit_return,
          env.vif.cb.rxdat_credit_return,
          env.vif.cb.sn_rxrsp_credit_return,
          env.vif.cb.sn_rxdat_credit_return
        };
        foreach (first_credit[channel])
        if (credit[4-channel]) begin
          if (first_credit[channel] < 0) first_credit[channel] = edge_count;
          credit_count[channel]++;
        end
        if (first_done < 0 && (env.vif.cb.txrsp_flit_valid || env.vif.cb.txdat_flit_valid ||
                               env.vif.cb.txsnp_flit_valid || env.vif.cb.sn_txreq_flit_valid ||
                               env.vif.cb.sn_txdat_flit_valid))
          tx_early = 1;
      end
    join_none

    // A write in the first cycle after the release, then reads during the sweep
    env.apb_write(REG_WDOG_TICK, 32'h21);
    env.apb_read(REG_WDOG_TICK, data, slverr);
    check(data == 32'h21 && !slverr, $sformatf("WDOG_TICK written in the first cycle reads %h", data
          ));
    env.apb_read(REG_ID, data, slverr);
    check(data == ID_VALUE && !slverr, $sformatf("ID reads %h during the sweep", data));

    // Requests wait in the mesh for the first credits
    fork
      tests.write_line(0, WRITE_UNIQUE_FULL, tests.line_address(1000));
      tests.request(1, READ_SHARED, tests.line_address(1001));
      tests.make_dirty(1 + cfg.rn_count / 2, tests.line_address(1002));
    join_none

    // STATUS back to back until init_done
    for (int tries = 0; tries < 4 * sweep_bound(); tries++) begin
      env.apb_read(REG_STATUS, data, slverr);
      if (data[0]) begin
        first_done = edge_count;
        break;
      end
      last_not_done = edge_count;
    end
    check(first_done >= 0, "init_done never read 1");

    // The first access after the sweep
    env.apb_write(REG_WDOG_TICK, WDOG_TICK_RESET);
    env.apb_read(REG_WDOG_TICK, data, slverr);
    check(data == WDOG_TICK_RESET && !slverr, $sformatf(
          "WDOG_TICK written after the sweep reads %h", data));
    repeat (4 * cfg.link_depth + 32) @(env.vif.cb);
    watching.value = 0;

    // pready low before edge 3 and high from it
    check(!pready_seen[1] && !pready_seen[2] && !pready_seen[3],
          "pready high before edge 3 after the release");
    check(pready_seen[4] && pready_seen[5], "pready low after edge 3");
    check(last_not_done <= sweep_bound() + 2, $sformatf(
          "init_done still clear %0d cycles after the release, bound %0d",
          last_not_done,
          sweep_bound()
          ));
    check(!tx_early, "the slice sent a flit before the init sweep ended");
    foreach (first_credit[channel]) begin
      check(first_credit[channel] > last_not_done, $sformatf(
            "receive channel %0d: credit at edge %0d, init_done still clear at edge %0d",
            channel,
            first_credit[channel],
            last_not_done
            ));
      check(credit_count[channel] >= cfg.link_depth, $sformatf(
            "receive channel %0d: %0d credits after the sweep, link_depth %0d",
            channel,
            credit_count[channel],
            cfg.link_depth
            ));
    end
    $display("reset: init_done read at edge %0d (clear at %0d, bound %0d), first credits at %p",
             first_done, last_not_done, sweep_bound(), first_credit);
  endtask

  // A reset with the slice idle, then traffic
  task automatic reset_first_cycle();
    tests.write_line(0, WRITE_UNIQUE_FULL, tests.line_address(1010));
    tests.request(1, READ_ONCE, tests.line_address(1010));
    env.drain();
    reset_and_check();
    env.drain();
    tests.request(1, READ_ONCE, tests.line_address(1000));
    tests.request(0, READ_ONCE, tests.line_address(1002));
    random_carried(400, 32);
  endtask

  // A reset under traffic of the carried flows, then clean traffic
  task automatic reset_carried_traffic();
    int cancel_percent;
    cancel_percent = env.settings.cancel_percent;
    env.settings.cancel_percent = 0;
    tests.carried_only = 1;
    for (int round = 0; round < 2; round++) begin
      // The inner fork keeps disable fork off the environment's own threads
      fork
        begin
          fork
            tests.random_traffic(400, 32);
          join_none
          repeat (tb_random::range(200, 2000)) @(env.vif.cb);
          disable fork;
        end
      join
      env.traffic_active = 0;
      env.traffic_hold   = 0;
      reset_and_check();
      env.drain();
    end
    tests.write_line(0, WRITE_UNIQUE_FULL, tests.line_address(1020));
    tests.request(1, READ_ONCE, tests.line_address(1020));
    random_carried(400, 32);
    env.settings.cancel_percent = cancel_percent;
  endtask

  // TX CREDITS AFTER THE RELEASE

  // A lone TXRSP credit seen at edge 1 or 2 after a reset is lost, and one seen at edge 3
  // is used. No other TXRSP credit is given until writes that each want a CompDBIDResp
  // have waited, so the slice may send exactly one TXRSP flit after the credit of edge 3
  // and none after an earlier one.
  task automatic tx_credit_edges();
    for (int edge_seen = 1; edge_seen <= 3; edge_seen++) lone_tx_credit(edge_seen);
  endtask

  task automatic lone_tx_credit(int edge_seen);
    localparam int Writes = 4;
    localparam int Window = 400;
    int credit_edges[$];
    int edge_count;
    int flits;
    int flits_in_window;
    int requests_before;
    bit used;
    tb_flag watching;
    env.drain();
    env.mesh.txrsp_cap = 0;
    env.mesh.lone_txrsp_edge = edge_seen;
    env.reset();
    edge_count = 0;
    flits = 0;
    watching = new();
    watching.value = 1;
    fork
      // Edge 1 is the first edge with rst_n high. A credit pulse is read at the edge
      // from the port, as the slice samples it.
      while (watching.value) begin
        @(env.vif.cb);
        if (!env.vif.rst_n) continue;
        edge_count++;
        if (env.vif.txrsp_credit_return) credit_edges.push_back(edge_count);
        if (env.vif.cb.txrsp_flit_valid) flits++;
      end
    join_none
    env.wait_init_done();
    env.mesh.lone_txrsp_edge = 0;

    // Writes that wait for TXRSP
    requests_before = env.mesh.rxreq_flits;
    for (int index = 0; index < Writes; index++)
    fork
      automatic int node = index;
      tests.write_line(node, WRITE_UNIQUE_FULL, tests.line_address(1100 + 8 * edge_seen + node));
    join_none
    repeat (Window) @(env.vif.cb);
    flits_in_window = flits;
    used = edge_seen >= 3;
    check(env.mesh.rxreq_flits - requests_before == Writes, $sformatf(
          "credit at edge %0d: %0d of %0d writes reached the slice", edge_seen,
          env.mesh.rxreq_flits - requests_before, Writes));
    check(credit_edges.size() == 1 && credit_edges[0] == edge_seen, $sformatf(
          "TXRSP credits seen at edges %p, expected edge %0d alone", credit_edges, edge_seen));
    $display("TXRSP credit at edge %0d: credits seen at edges %p, %0d TXRSP flits in %0d cycles",
             edge_seen, credit_edges, flits_in_window, Window);
    check(flits_in_window == int'(used), $sformatf(
          "TXRSP credit at edge %0d: %0d TXRSP flits with no other credit, expected %0d",
          edge_seen, flits_in_window, int'(used)));

    // The lost credit still counts at the port checker, so the mesh keeps one place spare
    // until the next reset
    env.mesh.txrsp_cap = used ? -1 : cfg.link_depth - 1;
    env.drain();
    watching.value = 0;
    check(flits >= Writes, $sformatf(
          "credit at edge %0d: %0d TXRSP flits once credits came, expected at least %0d",
          edge_seen, flits, Writes));
  endtask
endclass
