// Formal harness of the SLC data request port of the flow sequencer.
module fv_wflow_down (
    input logic clk,
    input logic rst_n,

    // Free stimulus, made legal below
    input logic [jun_pkg::TRACKER_MAX+jun_pkg::SF_VICTIM_MAX-1:0]                        wants,
    input logic [                     jun_pkg::TRACKER_MAX-1:0]                        entry_write,
    input logic [                     jun_pkg::TRACKER_MAX-1:0][jun_pkg::SLC_SET_W-1:0] entry_set,
    input logic [                     jun_pkg::TRACKER_MAX-1:0][jun_pkg::SLC_WAY_W-1:0] entry_way,
    input logic [                   jun_pkg::SF_VICTIM_MAX-1:0]                        victim_merge,
    input logic [                   jun_pkg::SF_VICTIM_MAX-1:0][jun_pkg::SLC_SET_W-1:0] victim_set,
    input logic [                   jun_pkg::SF_VICTIM_MAX-1:0][jun_pkg::SLC_WAY_W-1:0] victim_way,
    input logic                                                                        req_ready,
    input logic [                                          3:0]                        bank_room,
    input logic [                                          6:0]                        watched_offer,
    input logic [                                          6:0]                        other_offer,
    input logic [                                          1:0]                        bank_offer
);

  import jun_pkg::*;

  // Four data banks as in the default build. The port always has its 72 requesters, because
  // their count does not follow the configuration.
  localparam jun_cfg_t CFG = fv_cfg_pkg::fv_cfg_slc_banks(4);

  localparam int unsigned N = TRACKER_MAX + SF_VICTIM_MAX;
  localparam int unsigned BANKS = CFG.slc_data_banks;

  // RESET
  logic reset_done_q;

  fv_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_done(reset_done_q)
  );

  // DUT
  logic [          N-1:0] slc_grant;
  logic                   slc_take;
  logic                   slc_req_valid;
  logic                   slc_req_write;
  logic [  SLC_SET_W-1:0] slc_req_set;
  logic [  SLC_WAY_W-1:0] slc_req_way;
  logic [DBUF_LINE_W-1:0] slc_req_line;
  logic [          N-1:0] sn_grant;
  logic                   sn_take;
  logic                   sn_req_valid;
  sn_req_t                sn_req;

  jun_wflow_down #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .entry_info      ('0),
      .sn_wants        ('0),
      .sn_grant        (sn_grant),
      .sn_take         (sn_take),
      .entry_sn_opcode ('0),
      .entry_sn_dwt    ('0),
      .entry_sn_direct ('0),
      .entry_sn_own_data('0),
      .victim_line     ('0),
      .victim_full     ('0),
      .sn_req_valid    (sn_req_valid),
      .sn_req_ready    (1'b0),
      .sn_req          (sn_req),
      .slc_wants       (wants),
      .slc_grant       (slc_grant),
      .slc_take        (slc_take),
      .entry_slc_write (entry_write),
      .entry_slc_set   (entry_set),
      .entry_slc_way   (entry_way),
      .victim_slc_merge(victim_merge),
      .victim_set      (victim_set),
      .victim_way      (victim_way),
      .slc_req_valid   (slc_req_valid),
      .slc_req_ready   (req_ready),
      .slc_bank_room   (bank_room),
      .slc_req_write   (slc_req_write),
      .slc_req_set     (slc_req_set),
      .slc_req_way     (slc_req_way),
      .slc_req_line    (slc_req_line)
  );

  // REQUESTERS
  // A requester may raise or drop its request and change its set in any cycle, except that a
  // granted request not yet taken is held by jun_wflow until it is taken.
  logic [N-1:0][1:0] bank_of;
  logic [  1:0]      take_bank;

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) bank_of[e] = entry_set[e][1:0];
    for (int k = 0; k < SF_VICTIM_MAX; k++) bank_of[TRACKER_MAX+k] = victim_set[k][1:0];
  end

  assign take_bank = slc_req_set[1:0];

  logic                   held_q;
  logic [          N-1:0] held_grant_q;
  logic                   held_write_q;
  logic [  SLC_SET_W-1:0] held_set_q;
  logic [  SLC_WAY_W-1:0] held_way_q;
  logic [DBUF_LINE_W-1:0] held_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 1'b0;
    else held_q <= slc_req_valid && !req_ready;
  end

  always_ff @(posedge clk) begin
    held_grant_q <= slc_grant;
    held_write_q <= slc_req_write;
    held_set_q   <= slc_req_set;
    held_way_q   <= slc_req_way;
    held_line_q  <= slc_req_line;
  end

  always_comb begin
    if (reset_done_q && held_q) m_held_wants : assume ((wants & held_grant_q) != '0);
  end

  // WATCHED PAIR
  // Two requesters, chosen freely in the reset cycle, are watched. While the watched one wants
  // one bank without its grant being taken, the other must enter that bank at most once. The wait
  // counts from the first cycle of the request and ends when the request drops, is taken or
  // names another bank.
  logic [6:0] watched_q;
  logic [6:0] other_q;

  always_ff @(posedge clk) begin
    if (!reset_done_q) begin
      watched_q <= watched_offer;
      other_q   <= other_offer;
    end
  end

  always_comb begin
    if (reset_done_q) begin
      m_pair : assume (int'(watched_q) < N && int'(other_q) < N && watched_q != other_q);
    end
  end

  logic       waiting_q;  // the watched requester wanted last cycle and was not taken
  logic [1:0] wait_bank_q;
  logic       entered_q;  // the other requester entered the wait's bank during the wait
  logic       wait_goes_on;
  logic       entered_before;
  logic       other_enters;

  assign wait_goes_on = waiting_q && wants[watched_q] && bank_of[watched_q] == wait_bank_q;
  assign entered_before = wait_goes_on && entered_q;
  assign other_enters = wants[watched_q] && slc_take && slc_grant[other_q]
      && take_bank == bank_of[watched_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      entered_q <= 1'b0;
    end else begin
      waiting_q <= wants[watched_q] && !(slc_take && slc_grant[watched_q]);
      entered_q <= entered_before || other_enters;
    end
  end

  always_ff @(posedge clk) begin
    wait_bank_q <= bank_of[watched_q];
  end

  // WATCHED BANK
  // One bank, chosen freely in the reset cycle, is watched while it offers a requester and
  // shows room without being picked. Each new grant into another bank passes it over.
  logic [1:0] watched_bank_q;
  logic       bank_offered;
  logic       bank_waiting_q;
  logic [2:0] bank_passed_q;
  logic [2:0] bank_passed;
  logic       new_grant;

  always_ff @(posedge clk) begin
    if (!reset_done_q) watched_bank_q <= bank_offer;
  end

  always_comb begin
    bank_offered = 1'b0;
    for (int r = 0; r < N; r++) begin
      bank_offered |= wants[r] && bank_of[r] == watched_bank_q;
    end
    bank_offered &= bank_room[watched_bank_q];
  end

  assign new_grant = slc_req_valid && !held_q;
  assign bank_passed = (bank_waiting_q && bank_offered) ? bank_passed_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_waiting_q <= 1'b0;
      bank_passed_q  <= '0;
    end else begin
      bank_waiting_q <= bank_offered && !(new_grant && take_bank == watched_bank_q);
      bank_passed_q  <= (bank_offered && new_grant && take_bank != watched_bank_q
                         && bank_passed != '1) ? bank_passed + 1'b1 : bank_passed;
    end
  end

  // HELPER INVARIANTS
  // Each bank order points past its last grant, so the requesters ahead of its pointer form
  // the top of the vector. A held grant is the last one made into its bank. While the watched
  // requester waits after the other one entered, the bank's order reaches the watched one first.
  // The bank round robin points past its last pick too, and the watched bank's passes and the
  // banks still ahead of it add up to at most three.
  logic [BANKS-1:0][N-1:0] after_last;
  logic [      N-1:0]        bank_pointer;
  logic [      N-1:0]        held_pointer;
  logic [        6:0]        held_index;
  logic                      held_sane;
  logic                      pointers_sane;
  logic                      watched_first;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_pointer
    assign after_last[bank] = u_dut.gen_slc_bank[bank].u_order.after_last_q;
  end

  always_comb begin
    held_index = '0;
    for (int r = 0; r < N; r++) begin
      if (held_grant_q[r]) held_index |= 7'(r);
    end
  end

  assign bank_pointer = after_last[wait_bank_q];
  assign held_pointer = after_last[held_set_q[1:0]];

  always_comb begin
    pointers_sane = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      pointers_sane &= ((~after_last[bank]) & ((~after_last[bank]) + 1'b1)) == '0;
    end
  end

  assign held_sane = held_q == u_dut.slc_hold_q
      && (!held_q || (held_grant_q == u_dut.slc_held_q && held_grant_q != '0
                      && (held_grant_q & (held_grant_q - 1'b1)) == '0
                      && held_write_q == u_dut.slc_held_write_q
                      && held_set_q == u_dut.slc_held_set_q && held_way_q == u_dut.slc_held_way_q
                      && held_line_q == u_dut.slc_held_line_q
                      && held_pointer == N'({(N + 1) {1'b1}} << (held_index + 1'b1))));

  // Order from the pointer, wrapping to the bottom
  assign watched_first = bank_pointer[watched_q]
      ? (!bank_pointer[other_q] || other_q > watched_q)
      : (!bank_pointer[other_q] && other_q > watched_q);

  // Banks ahead of the watched one in the bank round robin
  logic [BANKS-1:0] bank_after_last;
  logic [BANKS-1:0] banks_below;
  logic [BANKS-1:0] banks_ahead;
  logic [      2:0] banks_ahead_count;

  assign bank_after_last = u_dut.u_slc_bank_arb.after_last_q;
  assign banks_below = (BANKS'(1) << watched_bank_q) - 1'b1;
  assign banks_ahead = bank_after_last[watched_bank_q] ? (bank_after_last & banks_below)
      : (bank_after_last | banks_below);

  always_comb begin
    banks_ahead_count = '0;
    for (int bank = 0; bank < BANKS; bank++) banks_ahead_count += 3'(banks_ahead[bank]);
  end

  always_comb begin
    if (reset_done_q && rst_n) begin
      h_port : assert (pointers_sane && held_sane
                       && ((~bank_after_last) & ((~bank_after_last) + 1'b1)) == '0);
      h_bank_turn : assert (!bank_waiting_q
                            || 32'(bank_passed_q) + 32'(banks_ahead_count) <= BANKS - 1);
      h_order : assert (!(waiting_q && entered_q) || (held_q && held_grant_q[watched_q])
                        || (watched_first && !(held_q && held_grant_q[other_q]
                                               && held_set_q[1:0] == wait_bank_q)));
    end
  end

`ifdef FV_COVER
  // REACH
  // Grants taken into the watched requester's bank during its wait, up to 7
  logic [2:0] passed_q;
  logic [2:0] passed_before;
  logic       passed_now;

  assign passed_before = wait_goes_on ? passed_q : '0;
  assign passed_now = wants[watched_q] && slc_take && !slc_grant[watched_q]
      && take_bank == bank_of[watched_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      passed_q <= (passed_now && passed_before != '1) ? passed_before + 1'b1 : passed_before;
    end
  end

  always_comb begin
    if (reset_done_q && rst_n) begin
      c_asks_again : cover (entered_before && wants[other_q] && bank_of[other_q] == wait_bank_q);
      c_behind_held : cover (wait_goes_on && held_q && !held_grant_q[watched_q]
                             && held_set_q[1:0] == wait_bank_q);
      c_bank_full : cover (entered_before && !bank_room[wait_bank_q]);
      c_taken_after : cover (entered_before && slc_take && slc_grant[watched_q]);
      c_four_ahead : cover (passed_before >= 3'd4 && slc_take && slc_grant[watched_q]);
    end
  end
`endif

  // PROPERTIES
  always_comb begin
    if (reset_done_q && rst_n) begin
      // One-hot grant within the requests, valid exactly with a grant
      a_grant_requested : assert ((slc_grant & ~wants) == '0
                                  && (slc_grant & (slc_grant - 1'b1)) == '0
                                  && slc_req_valid == (slc_grant != '0));

      // A new grant goes to a bank with room, and a held one keeps its request
      a_grant_has_room : assert (!slc_req_valid || held_q || bank_room[take_bank]);
      a_request_held : assert (!held_q || (slc_req_valid && slc_grant == held_grant_q
                                           && slc_req_write == held_write_q
                                           && slc_req_set == held_set_q
                                           && slc_req_way == held_way_q
                                           && slc_req_line == held_line_q));

      // While the watched requester waits, the other one enters its bank at most once
      a_enter_once : assert (!(entered_before && other_enters));

      // A bank that offers a requester and shows room is passed over by at most three new
      // grants into other banks
      a_bank_turn : assert (32'(bank_passed) <= BANKS - 1);
    end
  end

endmodule
