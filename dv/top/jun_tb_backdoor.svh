// RAM BACKDOOR

typedef enum int {
  RAM_SF,
  RAM_TAG0,  // first SLC tag copy
  RAM_TAG1,
  RAM_SLC_DATA,
  RAM_DBUF
} tb_ram_e;

typedef logic [2047:0] tb_ram_row_t;

// Raw rows of the arrays behind the RAM wrappers, given by a module that can name
// their instances
virtual class tb_ram_rows;
  pure virtual function int banks(tb_ram_e ram);
  pure virtual function int rows(tb_ram_e ram);
  pure virtual function int row_bits(tb_ram_e ram);
  pure virtual function tb_ram_row_t peek(tb_ram_e ram, int bank, int row);
  pure virtual function void flip(tb_ram_e ram, int bank, int row, int bit_index);
endclass

// One bit flip, for the fault log and the test's messages
class tb_ram_flip;
  tb_ram_e ram;
  int bank;
  int row;
  int field;  // first bit of the field the flips fell in
  int bits[$];

  function string describe();
    string text;
    text = $sformatf("%s bank %0d row %0d bit", ram.name(), bank, row);
    foreach (bits[index]) text = {text, $sformatf(" %0d", bits[index])};
    return text;
  endfunction
endclass

// Flips bits of a known field: a data word, or the tag of a line. The field is
// found by its value, so the order of data and check bits in a row need not be
// known. Every flip lands inside one field, so two flips are in one codeword.
class tb_ram_flipper extends tb_ram_backdoor;
  tb_ram_rows rows;
  jun_cfg_t cfg;
  jun_ref_model model;  // SLC data the line should hold
  tb_ram_flip last;
  bit sf_sets_flipped[int];  // raw SF rows of these sets no longer read true

  function new(tb_ram_rows rows, jun_cfg_t cfg);
    this.rows = rows;
    this.cfg  = cfg;
  endfunction

  // First offset where the low width bits of value sit in the row, or -1
  function int find_field(tb_ram_row_t row, int row_bits, int width, logic [63:0] value);
    logic [63:0] mask;
    mask = width >= 64 ? '1 : (64'd1 << width) - 1;
    for (int offset = 0; offset + width <= row_bits; offset++)
      if (((row >> offset) & tb_ram_row_t'(mask)) == tb_ram_row_t'(value & mask)) return offset;
    return -1;
  endfunction

  // Flips bit_count distinct bits of the field at offset
  function tb_ram_flip flip_field(tb_ram_e ram, int bank, int row, int offset, int width,
                                  int bit_count);
    tb_ram_flip flip;
    flip = new();
    flip.ram = ram;
    flip.bank = bank;
    flip.row = row;
    flip.field = offset;
    while (flip.bits.size() < bit_count) begin
      int candidate;
      bit taken;
      candidate = offset + ($urandom % width);
      taken = 0;
      foreach (flip.bits[index]) if (flip.bits[index] == candidate) taken = 1;
      if (!taken) flip.bits.push_back(candidate);
    end
    foreach (flip.bits[index]) rows.flip(ram, bank, row, flip.bits[index]);
    if (ram == RAM_SF) sf_sets_flipped[row * cfg.sf_banks + bank] = 1;
    last = flip;
    return flip;
  endfunction

  // SLC DATA

  // Row and offset of one word of a line, found by the data the model expects there
  function bit find_slc_word(line_addr_t line, tb_line_t data, int word, output int bank,
                             output int row, output int offset);
    int set_index;
    set_index = int'(line[SLC_SET_W-1:0]);
    bank = set_index % cfg.slc_data_banks;
    for (int way = 0; way < cfg.slc_ways; way++) begin
      tb_ram_row_t contents;
      bit whole;
      row = (set_index / cfg.slc_data_banks) * cfg.slc_ways + way;
      contents = rows.peek(RAM_SLC_DATA, bank, row);
      // Every word must be there, so a stale row of another line is not taken
      whole = 1;
      for (int other = 0; other < WORDS_PER_LINE; other++)
        if (find_field(contents, rows.row_bits(RAM_SLC_DATA), 64, data.data[64*other+:64]) < 0)
          whole = 0;
      if (!whole) continue;
      offset = find_field(contents, rows.row_bits(RAM_SLC_DATA), 64, data.data[64*word+:64]);
      return 1;
    end
    return 0;
  endfunction

  function bit flip_slc_word(line_addr_t line, tb_line_t data, int word, int bit_count);
    int bank;
    int row;
    int offset;
    if (!find_slc_word(line, data, word, bank, row, offset)) return 0;
    void'(flip_field(RAM_SLC_DATA, bank, row, offset, 64, bit_count));
    return 1;
  endfunction

  virtual function bit flip_slc_data(input line_addr_t line, input int word, input int bit_count);
    if (model == null || !model.lines.exists(line)) return 0;
    return flip_slc_word(line, model.lines[line].slc_data, word, bit_count);
  endfunction

  // SF AND SLC TAGS

  function int sf_set_width();
    return $clog2(cfg.sf_sets);
  endfunction

  virtual function bit flip_sf_way(input line_addr_t line, input int bit_count);
    int set_index;
    int bank;
    int row;
    int offset;
    int width;
    set_index = int'(line & line_addr_t'(cfg.sf_sets - 1));
    bank = set_index % cfg.sf_banks;
    row = set_index / cfg.sf_banks;
    width = LINE_ADDR_W - sf_set_width();
    offset = find_field(rows.peek(RAM_SF, bank, row), rows.row_bits(RAM_SF), width,
                        64'(line >> sf_set_width()));
    if (offset < 0) return 0;
    void'(flip_field(RAM_SF, bank, row, offset, width, bit_count));
    return 1;
  endfunction

  // Both tag copies of the set that holds line, one after the other
  function logic [4095:0] slc_tag_rows(line_addr_t line);
    int set_index;
    set_index = int'(line[SLC_SET_W-1:0]);
    return {rows.peek(RAM_TAG1, set_index % cfg.slc_tag_banks, set_index / cfg.slc_tag_banks),
            rows.peek(RAM_TAG0, set_index % cfg.slc_tag_banks, set_index / cfg.slc_tag_banks)};
  endfunction

  function bit flip_slc_tag(line_addr_t line, int copy, int bit_count);
    int set_index;
    int bank;
    int row;
    int offset;
    int width;
    tb_ram_e ram;
    ram = copy == 0 ? RAM_TAG0 : RAM_TAG1;
    set_index = int'(line[SLC_SET_W-1:0]);
    bank = set_index % cfg.slc_tag_banks;
    row = set_index / cfg.slc_tag_banks;
    width = LINE_ADDR_W - SLC_SET_W;
    offset = find_field(rows.peek(ram, bank, row), rows.row_bits(ram), width,
                        64'(line >> SLC_SET_W));
    if (offset < 0) return 0;
    void'(flip_field(ram, bank, row, offset, width, bit_count));
    return 1;
  endfunction

  // WRITE BUFFER

  // Bank {beat, line[0]}, row line[6:1]. The word is found by its data.
  function bit flip_dbuf_word(int entry, int word, logic [63:0] data, int bit_count);
    int bank;
    int row;
    int offset;
    bank = (word / WORDS_PER_BEAT) * 2 + entry % 2;
    row = entry / 2;
    offset = find_field(rows.peek(RAM_DBUF, bank, row), rows.row_bits(RAM_DBUF), 64, data);
    if (offset < 0) return 0;
    void'(flip_field(RAM_DBUF, bank, row, offset, 64, bit_count));
    return 1;
  endfunction

  // Without the data, the word's code is taken to fill its share of the row
  virtual function bit flip_dbuf(input int entry, input int word, input int bit_count);
    int bank;
    int code_bits;
    bank = (word / WORDS_PER_BEAT) * 2 + entry % 2;
    code_bits = rows.row_bits(RAM_DBUF) / WORDS_PER_BEAT;
    void'(flip_field(RAM_DBUF, bank, entry / 2, (word % WORDS_PER_BEAT) * code_bits, code_bits,
                     bit_count));
    return 1;
  endfunction
endclass
