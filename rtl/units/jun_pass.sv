// P3 decision of the request pipeline: flow choice, SF and tag writes, replays and held ways.
module jun_pass
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type pass_req_t = jun_pkg::pass_req_t,
    parameter type req_info_t = jun_pkg::req_info_t,
    parameter type sf_way_t = jun_pkg::sf_way_t,
    parameter type sf_lookup_t = jun_pkg::sf_lookup_t,
    parameter type tag_lookup_t = jun_pkg::tag_lookup_t,
    parameter type pass_result_t = jun_pkg::pass_result_t,
    localparam int unsigned VictimIndexWidth = $clog2(SF_VICTIM_MAX),
    localparam int unsigned EvictIndexWidth = $clog2(EVICT_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Pick register, valid in P0
    input logic      pass_valid,
    input pass_req_t pass_req,

    // Tracker entries and policy registers
    input req_info_t     [TRACKER_MAX-1:0] entry_info,
    input mode_t                           mode,
    input alloc_policy_t                   alloc_policy,
    // Only the poison mapping is read here.
    // verilator lint_off UNUSEDSIGNAL
    input resperr_map_t                    resperr_map,
    // verilator lint_on UNUSEDSIGNAL

    // Data buffer lines whose bytes are all valid, and entries holding full dirty snoop data
    input logic [DBUF_LINES_MAX-1:0] dbuf_full,
    input logic [   TRACKER_MAX-1:0] snoop_full,
    input place_pass_e [TRACKER_MAX-1:0] place_pass,

    // Lookups, valid in P3. Their error flags are reported by the arrays themselves.
    input logic                               sf_lookup_valid,
    // verilator lint_off UNUSEDSIGNAL
    input sf_lookup_t                         sf_lookup,
    input logic                               sf_victim_match,
    input logic        [VictimIndexWidth-1:0] sf_victim_match_index,
    input logic                               sf_victim_full,
    input logic                               tag_lookup_valid,
    input tag_lookup_t                        tag_lookup,
    // verilator lint_on UNUSEDSIGNAL
    input logic                               tag_evict_match,
    input logic        [ EvictIndexWidth-1:0] tag_evict_match_index,
    input logic                               tag_evict_full,
    input logic                               tag_evict_nearly_full,

    // Exclusive monitor, valid in P3
    input excl_result_t excl_result,

    // SF write command in P3
    output logic                          sf_cmd_write,
    output logic                          sf_cmd_touch,
    output logic    [       SF_WAY_W-1:0] sf_cmd_way,
    output sf_way_t                       sf_cmd_entry,
    output logic                          sf_cmd_victim_push,
    output logic                          sf_cmd_victim_replay,
    output logic                          sf_cmd_replay_wait_evict,
    output logic    [EvictIndexWidth-1:0] sf_cmd_replay_evict_index,

    // Tag write command in P3
    output logic                         tag_cmd_write,
    output logic                         tag_cmd_touch,
    output logic       [  SLC_WAY_W-1:0] tag_cmd_way,
    output slc_state_e                   tag_cmd_state,
    output logic       [LINE_ADDR_W-1:0] tag_cmd_line,
    output logic                         tag_cmd_evict_push,

    // Pass outcome to the tracker in P3
    output logic                             pass_done_valid,
    output pass_kind_e                       pass_done_kind,
    output logic       [        ENTRY_W-1:0] pass_done_entry,
    output logic                             pass_done_replay,
    output logic                             pass_done_blocked,
    output logic                             pass_done_blocked_evict,
    output logic       [EvictIndexWidth-1:0] pass_done_blocked_index,
    output logic                             pass_done_sf_held_valid,
    output logic       [       SF_SET_W-1:0] pass_done_sf_set,
    output logic       [       SF_WAY_W-1:0] pass_done_sf_way,
    output logic                             pass_done_slc_held_valid,
    output logic       [      SLC_SET_W-1:0] pass_done_slc_set,
    output logic       [      SLC_WAY_W-1:0] pass_done_slc_way,

    // Pass result to the flow sequencer in P3
    output logic         result_valid,
    output pass_result_t result
);

  localparam logic [RN_MAX-1:0] RnMask = RN_MAX'((33'd1 << CFG.rn_count) - 33'd1);

  // Padded to every owner value, so that the lookup cannot read past the end
  logic [2**DBUF_LINE_W-1:0] full_lines;

  assign full_lines = (2 ** DBUF_LINE_W)'(dbuf_full);

  // PIPELINE COPIES
  // The tracker entry is read in P2, so the P3 decision starts from registers only. Request
  // fields that no flow reads are carried but not decoded.
  logic          p1_valid_q;
  logic          p2_valid_q;
  logic          p3_valid_q;
  pass_req_t     p1_q;
  pass_req_t     p2_q;
  pass_req_t     p3_q;
  // verilator lint_off UNUSEDSIGNAL
  req_info_t     p3_info_q;
  alloc_policy_t p3_alloc_q;
  // verilator lint_on UNUSEDSIGNAL
  mode_t         p3_mode_q;
  logic          p3_full_q;
  logic          p3_snoop_full_q;
  place_pass_e   p3_place_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= pass_valid;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_valid) p1_q <= pass_req;
    if (p1_valid_q) p2_q <= p1_q;
    if (p2_valid_q) begin
      p3_q            <= p2_q;
      p3_info_q       <= entry_info[p2_q.owner[ENTRY_W-1:0]];
      p3_mode_q       <= mode;
      p3_alloc_q      <= alloc_policy;
      p3_full_q       <= full_lines[p2_q.owner];
      p3_snoop_full_q <= snoop_full[p2_q.owner[ENTRY_W-1:0]];
      p3_place_pass_q <= place_pass[p2_q.owner[ENTRY_W-1:0]];
    end
  end

  logic       p3_live;
  pass_kind_e kind;

  assign kind    = p3_q.kind;
  assign p3_live = p3_valid_q && kind != PASS_INIT;

  // REQUEST FIELDS
  req_opcode_e               opcode;
  op_info_t                  info;
  logic        [RN_ID_W-1:0] requester;
  logic        [ RN_MAX-1:0] requester_bit;
  logic                      cacheable_alloc;
  logic                      ordered;
  logic                      ewa;

  assign opcode = p3_info_q.opcode;
  assign info = p3_info_q.info;
  assign requester = p3_info_q.src_id[RN_ID_W-1:0];
  assign requester_bit = RN_MAX'(1) << requester;
  assign cacheable_alloc = p3_info_q.mem_attr.cacheable && p3_info_q.mem_attr.allocate
      && !p3_info_q.mem_attr.device;
  assign ordered = p3_info_q.order inside {ORDER_REQUEST, ORDER_ENDPOINT};
  assign ewa = p3_info_q.mem_attr.early_write_ack;

  // SF STATE OF THE LINE
  // Empty, Self, Shared, Owned and Imprecise as the flow tables name them
  logic sf_hit;
  logic sf_others;
  logic sf_owner_other;
  logic sf_owner_self;
  logic sf_imprecise_miss;

  assign sf_hit = sf_lookup.hit;
  assign sf_others = sf_hit && ((sf_lookup.entry.presence & ~requester_bit) != '0);
  assign sf_owner_other    = sf_hit && sf_lookup.entry.owner_valid
      && sf_lookup.entry.owner != requester;
  assign sf_owner_self     = sf_hit && sf_lookup.entry.owner_valid
      && sf_lookup.entry.owner == requester;
  assign sf_imprecise_miss = !sf_hit && sf_lookup.imprecise;

  // SLC STATE OF THE LINE
  logic slc_hit;
  logic slc_valid_copy;
  logic slc_dirty;
  logic slc_poisoned;

  assign slc_hit        = tag_lookup.hit;
  assign slc_valid_copy = slc_hit && tag_lookup.hit_state inside {SLC_CLEAN, SLC_DIRTY};
  assign slc_poisoned   = slc_hit && tag_lookup.hit_state == SLC_POISONED;
  assign slc_dirty      = slc_hit && tag_lookup.hit_state inside {SLC_DIRTY, SLC_POISONED};

  // OPCODE GROUPS
  logic op_read_no_snp;
  logic op_read_once;
  logic op_read_shared;
  logic op_read_unique;
  logic op_make_unique;
  logic op_make_invalid;
  logic op_clean_unique;
  logic op_evict;
  logic op_immediate;
  logic op_write_zero;
  logic op_copy_back;
  logic op_write_unique;
  logic op_def;
  logic op_cmo;

  logic op_make_read_unique;
  logic requester_present;

  // EXCLUSIVE CHECK
  // A failing exclusive store changes no SF state, except a MakeReadUnique whose requester is
  // absent, which runs as ReadShared.
  logic excl_load;
  logic excl_store;
  logic excl_fail;
  logic excl_fail_dataless;
  logic excl_fail_write;
  logic excl_okay;

  assign excl_load = excl_result.load;
  assign excl_store = excl_result.store;
  assign excl_fail = excl_store && !excl_result.hit;
  assign excl_fail_dataless = excl_fail && opcode inside {CLEAN_UNIQUE, MAKE_READ_UNIQUE};
  assign excl_fail_write = excl_fail && op_immediate;
  assign excl_okay = excl_load || (excl_store && excl_result.hit);

  // MakeReadUnique runs as CleanUnique while the requester is present, else as ReadUnique.
  assign op_make_read_unique = opcode == MAKE_READ_UNIQUE && !excl_fail;
  assign requester_present = sf_hit && sf_lookup.entry.presence[requester];

  assign op_read_no_snp = opcode == READ_NO_SNP;
  assign op_read_once = opcode == READ_ONCE;
  assign op_read_shared = opcode inside {READ_CLEAN, READ_NOT_SHARED_DIRTY, READ_SHARED}
      || (opcode == MAKE_READ_UNIQUE && excl_fail && !requester_present);
  assign op_make_unique = opcode == MAKE_UNIQUE;
  assign op_make_invalid = opcode == MAKE_INVALID;
  assign op_evict = opcode == EVICT;
  assign op_immediate = info.flow == FLOW_IMMEDIATE;
  assign op_write_zero = info.flow == FLOW_WRITE_ZERO;
  assign op_copy_back = info.flow == FLOW_COPY_BACK;
  assign op_write_unique = op_immediate && info.snoopable;
  assign op_def = opcode == WRITE_NO_SNP_DEF;
  assign op_cmo = info.flow == FLOW_DATALESS && info.cmo != CMO_NONE;

  assign op_read_unique = opcode inside {READ_UNIQUE, READ_PREFER_UNIQUE}
      || (op_make_read_unique && !requester_present);
  assign op_clean_unique = (opcode == CLEAN_UNIQUE && !excl_fail)
      || (op_make_read_unique && requester_present);

  // SNOOP CHOICE
  // A miss in an imprecise set snoops every other RN with SnpCleanInvalid and no RetToSrc,
  // except where the flow already uses SnpMakeInvalid.
  logic                     op_write_unique_form;
  logic                     snoop_send;
  snp_opcode_e              snoop_opcode;
  logic        [RN_MAX-1:0] snoop_targets;
  logic                     snoop_ret_to_src;

  assign op_write_unique_form = op_immediate && info.snoopable;

  assign snoop_targets = sf_imprecise_miss ? (RnMask & ~requester_bit)
                                           : (sf_lookup.entry.presence & ~requester_bit);

  always_comb begin
    snoop_send       = 1'b0;
    snoop_opcode     = SNP_CLEAN_INVALID;
    snoop_ret_to_src = 1'b0;
    if (op_read_once || op_read_shared) begin
      snoop_send       = sf_owner_other || sf_imprecise_miss;
      snoop_ret_to_src = sf_owner_other;
      if (sf_owner_other) begin
        unique case (opcode)
          READ_ONCE:             snoop_opcode = SNP_ONCE;
          READ_CLEAN:            snoop_opcode = SNP_CLEAN;
          READ_NOT_SHARED_DIRTY: snoop_opcode = SNP_NOT_SHARED_DIRTY;
          default:               snoop_opcode = SNP_SHARED;
        endcase
      end
    end else if (op_read_unique || op_write_unique_form) begin
      snoop_send       = sf_others || sf_imprecise_miss;
      snoop_opcode     = sf_imprecise_miss ? SNP_CLEAN_INVALID : SNP_UNIQUE;
      snoop_ret_to_src = op_read_unique && sf_owner_other;
    end else if (op_clean_unique) begin
      snoop_send = sf_others || sf_imprecise_miss;
    end else if (op_make_unique || op_make_invalid || opcode == WRITE_UNIQUE_ZERO) begin
      snoop_send   = sf_others || sf_imprecise_miss;
      snoop_opcode = SNP_MAKE_INVALID;
    end else if (op_cmo || (op_copy_back && info.cmo != CMO_NONE)) begin
      if (info.cmo == CMO_CLEAN_INVALID || sf_imprecise_miss) begin
        snoop_send = sf_others || sf_imprecise_miss;
      end else begin
        snoop_send   = sf_owner_other;
        snoop_opcode = SNP_CLEAN_SHARED;
      end
    end
    snoop_send = snoop_send && info.snoopable && snoop_targets != '0;
  end

  // BUILT SUBSET
  // Opcodes outside the specification's set complete without touching the SF or SLC.
  logic unsupported;
  logic copy_back_cmo;
  logic tag_match_ok;

  assign copy_back_cmo = op_copy_back && info.cmo != CMO_NONE;
  assign unsupported   = info.flow == FLOW_ILLEGAL
      || (info.flow == FLOW_DATALESS && !op_make_unique && !op_make_invalid
          && opcode != CLEAN_UNIQUE && !op_evict && !op_cmo);
  assign tag_match_ok = op_immediate && info.cmo == CMO_NONE;

  tag_op_e tag_op;

  assign tag_op = (p3_info_q.tag_op == TAG_OP_MATCH && !tag_match_ok) ? TAG_OP_INVALID
                                                                      : p3_info_q.tag_op;

  // CMO CHOICE
  // A CMO reaches memory with observer set, in its PoPA forms and as a persist CMO. Persist then
  // comes from Home unless persist_from_sn is set.
  logic        cmo_any;
  logic        cmo_invalidating;
  logic        cmo_persist;
  logic        cmo_down;
  logic        cmo_combined;
  logic        persist_home;
  req_opcode_e cmo_opcode;

  assign cmo_any = info.cmo != CMO_NONE;
  assign cmo_invalidating = info.cmo == CMO_CLEAN_INVALID;
  assign cmo_persist = info.cmo == CMO_PERSIST_SEP;
  assign cmo_down = cmo_any && (p3_mode_q.observer || info.cmo_popa || cmo_persist);
  assign cmo_combined     = cmo_down && (cmo_persist
      ? (p3_mode_q.persist_from_sn && !p3_mode_q.pcmo_alone) : p3_mode_q.down_combined);
  assign persist_home = cmo_persist && !p3_mode_q.persist_from_sn;

  always_comb begin
    unique case (info.cmo)
      CMO_CLEAN_INVALID: cmo_opcode = info.cmo_popa ? CLEAN_INVALID_POPA : CLEAN_INVALID;
      CMO_PERSIST_SEP: begin
        cmo_opcode = (p3_mode_q.persist_from_sn && opcode != CLEAN_SHARED_PERSIST)
            ? CLEAN_SHARED_PERSIST_SEP : CLEAN_SHARED_PERSIST;
      end
      default: cmo_opcode = CLEAN_SHARED;
    endcase
  end

  // ALLOCATION WISH
  logic comp_alone;
  logic dwt_path;
  logic write_through;
  logic zero_through;
  logic want_alloc;
  slc_state_e alloc_state;

  assign comp_alone = op_copy_back && !ordered
      && (opcode == WRITE_EVICT_OR_EVICT || p3_info_q.cah)
      && (p3_mode_q.cah_policy == CAH_ALWAYS_COMP
          || (p3_mode_q.cah_policy == CAH_COMP_IF_HELD && slc_valid_copy));

  // Owned and Imprecise lines may return dirty snoop data, which DWT would lose.
  assign dwt_path = op_immediate && p3_mode_q.dwt && p3_info_q.order == ORDER_NONE && !slc_dirty
      && !p3_info_q.excl
      && !(info.snoopable && (sf_owner_other || sf_imprecise_miss));

  assign write_through = tag_op != TAG_OP_INVALID || op_def || p3_info_q.mem_attr.device || !ewa;
  assign zero_through = p3_info_q.mem_attr.device || !ewa;

  logic separate;

  assign separate = !p3_mode_q.rsp_combined || !ewa || op_def;

  logic read_fill_ok;

  assign read_fill_ok = op_read_no_snp
      || ((op_read_once || op_read_shared || op_read_unique) && !sf_owner_other
          && !sf_imprecise_miss);

  always_comb begin
    want_alloc  = 1'b0;
    alloc_state = SLC_DIRTY;
    if (kind == PASS_PLACE) begin
      want_alloc = !slc_hit && cacheable_alloc && tag_op == TAG_OP_INVALID && p3_snoop_full_q
          && info.flow inside {FLOW_READ, FLOW_DATALESS} && p3_alloc_q.snoop_dirty;
    end else if (kind == PASS_REQUEST && !slc_hit && cacheable_alloc && tag_op == TAG_OP_INVALID
                 && !unsupported && !excl_fail_write) begin
      if (read_fill_ok) begin
        want_alloc  = p3_alloc_q.read_fill;
        alloc_state = SLC_CLEAN;
      end else if (op_immediate && info.full_line && !dwt_path && !write_through && !cmo_down) begin
        want_alloc = op_write_unique ? p3_alloc_q.write_unique : p3_alloc_q.write_no_snp;
      end else if (op_copy_back && info.full_line && sf_owner_self && !comp_alone && !cmo_down)
      begin
        want_alloc = p3_alloc_q.copy_back;
      end else if (op_write_zero && !zero_through) begin
        want_alloc = p3_alloc_q.write_zero;
      end
    end
    if (kind == PASS_PUTBACK) begin
      want_alloc  = !slc_hit;
      alloc_state = SLC_POISONED;
    end
  end

  // SLC VICTIM
  // A free or clean victim way is taken as it is. A dirty one needs an eviction-queue entry,
  // and a set whose ways are all held replays. Poisoned ways are never offered, so a set with
  // nothing else free simply does not allocate.
  // Only a put-back pass may take the last free entry. The queue can then fill with lines that
  // wait for their put-back and still drain, because each put-back frees its own entry.
  logic victim_dirty;
  logic evict_room;
  logic allocate;
  logic slc_replay;

  assign victim_dirty = tag_lookup.victim_valid && tag_lookup.victim_state == SLC_DIRTY;
  assign evict_room   = (kind == PASS_PUTBACK) ? !tag_evict_full : !tag_evict_nearly_full;
  assign allocate     = want_alloc && tag_lookup.victim_valid && !(victim_dirty && !evict_room);
  assign slc_replay   = want_alloc && (tag_lookup.all_held || (victim_dirty && !evict_room));

  resp_err_e excl_resp_err;

  assign excl_resp_err = excl_okay ? RESP_ERR_EXOKAY : RESP_ERR_OK;

  // FLOW TABLE
  sf_action_e   sf_action;
  tag_action_e  tag_action;
  pass_result_t flow;

  jun_pass_flow #(
      .req_info_t   (req_info_t),
      .pass_result_t(pass_result_t)
  ) u_flow (
      .clk               (clk),
      .rst_n             (rst_n),
      .live              (p3_live),
      .kind              (kind),
      .owner             (p3_q.owner),
      .line_addr         (p3_q.line_addr),
      .slc_set           (p3_q.slc_set),
      .request           (p3_info_q),
      .opcode            (opcode),
      .info              (info),
      .mode              (p3_mode_q),
      .line_full         (p3_full_q),
      .place_pass        (p3_place_pass_q),
      .poison_err        (resperr_map.poison),
      .op_read_no_snp    (op_read_no_snp),
      .op_read_once      (op_read_once),
      .op_read_shared    (op_read_shared),
      .op_read_unique    (op_read_unique),
      .op_make_unique    (op_make_unique),
      .op_make_invalid   (op_make_invalid),
      .op_clean_unique   (op_clean_unique),
      .op_evict          (op_evict),
      .op_immediate      (op_immediate),
      .op_write_zero     (op_write_zero),
      .op_copy_back      (op_copy_back),
      .op_def            (op_def),
      .op_cmo            (op_cmo),
      .unsupported       (unsupported),
      .copy_back_cmo     (copy_back_cmo),
      .tag_match_ok      (tag_match_ok),
      .ordered           (ordered),
      .ewa               (ewa),
      .separate          (separate),
      .excl_fail_dataless(excl_fail_dataless),
      .excl_fail_write   (excl_fail_write),
      .excl_okay         (excl_okay),
      .sf_others         (sf_others),
      .sf_owner_self     (sf_owner_self),
      .requester_present (requester_present),
      .slc_hit           (slc_hit),
      .slc_valid_copy    (slc_valid_copy),
      .slc_dirty         (slc_dirty),
      .slc_poisoned      (slc_poisoned),
      .snoop_send        (snoop_send),
      .cmo_any           (cmo_any),
      .cmo_invalidating  (cmo_invalidating),
      .cmo_down          (cmo_down),
      .cmo_combined      (cmo_combined),
      .persist_home      (persist_home),
      .comp_alone        (comp_alone),
      .dwt_path          (dwt_path),
      .write_through     (write_through),
      .zero_through      (zero_through),
      .allocate          (allocate),
      .snoop_opcode      (snoop_opcode),
      .snoop_targets     (snoop_targets),
      .snoop_ret_to_src  (snoop_ret_to_src),
      .cmo_opcode        (cmo_opcode),
      .tag_op            (tag_op),
      .excl_resp_err     (excl_resp_err),
      .hit_way           (tag_lookup.hit_way),
      .victim_way        (tag_lookup.victim_way),
      .flow              (flow),
      .sf_action         (sf_action),
      .tag_action        (tag_action)
  );

  // SF WRITE
  logic    sf_read;
  logic    sf_allocate;
  logic    sf_replay;
  sf_way_t sf_new;
  logic    sf_write;

  assign sf_read = kind == PASS_REQUEST && info.snoopable && sf_lookup_valid;

  jun_pass_sf #(
      .sf_way_t   (sf_way_t),
      .sf_lookup_t(sf_lookup_t)
  ) u_sf (
      .clk        (clk),
      .rst_n      (rst_n),
      .read       (sf_read),
      .lookup     (sf_lookup),
      .victim_full(sf_victim_full),
      .action     (sf_action),
      .requester  (requester),
      .line_addr  (p3_q.line_addr),
      .write      (sf_write),
      .allocate   (sf_allocate),
      .replay     (sf_replay),
      .entry      (sf_new)
  );

  // REPLAY
  logic buffer_block;
  logic replay;

  assign buffer_block = kind == PASS_REQUEST && (sf_victim_match || tag_evict_match);
  assign replay       = p3_live && (
      buffer_block || (kind == PASS_REQUEST && sf_replay)
      || (kind inside {PASS_REQUEST, PASS_PLACE, PASS_PUTBACK} && slc_replay)
      || (kind inside {PASS_PLACE, PASS_SF_VICTIM} && tag_evict_match));

  // COMMANDS
  logic tag_write;

  assign tag_write = tag_action inside {TAG_HIT_DIRTY, TAG_HIT_INVALID, TAG_HIT_CLEAN,
                                        TAG_HIT_POISON, TAG_ALLOCATE};

  assign sf_cmd_write = p3_live && !replay && sf_write;
  assign sf_cmd_touch = p3_live && !replay && sf_write && sf_new.valid;
  assign sf_cmd_way = sf_hit ? sf_lookup.hit_way : sf_lookup.victim_way;
  assign sf_cmd_entry = sf_new;
  assign sf_cmd_victim_push = sf_cmd_write && sf_allocate && sf_lookup.victim.valid;

  assign sf_cmd_victim_replay = p3_live && kind == PASS_SF_VICTIM && replay;
  assign sf_cmd_replay_wait_evict = tag_evict_match;
  assign sf_cmd_replay_evict_index = tag_evict_match_index;

  assign tag_cmd_write = p3_live && !replay && tag_lookup_valid && tag_write;
  assign tag_cmd_touch      = p3_live && !replay && tag_lookup_valid
      && tag_action inside {TAG_TOUCH, TAG_HIT_DIRTY, TAG_ALLOCATE};
  assign tag_cmd_way = slc_hit ? tag_lookup.hit_way : tag_lookup.victim_way;
  assign tag_cmd_line = p3_q.line_addr;
  assign tag_cmd_evict_push = tag_cmd_write && tag_action == TAG_ALLOCATE && victim_dirty;

  always_comb begin
    unique case (tag_action)
      TAG_HIT_DIRTY:   tag_cmd_state = SLC_DIRTY;
      TAG_HIT_INVALID: tag_cmd_state = SLC_INVALID;
      TAG_HIT_CLEAN:   tag_cmd_state = SLC_CLEAN;
      TAG_HIT_POISON:  tag_cmd_state = SLC_POISONED;
      TAG_ALLOCATE:    tag_cmd_state = alloc_state;
      default:         tag_cmd_state = tag_lookup.hit_state;
    endcase
  end

  // TRACKER OUTCOME
  // A request holds the way it hits until its release, so that its line stays in place for any
  // later read, merge or place pass. A clean copy under data left to a place pass is not held.
  logic slc_held;
  logic clean_left;

  assign clean_left = flow.place == PLACE_SECOND && slc_valid_copy && !slc_dirty;
  assign slc_held   = (kind == PASS_REQUEST && slc_hit && !clean_left)
      || flow.slc_read_now || flow.read_source == READ_SLC || flow.allocated
      || flow.fill || flow.cmo_slc_clean
      || flow.place inside {PLACE_SLC, PLACE_SLC_MERGE, PLACE_DOWN_MERGE, PLACE_THROUGH};

  assign pass_done_valid = p3_live;
  assign pass_done_kind = kind;
  assign pass_done_entry = p3_q.owner[ENTRY_W-1:0];
  assign pass_done_replay = replay;
  assign pass_done_blocked = p3_live && buffer_block;
  assign pass_done_blocked_evict = !sf_victim_match;
  assign pass_done_blocked_index = sf_victim_match ? sf_victim_match_index : tag_evict_match_index;
  // A request that hits the SF holds the hit way even when its pass leaves the row unwritten
  assign pass_done_sf_held_valid = sf_cmd_write || (p3_live && !replay && sf_read && sf_hit);
  assign pass_done_sf_set = p3_q.sf_set;
  assign pass_done_sf_way = sf_cmd_way;
  assign pass_done_slc_held_valid = p3_live && !replay && slc_held;
  assign pass_done_slc_set = p3_q.slc_set;
  assign pass_done_slc_way = flow.slc_way;

  // FLOW RESULT
  assign result_valid = p3_live && !replay && kind != PASS_PUTBACK;
  assign result = flow;

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_owner_in_tracker :
  assert property (p3_live && !(kind inside {PASS_SF_VICTIM, PASS_PUTBACK})
                   |-> int'(p3_q.owner) < CFG.tracker_depth)
  else $error("jun_pass: %s pass for entry %0d beyond the tracker", kind.name(), p3_q.owner);

  a_lookups_in_step :
  assert property (p3_live |-> sf_lookup_valid && tag_lookup_valid)
  else $error("jun_pass: P3 pass without its lookups");

  a_replay_writes_nothing :
  assert property (replay |-> !sf_cmd_write && !tag_cmd_write && !sf_cmd_victim_push
                   && !tag_cmd_evict_push && !result_valid)
  else $error("jun_pass: replayed %s pass writes state", kind.name());

  a_allocation_has_way :
  assert property (tag_cmd_write && tag_action == TAG_ALLOCATE |-> tag_lookup.victim_valid
                   && !slc_hit)
  else $error("jun_pass: allocation without a victim way");

  a_no_push_when_full :
  assert property (!(sf_cmd_victim_push && sf_victim_full)
                   && !(tag_cmd_evict_push && tag_evict_full))
  else $error("jun_pass: push into a full victim buffer or eviction queue");

  a_evict_reserve :
  assert property (tag_cmd_evict_push && kind != PASS_PUTBACK |-> !tag_evict_nearly_full)
  else $error("jun_pass: %s pass took the eviction entry kept for put-back victims", kind.name());

  a_one_response_form :
  assert property (result_valid |-> !(result.rsp_comp_dbid && (result.rsp_dbid || result.rsp_comp)))
  else $error("jun_pass: CompDBIDResp together with DBIDResp or Comp");

  a_undo_hits :
  assert property (p3_live && kind == PASS_UNDO |-> slc_hit)
  else $error("jun_pass: undo pass for line %h finds no way", p3_q.line_addr);

  a_snoop_targets :
  assert property (result_valid && result.snoop |-> result.snoop_targets != '0
                   && !result.snoop_targets[requester])
  else $error("jun_pass: snoop of line %h targets %b", p3_q.line_addr, result.snoop_targets);

  a_tags_never_allocate :
  assert property (p3_live && kind inside {PASS_REQUEST, PASS_PLACE} && tag_op != TAG_OP_INVALID
                   |-> !allocate)
  else $error("jun_pass: %s pass of line %h with a TagOp allocates", kind.name(), p3_q.line_addr);

  a_dwt_only_clean :
  assert property (result_valid && result.sn_dwt |-> !slc_dirty && !ordered)
  else $error("jun_pass: DWT chosen over newer data at Home");

  // A poisoned copy left to a place pass must not be evicted before it
  a_poisoned_copy_held :
  assert property (p3_live && !replay && kind == PASS_REQUEST && slc_poisoned |-> slc_held)
  else $error("jun_pass: poisoned line %h not held after its request pass", p3_q.line_addr);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
