// Write data fetch of the system cache data array: whole lines out of the data buffer, overlapped across banks.
module jun_slc_data_fetch
  import jun_pkg::*;
#(
    parameter int unsigned BANKS = 4,
    parameter type beat_t = dbuf_beat_t,
    localparam int unsigned BankWidth = (BANKS > 1) ? $clog2(BANKS) : 1,
    localparam int unsigned CheckWidth = secded_check_width(WORD_W + 1),
    localparam int unsigned CodeWidth = WORD_W + 1 + CheckWidth,
    localparam int unsigned BeatCodeWidth = WORDS_PER_BEAT * CodeWidth,
    localparam int unsigned LineCodeWidth = BEATS_PER_LINE * BeatCodeWidth
) (
    input logic clk,
    input logic rst_n,

    // Heads of the bank queues
    input logic [BANKS-1:0]                  head_valid,
    input logic [BANKS-1:0]                  head_write,
    input logic [BANKS-1:0][DBUF_LINE_W-1:0] head_line,
    input logic [BANKS-1:0]                  head_pop,

    // Data buffer reads
    output logic                    store_req_valid,
    input  logic                    store_req_ready,
    output logic  [DBUF_LINE_W-1:0] store_req_line,
    output logic                    store_req_beat,
    input  logic                    store_rsp_valid,
    // Parity is not stored, because each word is kept under SECDED and parity is rebuilt on reads.
    // verilator lint_off UNUSEDSIGNAL
    input  beat_t                   store_rsp,
    input  beat_t                   store_rsp_upper,
    // verilator lint_on UNUSEDSIGNAL

    // Line that arrives now, encoded for its bank
    output logic                     arrive_valid,
    output logic [    BankWidth-1:0] arrive_bank,
    output logic [LineCodeWidth-1:0] arrive_code
);

  localparam int unsigned Banks = BANKS;

  // PICK
  // One bank a cycle is picked among those whose head write has not been fetched, and the pick is
  // held until the buffer takes it. The next pick can go in the cycle after, so fetches of
  // different banks overlap.
  logic [    Banks-1:0] fetch_request;
  logic [    Banks-1:0] fetch_grant;
  logic [BankWidth-1:0] fetch_grant_index;
  logic                 fetch_grant_valid;
  logic [    Banks-1:0] fetch_started_q;
  logic                 fetch_hold_q;
  logic [BankWidth-1:0] fetch_bank_q;
  logic [    Banks-1:0] fetch_held_q;  // one-hot of fetch_bank_q
  logic [BankWidth-1:0] fetch_bank;
  logic [    Banks-1:0] fetch_select;
  logic                 fetch_take;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      fetch_request[bank] = head_valid[bank] && head_write[bank] && !fetch_started_q[bank];
    end
  end

  jun_rr_arb #(
      .N(Banks)
  ) u_fetch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (fetch_request),
      .advance    (!fetch_hold_q && fetch_grant_valid),
      .grant      (fetch_grant),
      .grant_index(fetch_grant_index),
      .grant_valid(fetch_grant_valid)
  );

  assign fetch_bank      = fetch_hold_q ? fetch_bank_q : fetch_grant_index;
  assign fetch_select    = fetch_hold_q ? fetch_held_q : fetch_grant;
  assign store_req_valid = fetch_hold_q || fetch_grant_valid;
  assign store_req_beat  = 1'b0;  // whole lines, beat 0 first
  assign fetch_take      = store_req_valid && store_req_ready;

  // The offered line is an AND-OR over the one-hot pick rather than a mux on its index, because
  // the line goes on to every reader arbiter of the data buffer in the same cycle.
  always_comb begin
    store_req_line = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (fetch_select[bank]) begin
        store_req_line = store_req_line | head_line[bank];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_hold_q    <= 1'b0;
      fetch_bank_q    <= '0;
      fetch_held_q    <= '0;
      fetch_started_q <= '0;
    end else begin
      if (!fetch_hold_q && fetch_grant_valid) begin
        fetch_hold_q <= !fetch_take;
        fetch_bank_q <= fetch_grant_index;
        fetch_held_q <= fetch_grant;
      end else if (fetch_take) begin
        fetch_hold_q <= 1'b0;
      end
      for (int bank = 0; bank < Banks; bank++) begin
        if (!fetch_hold_q && fetch_grant[bank]) begin
          fetch_started_q[bank] <= 1'b1;
        end else if (head_pop[bank] && head_write[bank]) begin
          fetch_started_q[bank] <= 1'b0;
        end
      end
    end
  end

  // ANSWERS
  // The buffer answers a fixed two cycles after a request is taken, with both beats.
  logic [1:0]                fetch_pending_q;
  logic [1:0][BankWidth-1:0] fetch_pending_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending_q <= '0;
    end else begin
      fetch_pending_q <= {fetch_pending_q[0], fetch_take};
    end
  end

  always_ff @(posedge clk) begin
    fetch_pending_bank_q <= {fetch_pending_bank_q[0], fetch_bank};
  end

  beat_t [BEATS_PER_LINE-1:0] store_beat;

  assign store_beat = {store_rsp_upper, store_rsp};

  for (genvar beat = 0; beat < BEATS_PER_LINE; beat++) begin : gen_store_beat
    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : gen_store_code
      localparam int unsigned Base = beat * BeatCodeWidth + word * CodeWidth;
      logic [CheckWidth-1:0] check;

      jun_secded_enc #(
          .DATA_WIDTH(WORD_W + 1)
      ) u_encode (
          .data ({store_beat[beat].poison[word], store_beat[beat].data[word*WORD_W+:WORD_W]}),
          .check(check)
      );

      assign arrive_code[Base+:CodeWidth] = {
        check, store_beat[beat].poison[word], store_beat[beat].data[word*WORD_W+:WORD_W]
      };
    end
  end

  assign arrive_valid = fetch_pending_q[1];
  assign arrive_bank  = fetch_pending_bank_q[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); store_request_held :
  assert property (store_req_valid && !store_req_ready |=> store_req_valid && $stable(
      {store_req_line, store_req_beat}
  ))
  else $error("jun_slc_data_fetch: store request changed while waiting");

  store_answer_expected :
  assert property (store_rsp_valid == fetch_pending_q[1])
  else $error("jun_slc_data_fetch: data buffer answer does not match a request two cycles before");

  store_line_whole :
  assert property (store_rsp_valid |-> store_rsp.byte_enable == '1 &&
                   store_rsp_upper.byte_enable == '1)
  else
    $error(
        "jun_slc_data_fetch: line written to the cache is not whole, bytes %h %h",
        store_rsp_upper.byte_enable,
        store_rsp.byte_enable
    );

  started_bank_waits :
  assert property (store_req_valid |-> head_valid[fetch_bank] && head_write[fetch_bank])
  else $error("jun_slc_data_fetch: fetch offered for bank %0d without a head write", fetch_bank);

  select_is_bank :
  assert property (store_req_valid |-> fetch_select == (Banks'(1) << fetch_bank))
  else
    $error("jun_slc_data_fetch: one-hot pick %b disagrees with bank %0d", fetch_select, fetch_bank);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
