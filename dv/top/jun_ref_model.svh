// TRANSACTION EVENTS

typedef enum int {
  EV_SNOOPS_DONE,
  EV_DATA,             // requester data or WriteDataCancel in, or none owed
  EV_CANCELLED,
  EV_COMP_ACK,
  EV_DBID_SENT,
  EV_COMP_SENT,
  EV_WRITE_DOWN_DONE,  // SN Comp for the downstream write, or nothing to write
  EV_CMO_DOWN_DONE,    // SN answer for the downstream CMO, or none sent
  EV_PERSIST_DONE,     // SN Comp for the CleanSharedPersist that Home sent
  EV_PRED_COMP,        // stream predecessor's Comp has gone
  EV_READ_DONE,        // SN read data at Home, or the direct CompData notice
  EV_NOTICE_DBID,
  EV_NOTICE_PERSIST,
  EV_CMO_COMP_SENT,
  EV_DATA_SENT,        // CompData from Home or from the SN
  EV_WRITE_DOWN_SENT
} tb_event_e;

typedef enum int {
  RE_OK,
  RE_NDERR,
  RE_EXOKAY,
  RE_SN,      // mapped SN error of the waits so far
  RE_DATA,    // poison rule on the data, and any mapped SN error
  RE_CMO,     // mapped SN error, and poison for a CMO on a poisoned line
  RE_TIMEOUT  // mapped SN_TIMEOUT alone
} tb_rerr_rule_e;

typedef enum int {
  DOWN_WRITE,        // Home's data, no DWT
  DOWN_WRITE_CMO,    // combined write and CMO, Home's data
  DOWN_DWT,          // write with DoDWT
  DOWN_DWT_CMO,      // combined with DoDWT
  DOWN_CMO,          // CMO alone
  DOWN_PERSIST,      // CleanSharedPersist from Home
  DOWN_PERSIST_SEP,  // CleanSharedPersistSep, Persist from the SN
  DOWN_READ,         // read through Home
  DOWN_READ_DMT,     // read with DMT
  DOWN_ZERO,         // WriteNoSnpZero
  DOWN_VICTIM        // SLC or SF victim, no transaction
} tb_down_kind_e;

class tb_expect;
  tb_channel_e channel;
  int opcode;
  int resp = -1;  // -1 accepts any
  tb_rerr_rule_e rerr = RE_OK;
  bit [31:0] needs;
  bit [31:0] sets;
  int group = -1;  // alternatives, the first matched retires the rest
  bit done;
  bit optional;  // may be skipped when its group is matched
  string name;

  // snoop
  logic [RN_MAX-1:0] target_mask;
  bit ret_to_src;

  // request to the SN
  tb_down_kind_e down_kind;
  bit do_dwt;
  bit direct_return;  // ReturnNID is the requester
  tb_line_t down_line;
  bit data_from_txn;  // CompData takes the transaction's read line
  bit miss_path;  // taken only if a clean SLC copy was dropped
  bit follow_comp_data;  // a read through Home, CompData follows the SN data

  function new(string name);
    this.name = name;
  endfunction
endclass

typedef enum int {
  EXCL_LOAD,
  EXCL_STORE_PASS,
  EXCL_STORE_FAIL
} tb_excl_bin_e;

typedef class tb_txn;
typedef class jun_coverage;

// One downstream request Home sent, found by its SN TxnID
class tb_down;
  tb_down_kind_e kind;
  int sn_txn_id;
  int opcode;
  line_addr_t line;
  tb_line_t data = '0;  // what Home must send for a write
  bit data_due;  // DBID response seen, data not yet sent
  bit data_sent;
  int sn_dbid;
  bit comp_seen;
  bit dbid_seen;
  bit cmo_seen;
  int failures;
  bit failed;  // NDERR, DERR or aborted
  bit settled;  // a write of Home's data succeeded, or its line is parked or dropped
  bit dead;
  bit direct_data_seen;  // DWT data as the SN stored it
  bit [1:0] tag_op;  // TagOp of the request, which its data carries too
  tb_txn owner;  // null for a victim
  bit has_alt;  // eviction that may carry the SLC data from before a back-invalidation
  tb_line_t alt_data;
  tb_line_t alt_victim;
endclass

class tb_txn;
  static int next_serial;
  int serial;
  req_flit_t req;
  op_info_t info;
  tb_regs_t regs;  // as read at the pass
  bit accepted;
  bit passed;
  bit finished;
  bit retry_expected;
  int dbid = -1;
  int requester;
  line_addr_t line;
  sf_class_e sf_class;
  bit [31:0] events;
  tb_expect expected[$];
  tb_down downs[$];

  // snoops
  logic [RN_MAX-1:0] snoop_pending = '0;
  bit snoop_any_pd;
  bit snoop_has_data;
  bit snoop_partial;
  tb_line_t snoop_line = '0;
  tb_line_t snoop_dirty = '0;  // dirty and partial snoop data only

  // data
  tb_line_t own_line = '0;  // requester write data
  tb_beat_tags_t [1:0] own_tags;
  bit own_cancelled;
  bit placed;
  tb_line_t read_line = '0;  // what CompData returns
  logic [1:0] sn_err = '0;  // mapped worst SN error
  bit slc_poisoned_at_pass;
  bit cmo_to_memory;
  bit dwt;
  bit exclusive_pass;
  bit exokay;  // an exclusive load or passing store, EXOKAY unless an error
  req_opcode_e served;  // a failing exclusive MakeReadUnique without a copy runs as ReadShared
  bit upgrade;  // MakeReadUnique of a held copy, answered with Comp
  int snoop_opcode = -1;
  bit snoop_ret_to_src;
  int snoop_not_allowed;  // responses whose Resp the snoop does not allow
  bit write_through;
  bit allocates;
  bit alloc_if_miss;  // would allocate if a possibly dropped clean copy is gone
  bit slc_hit_at_pass;
  bit slc_maybe_at_pass;
  slc_model_state_e slc_at_pass;
  bit sample_at_finish;  // covers sampled once the design showed a hit or a fill
  bit park_dropped;  // an unsure parked copy that the design's miss showed was dropped
  int copy_back_resp = -1;
  bit owner_at_pass;  // CopyBack requester was the named owner
  bit copy_back_allocates;  // CopyBack pass that takes a way for its data
  int completions;  // Comp, CompDBIDResp or CompData seen
  tb_txn stream_pred;
  int stream_src = -1;

  function new(req_flit_t req, tb_regs_t regs);
    this.req = req;
    this.regs = regs;
    serial = next_serial++;
    info = op_info(req.opcode);
    requester = req.src_id;
    line = line_of(req.addr);
  endfunction

  function bit has(tb_event_e event_id);
    return events[event_id];
  endfunction

  function string describe();
    return
        $sformatf("%s from RN%0d txn %0d line %h", req.opcode.name(), req.src_id, req.txn_id, line);
  endfunction
endclass

// SF, SLC and memory state of one line
class tb_line_state;
  line_addr_t line;
  logic [RN_MAX-1:0] presence = '0;
  bit owner_valid;
  int owner;
  slc_model_state_e slc = SLC_ST_INVALID;
  bit slc_maybe;  // clean copy that may have been dropped as a victim
  bit evict_maybe;  // dirty copy that may have gone to the eviction queue
  int wait_sn_txn = -1;  // SN write whose Comp the next pass waits for
  tb_line_t slc_data = '0;
  tb_line_t memory;  // expected SN memory once writes are done
  bit memory_unknown;  // aborted DWT write
  tb_txn queue[$];  // accepted, in acceptance order
  bit in_victim;  // SF victim buffer or eviction queue
  tb_expect late[$];  // miss-path writes that may follow their transaction's end
  tb_txn late_owner[$];
  tb_line_t victim_data;  // dirty data from a back-invalidation, not yet placed
  bit victim_write_due;
  bit victim_write_optional;
  bit victim_hit_unsure;  // back-invalidation data merged, the SLC may have evicted first
  bit park_unsure;  // a twice-failed line that may have been parked poisoned or dropped
  tb_line_t victim_hit_old;
  tb_line_t victim_hit_new;
endclass

// A back-invalidation in flight, by its snoop ID
class tb_victim_snoop;
  line_addr_t line;
  logic [RN_MAX-1:0] pending;
  bit dirty;
  tb_line_t data = '0;
endclass

// Backdoor to the SF, filled in once the top exposes it
virtual class tb_sf_backdoor;
  pure virtual function bit read_line(input line_addr_t line, output logic [RN_MAX-1:0] presence,
                                      output bit owner_valid, output int owner);
endclass

// Bit flips in the RAMs of jun_hn, filled in once the top exposes its arrays. Each
// returns 0 when the array holds nothing for the line or entry named.
virtual class tb_ram_backdoor;
  pure virtual function bit flip_slc_data(input line_addr_t line, input int word,
                                          input int bit_count);
  pure virtual function bit flip_sf_way(input line_addr_t line, input int bit_count);
  pure virtual function bit flip_dbuf(input int entry, input int word, input int bit_count);
endclass

// REFERENCE MODEL

