// Tag banks of both copies, their delayed write, and the checked read with its bypass.
module jun_slc_tag_store
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type way_t = logic [31:0],
    localparam int unsigned Copies = 2,
    localparam int unsigned Ways = CFG.slc_ways,
    localparam int unsigned Banks = CFG.slc_tag_banks,
    localparam int unsigned SetWidth = $clog2(CFG.slc_sets),
    localparam int unsigned DataWidth = $bits(way_t),
    localparam int unsigned CheckWidth = secded_check_width(DataWidth),
    localparam int unsigned TreeWidth = Ways - 1,
    localparam int unsigned RowBits = Ways * (DataWidth + CheckWidth) + TreeWidth
) (
    input logic clk,
    input logic rst_n,

    // P0 read
    input logic                p0_read,
    input logic [SetWidth-1:0] p0_set,

    // P1 row select
    input logic                p1_read,
    input logic [SetWidth-1:0] p1_set,

    // P2 checked ways of both copies
    output way_t [   Copies-1:0][Ways-1:0]                 raw_data,
    output way_t [   Copies-1:0][Ways-1:0]                 corrected_data,
    output logic [   Copies-1:0][Ways-1:0]                 single_error,
    output logic [   Copies-1:0][Ways-1:0]                 double_error,
    output logic [   Copies-1:0][Ways-1:0][CheckWidth-1:0] syndrome,
    output logic [TreeWidth-1:0]                           read_tree,

    // P3 row write, stored from P4
    input logic                p3_write,
    input logic [SetWidth-1:0] p3_set,
    input logic [ RowBits-1:0] write_row
);

  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned Rows = CFG.slc_sets / Banks;
  localparam int unsigned RowWidth = SetWidth - BankWidth;
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  localparam int unsigned TreeBase = Ways * CodeWidth;

  // P0 READ ADDRESS
  // Bank = set mod banks, row = set / banks, the same in both copies.
  logic [BankWidth-1:0] p0_bank;
  logic [ RowWidth-1:0] p0_row;

  assign p0_bank = p0_set[BankWidth-1:0];
  assign p0_row  = p0_set[SetWidth-1:BankWidth];

  // BANKS
  logic [BankWidth-1:0]                         p3_bank;
  logic [   Copies-1:0][Banks-1:0][RowBits-1:0] bank_read_data;

  assign p3_bank = p3_set[BankWidth-1:0];

  // P4 WRITE
  // The row that P3 builds is registered and stored in P4, which keeps the pass decision off
  // the macro inputs. The P0 read always gets its bank. A P4 write that meets it waits in the
  // held slot and is stored in the first cycle its bank is free. Because a pass never shares a
  // tag bank with the pass three ahead of it, at most one write waits, for at most three cycles.
  logic                 p4_write_q;
  logic [ SetWidth-1:0] p4_set_q;
  logic [  RowBits-1:0] p4_row_q;
  logic                 held_write_q;
  logic [ SetWidth-1:0] held_set_q;
  logic [  RowBits-1:0] held_row_q;
  logic [BankWidth-1:0] p4_bank;
  logic [BankWidth-1:0] held_bank;
  logic                 p4_stored;
  logic                 held_stored;

  assign p4_bank = p4_set_q[BankWidth-1:0];
  assign held_bank = held_set_q[BankWidth-1:0];
  assign held_stored = held_write_q && !(p0_read && p0_bank == held_bank);
  assign p4_stored   = p4_write_q && !(p0_read && p0_bank == p4_bank)
      && !(held_write_q && held_bank == p4_bank);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_write_q   <= 1'b0;
      held_write_q <= 1'b0;
    end else begin
      p4_write_q   <= p3_write;
      held_write_q <= (p4_write_q && !p4_stored) || (held_write_q && !held_stored);
    end
  end

  always_ff @(posedge clk) begin
    if (p3_write) begin
      p4_set_q <= p3_set;
      p4_row_q <= write_row;
    end
    if (p4_write_q && !p4_stored) begin
      held_set_q <= p4_set_q;
      held_row_q <= p4_row_q;
    end
  end

  for (genvar copy = 0; copy < Copies; copy++) begin : gen_copy
    for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
      logic read_here;
      logic held_here;
      logic write_here;
      logic [RowWidth-1:0] write_row_address;

      assign read_here = p0_read && p0_bank == BankWidth'(bank);
      assign held_here = held_stored && held_bank == BankWidth'(bank);
      assign write_here = held_here || (p4_stored && p4_bank == BankWidth'(bank));
      assign write_row_address = held_here ? held_set_q[SetWidth-1:BankWidth]
                                           : p4_set_q[SetWidth-1:BankWidth];

      jun_ram_sp #(
          .WIDTH(RowBits),
          .DEPTH(Rows)
      ) u_ram (
          .clk         (clk),
          .rst_n       (rst_n),
          .enable      (read_here || write_here),
          .write_enable(write_here),
          .address     (write_here ? write_row_address : p0_row),
          .write_data  (held_here ? held_row_q : p4_row_q),
          .read_data   (bank_read_data[copy][bank])
      );
    end
  end

  // P1 AND P2 CHECK
  logic [TreeWidth-1:0]           checked_tree;
  way_t [   Copies-1:0][Ways-1:0] checked_raw;
  way_t [   Copies-1:0][Ways-1:0] checked_data;
  logic [   Copies-1:0][Ways-1:0] checked_single;
  logic [   Copies-1:0][Ways-1:0] checked_double;

  // The replacement tree is only a hint, so it carries no code and is read from the first copy.
  jun_lookup_check #(
      .way_t     (way_t),
      .WAYS      (Ways),
      .COPIES    (Copies),
      .BANKS     (Banks),
      .ROW_BITS  (RowBits),
      .EXTRA_BITS(TreeWidth)
  ) u_check (
      .clk           (clk),
      .p1_read       (p1_read),
      .p1_bank       (p1_set[BankWidth-1:0]),
      .bank_read_data(bank_read_data),
      .raw_data      (checked_raw),
      .corrected_data(checked_data),
      .single_error  (checked_single),
      .double_error  (checked_double),
      .syndrome      (syndrome),
      .extra         (checked_tree)
  );

  // P1 AND P2 BYPASS
  // A pass on a set is picked only once the pass ahead on that set has left P3, so the one write
  // that its read can miss is in the held slot during its P1. That row then replaces both copies.
  logic                 p1_bypass;
  logic                 p2_bypass_q;
  way_t [     Ways-1:0] p2_bypass_data_q;
  logic [TreeWidth-1:0] p2_bypass_tree_q;

  assign p1_bypass = p1_read && held_write_q && held_set_q == p1_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_bypass_q <= 1'b0;
    end else begin
      p2_bypass_q <= p1_bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_bypass) begin
      for (int way = 0; way < Ways; way++) begin
        p2_bypass_data_q[way] <= held_row_q[way*CodeWidth+:DataWidth];
      end
      p2_bypass_tree_q <= held_row_q[TreeBase+:TreeWidth];
    end
  end

  always_comb begin
    for (int copy = 0; copy < Copies; copy++) begin
      for (int way = 0; way < Ways; way++) begin
        raw_data[copy][way]       = p2_bypass_q ? p2_bypass_data_q[way] : checked_raw[copy][way];
        corrected_data[copy][way] = p2_bypass_q ? p2_bypass_data_q[way] : checked_data[copy][way];
        single_error[copy][way]   = !p2_bypass_q && checked_single[copy][way];
        double_error[copy][way]   = !p2_bypass_q && checked_double[copy][way];
      end
    end
  end

  assign read_tree = p2_bypass_q ? p2_bypass_tree_q : checked_tree;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_no_bank_meet :
  assert property (!(p0_read && p3_write && p0_bank == p3_bank))
  else $error("jun_slc_tag_store: P0 read and P3 write meet in bank %0d", p0_bank);

  a_one_held_write :
  assert property (!(p4_write_q && !p4_stored && held_write_q && !held_stored))
  else $error("jun_slc_tag_store: a second write waits for bank %0d", p4_bank);

  a_held_write_stored :
  assert property (held_write_q |-> ##[0:2] held_stored)
  else $error("jun_slc_tag_store: the held write of set %h waits past three cycles", held_set_q);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
