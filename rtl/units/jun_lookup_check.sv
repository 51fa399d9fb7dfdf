// P1 and P2 of a tag array lookup: row select, syndrome, and SECDED correction of every way.
module jun_lookup_check #(
    parameter type way_t = logic [31:0],
    parameter int unsigned WAYS = 16,
    parameter int unsigned COPIES = 1,
    parameter int unsigned BANKS = 8,
    parameter int unsigned ROW_BITS = 64,
    parameter int unsigned EXTRA_BITS = 15,  // bits after the ways, taken from the first copy
    localparam int unsigned DataWidth = $bits(way_t),
    localparam int unsigned CheckWidth = jun_pkg::secded_check_width(DataWidth),
    localparam int unsigned CodeWidth = DataWidth + CheckWidth,
    localparam int unsigned ExtraBase = WAYS * CodeWidth,
    localparam int unsigned BankWidth = $clog2(BANKS)
) (
    input logic clk,

    // P1
    input logic                                          p1_read,
    input logic [BankWidth-1:0]                          p1_bank,
    input logic [   COPIES-1:0][BANKS-1:0][ROW_BITS-1:0] bank_read_data,

    // P2
    output way_t [    COPIES-1:0][WAYS-1:0]                 raw_data,
    output way_t [    COPIES-1:0][WAYS-1:0]                 corrected_data,
    output logic [    COPIES-1:0][WAYS-1:0]                 single_error,
    output logic [    COPIES-1:0][WAYS-1:0]                 double_error,
    output logic [    COPIES-1:0][WAYS-1:0][CheckWidth-1:0] syndrome,
    output logic [EXTRA_BITS-1:0]                           extra
);

  // P1 ROW CAPTURE AND SYNDROME
  // The syndrome trees run in P1, which otherwise holds only the macro read, so P2 is left with
  // the correction and the compare. The decoders in P2 see zero data and the syndrome as check
  // bits, which gives the same flags and the flip mask of the data bits.
  way_t [    COPIES-1:0][WAYS-1:0]                 p1_data;
  logic [    COPIES-1:0][WAYS-1:0][CheckWidth-1:0] p1_syndrome;
  logic [EXTRA_BITS-1:0]                           p1_extra;
  way_t [    COPIES-1:0][WAYS-1:0]                 p2_data_q;
  logic [    COPIES-1:0][WAYS-1:0][CheckWidth-1:0] p2_syndrome_q;
  logic [EXTRA_BITS-1:0]                           p2_extra_q;

  for (genvar copy = 0; copy < COPIES; copy++) begin : gen_syndrome_copy
    // Every copy stores the extra bits, but only the first copy's are read.
    // verilator lint_off UNUSEDSIGNAL
    logic [ROW_BITS-1:0] read_row;
    // verilator lint_on UNUSEDSIGNAL

    assign read_row = bank_read_data[copy][p1_bank];

    for (genvar way = 0; way < WAYS; way++) begin : gen_syndrome_way
      logic [CheckWidth-1:0] read_check;
      logic [CheckWidth-1:0] expected_check;

      assign {read_check, p1_data[copy][way]} = read_row[way*CodeWidth+:CodeWidth];

      jun_secded_enc #(
          .DATA_WIDTH(DataWidth)
      ) u_expected (
          .data (p1_data[copy][way]),
          .check(expected_check)
      );

      assign p1_syndrome[copy][way] = expected_check ^ read_check;
    end

    if (copy == 0) begin : gen_extra
      assign p1_extra = read_row[ExtraBase+:EXTRA_BITS];
    end
  end

  always_ff @(posedge clk) begin
    if (p1_read) begin
      p2_data_q     <= p1_data;
      p2_syndrome_q <= p1_syndrome;
      p2_extra_q    <= p1_extra;
    end
  end

  // P2 CHECK AND CORRECT
  way_t [COPIES-1:0][WAYS-1:0] flip_mask;

  assign raw_data = p2_data_q;
  assign extra    = p2_extra_q;

  for (genvar copy = 0; copy < COPIES; copy++) begin : gen_check_copy
    for (genvar way = 0; way < WAYS; way++) begin : gen_check_way
      jun_secded_dec #(
          .DATA_WIDTH(DataWidth)
      ) u_decode (
          .data          ('0),
          .check         (p2_syndrome_q[copy][way]),
          .corrected_data(flip_mask[copy][way]),
          .single_error  (single_error[copy][way]),
          .double_error  (double_error[copy][way]),
          .syndrome      (syndrome[copy][way])
      );

      assign corrected_data[copy][way] = raw_data[copy][way] ^ flip_mask[copy][way];
    end
  end

`ifndef SYNTHESIS
  // PARAMETER CHECKS
  if (ExtraBase + EXTRA_BITS > ROW_BITS) begin : gen_row_check
    $error(
        "jun_lookup_check: %0d ways and %0d extra bits exceed a %0d-bit row",
        WAYS,
        EXTRA_BITS,
        ROW_BITS
    );
  end
`endif

endmodule