class jun_ref_model;
  jun_cfg_t cfg;
  tb_regs_t regs = TB_REGS_RESET;
  tb_line_state lines[line_addr_t];
  tb_txn by_requester[int];  // {src, txn_id} of live transactions
  tb_txn by_dbid[int];
  tb_txn unresolved[$];  // arrived, acceptance not yet known
  tb_txn live[$];
  tb_down by_sn_txn[int];
  tb_down by_sn_dbid[int];  // writes Home owes data to
  tb_down failed_writes[line_addr_t];  // failed once, reissue not yet seen
  bit dropped[line_addr_t];  // twice-failed lines left out of the SLC, 0 where unsure
  bit put_back_held[int];  // SLC sets whose unsure put-backs may have met a held way
  tb_victim_snoop victim_snoops[int];  // back-invalidations by snoop ID
  jun_coverage coverage;  // null when not sampled
  tb_txn stream_tail[int];  // last ordered write per source
  bit imprecise_set[int];
  line_addr_t slc_members[int][$];  // lines the model has seen, by SLC set
  line_addr_t sf_members[int][$];  // and by SF set
  bit sf_full_set[int];  // SF sets that have held as many lines as they have ways
  string exclusive_agents[$];  // "src:lpid", oldest set first
  line_addr_t exclusive_lines[$];  // line of each entry, same order
  int exclusive_entries = 32;
  int accepted_count;  // requests that owe exactly one completion
  int next_group;  // alternative expectations
  int errors;
  int checks;
  string last_error;
  bit quiet;  // self-test negative cases

  // retry credits
  int retry_queue_rn[$];
  int retry_queue_class[$];
  int grants_since[$];
  int retry_pending_per_class[QOS_CLASSES];
  int max_grant_distance;

  // memory written by Home, for the end-of-test compare
  line_addr_t touched[$];

  function new(jun_cfg_t cfg = JUN_CFG_DEFAULT);
    this.cfg = cfg;
  endfunction

  // REPORTING

  function void fail(string text);
    errors++;
    last_error = text;
    if (!quiet) $error("ref model: %s", text);
  endfunction

  function void pass_check();
    checks++;
  endfunction

  // REGISTERS

  function void write_mode(mode_t mode);
    regs.mode = mode;
  endfunction

  function void write_alloc(alloc_policy_t alloc);
    regs.alloc = alloc;
  endfunction

  function void write_resperr_map(logic [31:0] value);
    regs.resperr_map = value;
  endfunction

  function void write_poison_policy(logic [1:0] value);
    regs.poison_policy = value;
  endfunction

  function logic [1:0] mapped(err_type_e err_type);
    logic [1:0] value;
    value = regs.resperr_map[2*err_type+:2];
    return value == RESP_ERR_EXOKAY ? RESP_ERR_OK : value;
  endfunction

  // LINE STATE

  function tb_line_state line_state(line_addr_t line);
    if (!lines.exists(line)) begin
      lines[line] = new();
      lines[line].line = line;
      lines[line].memory = zero_line();
      slc_members[slc_set_of(line)].push_back(line);
      sf_members[sf_set_of(line)].push_back(line);
    end
    return lines[line];
  endfunction

  // Memory content the SN model was preloaded with
  function void preload_memory(line_addr_t line, tb_line_t data);
    tb_line_state state;
    state = line_state(line);
    state.memory = data;
  endfunction

  function int sf_set_of(line_addr_t line);
    return int'(line & line_addr_t'(cfg.sf_sets - 1));
  endfunction

  function void mark_imprecise(int sf_set);
    imprecise_set[sf_set] = 1;
  endfunction

  function sf_class_e classify(tb_txn txn, tb_line_state state);
    logic [RN_MAX-1:0] others;
    others = state.presence;
    others[txn.requester] = 1'b0;
    if (state.presence == '0)
      return imprecise_set.exists(sf_set_of(txn.line)) ? SF_IMPRECISE : SF_EMPTY;
    if (state.owner_valid && state.owner != txn.requester) return SF_OWNED;
    if (others == '0) return SF_SELF;
    return SF_SHARED;
  endfunction

  function logic [RN_MAX-1:0] all_rns();
    return RN_MAX'((32'd1 << cfg.rn_count) - 1);
  endfunction

  function logic [RN_MAX-1:0] others_present(tb_txn txn, tb_line_state state);
    logic [RN_MAX-1:0] mask;
    mask = (txn.sf_class == SF_IMPRECISE) ? all_rns() : state.presence;
    mask[txn.requester] = 1'b0;
    return mask;
  endfunction

  // Flows that invalidate a copy leave slc_maybe alone, and a line with no copy has
  // nothing that may be gone
  function void drop_stale_maybe(tb_line_state state);
    if (state.slc == SLC_ST_INVALID) state.slc_maybe = 0;
  endfunction

  function bit slc_valid(tb_line_state state);
    return state.slc != SLC_ST_INVALID;
  endfunction

  // SLC CAPACITY
  // Victim choice is not modelled. Once a set has held more valid or held lines than it
  // has ways, any clean line of it may have been dropped silently, and the flows accept
  // both outcomes for it. Dirty victims show up as writes and are followed exactly. A
  // line whose request has not passed here counts as held, because the slice may have
  // passed it already and taken a way for it.

  function int slc_set_of(line_addr_t line);
    return int'(line[SLC_SET_W-1:0]);
  endfunction

  // A pass that allocates takes its way at once, ahead of the data that fills it. A pass
  // that hit keeps its way until the release, also after its flow invalidated the copy
  // (CleanInvalid, MakeInvalid, a write-through) or while a CMO writes the dirty data
  // down, and no allocation can take it meanwhile.
  function bit way_taken(tb_line_state state);
    return state.queue.size() > 0 && state.queue[0].passed && !state.queue[0].finished &&
        (state.queue[0].allocates || state.queue[0].slc_hit_at_pass);
  endfunction

  function void refresh_slc_set(line_addr_t line);
    int set_index;
    int occupied;
    line_addr_t members[$];
    set_index = slc_set_of(line);
    if (!slc_members.exists(set_index)) return;
    members  = slc_members[set_index];
    occupied = 0;
    foreach (members[index])
    if (slc_valid(lines[members[index]]) || way_taken(lines[members[index]]) ||
        pass_unseen(lines[members[index]]))
      occupied++;
    if (occupied < cfg.slc_ways) return;

    // A request waiting on a dirty line of a full set can be overtaken by a later request
    // of another line whose pass allocates, and that pass may evict the dirty line first
    foreach (members[index]) begin
      tb_line_state member;
      member = lines[members[index]];
      if (member.slc == SLC_ST_CLEAN && occupied > cfg.slc_ways) member.slc_maybe = 1;
      if (member.slc == SLC_ST_DIRTY && !(member.queue.size() > 0 && member.queue[0].passed))
        member.evict_maybe = 1;
    end
  endfunction

  // SF CAPACITY
  // SF victim choice is not modelled. Once an SF set has held as many lines as it has
  // ways, another line's pass can choose any line of it that an RN holds, also one
  // whose own request waits in the tracker. That request then passes after the
  // back-invalidation, so it is passed only on evidence. Lines whose requests have not
  // passed here count as held, because the slice may have passed them already.

  function void refresh_sf_set(line_addr_t line);
    int set_index;
    int held;
    line_addr_t members[$];
    set_index = sf_set_of(line);
    if (sf_full_set.exists(set_index) || !sf_members.exists(set_index)) return;
    members = sf_members[set_index];
    held = 0;
    foreach (members[index]) if (sf_line_may_hold(lines[members[index]])) held++;
    if (held >= cfg.sf_ways) sf_full_set[set_index] = 1;
  endfunction

  function bit sf_line_may_hold(tb_line_state state);
    return state.presence != '0 || pass_unseen(state);
  endfunction

  // A request of the line, accepted or not yet answered, that has not passed here
  function bit pass_unseen(tb_line_state state);
    foreach (state.queue[index]) if (!state.queue[index].passed) return 1;
    foreach (unresolved[index])
    if (unresolved[index].line == state.line && !unresolved[index].retry_expected) return 1;
    return 0;
  endfunction

  function bit sf_victim_maybe(tb_line_state state);
    if (state.presence == '0) return 0;
    refresh_sf_set(state.line);
    return sf_full_set.exists(sf_set_of(state.line));
  endfunction

  // Poisoned lines of the set other than this one, those that may have been dropped
  // instead, and other lines whose live transaction may hold a way
  function void count_poisoned(line_addr_t line, output int poisoned, output int unsure,
                               output int held);
    line_addr_t members[$];
    poisoned = 0;
    unsure = 0;
    held = 0;
    if (slc_members.exists(slc_set_of(line))) members = slc_members[slc_set_of(line)];
    foreach (members[index]) begin
      tb_line_state other;
      other = lines[members[index]];
      if (other.line == line) continue;
      if (other.slc == SLC_ST_POISONED) begin
        if (other.park_unsure) unsure++;
        else poisoned++;
      end else if (other.queue.size() > 0 && other.queue[0].passed) held++;
    end
  endfunction

  // No way of the set can be allocated, because every one holds a poisoned line. A line is
  // dropped only from such a set, so where no way was held at the put-backs, the set is
  // also full once its known and unsure poisoned lines together reach its ways.
  function bit poisoned_set_full(line_addr_t line);
    int poisoned;
    int unsure;
    int held;
    count_poisoned(line, poisoned, unsure, held);
    if (poisoned >= cfg.slc_ways) return 1;
    if (lines.exists(line) && lines[line].slc == SLC_ST_POISONED && lines[line].park_unsure)
      unsure++;
    return unsure > 0 && !put_back_held.exists(slc_set_of(line)) &&
        poisoned + unsure >= cfg.slc_ways;
  endfunction

  // The set may be full of poisoned lines, but an unsure put-back may have met a held way
  // and been dropped while a way was left, so a miss may or may not allocate
  function bit poisoned_set_maybe_full(line_addr_t line);
    int poisoned;
    int unsure;
    int held;
    if (!put_back_held.exists(slc_set_of(line))) return 0;
    count_poisoned(line, poisoned, unsure, held);
    if (lines.exists(line) && lines[line].slc == SLC_ST_POISONED && lines[line].park_unsure)
      unsure++;
    return unsure > 0 && poisoned + unsure >= cfg.slc_ways;
  endfunction

  // Other lines of the set whose write of Home's data has failed once and is not settled.
  // Their put-back passes may come ahead of this line's, which waits for its own data to
  // leave after a CompDBIDResp, so they may take the ways it would have taken.
  function int put_back_contenders(line_addr_t line);
    bit contender[line_addr_t];
    foreach (failed_writes[other])
    if (other != line && slc_set_of(other) == slc_set_of(line)) contender[other] = 1;
    foreach (by_sn_txn[id]) begin
      tb_down down;
      down = by_sn_txn[id];
      if (down.line != line && slc_set_of(down.line) == slc_set_of(line) && down.failures > 0 &&
          !down.settled && !down.dead && down.kind inside {DOWN_WRITE, DOWN_WRITE_CMO, DOWN_VICTIM})
        contender[down.line] = 1;
    end
    return contender.size();
  endfunction

  // A twice-failed line takes its own way if the SLC holds it, else a way that no live
  // transaction holds and that is not poisoned. With none it is dropped. Put-back passes of
  // one set may come in any order, and held ways are not modelled, so where the lines that
  // may compete outnumber the free ways both outcomes are accepted until a read shows which.
  function void park_failed_line(line_addr_t line);
    tb_line_state state;
    int poisoned;
    int unsure;
    int held;
    bit own_way;
    state = line_state(line);
    own_way = slc_valid(state) && !state.slc_maybe;
    count_poisoned(line, poisoned, unsure, held);
    if (!own_way && poisoned >= cfg.slc_ways) begin
      state.slc = SLC_ST_INVALID;
      state.slc_maybe = 0;
      dropped[line] = 1;
      return;
    end
    state.slc = SLC_ST_POISONED;
    state.park_unsure = 0;
    if (unsure == 0) put_back_held.delete(slc_set_of(line));
    if (!own_way && poisoned + unsure + held + put_back_contenders(line) >= cfg.slc_ways) begin
      state.park_unsure = 1;
      dropped[line] = 0;
      if (held > 0) put_back_held[slc_set_of(line)] = 1;
    end
    state.slc_maybe = state.park_unsure;
    refresh_slc_set(line);
  endfunction

  // A read showed where an unsure line went. Once the set's known poisoned lines fill every
  // way, the unsure lines left were dropped.
  function void park_resolved(tb_line_state state, bit parked);
    int poisoned;
    int unsure;
    int held;
    line_addr_t members[$];
    state.park_unsure = 0;
    state.slc_maybe = 0;
    if (!parked) begin
      state.slc = SLC_ST_INVALID;
      dropped[state.line] = 1;
      return;
    end
    count_poisoned(state.line, poisoned, unsure, held);
    if (poisoned + 1 < cfg.slc_ways) return;
    members = slc_members[slc_set_of(state.line)];
    foreach (members[index]) begin
      tb_line_state other;
      other = lines[members[index]];
      if (other.slc != SLC_ST_POISONED || !other.park_unsure) continue;
      other.park_unsure = 0;
      other.slc_maybe = 0;
      other.slc = SLC_ST_INVALID;
      dropped[other.line] = 1;
    end
  endfunction

  // Dirty data for a line whose clean copy may be gone: merged into the copy if it is
  // still there, otherwise allocated or written downstream
  function void place_on_maybe(tb_txn txn, tb_line_state state, tb_line_t merged,
                               tb_line_t miss_line, bit alloc_if_miss, tb_down_kind_e kind,
                               bit [31:0] needs);
    tb_expect item;
    state.slc = SLC_ST_DIRTY;
    state.slc_maybe = 0;
    state.slc_data = merged;
    if (alloc_if_miss) return;
    item = expect_down(
        txn,
        kind == DOWN_ZERO ? WRITE_NO_SNP_ZERO : line_full(
            miss_line
        ) ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL,
        kind,
        needs
    );
    item.down_line = miss_line;
    item.optional = 1;
    item.miss_path = 1;
  endfunction

  // The design took the path of a dropped clean copy
  function void miss_path_taken(tb_txn txn, tb_expect item, tb_line_state state);
    // A known parked copy has no miss path, so one taken after the pass saw the line
    // poisoned shows that it was dropped, also where another line's read settled that first.
    // A twice-failed line that was dropped reads from memory.
    if (txn.slc_poisoned_at_pass) txn.park_dropped = 1;
    if (txn.park_dropped && item.down_kind == DOWN_READ_DMT) txn.read_line = state.memory;
    if (state.slc == SLC_ST_POISONED && state.park_unsure) park_resolved(state, 0);
    state.slc_maybe = 0;
    if (item.down_kind == DOWN_READ && txn.alloc_if_miss) txn.allocates = 1;
    else state.slc = SLC_ST_INVALID;
    if (item.follow_comp_data) void'(expect_comp_data(txn, item.resp, ev(EV_READ_DONE)));
  endfunction

  // Current data of the line at Home: SLC copy if valid, else memory
  function tb_line_t home_data(tb_line_state state);
    if (state.slc == SLC_ST_POISONED) return poisoned_line();
    if (state.slc != SLC_ST_INVALID) return state.slc_data;
    return state.memory;
  endfunction

  function bit allocatable(tb_txn txn);
    return txn.req.mem_attr.cacheable && txn.req.mem_attr.allocate && !txn.req.mem_attr.device &&
        txn.req.tag_op == TAG_OP_INVALID && !poisoned_set_full(txn.line);
  endfunction

  // EXPECTATIONS

  function tb_expect add(tb_txn txn, tb_expect item);
    txn.expected.push_back(item);
    return item;
  endfunction

  function tb_expect expect_rsp(tb_txn txn, rsp_opcode_e opcode, int resp, tb_rerr_rule_e rerr,
                                bit [31:0] needs, bit [31:0] sets = 0, int group = -1);
    tb_expect item;
    item = new(opcode.name());
    item.channel = CH_TXRSP;
    item.opcode = opcode;
    item.resp = resp;
    item.rerr = rerr;
    item.needs = needs;
    item.sets = sets;
    item.group = group;
    return add(txn, item);
  endfunction

  function tb_expect expect_comp_data(tb_txn txn, int resp, bit [31:0] needs, int group = -1);
    tb_expect item;
    item = new("CompData");
    item.channel = CH_TXDAT;
    item.opcode = COMP_DATA;
    item.resp = resp;
    item.rerr = RE_DATA;
    item.needs = needs;
    item.sets = 1 << EV_DATA_SENT;
    item.group = group;
    item.data_from_txn = 1;
    return add(txn, item);
  endfunction

  function tb_expect expect_snoop(tb_txn txn, snp_opcode_e opcode, logic [RN_MAX-1:0] mask,
                                  bit ret_to_src);
    tb_expect item;
    item = new(opcode.name());
    item.channel = CH_TXSNP;
    item.opcode = opcode;
    item.target_mask = mask;
    item.ret_to_src = ret_to_src;
    return add(txn, item);
  endfunction

  function tb_expect expect_down(tb_txn txn, req_opcode_e opcode, tb_down_kind_e kind,
                                 bit [31:0] needs, int group = -1);
    tb_expect item;
    item = new({"SN ", opcode.name()});
    item.channel = CH_SN_TXREQ;
    item.opcode = opcode;
    item.down_kind = kind;
    item.needs = needs;
    item.group = group;
    item.do_dwt = kind inside {DOWN_DWT, DOWN_DWT_CMO};
    // A combined write with a persist CMO names the requester for the SN's Persist
    item.direct_return = kind inside {DOWN_DWT, DOWN_DWT_CMO, DOWN_PERSIST_SEP, DOWN_READ_DMT} ||
        txn.req.tag_op == TAG_OP_MATCH || (kind == DOWN_WRITE_CMO && txn.info.cmo == CMO_PERSIST_SEP);
    item.sets = 1 << EV_WRITE_DOWN_SENT;
    return add(txn, item);
  endfunction

  function bit [31:0] ev(tb_event_e first, int second = -1, int third = -1, int fourth = -1);
    bit [31:0] mask;
    mask = 1 << first;
    if (second >= 0) mask |= 1 << second;
    if (third >= 0) mask |= 1 << third;
    if (fourth >= 0) mask |= 1 << fourth;
    return mask;
  endfunction

  function void set_event(tb_txn txn, tb_event_e event_id);
    if (txn.events[event_id]) return;
    txn.events[event_id] = 1'b1;
    progress(txn);
  endfunction

  // REQUESTS

  // A request flit seen on RXREQ, in arrival order
  function void observe_request(req_flit_t req);
    tb_txn txn;
    if (req.opcode == PCRD_RETURN) begin
      return_credit(req.src_id, req.pcrd_type);
      return;
    end
    if (req.src_id >= cfg.rn_count) return;  // dropped and logged by Home
    txn = new(req, regs);
    if (txn.info.flow == FLOW_ILLEGAL) begin
      // No tracker entry, one Comp with NDERR
      txn.accepted = 1;
      txn.passed   = 1;
      accepted_count++;
      void'(expect_rsp(txn, COMP, -1, RE_NDERR, 0));
      by_requester[requester_key(req.src_id, req.txn_id)] = txn;
      live.push_back(txn);
      return;
    end
    if (!req.allow_retry) begin
      take_credit(req.src_id, qos_class(req.qos));
      accept(txn);
    end else begin
      unresolved.push_back(txn);
      by_requester[requester_key(req.src_id, req.txn_id)] = txn;
      void'(line_state(txn.line));
    end
    refresh_slc_set(txn.line);
  endfunction

  function int requester_key(int src, int txn_id);
    return src * 256 + txn_id;
  endfunction

  function void accept(tb_txn txn);
    tb_line_state state;
    int position;
    foreach (unresolved[index]) begin
      if (unresolved[index] == txn) begin
        unresolved.delete(index);
        break;
      end
    end
    txn.accepted = 1;
    accepted_count++;
    by_requester[requester_key(txn.req.src_id, txn.req.txn_id)] = txn;
    live.push_back(txn);

    // Passes go in acceptance order, which is arrival order
    state = line_state(txn.line);
    position = state.queue.size();
    foreach (state.queue[index])
    if (!state.queue[index].passed && state.queue[index].serial > txn.serial) begin
      position = index;
      break;
    end
    state.queue.insert(position, txn);
    if (txn.info.flow inside {FLOW_IMMEDIATE, FLOW_WRITE_ZERO} &&
        txn.req.order inside {ORDER_REQUEST, ORDER_ENDPOINT}) begin
      if (stream_tail.exists(
              txn.requester
          ) && !stream_tail[txn.requester].has(
              EV_COMP_SENT
          ) && !stream_tail[txn.requester].finished)
        txn.stream_pred = stream_tail[txn.requester];
      stream_tail[txn.requester] = txn;
      void'(expect_rsp(txn, DBID_RESP_ORD, -1, RE_OK, 0, ev(EV_DBID_SENT)));
    end
    if ((txn.req.opcode inside {READ_NO_SNP, READ_ONCE}) &&
        txn.req.order inside {ORDER_REQUEST, ORDER_ENDPOINT})
      void'(expect_rsp(txn, READ_RECEIPT, -1, RE_OK, 0));
    try_pass(txn.line);
  endfunction

  // A dirty line that may have been chosen as a victim is passed only on evidence, because
  // the slice holds the request until the eviction write's Comp and then finds it missing.
  function void try_pass(line_addr_t line, bit evidence = 0);
    tb_line_state state;
    state = line_state(line);
    if (state.queue.size() == 0 || state.queue[0].passed) return;
    // A pass after victim data that may have missed the SLC shows that it hit
    if (evidence && state.in_victim && state.victim_write_due && state.victim_write_optional)
      state.in_victim = 0;
    if (state.in_victim || state.wait_sn_txn >= 0) return;
    // A miss-path write of the last transaction would come before the next pass, so
    // once the next request shows its pass that write will not come
    if (state.late.size() > 0) begin
      if (!evidence) return;
      state.late.delete();
      state.late_owner.delete();
    end
    // A new head behind a finished transaction is judged on the set as it is now, because
    // every refresh while the last one held the line left the dirty copy unmarked
    if (!evidence && state.slc == SLC_ST_DIRTY) refresh_slc_set(line);
    if (!evidence && state.slc == SLC_ST_DIRTY && state.evict_maybe) return;
    if (!evidence && sf_victim_maybe(state)) return;
    if (earlier_unresolved(state.queue[0])) return;
    do_pass(state.queue[0], state);
  endfunction

  // A request that arrived earlier on the line with neither RetryAck nor any sign of
  // acceptance yet. A request re-sent with a credit is accepted at once, but it takes
  // its pass after such a request if the slice accepted that one.
  function bit earlier_unresolved(tb_txn txn);
    foreach (unresolved[index])
    if (unresolved[index].line == txn.line && unresolved[index].serial < txn.serial &&
        !unresolved[index].retry_expected)
      return 1;
    return 0;
  endfunction

  // A message that only a passed request can get. Same-line requests that arrived
  // earlier and show no sign of acceptance were retried.
  function tb_txn resolve_by_requester(int src, int txn_id, bit pass_evidence = 1);
    int key;
    tb_txn txn;
    key = requester_key(src, txn_id);
    if (!by_requester.exists(key)) return null;
    txn = by_requester[key];
    if (!txn.accepted && !txn.retry_expected) accept(txn);
    if (pass_evidence && txn.accepted && !txn.passed) begin
      foreach (unresolved[index])
      if (unresolved[index].line == txn.line && unresolved[index].serial < txn.serial)
        unresolved[index].retry_expected = 1;
      try_pass(txn.line, 1);
    end
    return txn;
  endfunction

  // Line evidence (snoop, SN request) for a line with no transaction at its pass. The
  // pass is the earliest candidate's that can send the message: an unresolved request,
  // or the accepted head of the line's queue that waits only for those. Unresolved
  // requests ahead of the one chosen were retried, because passes go in arrival order.
  function tb_txn resolve_by_line(line_addr_t line, tb_channel_e channel, int opcode);
    tb_txn head;
    head = null;
    if (lines.exists(line) && lines[line].queue.size() > 0 && !lines[line].queue[0].passed)
      head = lines[line].queue[0];
    foreach (unresolved[index]) begin
      tb_txn txn;
      txn = unresolved[index];
      if (txn.line != line || txn.retry_expected) continue;
      if (head != null && head.serial < txn.serial) break;
      if (!may_send_first(txn, channel, opcode)) continue;
      foreach (unresolved[earlier])
      if (unresolved[earlier].line == line && unresolved[earlier].serial < txn.serial)
        unresolved[earlier].retry_expected = 1;
      accept(txn);
      try_pass(line, 1);
      return txn;
    end
    if (head == null || !may_send_first(head, channel, opcode)) return null;
    foreach (unresolved[index])
    if (unresolved[index].line == line && unresolved[index].serial < head.serial)
      unresolved[index].retry_expected = 1;
    try_pass(line, 1);
    return active_on_line(line);
  endfunction

  // Whether a pass of txn can show itself on its line first with this snoop or SN
  // request. It rules out only what no flow of the request sends, and admits the rest.
  function bit may_send_first(tb_txn txn, tb_channel_e channel, int opcode);
    req_opcode_e request;
    request = txn.req.opcode;
    if (channel == CH_SN_TXREQ) begin
      if (opcode == READ_NO_SNP) return txn.info.flow == FLOW_READ;
      if (opcode == WRITE_NO_SNP_ZERO) return txn.info.flow == FLOW_WRITE_ZERO;
      if (opcode inside {CLEAN_SHARED, CLEAN_SHARED_PERSIST, CLEAN_SHARED_PERSIST_SEP,
                         CLEAN_INVALID, CLEAN_INVALID_POPA})
        return txn.info.cmo != CMO_NONE;
      return 1;
    end
    if (channel != CH_TXSNP) return 1;

    // Snoops of each request, with SnpCleanInvalid for a miss in an imprecise set
    if (!txn.info.snoopable || request inside {EVICT, WRITE_BACK_FULL, WRITE_BACK_PTL,
                                               WRITE_CLEAN_FULL, WRITE_EVICT_FULL,
                                               WRITE_EVICT_OR_EVICT})
      return 0;
    if (request inside {MAKE_UNIQUE, MAKE_INVALID, WRITE_UNIQUE_ZERO})
      return opcode == SNP_MAKE_INVALID;
    if (opcode == SNP_CLEAN_INVALID) return 1;
    case (request)
      READ_ONCE: return opcode == SNP_ONCE;
      READ_CLEAN: return opcode == SNP_CLEAN;
      READ_NOT_SHARED_DIRTY: return opcode == SNP_NOT_SHARED_DIRTY;
      READ_SHARED: return opcode == SNP_SHARED;
      READ_UNIQUE, READ_PREFER_UNIQUE: return opcode == SNP_UNIQUE;
      MAKE_READ_UNIQUE: return opcode inside {SNP_UNIQUE, SNP_SHARED};
      CLEAN_UNIQUE, CLEAN_INVALID, CLEAN_INVALID_POPA: return 0;
      default: ;
    endcase
    if (txn.info.flow == FLOW_IMMEDIATE) return opcode == SNP_UNIQUE;
    if (txn.info.cmo == CMO_CLEAN_INVALID) return 0;
    return opcode == SNP_CLEAN_SHARED;
  endfunction

  // THE PASS

  function void do_pass(tb_txn txn, tb_line_state state);
    // MODE and ALLOC were taken when the request arrived. Tests change them only
    // while no transaction is live, so the value at arrival is the one at the pass.
    txn.passed = 1;
    drop_stale_maybe(state);

    // A request passes only after the SF victim entry of its line has left, so victim
    // data that may have missed the SLC hit it and is the dirty copy now
    if (state.victim_write_due && state.victim_write_optional) state.victim_write_due = 0;
    state.victim_hit_unsure = 0;
    state.evict_maybe = 0;
    refresh_slc_set(txn.line);
    txn.slc_hit_at_pass = slc_valid(state);
    txn.slc_maybe_at_pass = state.slc_maybe;
    txn.slc_at_pass = state.slc;
    txn.slc_poisoned_at_pass = state.slc == SLC_ST_POISONED;
    txn.sf_class = txn.info.snoopable ? classify(txn, state) : SF_NOT_READ;
    txn.sn_err = RESP_ERR_OK;
    if (txn.req.tag_op == TAG_OP_MATCH && !(txn.req.opcode inside
        {WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL, WRITE_NO_SNP_DEF, WRITE_UNIQUE_PTL,
         WRITE_UNIQUE_FULL}))
      txn.req.tag_op = TAG_OP_INVALID;
    if (txn.stream_pred == null || txn.stream_pred.has(EV_COMP_SENT)) txn.events[EV_PRED_COMP] = 1;
    case (txn.info.flow)
      FLOW_READ:       pass_read(txn, state);
      FLOW_DATALESS:   pass_dataless(txn, state);
      FLOW_IMMEDIATE:  pass_write(txn, state);
      FLOW_WRITE_ZERO: pass_zero(txn, state);
      FLOW_COPY_BACK:  pass_copy_back(txn, state);
      default:         fail($sformatf("no flow for %s", txn.describe()));
    endcase
    if (txn.snoop_pending == '0) txn.events[EV_SNOOPS_DONE] = 1;
    refresh_slc_set(txn.line);
    refresh_sf_set(txn.line);
    if (txn.info.flow == FLOW_COPY_BACK && txn.cmo_to_memory) copy_back_cmo_when_ready(txn, state);
    if (txn.info.flow == FLOW_IMMEDIATE) begin
      if (txn.own_cancelled) release_cancelled_responses(txn);
      place_when_ready(txn);
    end
    if (coverage != null) begin
      // A read that would fill a copy that may be gone, or that finds a parked copy that
      // may have been dropped, is sampled at its end, once the design's memory read, or
      // its absence, shows whether the copy was there
      if (txn.info.flow == FLOW_READ && txn.slc_maybe_at_pass &&
          (txn.alloc_if_miss || txn.slc_poisoned_at_pass))
        txn.sample_at_finish = 1;
      else coverage.sample_pass(txn, state);
      if (txn.req.excl && txn.exokay && !txn.exclusive_pass)
        coverage.sample_exclusive(txn.req.opcode, EXCL_LOAD);
      else if (txn.req.excl && txn.req.opcode inside {CLEAN_UNIQUE, MAKE_READ_UNIQUE,
                                                      WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL,
                                                      WRITE_NO_SNP_DEF})
        coverage.sample_exclusive(txn.req.opcode, txn.exclusive_pass ? EXCL_STORE_PASS :
                                  EXCL_STORE_FAIL);
    end
    progress(txn);
  endfunction

  function void send_snoop(tb_txn txn, snp_opcode_e opcode, logic [RN_MAX-1:0] mask, bit ret);
    if (mask == '0) return;
    void'(expect_snoop(txn, opcode, mask, ret));
    txn.snoop_pending = mask;
    txn.snoop_opcode = opcode;
    txn.snoop_ret_to_src = ret;
  endfunction

  // A response that some RN state may give to the snoop, from the table of snoop
  // responses. Clean data needs RetToSrc, and dirty data goes with I_PD or SC_PD.
  function bit snoop_response_allowed(int opcode, bit ret_to_src, logic [2:0] resp, bit with_data,
                                      bit partial);
    bit sharing;
    sharing = opcode inside {SNP_CLEAN, SNP_NOT_SHARED_DIRTY, SNP_SHARED, SNP_ONCE};
    if (opcode == SNP_MAKE_INVALID) return !with_data && resp == RESP_I;
    if (partial) return resp == RESP_I_PD;
    if (with_data && resp[2])
      return resp == RESP_I_PD || (resp == RESP_SC_PD && (sharing || opcode == SNP_CLEAN_SHARED));
    if (with_data && (!ret_to_src || opcode == SNP_CLEAN_SHARED)) return 0;
    case (resp)
      RESP_I: return 1;
      RESP_SC: return sharing || opcode == SNP_CLEAN_SHARED;
      RESP_UC: return opcode inside {SNP_ONCE, SNP_CLEAN_SHARED};
      default: return 0;
    endcase
  endfunction

  // A store clears the entries of other agents on its line
  function void exclusive_store_clears(tb_txn txn);
    string own;
    own = agent_key(txn);
    for (int index = exclusive_agents.size() - 1; index >= 0; index--)
    if (exclusive_lines[index] == txn.line && exclusive_agents[index] != own) begin
      exclusive_agents.delete(index);
      exclusive_lines.delete(index);
    end
  endfunction

  function string agent_key(tb_txn txn);
    return $sformatf("%0d:%0d", txn.requester, txn.req.lpid);
  endfunction

  function int agent_index(string agent);
    foreach (exclusive_agents[index]) if (exclusive_agents[index] == agent) return index;
    return -1;
  endfunction

  // An agent holds one entry. A new agent on a full monitor replaces the entry set
  // longest ago.
  function void exclusive_set(tb_txn txn);
    int index;
    index = agent_index(agent_key(txn));
    if (index >= 0) begin
      exclusive_agents.delete(index);
      exclusive_lines.delete(index);
    end else if (exclusive_agents.size() >= exclusive_entries) begin
      void'(exclusive_agents.pop_front());
      void'(exclusive_lines.pop_front());
    end
    exclusive_agents.push_back(agent_key(txn));
    exclusive_lines.push_back(txn.line);
  endfunction

  function bit exclusive_check(tb_txn txn);
    int index;
    index = agent_index(agent_key(txn));
    return index >= 0 && exclusive_lines[index] == txn.line;
  endfunction

  function void exclusive_clear_own(tb_txn txn);
    int index;
    index = agent_index(agent_key(txn));
    if (index < 0) return;
    exclusive_agents.delete(index);
    exclusive_lines.delete(index);
  endfunction

  // READS

  function void pass_read(tb_txn txn, tb_line_state state);
    logic [RN_MAX-1:0] others;
    logic [RN_MAX-1:0] owner_mask;
    others = others_present(txn, state);
    owner_mask = '0;
    if (state.owner_valid) owner_mask[state.owner] = 1'b1;
    txn.served = txn.req.opcode;
    if (txn.req.excl && txn.req.opcode inside {READ_NO_SNP, READ_CLEAN, READ_NOT_SHARED_DIRTY,
                                               READ_SHARED, READ_PREFER_UNIQUE}) begin
      exclusive_set(txn);
      txn.exokay = 1;
    end
    if (txn.req.excl && txn.req.opcode == MAKE_READ_UNIQUE) begin
      // An exclusive MakeReadUnique is a store, and a failing one changes nothing
      if (exclusive_check(txn)) begin
        txn.exclusive_pass = 1;
        txn.exokay = 1;
        exclusive_clear_own(txn);
      end else begin
        exclusive_set(txn);
        if (!state.presence[txn.requester] || txn.sf_class == SF_IMPRECISE)
          txn.served = READ_SHARED;
      end
    end
    if (txn.served inside {READ_UNIQUE, READ_PREFER_UNIQUE} ||
        (txn.served == MAKE_READ_UNIQUE && (!txn.req.excl || txn.exclusive_pass)))
      exclusive_store_clears(txn);
    case (txn.served)
      READ_NO_SNP: ;
      READ_ONCE: begin
        if (txn.sf_class == SF_OWNED) send_snoop(txn, SNP_ONCE, owner_mask, 1);
        else if (txn.sf_class == SF_IMPRECISE) send_snoop(txn, SNP_CLEAN_INVALID, others, 0);
      end
      READ_CLEAN, READ_NOT_SHARED_DIRTY, READ_SHARED: begin
        if (txn.sf_class == SF_OWNED)
          send_snoop(txn,
                     txn.served == READ_CLEAN ? SNP_CLEAN :
                     txn.served == READ_SHARED ? SNP_SHARED : SNP_NOT_SHARED_DIRTY,
                     owner_mask, 1);
        else if (txn.sf_class == SF_IMPRECISE) send_snoop(txn, SNP_CLEAN_INVALID, others, 0);
        case (txn.sf_class)
          SF_SHARED: state.presence[txn.requester] = 1'b1;
          SF_OWNED: begin
            state.presence[txn.requester] = 1'b1;
            state.owner_valid = 0;
          end
          default:   make_owner(txn, state);
        endcase
      end
      READ_UNIQUE, READ_PREFER_UNIQUE, MAKE_READ_UNIQUE: begin
        if (txn.req.opcode == MAKE_READ_UNIQUE && state.presence[txn.requester] &&
            txn.sf_class != SF_IMPRECISE) begin
          if (txn.req.excl && !txn.exclusive_pass) begin
            void'(expect_rsp(txn, COMP, RESP_SC, RE_OK, 0, ev(EV_COMP_SENT)));
            return;
          end
          txn.upgrade = 1;
          send_snoop(txn, SNP_CLEAN_INVALID, others, 0);
          make_owner(txn, state);
          void'(expect_rsp(
              txn,
              COMP,
              RESP_UC,
              txn.req.excl ? RE_EXOKAY : RE_OK,
              ev(
                  EV_SNOOPS_DONE
              ),
              ev(
                  EV_COMP_SENT)
          ));
          return;
        end
        case (txn.sf_class)
          SF_SHARED: send_snoop(txn, SNP_UNIQUE, others, 0);
          SF_OWNED: send_snoop(txn, SNP_UNIQUE, owner_mask, 1);
          SF_IMPRECISE: send_snoop(txn, SNP_CLEAN_INVALID, others, 0);
          default: ;
        endcase
        make_owner(txn, state);
      end
      default: fail($sformatf("read flow missing for %s", txn.describe()));
    endcase
    txn.alloc_if_miss = txn.regs.alloc.read_fill && allocatable(txn) &&
        (txn.sf_class inside {SF_EMPTY, SF_SELF, SF_SHARED, SF_NOT_READ});
    txn.allocates = !slc_valid(state) && txn.alloc_if_miss;
    if (txn.snoop_pending == '0) plan_read_data(txn, state);
  endfunction

  function void make_owner(tb_txn txn, tb_line_state state);
    state.presence = '0;
    state.presence[txn.requester] = 1'b1;
    state.owner_valid = 1;
    state.owner = txn.requester;
  endfunction

  function int granted_state(tb_txn txn);
    case (txn.served)
      READ_NO_SNP, READ_ONCE: return RESP_I;
      READ_CLEAN, READ_NOT_SHARED_DIRTY, READ_SHARED:
      return txn.sf_class inside {SF_SHARED, SF_OWNED} ? RESP_SC : RESP_UC;
      default: return txn.snoop_any_pd ? RESP_UD_PD : RESP_UC;
    endcase
  endfunction

  // Called once the last snoop response is in
  function void plan_read_data(tb_txn txn, tb_line_state state);
    int resp;
    bit need_home;
    bit dmt_allowed;
    resp = granted_state(txn);
    if (txn.snoop_has_data && !txn.snoop_partial) begin
      txn.read_line = txn.snoop_line;
      txn.events[EV_READ_DONE] = 1;
      void'(expect_comp_data(txn, resp, ev(EV_SNOOPS_DONE)));
      keep_snoop_data(txn, state);
      return;
    end
    need_home = slc_valid(state) && !state.slc_maybe;
    // An exclusive read needs Home's own CompData for EXOKAY. A failing exclusive
    // MakeReadUnique, served as ReadShared, gets OK, so the SN may answer it.
    dmt_allowed = resp inside {RESP_I, RESP_UC} &&
        !(slc_valid(state) ? txn.alloc_if_miss : txn.allocates) && !txn.snoop_partial &&
        !(txn.req.excl && (txn.req.opcode != MAKE_READ_UNIQUE || txn.exclusive_pass));
    txn.read_line = txn.snoop_partial ? merge_line(home_data(state), txn.snoop_line) :
        home_data(state);
    if (txn.snoop_partial) keep_snoop_data(txn, state);
    if (need_home) begin
      txn.events[EV_READ_DONE] = 1;
      void'(expect_comp_data(txn, resp, ev(EV_SNOOPS_DONE)));
      return;
    end
    // Memory read, unless a clean SLC copy that may have been dropped is still there
    if (slc_valid(state)) begin
      void'(expect_comp_data(txn, resp, ev(EV_SNOOPS_DONE), 1000 + txn.serial));
    end
    if (dmt_allowed) begin
      tb_expect item;
      item = expect_down(txn, READ_NO_SNP, DOWN_READ_DMT, ev(EV_SNOOPS_DONE), 1000 + txn.serial);
      item.sets = ev(EV_DATA_SENT);
      item.miss_path = slc_valid(state);
    end else if (slc_valid(state)) begin
      tb_expect item;
      item = expect_down(txn, READ_NO_SNP, DOWN_READ, ev(EV_SNOOPS_DONE), 1000 + txn.serial);
      item.miss_path = 1;
      item.follow_comp_data = 1;
      item.resp = resp;
      // A set that may be full takes the miss without allocating, so the SN may answer
      if (txn.alloc_if_miss && state.park_unsure && poisoned_set_maybe_full(txn.line) &&
          resp inside {RESP_I, RESP_UC} && !txn.snoop_partial && !txn.req.excl) begin
        item = expect_down(txn, READ_NO_SNP, DOWN_READ_DMT, ev(EV_SNOOPS_DONE),
                           1000 + txn.serial);
        item.sets = ev(EV_DATA_SENT);
        item.miss_path = 1;
      end
    end else begin
      void'(expect_down(txn, READ_NO_SNP, DOWN_READ, ev(EV_SNOOPS_DONE), 1000 + txn.serial));
      void'(expect_comp_data(txn, resp, ev(EV_READ_DONE)));
    end
  endfunction

  // Dirty snoop data of a read, dataless request or CopyBack whose CMO reaches Home is
  // kept at Home. Only that of a read or dataless request allocates on a miss.
  function void keep_snoop_data(tb_txn txn, tb_line_state state);
    tb_line_t merged;
    bit alloc_if_miss;
    if (!txn.snoop_any_pd) return;
    if (txn.info.flow == FLOW_READ && granted_state(txn) == RESP_UD_PD) return;
    drop_stale_maybe(state);
    merged = merge_line(home_data(state), txn.snoop_line);
    alloc_if_miss = txn.info.flow inside {FLOW_READ, FLOW_DATALESS} && line_full(txn.snoop_line)
        && !txn.snoop_partial && txn.regs.alloc.snoop_dirty && allocatable(txn);
    if (slc_valid(state) && !state.slc_maybe) begin
      state.slc = SLC_ST_DIRTY;
      state.slc_data = merged;
    end else if (state.slc_maybe) begin
      place_on_maybe(txn, state, merged, txn.snoop_line, alloc_if_miss, DOWN_WRITE, 0);
    end else if (alloc_if_miss) begin
      state.slc = SLC_ST_DIRTY;
      state.slc_maybe = 0;
      state.slc_data = merged;
    end else begin
      // Only the snooped bytes go down on a miss
      write_down_home(txn, state, txn.snoop_line, 0);
    end
  endfunction

  // Home writes its own data downstream after the named events
  function void write_down_home(tb_txn txn, tb_line_state state, tb_line_t data, bit [31:0] needs);
    tb_expect item;
    item =
        expect_down(txn, line_full(data) ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL, DOWN_WRITE, needs);
    item.down_line = data;
    if (state.slc != SLC_ST_DIRTY) state.slc = SLC_ST_INVALID;
  endfunction

  // DATALESS

  function void pass_dataless(tb_txn txn, tb_line_state state);
    logic [RN_MAX-1:0] others;
    logic [RN_MAX-1:0] owner_mask;
    others = others_present(txn, state);
    owner_mask = '0;
    if (state.owner_valid) owner_mask[state.owner] = 1'b1;
    case (txn.req.opcode)
      CLEAN_UNIQUE: begin
        if (txn.req.excl && !exclusive_check(txn)) begin
          exclusive_set(txn);
          void'(expect_rsp(
              txn,
              COMP,
              state.presence[txn.requester] ? RESP_SC : RESP_I,
              RE_OK,
              0,
              ev(
                  EV_COMP_SENT)
          ));
          return;
        end
        exclusive_store_clears(txn);
        if (txn.sf_class inside {SF_SHARED, SF_OWNED, SF_IMPRECISE})
          send_snoop(txn, SNP_CLEAN_INVALID, others, 0);
        make_owner(txn, state);
        void'(expect_rsp(
            txn,
            COMP,
            RESP_UC,
            txn.req.excl ? RE_EXOKAY : RE_OK,
            ev(
                EV_SNOOPS_DONE
            ),
            ev(
                EV_COMP_SENT)
        ));
        txn.exclusive_pass = txn.req.excl;
        if (txn.req.excl) exclusive_clear_own(txn);
      end
      MAKE_UNIQUE: begin
        exclusive_store_clears(txn);
        send_snoop(txn, SNP_MAKE_INVALID, others, 0);
        make_owner(txn, state);
        state.slc = SLC_ST_INVALID;
        void'(expect_rsp(txn, COMP, RESP_UC, RE_OK, ev(EV_SNOOPS_DONE), ev(EV_COMP_SENT)));
      end
      EVICT: begin
        state.presence[txn.requester] = 1'b0;
        if (state.owner_valid && state.owner == txn.requester) state.owner_valid = 0;
        void'(expect_rsp(txn, COMP, RESP_I, RE_OK, 0, ev(EV_COMP_SENT)));
      end
      MAKE_INVALID: begin
        send_snoop(txn, SNP_MAKE_INVALID, others, 0);
        state.presence = '0;
        state.owner_valid = 0;
        state.slc = SLC_ST_INVALID;
        void'(expect_rsp(txn, COMP, -1, RE_OK, ev(EV_SNOOPS_DONE), ev(EV_COMP_SENT)));
      end
      CLEAN_SHARED, CLEAN_SHARED_PERSIST, CLEAN_SHARED_PERSIST_SEP, CLEAN_INVALID,
      CLEAN_INVALID_POPA: begin
        pass_cmo(txn, state, others, owner_mask);
      end
      default: fail($sformatf("dataless flow missing for %s", txn.describe()));
    endcase
  endfunction

  function bit cmo_reaches_memory(tb_txn txn);
    return txn.regs.mode.observer || txn.info.cmo_popa || txn.info.cmo == CMO_PERSIST_SEP;
  endfunction

  function void pass_cmo(tb_txn txn, tb_line_state state, logic [RN_MAX-1:0] others,
                         logic [RN_MAX-1:0] owner_mask);
    bit invalidating;
    invalidating = txn.info.cmo == CMO_CLEAN_INVALID;
    if (invalidating) begin
      send_snoop(txn, SNP_CLEAN_INVALID, others, 0);
      state.presence = '0;
      state.owner_valid = 0;
    end else if (txn.sf_class == SF_OWNED) begin
      send_snoop(txn, SNP_CLEAN_SHARED, owner_mask, 0);
    end else if (txn.sf_class == SF_IMPRECISE) begin
      send_snoop(txn, SNP_CLEAN_INVALID, others, 0);
    end
    txn.cmo_to_memory = cmo_reaches_memory(txn);
    if (!txn.cmo_to_memory) begin
      // The Comp follows the last snoop response
      void'(expect_rsp(txn, COMP, -1, RE_OK, ev(EV_SNOOPS_DONE), ev(EV_COMP_SENT)));
      return;
    end
    // Downstream parts are planned once snoop data is known
    if (txn.snoop_pending == '0) plan_cmo_downstream(txn, state);
  endfunction

  function req_opcode_e cmo_alone_opcode(tb_txn txn);
    // A CleanSharedPersist request goes down as itself, with Persist owed to no one
    if (txn.req.opcode == CLEAN_SHARED_PERSIST) return CLEAN_SHARED_PERSIST;
    if (txn.info.cmo == CMO_PERSIST_SEP)
      return txn.regs.mode.persist_from_sn ? CLEAN_SHARED_PERSIST_SEP : CLEAN_SHARED_PERSIST;
    if (txn.info.cmo == CMO_CLEAN_INVALID)
      return txn.info.cmo_popa ? CLEAN_INVALID_POPA : CLEAN_INVALID;
    return CLEAN_SHARED;
  endfunction

  // Dataless CMO that reaches memory: dirty copies down, then the CMO alone
  function void plan_cmo_downstream(tb_txn txn, tb_line_state state);
    tb_line_t dirty;
    bit have_dirty;
    bit persist;
    bit persist_sep_opcode;
    bit kept;
    tb_down_kind_e cmo_kind;
    have_dirty = 0;
    kept = 0;
    // Over a poisoned copy only a full line of dirty snoop data goes down
    if (state.slc == SLC_ST_POISONED) begin
      txn.slc_poisoned_at_pass = 1;
      kept = keep_poisoned_copy(txn, state, flow_data(txn, 0));
    end
    if (!kept && (txn.snoop_any_pd || state.slc == SLC_ST_DIRTY)) begin
      dirty = merge_line(home_data(state), txn.snoop_any_pd ? txn.snoop_line : '0);
      have_dirty = 1;
    end
    persist = txn.info.cmo == CMO_PERSIST_SEP;
    if (have_dirty) begin
      tb_expect item;
      item = expect_down(
          txn,
          line_full(
              dirty
          ) ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL,
          DOWN_WRITE,
          ev(
              EV_SNOOPS_DONE)
      );
      item.down_line = dirty;
      state.slc_data = dirty;
    end else begin
      txn.events[EV_WRITE_DOWN_DONE] = 1;
    end
    if (slc_valid(state) && state.slc != SLC_ST_POISONED)
      state.slc = (txn.info.cmo == CMO_CLEAN_INVALID) ? SLC_ST_INVALID : SLC_ST_CLEAN;
    // The SN never sees a CMO kept back by a poisoned copy, so Persist comes from Home
    persist_sep_opcode = persist && txn.regs.mode.persist_from_sn && !kept;
    cmo_cmo_kind(txn, cmo_kind);
    if (!kept)
      void'(expect_down(txn, cmo_alone_opcode(txn), cmo_kind,
                        ev(EV_SNOOPS_DONE, EV_WRITE_DOWN_DONE)));
    if (txn.req.opcode == CLEAN_SHARED_PERSIST_SEP) begin
      bit [31:0] comp_needs;
      comp_needs = ev(EV_SNOOPS_DONE, EV_WRITE_DOWN_DONE);
      if (txn.regs.mode.observer) comp_needs |= ev(EV_CMO_DOWN_DONE);
      if (persist_sep_opcode) begin
        void'(expect_rsp(txn, COMP, -1, RE_CMO, comp_needs, ev(EV_COMP_SENT)));
      end else if (txn.regs.mode.rsp_combined) begin
        void'(expect_rsp(txn, COMP_PERSIST, -1, RE_CMO, comp_needs | ev(EV_CMO_DOWN_DONE),
                         ev(EV_COMP_SENT)));
      end else begin
        void'(expect_rsp(txn, COMP, -1, RE_CMO, comp_needs, ev(EV_COMP_SENT)));
        void'(expect_rsp(txn, PERSIST, -1, RE_CMO, ev(EV_CMO_DOWN_DONE)));
      end
    end else begin
      void'(expect_rsp(
          txn,
          COMP,
          -1,
          RE_CMO,
          ev(
              EV_SNOOPS_DONE, EV_WRITE_DOWN_DONE, EV_CMO_DOWN_DONE
          ),
          ev(
              EV_COMP_SENT)
      ));
    end
  endfunction

  function void cmo_cmo_kind(tb_txn txn, output tb_down_kind_e kind);
    if (txn.req.opcode == CLEAN_SHARED_PERSIST) kind = DOWN_PERSIST;
    else if (txn.info.cmo == CMO_PERSIST_SEP)
      kind = txn.regs.mode.persist_from_sn ? DOWN_PERSIST_SEP : DOWN_PERSIST;
    else kind = DOWN_CMO;
  endfunction

  // IMMEDIATE WRITES

  function bit write_unique(tb_txn txn);
    return txn.info.snoopable;
  endfunction

  function bit ordered(tb_txn txn);
    return txn.req.order inside {ORDER_REQUEST, ORDER_ENDPOINT};
  endfunction

  function void pass_write(tb_txn txn, tb_line_state state);
    logic [RN_MAX-1:0] others;
    bit exclusive_fail;
    bit [31:0] comp_needs;
    bit combined;
    bit waits_for_sn;
    others = others_present(txn, state);
    exclusive_fail = 0;
    if (txn.req.excl && !write_unique(txn)) begin
      if (exclusive_check(txn)) begin
        txn.exclusive_pass = 1;
        exclusive_clear_own(txn);
      end else begin
        exclusive_fail = 1;
        exclusive_set(txn);
      end
    end
    if (!exclusive_fail) exclusive_store_clears(txn);
    if (write_unique(txn)) begin
      send_snoop(txn, txn.sf_class == SF_IMPRECISE ? SNP_CLEAN_INVALID : SNP_UNIQUE, others, 0);
      state.presence = '0;
      state.owner_valid = 0;
    end
    txn.dwt = txn.regs.mode.dwt && !(state.slc inside {SLC_ST_DIRTY, SLC_ST_POISONED}) &&
        !(txn.sf_class inside {SF_OWNED, SF_IMPRECISE}) && !ordered(txn) && !txn.req.excl;
    txn.write_through = txn.req.tag_op != TAG_OP_INVALID || txn.req.opcode == WRITE_NO_SNP_DEF ||
        txn.req.mem_attr.device || !txn.req.mem_attr.early_write_ack;
    txn.cmo_to_memory = txn.info.cmo != CMO_NONE && cmo_reaches_memory(txn);
    // Of the write-through cases only WriteNoSnpDef and writes with EWA clear wait for the SN
    waits_for_sn = txn.write_through && (txn.req.opcode == WRITE_NO_SNP_DEF ||
                                         !txn.req.mem_attr.early_write_ack);
    combined = txn.regs.mode.rsp_combined && !txn.dwt && !ordered(txn) && !waits_for_sn;
    if (exclusive_fail) txn.dwt = 0;
    if (txn.dwt) begin
      plan_dwt(txn, state);
      return;
    end
    if (txn.info.full_line && !txn.write_through && !txn.cmo_to_memory && !exclusive_fail) begin
      bit group_bit;
      group_bit = write_unique(txn) ? txn.regs.alloc.write_unique : txn.regs.alloc.write_no_snp;
      if (txn.info.cmo == CMO_CLEAN_INVALID) group_bit = txn.regs.alloc.write_no_snp;
      txn.alloc_if_miss = group_bit && allocatable(txn);
      txn.allocates = !slc_valid(state) && txn.alloc_if_miss;
    end
    comp_needs = ev(EV_SNOOPS_DONE, EV_PRED_COMP);
    if (waits_for_sn) comp_needs |= ev(EV_WRITE_DOWN_DONE);
    if (combined) begin
      void'(expect_rsp(txn, COMP_DBID_RESP, -1, txn.exclusive_pass ? RE_EXOKAY : RE_SN, comp_needs,
                       ev(EV_DBID_SENT, EV_COMP_SENT)));
    end else begin
      if (!ordered(txn)) void'(expect_rsp(txn, DBID_RESP, -1, RE_OK, 0, ev(EV_DBID_SENT)));
      void'(expect_rsp(
          txn,
          COMP,
          -1,
          txn.exclusive_pass ? RE_EXOKAY : RE_SN,
          comp_needs | ev(
              EV_DBID_SENT
          ),
          ev(
              EV_COMP_SENT)
      ));
    end
    if (txn.info.cmo != CMO_NONE) plan_write_cmo_responses(txn);
    // The data of an ordered write may be in before its pass
    if (!txn.has(EV_DATA)) txn.own_line = '0;
    if (exclusive_fail) txn.write_through = 0;
  endfunction

  // CompCMO, Persist or CompPersist of a write with a CMO
  function void plan_write_cmo_responses(tb_txn txn);
    bit [31:0] needs;
    needs = ev(EV_COMP_SENT, EV_SNOOPS_DONE, EV_DATA);
    if (txn.dwt) needs |= ev(EV_WRITE_DOWN_DONE);
    if (txn.cmo_to_memory) needs |= ev(EV_WRITE_DOWN_DONE);
    // A persist CMO's CompCMO waits for the SN's answer to the CMO only under an observer
    if (txn.regs.mode.observer || txn.info.cmo_popa ||
        (txn.cmo_to_memory && txn.info.cmo != CMO_PERSIST_SEP))
      needs |= ev(EV_CMO_DOWN_DONE);
    if (txn.info.cmo != CMO_PERSIST_SEP) begin
      void'(expect_rsp(txn, COMP_CMO, -1, RE_CMO, needs, ev(EV_CMO_COMP_SENT)));
      return;
    end
    if (txn.regs.mode.persist_from_sn) begin
      void'(expect_rsp(txn, COMP_CMO, -1, RE_CMO, needs, ev(EV_CMO_COMP_SENT)));
    end else if (txn.regs.mode.rsp_combined) begin
      void'(expect_rsp(txn, COMP_PERSIST, -1, RE_CMO, needs | ev(EV_PERSIST_DONE),
                       ev(EV_CMO_COMP_SENT)));
    end else begin
      void'(expect_rsp(txn, COMP_CMO, -1, RE_CMO, needs, ev(EV_CMO_COMP_SENT)));
      void'(expect_rsp(txn, PERSIST, -1, RE_CMO, ev(EV_PERSIST_DONE)));
    end
  endfunction

  // CMO to memory over a poisoned copy, once the data of its flow is in. A full line
  // ends the poisoned state and the caller sends it down as over a clean copy. Less
  // merges into the copy, which stays poisoned, and then nothing goes downstream for
  // the line. Returns 1 when the copy stays.
  function bit keep_poisoned_copy(tb_txn txn, tb_line_state state, tb_line_t data);
    if (line_full(data)) begin
      state.slc = SLC_ST_CLEAN;
      state.slc_data = data;
      return 0;
    end
    state.slc_data = merge_line(state.slc_data, data);
    txn.events[EV_WRITE_DOWN_DONE] = 1;
    txn.events[EV_CMO_DOWN_DONE] = 1;
    txn.events[EV_PERSIST_DONE] = 1;
    // A dataless CMO plans its Persist afterwards
    if (txn.info.flow != FLOW_DATALESS) persist_from_home(txn);
    return 1;
  endfunction

  // Requester data that is neither cancelled nor dropped, over any dirty snoop data
  function tb_line_t flow_data(tb_txn txn, bit own_kept);
    tb_line_t data;
    data = txn.snoop_dirty;
    if (own_kept) data = merge_line(data, txn.own_line);
    return data;
  endfunction

  // A persist CMO that stays at a poisoned copy never reaches the SN, so the Persist
  // planned from the SN comes from Home, as with persist_from_sn clear
  function void persist_from_home(tb_txn txn);
    if (txn.info.cmo != CMO_PERSIST_SEP || !txn.regs.mode.persist_from_sn) return;
    if (!txn.regs.mode.rsp_combined) begin
      void'(expect_rsp(txn, PERSIST, -1, RE_CMO, ev(EV_PERSIST_DONE)));
      return;
    end
    foreach (txn.expected[index])
    if (!txn.expected[index].done && txn.expected[index].channel == CH_TXRSP &&
        txn.expected[index].opcode == COMP_CMO) begin
      txn.expected[index].opcode = COMP_PERSIST;
      txn.expected[index].name = "COMP_PERSIST";
      txn.expected[index].needs |= ev(EV_PERSIST_DONE);
      return;
    end
    fail($sformatf("%s: no CompCMO left to send as CompPersist", txn.describe()));
  endfunction

  function req_opcode_e combined_opcode(tb_txn txn, bit full);
    case (txn.info.cmo)
      CMO_CLEAN_SHARED: return full ? WRITE_NO_SNP_FULL_CLEAN_SH : WRITE_NO_SNP_PTL_CLEAN_SH;
      CMO_CLEAN_INVALID:
      if (txn.info.cmo_popa)
        return full ? WRITE_NO_SNP_FULL_CLEAN_INV_POPA : WRITE_NO_SNP_PTL_CLEAN_INV_POPA;
      else return full ? WRITE_NO_SNP_FULL_CLEAN_INV : WRITE_NO_SNP_PTL_CLEAN_INV;
      CMO_PERSIST_SEP:
      return full ? WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP : WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP;
      default: return full ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL;
    endcase
  endfunction

  function req_opcode_e plain_write_opcode(tb_txn txn, bit full);
    if (txn.req.opcode == WRITE_NO_SNP_DEF) return WRITE_NO_SNP_DEF;
    return full ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL;
  endfunction

  function bit combined_down(tb_txn txn);
    if (txn.info.cmo == CMO_NONE || !txn.cmo_to_memory) return 0;
    if (txn.info.cmo == CMO_PERSIST_SEP)
      return txn.regs.mode.persist_from_sn && !txn.regs.mode.pcmo_alone;
    return txn.regs.mode.down_combined;
  endfunction

  function void plan_dwt(tb_txn txn, tb_line_state state);
    tb_down_kind_e kind;
    req_opcode_e opcode;
    bit [31:0] comp_needs;
    if (state.slc == SLC_ST_CLEAN) state.slc = SLC_ST_INVALID;
    kind = combined_down(txn) ? DOWN_DWT_CMO : DOWN_DWT;
    opcode = kind == DOWN_DWT_CMO ? combined_opcode(txn, txn.info.full_line) :
        plain_write_opcode(txn, txn.info.full_line);
    void'(expect_down(txn, opcode, kind, 0));
    // The requester's data goes to the SN, so Home sees none
    txn.events[EV_DATA] = 1;
    comp_needs = ev(EV_SNOOPS_DONE, EV_WRITE_DOWN_DONE, EV_PRED_COMP);
    void'(expect_rsp(txn, COMP, -1, RE_SN, comp_needs, ev(EV_COMP_SENT)));
    if (txn.info.cmo != CMO_NONE) begin
      if (txn.cmo_to_memory && kind == DOWN_DWT) begin
        tb_down_kind_e cmo_kind;
        cmo_cmo_kind(txn, cmo_kind);
        void'(expect_down(txn, cmo_alone_opcode(txn), cmo_kind, ev(EV_WRITE_DOWN_DONE)));
      end
      if (kind == DOWN_DWT_CMO && txn.info.cmo == CMO_PERSIST_SEP) txn.events[EV_PERSIST_DONE] = 1;
      plan_write_cmo_responses(txn);
    end
  endfunction

  // Requester data for a write without DWT has arrived: place it
  function void place_write(tb_txn txn, tb_line_state state);
    tb_line_t line;
    tb_line_t dirty_home;
    tb_line_t dirty_bytes;
    bit have_dirty_home;
    bit own_kept;
    drop_stale_maybe(state);
    own_kept = !txn.own_cancelled && !(txn.req.excl && !write_unique(txn) && !txn.exclusive_pass);

    // CMO to memory over a poisoned copy. Its CompCMO takes the poison RespErr either way.
    if (txn.cmo_to_memory && state.slc == SLC_ST_POISONED && !state.slc_maybe &&
        keep_poisoned_copy(txn, state, flow_data(txn, own_kept)))
      return;

    have_dirty_home = state.slc == SLC_ST_DIRTY;
    dirty_home = state.slc_data;
    dirty_bytes = have_dirty_home ? state.slc_data : '0;
    if (txn.snoop_any_pd) begin
      dirty_home = merge_line(home_data(state), txn.snoop_line);
      dirty_bytes = merge_line(dirty_bytes, txn.snoop_line);
      have_dirty_home = 1;
    end
    if (txn.own_cancelled) begin
      // The line keeps its value. Dirty snoop data is placed, and a CMO that reaches
      // memory writes every dirty copy down once, then goes alone.
      if (txn.cmo_to_memory) begin
        plan_cmo_after_write(txn, state, have_dirty_home, slc_valid(state
                             ) && !state.slc_maybe ? dirty_home : dirty_bytes, 1);
      end else begin
        if (txn.snoop_any_pd) keep_snoop_data_after_cancel(txn, state, dirty_home);
        txn.events[EV_CMO_DOWN_DONE] = 1;
      end
      txn.events[EV_WRITE_DOWN_DONE] = 1;
      txn.events[EV_PERSIST_DONE] |= !txn.cmo_to_memory;
      return;
    end
    if (txn.req.excl && !write_unique(txn) && !txn.exclusive_pass) begin
      // Failed exclusive store: data dropped
      txn.events[EV_WRITE_DOWN_DONE] = 1;
      txn.events[EV_CMO_DOWN_DONE] = 1;
      txn.events[EV_PERSIST_DONE] = 1;
      return;
    end
    line = merge_line(have_dirty_home ? dirty_home : home_data(state), txn.own_line);
    if (!have_dirty_home && !slc_valid(state)) begin
      // Only the written bytes go down on a miss
      line = txn.own_line;
      if (txn.snoop_any_pd) line = merge_line(txn.snoop_line, txn.own_line);
    end
    if (txn.cmo_to_memory) begin
      bit clean_maybe;
      clean_maybe = state.slc == SLC_ST_CLEAN && state.slc_maybe && !txn.snoop_any_pd;
      plan_cmo_after_write(txn, state, 1, line, 0);
      // A clean copy that may be gone is merged on a hit, and only the written bytes go
      // down on a miss
      if (clean_maybe) add_miss_alternative(txn, txn.own_line);
      return;
    end
    txn.events[EV_CMO_DOWN_DONE] = 1;
    txn.events[EV_PERSIST_DONE]  = 1;
    if (txn.write_through) begin
      // A clean SLC copy is not merged in, so the written bytes keep their enables
      tb_expect item;
      line = merge_line(dirty_bytes, txn.own_line);
      item = expect_down(txn, plain_write_opcode(txn, line_full(line)), DOWN_WRITE, ev(EV_DATA));
      item.down_line = line;
      state.slc = SLC_ST_INVALID;
      return;
    end
    // Over a poisoned copy the write and its dirty snoop data decide together
    if ((slc_valid(state) && !state.slc_maybe) || txn.allocates) begin
      state.slc = (state.slc == SLC_ST_POISONED && !line_full(flow_data(txn, 1))) ?
          SLC_ST_POISONED : SLC_ST_DIRTY;
      state.slc_maybe = 0;
      state.slc_data = merge_line(home_data(state), line);
      txn.events[EV_WRITE_DOWN_DONE] = 1;
      return;
    end
    // Data that hit the clean copy is put by a place pass, which writes it downstream if
    // the copy was evicted in between, whatever the allocation register says. Only a
    // first pass that missed allocates, so the write may go down either way.
    if (state.slc_maybe) begin
      place_on_maybe(txn, state, line, merge_line(dirty_bytes, txn.own_line), 0, DOWN_WRITE,
                     ev(EV_DATA));
      txn.events[EV_WRITE_DOWN_DONE] = 1;
      return;
    end
    begin
      tb_expect item;
      item = expect_down(txn, plain_write_opcode(txn, line_full(line)), DOWN_WRITE, ev(EV_DATA));
      item.down_line = line;
    end
  endfunction

  function void keep_snoop_data_after_cancel(tb_txn txn, tb_line_state state, tb_line_t dirty);
    // Partial snoop data merges into a poisoned copy, which stays poisoned in every word.
    // A full line ends the poisoned state as below.
    if (state.slc == SLC_ST_POISONED && !state.slc_maybe && !line_full(txn.snoop_dirty)) begin
      state.slc_data = merge_line(state.slc_data, txn.snoop_line);
      return;
    end
    if (slc_valid(state) && !state.slc_maybe) begin
      state.slc = SLC_ST_DIRTY;
      state.slc_data = dirty;
    end else if (state.slc_maybe) begin
      place_on_maybe(txn, state, dirty, txn.snoop_line, 0, DOWN_WRITE, ev(EV_SNOOPS_DONE));
    end else begin
      tb_expect item;
      item = expect_down(
          txn,
          line_full(
              txn.snoop_line
          ) ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL,
          DOWN_WRITE,
          ev(
              EV_SNOOPS_DONE)
      );
      item.down_line = txn.snoop_line;
    end
  endfunction

  // The write of the last plan_cmo_after_write as it goes on a miss, as an alternative
  // to the planned one
  function void add_miss_alternative(tb_txn txn, tb_line_t miss_line);
    tb_expect planned;
    tb_expect item;
    req_opcode_e opcode;
    planned = null;
    foreach (txn.expected[index])
    if (!txn.expected[index].done && txn.expected[index].channel == CH_SN_TXREQ &&
        txn.expected[index].down_kind inside {DOWN_WRITE, DOWN_WRITE_CMO})
      planned = txn.expected[index];
    if (planned == null) return;
    planned.group = 1000000 + next_group++;
    opcode = line_full(miss_line) ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL;
    if (planned.down_kind == DOWN_WRITE_CMO) opcode = combined_opcode(txn, line_full(miss_line));
    item = expect_down(txn, opcode, planned.down_kind, planned.needs, planned.group);
    item.down_line = miss_line;
    item.miss_path = 1;
  endfunction

  // Write with a CMO that reaches memory: merged data and dirty copies down, then the CMO
  function void plan_cmo_after_write(tb_txn txn, tb_line_state state, bit have_data, tb_line_t line,
                                     bit cancelled);
    tb_down_kind_e cmo_kind;
    // A CopyBack with nothing dirty to write sends its CMO alone
    if (!cancelled && combined_down(txn) && (have_data || txn.info.flow != FLOW_COPY_BACK)) begin
      tb_expect item;
      item = expect_down(txn, combined_opcode(txn, line_full(line)), DOWN_WRITE_CMO, ev(EV_DATA));
      item.down_line = line;
      if (txn.info.cmo == CMO_PERSIST_SEP) txn.events[EV_PERSIST_DONE] = 1;
    end else begin
      if (have_data) begin
        tb_expect item;
        item = expect_down(txn, line_full(line) ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL, DOWN_WRITE,
                           ev(EV_DATA));
        item.down_line = line;
      end else txn.events[EV_WRITE_DOWN_DONE] = 1;
      cmo_cmo_kind(txn, cmo_kind);
      void'(expect_down(txn, cmo_alone_opcode(txn), cmo_kind, ev(EV_WRITE_DOWN_DONE)));
      if (cmo_kind == DOWN_PERSIST_SEP) txn.events[EV_PERSIST_DONE] = 1;
    end
    if (slc_valid(state) && state.slc != SLC_ST_POISONED) begin
      state.slc_data = merge_line(home_data(state), line);
      state.slc = txn.info.cmo == CMO_CLEAN_INVALID ? SLC_ST_INVALID : SLC_ST_CLEAN;
    end
  endfunction

  // WRITE ZERO

  function void pass_zero(tb_txn txn, tb_line_state state);
    logic [RN_MAX-1:0] others;
    bit [31:0] comp_needs;
    others = others_present(txn, state);
    exclusive_store_clears(txn);
    if (txn.req.opcode == WRITE_UNIQUE_ZERO) begin
      send_snoop(txn, SNP_MAKE_INVALID, others, 0);
      state.presence = '0;
      state.owner_valid = 0;
    end
    txn.events[EV_DATA] = 1;

    // Device memory or EWA clear: the copy goes and the zero line always goes down
    txn.write_through = txn.req.mem_attr.device || !txn.req.mem_attr.early_write_ack;
    if (txn.write_through) begin
      void'(expect_down(txn, WRITE_NO_SNP_ZERO, DOWN_ZERO, 0));
      state.slc = SLC_ST_INVALID;
      state.slc_maybe = 0;
    end else if ((slc_valid(
            state
        ) && !state.slc_maybe) || (txn.regs.alloc.write_zero && allocatable(
            txn
        ))) begin
      txn.alloc_if_miss = txn.regs.alloc.write_zero && allocatable(txn);
      txn.allocates = !slc_valid(state) && txn.alloc_if_miss;
      state.slc = SLC_ST_DIRTY;
      state.slc_maybe = 0;
      state.slc_data = zero_line();
      txn.events[EV_WRITE_DOWN_DONE] = 1;
    end else if (state.slc_maybe) begin
      place_on_maybe(txn, state, zero_line(), zero_line(), 0, DOWN_ZERO, 0);
      txn.events[EV_WRITE_DOWN_DONE] = 1;
    end else begin
      void'(expect_down(txn, WRITE_NO_SNP_ZERO, DOWN_ZERO, 0));
      state.slc = SLC_ST_INVALID;
    end
    comp_needs = ev(EV_SNOOPS_DONE, EV_PRED_COMP);

    // With EWA clear Comp waits for the SN's Comp, so DBIDResp goes first even when combined.
    // Otherwise it waits only for the snoops, and an SN error that came first is still
    // mapped into it, as for any response still owed.
    if (!txn.req.mem_attr.early_write_ack) comp_needs |= ev(EV_WRITE_DOWN_DONE);
    // The SN's error reaches a completion still owed when it arrives, also one that
    // does not wait for it
    if (txn.regs.mode.rsp_combined && !ordered(txn) && txn.req.mem_attr.early_write_ack)
      void'(expect_rsp(txn, COMP_DBID_RESP, -1, RE_SN, comp_needs, ev(EV_DBID_SENT, EV_COMP_SENT)));
    else begin
      if (!ordered(txn)) void'(expect_rsp(txn, DBID_RESP, -1, RE_OK, 0, ev(EV_DBID_SENT)));
      void'(expect_rsp(txn, COMP, -1, RE_SN, comp_needs | ev(EV_DBID_SENT), ev(EV_COMP_SENT)));
    end
  endfunction

  // COPYBACK

  function void pass_copy_back(tb_txn txn, tb_line_state state);
    logic [RN_MAX-1:0] others;
    logic [RN_MAX-1:0] owner_mask;
    bit comp_alone;
    bit may_choose;
    cah_policy_e policy;
    others = others_present(txn, state);
    owner_mask = '0;
    if (state.owner_valid && state.owner != txn.requester) owner_mask[state.owner] = 1'b1;
    txn.owner_at_pass = state.owner_valid && state.owner == txn.requester;
    txn.cmo_to_memory = txn.info.cmo != CMO_NONE && cmo_reaches_memory(txn);
    case (txn.info.cmo)
      CMO_CLEAN_INVALID: begin
        send_snoop(txn, SNP_CLEAN_INVALID, others, 0);
        state.presence = '0;
        state.owner_valid = 0;
      end
      CMO_CLEAN_SHARED, CMO_PERSIST_SEP: begin
        if (txn.sf_class == SF_IMPRECISE) send_snoop(txn, SNP_CLEAN_INVALID, others, 0);
        else send_snoop(txn, SNP_CLEAN_SHARED, owner_mask, 0);
      end
      default: ;
    endcase
    if (!(txn.req.opcode inside {WRITE_CLEAN_FULL, WRITE_CLEAN_FULL_CLEAN_SH,
                                 WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP}) &&
        txn.info.cmo != CMO_CLEAN_INVALID) begin
      state.presence[txn.requester] = 1'b0;
      if (state.owner_valid && state.owner == txn.requester) state.owner_valid = 0;
    end
    policy = cah_policy_e'(txn.regs.mode.cah_policy == 2'd3 ? CAH_ALWAYS_DATA :
                           txn.regs.mode.cah_policy);
    comp_alone = 0;
    may_choose = 0;
    if (txn.req.opcode == WRITE_EVICT_OR_EVICT || txn.req.cah) begin
      case (policy)
        CAH_ALWAYS_COMP: comp_alone = 1;
        CAH_COMP_IF_HELD: begin
          comp_alone = slc_valid(state) && state.slc != SLC_ST_POISONED;
          may_choose = state.slc_maybe;
        end
        default: ;
      endcase
    end
    if (may_choose) begin
      void'(expect_rsp(txn, COMP, RESP_I, RE_OK, 0, ev(EV_COMP_SENT, EV_DATA), 2000 + txn.serial));
      void'(expect_rsp(
          txn, COMP_DBID_RESP, -1, RE_OK, 0, ev(EV_COMP_SENT, EV_DBID_SENT), 2000 + txn.serial
      ));
    end else if (comp_alone) begin
      void'(expect_rsp(txn, COMP, -1, RE_OK, 0, ev(EV_COMP_SENT)));
      txn.events[EV_DATA] = 1;
      txn.copy_back_resp  = RESP_I;
    end else begin
      void'(expect_rsp(txn, COMP_DBID_RESP, -1, RE_OK, 0, ev(EV_COMP_SENT, EV_DBID_SENT)));
    end

    // The way is taken at the pass, and data with Resp I undoes it. Reported to the
    // covers only, because place_copy_back fills the line by the Resp.
    txn.copy_back_allocates = !comp_alone && !may_choose && !slc_valid(state) &&
        txn.owner_at_pass && txn.info.full_line && !txn.cmo_to_memory &&
        txn.regs.alloc.copy_back && allocatable(txn);
    if (txn.info.cmo != CMO_NONE) plan_write_cmo_responses(txn);
  endfunction

  // CopyBack data in: kept or dropped by its Resp
  function void place_copy_back(tb_txn txn, tb_line_state state, int resp);
    bit dirty;
    bit clean;
    drop_stale_maybe(state);
    if (txn.copy_back_allocates && coverage != null) coverage.sample_copy_back_fill(resp);
    dirty = resp == RESP_UD_PD;
    clean = resp inside {RESP_UC, RESP_SC};
    if (!(resp inside {RESP_I, RESP_SC, RESP_UC, RESP_UD_PD})) dirty = 0;
    if (txn.cmo_to_memory) begin
      copy_back_cmo_when_ready(txn, state);
      return;
    end
    txn.events[EV_CMO_DOWN_DONE] = 1;
    txn.events[EV_PERSIST_DONE]  = 1;
    if (dirty && txn.req.tag_op != TAG_OP_INVALID) begin
      // Tagged data is written through. A dirty or poisoned copy is merged under it, a
      // clean one is not, and the copy is invalidated.
      tb_expect item;
      tb_line_t line;
      line = txn.own_line;
      if (state.slc inside {SLC_ST_DIRTY, SLC_ST_POISONED} && !state.slc_maybe &&
          !state.park_unsure)
        line = merge_line(home_data(state), txn.own_line);
      item = expect_down(txn, line_full(line) ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL, DOWN_WRITE,
                         ev(EV_DATA));
      item.down_line = line;
      state.slc = SLC_ST_INVALID;
      state.slc_maybe = 0;
      return;
    end
    if (dirty) begin
      if (slc_valid(state) && !state.slc_maybe) begin
        state.slc = (state.slc == SLC_ST_POISONED && !line_full(txn.own_line)) ? SLC_ST_POISONED :
            SLC_ST_DIRTY;
        state.slc_data = merge_line(home_data(state), txn.own_line);
      end else if (state.slc_maybe) begin
        // As for a write, a place pass that misses writes the data downstream
        place_on_maybe(txn, state, merge_line(home_data(state), txn.own_line), txn.own_line, 0,
                       DOWN_WRITE, ev(EV_DATA));
      end else if (txn.owner_at_pass && line_full(
              txn.own_line
          ) && txn.regs.alloc.copy_back && allocatable(
              txn
          )) begin
        state.slc = SLC_ST_DIRTY;
        state.slc_maybe = 0;
        state.slc_data = txn.own_line;
      end else begin
        tb_expect item;
        item = expect_down(
            txn,
            line_full(
                txn.own_line
            ) ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL,
            DOWN_WRITE,
            ev(
                EV_DATA)
        );
        item.down_line = txn.own_line;
        return;
      end
    end else if (clean && txn.owner_at_pass && !slc_valid(
            state
        ) && txn.regs.alloc.copy_back && allocatable(
            txn
        )) begin
      state.slc = SLC_ST_CLEAN;
      state.slc_data = txn.own_line;
    end
    txn.events[EV_WRITE_DOWN_DONE] = 1;
  endfunction

  // A CopyBack whose CMO reaches memory sends its dirty data, merged over any dirty
  // snoop data and SLC copy, once both the data and the snoop responses are in. After
  // Comp alone there is no data, and the CMO may go alone.
  function void copy_back_cmo_when_ready(tb_txn txn, tb_line_state state);
    tb_line_t line;
    bit dirty;
    bit have_dirty;
    if (txn.placed || !txn.passed || !txn.has(EV_DATA) || !txn.has(EV_SNOOPS_DONE)) return;
    txn.placed = 1;
    dirty = txn.copy_back_resp == RESP_UD_PD && txn.has(EV_DBID_SENT);

    // A poisoned copy, as for a write with a CMO
    if (state.slc == SLC_ST_POISONED && !state.slc_maybe &&
        keep_poisoned_copy(txn, state, flow_data(txn, dirty)))
      return;
    have_dirty = dirty || state.slc == SLC_ST_DIRTY || txn.snoop_any_pd;
    line = home_data(state);
    if (txn.snoop_any_pd) line = merge_line(line, txn.snoop_line);
    if (dirty) line = merge_line(line, txn.own_line);
    plan_cmo_after_write(txn, state, have_dirty, line, 0);
  endfunction

  // PROGRESS

  // Applies what a new event makes known and retires a finished transaction
  function void progress(tb_txn txn);
    bit all_done;
    if (!txn.passed || txn.finished) return;
    // Snoop responses still owed may carry data the flow has yet to plan for
    if (txn.snoop_pending != '0) return;
    all_done = 1;
    foreach (txn.expected[index])
    if (!txn.expected[index].done && !txn.expected[index].optional) all_done = 0;
    if (!all_done) return;
    if (expects_comp_ack(txn) && !txn.has(EV_COMP_ACK)) return;
    if (txn.info.flow inside {FLOW_IMMEDIATE, FLOW_COPY_BACK} && !txn.has(EV_DATA)) return;
    // With DMT the entry also waits for the SN's CompData notice
    foreach (txn.downs[index])
    if (txn.downs[index].kind == DOWN_READ_DMT && !txn.has(EV_READ_DONE)) return;
    // The entry owns its data until the write succeeds or the line is parked
    foreach (txn.downs[index])
    if (txn.downs[index].kind inside {DOWN_WRITE, DOWN_WRITE_CMO} && !txn.downs[index].settled)
      return;
    finish(txn);
  endfunction

  function bit expects_comp_ack(tb_txn txn);
    if (txn.info.flow == FLOW_ILLEGAL) return 0;
    if (txn.info.flow == FLOW_COPY_BACK && txn.copy_back_resp == RESP_I && txn.has(
            EV_COMP_SENT
        ) && !txn.has(
            EV_DBID_SENT
        ))
      return 1;
    return txn.req.exp_comp_ack;
  endfunction

  function void finish(tb_txn txn);
    tb_line_state state;
    txn.finished = 1;
    if (txn.sample_at_finish && coverage != null) coverage.sample_pass(txn, line_state(txn.line));
    // The SN's direct CompData may reach the requester after the notice releases the entry
    if (txn.completions > 1 || (txn.completions == 0 && !direct_read(txn)))
      fail($sformatf("%s: released after %0d completions", txn.describe(), txn.completions));
    by_requester.delete(requester_key(txn.req.src_id, txn.req.txn_id));
    if (txn.dbid >= 0 && by_dbid.exists(txn.dbid) && by_dbid[txn.dbid] == txn)
      by_dbid.delete(txn.dbid);
    foreach (live[index])
    if (live[index] == txn) begin
      live.delete(index);
      break;
    end
    foreach (stream_tail[src]) if (stream_tail[src] == txn) stream_tail.delete(src);
    foreach (live[index]) if (live[index].stream_pred == txn) live[index].stream_pred = null;
    if (txn.info.flow == FLOW_ILLEGAL) return;
    state = line_state(txn.line);
    // This transaction's messages show that it passed, and an earlier entry of the line
    // would have held it until its own write was sent, so older late writes are void
    state.late.delete();
    state.late_owner.delete();
    foreach (txn.expected[index])
    if (!txn.expected[index].done && txn.expected[index].miss_path) begin
      state.late.push_back(txn.expected[index]);
      state.late_owner.push_back(txn);
    end
    refresh_slc_set(txn.line);
    if (state.queue.size() > 0 && state.queue[0] == txn) void'(state.queue.pop_front());
    try_pass(txn.line);
  endfunction

  // HOME OUTPUTS

  function logic [1:0] expected_resp_err(tb_txn txn, tb_expect item, tb_line_t data);
    logic [1:0] value;
    case (item.rerr)
      RE_NDERR:  return RESP_ERR_NDERR;
      RE_EXOKAY: return RESP_ERR_EXOKAY;
      RE_OK:     return RESP_ERR_OK;
      RE_SN:     return txn.sn_err;
      RE_DATA: begin
        value = txn.sn_err;
        if (data.poison != '0) value = worse_resp_err(value, mapped(ERR_POISON));
        if (txn.exokay && value == RESP_ERR_OK) value = RESP_ERR_EXOKAY;
        return value;
      end
      RE_CMO: begin
        value = txn.sn_err;
        if (txn.slc_poisoned_at_pass) value = worse_resp_err(value, mapped(ERR_POISON));
        return value;
      end
      RE_TIMEOUT: return mapped(ERR_SN_TIMEOUT);
      default:   return RESP_ERR_OK;
    endcase
  endfunction

  function tb_expect find_expect(tb_txn txn, tb_channel_e channel, int opcode, output string why);
    tb_expect early;
    early = null;
    why   = "";
    foreach (txn.expected[index]) begin
      tb_expect item;
      item = txn.expected[index];
      if (item.done || item.channel != channel || item.opcode != opcode) continue;
      if ((txn.events & item.needs) != item.needs) begin
        early = item;
        continue;
      end
      return item;
    end
    if (early != null)
      why = $sformatf("%s early, waiting for events %b", early.name, early.needs & ~txn.events);
    return null;
  endfunction

  // An item of the same group that differs only in where the SN returns the data
  function tb_expect find_alternative(tb_txn txn, tb_expect item, bit direct);
    foreach (txn.expected[index]) begin
      tb_expect other;
      other = txn.expected[index];
      if (other != item && !other.done && other.group == item.group &&
          other.channel == item.channel && other.opcode == item.opcode &&
          other.direct_return == direct && (txn.events & other.needs) == other.needs)
        return other;
    end
    return item;
  endfunction

  function void retire(tb_txn txn, tb_expect item);
    item.done = 1;
    if (item.group >= 0)
      foreach (txn.expected[index])
      if (txn.expected[index].group == item.group && txn.expected[index] != item)
        txn.expected[index].done = 1;
    txn.events |= item.sets;
    pass_check();
  endfunction

  function void bind_dbid(tb_txn txn, int dbid);
    if (txn.dbid == dbid) return;
    if (txn.dbid >= 0) begin
      fail($sformatf("%s: DBID %0d, earlier messages used %0d", txn.describe(), dbid, txn.dbid));
      return;
    end
    if (dbid >= cfg.tracker_depth)
      fail($sformatf("%s: DBID %0d beyond the tracker", txn.describe(), dbid));
    if (by_dbid.exists(dbid) && !by_dbid[dbid].finished)
      fail($sformatf("%s: DBID %0d still held by %s", txn.describe(), dbid, by_dbid[dbid].describe()
           ));
    txn.dbid = dbid;
    by_dbid[dbid] = txn;
  endfunction

  // A response on TXRSP. Returns 1 when the model expected it.
  function bit observe_txrsp(rsp_flit_t flit);
    tb_txn txn;
    tb_expect item;
    string why;
    if (flit.src_id != cfg.hn_node_id) fail($sformatf("TXRSP SrcID %0d", flit.src_id));
    if (flit.opcode == PCRD_GRANT) return observe_grant(flit);
    if (flit.opcode == RETRY_ACK) return observe_retry(flit);
    txn = resolve_by_requester(flit.tgt_id, flit.txn_id,
                               !(flit.opcode inside {DBID_RESP_ORD, READ_RECEIPT}));
    if (txn == null) begin
      fail($sformatf(
           "TXRSP %s to RN%0d txn %0d matches no request",
           flit.opcode.name(),
           flit.tgt_id,
           flit.txn_id
           ));
      return 0;
    end
    if (!txn.passed) begin
      // Only allocation-time responses come before the pass
      if (!(flit.opcode inside {DBID_RESP_ORD, READ_RECEIPT})) begin
        fail($sformatf(
             "%s: %s before the line's earlier transactions finished",
             txn.describe(),
             flit.opcode.name()
             ));
        return 0;
      end
    end
    item = find_expect(txn, CH_TXRSP, flit.opcode, why);
    if (item == null) begin
      fail($sformatf(
           "%s: unexpected %s%s%s", txn.describe(), flit.opcode.name(), why != "" ? ", " : "", why
           ));
      return 0;
    end
    if (item.resp >= 0 && flit.resp != item.resp[2:0])
      fail($sformatf(
           "%s: %s Resp %s, expected %s",
           txn.describe(),
           flit.opcode.name(),
           resp_name(
               flit.resp
           ),
           resp_name(
               item.resp[2:0]
           )
           ));
    if (flit.resp_err != expected_resp_err(txn, item, '0))
      fail($sformatf(
           "%s: %s RespErr %0d, expected %0d",
           txn.describe(),
           flit.opcode.name(),
           flit.resp_err,
           expected_resp_err(
               txn, item, '0
           )
           ));
    if (flit.qos != txn.req.qos)
      fail($sformatf("%s: %s QoS %0d", txn.describe(), flit.opcode.name(), flit.qos));
    if (flit.opcode == TAG_MATCH && flit.tag_op != TAG_OP_MATCH)
      fail($sformatf("%s: TagMatch TagOp %0d", txn.describe(), flit.tag_op));
    if (flit.opcode inside {DBID_RESP, DBID_RESP_ORD, COMP_DBID_RESP, COMP} &&
        txn.info.flow != FLOW_ILLEGAL)
      bind_dbid(txn, flit.dbid);
    else if (flit.dbid != 0 && !(flit.opcode inside {COMP_CMO, PERSIST, COMP_PERSIST}))
      fail($sformatf("%s: %s DBID %0d, expected zero", txn.describe(), flit.opcode.name(), flit.dbid
           ));
    if (flit.opcode inside {COMP, COMP_DBID_RESP} ||
        (flit.opcode == COMP_PERSIST && txn.info.flow == FLOW_DATALESS))
      count_completion(txn, flit.opcode.name());
    retire(txn, item);
    after_home_message(txn, flit.opcode);
    progress(txn);
    return 1;
  endfunction

  function bit direct_read(tb_txn txn);
    foreach (txn.downs[index]) if (txn.downs[index].kind == DOWN_READ_DMT) return 1;
    return 0;
  endfunction

  // Exactly one Comp, CompDBIDResp or CompData per accepted request
  function void count_completion(tb_txn txn, string what);
    txn.completions++;
    if (txn.completions > 1)
      fail($sformatf("%s: %s is completion number %0d", txn.describe(), what, txn.completions));
    else pass_check();
  endfunction

  function void after_home_message(tb_txn txn, int opcode);
    // After Comp alone a CopyBack's CompCMO also waits for the CompAck
    if (txn.info.flow == FLOW_COPY_BACK && opcode == COMP && txn.info.cmo != CMO_NONE) begin
      foreach (txn.expected[index])
      if (!txn.expected[index].done && txn.expected[index].opcode inside {COMP_CMO, COMP_PERSIST})
        txn.expected[index].needs |= ev(EV_COMP_ACK);
      if (txn.cmo_to_memory) copy_back_cmo_when_ready(txn, line_state(txn.line));
    end
    if (opcode inside {COMP, COMP_DBID_RESP}) begin
      foreach (live[index])
      if (live[index].stream_pred == txn) set_event(live[index], EV_PRED_COMP);
      // A cancelled write answered with Comp owes no more data
    end
  endfunction

  // CompData beats on TXDAT, joined
  function bit observe_txdat(tb_data_msg_t message);
    tb_txn txn;
    tb_expect item;
    string why;
    tb_line_t expected_line;
    txn = resolve_by_requester(message.header.tgt_id, message.header.txn_id);
    if (txn == null) begin
      fail($sformatf(
           "TXDAT to RN%0d txn %0d matches no request", message.header.tgt_id, message.header.txn_id
           ));
      return 0;
    end
    if (message.header.opcode != COMP_DATA) begin
      fail($sformatf("%s: TXDAT opcode %s", txn.describe(), message.header.opcode.name()));
      return 0;
    end
    item = find_expect(txn, CH_TXDAT, COMP_DATA, why);
    if (item == null) begin
      fail($sformatf("%s: unexpected CompData%s%s", txn.describe(), why != "" ? ", " : "", why));
      return 0;
    end
    count_completion(txn, "CompData");
    expected_line = txn.read_line;
    expected_line.valid = '1;
    if (!lines_match(expected_line, message.line, why))
      fail($sformatf("%s: CompData %s", txn.describe(), why));
    if (message.line.valid != '1)
      fail($sformatf("%s: CompData byte enables not all set", txn.describe()));
    if (item.resp >= 0 && message.header.resp != item.resp[2:0])
      fail($sformatf(
           "%s: CompData Resp %s, expected %s",
           txn.describe(),
           resp_name(
               message.header.resp
           ),
           resp_name(
               item.resp[2:0]
           )
           ));
    if (message.header.resp_err != expected_resp_err(txn, item, expected_line))
      fail($sformatf(
           "%s: CompData RespErr %0d, expected %0d",
           txn.describe(),
           message.header.resp_err,
           expected_resp_err(
               txn, item, expected_line
           )
           ));
    if (message.header.home_nid != cfg.hn_node_id)
      fail($sformatf("%s: CompData HomeNID %0d", txn.describe(), message.header.home_nid));
    if (message.tags != '0)
      fail($sformatf("%s: CompData carries tags, TagOp %0d and %0d, tags %h and %h, updates %b and %b",
                     txn.describe(), message.tags[0].tag_op, message.tags[1].tag_op,
                     message.tags[0].tag, message.tags[1].tag, message.tags[0].tag_update,
                     message.tags[1].tag_update));
    bind_dbid(txn, message.header.dbid);
    retire(txn, item);
    // Home's own CompData shows that an unsure twice-failed line was parked
    if (line_state(txn.line).slc == SLC_ST_POISONED && line_state(txn.line).park_unsure)
      park_resolved(line_state(txn.line), 1);
    progress(txn);
    return 1;
  endfunction

  function bit observe_txsnp(snp_flit_t flit);
    tb_txn txn;
    tb_expect item;
    string why;
    if (!flit.do_not_go_to_sd) fail($sformatf("snoop %s without DoNotGoToSD", flit.opcode.name()));
    if (flit.txn_id >= 64) return observe_back_invalidation(flit);
    txn = by_dbid.exists(flit.txn_id) ? by_dbid[flit.txn_id] : null;
    if (txn != null && txn.line != flit.line_addr) txn = null;
    // An ordered write has its DBID from allocation, and its snoop shows its pass
    if (txn != null && !txn.passed) try_pass(txn.line, 1);
    if (txn == null) begin
      try_pass(flit.line_addr, 1);
      txn = active_on_line(flit.line_addr);
    end
    if (txn == null) txn = resolve_by_line(flit.line_addr, CH_TXSNP, flit.opcode);
    if (txn == null) begin
      fail($sformatf("snoop %s line %h matches no transaction", flit.opcode.name(), flit.line_addr
           ));
      return 0;
    end
    item = find_expect(txn, CH_TXSNP, flit.opcode, why);
    if (item == null) begin
      fail($sformatf(
           "%s: unexpected %s%s%s", txn.describe(), flit.opcode.name(), why != "" ? ", " : "", why
           ));
      return 0;
    end
    if (flit.tgt_mask != item.target_mask)
      fail($sformatf(
           "%s: %s to %h, expected %h",
           txn.describe(),
           flit.opcode.name(),
           flit.tgt_mask,
           item.target_mask
           ));
    if (flit.ret_to_src != item.ret_to_src)
      fail($sformatf("%s: %s RetToSrc %0d", txn.describe(), flit.opcode.name(), flit.ret_to_src));
    if (flit.ns != txn.req.ns || flit.qos != txn.req.qos)
      fail($sformatf("%s: %s NS or QoS differ from the request", txn.describe(), flit.opcode.name()
           ));
    bind_dbid(txn, flit.txn_id);
    retire(txn, item);
    return 1;
  endfunction

  function tb_txn active_on_line(line_addr_t line);
    if (!lines.exists(line)) return null;
    if (lines[line].queue.size() == 0 || !lines[line].queue[0].passed) return null;
    return lines[line].queue[0];
  endfunction

  // SF victim: SnpCleanInvalid to every RN present, on a line with no pass running
  function bit observe_back_invalidation(snp_flit_t flit);
    tb_line_state state;
    if (flit.txn_id > 71) begin
      fail($sformatf("snoop TxnID %0d", flit.txn_id));
      return 0;
    end
    state = line_state(flit.line_addr);
    if (flit.opcode != SNP_CLEAN_INVALID) fail("back-invalidation is not SnpCleanInvalid");
    if (flit.tgt_mask != state.presence)
      fail($sformatf(
           "back-invalidation of %h to %h, SF holds %h",
           flit.line_addr,
           flit.tgt_mask,
           state.presence
           ));
    if (flit.qos != 0) fail("back-invalidation QoS not zero");
    sf_full_set[sf_set_of(flit.line_addr)] = 1;
    state.presence = '0;
    state.owner_valid = 0;
    state.in_victim = 1;
    begin
      tb_victim_snoop victim;
      victim = new();
      victim.line = flit.line_addr;
      victim.pending = flit.tgt_mask;
      if (victim_snoops.exists(flit.txn_id))
        fail($sformatf("back-invalidation ID %0d reused while live", flit.txn_id));
      victim_snoops[flit.txn_id] = victim;
    end
    pass_check();
    return 1;
  endfunction

  // REQUESTER MESSAGES AT HOME

  // Write data, WriteDataCancel, CopyBack data or snoop data on RXDAT
  function void observe_rxdat(tb_data_msg_t message);
    tb_txn txn;
    tb_line_state state;
    case (message.header.opcode)
      SNP_RESP_DATA, SNP_RESP_DATA_PTL: begin
        observe_snoop_response(message.header.src_id, message.header.txn_id, message.header.resp, 1,
                               message.header.opcode == SNP_RESP_DATA_PTL, message.line);
        return;
      end
      default: ;
    endcase
    txn = by_dbid.exists(message.header.txn_id) ? by_dbid[message.header.txn_id] : null;
    if (txn == null || txn.requester != message.header.src_id) return;  // Home logs it
    state = line_state(txn.line);
    if (message.header.opcode == NCB_WR_DATA_COMP_ACK) txn.events[EV_COMP_ACK] = 1;
    if (message.header.opcode == WRITE_DATA_CANCEL || message.beats_disagree) begin
      txn.own_cancelled = 1;
      txn.events[EV_CANCELLED] = 1;
      txn.events[EV_DATA] = 1;
      release_cancelled_responses(txn);
      place_when_ready(txn);
      progress(txn);
      return;
    end
    // The scoreboard has already poisoned the words of beats with bad parity or RespErr
    txn.own_line = message.line;
    txn.own_tags = message.tags;
    if (txn.info.flow == FLOW_COPY_BACK) begin
      txn.copy_back_resp  = message.header.resp;
      txn.events[EV_DATA] = 1;
      place_copy_back(txn, state, message.header.resp);
    end else begin
      txn.events[EV_DATA] = 1;
      place_when_ready(txn);
    end
    refresh_slc_set(txn.line);
    progress(txn);
  endfunction

  // Comp goes at once, without the snoop responses or a stream predecessor.
  // CompCMO drops only the downstream write and still waits for the snoops.
  function void release_cancelled_responses(tb_txn txn);
    foreach (txn.expected[index])
    if (txn.expected[index].channel == CH_TXRSP) begin
      if (txn.expected[index].opcode == COMP) begin
        txn.expected[index].needs &= ~ev(EV_WRITE_DOWN_DONE, EV_SNOOPS_DONE, EV_PRED_COMP);
        // The write did not happen, so a cancelled exclusive store gets OK
        if (!txn.expected[index].done && txn.expected[index].rerr == RE_EXOKAY)
          txn.expected[index].rerr = RE_OK;
      end
      else if (txn.expected[index].opcode == COMP_CMO)
        txn.expected[index].needs &= ~ev(EV_WRITE_DOWN_DONE);
    end
  endfunction

  // Dirty snoop data goes under the requester's bytes, so a write is placed only
  // once both its data and its last snoop response are in
  function void place_when_ready(tb_txn txn);
    if (txn.placed || txn.dwt || !txn.passed || !txn.has(EV_DATA) || !txn.has(EV_SNOOPS_DONE))
      return;
    txn.placed = 1;
    place_write(txn, line_state(txn.line));
    refresh_slc_set(txn.line);
  endfunction

  function void observe_rxrsp(rsp_flit_t flit);
    tb_txn txn;
    case (flit.opcode)
      SNP_RESP: observe_snoop_response(flit.src_id, flit.txn_id, flit.resp, 0, 0, '0);
      COMP_ACK: begin
        if (flit.txn_id >= 64) begin
          if (by_sn_txn.exists(flit.txn_id) && by_sn_txn[flit.txn_id].owner != null &&
              by_sn_txn[flit.txn_id].owner.requester == flit.src_id)
            set_event(by_sn_txn[flit.txn_id].owner, EV_COMP_ACK);
          return;
        end
        txn = by_dbid.exists(flit.txn_id) ? by_dbid[flit.txn_id] : null;
        if (txn != null && txn.requester == flit.src_id) set_event(txn, EV_COMP_ACK);
      end
      default:  ;
    endcase
  endfunction

  function void observe_snoop_response(int rn, int snoop_id, logic [2:0] resp, bit with_data,
                                       bit partial, tb_line_t data);
    tb_txn txn;
    tb_line_state state;
    if (snoop_id >= 64) begin
      observe_victim_snoop_data(rn, snoop_id, with_data, resp, partial, data);
      return;
    end
    txn = by_dbid.exists(snoop_id) ? by_dbid[snoop_id] : null;
    if (txn == null || !txn.snoop_pending[rn]) return;  // Home logs it
    txn.snoop_pending[rn] = 1'b0;
    if (coverage != null) coverage.sample_snoop(txn.snoop_opcode, resp, with_data, partial);

    // Home logs a response the snoop does not allow, still counts it, and keeps only
    // dirty data from it
    if (!snoop_response_allowed(txn.snoop_opcode, txn.snoop_ret_to_src, resp, with_data, partial))
    begin
      txn.snoop_not_allowed++;
      if (!(resp[2] || partial)) with_data = 0;
    end
    if (with_data) begin
      if (resp[2] || partial) begin
        txn.snoop_any_pd = 1;
        txn.snoop_line   = merge_line(txn.snoop_line, data);
        txn.snoop_dirty  = merge_line(txn.snoop_dirty, data);
      end
      if (!txn.snoop_has_data || resp[2]) begin
        txn.snoop_line = merge_line(txn.snoop_line, data);
        txn.snoop_has_data = 1;
      end
      if (partial) txn.snoop_partial = 1;
    end
    // The snooped RN keeps what its response says, and SF presence stays conservative
    if (txn.snoop_pending == '0) begin
      state = line_state(txn.line);
      txn.events[EV_SNOOPS_DONE] = 1;
      snoops_done(txn, state);
      refresh_slc_set(txn.line);
    end
    progress(txn);
  endfunction

  function void snoops_done(tb_txn txn, tb_line_state state);
    case (txn.info.flow)
      // A MakeReadUnique without a copy in an imprecise set also snoops with
      // SnpCleanInvalid, and it needs data
      FLOW_READ: if (!txn.upgrade) plan_read_data(txn, state);
      FLOW_DATALESS: begin
        if (txn.cmo_to_memory) plan_cmo_downstream(txn, state);
        else keep_snoop_data(txn, state);
      end
      FLOW_IMMEDIATE: place_when_ready(txn);
      FLOW_COPY_BACK: begin
        if (txn.cmo_to_memory) copy_back_cmo_when_ready(txn, state);
        else keep_snoop_data(txn, state);
      end
      default: ;
    endcase
  endfunction

  // A back-invalidation response. Dirty data is placed once all targets have answered:
  // over the SLC copy on a hit, downstream on a miss, never allocated.
  function void observe_victim_snoop_data(int rn, int snoop_id, bit with_data, logic [2:0] resp,
                                          bit partial, tb_line_t data);
    tb_victim_snoop victim;
    tb_line_state   state;
    if (!victim_snoops.exists(snoop_id)) return;  // Home logs it
    victim = victim_snoops[snoop_id];
    if (!victim.pending[rn]) return;
    victim.pending[rn] = 1'b0;
    if (with_data && (resp[2] || partial)) begin
      victim.dirty = 1;
      victim.data  = merge_line(victim.data, data);
    end
    if (victim.pending != '0) return;
    victim_snoops.delete(snoop_id);
    pass_check();
    state = line_state(victim.line);
    if (!victim.dirty) begin
      leave_victim_buffer(state, victim.line);
      return;
    end
    drop_stale_maybe(state);
    if (slc_valid(state) && !state.slc_maybe) begin
      // A dirty copy may already sit in the eviction queue, and then this data goes
      // downstream after it
      if (state.slc == SLC_ST_DIRTY) begin
        state.victim_hit_unsure = 1;
        state.victim_hit_old = state.slc_data;
        state.victim_hit_new = victim.data;
      end
      state.slc = (state.slc == SLC_ST_POISONED && !line_full(victim.data)) ? SLC_ST_POISONED :
          SLC_ST_DIRTY;
      state.slc_data = merge_line(home_data(state), victim.data);
      leave_victim_buffer(state, victim.line);
      return;
    end
    state.victim_write_due = 1;
    state.victim_write_optional = state.slc_maybe;
    state.victim_data = victim.data;
    // The line stays in the victim buffer until its write goes down or a waiting
    // request shows its pass, because a copy that was dropped sends the data to memory
    // and holds the request until that write's Comp
    if (state.slc_maybe) begin
      state.slc = SLC_ST_DIRTY;
      state.slc_maybe = 0;
      state.slc_data = merge_line(state.slc_data, victim.data);
    end
  endfunction

  // Requests of a line wait while it sits in the SF victim buffer. A victim whose data
  // goes downstream leaves at that write's Comp instead, through wait_sn_txn.
  function void leave_victim_buffer(tb_line_state state, line_addr_t line);
    state.in_victim = 0;
    try_pass(line);
  endfunction

  // DOWNSTREAM

  function bit observe_sn_txreq(req_flit_t flit);
    tb_txn txn;
    tb_expect item;
    bit shared_write;
    tb_down down;
    string why;
    line_addr_t line;
    line = line_of(flit.addr);
    if (flit.tgt_id != cfg.sn_node_id || flit.src_id != cfg.hn_node_id)
      fail($sformatf("SN request NodeIDs %0d to %0d", flit.src_id, flit.tgt_id));
    if (flit.txn_id < 64) fail($sformatf("SN TxnID %0d below 64", flit.txn_id));
    if (flit.allow_retry || flit.order != ORDER_NONE) fail("SN request with AllowRetry or Order");
    if (by_sn_txn.exists(
            flit.txn_id
        ) && !by_sn_txn[flit.txn_id].dead && !by_sn_txn[flit.txn_id].comp_seen)
      fail($sformatf("SN TxnID %0d reused while live", flit.txn_id));
    if (failed_writes.exists(line) && flit.opcode == reissue_opcode(failed_writes[line]))
      return observe_reissue(flit, failed_writes[line]);
    down = new();
    down.sn_txn_id = flit.txn_id;
    down.opcode = flit.opcode;
    down.line = line;
    txn = active_on_line(line);
    if (txn == null) begin
      // A request waits while its line is in the SF victim buffer, so a write there is the
      // victim's and no sign that a waiting request was accepted
      if (lines.exists(line) && lines[line].victim_write_due && observe_victim_write(flit, down))
        return 1;
      if (lines.exists(line) && lines[line].evict_maybe && observe_eviction(flit, down)) return 1;
    end
    item = null;
    shared_write = 0;
    if (txn == null && lines.exists(line)) begin
      // The miss path of the last transaction, and the next pass waits for its Comp. A
      // full line from Home may instead be a waiting CMO writing the placed copy down.
      item = take_late(lines[line], flit, txn);
      if (item != null) begin
        lines[line].wait_sn_txn = flit.txn_id;
        shared_write = request_waiting(line) && line_full(item.down_line) && !flit.do_dwt;
      end
    end
    if (item == null && txn == null) begin
      try_pass(line, 1);
      txn = active_on_line(line);
      if (txn == null) txn = resolve_by_line(line, CH_SN_TXREQ, flit.opcode);
    end
    if (item == null && txn != null) item = find_expect(txn, CH_SN_TXREQ, flit.opcode, why);
    if (item != null && txn != null && item.group >= 0 &&
        item.direct_return != (flit.return_nid != cfg.hn_node_id))
      item = find_alternative(txn, item, flit.return_nid != cfg.hn_node_id);
    if (item == null && lines.exists(line)) item = take_late(lines[line], flit, txn);
    if (item == null) begin
      // Eviction of a dirty SLC line, or a reissue
      if (observe_victim_write(flit, down)) return 1;
      show_line(line);
      fail($sformatf(
           "SN %s line %h matches no transaction%s%s",
           flit.opcode.name(),
           line,
           why != "" ? ", " : "",
           why
           ));
      return 0;
    end
    down.kind = item.down_kind;
    down.owner = txn;
    down.data = item.down_line;
    by_sn_txn[flit.txn_id] = down;
    txn.downs.push_back(down);
    if (flit.do_dwt != item.do_dwt)
      fail($sformatf("%s: SN %s DoDWT %0d", txn.describe(), flit.opcode.name(), flit.do_dwt));
    if (item.direct_return) begin
      if (flit.return_nid != txn.requester || flit.return_txn_id != txn.req.txn_id)
        fail($sformatf(
             "%s: SN %s ReturnNID %0d ReturnTxnID %0d",
             txn.describe(),
             flit.opcode.name(),
             flit.return_nid,
             flit.return_txn_id
             ));
    end else if (flit.return_nid != cfg.hn_node_id || flit.return_txn_id != flit.txn_id) begin
      fail($sformatf(
           "%s: SN %s ReturnNID %0d ReturnTxnID %0d",
           txn.describe(),
           flit.opcode.name(),
           flit.return_nid,
           flit.return_txn_id
           ));
    end
    if (flit.addr != txn.req.addr || flit.ns != txn.req.ns)
      fail($sformatf("%s: SN %s address %h", txn.describe(), flit.opcode.name(), flit.addr));
    // The requester's TagOp goes on the write that carries its data, and on a direct write
    down.tag_op = ((txn.info.flow == FLOW_IMMEDIATE && !txn.own_cancelled) ||
                   (txn.info.flow == FLOW_COPY_BACK && txn.copy_back_resp == RESP_UD_PD)) &&
        item.down_kind inside {DOWN_WRITE, DOWN_WRITE_CMO, DOWN_DWT, DOWN_DWT_CMO} ?
        txn.req.tag_op : TAG_OP_INVALID;
    if (flit.tag_op != down.tag_op)
      fail($sformatf("%s: SN %s TagOp %0d, expected %0d", txn.describe(), flit.opcode.name(),
                     flit.tag_op, down.tag_op));
    retire(txn, item);
    if (item.miss_path) miss_path_taken(txn, item, line_state(line));
    if (shared_write) begin
      tb_line_state state;
      state = line_state(line);
      state.slc = SLC_ST_CLEAN;
      state.slc_maybe = 1;
      state.slc_data = item.down_line;
    end
    touched.push_back(line);
    progress(txn);
    return 1;
  endfunction

  // One line of model state, for +watch_line=LINE and failure reports
  function string line_summary(line_addr_t line);
    tb_line_state state;
    string queue;
    if (!lines.exists(line)) return $sformatf("line %h: not seen", line);
    state = lines[line];
    queue = "";
    foreach (state.queue[index]) begin
      queue = {queue, " [", state.queue[index].describe()};
      if (state.queue[index].passed) queue = {queue, " passed"};
      queue = {queue, "]"};
    end
    return $sformatf(
        "line %h: SLC %s maybe %0d evict_maybe %0d presence %h owner %0d/%0d in_victim %0d victim_write_due %0d/%0d wait_sn_txn %0d late %0d queue%s",
        line, state.slc.name(), state.slc_maybe, state.evict_maybe, state.presence,
        state.owner_valid, state.owner, state.in_victim, state.victim_write_due,
        state.victim_write_optional, state.wait_sn_txn, state.late.size(), queue);
  endfunction

  // Model state of a line and its SLC set, printed after a failure on the line
  function void show_line(line_addr_t line);
    tb_line_state state;
    line_addr_t members[$];
    if (quiet || !lines.exists(line)) return;
    state = lines[line];
    $display("  %s", line_summary(line));
    foreach (state.queue[index]) begin
      tb_txn txn;
      txn = state.queue[index];
      $display("  queue %0d: %s passed %0d finished %0d SF %s SLC at pass %s maybe %0d, allocates %0d/%0d, events %b",
               index, txn.describe(), txn.passed, txn.finished, txn.sf_class.name(),
               txn.slc_at_pass.name(), txn.slc_maybe_at_pass, txn.allocates, txn.alloc_if_miss,
               txn.events);
      foreach (txn.expected[item])
      $display("    %s done %0d optional %0d needs %b group %0d", txn.expected[item].name,
               txn.expected[item].done, txn.expected[item].optional, txn.expected[item].needs,
               txn.expected[item].group);
    end
    foreach (unresolved[index])
    if (unresolved[index].line == line)
      $display("  unresolved: %s retry_expected %0d", unresolved[index].describe(),
               unresolved[index].retry_expected);
    members = slc_members[slc_set_of(line)];
    foreach (members[index])
    if (slc_valid(lines[members[index]]) || way_taken(lines[members[index]]))
      $display("  SLC set member %h: %s maybe %0d evict_maybe %0d taken %0d", members[index],
               lines[members[index]].slc.name(), lines[members[index]].slc_maybe,
               lines[members[index]].evict_maybe, way_taken(lines[members[index]]));
  endfunction

  // A request of the line has arrived and not yet passed
  function bit request_waiting(line_addr_t line);
    if (lines[line].queue.size() > 0) return 1;
    foreach (unresolved[index])
    if (unresolved[index].line == line && !unresolved[index].retry_expected) return 1;
    return 0;
  endfunction

  // A late miss-path write that the request can be, which voids the rest
  function tb_expect take_late(tb_line_state state, req_flit_t flit, inout tb_txn owner);
    tb_expect item;
    item = null;
    foreach (state.late[index])
    if (state.late[index].opcode == flit.opcode && state.late[index].do_dwt == flit.do_dwt &&
        state.late[index].direct_return == (flit.return_nid != cfg.hn_node_id)) begin
      item  = state.late[index];
      owner = state.late_owner[index];
      break;
    end
    if (item == null) return null;
    state.late.delete();
    state.late_owner.delete();
    return item;
  endfunction

  // A reissue goes as WriteNoSnpFull when the line is whole, except that a WriteNoSnpDef
  // whose data never went out goes as WriteNoSnpPtl
  function req_opcode_e reissue_opcode(tb_down failed);
    if (failed.opcode == WRITE_NO_SNP_DEF && !failed.data_sent) return WRITE_NO_SNP_PTL;
    return line_full(failed.data) ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL;
  endfunction

  // The write alone, with Home's return IDs and TagOp Invalid, so the requester gets no
  // second Persist or TagMatch
  function bit observe_reissue(req_flit_t flit, tb_down failed);
    tb_down down;
    tb_txn  txn;
    string  what;
    txn = failed.owner;
    failed_writes.delete(failed.line);
    failed.settled = 1;
    if (lines.exists(failed.line) && lines[failed.line].wait_sn_txn == failed.sn_txn_id)
      lines[failed.line].wait_sn_txn = flit.txn_id;
    down = new();
    down.kind = failed.kind == DOWN_VICTIM ? DOWN_VICTIM : DOWN_WRITE;
    down.sn_txn_id = flit.txn_id;
    down.opcode = flit.opcode;
    down.line = failed.line;
    down.data = failed.data;
    down.failures = failed.failures;
    down.owner = txn;
    by_sn_txn[flit.txn_id] = down;
    if (txn != null) txn.downs.push_back(down);
    what = txn == null ? $sformatf("victim line %h", failed.line) : txn.describe();
    if (flit.do_dwt || flit.tag_op != TAG_OP_INVALID)
      fail($sformatf("%s: reissued %s DoDWT %0d TagOp %0d", what, flit.opcode.name(), flit.do_dwt,
                     flit.tag_op));
    if (flit.return_nid != cfg.hn_node_id || flit.return_txn_id != flit.txn_id)
      fail($sformatf("%s: reissued %s ReturnNID %0d ReturnTxnID %0d", what, flit.opcode.name(),
                     flit.return_nid, flit.return_txn_id));
    if (txn == null ? flit.qos != 0 || !flit.mem_attr.cacheable :
        flit.addr != txn.req.addr || flit.ns != txn.req.ns)
      fail($sformatf("%s: reissued %s address %h QoS %0d", what, flit.opcode.name(), flit.addr,
                     flit.qos));
    touched.push_back(failed.line);
    pass_check();
    return 1;
  endfunction

  // Eviction of a dirty line with no pass seen yet. A waiting CMO may have passed and be
  // writing the same data down, after which the slice keeps a clean copy, so the line is
  // left as a clean copy that may be gone. Either way the next pass comes after the Comp,
  // also for a request that arrives after the write went out.
  function bit observe_eviction(req_flit_t flit, tb_down down);
    tb_line_state state;
    tb_line_t data;
    state = lines[down.line];
    if (state.slc != SLC_ST_DIRTY || flit.opcode != WRITE_NO_SNP_FULL || flit.do_dwt ||
        flit.return_nid != cfg.hn_node_id)
      return 0;
    data = state.slc_data;
    if (!observe_victim_write(flit, down)) return 0;
    state.evict_maybe = 0;
    state.slc = SLC_ST_CLEAN;
    state.slc_maybe = 1;
    state.slc_data = data;
    if (state.wait_sn_txn < 0) state.wait_sn_txn = flit.txn_id;
    return 1;
  endfunction

  function bit observe_victim_write(req_flit_t flit, tb_down down);
    tb_line_state state;
    if (!lines.exists(down.line)) return 0;
    state = lines[down.line];
    if (flit.qos != 0 || !flit.mem_attr.cacheable) return 0;
    down.kind = DOWN_VICTIM;
    if (state.victim_write_due && flit.opcode == (line_full(
            state.victim_data
        ) ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL)) begin
      // SF victim data that missed the SLC. The line's next pass follows its Comp.
      down.data = state.victim_data;
      state.victim_write_due = 0;
      if (state.in_victim) begin
        state.in_victim = 0;
        state.wait_sn_txn = flit.txn_id;
      end
      // A full line can instead be a waiting CMO writing down the copy the data hit,
      // after which the slice keeps a clean copy
      if (state.victim_write_optional) begin
        state.slc = line_full(down.data) && request_waiting(down.line) ? SLC_ST_CLEAN :
            SLC_ST_INVALID;
        state.slc_maybe = state.slc == SLC_ST_CLEAN;
      end
      by_sn_txn[flit.txn_id] = down;
      touched.push_back(down.line);
      pass_check();
      return 1;
    end
    if (flit.opcode != WRITE_NO_SNP_FULL) return 0;
    if (state.slc == SLC_ST_DIRTY) begin
      // The copy being evicted is the one the last pass placed, so its miss-path write
      // will not come
      state.late.delete();
      state.late_owner.delete();
      down.data = state.slc_data;
      if (state.victim_hit_unsure) begin
        down.has_alt = 1;
        down.alt_data = state.victim_hit_old;
        down.alt_victim = state.victim_hit_new;
        state.victim_hit_unsure = 0;
      end
    end else begin
      return 0;
    end
    state.slc = SLC_ST_INVALID;
    // The eviction queue entry holds the line's next pass until the Comp
    if (state.wait_sn_txn < 0) state.wait_sn_txn = flit.txn_id;
    by_sn_txn[flit.txn_id] = down;
    touched.push_back(down.line);
    pass_check();
    return 1;
  endfunction

  function void observe_sn_rxrsp(rsp_flit_t flit);
    tb_down down;
    tb_txn  txn;
    if (!by_sn_txn.exists(flit.txn_id)) return;
    down = by_sn_txn[flit.txn_id];
    txn  = down.owner;
    if (down.dead) return;
    if (flit.opcode == SN_NOTICE) begin
      if (txn == null) return;
      case (flit.resp)
        NOTICE_DBID_RESP: set_event(txn, EV_NOTICE_DBID);
        NOTICE_COMP_DATA: begin
          down.comp_seen = 1;
          txn.events[EV_DATA_SENT] = 1;
          set_event(txn, EV_READ_DONE);
        end
        NOTICE_PERSIST: set_event(txn, EV_NOTICE_PERSIST);
        default: ;
      endcase
      return;
    end
    if (flit.opcode inside {DBID_RESP, COMP_DBID_RESP}) begin
      down.dbid_seen = 1;
      down.sn_dbid   = flit.dbid;
      if (down.kind inside {DOWN_WRITE, DOWN_WRITE_CMO, DOWN_VICTIM}) begin
        down.data_due = 1;
        by_sn_dbid[flit.dbid] = down;
      end
    end
    if (flit.opcode inside {COMP, COMP_DBID_RESP}) begin
      down.comp_seen = 1;
      if (flit.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR}) begin
        sn_failure(down, flit.resp_err == RESP_ERR_NDERR ? ERR_SN_NDERR : ERR_SN_DERR);
        release_waiting_pass(down);
        return;
      end
      apply_sn_comp(down);
      release_waiting_pass(down);
    end
    if (flit.opcode == COMP_CMO && txn != null) begin
      down.cmo_seen = 1;
      set_event(txn, EV_CMO_DOWN_DONE);
    end
  endfunction

  // The line's next pass follows the Comp of an eviction or of a late miss-path write.
  // A write that failed once still owns the line, and its reissue takes over the wait.
  function void release_waiting_pass(tb_down down);
    if (!lines.exists(down.line) || lines[down.line].wait_sn_txn != down.sn_txn_id) return;
    if (!down.failed && (!down.comp_seen || down.data_due)) return;
    if (failed_writes.exists(down.line) && failed_writes[down.line] == down) return;
    lines[down.line].wait_sn_txn = -1;
    try_pass(down.line);
  endfunction

  function void apply_sn_comp(tb_down down);
    tb_txn txn;
    tb_line_state state;
    txn   = down.owner;
    state = line_state(down.line);
    case (down.kind)
      DOWN_WRITE, DOWN_WRITE_CMO, DOWN_VICTIM: begin
        // A CompDBIDResp counts as the Comp only once both data beats have left
        if (down.data_due || down.failed) return;
        state.memory = merge_line(state.memory, down.data);
        if (line_full(down.data)) state.memory_unknown = 0;
        down.settled = 1;
        if (txn != null) begin
          set_event(txn, EV_WRITE_DOWN_DONE);
          progress(txn);
        end
      end
      DOWN_DWT, DOWN_DWT_CMO: begin
        if (down.direct_data_seen) state.memory = merge_line(state.memory, down.data);
        if (txn != null) set_event(txn, EV_WRITE_DOWN_DONE);
      end
      DOWN_ZERO: begin
        state.memory = zero_line();
        state.memory_unknown = 0;
        if (txn != null) set_event(txn, EV_WRITE_DOWN_DONE);
      end
      DOWN_CMO: if (txn != null) set_event(txn, EV_CMO_DOWN_DONE);
      DOWN_PERSIST:
      if (txn != null) begin
        txn.events[EV_PERSIST_DONE] = 1;
        set_event(txn, EV_CMO_DOWN_DONE);
      end
      DOWN_PERSIST_SEP: if (txn != null) set_event(txn, EV_CMO_DOWN_DONE);
      default: ;
    endcase
  endfunction

  // Data the requester sent straight to the SN, after the SN's parity check
  function void observe_direct_write_data(int sn_txn_id, tb_line_t data, bit cancelled);
    tb_down down;
    if (!by_sn_txn.exists(sn_txn_id)) return;
    down = by_sn_txn[sn_txn_id];
    down.data = data;
    if (cancelled) down.data.valid = '0;
    down.direct_data_seen = 1;
  endfunction

  // NDERR or DERR on a downstream request
  function void sn_failure(tb_down down, err_type_e err_type);
    tb_txn txn;
    tb_line_state state;
    txn = down.owner;
    if (down.kind inside {DOWN_DWT, DOWN_DWT_CMO}) mark_memory_unknown(down.line);
    if (txn != null) txn.sn_err = worse_resp_err(txn.sn_err, mapped(err_type));
    case (down.kind)
      DOWN_WRITE, DOWN_WRITE_CMO, DOWN_VICTIM: begin
        down.failed = 1;
        down.failures++;
        if (down.failures == 1) begin
          // Reissued once as the write alone, and no CMO follows it
          failed_writes[down.line] = down;
          // A victim entry keeps its line until the reissue ends, also for requests that
          // arrive after the failure
          state = line_state(down.line);
          if (down.kind == DOWN_VICTIM && state.wait_sn_txn < 0) state.wait_sn_txn = down.sn_txn_id;
          if (txn != null) drop_cmo_after_failure(txn, down.kind == DOWN_WRITE);
        end else begin
          down.settled = 1;
          park_failed_line(down.line);
        end
        if (txn != null) begin
          set_event(txn, EV_WRITE_DOWN_DONE);
          progress(txn);
        end
      end
      DOWN_READ:
      if (txn != null) begin
        txn.read_line = poisoned_line();
        if (!regs.poison_policy[1]) txn.read_line.poison = '0;
        set_event(txn, EV_READ_DONE);
      end
      DOWN_ZERO: begin
        apply_sn_comp(down);
        mark_memory_unknown(down.line);
      end
      default: apply_sn_comp(down);
    endcase
  endfunction

  // A failed write of Home's data sends no CMO after it. Persist that the SN would have
  // sent for a CMO alone now comes from Home, with the error.
  function void drop_cmo_after_failure(tb_txn txn, bit cmo_was_to_follow);
    bit persist_from_sn;
    persist_from_sn = 0;
    foreach (txn.expected[index])
    if (!txn.expected[index].done && txn.expected[index].channel == CH_SN_TXREQ &&
        txn.expected[index].down_kind inside {DOWN_CMO, DOWN_PERSIST, DOWN_PERSIST_SEP}) begin
      txn.expected[index].done = 1;
      if (txn.expected[index].down_kind == DOWN_PERSIST_SEP) persist_from_sn = 1;
    end
    txn.events[EV_CMO_DOWN_DONE] = 1;
    txn.events[EV_PERSIST_DONE]  = 1;
    if (persist_from_sn && cmo_was_to_follow && txn.req.opcode != CLEAN_SHARED_PERSIST)
      void'(expect_rsp(txn, PERSIST, -1, RE_CMO, 0));
  endfunction

  // Read data from the SN at Home
  function void observe_sn_rxdat(tb_data_msg_t message);
    tb_down down;
    tb_txn txn;
    tb_line_state state;
    if (!by_sn_txn.exists(message.header.txn_id)) return;
    down = by_sn_txn[message.header.txn_id];
    txn  = down.owner;
    if (down.dead) return;

    // A read ends with its CompData, so the slot may be reused from here
    down.comp_seen = 1;
    if (txn == null || down.kind != DOWN_READ) return;
    state = line_state(txn.line);
    txn.read_line = message.line;
    if (message.header.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR}) begin
      txn.sn_err = worse_resp_err(txn.sn_err, mapped(message.header.resp_err == RESP_ERR_NDERR ?
                                                     ERR_SN_NDERR : ERR_SN_DERR));
      if (regs.poison_policy[1]) txn.read_line.poison = '1;
    end else if (txn.allocates && !state.in_victim) begin
      state.slc = SLC_ST_CLEAN;
      state.slc_maybe = 0;
      state.slc_data = message.line;
    end
    if (txn.snoop_partial) txn.read_line = merge_line(txn.read_line, txn.snoop_line);
    set_event(txn, EV_READ_DONE);
    refresh_slc_set(txn.line);
  endfunction

  // Write data Home sends to the SN
  function bit observe_sn_txdat(tb_data_msg_t message);
    tb_down down;
    string  why;
    if (!by_sn_dbid.exists(message.header.txn_id)) begin
      // A late DBID response on a dead slot is answered with WriteDataCancel
      if (message.header.opcode == WRITE_DATA_CANCEL) return 1;
      fail($sformatf("SN write data TxnID %0d names no DBID response", message.header.txn_id));
      return 0;
    end
    down = by_sn_dbid[message.header.txn_id];
    by_sn_dbid.delete(message.header.txn_id);
    if (down.has_alt && !lines_match(down.data, message.line, why) &&
        lines_match(down.alt_data, message.line, why)) begin
      // The eviction came first, so the back-invalidation data follows it downstream
      tb_line_state state;
      state = line_state(down.line);
      down.data = down.alt_data;
      state.victim_write_due = 1;
      state.victim_write_optional = 0;
      state.victim_data = down.alt_victim;
    end
    if (message.header.opcode != NON_COPY_BACK_WR_DATA) begin
      fail($sformatf("SN write data opcode %s", message.header.opcode.name()));
      return 0;
    end
    if (!lines_match(down.data, message.line, why) || message.line.valid != down.data.valid)
      fail($sformatf(
           "SN write data for line %h: %s, enables %h expected %h",
           down.line,
           why,
           message.line.valid,
           down.data.valid
           ));
    begin
      tb_beat_tags_t [1:0] expected_tags;
      expected_tags = '0;
      if (down.tag_op != TAG_OP_INVALID && down.owner != null) expected_tags = down.owner.own_tags;
      expected_tags[0].tag_op = down.tag_op;
      expected_tags[1].tag_op = down.tag_op;
      if (down.tag_op != TAG_OP_UPDATE) begin
        expected_tags[0].tag_update = '0;
        expected_tags[1].tag_update = '0;
      end
      if (message.tags != expected_tags)
        fail($sformatf(
             "SN write data for line %h: TagOp %0d and %0d, tags %h and %h, updates %b and %b, expected TagOp %0d, tags %h and %h, updates %b and %b",
             down.line, message.tags[0].tag_op, message.tags[1].tag_op, message.tags[0].tag,
             message.tags[1].tag, message.tags[0].tag_update, message.tags[1].tag_update,
             down.tag_op, expected_tags[0].tag, expected_tags[1].tag,
             expected_tags[0].tag_update, expected_tags[1].tag_update));
    end
    down.data_due = 0;
    down.data_sent = 1;
    if (down.comp_seen && !down.failed) apply_sn_comp(down);
    release_waiting_pass(down);
    pass_check();
    return 1;
  endfunction

  // Direct messages the mesh carried from the SN to an RN
  function void observe_direct_comp_data(int rn, tb_data_msg_t message);
    tb_down down;
    tb_txn txn;
    string why;
    tb_line_t expected_line;
    if (!by_sn_txn.exists(message.header.dbid)) return;
    down = by_sn_txn[message.header.dbid];
    txn  = down.owner;
    if (txn == null || down.kind != DOWN_READ_DMT) return;
    count_completion(txn, "direct CompData");
    expected_line = txn.read_line;
    expected_line.valid = '1;
    if (message.header.resp_err == RESP_ERR_OK && !lines_match(expected_line, message.line, why))
      fail($sformatf("%s: direct CompData %s", txn.describe(), why));
    if (message.header.resp != RESP_UC)
      fail($sformatf("%s: direct CompData Resp %s", txn.describe(), resp_name(message.header.resp)
           ));
    pass_check();
  endfunction

  // The SN model dropped a request on purpose, so the watchdog will abort its wait
  function void sn_went_silent(int sn_txn_id, bit dbid_notice_sent);
    tb_down down;
    tb_txn  txn;
    if (!by_sn_txn.exists(sn_txn_id)) return;
    down = by_sn_txn[sn_txn_id];
    txn  = down.owner;
    if (txn != null) txn.sn_err = worse_resp_err(txn.sn_err, mapped(ERR_SN_TIMEOUT));
    // The SN sends TagMatch with its Comp or CompDBIDResp. Without that Comp it still
    // owed the requester its TagMatch, so Home reports a failed match.
    if (txn != null && down.tag_op == TAG_OP_MATCH && !down.comp_seen)
      void'(expect_rsp(txn, TAG_MATCH, RESP_I, RE_TIMEOUT, 0));
    case (down.kind)
      DOWN_DWT, DOWN_DWT_CMO:
      if (txn != null) begin
        if (!dbid_notice_sent) begin
          // Home sends the DBIDResp itself and takes the data
          void'(expect_rsp(txn, DBID_RESP, -1, RE_SN, 0, ev(EV_DBID_SENT)));
          txn.events[EV_DATA] = 0;
        end
        txn.events[EV_WRITE_DOWN_DONE] = 1;
        txn.events[EV_CMO_DOWN_DONE] = 1;
        txn.events[EV_PERSIST_DONE] = 1;
        // The CMO that was to follow the write may or may not go down after the abort
        foreach (txn.expected[index])
        if (!txn.expected[index].done && txn.expected[index].channel == CH_SN_TXREQ)
          txn.expected[index].optional = 1;
        begin
          tb_line_state state;
          state = line_state(down.line);
          state.memory_unknown = 1;
        end
        progress(txn);
      end
      DOWN_READ_DMT:
      if (txn != null) begin
        txn.read_line = poisoned_line();
        void'(expect_comp_data(txn, granted_state(txn), 0));
        txn.events[EV_READ_DONE] = 1;
      end
      DOWN_READ:
      if (txn != null) begin
        txn.read_line = poisoned_line();
        set_event(txn, EV_READ_DONE);
      end
      default: begin
        // As after NDERR or DERR
        sn_failure(down, ERR_SN_TIMEOUT);
        release_waiting_pass(down);
      end
    endcase

    // A silent SN sent no Persist, so Home owes it unless the Persist notice came
    if (txn != null && persist_was_from_sn(txn, down) && !txn.has(EV_NOTICE_PERSIST))
      void'(expect_rsp(txn, PERSIST, -1, RE_CMO, 0));
    down.dead = 1;
  endfunction

  // The requester's Persist was to come from the SN: for this request, or for the
  // CleanSharedPersistSep still to follow a direct write
  function bit persist_was_from_sn(tb_txn txn, tb_down down);
    if (txn.req.opcode == CLEAN_SHARED_PERSIST || txn.info.cmo != CMO_PERSIST_SEP) return 0;
    foreach (txn.expected[index])
    if (txn.expected[index].channel == CH_TXRSP && !txn.expected[index].done &&
        txn.expected[index].opcode inside {PERSIST, COMP_PERSIST})
      return 0;
    case (down.kind)
      DOWN_PERSIST_SEP, DOWN_DWT_CMO: return 1;
      DOWN_WRITE_CMO: return 1;
      DOWN_DWT: begin
        foreach (txn.expected[index])
        if (txn.expected[index].channel == CH_SN_TXREQ &&
            txn.expected[index].down_kind == DOWN_PERSIST_SEP)
          return 1;
        return 0;
      end
      default: return 0;
    endcase
  endfunction

  // RETRY CREDITS

  function bit observe_retry(rsp_flit_t flit);
    int key;
    tb_txn txn;
    key = requester_key(flit.tgt_id, flit.txn_id);
    txn = by_requester.exists(key) ? by_requester[key] : null;
    if (txn == null || txn.accepted) begin
      fail($sformatf(
           "RetryAck to RN%0d txn %0d after the request was accepted or unknown",
           flit.tgt_id,
           flit.txn_id
           ));
      return 0;
    end
    if (flit.pcrd_type != qos_class(txn.req.qos))
      fail($sformatf("%s: RetryAck PCrdType %0d", txn.describe(), flit.pcrd_type));
    foreach (unresolved[index])
    if (unresolved[index] == txn) begin
      unresolved.delete(index);
      break;
    end
    by_requester.delete(key);
    try_pass(txn.line);
    retry_queue_rn.push_back(flit.tgt_id);
    retry_queue_class.push_back(flit.pcrd_type);
    grants_since.push_back(0);
    retry_pending_per_class[flit.pcrd_type[1:0]]++;
    pass_check();
    return 1;
  endfunction

  // Credits go in RetryAck order while the queue has room
  function bit observe_grant(rsp_flit_t flit);
    int position;
    position = -1;
    foreach (grants_since[index]) grants_since[index]++;
    foreach (retry_queue_rn[index])
    if (retry_queue_rn[index] == flit.tgt_id && retry_queue_class[index] == flit.pcrd_type) begin
      position = index;
      break;
    end
    if (position < 0) begin
      fail($sformatf(
           "PCrdGrant to RN%0d class %0d with no retry pending", flit.tgt_id, flit.pcrd_type));
      return 0;
    end
    if (position != 0 && retry_queue_rn.size() <= 64)
      fail($sformatf(
           "PCrdGrant to RN%0d class %0d ahead of RN%0d class %0d",
           flit.tgt_id,
           flit.pcrd_type,
           retry_queue_rn[0],
           retry_queue_class[0]
           ));
    if (flit.txn_id != 0 || flit.qos[3:2] != flit.pcrd_type[1:0]) fail("PCrdGrant TxnID or QoS");
    if (grants_since[position] > max_grant_distance) max_grant_distance = grants_since[position];
    if (grants_since[position] > 64)
      fail($sformatf("PCrdGrant after %0d grants", grants_since[position]));
    retry_queue_rn.delete(position);
    retry_queue_class.delete(position);
    grants_since.delete(position);
    retry_pending_per_class[flit.pcrd_type[1:0]]--;
    pass_check();
    return 1;
  endfunction

  function void take_credit(int rn, int class_id);
  endfunction

  function void return_credit(int rn, int class_id);
  endfunction

  // END OF TEST

  // Every accepted request completed and nothing is owed
  function void final_check();
    foreach (live[index]) begin
      tb_txn txn;
      txn = live[index];
      foreach (txn.expected[item])
      if (!txn.expected[item].done && !txn.expected[item].optional)
        fail($sformatf("%s: %s never sent", txn.describe(), txn.expected[item].name));
      if (txn.expected.size() == 0 || !txn.passed)
        fail($sformatf("%s: never took its pass", txn.describe()));
    end
    foreach (unresolved[index])
    fail($sformatf("%s: neither accepted nor retried", unresolved[index].describe()));
    foreach (victim_snoops[snoop_id])
    fail($sformatf(
         "back-invalidation %0d of line %h still waits for %h",
         snoop_id,
         victim_snoops[snoop_id].line,
         victim_snoops[snoop_id].pending
         ));
    foreach (lines[line])
    if (lines[line].victim_write_due && !lines[line].victim_write_optional)
      fail($sformatf("dirty SF victim data of line %h never written downstream", line));
  endfunction

  // Lines whose memory content a reset in mid-traffic left open
  function void in_flight_lines(ref bit result[line_addr_t]);
    foreach (live[index]) if (live[index].info.flow != FLOW_ILLEGAL) result[live[index].line] = 1;
    foreach (by_sn_txn[id])
    if (!by_sn_txn[id].comp_seen || by_sn_txn[id].data_due) result[by_sn_txn[id].line] = 1;
    foreach (lines[line])
    if (lines[line].victim_write_due || lines[line].memory_unknown) result[line] = 1;
  endfunction

  function void mark_memory_unknown(line_addr_t line);
    tb_line_state state;
    state = line_state(line);
    state.memory_unknown = 1;
  endfunction

  // Memory image of a line, or 0 when a reset or an aborted write left it unknown
  function bit expected_memory(line_addr_t line, output tb_line_t data);
    if (!lines.exists(line)) begin
      data = zero_line();
      return 1;
    end
    data = lines[line].memory;
    return !lines[line].memory_unknown && lines[line].slc != SLC_ST_DIRTY &&
        lines[line].slc != SLC_ST_POISONED;
  endfunction

  function int live_count();
    return live.size();
  endfunction

  // Downstream requests that outlive their transaction, victim writes among them
  function int downstream_live_count();
    int count;
    count = 0;
    foreach (by_sn_txn[id]) begin
      tb_down down;
      down = by_sn_txn[id];
      if (down.dead || (down.comp_seen && !down.data_due)) continue;
      if (down.owner == null || down.owner.finished) count++;
    end
    return count;
  endfunction
endclass
