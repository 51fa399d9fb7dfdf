// Simulation backdoor of the RAM wrappers, included inside each wrapper's module body.
  function automatic void check_address(input int unsigned word_address);
    if (word_address >= DEPTH) begin
      $fatal(1, "%m: backdoor address %0d beyond depth %0d", word_address, DEPTH);
    end
  endfunction

  function automatic logic [WIDTH-1:0] backdoor_read(input int unsigned word_address);
    check_address(word_address);
    return gen_array.peek(AddressWidth'(word_address));
  endfunction

  function automatic void backdoor_write(input int unsigned word_address,
                                         input logic [WIDTH-1:0] value);
    check_address(word_address);
    gen_array.poke(AddressWidth'(word_address), value);
  endfunction

  function automatic void backdoor_flip(input int unsigned word_address,
                                        input int unsigned bit_index);
    logic [WIDTH-1:0] flipped;
    if (bit_index >= WIDTH) begin
      $fatal(1, "%m: backdoor bit %0d beyond width %0d", bit_index, WIDTH);
    end
    flipped = backdoor_read(word_address);
    flipped[bit_index] = !flipped[bit_index];
    backdoor_write(word_address, flipped);
  endfunction

  // Filled bit by bit and kept out of line, so that compiled simulators do not unroll it into
  // every word of the initial fill.
  function automatic logic [WIDTH-1:0] random_word();
    /*verilator no_inline_task*/
    logic [WIDTH-1:0] value;
    logic [31:0] chunk = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      if (bit_index % 32 == 0) begin
        chunk = $urandom();
      end
      value[bit_index] = chunk[bit_index%32];
    end
    return value;
  endfunction

  // RAM contents are not control state, so a run may start them random.
  initial begin
    if ($test$plusargs("ram_random_init")) begin
      for (int unsigned word_address = 0; word_address < DEPTH; word_address++) begin
        gen_array.poke(AddressWidth'(word_address), random_word());
      end
    end
  end
