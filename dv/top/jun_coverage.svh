// FUNCTIONAL COVERAGE

typedef enum int {
  CHOICE_PLAIN,
  CHOICE_COMBINED,
  CHOICE_DWT,
  CHOICE_ALLOCATE,
  CHOICE_WRITE_THROUGH,
  CHOICE_CMO_HOME,
  CHOICE_CMO_MEMORY,
  CHOICE_COMP_ALONE
} tb_choice_e;

typedef enum int {
  LINE_SLC_INVALID,
  LINE_SLC_CLEAN,
  LINE_SLC_CLEAN_MAYBE,  // clean copy that a victim choice may have dropped
  LINE_SLC_DIRTY,
  LINE_SLC_POISONED
} tb_slc_bin_e;

typedef enum int {
  COPY_BACK_FILL_CLEAN,
  COPY_BACK_FILL_DIRTY,
  COPY_BACK_FILL_UNDONE
} tb_copy_back_fill_e;

typedef enum int {
  ORDERED_SLC_HIT,
  ORDERED_SLC_FILL,
  ORDERED_SLC_MISS
} tb_ordered_source_e;

typedef enum int {
  SNOOP_RSP_NO_DATA,
  SNOOP_RSP_CLEAN_DATA,
  SNOOP_RSP_DIRTY_DATA,
  SNOOP_RSP_PARTIAL
} tb_snoop_rsp_bin_e;

