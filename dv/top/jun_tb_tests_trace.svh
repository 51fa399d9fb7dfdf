// SLC SET PRESSURE TESTS

class jun_trace_tests;
  jun_env   env;
  jun_tests base;
  jun_cfg_t cfg;

  function new(jun_env env, jun_tests base);
    this.env = env;
    this.base = base;
    cfg = env.cfg;
  endfunction

  // Way-th line of one SLC set, clear of the lines of the other tests
  function logic [ADDR_W-1:0] set_line(int set_index, int way);
    return base.base + ADDR_W'(5000 * 512 + set_index) * 64 + ADDR_W'(way) * 64 * 512;
  endfunction

  // DISPATCH

  task automatic run(string name, output bit found);
    found = 1;
    case (name)
      "fill_way_at_pass": fill_way_at_pass();
      "dirty_victim_dwt": dirty_victim_dwt();
      "cmo_write_dropped_copy": cmo_write_dropped_copy();
      "partial_write_dropped_copy": partial_write_dropped_copy();
      "invalidated_dropped_copy": invalidated_dropped_copy();
      "read_behind_dropped_copy": read_behind_dropped_copy();
      "full_write_dropped_copy": full_write_dropped_copy();
      "clean_invalid_holds_way": clean_invalid_holds_way();
      "victim_write_after_drain": victim_write_after_drain();
      "write_data_behind_fill": write_data_behind_fill();
      default: found = 0;
    endcase
  endtask

  // HELPERS

  // One ReadOnce per way, in turn, so each line is filled clean
  task automatic fill_set(int set_index, int first, int count);
    for (int way = first; way < first + count; way++)
      base.request(way, READ_ONCE, set_line(set_index, way));
  endtask

  task automatic wait_request(logic [ADDR_W-1:0] addr);
    bit seen;
    seen = 0;
    while (!seen) begin
      @(env.vif.mon);
      seen = env.vif.mon.rxreq_flit_valid &&
          line_of(env.vif.mon.rxreq_flit.addr) == line_of(addr);
    end
  endtask

  task automatic wait_sn_request(logic [ADDR_W-1:0] addr);
    bit seen;
    seen = 0;
    while (!seen) begin
      @(env.vif.mon);
      seen = env.vif.mon.sn_txreq_flit_valid &&
          line_of(env.vif.mon.sn_txreq_flit.addr) == line_of(addr);
    end
  endtask

  // TESTS

  // A full set of clean lines, then a fill whose memory read is held while another
  // line of the set is invalidated. The fill took its way, and a clean victim, at its
  // pass, so a ReadOnce of each line may find any one of them gone.
  task automatic fill_way_at_pass();
    fill_set(1, 0, cfg.slc_ways);
    env.sn.line_fault[line_of(set_line(1, cfg.slc_ways))] = SN_FAULT_HOLD;
    fork
      base.request(0, READ_ONCE, set_line(1, cfg.slc_ways));
      begin
        wait_sn_request(set_line(1, cfg.slc_ways));
        base.request(1, MAKE_INVALID, set_line(1, cfg.slc_ways - 1));
      end
    join
    for (int way = 0; way < cfg.slc_ways - 1; way++) base.request(2, READ_ONCE, set_line(1, way));
  endtask

  // Every line of a set dirty, then one fill and a DWT WriteUniqueFull to each line at
  // once. The fill's victim has its write waiting in the tracker when the eviction
  // reaches the SN, and it passes after the eviction's Comp, as a DWT write.
  task automatic dirty_victim_dwt();
    mode_t mode;
    for (int way = 0; way < cfg.slc_ways; way++)
      base.write_line(way, WRITE_UNIQUE_FULL, set_line(2, way));
    mode = MODE_RESET;
    mode.dwt = 1'b1;
    base.set_mode(mode);
    fork
      base.request(0, READ_ONCE, set_line(2, cfg.slc_ways));
      begin
        for (int way = 0; way < cfg.slc_ways; way++)
        fork
          automatic int index = way;
          base.write_line(index, WRITE_UNIQUE_FULL, set_line(2, index));
        join_none
        wait fork;
      end
    join
  endtask

  // A set one line over full of clean lines, then a partial write with a persist CMO to
  // each line. The one the SLC dropped goes down with the written bytes only.
  task automatic cmo_write_dropped_copy();
    fill_set(3, 0, cfg.slc_ways + 1);
    for (int way = 0; way <= cfg.slc_ways; way++)
      base.write_line(way, WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP, set_line(3, way), 0);
  endtask

  // Partial writes to a set one line over full of clean lines, twice, with the dirty
  // lines evicted by other fills in between. The line dropped in the second round is
  // written down after its Comp, and that write must not be taken for the unused miss
  // path of a first-round write to the same line.
  task automatic partial_write_dropped_copy();
    for (int round = 0; round < 2; round++) begin
      // Fills start one way later each round, so pseudo-LRU drops another line
      if (round > 0) fill_set(4, cfg.slc_ways + 1, cfg.slc_ways + 1);
      for (int index = 0; index <= cfg.slc_ways; index++) begin
        base.request(index, READ_ONCE, set_line(4, (index + round) % (cfg.slc_ways + 1)));
      end
      for (int way = 0; way <= cfg.slc_ways; way++) begin
        base.write_line(way, WRITE_UNIQUE_PTL, set_line(4, way), 0);
      end
    end
  endtask

  // Lines of an over-full set invalidated by a CMO, then written in part with a read
  // close behind. The write goes down, because no copy is left that could have been
  // dropped, and the read that waits for it misses.
  task automatic invalidated_dropped_copy();
    fill_set(6, 0, cfg.slc_ways + 1);
    for (int way = 0; way <= cfg.slc_ways; way++) begin
      base.request(way, CLEAN_INVALID_POPA, set_line(6, way));
      fork
        base.write_line(way, WRITE_UNIQUE_PTL_CLEAN_SH, set_line(6, way), 0);
        begin
          repeat (2) @(env.vif.cb);
          base.request(way + 1, READ_NOT_SHARED_DIRTY, set_line(6, way));
        end
      join
    end
  endtask

  // Partial writes to every line of a set one line over full of clean lines, each with
  // a read close behind. The read behind the dropped line waits for that line's write
  // to go down and misses.
  task automatic read_behind_dropped_copy();
    fill_set(7, 0, cfg.slc_ways + 1);
    for (int way = 0; way <= cfg.slc_ways; way++) begin
      fork
        base.write_line(way, WRITE_UNIQUE_PTL, set_line(7, way), 0);
        begin
          repeat (2) @(env.vif.cb);
          base.request(way + 1, READ_NOT_SHARED_DIRTY, set_line(7, way));
        end
      join
    end
  endtask

  // A set of dirty lines, then CleanShared on a line that only an RN holds dirty. The
  // snoop data is placed after the Comp and evicts a dirty line, so the test ends with
  // that write to the SN still open unless the drain waits for it.
  task automatic victim_write_after_drain();
    base.make_dirty(0, set_line(5, 0));
    for (int way = 1; way <= cfg.slc_ways; way++)
      base.write_line(way, WRITE_UNIQUE_FULL, set_line(5, way));
    base.request(1, CLEAN_SHARED, set_line(5, 0));
  endtask

  // A set full of clean lines, then a full write to each with its data late, beside
  // fills of as many new lines. A write that hit its clean copy is put by a place pass,
  // and where a fill evicted the copy in between, that pass writes the data downstream
  // although write_unique allocation is on.
  task automatic full_write_dropped_copy();
    int delay;
    int written_down;
    fill_set(8, 0, cfg.slc_ways);
    env.drain();
    delay = env.settings.rn_delay_max;
    env.settings.rn_delay_max = 200;
    // The outer fork keeps the wait fork off the environment's own threads
    fork
      begin
        for (int way = 0; way < cfg.slc_ways; way++)
        fork
          automatic int index = way;
          base.write_line(index, WRITE_UNIQUE_FULL, set_line(8, index));
        join_none
        repeat (20) @(env.vif.cb);
        for (int way = cfg.slc_ways; way < 2 * cfg.slc_ways; way++)
        fork
          automatic int index = way;
          base.request(index, READ_ONCE, set_line(8, index));
        join_none
        wait fork;
      end
    join
    env.settings.rn_delay_max = delay;
    env.drain();

    // A written line that the model holds as gone took the place pass's miss path
    written_down = 0;
    for (int way = 0; way < cfg.slc_ways; way++)
      if (env.model.line_state(line_of(set_line(8, way))).slc == SLC_ST_INVALID) written_down++;
    $display("full_write_dropped_copy: %0d of %0d writes went downstream from a place pass",
             written_down, cfg.slc_ways);
    if (written_down == 0) env.error("no write met a dropped clean copy at its place pass");
    else env.scoreboard.checks++;
  endtask

  // Fifteen dirty lines and one clean line fill a set. Full writes to every line have
  // their data held, so the dirty hits hold their ways and the write to the clean line
  // waits for a place pass. A ReadOnce of a new line then can only evict the clean copy,
  // and the clean line's data is let go a few cycles after that read arrives. Where the
  // read passed first, the place pass writes the data downstream with the write's QoS,
  // before the read's ReadNoSnp shows its pass at a port.
  task automatic write_data_behind_fill();
    localparam logic [3:0] WriteQos = 4'd9;
    int delay;
    int latency;
    int written_down;
    delay = env.settings.rn_delay_max;
    latency = env.settings.rx_latency_max;
    written_down = 0;
    for (int round = 0; round < 6; round++) begin
      int set_index;
      logic [ADDR_W-1:0] clean_line;
      tb_flag watching;
      tb_flag missed;
      set_index = 10 + round;
      clean_line = set_line(set_index, 0);
      base.request(0, READ_ONCE, clean_line);
      for (int way = 1; way < cfg.slc_ways; way++)
        base.write_line(way, WRITE_UNIQUE_FULL, set_line(set_index, way));
      env.drain();

      // The place pass's miss path, told from an eviction by its QoS
      watching = new();
      watching.value = 1;
      missed = new();
      fork
        while (watching.value) begin
          @(env.vif.mon);
          if (env.vif.mon.sn_txreq_flit_valid &&
              line_of(env.vif.mon.sn_txreq_flit.addr) == line_of(clean_line) &&
              env.vif.mon.sn_txreq_flit.qos == WriteQos)
            missed.value = 1;
        end
      join_none

      // Writes with their data held
      for (int way = 0; way < cfg.slc_ways; way++)
        env.rns[way % cfg.rn_count].data_held[line_of(set_line(set_index, way))] = 1;
      env.settings.rn_delay_max = 0;
      env.settings.rx_latency_max = 0;
      fork
        begin
          req_flit_t flit;
          flit = env.rns[0].make_request(WRITE_UNIQUE_FULL, clean_line);
          flit.qos = WriteQos;
          env.rns[0].transact(flit, tb_random::line());
        end
        begin
          for (int way = 1; way < cfg.slc_ways; way++)
          fork
            automatic int index = way;
            base.write_line(index, WRITE_UNIQUE_FULL, set_line(set_index, index));
          join_none
          wait fork;
        end
        begin
          repeat (100) @(env.vif.cb);
          fork
            base.request(1, READ_ONCE, set_line(set_index, cfg.slc_ways));
            begin
              wait_request(set_line(set_index, cfg.slc_ways));
              repeat (round) @(env.vif.cb);
              env.rns[0].data_held.delete(line_of(clean_line));
            end
          join
          for (int way = 1; way < cfg.slc_ways; way++)
            env.rns[way % cfg.rn_count].data_held.delete(line_of(set_line(set_index, way)));
        end
      join
      env.settings.rn_delay_max = delay;
      env.settings.rx_latency_max = latency;
      env.drain();
      watching.value = 0;
      @(env.vif.mon);
      if (missed.value) written_down++;
    end
    $display("write_data_behind_fill: %0d of 6 clean-line writes went downstream from a place pass",
             written_down);
    if (written_down == 0) env.error("no place pass found its clean copy evicted by the read");
    else env.scoreboard.checks++;
  endtask

  // Fifteen clean lines and one dirty line fill a set. A CleanInvalidPoPA of the dirty
  // line writes it down slowly, and a fill of a new line arrives meanwhile. The CMO
  // holds its way until its write is done, so the fill evicts a clean line, and a read
  // of each clean line then finds one of them gone.
  task automatic clean_invalid_holds_way();
    int misses;
    bit watching;
    fill_set(9, 0, cfg.slc_ways - 1);
    base.write_line(cfg.slc_ways - 1, WRITE_UNIQUE_FULL, set_line(9, cfg.slc_ways - 1));
    env.drain();
    env.sn.line_fault[line_of(set_line(9, cfg.slc_ways - 1))] = SN_FAULT_HOLD;
    fork
      base.request(0, CLEAN_INVALID_POPA, set_line(9, cfg.slc_ways - 1));
      begin
        wait_sn_request(set_line(9, cfg.slc_ways - 1));
        base.request(1, READ_ONCE, set_line(9, cfg.slc_ways));
      end
    join
    env.drain();

    // Reads of the clean lines, counting those that go to the SN
    misses = 0;
    watching = 1;
    fork
      while (watching) begin
        @(env.vif.mon);
        if (env.vif.mon.sn_txreq_flit_valid && env.vif.mon.sn_txreq_flit.opcode == READ_NO_SNP)
          for (int way = 0; way < cfg.slc_ways - 1; way++)
            if (line_of(env.vif.mon.sn_txreq_flit.addr) == line_of(set_line(9, way))) misses++;
      end
      begin
        for (int way = 0; way < cfg.slc_ways - 1; way++) base.request(2, READ_ONCE, set_line(9, way));
        env.drain();
        watching = 0;
      end
    join
    $display("clean_invalid_holds_way: %0d clean lines read from the SN", misses);
    if (misses == 0) env.error("the fill evicted no clean line while the CMO held its way");
    else env.scoreboard.checks++;
  endtask
endclass
