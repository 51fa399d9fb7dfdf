// SN receive side: the SN RXRSP and SN RXDAT links and the match of each message to its slot.
module jun_sn_rx
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type rsp_flit_t = jun_pkg::rsp_flit_t,
    parameter type dat_flit_t = jun_pkg::dat_flit_t,
    parameter type write_t = jun_pkg::dbuf_write_t,
    localparam int unsigned Slots = CFG.sn_slots,
    localparam int unsigned SlotSpace = 2 ** SN_SLOT_W,
    localparam int unsigned FreeWidth = SN_SLOT_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic link_enable,

    // SN links
    input  logic      sn_rxrsp_flit_valid,
    input  rsp_flit_t sn_rxrsp_flit,
    output logic      sn_rxrsp_credit_return,
    input  logic      sn_rxdat_flit_valid,
    input  dat_flit_t sn_rxdat_flit,
    output logic      sn_rxdat_credit_return,

    input logic sn_error_poison,  // poison SN read data that carries DERR or NDERR
    input logic rsp_ready,        // SN RXRSP may be popped this cycle

    // Slot table. Only the fields that decide a match and the owner are read.
    input logic       [SlotSpace-1:0]               busy_slot,
    input logic       [SlotSpace-1:0][SN_GEN_W-1:0] generation,
    // verilator lint_off UNUSEDSIGNAL
    input expect_t    [SlotSpace-1:0]               expected,
    input slot_got_t  [SlotSpace-1:0]               got,
    input slot_info_t [SlotSpace-1:0]               info,
    // verilator lint_on UNUSEDSIGNAL

    // SN RXRSP message taken from the link, and its match
    output logic                      rsp_valid,
    output rsp_flit_t                 rsp,
    output logic      [SN_SLOT_W-1:0] rsp_slot,
    output logic                      rsp_named,
    output logic                      rsp_live,
    output logic                      rsp_take,
    output logic                      rsp_keep_dbid,
    output logic                      rsp_cancel,     // DBID response to a dead slot
    output slot_got_t                 rsp_set,
    output logic                      rsp_comp,
    output logic                      rsp_cmo,
    output logic                      rsp_notice,
    output logic                      rsp_kind_ok,
    output logic                      rsp_comp_now,   // a Comp that counts now, its data has left

    // SN RXDAT beat taken from the link, and its match
    output logic                      dat_valid,
    output dat_flit_t                 dat,
    output logic      [SN_SLOT_W-1:0] dat_slot,
    output logic                      dat_named,
    output logic                      dat_live,
    output logic                      dat_take,

    // Data buffer write of read data
    input  logic   dbuf_write_ready,  // SN RXDAT may be popped this cycle
    output logic   dbuf_write_valid,
    output write_t dbuf_write
);

  // LINK RECEIVERS
  // SN RXRSP is popped unless a late Comp event or a full cancel queue needs the cycle, which
  // holds back its credits for a cycle or two. SN RXDAT is popped only while the data buffer is
  // ready, which holds back its credits instead of losing a beat there. A popped beat reaches the
  // data buffer two cycles later.
  // QoS, target and the fields the SN never fills in these messages are not read, nor are the
  // buffer heads.
  // verilator lint_off UNUSEDSIGNAL
  logic      rsp_head_valid;
  rsp_flit_t rsp_head;
  logic      rsp_pop;
  logic      dat_head_valid;
  dat_flit_t dat_head;
  logic      dat_pop;
  // verilator lint_on UNUSEDSIGNAL

  jun_link_rx_stage #(
      .FLIT_T(rsp_flit_t),
      .DEPTH (CFG.link_depth)
  ) u_rxrsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (link_enable),
      .flit_valid   (sn_rxrsp_flit_valid),
      .flit         (sn_rxrsp_flit),
      .credit_return(sn_rxrsp_credit_return),
      .ready        (rsp_ready),
      .head_valid   (rsp_head_valid),
      .head_flit    (rsp_head),
      .pop          (rsp_pop),
      .taken_valid  (rsp_valid),
      .taken_flit   (rsp)
  );

  jun_link_rx_stage #(
      .FLIT_T(dat_flit_t),
      .DEPTH (CFG.link_depth)
  ) u_rxdat (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (link_enable),
      .flit_valid   (sn_rxdat_flit_valid),
      .flit         (sn_rxdat_flit),
      .credit_return(sn_rxdat_credit_return),
      .ready        (dbuf_write_ready),
      .head_valid   (dat_head_valid),
      .head_flit    (dat_head),
      .pop          (dat_pop),
      .taken_valid  (dat_valid),
      .taken_flit   (dat)
  );

  // RESPONSE MATCH
  sn_txn_id_t rsp_txn;
  // Read data and data progress are not touched by SN RXRSP.
  // verilator lint_off UNUSEDSIGNAL
  expect_t    rsp_expect;
  slot_got_t  rsp_got;
  // verilator lint_on UNUSEDSIGNAL
  logic       rsp_dbid;
  logic       rsp_wanted;

  assign rsp_txn = sn_txn_id_t'(rsp.txn_id);
  assign rsp_slot = rsp_txn.slot;
  assign rsp_named  = (rsp_txn.generation >= SN_GEN_W'(SN_GEN_FIRST)) &&
      ({1'b0, rsp_txn.slot} < FreeWidth'(Slots));
  assign rsp_live   = rsp_named && busy_slot[rsp_txn.slot] &&
      (generation[rsp_txn.slot] == rsp_txn.generation);
  assign rsp_expect = expected[rsp_txn.slot];
  assign rsp_got = got[rsp_txn.slot];
  assign rsp_comp = rsp.opcode inside {COMP, COMP_DBID_RESP};
  assign rsp_dbid = rsp.opcode inside {DBID_RESP, COMP_DBID_RESP};
  assign rsp_cmo = (rsp.opcode == COMP_CMO);
  assign rsp_notice = (rsp.opcode == SN_NOTICE);

  always_comb begin
    rsp_set = '0;
    rsp_set.comp = rsp_comp;
    rsp_set.dbid = rsp_dbid && rsp_expect.dbid;
    rsp_set.comp_cmo = rsp_cmo;
    rsp_set.dbid_notice = rsp_notice && (rsp.resp == 3'(NOTICE_DBID_RESP));
    rsp_set.data_notice = rsp_notice && (rsp.resp == 3'(NOTICE_COMP_DATA));
    rsp_set.persist_notice = rsp_notice && (rsp.resp == 3'(NOTICE_PERSIST));

    rsp_kind_ok = rsp_comp || rsp_dbid || rsp_cmo || rsp_set.dbid_notice || rsp_set.data_notice ||
        rsp_set.persist_notice;

    // CompDBIDResp to a request that owes no data (Write Zero, a CMO, a direct write) counts as
    // its Comp, and the DBID is ignored.
    rsp_wanted = (!rsp_comp || (rsp_expect.comp && !rsp_got.comp)) &&
        (!rsp_dbid || (rsp_expect.dbid && !rsp_got.dbid) || (rsp_comp && !rsp_expect.dbid)) &&
        (!rsp_cmo || (rsp_expect.comp_cmo && !rsp_got.comp_cmo)) &&
        (!rsp_set.dbid_notice || (rsp_expect.dbid_notice && !rsp_got.dbid_notice)) &&
        (!rsp_set.data_notice || (rsp_expect.data_notice && !rsp_got.data_notice)) &&
        (!rsp_set.persist_notice || (rsp_expect.persist_notice && !rsp_got.persist_notice));
  end

  assign rsp_take      = rsp_valid && rsp_live && rsp_kind_ok && rsp_wanted;
  assign rsp_keep_dbid = rsp_take && rsp_set.dbid;
  assign rsp_comp_now  = rsp_comp && (!rsp_expect.dbid || rsp_got.data_sent);

  // A DBID response that reaches no live slot is answered with WriteDataCancel, so the SN is
  // never left waiting for data.
  assign rsp_cancel    = rsp_valid && rsp_named && !rsp_live && rsp_dbid;

  // READ DATA MATCH
  sn_txn_id_t                      dat_txn;
  logic       [WORDS_PER_BEAT-1:0] dat_poison;
  write_t                          fill_write;

  assign dat_txn = sn_txn_id_t'(dat.txn_id);
  assign dat_slot = dat_txn.slot;
  assign dat_named = (dat_txn.generation >= SN_GEN_W'(SN_GEN_FIRST)) &&
      ({1'b0, dat_txn.slot} < FreeWidth'(Slots));
  assign dat_live  = dat_named && busy_slot[dat_txn.slot] &&
      (generation[dat_txn.slot] == dat_txn.generation);
  assign dat_take  = dat_valid && dat_live && (dat.opcode == COMP_DATA) &&
      expected[dat_txn.slot].read_data && !got[dat_txn.slot].beats[dat.beat];

  assign dat_poison = dat.poison | {WORDS_PER_BEAT{sn_error_poison && dat.resp_err[1]}};

  always_comb begin
    fill_write              = '0;
    fill_write.line         = info[dat_txn.slot].owner;
    fill_write.beat         = dat.beat;
    fill_write.source       = DBUF_SRC_FILL;
    fill_write.check_parity = 1'b1;
    fill_write.byte_enable  = dat.byte_enable;
    fill_write.poison       = dat_poison;
    fill_write.parity       = dat.parity;
    fill_write.tag          = dat.tag;
    fill_write.data         = dat.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbuf_write_valid <= 1'b0;
    end else begin
      dbuf_write_valid <= dat_take;
    end
  end

  always_ff @(posedge clk) begin
    if (dat_take) begin
      dbuf_write <= fill_write;
    end
  end

endmodule