// Flows against Home choices and line states, sampled at each pass. Crosses are
// plain, so bins that no flow can reach stay in the totals.
class jun_coverage;
  int flow;
  int sf_class;
  int slc_state;
  int choice;
  int excl_opcode;
  int excl_outcome;
  int snoop_opcode;
  int snoop_kind;
  int snoop_resp;
  int fill;
  int ordered_opcode;
  int ordered_source;

  covergroup cg_pass;
    cp_flow: coverpoint flow {
      bins read = {FLOW_READ};
      bins dataless = {FLOW_DATALESS};
      bins immediate = {FLOW_IMMEDIATE};
      bins write_zero = {FLOW_WRITE_ZERO};
      bins copy_back = {FLOW_COPY_BACK};
    }
    cp_sf: coverpoint sf_class {
      bins empty = {SF_EMPTY};
      bins self_only = {SF_SELF};
      bins shared = {SF_SHARED};
      bins owned = {SF_OWNED};
      bins imprecise = {SF_IMPRECISE};
      bins not_read = {SF_NOT_READ};
    }
    cp_slc: coverpoint slc_state {
      bins invalid = {LINE_SLC_INVALID};
      bins clean = {LINE_SLC_CLEAN};
      bins clean_maybe = {LINE_SLC_CLEAN_MAYBE};
      bins dirty = {LINE_SLC_DIRTY};
      bins poisoned = {LINE_SLC_POISONED};
    }
    cp_choice: coverpoint choice {
      bins plain = {CHOICE_PLAIN};
      bins combined = {CHOICE_COMBINED};
      bins dwt = {CHOICE_DWT};
      bins allocate = {CHOICE_ALLOCATE};
      bins write_through = {CHOICE_WRITE_THROUGH};
      bins cmo_home = {CHOICE_CMO_HOME};
      bins cmo_memory = {CHOICE_CMO_MEMORY};
      bins comp_alone = {CHOICE_COMP_ALONE};
    }
    x_flow_sf: cross cp_flow, cp_sf;
    x_flow_slc: cross cp_flow, cp_slc;
    x_flow_choice: cross cp_flow, cp_choice;
    x_flow_choice_sf: cross cp_flow, cp_choice, cp_sf;
    x_flow_choice_slc: cross cp_flow, cp_choice, cp_slc;
  endgroup

  // Exclusive loads and stores by opcode and outcome
  covergroup cg_exclusive;
    cp_opcode: coverpoint excl_opcode {
      bins read_no_snp = {READ_NO_SNP};
      bins read_clean = {READ_CLEAN};
      bins read_not_shared_dirty = {READ_NOT_SHARED_DIRTY};
      bins read_shared = {READ_SHARED};
      bins read_prefer_unique = {READ_PREFER_UNIQUE};
      bins clean_unique = {CLEAN_UNIQUE};
      bins make_read_unique = {MAKE_READ_UNIQUE};
      bins write_no_snp = {WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL, WRITE_NO_SNP_DEF};
    }
    cp_outcome: coverpoint excl_outcome {
      bins load = {EXCL_LOAD};
      bins pass = {EXCL_STORE_PASS};
      bins fail = {EXCL_STORE_FAIL};
    }
    x_opcode_outcome: cross cp_opcode, cp_outcome;
  endgroup

  // Snoop responses by snoop type, data carried and Resp
  covergroup cg_snoop;
    cp_snoop: coverpoint snoop_opcode {
      bins once = {SNP_ONCE};
      bins clean = {SNP_CLEAN};
      bins not_shared_dirty = {SNP_NOT_SHARED_DIRTY};
      bins shared = {SNP_SHARED};
      bins unique_ = {SNP_UNIQUE};
      bins clean_shared = {SNP_CLEAN_SHARED};
      bins clean_invalid = {SNP_CLEAN_INVALID};
      bins make_invalid = {SNP_MAKE_INVALID};
    }
    cp_kind: coverpoint snoop_kind {
      bins no_data = {SNOOP_RSP_NO_DATA};
      bins clean_data = {SNOOP_RSP_CLEAN_DATA};
      bins dirty_data = {SNOOP_RSP_DIRTY_DATA};
      bins partial = {SNOOP_RSP_PARTIAL};
    }
    cp_resp: coverpoint snoop_resp {
      bins i = {RESP_I};
      bins sc = {RESP_SC};
      bins uc = {RESP_UC};
      bins i_pd = {RESP_I_PD};
      bins sc_pd = {RESP_SC_PD};
    }
    x_snoop_kind: cross cp_snoop, cp_kind;
    x_snoop_resp: cross cp_snoop, cp_resp;
  endgroup

  // A CopyBack way taken at the pass, by what its data did with it
  covergroup cg_copy_back_fill;
    cp_fill: coverpoint fill {
      bins clean = {COPY_BACK_FILL_CLEAN};
      bins dirty = {COPY_BACK_FILL_DIRTY};
      bins undone = {COPY_BACK_FILL_UNDONE};
    }
  endgroup

  // Ordered reads, which owe a ReadReceipt from allocation, by SLC outcome
  covergroup cg_ordered_read;
    cp_opcode: coverpoint ordered_opcode {
      bins read_no_snp = {READ_NO_SNP};
      bins read_once = {READ_ONCE};
    }
    cp_source: coverpoint ordered_source {
      bins hit = {ORDERED_SLC_HIT};
      bins fill = {ORDERED_SLC_FILL};
      bins miss = {ORDERED_SLC_MISS};
    }
    x_opcode_source: cross cp_opcode, cp_source;
  endgroup

  function new();
    cg_pass = new();
    cg_exclusive = new();
    cg_snoop = new();
    cg_copy_back_fill = new();
    cg_ordered_read = new();
  endfunction

  function void sample_copy_back_fill(int resp);
    if (resp == RESP_UD_PD) fill = COPY_BACK_FILL_DIRTY;
    else if (resp inside {RESP_UC, RESP_SC}) fill = COPY_BACK_FILL_CLEAN;
    else fill = COPY_BACK_FILL_UNDONE;
    cg_copy_back_fill.sample();
  endfunction

  function void sample_exclusive(int opcode, int outcome);
    excl_opcode = opcode;
    excl_outcome = outcome;
    cg_exclusive.sample();
  endfunction

  function void sample_snoop(int opcode, logic [2:0] resp, bit with_data, bit partial);
    snoop_opcode = opcode;
    snoop_resp = int'(resp);
    if (partial) snoop_kind = SNOOP_RSP_PARTIAL;
    else if (with_data && resp[2]) snoop_kind = SNOOP_RSP_DIRTY_DATA;
    else if (with_data) snoop_kind = SNOOP_RSP_CLEAN_DATA;
    else snoop_kind = SNOOP_RSP_NO_DATA;
    cg_snoop.sample();
  endfunction

  function int choice_of(tb_txn txn);
    if (txn.dwt) return CHOICE_DWT;
    if (txn.write_through) return CHOICE_WRITE_THROUGH;
    if (txn.info.cmo != CMO_NONE) return txn.cmo_to_memory ? CHOICE_CMO_MEMORY : CHOICE_CMO_HOME;
    if (txn.allocates || txn.copy_back_allocates) return CHOICE_ALLOCATE;
    if (txn.info.flow == FLOW_COPY_BACK && txn.copy_back_resp == RESP_I) return CHOICE_COMP_ALONE;
    if (txn.info.flow inside {FLOW_IMMEDIATE, FLOW_WRITE_ZERO} && txn.regs.mode.rsp_combined)
      return CHOICE_COMBINED;
    return CHOICE_PLAIN;
  endfunction

  // Called at the end of the pass, with the line state as the pass found it
  function void sample_pass(tb_txn txn, tb_line_state state);
    flow = int'(txn.info.flow);
    sf_class = int'(txn.sf_class);
    // A parked copy that the read missed had been dropped at its put-back
    if (txn.park_dropped) slc_state = LINE_SLC_INVALID;
    else if (txn.slc_poisoned_at_pass) slc_state = LINE_SLC_POISONED;
    else if (!txn.slc_hit_at_pass) slc_state = LINE_SLC_INVALID;
    else if (txn.slc_maybe_at_pass) slc_state = LINE_SLC_CLEAN_MAYBE;
    else slc_state = txn.slc_at_pass == SLC_ST_DIRTY ? LINE_SLC_DIRTY : LINE_SLC_CLEAN;
    choice = choice_of(txn);
    cg_pass.sample();
    if (txn.req.opcode inside {READ_NO_SNP, READ_ONCE} &&
        txn.req.order inside {ORDER_REQUEST, ORDER_ENDPOINT}) begin
      ordered_opcode = int'(txn.req.opcode);
      if (txn.allocates) ordered_source = ORDERED_SLC_FILL;
      else if (!txn.slc_hit_at_pass || txn.park_dropped) ordered_source = ORDERED_SLC_MISS;
      else if (!txn.slc_maybe_at_pass) ordered_source = ORDERED_SLC_HIT;
      else return;  // a copy that may be gone, and no fill shows which
      cg_ordered_read.sample();
    end
  endfunction
endclass
