// Single-port RAM wrapper over a flop array or tiled SRAM macros.
module jun_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned READ_LATENCY = 1,
    parameter int unsigned MACRO_DEPTH = 0,  // 0 lets the tiling rule choose
    parameter int unsigned MACRO_WIDTH = 0,
    localparam int unsigned AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                    enable,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] address,
    input  logic [       WIDTH-1:0] write_data,
    output logic [       WIDTH-1:0] read_data
);

  // TILING RULE
  // Arrays of at most 4,096 bits are flops. In a JUN_RAM_MACROS build a larger array is tiled from
  // one macro type, in rows of MACRO_DEPTH words and columns of MACRO_WIDTH bits, with the last
  // column padded. By default the macro is the one needing the fewest instances, and a tie goes to
  // the smaller macro. The macros have no write mask, so every write stores a whole word.
  localparam int unsigned FlopBitLimit = 4096;
  localparam int unsigned MacroTypes = 4;
  // Macros by area, smallest first
  localparam int unsigned MacroDepths[MacroTypes] = '{256, 64, 256, 2048};
  localparam int unsigned MacroWidths[MacroTypes] = '{32, 256, 256, 39};

  function automatic int unsigned tile_count(input int unsigned macro_depth,
                                             input int unsigned macro_width);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best = 0;
    int unsigned best_count = tile_count(MacroDepths[0], MacroWidths[0]);
    for (int unsigned index = 1; index < MacroTypes; index++) begin
      if (tile_count(MacroDepths[index], MacroWidths[index]) < best_count) begin
        best       = index;
        best_count = tile_count(MacroDepths[index], MacroWidths[index]);
      end
    end
    return best;
  endfunction

  function automatic bit macro_exists(input int unsigned macro_depth,
                                      input int unsigned macro_width);
    for (int unsigned index = 0; index < MacroTypes; index++) begin
      if (MacroDepths[index] == macro_depth && MacroWidths[index] == macro_width) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  localparam int unsigned MacroDepth = (MACRO_DEPTH != 0) ? MACRO_DEPTH : MacroDepths[best_macro()];
  localparam int unsigned MacroWidth = (MACRO_WIDTH != 0) ? MACRO_WIDTH : MacroWidths[best_macro()];
`ifdef JUN_RAM_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif
  localparam bit LargeArray = (WIDTH * DEPTH > FlopBitLimit);
  localparam bit UseMacros = MacroBuild && LargeArray;

  // A macro gives no read data between reads, so simulation of a large flop array drives unknowns
  // there too, to catch callers that would rely on the last value.
`ifdef SYNTHESIS
  localparam bit IdleUnknown = 1'b0;
`else
  localparam bit IdleUnknown = LargeArray;
`endif

  logic [WIDTH-1:0] array_read_data;  // one cycle after the read

  // ARRAY
  if (UseMacros) begin : gen_array
