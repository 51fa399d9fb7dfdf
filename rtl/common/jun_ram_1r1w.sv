// One-read one-write RAM wrapper over a flop array or tiled register file macros.
module jun_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned MACRO_DEPTH = 0,  // 0 lets the tiling rule choose
    parameter int unsigned MACRO_WIDTH = 0,
    localparam int unsigned AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                    write_enable,
    input logic [AddressWidth-1:0] write_address,
    input logic [       WIDTH-1:0] write_data,

    input  logic                    read_enable,
    input  logic [AddressWidth-1:0] read_address,
    output logic [       WIDTH-1:0] read_data      // one cycle after read_enable
);

  // TILING RULE
  // Arrays of at most 4,096 bits are flops. Larger arrays in a JUN_RAM_MACROS build are tiled by
  // the rule of jun_ram_sp from the register file macros, whose write mask is tied high, so every
  // write stores a whole word.
  //
  // A read of the word written in the same cycle returns the old word from the flop array and an
  // unknown value from the macro model. Callers must not rely on either.
  localparam int unsigned FlopBitLimit = 4096;
  localparam int unsigned MacroTypes = 3;
  // Macros by area, smallest first
  localparam int unsigned MacroDepths[MacroTypes] = '{32, 64, 128};
  localparam int unsigned MacroWidths[MacroTypes] = '{46, 64, 64};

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

  // ARRAY
  if (UseMacros) begin : gen_array
`ifdef JUN_RAM_MACROS
    localparam int unsigned TileRows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned TileColumns = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = TileColumns * MacroWidth;
    localparam int unsigned MacroAddressWidth = $clog2(MacroDepth);
    localparam int unsigned RowWidth = (TileRows > 1) ? $clog2(TileRows) : 1;

    logic [MacroAddressWidth-1:0] macro_write_address;
    logic [MacroAddressWidth-1:0] macro_read_address;
    logic [         RowWidth-1:0] write_row;
    logic [         RowWidth-1:0] read_row;
    logic [         RowWidth-1:0] read_row_q;
    logic [      PaddedWidth-1:0] padded_write_data;
    logic [      PaddedWidth-1:0] row_read_data       [TileRows];

    // ADDRESS AND DATA SPLIT
    if (TileRows > 1) begin : gen_row_select
      assign macro_write_address = write_address[MacroAddressWidth-1:0];
      assign macro_read_address  = read_address[MacroAddressWidth-1:0];
      assign write_row           = write_address[AddressWidth-1:MacroAddressWidth];
      assign read_row            = read_address[AddressWidth-1:MacroAddressWidth];
    end else begin : gen_row_select
      always_comb begin
        macro_write_address                   = '0;
        macro_write_address[AddressWidth-1:0] = write_address;
        macro_read_address                    = '0;
        macro_read_address[AddressWidth-1:0]  = read_address;
      end
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_comb begin
      padded_write_data            = '0;
      padded_write_data[WIDTH-1:0] = write_data;
    end

    for (genvar row = 0; row < TileRows; row++) begin : gen_row
      logic row_write;
      logic row_read;
      assign row_write = write_enable && (write_row == RowWidth'(row));
      assign row_read  = read_enable && (read_row == RowWidth'(row));

      for (genvar column = 0; column < TileColumns; column++) begin : gen_column
        if (MacroDepth == 32 && MacroWidth == 46) begin : gen_cell
          fakeregfile_32x46 u_macro (
              .rdata_out(row_read_data[row][column*MacroWidth+:MacroWidth]),
              .wdata_in (padded_write_data[column*MacroWidth+:MacroWidth]),
              .raddr_in (macro_read_address),
              .waddr_in (macro_write_address),
              .wmask_in ('1),
              .wen_in   (row_write),
              .ren_in   (row_read),
              .wclk     (clk),
              .rclk     (clk)
          );
        end else if (MacroDepth == 64 && MacroWidth == 64) begin : gen_cell
          fakeregfile_64x64 u_macro (
              .rdata_out(row_read_data[row][column*MacroWidth+:MacroWidth]),
              .wdata_in (padded_write_data[column*MacroWidth+:MacroWidth]),
              .raddr_in (macro_read_address),
              .waddr_in (macro_write_address),
              .wmask_in ('1),
              .wen_in   (row_write),
              .ren_in   (row_read),
              .wclk     (clk),
              .rclk     (clk)
          );
        end else if (MacroDepth == 128 && MacroWidth == 64) begin : gen_cell
          fakeregfile_128x64 u_macro (
              .rdata_out(row_read_data[row][column*MacroWidth+:MacroWidth]),
              .wdata_in (padded_write_data[column*MacroWidth+:MacroWidth]),
              .raddr_in (macro_read_address),
              .waddr_in (macro_write_address),
              .wmask_in ('1),
              .wen_in   (row_write),
              .ren_in   (row_read),
              .wclk     (clk),
              .rclk     (clk)
          );
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row_q <= '0;
      end else if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    // The padding bits of the last column are never read.
    // verilator lint_off UNUSEDSIGNAL
    logic [PaddedWidth-1:0] selected_row;
    // verilator lint_on UNUSEDSIGNAL
    assign selected_row = row_read_data[read_row_q];
    assign read_data    = selected_row[WIDTH-1:0];

`ifndef SYNTHESIS
    if (WIDTH > jun_ram_model_pkg::WordBits) begin : gen_backdoor_check
      $error(
          "jun_ram_1r1w: the backdoor of the macro models is limited to %0d bits",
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
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_address];
      end else if (IdleUnknown) begin
        read_data <= 'x;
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

  // PARAMETER CHECKS
  if (DEPTH < 2) begin : gen_depth_check
    $error("jun_ram_1r1w: DEPTH must be at least 2");
  end
  if (!macro_exists(MacroDepth, MacroWidth)) begin : gen_macro_check
    $error("jun_ram_1r1w: no %0d x %0d macro", MacroDepth, MacroWidth);
  end
`ifdef SYNTHESIS
  if (LargeArray && !MacroBuild) begin : gen_build_check
    $error(
        "jun_ram_1r1w: %0d x %0d needs macros, so synthesis must define JUN_RAM_MACROS",
        DEPTH,
        WIDTH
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
  assert property (!$isunknown({write_enable, read_enable}))
  else $error("jun_ram_1r1w: write_enable or read_enable unknown");

  write_address_valid :
  assert property (write_enable |-> !$isunknown(write_address) && 32'(write_address) < DEPTH)
  else $error("jun_ram_1r1w: write address %0d invalid for depth %0d", write_address, DEPTH);

  read_address_valid :
  assert property (read_enable |-> !$isunknown(read_address) && 32'(read_address) < DEPTH)
  else $error("jun_ram_1r1w: read address %0d invalid for depth %0d", read_address, DEPTH);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
