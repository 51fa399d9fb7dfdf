// Shared types, encodings and configuration of the Juniata-HN home node slice.
package jun_pkg;

  // FIXED WIDTHS
  localparam int unsigned ADDR_W = 52;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned NODE_ID_W = 7;
  localparam int unsigned TXN_ID_W = 8;
  localparam int unsigned DBID_W = 8;
  localparam int unsigned QOS_W = 4;
  localparam int unsigned QOS_CLASSES = 4;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned SIZE_W = 3;
  localparam int unsigned LPID_W = 5;
  localparam int unsigned PCRD_TYPE_W = 4;
  localparam int unsigned RN_MAX = 16;
  localparam int unsigned RN_ID_W = 4;

  // Data channel beat
  localparam int unsigned DATA_W = 256;
  localparam int unsigned BE_W = DATA_W / 8;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS_PER_BEAT = DATA_W / WORD_W;
  localparam int unsigned BEATS_PER_LINE = 2;
  localparam int unsigned WORDS_PER_LINE = WORDS_PER_BEAT * BEATS_PER_LINE;
  localparam int unsigned TAG_W = 4;  // tag bits per 16-byte granule
  localparam int unsigned TAG_GRANULES = DATA_W / 128;

  // SECDED CHECK WIDTH
  // Hamming bits r with 2**r >= data + r + 1, plus one overall parity bit.
  function automatic int unsigned secded_check_width(input int unsigned data_width);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_width + r + 1) r++;
    return r + 1;
  endfunction

  // CONFIGURATION
  typedef struct packed {
    int unsigned rn_count;         // 2 to 16
    int unsigned tracker_depth;    // 8 to 64
    int unsigned sf_sets;          // 64 to 4,096, power of two
    int unsigned sf_ways;
    int unsigned sf_banks;
    int unsigned sf_victim_depth;
    int unsigned slc_sets;
    int unsigned slc_ways;
    int unsigned slc_tag_banks;
    int unsigned slc_data_banks;
    int unsigned evict_depth;
    int unsigned sn_slots;
    int unsigned link_depth;       // receive buffer per channel, at most 15
    int unsigned excl_entries;
    int unsigned error_records;
    int unsigned hn_node_id;
    int unsigned sn_node_id;
    int unsigned init_sets;        // sets walked by the init sweep, zero for all
  } jun_cfg_t;

  localparam jun_cfg_t JUN_CFG_DEFAULT = '{
      rn_count: 16,
      tracker_depth: 64,
      sf_sets: 4096,
      sf_ways: 16,
      sf_banks: 16,
      sf_victim_depth: 8,
      slc_sets: 512,
      slc_ways: 16,
      slc_tag_banks: 8,
      slc_data_banks: 4,
      evict_depth: 8,
      sn_slots: 32,
      link_depth: 8,
      excl_entries: 32,
      error_records: 8,
      hn_node_id: 32,
      sn_node_id: 48,
      init_sets: 0
  };

  // Largest tracker and buffer indices, used for fixed-width fields
  localparam int unsigned TRACKER_MAX = 64;
  localparam int unsigned ENTRY_W = 6;
  localparam int unsigned SF_VICTIM_MAX = 8;
  localparam int unsigned EVICT_MAX = 8;
  localparam int unsigned DBUF_LINES_MAX = TRACKER_MAX + SF_VICTIM_MAX + EVICT_MAX;
  localparam int unsigned DBUF_LINE_W = 7;
  localparam int unsigned SN_SLOT_W = 5;
  localparam int unsigned SN_GEN_W = 3;
  localparam int unsigned SN_GEN_FIRST = 2;  // generations run 2 to 7, so an SN TxnID is at least 64

  // dbuf line numbering: tracker entries, then SF victims, then evictions
  localparam int unsigned DBUF_SF_VICTIM_BASE = TRACKER_MAX;
  localparam int unsigned DBUF_EVICT_BASE = TRACKER_MAX + SF_VICTIM_MAX;

  // REQUEST OPCODES
  typedef enum logic [6:0] {
    REQ_LCRD_RETURN                      = 7'h00,
    // reads
    READ_NO_SNP                          = 7'h01,
    READ_ONCE                            = 7'h02,
    READ_CLEAN                           = 7'h03,
    READ_NOT_SHARED_DIRTY                = 7'h04,
    READ_SHARED                          = 7'h05,
    READ_UNIQUE                          = 7'h06,
    READ_PREFER_UNIQUE                   = 7'h07,
    MAKE_READ_UNIQUE                     = 7'h08,
    // dataless
    CLEAN_UNIQUE                         = 7'h10,
    MAKE_UNIQUE                          = 7'h11,
    EVICT                                = 7'h12,
    CLEAN_SHARED                         = 7'h13,
    CLEAN_SHARED_PERSIST                 = 7'h14,
    CLEAN_SHARED_PERSIST_SEP             = 7'h15,
    CLEAN_INVALID                        = 7'h16,
    CLEAN_INVALID_POPA                   = 7'h17,
    MAKE_INVALID                         = 7'h18,
    PCRD_RETURN                          = 7'h1F,
    // immediate writes
    WRITE_NO_SNP_PTL                     = 7'h20,
    WRITE_NO_SNP_FULL                    = 7'h21,
    WRITE_NO_SNP_DEF                     = 7'h22,
    WRITE_UNIQUE_PTL                     = 7'h23,
    WRITE_UNIQUE_FULL                    = 7'h24,
    WRITE_UNIQUE_PTL_STASH               = 7'h25,
    WRITE_UNIQUE_FULL_STASH              = 7'h26,
    // write zero
    WRITE_NO_SNP_ZERO                    = 7'h28,
    WRITE_UNIQUE_ZERO                    = 7'h29,
    // copyback
    WRITE_BACK_PTL                       = 7'h30,
    WRITE_BACK_FULL                      = 7'h31,
    WRITE_CLEAN_FULL                     = 7'h32,
    WRITE_EVICT_FULL                     = 7'h33,
    WRITE_EVICT_OR_EVICT                 = 7'h34,
    // immediate write with CMO
    WRITE_NO_SNP_PTL_CLEAN_INV           = 7'h40,
    WRITE_NO_SNP_PTL_CLEAN_SH            = 7'h41,
    WRITE_NO_SNP_FULL_CLEAN_INV          = 7'h42,
    WRITE_NO_SNP_FULL_CLEAN_SH           = 7'h43,
    WRITE_UNIQUE_PTL_CLEAN_SH            = 7'h44,
    WRITE_UNIQUE_FULL_CLEAN_SH           = 7'h45,
    WRITE_NO_SNP_PTL_CLEAN_INV_POPA      = 7'h46,
    WRITE_NO_SNP_FULL_CLEAN_INV_POPA     = 7'h47,
    // immediate write with persist CMO
    WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP    = 7'h48,
    WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP   = 7'h49,
    WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP    = 7'h4A,
    WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP   = 7'h4B,
    // copyback with CMO
    WRITE_BACK_FULL_CLEAN_INV            = 7'h50,
    WRITE_BACK_FULL_CLEAN_SH             = 7'h51,
    WRITE_CLEAN_FULL_CLEAN_SH            = 7'h52,
    WRITE_BACK_FULL_CLEAN_INV_POPA       = 7'h53,
    WRITE_BACK_FULL_CLEAN_SH_PER_SEP     = 7'h54,
    WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP    = 7'h55
  } req_opcode_e;

  // RESPONSE OPCODES
  typedef enum logic [4:0] {
    RSP_LCRD_RETURN = 5'h00,
    SNP_RESP        = 5'h01,
    COMP_ACK        = 5'h02,
    RETRY_ACK       = 5'h03,
    COMP            = 5'h04,
    COMP_DBID_RESP  = 5'h05,
    DBID_RESP       = 5'h06,
    PCRD_GRANT      = 5'h07,
    READ_RECEIPT    = 5'h08,
    DBID_RESP_ORD   = 5'h09,
    COMP_CMO        = 5'h0A,
    PERSIST         = 5'h0B,
    COMP_PERSIST    = 5'h0C,
    TAG_MATCH       = 5'h0D,
    SN_NOTICE       = 5'h1E   // subordinate to Home only, see notice_e
  } rsp_opcode_e;

  // DATA OPCODES
  typedef enum logic [3:0] {
    DAT_LCRD_RETURN         = 4'h0,
    SNP_RESP_DATA           = 4'h1,
    COPY_BACK_WR_DATA       = 4'h2,
    NON_COPY_BACK_WR_DATA   = 4'h3,
    COMP_DATA               = 4'h4,
    SNP_RESP_DATA_PTL       = 4'h5,
    WRITE_DATA_CANCEL       = 4'h6,
    NCB_WR_DATA_COMP_ACK    = 4'h7
  } dat_opcode_e;

  // SNOOP OPCODES
  typedef enum logic [4:0] {
    SNP_LCRD_RETURN        = 5'h00,
    SNP_SHARED             = 5'h01,
    SNP_CLEAN              = 5'h02,
    SNP_ONCE               = 5'h03,
    SNP_NOT_SHARED_DIRTY   = 5'h04,
    SNP_UNIQUE             = 5'h05,
    SNP_CLEAN_SHARED       = 5'h06,
    SNP_CLEAN_INVALID      = 5'h07,
    SNP_MAKE_INVALID       = 5'h08
  } snp_opcode_e;

  // FIELD ENCODINGS
  // Resp: cache state in [1:0], pass dirty in [2]
  typedef enum logic [2:0] {
    RESP_I     = 3'b000,
    RESP_SC    = 3'b001,
    RESP_UC    = 3'b010,
    RESP_SD    = 3'b011,  // never held by an RN of this slice
    RESP_I_PD  = 3'b100,
    RESP_SC_PD = 3'b101,
    RESP_UD_PD = 3'b110,
    RESP_SD_PD = 3'b111
  } resp_e;

  typedef enum logic [1:0] {
    RESP_ERR_OK     = 2'b00,
    RESP_ERR_EXOKAY = 2'b01,
    RESP_ERR_DERR   = 2'b10,
    RESP_ERR_NDERR  = 2'b11
  } resp_err_e;

  typedef enum logic [1:0] {
    TAG_OP_INVALID  = 2'b00,
    TAG_OP_TRANSFER = 2'b01,
    TAG_OP_UPDATE   = 2'b10,
    TAG_OP_MATCH    = 2'b11
  } tag_op_e;

  typedef enum logic [1:0] {
    ORDER_NONE     = 2'b00,
    ORDER_RESERVED = 2'b01,
    ORDER_REQUEST  = 2'b10,  // ordered write observation (OWO) stream
    ORDER_ENDPOINT = 2'b11
  } order_e;

  // What an SN_NOTICE tells Home the subordinate sent straight to the requester
  typedef enum logic [2:0] {
    NOTICE_DBID_RESP = 3'd0,
    NOTICE_COMP_DATA = 3'd1,
    NOTICE_PERSIST   = 3'd2
  } notice_e;

  typedef struct packed {
    logic allocate;
    logic cacheable;
    logic device;
    logic early_write_ack;
  } mem_attr_t;

  // FLITS
  typedef struct packed {
    logic [QOS_W-1:0]       qos;
    logic [NODE_ID_W-1:0]   tgt_id;
    logic [NODE_ID_W-1:0]   src_id;
    logic [TXN_ID_W-1:0]    txn_id;
    logic [NODE_ID_W-1:0]   return_nid;     // DMT and DWT target
    logic [TXN_ID_W-1:0]    return_txn_id;
    req_opcode_e            opcode;
    logic [SIZE_W-1:0]      size;
    logic [ADDR_W-1:0]      addr;
    logic                   ns;
    logic                   allow_retry;
    order_e                 order;
    logic [PCRD_TYPE_W-1:0] pcrd_type;
    mem_attr_t              mem_attr;
    logic                   snp_attr;       // snoopable
    logic                   do_dwt;
    logic [LPID_W-1:0]      lpid;
    logic                   excl;
    logic                   exp_comp_ack;
    logic                   cah;            // copy at home
    tag_op_e                tag_op;
  } req_flit_t;

  typedef struct packed {
    logic [QOS_W-1:0]       qos;
    logic [NODE_ID_W-1:0]   tgt_id;
    logic [NODE_ID_W-1:0]   src_id;
    logic [TXN_ID_W-1:0]    txn_id;
    rsp_opcode_e            opcode;
    resp_err_e              resp_err;
    logic [2:0]             resp;           // resp_e, or notice_e in SN_NOTICE
    logic [DBID_W-1:0]      dbid;
    logic [PCRD_TYPE_W-1:0] pcrd_type;
    logic                   data_fault;     // subordinate saw poison or bad parity on direct data
    tag_op_e                tag_op;
  } rsp_flit_t;

  typedef struct packed {
    logic [QOS_W-1:0]              qos;
    logic [NODE_ID_W-1:0]          tgt_id;
    logic [NODE_ID_W-1:0]          src_id;
    logic [TXN_ID_W-1:0]           txn_id;
    logic [NODE_ID_W-1:0]          home_nid;
    dat_opcode_e                   opcode;
    resp_err_e                     resp_err;
    resp_e                         resp;
    logic [DBID_W-1:0]             dbid;
    logic                          beat;    // 0: bytes 0 to 31, 1: bytes 32 to 63
    tag_op_e                       tag_op;
    logic [TAG_GRANULES*TAG_W-1:0] tag;
    logic [TAG_GRANULES-1:0]       tag_update;
    logic [BE_W-1:0]               byte_enable;
    logic [WORDS_PER_BEAT-1:0]     poison;
    logic [BE_W-1:0]               parity;  // even parity per byte
    logic [DATA_W-1:0]             data;
  } dat_flit_t;

  // One flit reaches every RN named in tgt_mask; the mesh replicates it
  typedef struct packed {
    logic [QOS_W-1:0]     qos;
    logic [NODE_ID_W-1:0] src_id;
    logic [TXN_ID_W-1:0]  txn_id;
    logic [RN_MAX-1:0]    tgt_mask;
    snp_opcode_e          opcode;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic                 ns;
    logic                 do_not_go_to_sd;
    logic                 ret_to_src;
  } snp_flit_t;

  // MODE AND POLICY REGISTERS
  typedef enum logic [1:0] {
    CAH_ALWAYS_DATA  = 2'd0,  // CompDBIDResp
    CAH_ALWAYS_COMP  = 2'd1,  // Comp alone
    CAH_COMP_IF_HELD = 2'd2   // Comp alone when the SLC holds a valid copy
  } cah_policy_e;

  typedef struct packed {
    logic        dwt;
    logic        rsp_combined;
    logic        down_combined;
    logic        persist_from_sn;
    logic        pcmo_alone;
    logic        observer;
    cah_policy_e cah_policy;
  } mode_t;

  localparam mode_t MODE_RESET = '{
      dwt: 1'b0,
      rsp_combined: 1'b1,
      down_combined: 1'b0,
      persist_from_sn: 1'b0,
      pcmo_alone: 1'b0,
      observer: 1'b0,
      cah_policy: CAH_ALWAYS_DATA
  };

  typedef struct packed {
    logic read_fill;
    logic copy_back;
    logic write_unique;
    logic write_no_snp;
    logic snoop_dirty;
    logic write_zero;
  } alloc_policy_t;

  localparam alloc_policy_t ALLOC_RESET = '{
      read_fill: 1'b1,
      copy_back: 1'b1,
      write_unique: 1'b1,
      write_no_snp: 1'b0,
      snoop_dirty: 1'b1,
      write_zero: 1'b0
  };

  // OPCODE CLASSIFICATION
  typedef enum logic [2:0] {
    FLOW_ILLEGAL    = 3'd0,
    FLOW_READ       = 3'd1,
    FLOW_DATALESS   = 3'd2,
    FLOW_IMMEDIATE  = 3'd3,
    FLOW_WRITE_ZERO = 3'd4,
    FLOW_COPY_BACK  = 3'd5
  } flow_e;

  typedef enum logic [1:0] {
    CMO_NONE          = 2'd0,
    CMO_CLEAN_SHARED  = 2'd1,
    CMO_CLEAN_INVALID = 2'd2,
    CMO_PERSIST_SEP   = 2'd3   // CleanSharedPersistSep
  } cmo_e;

  typedef struct packed {
    flow_e flow;
    logic  snoopable;    // WriteUnique, CopyBack and coherent reads
    logic  full_line;
    logic  cmo_popa;     // CMO to the point of physical aliasing
    cmo_e  cmo;
  } op_info_t;

  function automatic op_info_t op_info(input req_opcode_e opcode);
    op_info_t info;
    info = '{flow: FLOW_ILLEGAL, snoopable: 1'b0, full_line: 1'b0, cmo_popa: 1'b0, cmo: CMO_NONE};
    unique case (opcode)
      READ_NO_SNP: info.flow = FLOW_READ;
      READ_ONCE, READ_CLEAN, READ_NOT_SHARED_DIRTY, READ_SHARED, READ_UNIQUE, READ_PREFER_UNIQUE,
      MAKE_READ_UNIQUE: begin
        info.flow = FLOW_READ;
        info.snoopable = 1'b1;
      end
      CLEAN_UNIQUE, MAKE_UNIQUE, EVICT, MAKE_INVALID: begin
        info.flow = FLOW_DATALESS;
        info.snoopable = 1'b1;
      end
      CLEAN_SHARED: begin
        info.flow = FLOW_DATALESS;
        info.snoopable = 1'b1;
        info.cmo = CMO_CLEAN_SHARED;
      end
      CLEAN_SHARED_PERSIST, CLEAN_SHARED_PERSIST_SEP: begin
        info.flow = FLOW_DATALESS;
        info.snoopable = 1'b1;
        info.cmo = CMO_PERSIST_SEP;
      end
      CLEAN_INVALID, CLEAN_INVALID_POPA: begin
        info.flow = FLOW_DATALESS;
        info.snoopable = 1'b1;
        info.cmo = CMO_CLEAN_INVALID;
        info.cmo_popa = (opcode == CLEAN_INVALID_POPA);
      end
      WRITE_NO_SNP_PTL, WRITE_NO_SNP_DEF: info.flow = FLOW_IMMEDIATE;
      WRITE_NO_SNP_FULL: begin
        info.flow = FLOW_IMMEDIATE;
        info.full_line = 1'b1;
      end
      WRITE_UNIQUE_PTL, WRITE_UNIQUE_PTL_STASH: begin
        info.flow = FLOW_IMMEDIATE;
        info.snoopable = 1'b1;
      end
      WRITE_UNIQUE_FULL, WRITE_UNIQUE_FULL_STASH: begin
        info.flow = FLOW_IMMEDIATE;
        info.snoopable = 1'b1;
        info.full_line = 1'b1;
      end
      WRITE_NO_SNP_ZERO: begin
        info.flow = FLOW_WRITE_ZERO;
        info.full_line = 1'b1;
      end
      WRITE_UNIQUE_ZERO: begin
        info.flow = FLOW_WRITE_ZERO;
        info.snoopable = 1'b1;
        info.full_line = 1'b1;
      end
      WRITE_BACK_PTL: begin
        info.flow = FLOW_COPY_BACK;
        info.snoopable = 1'b1;
      end
      WRITE_BACK_FULL, WRITE_CLEAN_FULL, WRITE_EVICT_FULL, WRITE_EVICT_OR_EVICT: begin
        info.flow = FLOW_COPY_BACK;
        info.snoopable = 1'b1;
        info.full_line = 1'b1;
      end
      WRITE_NO_SNP_PTL_CLEAN_INV, WRITE_NO_SNP_PTL_CLEAN_INV_POPA: begin
        info.flow = FLOW_IMMEDIATE;
        info.cmo = CMO_CLEAN_INVALID;
        info.cmo_popa = (opcode == WRITE_NO_SNP_PTL_CLEAN_INV_POPA);
      end
      WRITE_NO_SNP_FULL_CLEAN_INV, WRITE_NO_SNP_FULL_CLEAN_INV_POPA: begin
        info.flow = FLOW_IMMEDIATE;
        info.full_line = 1'b1;
        info.cmo = CMO_CLEAN_INVALID;
        info.cmo_popa = (opcode == WRITE_NO_SNP_FULL_CLEAN_INV_POPA);
      end
      WRITE_NO_SNP_PTL_CLEAN_SH: begin
        info.flow = FLOW_IMMEDIATE;
        info.cmo = CMO_CLEAN_SHARED;
      end
      WRITE_NO_SNP_FULL_CLEAN_SH: begin
        info.flow = FLOW_IMMEDIATE;
        info.full_line = 1'b1;
        info.cmo = CMO_CLEAN_SHARED;
      end
      WRITE_UNIQUE_PTL_CLEAN_SH: begin
        info.flow = FLOW_IMMEDIATE;
        info.snoopable = 1'b1;
        info.cmo = CMO_CLEAN_SHARED;
      end
      WRITE_UNIQUE_FULL_CLEAN_SH: begin
        info.flow = FLOW_IMMEDIATE;
        info.snoopable = 1'b1;
        info.full_line = 1'b1;
        info.cmo = CMO_CLEAN_SHARED;
      end
      WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP: begin
        info.flow = FLOW_IMMEDIATE;
        info.cmo = CMO_PERSIST_SEP;
      end
      WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP: begin
        info.flow = FLOW_IMMEDIATE;
        info.full_line = 1'b1;
        info.cmo = CMO_PERSIST_SEP;
      end
      WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP: begin
        info.flow = FLOW_IMMEDIATE;
        info.snoopable = 1'b1;
        info.cmo = CMO_PERSIST_SEP;
      end
      WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP: begin
        info.flow = FLOW_IMMEDIATE;
        info.snoopable = 1'b1;
        info.full_line = 1'b1;
        info.cmo = CMO_PERSIST_SEP;
      end
      WRITE_BACK_FULL_CLEAN_INV, WRITE_BACK_FULL_CLEAN_INV_POPA: begin
        info.flow = FLOW_COPY_BACK;
        info.snoopable = 1'b1;
        info.full_line = 1'b1;
        info.cmo = CMO_CLEAN_INVALID;
        info.cmo_popa = (opcode == WRITE_BACK_FULL_CLEAN_INV_POPA);
      end
      WRITE_BACK_FULL_CLEAN_SH, WRITE_CLEAN_FULL_CLEAN_SH: begin
        info.flow = FLOW_COPY_BACK;
        info.snoopable = 1'b1;
        info.full_line = 1'b1;
        info.cmo = CMO_CLEAN_SHARED;
      end
      WRITE_BACK_FULL_CLEAN_SH_PER_SEP, WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP: begin
        info.flow = FLOW_COPY_BACK;
        info.snoopable = 1'b1;
        info.full_line = 1'b1;
        info.cmo = CMO_PERSIST_SEP;
      end
      default: info.flow = FLOW_ILLEGAL;
    endcase
    return info;
  endfunction

  // TRACKER ENTRY REQUEST
  // What the tracker keeps of an accepted request
  typedef struct packed {
    req_opcode_e            opcode;
    op_info_t               info;
    logic [CLASS_W-1:0]     qos_class;
    logic [QOS_W-1:0]       qos;
    logic [NODE_ID_W-1:0]   src_id;
    logic [TXN_ID_W-1:0]    txn_id;
    logic [NODE_ID_W-1:0]   return_nid;
    logic [TXN_ID_W-1:0]    return_txn_id;
    logic [ADDR_W-1:0]      addr;
    logic [SIZE_W-1:0]      size;
    logic                   ns;
    order_e                 order;
    mem_attr_t              mem_attr;
    logic                   snp_attr;
    logic [LPID_W-1:0]      lpid;
    logic                   excl;
    logic                   exp_comp_ack;
    logic                   cah;
    tag_op_e                tag_op;
  } req_info_t;

  // EXCLUSIVE MONITOR
  typedef struct packed {
    logic [RN_ID_W-1:0] rn;
    logic [LPID_W-1:0]  lpid;
  } excl_agent_t;

  typedef enum logic [1:0] {
    EXCL_NONE  = 2'd0,
    EXCL_LOAD  = 2'd1,
    EXCL_STORE = 2'd2
  } excl_kind_e;

  // Excl is ignored on opcodes outside the exclusive loads and stores
  function automatic excl_kind_e excl_kind(input req_opcode_e opcode, input flow_e flow,
                                           input logic snoopable, input logic excl);
    excl_kind_e kind;
    kind = EXCL_NONE;
    if (excl && opcode inside {READ_NO_SNP, READ_CLEAN, READ_NOT_SHARED_DIRTY, READ_SHARED,
                               READ_PREFER_UNIQUE}) begin
      kind = EXCL_LOAD;
    end else if (excl && (opcode inside {CLEAN_UNIQUE, MAKE_READ_UNIQUE}
                          || (flow == FLOW_IMMEDIATE && !snoopable))) begin
      kind = EXCL_STORE;
    end
    return kind;
  endfunction

  // Monitor result of the request pass in P3
  typedef struct packed {
    logic load;   // exclusive load
    logic store;  // exclusive store
    logic hit;    // the agent's entry holds the line
  } excl_result_t;

  // Stores clear the entries that other agents hold on the line
  function automatic logic excl_store_clears(input req_opcode_e opcode, input flow_e flow);
    return opcode inside {READ_UNIQUE, READ_PREFER_UNIQUE, MAKE_READ_UNIQUE, CLEAN_UNIQUE,
                          MAKE_UNIQUE} || flow inside {FLOW_IMMEDIATE, FLOW_WRITE_ZERO};
  endfunction

  // rxreq to pocq: one accepted request a cycle
  typedef struct packed {
    req_info_t          req;
    logic               used_credit;  // re-sent against a granted PCrdGrant
  } alloc_req_t;

  // PIPELINE PASS
  typedef enum logic [2:0] {
    PASS_REQUEST   = 3'd0,  // first pass of a tracker entry
    PASS_UNDO      = 3'd1,  // invalidate a way allocated for data that never came
    PASS_PLACE     = 3'd2,  // place unplanned or cancelled-write data
    PASS_SF_VICTIM = 3'd3,  // back-invalidation write-back of a victim-buffer line
    PASS_INIT      = 3'd4,  // init sweep write of one set
    PASS_PUTBACK   = 3'd5   // return of a twice-failed eviction line to the SLC, poisoned
  } pass_kind_e;

  localparam int unsigned SF_SET_W = 12;
  localparam int unsigned SLC_SET_W = 9;
  localparam int unsigned SF_WAY_W = 4;
  localparam int unsigned SLC_WAY_W = 4;

  // PK register, carried through P0 to P3
  typedef struct packed {
    pass_kind_e             kind;
    logic [DBUF_LINE_W-1:0] owner;      // tracker entry or buffer line
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [SF_SET_W-1:0]    sf_set;
    logic [SLC_SET_W-1:0]   slc_set;
  } pass_req_t;

  // SF way and lookup
  typedef struct packed {
    logic                   valid;
    logic [LINE_ADDR_W-1:0] line_addr;  // stored as the tag above the set bits
    logic [RN_MAX-1:0]      presence;
    logic                   owner_valid;
    logic [RN_ID_W-1:0]     owner;
  } sf_way_t;

  typedef struct packed {
    logic                  hit;
    logic [SF_WAY_W-1:0]   hit_way;
    sf_way_t               entry;      // hit way, corrected
    logic                  imprecise;  // set lost a way to an uncorrectable error
    logic                  victim_valid;
    logic [SF_WAY_W-1:0]   victim_way;
    sf_way_t               victim;
    logic                  all_held;
    logic                  corrected;
    logic                  uncorrectable;
  } sf_lookup_t;

  // SLC tag state
  typedef enum logic [1:0] {
    SLC_INVALID  = 2'd0,
    SLC_CLEAN    = 2'd1,
    SLC_DIRTY    = 2'd2,
    SLC_POISONED = 2'd3   // dirty data lost downstream, reads return DERR, never evicted
  } slc_state_e;

  typedef struct packed {
    logic                  hit;
    logic [SLC_WAY_W-1:0]  hit_way;
    slc_state_e            hit_state;
    logic                  victim_valid;
    logic [SLC_WAY_W-1:0]  victim_way;
    slc_state_e            victim_state;
    logic [LINE_ADDR_W-1:0] victim_line_addr;
    logic                  all_held;
    logic                  corrected;
    logic                  uncorrectable;
  } tag_lookup_t;

  // DATA BUFFER
  typedef enum logic [1:0] {
    DBUF_SRC_OWN   = 2'd0,  // requester write data, highest precedence
    DBUF_SRC_SNOOP = 2'd1,
    DBUF_SRC_FILL  = 2'd2,  // SLC or memory data, lowest precedence
    DBUF_SRC_DROP  = 2'd3   // requester data checked and logged, never merged
  } dbuf_src_e;

  typedef struct packed {
    logic [DBUF_LINE_W-1:0]    line;
    logic                      beat;
    dbuf_src_e                 source;
    logic                      check_parity;  // RXDAT and SN RXDAT beats
    logic [BE_W-1:0]           byte_enable;
    logic [WORDS_PER_BEAT-1:0] poison;
    logic [BE_W-1:0]           parity;
    logic [TAG_GRANULES*TAG_W-1:0] tag;
    logic [TAG_GRANULES-1:0]   tag_update;
    logic [DATA_W-1:0]         data;
  } dbuf_write_t;

  typedef struct packed {
    logic [BE_W-1:0]           byte_enable;  // bytes present in the line
    logic [WORDS_PER_BEAT-1:0] poison;
    logic [BE_W-1:0]           parity;       // regenerated from checked data
    logic [TAG_GRANULES*TAG_W-1:0] tag;      // requester's tags, SN TXDAT reader only
    logic [TAG_GRANULES-1:0]   tag_update;
    logic [DATA_W-1:0]         data;
  } dbuf_beat_t;

  // SN TXNID
  typedef struct packed {
    logic [SN_GEN_W-1:0]  generation;
    logic [SN_SLOT_W-1:0] slot;
  } sn_txn_id_t;

  // ERRORS
  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_SLC_DATA_CE   = 4'd1,
    ERR_SLC_DATA_UE   = 4'd2,
    ERR_SLC_TAG       = 4'd3,
    ERR_SF_CE         = 4'd4,
    ERR_SF_UE         = 4'd5,
    ERR_PARITY        = 4'd6,
    ERR_POISON        = 4'd7,
    ERR_SN_NDERR      = 4'd8,
    ERR_SN_DERR       = 4'd9,
    ERR_SN_TIMEOUT    = 4'd10,
    ERR_DIRECT_DATA   = 4'd11,
    ERR_PROTOCOL      = 4'd12,
    ERR_DBUF_CE       = 4'd13,
    ERR_DBUF_UE       = 4'd14,
    ERR_RN_TIMEOUT    = 4'd15
  } err_type_e;

  typedef enum logic [1:0] {
    SEV_CORRECTED   = 2'd0,
    SEV_DEFERRED    = 2'd1,  // contained: poison, a reported RespErr or a degraded structure
    SEV_UNCONTAINED = 2'd2,
    SEV_INFO        = 2'd3
  } err_severity_e;

  typedef enum logic [4:0] {
    PROTO_ILLEGAL_OPCODE = 5'd0,
    PROTO_OPCODE_ZERO    = 5'd1,
    PROTO_BAD_SOURCE     = 5'd2,
    PROTO_NO_CREDIT      = 5'd3,
    PROTO_UNEXPECTED     = 5'd4,
    PROTO_UNKNOWN_ID     = 5'd5,
    PROTO_DEAD_SLOT      = 5'd6,
    PROTO_BEAT_MISMATCH  = 5'd7,
    PROTO_BAD_FIELD      = 5'd8
  } proto_reason_e;

  typedef enum logic [2:0] {
    CHAN_RXREQ    = 3'd0,
    CHAN_RXRSP    = 3'd1,
    CHAN_RXDAT    = 3'd2,
    CHAN_SN_RXRSP = 3'd3,
    CHAN_SN_RXDAT = 3'd4
  } rx_channel_e;

  // Register reset values
  localparam logic [31:0] RESPERR_MAP_RESET = 32'h002B_8000;
  localparam logic [31:0] IRQ_ENABLE_RESET  = 32'h0003_DFE4;
  localparam logic [15:0] WDOG_TICK_RESET   = 16'd16;
  localparam logic [15:0] WDOG_LIMIT_RESET  = 16'd128;
  localparam logic [7:0]  QOS_RESERVE_RESET = 8'd1;  // per class

  typedef struct packed {
    err_type_e              err_type;
    err_severity_e          severity;
    logic [ADDR_W-1:0]      addr;
    logic [NODE_ID_W-1:0]   source;
    logic [15:0]            syndrome;
  } err_report_t;

  // Waits on RNs that the watchdog times per tracker entry
  localparam int unsigned RN_WAIT_KINDS = 3;
  localparam int unsigned RN_WAIT_DATA = 0;
  localparam int unsigned RN_WAIT_ACK = 1;
  localparam int unsigned RN_WAIT_SNOOP = 2;

  // RespErr that RESPERR_MAP gives the errors a flow answers for
  typedef struct packed {
    resp_err_e poison;
    resp_err_e sn_nderr;
    resp_err_e sn_derr;
    resp_err_e sn_timeout;
  } resperr_map_t;

  // WAY SELECTION AND PSEUDO-LRU
  // Shared by the SF and the SLC tags, whose sets are both 16 ways; each unit checks its
  // configured way count against WAYS at elaboration.
  localparam int unsigned WAYS = 16;
  localparam int unsigned WAY_W = 4;

  function automatic logic [WAY_W-1:0] first_way(input logic [WAYS-1:0] ways);
    logic [WAY_W-1:0] index;
    index = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (ways[way]) index = WAY_W'(way);
    end
    return index;
  endfunction

  function automatic logic [WAY_W-1:0] onehot_way(input logic [WAYS-1:0] ways);
    logic [WAY_W-1:0] index;
    index = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (ways[way]) index |= WAY_W'(way);
    end
    return index;
  endfunction

  // Nodes are numbered from the root as in a heap, so node n has children 2n+1 (lower ways)
  // and 2n+2 (upper ways). A set bit sends the next victim to the upper half.
  function automatic logic [WAY_W-1:0] plru_victim(input logic [WAYS-2:0] tree,
                                                   input logic [WAYS-1:0] allowed);
    logic [2*WAYS-2:0] any;
    logic [2*WAYS-2:0][WAY_W-1:0] pick;
    logic upper;
    for (int way = 0; way < WAYS; way++) begin
      any[WAYS-1+way]  = allowed[way];
      pick[WAYS-1+way] = WAY_W'(way);
    end
    for (int node = WAYS - 2; node >= 0; node--) begin
      upper      = any[2*node+2] && (tree[node] || !any[2*node+1]);
      any[node]  = any[2*node+1] || any[2*node+2];
      pick[node] = upper ? pick[2*node+2] : pick[2*node+1];
    end
    return pick[0];
  endfunction

  function automatic logic [WAYS-2:0] plru_touch(input logic [WAYS-2:0] tree,
                                                 input logic [WAY_W-1:0] way);
    logic [WAYS-2:0] updated;
    updated = tree;
    for (int level = 0; level < WAY_W; level++) begin
      for (int position = 0; position < (1 << level); position++) begin
        if (32'(way) >> (WAY_W - level) == position) begin
          updated[(1<<level)-1+position] = !way[WAY_W-1-level];
        end
      end
    end
    return updated;
  endfunction

  // HELPERS
  // The low QoS bits order requests within a class and play no part in it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CLASS_W-1:0] qos_class(input logic [QOS_W-1:0] qos);
    return qos[QOS_W-1-:CLASS_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [BE_W-1:0] byte_parity(input logic [DATA_W-1:0] data);
    logic [BE_W-1:0] parity;
    for (int i = 0; i < BE_W; i++) parity[i] = ^data[8*i+:8];
    return parity;
  endfunction

  // Words of a beat with any byte enabled
  function automatic logic [WORDS_PER_BEAT-1:0] words_of(input logic [BE_W-1:0] bytes);
    logic [WORDS_PER_BEAT-1:0] words;
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      words[word] = |bytes[word*(WORD_W/8)+:WORD_W/8];
    end
    return words;
  endfunction

  // FLOW AND SUBORDINATE TYPES
  // Where the data of a read comes from
  typedef enum logic [1:0] {
    READ_NONE   = 2'd0,
    READ_SLC    = 2'd1,  // SLC line read into the entry's buffer line
    READ_MEMORY = 2'd2,  // SN read through Home
    READ_DIRECT = 2'd3   // SN read with direct memory transfer
  } read_source_e;

  // What happens to write data once it has arrived. For a CopyBack this is the
  // plan for dirty data, and the Resp of the data decides whether it applies.
  typedef enum logic [2:0] {
    PLACE_DROP       = 3'd0,
    PLACE_SLC        = 3'd1,  // whole-line SLC write
    PLACE_SLC_MERGE  = 3'd2,  // SLC line read first, then the merged line written back
    PLACE_DOWN       = 3'd3,  // downstream write
    PLACE_DOWN_MERGE = 3'd4,  // dirty SLC copy read first, then the merged line written down
    PLACE_SECOND     = 3'd5,  // place pass once the data is in
    PLACE_THROUGH    = 3'd6   // place pass once the data is in, which writes the line down
  } place_e;

  // What a place pass places, as its entry tells the pass
  typedef enum logic [2:0] {
    PLACE_PASS_DIRTY        = 3'd0,  // kept or unplanned data, marked dirty
    PLACE_PASS_THROUGH      = 3'd1,  // write-through data, written down and the copy invalidated
    PLACE_PASS_CLEAN        = 3'd2,  // clean CopyBack data into the way it allocated
    PLACE_PASS_POISON_CMO   = 3'd3,  // CMO flow data, a full line replaces a poisoned copy
    PLACE_PASS_POISON_OWN   = 3'd4,  // the same padded by clean snoop data, own full line replaces
    PLACE_PASS_POISON_MERGE = 3'd5   // padded by clean snoop data, no own data, merged only
  } place_pass_e;

  // Pass result, one a cycle from P3
  typedef struct packed {
    pass_kind_e             kind;
    logic [DBUF_LINE_W-1:0] owner;
    logic [LINE_ADDR_W-1:0] line_addr;
    logic                   unsupported;       // outside the flows built, completes with NDERR
    logic                   field_error;       // TagOp Match on a request that may not carry it
    resp_err_e              resp_err;          // RespErr of every completion Home sends
    // Responses
    logic                   rsp_dbid;          // DBIDResp
    logic                   rsp_comp_dbid;     // CompDBIDResp
    logic                   rsp_comp;
    logic [2:0]             comp_resp;
    logic                   comp_after_sn;     // Comp waits for the SN's Comp
    logic                   ordered;           // Comp waits for the stream predecessor
    logic                   rsp_comp_cmo;
    logic                   rsp_persist;
    logic                   comp_data;
    resp_e                  data_resp;
    // Expected messages
    logic                   expect_data;
    logic                   copy_back;         // data kept or dropped by its Resp
    logic                   expect_ack;
    // Transaction snoop, sent after the pass
    logic                   snoop;
    snp_opcode_e            snoop_opcode;
    logic [RN_MAX-1:0]      snoop_targets;
    logic                   snoop_ret_to_src;
    logic                   snoop_pass_dirty;  // dirty snoop data goes to the requester as UD_PD
    // Data movement
    read_source_e           read_source;
    logic                   fill;              // memory data also written into the SLC way
    place_e                 place;
    logic                   allocated;         // the way is undone if its data never comes
    logic                   zero_fill;         // zero line written into the buffer line first
    logic                   slc_read_now;
    logic                   slc_poisoned;      // an SLC read after the snoop returns DERR
    logic                   slc_merge_poisoned;  // merge into a poisoned copy, stored poisoned
    logic [SLC_SET_W-1:0]   slc_set;
    logic [SLC_WAY_W-1:0]   slc_way;
    // SN request sent at once
    logic                   sn_now;
    req_opcode_e            sn_opcode;
    logic                   sn_dwt;
    logic                   sn_direct;         // ReturnNID and ReturnTxnID are the requester's
    // CMO part
    logic                   cmo_down;          // the CMO reaches memory
    logic                   cmo_gather;        // dirty data and the CMO go down once all is in
    logic                   cmo_write_now;     // the DWT write sent at once is the write down
    logic                   cmo_combined;      // write down in the combined form
    req_opcode_e            cmo_opcode;        // CMO sent alone
    logic                   cmo_slc_clean;     // merged line written into the SLC copy left clean
    logic                   cmo_dirty_home;    // dirty SLC copy read at the pass goes down
    logic                   cmo_poison_copy;   // poisoned SLC copy kept until data replaces it
    logic                   cmo_poisoned;      // CMO responses carry the poison RespErr
    logic                   comp_wait_write;   // Comp of a dataless CMO waits for the write down
    logic                   comp_wait_cmo;     // and for the SN's answer to the CMO
    logic                   comp_persist;      // Comp goes as CompPersist
    logic                   cmo_persist;       // CompCMO goes as CompPersist
  } pass_result_t;

  // More severe of two RespErr values (NDERR, DERR, then EXOKAY or OK)
  function automatic resp_err_e worse_resp_err(input resp_err_e a, input resp_err_e b);
    return (a > b) ? a : b;
  endfunction

  // Combined write and CMO, Full or Ptl
  function automatic req_opcode_e write_with_cmo(input req_opcode_e cmo, input logic full);
    unique case (cmo)
      CLEAN_SHARED:  return full ? WRITE_NO_SNP_FULL_CLEAN_SH : WRITE_NO_SNP_PTL_CLEAN_SH;
      CLEAN_INVALID: return full ? WRITE_NO_SNP_FULL_CLEAN_INV : WRITE_NO_SNP_PTL_CLEAN_INV;
      CLEAN_INVALID_POPA: begin
        return full ? WRITE_NO_SNP_FULL_CLEAN_INV_POPA : WRITE_NO_SNP_PTL_CLEAN_INV_POPA;
      end
      CLEAN_SHARED_PERSIST_SEP: begin
        return full ? WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP : WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP;
      end
      default:       return full ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL;
    endcase
  endfunction

  // Ptl form of a Full WriteNoSnp, plain or combined
  function automatic req_opcode_e partial_form(input req_opcode_e opcode);
    unique case (opcode)
      WRITE_NO_SNP_FULL:                  return WRITE_NO_SNP_PTL;
      WRITE_NO_SNP_FULL_CLEAN_SH:         return WRITE_NO_SNP_PTL_CLEAN_SH;
      WRITE_NO_SNP_FULL_CLEAN_INV:        return WRITE_NO_SNP_PTL_CLEAN_INV;
      WRITE_NO_SNP_FULL_CLEAN_INV_POPA:   return WRITE_NO_SNP_PTL_CLEAN_INV_POPA;
      WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP: return WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP;
      default:                            return opcode;
    endcase
  endfunction

  // Request to the subordinate requester
  typedef struct packed {
    logic [DBUF_LINE_W-1:0] owner;          // tracker entry, or the victim-buffer line
    req_opcode_e            opcode;         // READ_NO_SNP or a WRITE_NO_SNP form
    logic                   do_dwt;
    logic                   direct;
    logic [ADDR_W-1:0]      addr;
    logic [SIZE_W-1:0]      size;
    logic                   ns;
    mem_attr_t              mem_attr;
    logic [QOS_W-1:0]       qos;
    logic [NODE_ID_W-1:0]   return_nid;
    logic [TXN_ID_W-1:0]    return_txn_id;
    tag_op_e                tag_op;
  } sn_req_t;

  // Event from the subordinate requester on SN RXRSP
  typedef enum logic [1:0] {
    SN_EVENT_COMP      = 2'd0,  // Comp or CompDBIDResp for a write, Comp for Write Zero
    SN_EVENT_DBID      = 2'd1,  // SnNotice for a DBIDResp sent to the requester
    SN_EVENT_COMP_DATA = 2'd2,  // SnNotice for direct CompData
    SN_EVENT_PERSIST   = 2'd3
  } sn_event_e;

  // Request to the SLC data array
  typedef struct packed {
    logic                   write;
    logic [SLC_SET_W-1:0]   set;
    logic [SLC_WAY_W-1:0]   way;
    logic [DBUF_LINE_W-1:0] line;
  } slc_req_t;

  // SF change a pass makes
  typedef enum logic [2:0] {
    SF_KEEP,
    SF_OWNER,        // requester becomes the only holder and owner
    SF_ADD,          // requester added as a sharer
    SF_REMOVE_SELF,
    SF_REMOVE_ENTRY
  } sf_action_e;

  // SLC tag change a pass makes
  typedef enum logic [2:0] {
    TAG_KEEP,
    TAG_TOUCH,
    TAG_HIT_DIRTY,
    TAG_HIT_INVALID,
    TAG_HIT_CLEAN,
    TAG_HIT_POISON,
    TAG_ALLOCATE      // victim way, state from alloc_state
  } tag_action_e;

  // Responses a flow entry offers to TXRSP, one at a time
  typedef enum logic [2:0] {
    OFFER_DBID_ORD,
    OFFER_RECEIPT,
    OFFER_DBID,
    OFFER_COMP_DBID,
    OFFER_COMP,
    OFFER_CMO,
    OFFER_PERSIST,
    OFFER_TAG_MATCH
  } offer_e;

  // Flow state of one tracker entry
  typedef struct packed {
    logic                 active;
    resp_err_e            resp_err;
    resp_err_e            sn_err;
    logic                 owe_receipt;
    logic                 owe_dbid;
    logic                 owe_comp_dbid;
    logic                 owe_comp;
    logic                 owe_cmo;
    logic                 owe_persist;
    logic                 owe_tag_match;     // TagMatch after an aborted SN wait
    logic                 owe_data;
    logic [2:0]           comp_resp;
    resp_e                data_resp;
    logic                 comp_after_sn;
    logic                 ordered;
    logic                 dbid_sent;
    logic                 comp_sent;
    logic                 data_sent;
    logic                 expect_data;
    logic [1:0]           beat_seen;
    logic [1:0]           beat_cancel;
    logic                 copy_back;
    resp_e                copy_back_resp;
    logic                 expect_ack;
    logic                 ack_seen;
    read_source_e         read_source;
    logic                 read_in;
    logic                 fill;
    place_e               place;
    logic                 placed;
    logic                 allocated;
    logic                 zero_fill;
    logic                 act_zero;
    logic                 zero_in;           // zero line written into the buffer line
    logic [SLC_SET_W-1:0] slc_set;
    logic [SLC_WAY_W-1:0] slc_way;
    req_opcode_e          sn_opcode;
    logic                 sn_dwt;
    logic                 sn_direct;
    logic                 sn_sent;
    logic [TXN_ID_W-1:0]  sn_txn_id;
    logic                 act_sn;
    logic                 act_slc;
    logic                 act_slc_write;
    logic                 act_second;
    logic                 second_place;
    logic                 second_in_flight;
    logic                 wait_sn_comp;
    logic                 wait_sn_read;
    logic                 wait_direct;
    logic                 wait_sn_data;
    logic                 wait_reissue;       // failed write of Home's data sent again
    logic                 wait_slc;
    logic                 wait_dat;
    logic                 act_snoop;
    logic                 wait_snoop;
    snp_opcode_e          snoop_opcode;
    logic [RN_MAX-1:0]    snoop_targets;
    logic                 snoop_ret_to_src;
    logic                 snoop_pass_dirty;
    logic                 snoop_kept_full;   // whole line of dirty snoop data in the buffer
    logic                 snoop_kept;        // dirty snoop data not yet placed
    logic                 slc_poisoned;
    logic                 second_placing;
    logic                 place_after_undo;
    logic                 cmo_down;
    logic                 cmo_gather;
    logic                 cmo_combined;
    req_opcode_e          cmo_opcode;
    logic                 cmo_slc_clean;
    logic                 cmo_dirty_home;
    logic                 cmo_poison_copy;
    logic                 cmo_poisoned;
    logic                 cmo_snoop_dirty;
    logic                 cmo_snoop_clean;    // clean snoop data, not data of the flow
    logic                 cmo_poison_pass;    // place pass over the poisoned copy requested
    logic                 cmo_write_wait;     // write down in flight
    logic                 cmo_alone_pending;
    logic                 cmo_alone_wait;
    logic                 write_down_done;
    logic                 cmo_down_done;
    logic                 comp_wait_write;
    logic                 comp_wait_cmo;
    logic                 comp_persist;
    logic                 cmo_persist;
    logic                 sn_failed;          // SN error or aborted wait, so nothing is filled
    logic                 receipt_noted;      // ReadReceipt owed or sent for this allocation
    logic                 leaving;            // released, tracker entry not yet free
  } flow_state_t;

  // Messages a request waits for
  typedef struct packed {
    logic read_data;       // two CompData beats through Home
    logic data_notice;
    logic dbid;            // DBID response to Home, then write data from the buffer
    logic dbid_notice;
    logic comp;
    logic comp_cmo;
    logic persist_notice;
  } expect_t;

  // Messages a request has received, and its write data progress
  typedef struct packed {
    logic [BEATS_PER_LINE-1:0] beats;
    logic                      data_notice;
    logic                      dbid;
    logic                      dbid_notice;
    logic                      comp;
    logic                      comp_cmo;
    logic                      persist_notice;
    logic                      data_started;  // steers the write data sequencer only
    logic                      data_sent;
  } slot_got_t;

  // What a slot keeps of its request, enough to send it again
  typedef struct packed {
    logic [DBUF_LINE_W-1:0]   owner;
    logic [LINE_ADDR_W-1:0]   line;
    logic [LINE_OFFSET_W-1:0] offset;
    req_opcode_e              opcode;
    logic                     do_dwt;
    logic                     direct;         // ReturnNID and ReturnTxnID are the requester's
    logic [SIZE_W-1:0]        size;
    logic                     ns;
    mem_attr_t                mem_attr;
    logic [QOS_W-1:0]         qos;
    logic [NODE_ID_W-1:0]     return_nid;
    logic [TXN_ID_W-1:0]      return_txn_id;
    tag_op_e                  tag_op;
    logic                     reissue;        // second attempt of a failed write
  } slot_info_t;

  function automatic expect_t expect_of(input req_opcode_e opcode, input logic dwt,
                                        input logic direct);
    expect_t expected;
    logic read;
    logic combined;
    logic write_data;

    read = (opcode == READ_NO_SNP);
    combined = opcode inside {WRITE_NO_SNP_PTL_CLEAN_INV, WRITE_NO_SNP_PTL_CLEAN_SH,
        WRITE_NO_SNP_FULL_CLEAN_INV, WRITE_NO_SNP_FULL_CLEAN_SH, WRITE_NO_SNP_PTL_CLEAN_INV_POPA,
        WRITE_NO_SNP_FULL_CLEAN_INV_POPA, WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
        WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP};
    write_data = combined || (opcode inside {WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL, WRITE_NO_SNP_DEF});

    expected.read_data = read && !direct;
    expected.data_notice = read && direct;
    expected.dbid = write_data && !dwt;
    expected.dbid_notice = write_data && dwt;
    expected.comp = !read;
    expected.comp_cmo = combined;
    expected.persist_notice = opcode inside {WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
        WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP, CLEAN_SHARED_PERSIST_SEP};
    return expected;
  endfunction

  // Protocol error record of a message dropped at a receiver
  function automatic err_report_t protocol_report(
      input logic [LINE_ADDR_W-1:0] line, input logic [NODE_ID_W-1:0] source,
      input logic [TXN_ID_W-1:0] txn_id, input proto_reason_e reason, input rx_channel_e channel);
    err_report_t report;
    report.err_type = ERR_PROTOCOL;
    report.severity = SEV_INFO;
    report.addr     = {line, LINE_OFFSET_W'(0)};
    report.source   = source;
    report.syndrome = {channel, reason, txn_id};
    return report;
  endfunction

endpackage
