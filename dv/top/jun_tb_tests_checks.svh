// STEERED MEETS, PIPELINE SLOTS AND COVERAGE HOLES

// Hit counts of the cover properties on internal signals, given by the module that
// can name them
virtual class tb_cover_counts;
  pure virtual function int count(string name);
endclass

class jun_check_tests;
  jun_env env;
  jun_tests tests;
  jun_cfg_t cfg;
  tb_cover_counts covers;

  localparam int TreeBits = WAYS - 1;

  function new(jun_env env, jun_tests tests);
    this.env = env;
    this.tests = tests;
    cfg = env.cfg;
  endfunction

  task automatic run(string name, output bit found);
    found = 1;
    case (name)
      "tag_write_slot": tag_write_slot();
      "back_invalidation_rn_timeout": back_invalidation_rn_timeout();
      "sf_victim_accepted_write": sf_victim_accepted_write();
      default: found = 0;
    endcase
  endtask

  function void check(bit good, string text);
    if (good) env.scoreboard.checks++;
    else env.error(text);
  endfunction

  function int cover_count(string name);
    if (covers == null) begin
      env.error($sformatf("cover %s cannot be read, no cover module", name));
      return 0;
    end
    return covers.count(name);
  endfunction

  // Lines of these tests sit above those of the other tests
  function logic [ADDR_W-1:0] line_address(int index);
    return tests.line_address(6000 + index);
  endfunction

  // RAM ROWS

  function tb_ram_rows rows();
    tb_ram_flipper flipper;
    if (!$cast(flipper, env.ram_backdoor) || flipper == null) begin
      env.error("no RAM backdoor");
      return null;
    end
    return flipper.rows;
  endfunction

  function int slc_set_of(line_addr_t line);
    return int'(line[SLC_SET_W-1:0]);
  endfunction

  // A tag row is sixteen ways followed by the pLRU tree
  function int tag_way_bits();
    return (rows().row_bits(RAM_TAG0) - TreeBits) / cfg.slc_ways;
  endfunction

  function tb_ram_row_t tag_row(int set_index, int copy = 0);
    return rows().peek(
        copy == 0 ? RAM_TAG0 : RAM_TAG1,
        set_index % cfg.slc_tag_banks,
        set_index / cfg.slc_tag_banks
    );
  endfunction

  function logic [TreeBits-1:0] slc_tree(int set_index);
    tb_ram_row_t row;
    row = tag_row(set_index);
    return row[cfg.slc_ways*tag_way_bits()+:TreeBits];
  endfunction

  // Way whose stored tag is the line's, or -1. The tag is found by value inside the way.
  function int slc_way_of(line_addr_t line);
    tb_ram_row_t row;
    int width;
    int way_bits;
    logic [63:0] tag;
    row = tag_row(slc_set_of(line));
    width = LINE_ADDR_W - SLC_SET_W;
    way_bits = tag_way_bits();
    tag = 64'(line >> SLC_SET_W);
    for (int way = 0; way < cfg.slc_ways; way++)
    for (int offset = 0; offset + width <= way_bits; offset++)
    if (((row >> (way * way_bits + offset)) & ((tb_ram_row_t'(1) << width) - 1)) == tb_ram_row_t'(tag))
      return way;
    return -1;
  endfunction

  // Points the SLC pLRU tree of a set at one way by flipping the path bits in both
  // tag copies. The tree carries no check bits, so the flips raise no error.
  function void steer_slc_tree(int set_index, int way);
    logic [TreeBits-1:0] tree;
    int node;
    int base;
    tree = slc_tree(set_index);
    if (plru_victim(tree, '1) == WAY_W'(way)) return;
    base = cfg.slc_ways * tag_way_bits();
    node = 0;
    for (int level = WAY_W - 1; level >= 0; level--) begin
      bit upper;
      upper = (way >> level) & 1;
      if (tree[node] != upper)
        for (int copy = 0; copy < 2; copy++)
        rows().flip(copy == 0 ? RAM_TAG0 : RAM_TAG1, set_index % cfg.slc_tag_banks,
                    set_index / cfg.slc_tag_banks, base + node);
      node = 2 * node + 1 + upper;
    end
  endfunction

  // SF VICTIM MEETS SLC VICTIM

  // Each round fills one SF set, and so one SLC set, with sixteen lines made dirty one
  // after another, then a MakeUnique of a seventeenth line takes an SF victim. Once its
  // back-invalidation is out, the SLC tree is kept pointed at the victim line's way, and
  // after a gap that differs per round a full write of a line of that SLC set in another
  // SF set allocates. The way is held from the victim-buffer pass until the victim data
  // is written, so a write that meets it there must take another way.
  task automatic steered_victim_meets(int rounds);
    fork
      begin
        for (int round = 0; round < rounds; round++) begin
          victim_meet_round(round, round);
        end
        background_stop = 1;
      end
      background_writes();
    join
    background_stop = 0;
    env.settings.rn_delay_max = 8;
    $display(
        "sf_victim_slc_meet: %0d steered rounds, %0d of them with the write meeting the held way",
        rounds, met);
    check(met > 0, "no allocation met a held SLC way, so the hold was not exercised");
  endtask

  // Full writes to other SLC sets keep the write buffer and the SLC data banks busy, so
  // the victim data waits for its write while other passes go on
  bit background_stop;
  int met;  // rounds whose write met the held way

  task automatic background_writes();
    for (int node = 0; node < 8; node++)
    fork
      automatic int writer = 8 + node;
      for (int step = 0; !background_stop; step++)
      tests.write_line(writer, WRITE_UNIQUE_FULL, line_address(3100 + node * 16 + step % 16));
    join_none
    wait fork;
  endtask

  // Runs in a process of its own, so wait fork waits only for the round's requests
  task automatic victim_meet_round(int round, int gap);
    fork
      victim_meet_steps(round, gap);
    join
  endtask

  task automatic victim_meet_steps(int round, int gap);
    logic [ADDR_W-1:0] lines[$];
    logic [ADDR_W-1:0] fresh;
    line_addr_t victim;
    int victim_way;
    int meets;
    int slc_set;
    int start;
    bit found;
    for (int way = 0; way <= cfg.sf_ways; way++)
      lines.push_back(line_address(round) + ADDR_W'(way) * 64 * ADDR_W'(cfg.sf_sets));
    slc_set = slc_set_of(line_of(lines[0]));
    env.settings.rn_delay_max = 0;
    for (int way = 0; way < cfg.sf_ways; way++) tests.make_dirty(way, lines[way]);
    repeat (64) @(env.vif.cb);

    fork
      tests.request(round + 1, MAKE_UNIQUE, lines[cfg.sf_ways]);
    join_none

    // the back-invalidation names the SF victim
    start = env.cycle;
    found = 0;
    while (!found && env.cycle - start < 2000) begin
      @(env.vif.cb);
      foreach (env.model.victim_snoops[id])
      foreach (lines[way])
      if (env.model.victim_snoops[id].line == line_of(lines[way])) begin
        victim = line_of(lines[way]);
        found  = 1;
      end
    end
    if (!found) begin
      env.error($sformatf("round %0d: no back-invalidation within 2,000 cycles", round));
      wait fork;
      return;
    end
    victim_way = slc_way_of(victim);

    if (victim_way < 0) begin
      env.error($sformatf("round %0d: SF victim %h has no SLC copy to meet", round, victim));
      wait fork;
      return;
    end

    // keep the tree on the victim's way until the write is in
    repeat (gap) begin
      steer_slc_tree(slc_set, victim_way);
      @(env.vif.cb);
    end
    fresh = lines[0] + ADDR_W'(cfg.slc_sets) * 64;
    meets = cover_count($sformatf("slc_victim_held %h", line_of(fresh)));
    fork
      tests.write_line(round + 2, WRITE_UNIQUE_FULL, fresh);
    join_none
    start = env.cycle;
    while (env.cycle - start < 64) begin
      steer_slc_tree(slc_set, victim_way);
      @(env.vif.cb);
    end
    wait fork;
    repeat (64) @(env.vif.cb);

    // A write whose pLRU choice was the held way must have allocated another one
    if (cover_count($sformatf("slc_victim_held %h", line_of(fresh))) > meets) begin
      met++;
      check(slc_way_of(line_of(fresh)) != victim_way, $sformatf(
            "round %0d: line %h took SLC way %0d, held for SF victim %h",
            round,
            line_of(
                fresh
            ),
            victim_way,
            victim
            ));
    end
    tests.request(round + 3, READ_ONCE, ADDR_W'(victim) << LINE_OFFSET_W);
    repeat (64) @(env.vif.cb);
  endtask

  // TAG WRITE SLOT AND BYPASS

  // Sixteen RNs send reads and full writes to lines of four SLC sets in one tag bank, so a
  // pass often reads the bank in P0 while the pass ahead of it wants to write, and a read
  // of the same set follows that write before it is stored.
  task automatic tag_write_slot();
    localparam int Sets = 4;
    localparam int LinesPerSet = 3;
    int slot_before;
    int bypass_before;
    slot_before = cover_count("tag_write_waits");
    bypass_before = cover_count("tag_read_bypass");
    env.settings.rn_delay_max = 0;
    fork
      begin
        for (int rn = 0; rn < cfg.rn_count; rn++)
        fork
          automatic int node = rn;
          for (int step = 0; step < 24; step++) begin
            logic [ADDR_W-1:0] addr;
            int set_step;
            set_step = (node + step) % Sets;
            addr = line_address(1000 + set_step * cfg.slc_tag_banks) +
                ADDR_W'($urandom % LinesPerSet) * 64 * ADDR_W'(cfg.slc_sets);
            if ($urandom % 2 == 0) tests.request(node, READ_ONCE, addr);
            else tests.write_line(node, WRITE_UNIQUE_FULL, addr);
          end
        join_none
        wait fork;
      end
    join
    env.drain();
    env.settings.rn_delay_max = 8;
    $display(
        "tag_write_slot: %0d cycles with a tag write waiting in the held slot, %0d P2 bypasses",
        cover_count("tag_write_waits") - slot_before, cover_count("tag_read_bypass"
        ) - bypass_before);
    check(cover_count("tag_write_waits") > slot_before,
          "no tag write waited in the held slot while a read had its bank");
    check(cover_count("tag_read_bypass") > bypass_before,
          "no read of a set took its row from the held slot");
  endtask

  // BACK-INVALIDATION WAITS

  // Sixteen RNs fill one SF set, and a ReadShared of a new line takes a victim. The
  // owner of every filled line is set to answer its next snoop only after 1,500
  // cycles, far past a 64-cycle watchdog limit, and the others are released once the
  // victim is known. The wait must be logged once as an RN wait, raise the interrupt,
  // and never be aborted. A second set evicted with prompt answers adds no record.
  task automatic back_invalidation_rn_timeout();
    localparam logic [11:0] RegIrqEnable = 12'h050;
    localparam int IrqRnTimeout = 15;
    logic [ADDR_W-1:0] lines[$];
    line_addr_t victim;
    int start;
    bit found;
    int matching;
    int other;
    logic [31:0] status;
    bit slverr;
    for (int way = 0; way <= cfg.sf_ways; way++)
      lines.push_back(line_address(2000) + ADDR_W'(way) * 64 * ADDR_W'(cfg.sf_sets));
    env.apb_write(REG_WDOG_TICK, 32'd16);
    env.apb_write(REG_WDOG_LIMIT, 32'd4);
    env.apb_write(REG_IRQ_STATUS, '1);
    env.apb_write(RegIrqEnable, 32'd1 << IrqRnTimeout);
    env.settings.sn_fixed_latency = 1;
    env.settings.sn_latency_min   = 4;
    fork
      env.poll_records();
    join_none

    for (int way = 0; way < cfg.sf_ways; way++) tests.request(way, READ_SHARED, lines[way]);
    env.drain();
    for (int way = 0; way < cfg.sf_ways; way++) begin
      tb_bad_snoop slow;
      slow = new();
      slow.delay = 1500;
      env.rns[way%cfg.rn_count].bad_snoop[line_of(lines[way])] = slow;
    end

    fork
      begin
        tests.request(1, READ_SHARED, lines[cfg.sf_ways]);
      end
      begin
        start = env.cycle;
        found = 0;
        while (!found && env.cycle - start < 2000) begin
          @(env.vif.cb);
          foreach (env.model.victim_snoops[id])
          foreach (lines[way])
          if (env.model.victim_snoops[id].line == line_of(lines[way])) begin
            victim = line_of(lines[way]);
            found  = 1;
          end
        end
        for (int way = 0; way < cfg.sf_ways; way++)
        if (line_of(lines[way]) != victim)
          env.rns[way%cfg.rn_count].bad_snoop.delete(line_of(lines[way]));
      end
    join
    env.drain();
    if (!found) begin
      env.error("no back-invalidation within 2,000 cycles");
      return;
    end

    // a second set whose back-invalidation is answered in time adds no record
    for (int way = 0; way <= cfg.sf_ways; way++)
      tests.request(way, READ_SHARED, line_address(2001
                    ) + ADDR_W'(way) * 64 * ADDR_W'(cfg.sf_sets));
    env.drain();

    // logged once as an RN wait on the back-invalidation, never as an abort
    env.polling = 0;
    env.sweep_records();
    env.apb_read(REG_IRQ_STATUS, status, slverr);
    check(status[IrqRnTimeout], $sformatf("IRQ_STATUS %h: RN_TIMEOUT bit clear", status));
    check(env.vif.irq_err, "irq_err low with the RN_TIMEOUT interrupt enabled and pending");
    matching = 0;
    other = 0;
    foreach (env.records[index])
      if (env.records[index].err_type == ERR_RN_TIMEOUT) begin
        if (env.records[index].addr == {victim, 6'b0} && env.records[index].syndrome[7:0] >= 64 &&
          env.records[index].syndrome[9:8] == 2 && env.records[index].severity == SEV_INFO &&
          env.records[index].source == 7'(cfg.hn_node_id))
          matching++;
        else other++;
      end else if (env.records[index].err_type == ERR_SN_TIMEOUT) other++;
    check(matching == 1, $sformatf(
          "%0d RN_TIMEOUT records for the back-invalidation of %h, expected 1", matching, victim));
    check(other == 0, $sformatf("%0d other RN_TIMEOUT or SN_TIMEOUT records", other));

    // the line goes on after the late answer
    tests.request(3, READ_ONCE, ADDR_W'(victim) << LINE_OFFSET_W);
    env.apb_write(REG_IRQ_STATUS, '1);
    env.apb_write(RegIrqEnable, 32'd0);
    env.apb_write(REG_WDOG_LIMIT, 32'd128);
    env.settings.sn_fixed_latency = 0;
  endtask

  // A full SF set, then a ReadShared that needs a way and, once it has arrived, an
  // ordered WriteUniqueFull to every line of the set from an RN that holds none of
  // them. Each write is accepted with DBIDRespOrd before its pass, and the write to
  // the line chosen as SF victim passes after the back-invalidation when it was
  // accepted first, which the RN delays decide, so four sets take turns. Nothing
  // allocates in the SLC, whose set the lines share.
  task automatic sf_victim_accepted_write();
    env.apb_write(REG_ALLOC, 32'(alloc_policy_t'('0)));
    for (int round = 0; round < 4; round++) sf_victim_accepted_round(2002 + round);
    env.apb_write(REG_ALLOC, 32'(ALLOC_RESET));
  endtask

  task automatic sf_victim_accepted_round(int index);
    logic [ADDR_W-1:0] lines[$];
    int back_invalidations;
    tb_flag counting;
    for (int way = 0; way <= cfg.sf_ways; way++)
      lines.push_back(line_address(index) + ADDR_W'(way) * 64 * ADDR_W'(cfg.sf_sets));
    for (int way = 0; way < cfg.sf_ways; way++) tests.request(way, READ_SHARED, lines[way]);
    env.drain();

    back_invalidations = 0;
    counting = new();
    counting.value = 1;
    fork
      while (counting.value) begin
        @(env.vif.mon);
        if (env.vif.mon.txsnp_flit_valid && env.vif.mon.txsnp_flit.txn_id >= 64)
          back_invalidations++;
      end
    join_none
    fork
      tests.request(cfg.sf_ways, READ_SHARED, lines[cfg.sf_ways]);
      begin
        do @(env.vif.mon);
        while (!(env.vif.mon.rxreq_flit_valid &&
                 line_of(env.vif.mon.rxreq_flit.addr) == line_of(lines[cfg.sf_ways])));
        for (int way = 0; way < cfg.sf_ways; way++)
        fork
          automatic int line_index = way;
          tests.request(line_index + 1, WRITE_UNIQUE_FULL, lines[line_index], tb_random::line(1),
                        0, ORDER_REQUEST);
        join_none
        wait fork;
      end
    join
    env.drain();
    counting.value = 0;
    check(back_invalidations == 1, $sformatf("SF set of line %h: %0d back-invalidations, expected 1",
                                             line_of(lines[0]), back_invalidations));
  endtask
endclass
