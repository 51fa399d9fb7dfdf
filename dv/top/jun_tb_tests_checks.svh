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
    return rows().peek(copy == 0 ? RAM_TAG0 : RAM_TAG1, set_index % cfg.slc_tag_banks,
                       set_index / cfg.slc_tag_banks);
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
    $display("tag_write_slot: %0d cycles with a tag write waiting in the held slot, %0d P2 bypasses",
             cover_count("tag_write_waits") - slot_before,
             cover_count("tag_read_bypass") - bypass_before);
    check(cover_count("tag_write_waits") > slot_before,
          "no tag write waited in the held slot while a read had its bank");
    check(cover_count("tag_read_bypass") > bypass_before,
          "no read of a set took its row from the held slot");
  endtask
endclass
