// SET AND TRACKER PRESSURE TESTS

// One flip of an SF way or an SLC tag copy under traffic, and the first read and
// write of its row by the passes after it
class tb_set_flip;
  tb_ram_e ram;
  int bit_count;
  line_addr_t line;
  int set;
  int bank;
  int row;
  err_type_e err_type;
  int flip_edge;
  int flip_cycle;
  int read_edge = -1;
  line_addr_t finder;
  int write_edge = -1;
  string outcome;  // found, replaced, or either where the ports cannot tell the writer
  tb_rn_request affected[$];

  function string describe();
    return $sformatf("%s %0d-bit flip on line %h (set %0d) at edge %0d", ram.name(), bit_count,
                     line, set, flip_edge);
  endfunction
endclass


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

  // Lines of the SLC bank wait run, in the loaded bank and in each other bank
  localparam int BankLines = 256;
  localparam int OtherLines = 64;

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
      "slc_bank_wait": slc_bank_wait(base.transactions(3000));
      "random_set_flips": set_flips(base.transactions(2000));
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

  // SLC BANK WAIT

  // Every RN reads and writes lines of one SLC data bank, so that bank's queue stays full for
  // most of the run, while one thread per RN reads lines of the other three banks and moves the
  // port on. The checker bound into jun_wflow_down fails the run when a requester enters a bank
  // twice during another requester's wait for it. The run must also see waits that met a full
  // bank, with grants into it ahead of the waiting requester, so that the bound was under test.
  task automatic slc_bank_wait(int count);
    localparam int Threads = 4;
    localparam int Requesters = TRACKER_MAX + SF_VICTIM_MAX;
    int full_bank_waits;
    int threads;

    // WARM UP
    // Each line is taken dirty and written back, so the SLC holds it and no RN does
    fork
      begin
        for (int rn = 0; rn < cfg.rn_count; rn++) begin
          fork
            automatic int node = rn;
            begin
              for (int index = node; index < BankLines; index += cfg.rn_count) begin
                base.make_dirty(node, bank_line(0, index));
                base.request(node, WRITE_BACK_FULL, bank_line(0, index));
              end
              for (int index = node; index < 3 * OtherLines; index += cfg.rn_count) begin
                base.make_dirty(node, bank_line(1 + index % 3, index / 3));
                base.request(node, WRITE_BACK_FULL, bank_line(1 + index % 3, index / 3));
              end
            end
          join_none
        end
        wait fork;
      end
    join
    env.drain();
    full_bank_waits = jun_tb_pkg::slc_waits_full_bank;

    // TRAFFIC
    env.settings.rn_delay_max = 0;
    threads = cfg.rn_count * (Threads + 1);
    fork
      begin
        for (int rn = 0; rn < cfg.rn_count; rn++) begin
          for (int thread = 0; thread <= Threads; thread++) begin
            fork
              automatic int node = rn;
              automatic bit other = thread == Threads;
              slc_bank_thread(node, other, count / threads);
            join_none
          end
        end
        wait fork;
      end
    join
    env.drain();
    env.settings.rn_delay_max = 8;

    // CHECKS
    full_bank_waits = jun_tb_pkg::slc_waits_full_bank - full_bank_waits;
    $display("slc bank wait: %0d grants after their bank showed no room, longest wait %0d cycles, most grants into the bank ahead of one requester %0d, bound %0d",
             full_bank_waits, jun_tb_pkg::slc_wait_longest, jun_tb_pkg::slc_wait_most_passes,
             Requesters - 1);
    expect_count("grant after a wait behind a full bank", full_bank_waits);
    if (jun_tb_pkg::slc_wait_most_passes < Threads)
      env.error($sformatf("slc bank wait: at most %0d grants into a bank during one wait, the run did not load the bank",
                          jun_tb_pkg::slc_wait_most_passes));
    else env.scoreboard.checks++;
    if (jun_tb_pkg::slc_wait_most_passes > Requesters - 1)
      env.error($sformatf("slc bank wait: %0d grants into a bank during one wait, bound %0d",
                          jun_tb_pkg::slc_wait_most_passes, Requesters - 1));
    else env.scoreboard.checks++;
  endtask

  // Reads and full writes of the loaded bank, or reads of the other three banks
  task automatic slc_bank_thread(int node, bit other, int count);
    for (int index = 0; index < count; index++) begin
      int pick;
      logic [ADDR_W-1:0] addr;
      line_addr_t line;
      pick = other ? $urandom % (3 * OtherLines) : $urandom % BankLines;
      addr = other ? bank_line(1 + pick % 3, pick / 3) : bank_line(0, pick);
      line = line_of(addr);
      if (line_open.exists(node) && line_open[node].exists(line)) begin
        @(env.vif.cb);
        continue;
      end
      line_open[node][line] = 1;
      if (!other && tb_random::chance(25)) base.write_line(node, WRITE_UNIQUE_FULL, addr);
      else base.request(node, READ_ONCE, addr);
      line_open[node].delete(line);
    end
  endtask

  // Line of the given SLC data bank, counted within that bank
  function logic [ADDR_W-1:0] bank_line(int bank, int index);
    int unsigned first;
    first = int'(line_of(base.line_address(0))) % cfg.slc_data_banks;
    return base.line_address(index * cfg.slc_data_banks
        + (bank + cfg.slc_data_banks - first) % cfg.slc_data_banks);
  endfunction

  // SF AND TAG FLIPS UNDER TRAFFIC
  // Lines of their own in the SF and SLC sets of the random_sf_pressure traffic get
  // single and double flips while that traffic runs. The pass log tells which pass
  // read the row first after the flip and whether a pass that read it before wrote
  // it back first, which decides what the flip must leave.

  tb_set_flip flips[$];
  bit traffic_running;
  int flips_by_outcome[string];

  // Rows are read at the end of P0. The SF row is written at the end of P3, and the
  // tag rows at the end of P4, or up to three cycles later from the held slot.
  function bit write_follows(tb_set_flip flip, int read_edge, int write_edge);
    if (flip.ram == RAM_SF) return write_edge - read_edge == 3;
    return write_edge - read_edge >= 4 && write_edge - read_edge <= 7;
  endfunction

  function int flip_set_of(tb_ram_e ram, line_addr_t line);
    return ram == RAM_SF ? env.model.sf_set_of(line) : env.model.slc_set_of(line);
  endfunction

  // Reads of the flipped row before the flip that its first write may belong to, and
  // reads after the flip and before that write that it may belong to as well
  function void writers(tb_set_flip flip, output bit earlier, output bit later);
    earlier = 0;
    later  = 0;
    if (flip.write_edge < 0) return;
    foreach (pass_log.reads[index]) begin
      tb_pass_read_t read;
      read = pass_log.reads[index];
      if (read.edge_index >= flip.write_edge || flip_set_of(flip.ram, read.line) != flip.set)
        continue;
      if (!write_follows(flip, read.edge_index, flip.write_edge)) continue;
      if (read.edge_index <= flip.flip_edge) earlier = 1;
      else later = 1;
    end
  endfunction

  // A pass that read the row after the flip finds it. A write of the row first, by a
  // pass that read it before the flip, replaces the flipped bits unseen. A tag read
  // while such a write waits in the held slot takes the held row, not the flipped one.
  function void classify_flip(tb_set_flip flip);
    bit earlier;
    bit later;
    writers(flip, earlier, later);
    if (flip.write_edge >= 0 && (flip.read_edge < 0 || flip.write_edge < flip.read_edge)) begin
      flip.outcome = "replaced";
      if (!earlier)
        env.error($sformatf("%s: row written at edge %0d with no pass that read it %s",
                            flip.describe(), flip.write_edge,
                            flip.ram == RAM_SF ? "three edges before" : "four to seven edges before"));
    end else if (flip.ram != RAM_SF && earlier) flip.outcome = later ? "either" : "replaced";
    else flip.outcome = "found";
  endfunction

  // Requests open on the finder's line when its pass read the row
  function void note_affected(tb_set_flip flip);
    if (!env.mesh.requests_by_line.exists(flip.finder)) return;
    foreach (env.mesh.requests_by_line[flip.finder][index]) begin
      tb_rn_request request;
      request = env.mesh.requests_by_line[flip.finder][index];
      if (!request.done) flip.affected.push_back(request);
    end
  endfunction

  // The first read and the first write of the row after the flip, seen between edges
  task automatic watch_row(tb_set_flip flip, ref int next_read, input tb_ram_row_t flipped);
    while (next_read < pass_log.reads.size()) begin
      tb_pass_read_t read;
      read = pass_log.reads[next_read++];
      if (flip.read_edge >= 0 || read.edge_index <= flip.flip_edge ||
          flip_set_of(flip.ram, read.line) != flip.set)
        continue;
      flip.read_edge = read.edge_index;
      flip.finder = read.line;
      note_affected(flip);
    end
    if (flip.write_edge < 0 && base.ram().rows.peek(flip.ram, flip.bank, flip.row) != flipped)
      flip.write_edge = pass_log.edge_count;
  endtask

  // An SF double-bit flip that a pass finds invalidates the way, so the line has no
  // presence left. Its set is imprecise already.
  function void flip_found_in_model(tb_set_flip flip);
    tb_line_state state;
    if (flip.ram != RAM_SF || flip.bit_count != 2) return;
    env.model.mark_imprecise(flip.set);
    state = env.model.line_state(flip.line);
    state.presence = '0;
    state.owner_valid = 0;
  endfunction

  task automatic own_request(int rn, req_opcode_e opcode, logic [ADDR_W-1:0] addr,
                             tb_line_t data = '0, output tb_rn_request handle);
    wait (!env.traffic_hold);
    env.traffic_active++;
    base.issue(rn, opcode, addr, data, handle);
    wait (handle.done);
    env.traffic_active--;
  endtask

  // One flip of the given array on the line of index, then a read of that line.
  // Returns 0 when the line could not be flipped (its way was taken meanwhile).
  task automatic set_flip(tb_ram_e ram, int bit_count, int index, output bit flipped);
    logic [ADDR_W-1:0] addr;
    tb_set_flip flip;
    tb_rn_request handle;
    tb_ram_row_t flipped_row;
    int next_read;
    int waited;
    int own_wait;
    bit issued;
    bit own_done;
    bit resolved;
    string tally;
    addr = base.line_address(index);
    flip = new();
    flip.ram = ram;
    flip.bit_count = bit_count;
    flip.line = line_of(addr);
    flip.set = flip_set_of(ram == RAM_SF ? RAM_SF : RAM_TAG0, flip.line);
    flipped = 0;

    // The line in the SF, or dirty in the SLC with its tag written
    if (ram == RAM_SF) begin
      own_request(0, READ_SHARED, addr, '0, handle);
      for (int tries = 0; tries < 100 && !flipped; tries++) begin
        @(negedge env.vif.clk);
        flipped = base.ram().flip_sf_way(flip.line, bit_count);
      end
      flip.err_type = bit_count == 1 ? ERR_SF_CE : ERR_SF_UE;
    end else begin
      own_request(0, WRITE_UNIQUE_FULL, addr, tb_random::line(), handle);
      for (int tries = 0; tries < 300; tries++) begin
        if (env.model.lines.exists(flip.line) && env.model.lines[flip.line].slc == SLC_ST_DIRTY) break;
        @(env.vif.cb);
      end
      if (!env.model.lines.exists(flip.line) || env.model.lines[flip.line].slc != SLC_ST_DIRTY) return;
      // The tag is written once more some cycles after the data
      repeat (32) @(env.vif.cb);
      repeat (tb_random::range(0, 20)) @(negedge env.vif.clk);
      @(negedge env.vif.clk);
      flipped = base.ram().flip_slc_tag(flip.line, ram == RAM_TAG1, bit_count);
      flip.err_type = ERR_SLC_TAG;
    end
    if (!flipped) return;
    flip.flip_edge = pass_log.edge_count;
    flip.flip_cycle = env.mesh.cycle;
    flip.bank = base.ram().last.bank;
    flip.row = base.ram().last.row;
    flipped_row = base.ram().rows.peek(flip.ram, flip.bank, flip.row);
    next_read = pass_log.reads.size();
    flips.push_back(flip);

    // Resolve the flip. A row that no pass touched for a while is found by our read.
    waited = 0;
    own_wait = 8 + tb_random::range(0, 200);
    issued = 0;
    own_done = 0;
    resolved = 0;
    while (!resolved) begin
      @(negedge env.vif.clk);
      waited++;
      watch_row(flip, next_read, flipped_row);
      if (flip.write_edge >= 0 && (flip.read_edge < 0 || flip.write_edge < flip.read_edge))
        resolved = 1;
      else if (flip.read_edge >= 0 &&
               pass_log.edge_count >= (flip.read_edge > flip.flip_edge ? flip.read_edge : flip.flip_edge) + 8)
        resolved = 1;
      else if (!issued && flip.read_edge < 0 && waited >= own_wait) begin
        flip_found_in_model(flip);
        issued = 1;
        fork
          begin
            own_request(1, ram == RAM_SF ? READ_UNIQUE : READ_ONCE, addr, '0, handle);
            own_done = 1;
          end
        join_none
      end
      if (waited > 8192) begin
        env.error($sformatf("%s: no pass read or wrote the row in %0d cycles", flip.describe(), waited));
        break;
      end
    end
    classify_flip(flip);
    $display("set flip: %s, %s%s", flip.describe(), flip.outcome,
             flip.read_edge < 0 ? "" : $sformatf(", first read at edge %0d by line %h", flip.read_edge, flip.finder));
    if (!issued) begin
      if (flip.outcome == "found") flip_found_in_model(flip);
      own_request(1, ram == RAM_SF ? READ_UNIQUE : READ_ONCE, addr, '0, handle);
      own_done = 1;
    end
    wait (own_done);
    if (flip.outcome != "replaced" && handle != null) flip.affected.push_back(handle);

    // Build the key as a string. Literals of unequal length in a ?: passed to
    // $sformatf form one packed value, and Verilator prints the zero bytes that pad
    // the shorter one as spaces, so no name of the check would match.
    tally = ram == RAM_SF ? "SF" : "tag";
    tally = $sformatf("%s %0d-bit %s", tally, bit_count, flip.outcome);
    if (flip.outcome == "found" && flip.finder == flip.line) tally = {tally, " by its own read"};
    flips_by_outcome[tally]++;
  endtask

  // SF single and double, then tag single and double in either copy, in turn
  task automatic flip_thread();
    int index;
    index = 0;
    while (traffic_running && index < 400) begin
      tb_ram_e ram;
      int bit_count;
      bit flipped;
      repeat (tb_random::range(20, 200)) @(env.vif.cb);
      case (index % 4)
        0: begin ram = RAM_SF; bit_count = 1; end
        1: begin ram = RAM_SF; bit_count = 2; end
        2: begin ram = $urandom_range(1) ? RAM_TAG1 : RAM_TAG0; bit_count = 1; end
        default: begin ram = $urandom_range(1) ? RAM_TAG1 : RAM_TAG0; bit_count = 2; end
      endcase
      // Double SF flips stay in the set made imprecise before the traffic, so that no
      // request of the traffic changes class between its acceptance and its pass
      set_flip(ram, bit_count, 2000 + 2 * index + (ram == RAM_SF && bit_count == 2 ? 0 : $urandom_range(1)),
               flipped);
      index++;
    end
  endtask

  // Each flip a pass found left exactly one record on that pass's line, and each
  // request open on that line and our own read of the flipped line ended within
  // 4,096 cycles with RespErr OK or EXOKAY. No other record was written.
  task automatic check_set_flips();
    bit used[int];
    string text;
    string kinds[$] = '{"SF 1-bit", "SF 2-bit", "tag 1-bit", "tag 2-bit"};
    string outcomes[$] = '{"found", "found by its own read", "replaced", "either"};
    for (int round = 0; round < 2; round++) begin
      foreach (flips[index]) begin
        tb_set_flip flip;
        bit taken;
        flip = flips[index];
        if ((round == 0) != (flip.outcome == "found")) continue;
        if (flip.outcome == "replaced") continue;
        taken = 0;
        foreach (env.records[record]) begin
          if (taken || used.exists(record) || env.records[record].err_type != flip.err_type ||
              line_addr_t'(env.records[record].addr >> 6) != flip.finder)
            continue;
          used[record] = 1;
          taken = 1;
          if (env.records[record].source != cfg.hn_node_id)
            env.error($sformatf("%s: record source %0d", flip.describe(), env.records[record].source));
          if (env.records[record].severity != (flip.err_type == ERR_SF_UE ? SEV_DEFERRED : SEV_CORRECTED))
            env.error($sformatf("%s: record severity %s", flip.describe(),
                                env.records[record].severity.name()));
          else if (flip.err_type == ERR_SLC_TAG && env.records[record].syndrome[4])
            env.error($sformatf("%s: SLC_TAG record marks both copies failed", flip.describe()));
          else env.scoreboard.checks++;
        end
        if (!taken && flip.outcome == "found")
          env.error($sformatf("%s: no %s record on line %h, whose pass read the row at edge %0d",
                              flip.describe(), flip.err_type.name(), flip.finder, flip.read_edge));
        foreach (flip.affected[item]) begin
          tb_rn_request request;
          int start;
          request = flip.affected[item];
          start = request.issue_cycle > flip.flip_cycle ? request.issue_cycle : flip.flip_cycle;
          if (!request.done || request.done_cycle - start > 4096)
            env.error($sformatf("%s: %s on line %h not finished within 4,096 cycles", flip.describe(),
                                request.flit.opcode.name(), line_of(request.flit.addr)));
          else if (!(request.resp_err inside {RESP_ERR_OK, RESP_ERR_EXOKAY}))
            env.error($sformatf("%s: %s on line %h ended with RespErr %0d", flip.describe(),
                                request.flit.opcode.name(), line_of(request.flit.addr), request.resp_err));
          else env.scoreboard.checks++;
        end
      end
    end
    foreach (env.records[record]) begin
      if (used.exists(record)) continue;
      env.error($sformatf("%s record on line %h (severity %s) that no flip found by a pass explains",
                          env.records[record].err_type.name(), line_addr_t'(env.records[record].addr >> 6),
                          env.records[record].severity.name()));
    end

    text = "";
    foreach (flips_by_outcome[name]) text = {text, $sformatf(", %s %0d", name, flips_by_outcome[name])};
    $display("set flips: %0d flips%s", flips.size(), text);

    // Tallies under names the reach check knows
    foreach (flips_by_outcome[name]) begin
      bit known;
      known = 0;
      foreach (kinds[kind])
        foreach (outcomes[outcome])
          if (name == {kinds[kind], " ", outcomes[outcome]}) known = 1;
      if (!known) env.error($sformatf("set flips: tally \"%s\" is no kind and outcome", name));
      else env.scoreboard.checks++;
    end

    // The point of the run: every kind found by a pass of another line
    foreach (kinds[kind])
      if (!flips_by_outcome.exists({kinds[kind], " found"}))
        env.error($sformatf("no %s flip found by a pass of another line", kinds[kind]));
      else env.scoreboard.checks++;
  endtask

  task automatic set_flips(int count);
    bit flipped;
    if (base.ram() == null || pass_log == null) begin
      env.error("random_set_flips needs the RAM backdoor and the pass log");
      return;
    end
    base.sf_pressure = 2;
    fork
      env.poll_records();
    join_none

    // One SF set made imprecise on a quiet slice, found by our own read
    set_flip(RAM_SF, 2, 1998, flipped);
    if (!flipped) env.error("the first SF double flip did not land");

    traffic_running = 1;
    fork
      begin
        base.random_traffic(count, 64);
        traffic_running = 0;
      end
      flip_thread();
    join
    env.drain();
    env.polling = 0;
    repeat (200) @(env.vif.cb);
    env.sweep_records();
    check_set_flips();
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
