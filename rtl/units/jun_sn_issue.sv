// SN request issue: slot choice, request flit build and the SN TXREQ link.
module jun_sn_issue
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type req_flit_t = jun_pkg::req_flit_t,
    parameter type sn_req_t = jun_pkg::sn_req_t,
    localparam int unsigned SlotSpace = 2 ** SN_SLOT_W,
    localparam int unsigned EvictIndexWidth = $clog2(EVICT_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Requests of the flow sequencer
    input  logic    req_valid,
    output logic    req_ready,
    input  sn_req_t req,
    input  logic    req_reissue,
    output logic    [TXN_ID_W-1:0] req_txn_id,

    // Eviction queue write-backs
    input  logic                       evict_write_valid,
    output logic                       evict_write_ready,
    input  logic [EvictIndexWidth-1:0] evict_write_index,
    input  logic [    LINE_ADDR_W-1:0] evict_write_line,
    input  logic                       evict_write_reissue,

    // Slot table
    input  logic       [SlotSpace-1:0]               resend,       // failed write to send again
    input  slot_info_t [SlotSpace-1:0]               info,
    input  logic       [SlotSpace-1:0]               free_slot,
    input  logic       [SlotSpace-1:0][SN_GEN_W-1:0] generation,
    output logic                                     open_valid,
    output logic                                     open_resend,
    output logic       [SN_SLOT_W-1:0]               open_slot,
    output expect_t                                  open_expect,
    output slot_info_t                               open_info,

    // SN TXREQ link
    output logic      flit_valid,
    output req_flit_t flit,
    input  logic      credit_return
);

  localparam logic [NODE_ID_W-1:0] HomeId = NODE_ID_W'(CFG.hn_node_id);
  localparam logic [NODE_ID_W-1:0] SnId = NODE_ID_W'(CFG.sn_node_id);
  localparam logic [SIZE_W-1:0] LineSize = SIZE_W'(LINE_OFFSET_W);

  // SLOT CHOICE
  // A failed write is sent again from its own slot.
  logic                       any_free;
  logic                       link_ready;
  logic       [SN_SLOT_W-1:0] free_pick;
  logic                       resend_valid;
  logic       [SN_SLOT_W-1:0] resend_slot;
  slot_info_t                 resend_info;
  sn_txn_id_t                 open_txn;

  always_comb begin
    free_pick   = '0;
    resend_slot = '0;
    for (int slot = SlotSpace - 1; slot >= 0; slot--) begin
      if (free_slot[slot]) begin
        free_pick = SN_SLOT_W'(slot);
      end
      if (resend[slot]) begin
        resend_slot = SN_SLOT_W'(slot);
      end
    end
  end

  assign any_free     = (free_slot != '0);
  assign resend_valid = (resend != '0);
  assign resend_info  = info[resend_slot];
  assign open_slot    = open_resend ? resend_slot : free_pick;
  assign open_txn     = '{generation: generation[open_slot], slot: open_slot};

  // SOURCE CHOICE
  // A write sent again goes first, since it holds its slot already and is rare.
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] new_grant;  // the index is used instead
  // verilator lint_on UNUSEDSIGNAL
  logic       new_valid;
  logic       open_evict;

  jun_rr_arb #(
      .N(2)
  ) u_source_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    ({evict_write_valid, req_valid} & {2{any_free && link_ready && !resend_valid}}),
      .advance    (new_valid),
      .grant      (new_grant),
      .grant_index(open_evict),
      .grant_valid(new_valid)
  );

  assign open_resend       = resend_valid && link_ready;
  assign open_valid        = open_resend || new_valid;
  assign req_ready         = new_valid && !open_evict;
  assign evict_write_ready = new_valid && open_evict;
  assign req_txn_id        = open_txn;

  // REQUEST FIELDS
  // A victim write-back is a cacheable full line with QoS zero, and every other request carries
  // the flow sequencer's fields. A write sent again repeats what its slot kept.
  slot_info_t new_info;

  always_comb begin
    new_info = '0;
    if (open_evict) begin
      new_info.owner              = DBUF_LINE_W'(DBUF_EVICT_BASE) + DBUF_LINE_W'(evict_write_index);
      new_info.line               = evict_write_line;
      new_info.opcode             = WRITE_NO_SNP_FULL;
      new_info.size               = LineSize;
      new_info.mem_attr.cacheable = 1'b1;
      new_info.tag_op             = TAG_OP_INVALID;
      new_info.reissue            = evict_write_reissue;
    end else begin
      new_info.owner         = req.owner;
      new_info.line          = req.addr[ADDR_W-1:LINE_OFFSET_W];
      new_info.offset        = req.addr[LINE_OFFSET_W-1:0];
      new_info.opcode        = req.opcode;
      new_info.do_dwt        = req.do_dwt;
      new_info.direct        = req.direct;
      new_info.size          = req.size;
      new_info.ns            = req.ns;
      new_info.mem_attr      = req.mem_attr;
      new_info.qos           = req.qos;
      new_info.return_nid    = req.return_nid;
      new_info.return_txn_id = req.return_txn_id;
      new_info.tag_op        = req.tag_op;
      new_info.reissue       = req_reissue;
    end
  end

  assign open_info   = open_resend ? resend_info : new_info;
  assign open_expect = expect_of(open_info.opcode, open_info.do_dwt, open_info.direct);

  // FLIT BUILD
  // Direct requests carry the requester's return IDs, and every other request names Home and its
  // own TxnID.
  req_flit_t open_flit;

  always_comb begin
    open_flit               = '0;
    open_flit.qos           = open_info.qos;
    open_flit.tgt_id        = SnId;
    open_flit.src_id        = HomeId;
    open_flit.txn_id        = open_txn;
    open_flit.return_nid    = open_info.direct ? open_info.return_nid : HomeId;
    open_flit.return_txn_id = open_info.direct ? open_info.return_txn_id : open_txn;
    open_flit.opcode        = open_info.opcode;
    open_flit.size          = open_info.size;
    open_flit.addr          = {open_info.line, open_info.offset};
    open_flit.ns            = open_info.ns;
    open_flit.mem_attr      = open_info.mem_attr;
    open_flit.do_dwt        = open_info.do_dwt;
    open_flit.tag_op        = open_info.tag_op;
  end

  // LINK
  jun_link_tx #(
      .FLIT_T     (req_flit_t),
      .MAX_CREDITS(15)
  ) u_link (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (open_valid),
      .in_ready     (link_ready),
      .in_flit      (open_flit),
      .flit_valid   (flit_valid),
      .flit         (flit),
      .credit_return(credit_return)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); request_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req))
  else
    $error("jun_sn_issue: request of owner %0d dropped or changed while waiting", $past(req.owner));

  evict_held :
  assert property (evict_write_valid && !evict_write_ready |=> evict_write_valid && $stable(
      {evict_write_index, evict_write_line, evict_write_reissue}
  ))
  else
    $error("jun_sn_issue: write-back of eviction entry %0d dropped or changed", evict_write_index);

  request_opcode_known :
  assert property (req_valid |-> req.opcode inside {READ_NO_SNP, WRITE_NO_SNP_PTL,
      WRITE_NO_SNP_FULL, WRITE_NO_SNP_DEF, WRITE_NO_SNP_ZERO, CLEAN_SHARED, CLEAN_SHARED_PERSIST,
      CLEAN_SHARED_PERSIST_SEP, CLEAN_INVALID, CLEAN_INVALID_POPA, WRITE_NO_SNP_PTL_CLEAN_INV,
      WRITE_NO_SNP_PTL_CLEAN_SH, WRITE_NO_SNP_FULL_CLEAN_INV, WRITE_NO_SNP_FULL_CLEAN_SH,
      WRITE_NO_SNP_PTL_CLEAN_INV_POPA, WRITE_NO_SNP_FULL_CLEAN_INV_POPA,
      WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP, WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP})
  else $error("jun_sn_issue: opcode %0h is not sent to the SN", req.opcode);

  request_owner_known :
  assert property (req_valid |-> req.owner < DBUF_LINE_W'(DBUF_EVICT_BASE))
  else $error("jun_sn_issue: request names owner %0d of the eviction queue", req.owner);

  dwt_is_direct :
  assert property (req_valid && req.do_dwt |-> req.direct)
  else $error("jun_sn_issue: direct write of owner %0d without the requester's IDs", req.owner);

  persist_sep_is_direct :
  assert property (req_valid && expect_of(
      req.opcode, req.do_dwt, req.direct
  ).persist_notice |-> req.direct)
  else $error("jun_sn_issue: persist CMO of owner %0d would send Persist to Home", req.owner);

  evict_index_held :
  assert property (evict_write_valid |-> int'(evict_write_index) < CFG.evict_depth)
  else $error("jun_sn_issue: eviction entry %0d outside this build", evict_write_index);

  open_slot_free :
  assert property (open_valid && !open_resend |-> free_slot[open_slot])
  else $error("jun_sn_issue: slot %0d opened while in use", open_slot);

  resend_is_write :
  assert property (resend_valid |-> expect_of(
      resend_info.opcode, resend_info.do_dwt, resend_info.direct
  ).dbid)
  else $error("jun_sn_issue: slot %0d sends again a request that carries no data", resend_slot);

  generation_in_range :
  assert property (open_valid |-> open_txn.generation >= SN_GEN_W'(SN_GEN_FIRST))
  else $error("jun_sn_issue: generation %0d below the first", open_txn.generation);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
