// Patrol scrubber of the SLC data banks: one row read, corrected and rewritten per interval.
module jun_slc_scrub
  import jun_pkg::*;
#(
    parameter int unsigned BANKS = 4,
    parameter int unsigned ROWS = 1024,
    parameter int unsigned CHECK_W = secded_check_width(WORD_W + 1),
    localparam int unsigned BankWidth = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned RowWidth = (ROWS > 1) ? $clog2(ROWS) : 1,
    localparam int unsigned CodeWidth = WORD_W + 1 + CHECK_W,
    localparam int unsigned LineCodeWidth = WORDS_PER_LINE * CodeWidth
) (
    input logic clk,
    input logic rst_n,

    input logic        enable,    // init sweep done
    input logic [23:0] interval,  // cycles between rows, zero is off

    // Bank access. The named bank takes no other access from the request to the write-back.
    output logic                     lock_valid,
    output logic [    BankWidth-1:0] lock_bank,
    output logic [     RowWidth-1:0] row,
    output logic                     read_request,
    input  logic                     read_taken,
    input  logic [LineCodeWidth-1:0] read_code,     // RAM output of the bank, two cycles after
    output logic                     write_request,
    input  logic                     write_taken,
    output logic [LineCodeWidth-1:0] write_code,

    // Report of one beat with errors, held until taken
    output logic                      report_valid,
    input  logic                      report_ready,
    output err_type_e                 report_type,
    output logic                      report_beat,
    output logic [WORDS_PER_BEAT-1:0] report_words,
    output logic [       CHECK_W-1:0] report_syndrome
);

  typedef enum logic [2:0] {
    SCRUB_IDLE   = 3'd0,
    SCRUB_READ   = 3'd1,  // waiting for the bank to take the read
    SCRUB_WAIT   = 3'd2,  // RAM read latency
    SCRUB_DECODE = 3'd3,
    SCRUB_ENCODE = 3'd4,
    SCRUB_WRITE  = 3'd5,  // waiting for the bank to take the write-back
    SCRUB_REPORT = 3'd6
  } scrub_state_e;

  scrub_state_e                 state_q;
  logic         [         23:0] count_q;
  logic         [BankWidth-1:0] bank_q;
  logic         [ RowWidth-1:0] row_q;
  logic         [          1:0] wait_q;
  logic                         next_beat_q;

  // CHECK
  logic [LineCodeWidth-1:0]                 code_q;
  logic [WORDS_PER_LINE-1:0][   WORD_W:0] fixed;
  logic [WORDS_PER_LINE-1:0]                single;
  logic [WORDS_PER_LINE-1:0]                double;
  logic [WORDS_PER_LINE-1:0][  CHECK_W-1:0] syndrome;
  logic [WORDS_PER_LINE-1:0][   WORD_W:0] fixed_q;
  logic [WORDS_PER_LINE-1:0]                single_q;
  logic [WORDS_PER_LINE-1:0]                double_q;
  logic [WORDS_PER_LINE-1:0][  CHECK_W-1:0] syndrome_q;
  logic [WORDS_PER_LINE-1:0][  CHECK_W-1:0] new_check;
  logic [LineCodeWidth-1:0]                 write_code_q;

  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : gen_word
    logic [CodeWidth-1:0] code;
    logic [   WORD_W:0] kept;

    assign code = code_q[word*CodeWidth+:CodeWidth];

    jun_secded_dec #(
        .DATA_WIDTH(WORD_W + 1)
    ) u_decode (
        .data          (code[WORD_W:0]),
        .check         (code[CodeWidth-1-:CHECK_W]),
        .corrected_data(fixed[word]),
        .single_error  (single[word]),
        .double_error  (double[word]),
        .syndrome      (syndrome[word])
    );

    // A word that cannot be corrected is written back poisoned over its stored bits.
    assign kept = double_q[word] ? {1'b1, fixed_q[word][WORD_W-1:0]} : fixed_q[word];

    jun_secded_enc #(
        .DATA_WIDTH(WORD_W + 1)
    ) u_encode (
        .data (kept),
        .check(new_check[word])
    );

    always_ff @(posedge clk) begin
      if (state_q == SCRUB_ENCODE) write_code_q[word*CodeWidth+:CodeWidth] <= {new_check[word], kept};
    end
  end

  // SEQUENCE
  logic found;
  logic last_bank;
  logic last_row;
  logic [WORDS_PER_BEAT-1:0] beat_single;
  logic [WORDS_PER_BEAT-1:0] beat_double;

  assign found     = (single_q != '0) || (double_q != '0);
  assign last_bank = (bank_q == BankWidth'(BANKS - 1));
  assign last_row  = (row_q == RowWidth'(ROWS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= SCRUB_IDLE;
      count_q     <= '0;
      bank_q      <= '0;
      row_q       <= '0;
      wait_q      <= '0;
      next_beat_q <= 1'b0;
    end else begin
      unique case (state_q)
        SCRUB_IDLE: begin
          if (!enable || (interval == '0)) begin
            count_q <= '0;
          end else if (count_q >= interval - 1'b1) begin
            count_q <= '0;
            state_q <= SCRUB_READ;
          end else begin
            count_q <= count_q + 1'b1;
          end
        end
        SCRUB_READ: begin
          if (read_taken) begin
            state_q <= SCRUB_WAIT;
            wait_q  <= '0;
          end
        end
        SCRUB_WAIT: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == 2'd1) state_q <= SCRUB_DECODE;
        end
        SCRUB_DECODE: state_q <= SCRUB_ENCODE;
        SCRUB_ENCODE: state_q <= found ? SCRUB_WRITE : SCRUB_IDLE;
        SCRUB_WRITE: begin
          if (write_taken) begin
            state_q     <= SCRUB_REPORT;
            next_beat_q <= 1'b0;
          end
        end
        default: begin
          if (!report_valid || report_ready) begin
            if (next_beat_q) state_q <= SCRUB_IDLE;
            next_beat_q <= 1'b1;
          end
        end
      endcase

      // The walk moves on as each row is taken, bank by bank.
      if (state_q == SCRUB_READ && read_taken) begin
        bank_q <= last_bank ? '0 : bank_q + 1'b1;
        if (last_bank) row_q <= last_row ? '0 : row_q + 1'b1;
      end
    end
  end

  // The read data is taken in the cycle it leaves the RAM, and its row is remembered for the
  // write-back because the walk has moved on.
  logic [BankWidth-1:0] access_bank_q;
  logic [ RowWidth-1:0] access_row_q;

  always_ff @(posedge clk) begin
    if (state_q == SCRUB_READ && read_taken) begin
      access_bank_q <= bank_q;
      access_row_q  <= row_q;
    end
    if (state_q == SCRUB_WAIT && wait_q == 2'd1) code_q <= read_code;
    if (state_q == SCRUB_DECODE) begin
      fixed_q    <= fixed;
      single_q   <= single;
      double_q   <= double;
      syndrome_q <= syndrome;
    end
  end

  assign lock_valid    = state_q inside {SCRUB_READ, SCRUB_WAIT, SCRUB_DECODE, SCRUB_ENCODE,
                                         SCRUB_WRITE};
  assign lock_bank     = (state_q == SCRUB_READ) ? bank_q : access_bank_q;
  assign row           = (state_q == SCRUB_READ) ? row_q : access_row_q;
  assign read_request  = (state_q == SCRUB_READ);
  assign write_request = (state_q == SCRUB_WRITE);
  assign write_code    = write_code_q;

  // REPORTS
  // One report per beat that holds an error, uncorrectable words first, as for a read.
  assign beat_single = single_q[next_beat_q*WORDS_PER_BEAT+:WORDS_PER_BEAT];
  assign beat_double = double_q[next_beat_q*WORDS_PER_BEAT+:WORDS_PER_BEAT];

  assign report_valid = (state_q == SCRUB_REPORT) && ((beat_single | beat_double) != '0);
  assign report_type  = (beat_double != '0) ? ERR_SLC_DATA_UE : ERR_SLC_DATA_CE;
  assign report_beat  = next_beat_q;
  assign report_words = (beat_double != '0) ? beat_double : beat_single;

  always_comb begin
    report_syndrome = '0;
    for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
      if (report_words[word]) report_syndrome = syndrome_q[next_beat_q*WORDS_PER_BEAT+word];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  read_taken_requested :
  assert property (read_taken |-> read_request)
  else $error("jun_slc_scrub: read taken with no scrub read");

  write_taken_requested :
  assert property (write_taken |-> write_request)
  else $error("jun_slc_scrub: write taken with no scrub write-back");

  report_held :
  assert property (report_valid && !report_ready |=> report_valid && $stable(
      {report_type, report_beat, report_words, report_syndrome}
  ))
  else $error("jun_slc_scrub: report changed before it was taken");

  lock_held_through_write :
  assert property (write_request |-> lock_valid && lock_bank == access_bank_q)
  else $error("jun_slc_scrub: write-back outside the bank lock");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