`ifdef JUN_RAM_MACROS
    localparam int unsigned TileRows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned TileColumns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = TileColumns * MacroWidth;
    localparam int unsigned MacroAddressWidth = $clog2(MacroDepth);
    localparam int unsigned RowWidth = (TileRows > 1) ? $clog2(TileRows) : 1;

    logic [MacroAddressWidth-1:0] macro_address;
    logic [         RowWidth-1:0] row_select;
    logic [         RowWidth-1:0] read_row_q;
    logic [      PaddedWidth-1:0] padded_write_data;
    logic [      PaddedWidth-1:0] row_read_data     [TileRows];

    // ADDRESS AND DATA SPLIT
    if (TileRows > 1) begin : gen_row_select
      assign macro_address = address[MacroAddressWidth-1:0];
      assign row_select    = address[AddressWidth-1:MacroAddressWidth];
    end else begin : gen_row_select
      always_comb begin
        macro_address                   = '0;
        macro_address[AddressWidth-1:0] = address;
      end
      assign row_select = '0;
    end

    always_comb begin
      padded_write_data            = '0;
      padded_write_data[WIDTH-1:0] = write_data;
    end

    for (genvar row = 0; row < TileRows; row++) begin : gen_row
      logic chip_enable;
      assign chip_enable = enable && (row_select == RowWidth'(row));

      for (genvar column = 0; column < TileColumns; column++) begin : gen_column
        if (MacroDepth == 256 && MacroWidth == 32) begin : gen_cell
          fakeram7_256x32 u_macro (
              .rd_out (row_read_data[row][column*MacroWidth+:MacroWidth]),
              .addr_in(macro_address),
              .we_in  (write_enable),
              .wd_in  (padded_write_data[column*MacroWidth+:MacroWidth]),
              .clk    (clk),
              .ce_in  (chip_enable)
          );
        end else if (MacroDepth == 64 && MacroWidth == 256) begin : gen_cell
          fakeram7_64x256 u_macro (
              .rd_out (row_read_data[row][column*MacroWidth+:MacroWidth]),
              .addr_in(macro_address),
              .we_in  (write_enable),
              .wd_in  (padded_write_data[column*MacroWidth+:MacroWidth]),
              .clk    (clk),
              .ce_in  (chip_enable)
          );
        end else if (MacroDepth == 256 && MacroWidth == 256) begin : gen_cell
          fakeram7_256x256 u_macro (
              .rd_out (row_read_data[row][column*MacroWidth+:MacroWidth]),
              .addr_in(macro_address),
              .we_in  (write_enable),
              .wd_in  (padded_write_data[column*MacroWidth+:MacroWidth]),
              .clk    (clk),
              .ce_in  (chip_enable)
          );
        end else if (MacroDepth == 2048 && MacroWidth == 39) begin : gen_cell
          fakeram7_2048x39 u_macro (
              .rd_out (row_read_data[row][column*MacroWidth+:MacroWidth]),
              .addr_in(macro_address),
              .we_in  (write_enable),
              .wd_in  (padded_write_data[column*MacroWidth+:MacroWidth]),
              .clk    (clk),
              .ce_in  (chip_enable)
          );
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row_q <= '0;
      end else if (enable && !write_enable) begin
        read_row_q <= row_select;
      end
    end

    // The padding bits of the last column are never read.
    // verilator lint_off UNUSEDSIGNAL
    logic [PaddedWidth-1:0] selected_row;
    // verilator lint_on UNUSEDSIGNAL
    assign selected_row    = row_read_data[read_row_q];
    assign array_read_data = selected_row[WIDTH-1:0];

`ifndef SYNTHESIS
    if (WIDTH > jun_ram_model_pkg::WordBits) begin : gen_backdoor_check
      $error(
          "jun_ram_sp: the backdoor of the macro models is limited to %0d bits",
          jun_ram_model_pkg::WordBits
      );
    end

    string path = $sformatf("%m");

    function automatic logic [WIDTH-1:0] peek(input logic [AddressWidth-1:0] word_address);
      return WIDTH'(jun_ram_model_pkg::store::read_word(path, 32'(word_address), MacroDepth,
                                                        MacroWidth, WIDTH));
    endfunction

    function automatic void poke(input logic [AddressWidth-1:0] word_address,
                                 input logic [WIDTH-1:0] value);
      jun_ram_model_pkg::store::write_word(path, 32'(word_address), MacroDepth, MacroWidth, WIDTH,
                                           jun_ram_model_pkg::WordBits'(value));
    endfunction
`endif
`endif
  end else begin : gen_array
    logic [WIDTH-1:0] memory[DEPTH];

    // A plain always block, because the simulation backdoor writes this array from other processes
    // and always_ff forbids that.
    always @(posedge clk) begin
      if (enable && write_enable) begin
        memory[address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (enable && !write_enable) begin
        array_read_data <= memory[address];
      end else if (IdleUnknown) begin
        array_read_data <= 'x;
      end
    end

`ifndef SYNTHESIS
    function automatic logic [WIDTH-1:0] peek(input logic [AddressWidth-1:0] word_address);
      return memory[word_address];
    endfunction

    function automatic void poke(input logic [AddressWidth-1:0] word_address,
                                 input logic [WIDTH-1:0] value);
      memory[word_address] = value;
    endfunction
`endif
  end

  // OUTPUT STAGE
  if (READ_LATENCY == 2) begin : gen_output_stage
    logic             read_issue_q;
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_issue_q <= 1'b0;
      end else begin
        read_issue_q <= enable && !write_enable;
      end
    end

    always_ff @(posedge clk) begin
      if (read_issue_q) begin
        read_data_q <= array_read_data;
      end
    end

    assign read_data = read_data_q;
  end else begin : gen_output_stage
    assign read_data = array_read_data;
  end

  // PARAMETER CHECKS
  if (READ_LATENCY != 1 && READ_LATENCY != 2) begin : gen_latency_check
    $error("jun_ram_sp: READ_LATENCY must be 1 or 2");
  end
  if (DEPTH < 2) begin : gen_depth_check
    $error("jun_ram_sp: DEPTH must be at least 2");
  end
  if (!macro_exists(MacroDepth, MacroWidth)) begin : gen_macro_check
    $error("jun_ram_sp: no %0d x %0d macro", MacroDepth, MacroWidth);
  end
`ifdef SYNTHESIS
  if (LargeArray && !MacroBuild) begin : gen_build_check
    $error(
        "jun_ram_sp: %0d x %0d needs macros, so synthesis must define JUN_RAM_MACROS", DEPTH, WIDTH
    );
  end
`endif

  // BACKDOOR
`ifndef SYNTHESIS
`include "jun_ram_backdoor.svh"
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Port controls
  controls_known :
  assert property (!$isunknown({enable, write_enable}))
  else $error("jun_ram_sp: enable or write_enable unknown");

  address_known :
  assert property (enable |-> !$isunknown(address))
  else $error("jun_ram_sp: unknown address");

  address_in_range :
  assert property (enable |-> 32'(address) < DEPTH)
  else $error("jun_ram_sp: address %0d beyond depth %0d", address, DEPTH);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
