// Error reports of the data buffer: parity and poison per writer, SECDED per bank.
module jun_dbuf_errors
  import jun_pkg::*;
#(
    parameter type write_t = dbuf_write_t,
    localparam int unsigned Writers = 3,
    localparam int unsigned Banks = 2 * BEATS_PER_LINE,
    localparam int unsigned ErrorSlots = Writers + Banks + 1,
    localparam int unsigned CheckWidth = secded_check_width(WORD_W + 1)
) (
    input logic clk,
    input logic rst_n,

    // Writer beats as merged, and the words with bad parity. Only the fields that name the beat,
    // its source and its poison are read, and the valid of the RXDAT port alone.
    // verilator lint_off UNUSEDSIGNAL
    input logic   [Writers-1:0]                     in_valid,
    input write_t                                   in_write        [Writers],
    // verilator lint_on UNUSEDSIGNAL
    input logic   [Writers-1:0][WORDS_PER_BEAT-1:0] parity_bad_words,

    // Bank checks
    input logic      [Banks-1:0]                     bank_error_valid,
    input err_type_e [Banks-1:0]                     bank_error_type,
    input logic      [Banks-1:0][   DBUF_LINE_W-1:0] bank_error_line,
    input logic      [Banks-1:0][WORDS_PER_BEAT-1:0] bank_error_words,
    input logic      [Banks-1:0][    CheckWidth-1:0] bank_error_syndrome,

    output logic      [ErrorSlots-1:0]                     error_valid,
    output err_type_e [ErrorSlots-1:0]                     error_type,
    output logic      [ErrorSlots-1:0][   DBUF_LINE_W-1:0] error_line,
    output logic      [ErrorSlots-1:0]                     error_beat,
    output logic      [ErrorSlots-1:0][WORDS_PER_BEAT-1:0] error_words,
    output logic      [ErrorSlots-1:0][    CheckWidth-1:0] error_syndrome
);

  localparam int unsigned WordBytes = WORD_W / 8;

  // PARITY REPORTS
  logic [Writers-1:0]                     parity_error_q;
  logic [Writers-1:0][   DBUF_LINE_W-1:0] parity_line_q;
  logic [Writers-1:0]                     parity_beat_q;
  logic [Writers-1:0][WORDS_PER_BEAT-1:0] parity_words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_error_q <= '0;
    end else begin
      for (int port = 0; port < Writers; port++) begin
        parity_error_q[port] <= (parity_bad_words[port] != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < Writers; port++) begin
      parity_line_q[port]  <= in_write[port].line;
      parity_beat_q[port]  <= in_write[port].beat;
      parity_words_q[port] <= parity_bad_words[port];
    end
  end

  // POISON REPORTS
  // Poison that an RN sends with its own data is logged here, for the words that have an enabled
  // byte, also when the flow drops the data. Snoop data and SN data are logged where they are
  // received.
  logic                      own_poison_error_q;
  logic                      own_poison_beat_q;
  logic [WORDS_PER_BEAT-1:0] own_poison_words_q;
  logic [   DBUF_LINE_W-1:0] own_poison_line_q;
  logic [WORDS_PER_BEAT-1:0] own_poison_words;

  always_comb begin
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      own_poison_words[word] = in_valid[0]
          && (in_write[0].source inside {DBUF_SRC_OWN, DBUF_SRC_DROP})
          && in_write[0].poison[word] && (|in_write[0].byte_enable[word*WordBytes+:WordBytes]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_poison_error_q <= 1'b0;
    end else begin
      own_poison_error_q <= (own_poison_words != '0);
    end
  end

  always_ff @(posedge clk) begin
    own_poison_line_q  <= in_write[0].line;
    own_poison_beat_q  <= in_write[0].beat;
    own_poison_words_q <= own_poison_words;
  end

  // BANK REPORTS
  logic      [Banks-1:0]                     ecc_error_q;
  err_type_e [Banks-1:0]                     ecc_type_q;
  logic      [Banks-1:0][   DBUF_LINE_W-1:0] ecc_line_q;
  logic      [Banks-1:0][WORDS_PER_BEAT-1:0] ecc_words_q;
  logic      [Banks-1:0][    CheckWidth-1:0] ecc_syndrome_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_error_q <= '0;
    end else begin
      ecc_error_q <= bank_error_valid;
    end
  end

  always_ff @(posedge clk) begin
    ecc_type_q     <= bank_error_type;
    ecc_line_q     <= bank_error_line;
    ecc_words_q    <= bank_error_words;
    ecc_syndrome_q <= bank_error_syndrome;
  end

  // SLOTS
  always_comb begin
    for (int port = 0; port < Writers; port++) begin
      error_valid[port]    = parity_error_q[port];
      error_type[port]     = ERR_PARITY;
      error_line[port]     = parity_line_q[port];
      error_beat[port]     = parity_beat_q[port];
      error_words[port]    = parity_words_q[port];
      error_syndrome[port] = '0;
    end
    for (int bank = 0; bank < Banks; bank++) begin
      error_valid[Writers+bank]    = ecc_error_q[bank];
      error_type[Writers+bank]     = ecc_type_q[bank];
      error_line[Writers+bank]     = ecc_line_q[bank];
      error_beat[Writers+bank]     = 1'(bank >> 1);
      error_words[Writers+bank]    = ecc_words_q[bank];
      error_syndrome[Writers+bank] = ecc_syndrome_q[bank];
    end
    error_valid[Writers+Banks]    = own_poison_error_q;
    error_type[Writers+Banks]     = ERR_POISON;
    error_line[Writers+Banks]     = own_poison_line_q;
    error_beat[Writers+Banks]     = own_poison_beat_q;
    error_words[Writers+Banks]    = own_poison_words_q;
    error_syndrome[Writers+Banks] = '0;
  end

endmodule
