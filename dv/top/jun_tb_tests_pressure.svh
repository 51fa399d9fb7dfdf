// SET AND TRACKER PRESSURE TESTS

class jun_pressure_tests;
  jun_env env;
  jun_tests base;
  jun_cfg_t cfg;

  // Port counts while the traffic runs
  bit counting;
  int snoops;
  int back_invalidations;
  int most_live;
  int full_cycles;  // cycles with the shared pool of the tracker used up
  int pool_size;  // tracker entries outside the QoS reservations
  longint live_sum;
  int counted_cycles;
  int retries_start;
  int grants_start;

  // Lines with a request open, per RN, so threads of one RN never meet on a line
  bit line_open[int][line_addr_t];
  // One exclusive sequence per RN at a time, because the threads of an RN share its LPIDs
  bit exclusive_open[int];

  function new(jun_env env, jun_tests base);
    this.env = env;
    this.base = base;
    cfg = env.cfg;
    pool_size = cfg.tracker_depth;
  endfunction

  // DISPATCH

  task automatic run(string name, output bit found);
    found = 1;
    case (name)
      "random_sf_pressure": sf_pressure(base.transactions(2000), 64, 2);
      "random_tracker_pressure": tracker_pressure(base.transactions(3000), 0);
      "random_tracker_set_pressure": tracker_pressure(base.transactions(3000), 4);
      "recovery_sf_pressure": recovery_sf_pressure(base.transactions(2000));
      default: found = 0;
    endcase
  endtask

  // PORT COUNTS

  task automatic count_ports();
    counting = 1;
    snoops = 0;
    back_invalidations = 0;
    most_live = 0;
    full_cycles = 0;
    live_sum = 0;
    counted_cycles = 0;
    retries_start = env.mesh.retry_acks;
    grants_start = env.mesh.grants;
    while (counting) begin
      int live;
      @(env.vif.mon);
      if (env.vif.mon.txsnp_flit_valid) begin
        if (env.vif.mon.txsnp_flit.txn_id >= 64) back_invalidations++;
        else snoops++;
      end
      live = env.model.live_count();
      if (live > most_live) most_live = live;
      if (live >= pool_size) full_cycles++;
      live_sum += live;
      counted_cycles++;
    end
  endtask

  function void expect_count(string what, int count);
    if (count == 0) env.error($sformatf("pressure traffic sent no %s", what));
    else env.scoreboard.checks++;
  endfunction

  function void report(string label);
    $display(
        "%s: %0d snoops, %0d back-invalidations, %0d RetryAck, %0d PCrdGrant, %0d live at most, %0d on average, pool of %0d used up in %0d of %0d cycles, grant distance %0d",
        label, snoops, back_invalidations, env.mesh.retry_acks - retries_start,
        env.mesh.grants - grants_start, most_live,
        counted_cycles == 0 ? 0 : live_sum / counted_cycles, pool_size, full_cycles,
        counted_cycles, env.model.max_grant_distance);
  endfunction

  // SF SET PRESSURE

  // The pool sits in a few SF sets, each with more lines than ways, so the victim
  // buffer back-invalidates all through the run
  task automatic sf_pressure(int count, int pool, int sets);
    base.sf_pressure = sets;
    fork
      count_ports();
    join_none
    base.random_traffic(count, pool);
    env.drain();
    counting = 0;
    expect_count("back-invalidation", back_invalidations);
    expect_count("snoop", snoops);
    report("sf pressure");
  endtask

  // The recovery mix with every SN answer choice, on the same lines
  task automatic recovery_sf_pressure(int count);
    base.sf_pressure = 2;
    env.settings.sn_all_choices = 1;
    fork
      count_ports();
    join_none
    base.recovery(count, 64, "recovery_sf_pressure");
    counting = 0;
    expect_count("back-invalidation", back_invalidations);
    report("recovery sf pressure");
  endtask

  // TRACKER PRESSURE

  // Low classes carry most of the traffic, so the high ones mostly live on their
  // reservations
  function logic [QOS_W-1:0] pick_qos();
    int roll;
    roll = $urandom % 100;
    if (roll < 50) return QOS_W'($urandom % 4);
    if (roll < 75) return QOS_W'(4 + $urandom % 4);
    if (roll < 90) return QOS_W'(8 + $urandom % 4);
    return QOS_W'(12 + $urandom % 4);
  endfunction

  // Reservations of up to an eighth of the tracker per class keep the pool open
  task automatic set_reservations();
    logic [31:0] value;
    pool_size = cfg.tracker_depth;
    for (int class_id = 0; class_id < QOS_CLASSES; class_id++) begin
      value[8*class_id+:8] = 8'($urandom % (cfg.tracker_depth / 8 + 1));
      pool_size -= value[8*class_id+:8];
    end
    env.apb_write(REG_QOS_RESERVE, value);
    $display("tracker pressure: QOS_RESERVE %h", value);
  endtask

  // Several threads per RN keep more requests open than the tracker holds. With
  // sets given, the pool sits in that many SF sets, so back-invalidations and SLC
  // evictions go on beside the retries too.
  task automatic tracker_pressure(int count, int sets);
    int threads;
    int sn_latency_min;
    int sn_latency_max;
    threads = (cfg.tracker_depth + 32) / cfg.rn_count + 1;
    base.sf_pressure = sets;
    sn_latency_min = env.settings.sn_latency_min;
    sn_latency_max = env.settings.sn_latency_max;
    env.settings.sn_latency_min = 40;
    env.settings.sn_latency_max = 160;
    set_reservations();
    base.set_mode(mode_t'($urandom));
    fork
      count_ports();
    join_none
    fork
      pressure_threads(count, 128, threads);
    join
    env.drain();
    counting = 0;
    env.settings.sn_latency_min = sn_latency_min;
    env.settings.sn_latency_max = sn_latency_max;
    expect_count("RetryAck", env.mesh.retry_acks - retries_start);
    expect_count("PCrdGrant", env.mesh.grants - grants_start);
    expect_count("snoop", snoops);
    if (sets != 0) expect_count("back-invalidation", back_invalidations);
    expect_count("cycle with the tracker pool used up", full_cycles);
    if (env.model.max_grant_distance > 64)
      env.error($sformatf("grant distance %0d, target 64", env.model.max_grant_distance));
    else env.scoreboard.checks++;
    base.check_cmo_mix();
    report("tracker pressure");
  endtask

  function bit exclusive_busy(int node);
    return exclusive_open.exists(node) && exclusive_open[node];
  endfunction

  function int pick_line(int node, int pool);
    for (int tries = 0; tries < 16; tries++) begin
      int pick;
      pick = $urandom % pool;
      if (!line_open.exists(node) || !line_open[node].exists(line_of(base.line_address(pick))))
        return pick;
    end
    return -1;
  endfunction

  task automatic pressure_threads(int count, int pool, int threads);
    for (int rn = 0; rn < cfg.rn_count; rn++) begin
      for (int thread = 0; thread < threads; thread++) begin
        fork
          automatic int node = rn;
          pressure_thread(node, count / (cfg.rn_count * threads), pool);
        join_none
      end
    end
    wait fork;
  endtask

  task automatic pressure_thread(int node, int count, int pool);
    for (int index = 0; index < count; index++) begin
      int pick;
      line_addr_t line;
      rn_state_e current;
      req_opcode_e opcode;
      req_flit_t flit;
      bit cancel;
      pick = pick_line(node, pool);
      if (pick < 0) begin
        @(env.vif.cb);
        continue;
      end
      line = line_of(base.line_address(pick));
      line_open[node][line] = 1;
      current = env.rns[node].line_state(line);

      // Exclusive pairs and non-snoopable lines beside the coherent traffic. They
      // wait their turn in the RN, because its threads share the LPIDs.
      if (tb_random::chance(18)) begin
        while (exclusive_busy(node)) @(env.vif.cb);
        exclusive_open[node] = 1;
        current = env.rns[node].line_state(line);
        if (tb_random::chance(45) && current inside {RN_I, RN_SC}) begin
          base.coherence.exclusive_pair(node, base.line_address(pick), $urandom % 4);
        end else begin
          line_addr_t other;
          other = line_of(base.line_address(3000 + pick));
          if (!line_open[node].exists(other)) begin
            line_open[node][other] = 1;
            base.coherence.non_snoopable(node, base.line_address(3000 + pick));
            line_open[node].delete(other);
          end
        end
        exclusive_open[node] = 0;
        line_open[node].delete(line);
        continue;
      end

      if (current == RN_UC && tb_random::chance(40)) begin
        env.rns[node].state[line] = RN_UD;
        env.rns[node].cache[line] = tb_random::line();
        current = RN_UD;
      end
      opcode = base.pick_opcode(current);
      if (current == RN_UCE && tb_random::chance(50)) begin
        env.rns[node].state[line] = RN_UDP;
        env.rns[node].cache[line] = tb_random::line(0);
        opcode = WRITE_BACK_PTL;
      end
      flit = env.rns[node].make_request(opcode, base.line_address(pick));
      flit.qos = pick_qos();
      flit.cah = current inside {RN_UC, RN_SC} && tb_random::chance(env.settings.cah_percent);
      cancel = op_info(opcode).flow == FLOW_IMMEDIATE &&
          tb_random::chance(env.settings.cancel_percent);
      env.rns[node].transact(flit, tb_random::line(op_info(opcode).full_line), cancel);
      line_open[node].delete(line);
    end
  endtask
endclass
