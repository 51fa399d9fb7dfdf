// Link and protocol assertions on every port of the home node slice.
module jun_hn_checker
  import jun_pkg::*;
#(
    parameter jun_pkg::jun_cfg_t CFG = jun_pkg::JUN_CFG_DEFAULT
) (
    input logic             clk,
    input logic             rst_n,
    input logic             rxreq_flit_valid,
    input req_flit_t        rxreq_flit,
    input logic             rxreq_credit_return,
    input logic             rxrsp_flit_valid,
    input rsp_flit_t        rxrsp_flit,
    input logic             rxrsp_credit_return,
    input logic             rxdat_flit_valid,
    input dat_flit_t        rxdat_flit,
    input logic             rxdat_credit_return,
    input logic             txrsp_flit_valid,
    input rsp_flit_t        txrsp_flit,
    input logic             txrsp_credit_return,
    input logic             txdat_flit_valid,
    input dat_flit_t        txdat_flit,
    input logic             txdat_credit_return,
    input logic             txsnp_flit_valid,
    input snp_flit_t        txsnp_flit,
    input logic             txsnp_credit_return,
    input logic             sn_txreq_flit_valid,
    input req_flit_t        sn_txreq_flit,
    input logic             sn_txreq_credit_return,
    input logic             sn_txdat_flit_valid,
    input dat_flit_t        sn_txdat_flit,
    input logic             sn_txdat_credit_return,
    input logic             sn_rxrsp_flit_valid,
    input rsp_flit_t        sn_rxrsp_flit,
    input logic             sn_rxrsp_credit_return,
    input logic             sn_rxdat_flit_valid,
    input dat_flit_t        sn_rxdat_flit,
    input logic             sn_rxdat_credit_return,
    input logic             psel,
    input logic             penable,
    input logic             pwrite,
    input logic      [11:0] paddr,
    input logic      [31:0] pwdata,
    input logic      [ 2:0] pprot,
    input logic      [31:0] prdata,
    input logic             pready,
    input logic             pslverr,
    input logic             irq_err
);

  localparam int unsigned CREDIT_W = 5;  // counts up to 15 outstanding and one over
  localparam int unsigned CHANNELS = 10;
  localparam logic [RN_MAX-1:0] RN_MASK = RN_MAX'((32'd1 << CFG.rn_count) - 1);

  typedef enum int unsigned {
    LINK_TXRSP,
    LINK_TXDAT,
    LINK_TXSNP,
    LINK_SN_TXREQ,
    LINK_SN_TXDAT,
    LINK_RXREQ,
    LINK_RXRSP,
    LINK_RXDAT,
    LINK_SN_RXRSP,
    LINK_SN_RXDAT
  } link_e;

  // CREDIT COUNTS
  // Each channel counts credits its transmitter holds: credit returns in, flits out.

  logic [CHANNELS-1:0] flit_valid;
  logic [CHANNELS-1:0] credit_return;
  logic [CREDIT_W-1:0] credits[CHANNELS];

  assign flit_valid = {
    sn_rxdat_flit_valid,
    sn_rxrsp_flit_valid,
    rxdat_flit_valid,
    rxrsp_flit_valid,
    rxreq_flit_valid,
    sn_txdat_flit_valid,
    sn_txreq_flit_valid,
    txsnp_flit_valid,
    txdat_flit_valid,
    txrsp_flit_valid
  };

  assign credit_return = {
    sn_rxdat_credit_return,
    sn_rxrsp_credit_return,
    rxdat_credit_return,
    rxrsp_credit_return,
    rxreq_credit_return,
    sn_txdat_credit_return,
    sn_txreq_credit_return,
    txsnp_credit_return,
    txdat_credit_return,
    txrsp_credit_return
  };

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_link
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) credits[channel] <= '0;
      else
        credits[channel] <= credits[channel] + CREDIT_W'(credit_return[channel]) -
            CREDIT_W'(flit_valid[channel]);
    end

    a_flit_with_credit :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) flit_valid[channel] |->
        credits[channel] != '0)
    else $error("channel %s: flit without a credit", link_e'(channel));

    a_credits_bounded :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) credits[channel] <= 5'd15)
    else $error("channel %s: more than 15 credits outstanding", link_e'(channel));

    // Every receiver, the slice or a mesh or SN model, holds link_depth places
    a_receive_depth :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) credits[channel] <=
        CREDIT_W'(CFG.link_depth))
    else $error("channel %s: more credits than the receiver's buffer places", link_e'(channel));
  end

  // QUIET IN RESET

  // A simulator that starts every flop at a random value can give the reset
  // synchronizer no edge before the first clock, so the check skips that edge.
  logic first_edge_seen = 1'b0;

  always @(posedge clk) first_edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!first_edge_seen) !rst_n |->
      !txrsp_flit_valid && !txdat_flit_valid && !txsnp_flit_valid && !sn_txreq_flit_valid &&
      !sn_txdat_flit_valid && !rxreq_credit_return && !rxrsp_credit_return &&
      !rxdat_credit_return && !sn_rxrsp_credit_return && !sn_rxdat_credit_return && !pready &&
      !pslverr && !irq_err)
  else $error("slice output active in reset");

  // LEGAL OPCODES

  a_txrsp_opcode :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) txrsp_flit_valid |->
      txrsp_flit.opcode inside {RETRY_ACK, COMP, COMP_DBID_RESP, DBID_RESP, PCRD_GRANT,
                                READ_RECEIPT, DBID_RESP_ORD, COMP_CMO, PERSIST, COMP_PERSIST,
                                TAG_MATCH})
  else $error("TXRSP opcode %0h", txrsp_flit.opcode);

  a_txrsp_fields :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) txrsp_flit_valid |->
      txrsp_flit.src_id == NODE_ID_W'(CFG.hn_node_id) &&
      txrsp_flit.tgt_id < NODE_ID_W'(CFG.rn_count))
  else $error("TXRSP NodeIDs");

  a_txdat_opcode :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) txdat_flit_valid |->
      txdat_flit.opcode == COMP_DATA && txdat_flit.byte_enable == '1 &&
      txdat_flit.tag_op == TAG_OP_INVALID && txdat_flit.home_nid == NODE_ID_W'(CFG.hn_node_id))
  else $error("TXDAT fields");

  a_txsnp_opcode :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) txsnp_flit_valid |->
      txsnp_flit.opcode inside {[SNP_SHARED : SNP_MAKE_INVALID]} && txsnp_flit.do_not_go_to_sd &&
      txsnp_flit.tgt_mask != '0 && (txsnp_flit.tgt_mask & ~RN_MASK) == '0)
  else $error("TXSNP fields");

  a_snoop_txn_id :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) txsnp_flit_valid |->
      txsnp_flit.txn_id < TXN_ID_W'(CFG.tracker_depth) ||
      (txsnp_flit.txn_id >= 8'd64 && txsnp_flit.txn_id < 8'(64 + CFG.sf_victim_depth)))
  else $error("TXSNP TxnID %0d", txsnp_flit.txn_id);

  a_sn_txreq_opcode :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) sn_txreq_flit_valid |->
      sn_txreq_flit.opcode inside {READ_NO_SNP, CLEAN_SHARED, CLEAN_SHARED_PERSIST,
                                   CLEAN_SHARED_PERSIST_SEP, CLEAN_INVALID, CLEAN_INVALID_POPA,
                                   WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL, WRITE_NO_SNP_DEF,
                                   WRITE_NO_SNP_ZERO, [WRITE_NO_SNP_PTL_CLEAN_INV :
                                   WRITE_NO_SNP_FULL_CLEAN_INV_POPA],
                                   WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
                                   WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP})
  else $error("SN TXREQ opcode %0h", sn_txreq_flit.opcode);

  // Generations run 2 to 7, so an SN TxnID is at least 64
  a_sn_txreq_fields :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) sn_txreq_flit_valid |->
      sn_txreq_flit.txn_id >= 8'd64 && !sn_txreq_flit.allow_retry &&
      sn_txreq_flit.order == ORDER_NONE && sn_txreq_flit.tgt_id == NODE_ID_W'(CFG.sn_node_id))
  else $error("SN TXREQ fields");

  a_sn_txdat_opcode :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) sn_txdat_flit_valid |->
      sn_txdat_flit.opcode inside {NON_COPY_BACK_WR_DATA, WRITE_DATA_CANCEL} &&
      sn_txdat_flit.parity == byte_parity(
      sn_txdat_flit.data
  ))
  else $error("SN TXDAT fields");

  // Testbench side: no opcode 0 unless a test sends one on purpose
  a_rx_opcode_nonzero :
  assume property (@(posedge clk) disable iff (rst_n !== 1'b1) (rxreq_flit_valid |->
      rxreq_flit.opcode != REQ_LCRD_RETURN) and (rxrsp_flit_valid |->
      rxrsp_flit.opcode != RSP_LCRD_RETURN));

  // TWO BEATS A DATA MESSAGE
  // Home's own beats leave beat 0 first, with no other flit between on that channel.

  logic      txdat_open;
  dat_flit_t txdat_first;
  logic      sn_txdat_open;
  dat_flit_t sn_txdat_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      txdat_open <= 1'b0;
      sn_txdat_open <= 1'b0;
      txdat_first <= '0;
      sn_txdat_first <= '0;
    end else begin
      if (txdat_flit_valid) begin
        txdat_open  <= !txdat_open;
        txdat_first <= txdat_flit;
      end
      if (sn_txdat_flit_valid) begin
        sn_txdat_open  <= !sn_txdat_open;
        sn_txdat_first <= sn_txdat_flit;
      end
    end
  end

  a_txdat_beats :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) txdat_flit_valid |->
      (txdat_open ? (txdat_flit.beat && txdat_flit.txn_id == txdat_first.txn_id &&
                     txdat_flit.tgt_id == txdat_first.tgt_id) : !txdat_flit.beat))
  else $error("TXDAT beats out of order or interleaved");

  a_sn_txdat_beats :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) sn_txdat_flit_valid |->
      (sn_txdat_open ? (sn_txdat_flit.beat && sn_txdat_flit.txn_id == sn_txdat_first.txn_id &&
                        sn_txdat_flit.opcode == sn_txdat_first.opcode) : !sn_txdat_flit.beat))
  else $error("SN TXDAT beats out of order or interleaved");

  // APB

  // The release is synchronized in two cycles and pready comes from a flop behind
  // it, so zero wait states are required from the third edge after rst_n rises.
  logic [2:0] reset_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_release <= '0;
    else reset_release <= {reset_release[1:0], 1'b1};
  end

  a_apb_zero_wait :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) psel && penable && reset_release[2] |->
      pready)
  else $error("APB access phase without pready");

  a_apb_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) psel && !penable |=>
      psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ))
  else $error("APB setup phase not followed by its access phase");

  a_apb_setup_first :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $rose(penable) |->
      $past(psel && !penable))
  else $error("APB access phase without its setup phase");

  // COVER POINTS

  c_retry :
  cover property (@(posedge clk) txrsp_flit_valid && txrsp_flit.opcode == RETRY_ACK);
  c_grant :
  cover property (@(posedge clk) txrsp_flit_valid && txrsp_flit.opcode == PCRD_GRANT);
  c_back_invalidation :
  cover property (@(posedge clk) txsnp_flit_valid && txsnp_flit.txn_id >= 8'd64);
  c_tx_stall :
  cover property (@(posedge clk) credits[LINK_TXRSP] == '0 && credits[LINK_TXDAT] == '0);
  c_dwt :
  cover property (@(posedge clk) sn_txreq_flit_valid && sn_txreq_flit.do_dwt);
  c_cancel_down :
  cover property (@(posedge clk) sn_txdat_flit_valid && sn_txdat_flit.opcode == WRITE_DATA_CANCEL);
  c_irq :
  cover property (@(posedge clk) irq_err);

  // pprot and pwdata are ignored by the slice, and so here
  logic unused_inputs;
  assign unused_inputs = ^{pprot, pwdata, prdata, pslverr, rxdat_flit, sn_rxrsp_flit,
                           sn_rxdat_flit, rxreq_flit.qos};

endmodule
