// PASS READS

// One pass in P0, which reads the SF row and both tag rows of its sets at the edge
// that ends P0
typedef struct {
  int edge_index;
  pass_kind_e kind;
  line_addr_t line;
} tb_pass_read_t;

// Filled by a module that watches the pick register. Edges count the rising clock
// edges since time zero, so a process running between two edges sees the count of
// the last one.
class tb_pass_log;
  int edge_count;
  tb_pass_read_t reads[$];

  function void add(pass_kind_e kind, line_addr_t line);
    tb_pass_read_t read;
    read.edge_index = edge_count;
    read.kind = kind;
    read.line = line;
    reads.push_back(read);
  endfunction
endclass

tb_pass_log pass_log;  // null where no module watches the passes (netlist runs)
