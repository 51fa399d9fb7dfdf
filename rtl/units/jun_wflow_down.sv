// SN and SLC request ports of the flow sequencer: held round-robin grants and field selects.
module jun_wflow_down
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type req_info_t = jun_pkg::req_info_t,
    parameter type sn_req_t = jun_pkg::sn_req_t,
    localparam int unsigned Requesters = TRACKER_MAX + SF_VICTIM_MAX
) (
    input logic clk,
    input logic rst_n,

    // Only the address, attribute and return fields are read here.
    // verilator lint_off UNUSEDSIGNAL
    input req_info_t [TRACKER_MAX-1:0] entry_info,
    // verilator lint_on UNUSEDSIGNAL

    // SN requests of the entries and the victim-buffer lines
    input  logic        [   Requesters-1:0]                  sn_wants,
    output logic        [   Requesters-1:0]                  sn_grant,
    output logic                                             sn_take,
    input  req_opcode_e [  TRACKER_MAX-1:0]                  entry_sn_opcode,
    input  logic        [  TRACKER_MAX-1:0]                  entry_sn_dwt,
    input  logic        [  TRACKER_MAX-1:0]                  entry_sn_direct,
    input  logic        [  TRACKER_MAX-1:0]                  entry_sn_own_data,
    input  logic        [SF_VICTIM_MAX-1:0][LINE_ADDR_W-1:0] victim_line,
    input  logic        [SF_VICTIM_MAX-1:0]                  victim_full,
    output logic                                             sn_req_valid,
    input  logic                                             sn_req_ready,
    output sn_req_t                                          sn_req,

    // SLC data requests
    input  logic [        Requesters-1:0]                slc_wants,
    output logic [        Requesters-1:0]                slc_grant,
    output logic                                         slc_take,
    input  logic [       TRACKER_MAX-1:0]                entry_slc_write,
    input  logic [       TRACKER_MAX-1:0][SLC_SET_W-1:0] entry_slc_set,
    input  logic [       TRACKER_MAX-1:0][SLC_WAY_W-1:0] entry_slc_way,
    input  logic [     SF_VICTIM_MAX-1:0]                victim_slc_merge,
    input  logic [     SF_VICTIM_MAX-1:0][SLC_SET_W-1:0] victim_set,
    input  logic [     SF_VICTIM_MAX-1:0][SLC_WAY_W-1:0] victim_way,
    output logic                                         slc_req_valid,
    input  logic                                         slc_req_ready,
    input  logic [CFG.slc_data_banks-1:0]                slc_bank_room,
    output logic                                         slc_req_write,
    output logic [         SLC_SET_W-1:0]                slc_req_set,
    output logic [         SLC_WAY_W-1:0]                slc_req_way,
    output logic [       DBUF_LINE_W-1:0]                slc_req_line
);

  localparam int unsigned RequesterWidth = $clog2(Requesters);
  localparam int unsigned SlcBanks = CFG.slc_data_banks;
  localparam int unsigned SlcBankWidth = (SlcBanks > 1) ? $clog2(SlcBanks) : 1;
  localparam logic [NODE_ID_W-1:0] HnNodeId = NODE_ID_W'(CFG.hn_node_id);
  localparam logic [SIZE_W-1:0] LineSize = SIZE_W'(LINE_OFFSET_W);

  // ARBITERS
  // Requesters are the tracker entries followed by the victim-buffer lines. The one-hot grants
  // select the request fields, so the grant indices are not read.
  logic                      sn_grant_valid;
  logic                      slc_grant_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic [RequesterWidth-1:0] sn_grant_index;
  // verilator lint_on UNUSEDSIGNAL

  // A request that waits keeps its grant, because a new requester ahead of the pointer would
  // otherwise take over the port before the waiting one is accepted.
  logic                      sn_hold_q;
  logic [    Requesters-1:0] sn_held_q;
  logic                      slc_hold_q;
  logic [    Requesters-1:0] slc_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sn_hold_q  <= 1'b0;
      slc_hold_q <= 1'b0;
    end else begin
      sn_hold_q  <= sn_grant_valid && !sn_req_ready;
      slc_hold_q <= slc_grant_valid && !slc_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (sn_grant_valid) sn_held_q <= sn_grant;
  end

  jun_rr_arb #(
      .N(Requesters)
  ) u_sn_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (sn_hold_q ? (sn_wants & sn_held_q) : sn_wants),
      .advance    (sn_take),
      .grant      (sn_grant),
      .grant_index(sn_grant_index),
      .grant_valid(sn_grant_valid)
  );

  // SLC ARBITERS
  // Each data bank keeps its own round-robin order over the requesters that name it, and its
  // pointer moves only on grants into that bank. A requester held back by a full bank therefore
  // keeps its place, and the bank's next free slot goes to the first requester in its order. A
  // second round robin picks one bank among those whose queue has room, so that one full bank
  // queue does not hold the port from the others.
  //
  // The pointers move when a grant is made, not when it is taken, and a held grant bypasses the
  // arbiters at the outputs. No other grant can pass a held one, so the order is the same, and
  // the ready from jun_slc_data stays out of the pointer enables and the request masks.
  logic [  Requesters-1:0][  SlcBankWidth-1:0] slc_requester_bank;
  logic [    SlcBanks-1:0][    Requesters-1:0] slc_bank_request;
  logic [    SlcBanks-1:0][    Requesters-1:0] slc_bank_grant;
  logic [    SlcBanks-1:0]                     slc_bank_first;  // the bank's order has a requester
  logic [    SlcBanks-1:0]                     slc_bank_offer;
  logic [    SlcBanks-1:0]                     slc_bank_pick;
  logic                                        slc_new_valid;
  logic                                        slc_new_made;  // a grant not held from before
  logic [  Requesters-1:0]                     slc_new_grant;
  // verilator lint_off UNUSEDSIGNAL
  logic [    SlcBanks-1:0][RequesterWidth-1:0] slc_bank_grant_index;
  logic [SlcBankWidth-1:0]                     slc_bank_pick_index;
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [SlcBankWidth-1:0] slc_bank_of(input logic [SlcBankWidth-1:0] set_low);
    return (SlcBanks > 1) ? set_low : '0;
  endfunction

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      slc_requester_bank[e] = slc_bank_of(entry_slc_set[e][SlcBankWidth-1:0]);
    end
    for (int k = 0; k < SF_VICTIM_MAX; k++) begin
      slc_requester_bank[TRACKER_MAX+k] = slc_bank_of(victim_set[k][SlcBankWidth-1:0]);
    end
    for (int bank = 0; bank < SlcBanks; bank++) begin
      for (int r = 0; r < Requesters; r++) begin
        slc_bank_request[bank][r] = slc_wants[r] && (slc_requester_bank[r] == SlcBankWidth'(bank));
      end
    end
  end

  for (genvar bank = 0; bank < SlcBanks; bank++) begin : gen_slc_bank
    jun_rr_arb #(
        .N(Requesters)
    ) u_order (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (slc_bank_request[bank]),
        .advance    (slc_new_made && slc_bank_pick[bank]),
        .grant      (slc_bank_grant[bank]),
        .grant_index(slc_bank_grant_index[bank]),
        .grant_valid(slc_bank_first[bank])
    );
  end

  assign slc_bank_offer = slc_bank_first & slc_bank_room;

  jun_rr_arb #(
      .N(SlcBanks)
  ) u_slc_bank_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (slc_bank_offer),
      .advance    (slc_new_made),
      .grant      (slc_bank_pick),
      .grant_index(slc_bank_pick_index),
      .grant_valid(slc_new_valid)
  );

  always_comb begin
    slc_new_grant = '0;
    for (int bank = 0; bank < SlcBanks; bank++) begin
      slc_new_grant |= slc_bank_pick[bank] ? slc_bank_grant[bank] : '0;
    end
  end

  // A held grant goes on without room, because an eviction read ahead of the port can fill its
  // bank after the grant.
  assign slc_new_made    = slc_new_valid && !slc_hold_q;
  assign slc_grant       = slc_hold_q ? slc_held_q : slc_new_grant;
  assign slc_grant_valid = slc_hold_q || slc_new_valid;

  always_ff @(posedge clk) begin
    if (!slc_hold_q) slc_held_q <= slc_new_grant;
  end

  assign sn_take       = sn_grant_valid && sn_req_ready;
  assign slc_take      = slc_grant_valid && slc_req_ready;
  assign sn_req_valid  = sn_grant_valid;
  assign slc_req_valid = slc_grant_valid;

  // REQUESTER TAGOP
  // A write that carries the requester's data, or the direct write, takes the requester's TagOp.
  // Match counts only on a plain Immediate write, as at the pass.
  tag_op_e [TRACKER_MAX-1:0] entry_tag_op;

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      entry_tag_op[e] = TAG_OP_INVALID;
      if (entry_sn_own_data[e] && entry_sn_opcode[e] inside {WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL,
          WRITE_NO_SNP_DEF, WRITE_NO_SNP_PTL_CLEAN_SH, WRITE_NO_SNP_FULL_CLEAN_SH,
          WRITE_NO_SNP_PTL_CLEAN_INV, WRITE_NO_SNP_FULL_CLEAN_INV, WRITE_NO_SNP_PTL_CLEAN_INV_POPA,
          WRITE_NO_SNP_FULL_CLEAN_INV_POPA, WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
          WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP}) begin
        entry_tag_op[e] = entry_info[e].tag_op;
      end
      if (entry_tag_op[e] == TAG_OP_MATCH && !(entry_info[e].info.flow == FLOW_IMMEDIATE
          && entry_info[e].info.cmo == CMO_NONE)) begin
        entry_tag_op[e] = TAG_OP_INVALID;
      end
    end
  end

  // SN REQUEST
  // One-hot AND-OR select of the granted requester's fields
  always_comb begin
    logic [$bits(req_opcode_e)-1:0] opcode;
    logic [ $bits(tag_op_e)-1:0]    tag_op;
    sn_req = '0;
    opcode = '0;
    tag_op = '0;
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (sn_grant[e]) begin
        sn_req.owner |= DBUF_LINE_W'(e);
        opcode |= entry_sn_opcode[e];
        sn_req.do_dwt |= entry_sn_dwt[e];
        sn_req.direct |= entry_sn_direct[e];
        sn_req.size   |= (entry_sn_opcode[e] == READ_NO_SNP || entry_sn_dwt[e])
            ? entry_info[e].size : LineSize;
        sn_req.addr |= entry_info[e].addr;
        sn_req.ns |= entry_info[e].ns;
        sn_req.mem_attr |= entry_info[e].mem_attr;
        sn_req.qos |= entry_info[e].qos;
        sn_req.return_nid |= entry_sn_direct[e] ? entry_info[e].src_id : HnNodeId;
        sn_req.return_txn_id |= entry_sn_direct[e] ? entry_info[e].txn_id : '0;
        tag_op |= entry_tag_op[e];
      end
    end
    for (int k = 0; k < SF_VICTIM_MAX; k++) begin
      if (sn_grant[TRACKER_MAX+k]) begin
        sn_req.owner |= DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + k);
        opcode |= victim_full[k] ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL;
        sn_req.size |= LineSize;
        sn_req.addr |= {victim_line[k], LINE_OFFSET_W'(0)};
        sn_req.mem_attr.cacheable |= 1'b1;
        sn_req.return_nid |= HnNodeId;
      end
    end
    sn_req.opcode = req_opcode_e'(opcode);
    sn_req.tag_op = tag_op_e'(tag_op);
  end

  // SLC REQUEST
  // The fields of a new grant are selected from its requester and kept in registers while the
  // grant is held.
  logic                   slc_new_write;
  logic [  SLC_SET_W-1:0] slc_new_set;
  logic [  SLC_WAY_W-1:0] slc_new_way;
  logic [DBUF_LINE_W-1:0] slc_new_line;
  logic                   slc_held_write_q;
  logic [  SLC_SET_W-1:0] slc_held_set_q;
  logic [  SLC_WAY_W-1:0] slc_held_way_q;
  logic [DBUF_LINE_W-1:0] slc_held_line_q;

  always_comb begin
    slc_new_write = 1'b0;
    slc_new_set   = '0;
    slc_new_way   = '0;
    slc_new_line  = '0;
    for (int e = 0; e < TRACKER_MAX; e++) begin
      if (slc_new_grant[e]) begin
        slc_new_write |= entry_slc_write[e];
        slc_new_set |= entry_slc_set[e];
        slc_new_way |= entry_slc_way[e];
        slc_new_line |= DBUF_LINE_W'(e);
      end
    end
    for (int k = 0; k < SF_VICTIM_MAX; k++) begin
      if (slc_new_grant[TRACKER_MAX+k]) begin
        slc_new_write |= !victim_slc_merge[k];
        slc_new_set |= victim_set[k];
        slc_new_way |= victim_way[k];
        slc_new_line |= DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + k);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!slc_hold_q) begin
      slc_held_write_q <= slc_new_write;
      slc_held_set_q   <= slc_new_set;
      slc_held_way_q   <= slc_new_way;
      slc_held_line_q  <= slc_new_line;
    end
  end

  assign slc_req_write = slc_hold_q ? slc_held_write_q : slc_new_write;
  assign slc_req_set   = slc_hold_q ? slc_held_set_q : slc_new_set;
  assign slc_req_way   = slc_hold_q ? slc_held_way_q : slc_new_way;
  assign slc_req_line  = slc_hold_q ? slc_held_line_q : slc_new_line;

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_sn_request_held :
  assert property (sn_req_valid && !sn_req_ready |=> sn_req_valid && $stable(sn_req))
  else $error("jun_wflow_down: SN request changed before it was taken");

  a_slc_request_held :
  assert property (slc_req_valid && !slc_req_ready |=> slc_req_valid && $stable(
      {slc_req_write, slc_req_set, slc_req_way, slc_req_line}
  ))
  else $error("jun_wflow_down: SLC request changed before it was taken");

  a_slc_held_wants :
  assert property (slc_hold_q |-> (slc_wants & slc_held_q) != '0)
  else $error("jun_wflow_down: held SLC requester stopped wanting the port");

  a_slc_grant_requested :
  assert property ((slc_grant & ~slc_wants) == '0 && $onehot0(
      slc_grant
  ) && slc_req_valid == (slc_grant != '0))
  else $error("jun_wflow_down: SLC grant %h outside the requests %h", slc_grant, slc_wants);

  a_slc_grant_has_room :
  assert property (slc_req_valid && !slc_hold_q |-> slc_bank_room[slc_bank_of(
      slc_req_set[SlcBankWidth-1:0]
  )])
  else
    $error(
        "jun_wflow_down: SLC request granted to full bank %0d",
        slc_bank_of(
            slc_req_set[SlcBankWidth-1:0]
        )
    );

  // Wait at the SLC port
  // While a requester waits, each other requester enters its bank at most once, so fewer than
  // Requesters grants enter the bank ahead of it. A wait starts again when its bank changes.
  localparam int unsigned PassWidth = $clog2(Requesters + 1);

  logic [  Requesters-1:0]                   slc_waiting_q;
  logic [  Requesters-1:0][SlcBankWidth-1:0] slc_wait_bank_q;
  logic [  Requesters-1:0][   PassWidth-1:0] slc_passed_q;
  logic [  Requesters-1:0][   PassWidth-1:0] slc_passed;
  logic [SlcBankWidth-1:0]                   slc_take_bank;

  assign slc_take_bank = slc_bank_of(slc_req_set[SlcBankWidth-1:0]);

  always_comb begin
    for (int r = 0; r < Requesters; r++) begin
      slc_passed[r] = (slc_waiting_q[r] && slc_wait_bank_q[r] == slc_requester_bank[r])
          ? slc_passed_q[r] : '0;
      if (slc_take && !slc_grant[r] && slc_take_bank == slc_requester_bank[r]
          && slc_passed[r] < PassWidth'(Requesters)) begin
        slc_passed[r] = slc_passed[r] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slc_waiting_q <= '0;
      slc_passed_q  <= '0;
    end else begin
      slc_waiting_q <= slc_wants & ~(slc_take ? slc_grant : '0);
      slc_passed_q  <= slc_passed;
    end
  end

  always_ff @(posedge clk) begin
    slc_wait_bank_q <= slc_requester_bank;
  end

  // Each requester also records the others that entered its bank during its wait, from the
  // first cycle of its request, and a second entry of one of them fails.
  logic [Requesters-1:0][Requesters-1:0] slc_entered_q;
  logic [Requesters-1:0][Requesters-1:0] slc_entered;
  logic [Requesters-1:0]                 slc_take_in_bank;

  always_comb begin
    for (int r = 0; r < Requesters; r++) begin
      slc_entered[r] = (slc_waiting_q[r] && slc_wants[r]
                        && slc_wait_bank_q[r] == slc_requester_bank[r]) ? slc_entered_q[r] : '0;
      slc_take_in_bank[r] = slc_take && slc_wants[r] && slc_take_bank == slc_requester_bank[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slc_entered_q <= '0;
    end else begin
      for (int r = 0; r < Requesters; r++) begin
        slc_entered_q[r] <= slc_entered[r] | (slc_take_in_bank[r] ? slc_grant : '0);
      end
    end
  end

  for (genvar r = 0; r < Requesters; r++) begin : gen_slc_wait
    a_slc_wait_bounded :
    assert property (!slc_waiting_q[r] || slc_passed_q[r] < PassWidth'(Requesters))
    else
      $error(
          "jun_wflow_down: SLC requester %0d passed over by %0d grants into its bank", r, Requesters
      );

    a_slc_enter_once :
    assert property (!slc_take_in_bank[r] || (slc_grant & slc_entered[r]) == '0)
    else $error("jun_wflow_down: a requester entered the bank twice while requester %0d waited", r);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
