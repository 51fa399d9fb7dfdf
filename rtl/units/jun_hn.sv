// Top level of the Juniata-HN home node slice.
module jun_hn
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type req_flit_t = jun_pkg::req_flit_t,
    parameter type rsp_flit_t = jun_pkg::rsp_flit_t,
    parameter type dat_flit_t = jun_pkg::dat_flit_t,
    parameter type snp_flit_t = jun_pkg::snp_flit_t
) (
    input logic clk,
    input logic rst_n,

    // RN channels
    input  logic      rxreq_flit_valid,
    input  req_flit_t rxreq_flit,
    output logic      rxreq_credit_return,
    input  logic      rxrsp_flit_valid,
    input  rsp_flit_t rxrsp_flit,
    output logic      rxrsp_credit_return,
    input  logic      rxdat_flit_valid,
    input  dat_flit_t rxdat_flit,
    output logic      rxdat_credit_return,
    output logic      txrsp_flit_valid,
    output rsp_flit_t txrsp_flit,
    input  logic      txrsp_credit_return,
    output logic      txdat_flit_valid,
    output dat_flit_t txdat_flit,
    input  logic      txdat_credit_return,
    output logic      txsnp_flit_valid,
    output snp_flit_t txsnp_flit,
    input  logic      txsnp_credit_return,

    // SN channels
    output logic      sn_txreq_flit_valid,
    output req_flit_t sn_txreq_flit,
    input  logic      sn_txreq_credit_return,
    output logic      sn_txdat_flit_valid,
    output dat_flit_t sn_txdat_flit,
    input  logic      sn_txdat_credit_return,
    input  logic      sn_rxrsp_flit_valid,
    input  rsp_flit_t sn_rxrsp_flit,
    output logic      sn_rxrsp_credit_return,
    input  logic      sn_rxdat_flit_valid,
    input  dat_flit_t sn_rxdat_flit,
    output logic      sn_rxdat_credit_return,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq_err
);

  localparam int unsigned VictimIndexWidth = $clog2(SF_VICTIM_MAX);
  localparam int unsigned EvictIndexWidth = $clog2(EVICT_MAX);
  localparam int unsigned VictimCountWidth = $clog2(SF_VICTIM_MAX + 1);
  localparam int unsigned EvictCountWidth = $clog2(EVICT_MAX + 1);
  localparam int unsigned SlcDoneSlots = CFG.slc_data_banks + 1;
  localparam int unsigned DbufSlots = 8;
  localparam int unsigned CheckWidth = secded_check_width(WORD_W + 1);
  localparam int unsigned SnFreeWidth = SN_SLOT_W + 1;
  localparam int unsigned LiveWidth = ENTRY_W + 1;
  localparam int unsigned IrqBits = 18;
  localparam int unsigned CeCounters = 4;
  localparam int unsigned RecordIndexWidth = 4;
  localparam int unsigned ErrTypes = 2 ** $bits(err_type_e);

  // Error reports that already come as records: rxreq, wflow, snp and sn
  localparam int unsigned RxreqReports = 1;
  localparam int unsigned WflowReports = 5;
  localparam int unsigned SnpReports = 3;
  localparam int unsigned SnReports = 4;
  localparam int unsigned PassReports = RxreqReports + WflowReports + SnpReports + SnReports;
  localparam int unsigned Reports = PassReports + 4 + DbufSlots;

  // RESET
  logic sync_rst_n;

  jun_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(sync_rst_n)
  );

  // REGISTER OUTPUTS
  mode_t mode;
  alloc_policy_t alloc_policy;
  logic [7:0] qos_reserve[QOS_CLASSES];
  logic [15:0] wdog_tick;
  logic [15:0] wdog_limit;
  logic [31:0] resperr_map;
  logic [23:0] scrub_interval;
  logic parity_poison;
  logic sn_error_poison;

  // TRACKER AND INGRESS
  logic init_done;
  logic pipe_init_done;
  logic data_init_done;

  logic alloc_valid;
  alloc_req_t alloc_req;
  logic [ENTRY_W-1:0] alloc_entry;
  logic release_valid;
  logic [ENTRY_W-1:0] release_entry;
  logic released_valid;
  logic [CLASS_W-1:0] released_class;

  logic [TRACKER_MAX-1:0] entry_valid;
  req_info_t [TRACKER_MAX-1:0] entry_info;
  req_info_t entry_info_array[TRACKER_MAX];
  // The class of an entry is read back from its request, so this copy has no reader.
  // verilator lint_off UNUSEDSIGNAL
  logic [TRACKER_MAX-1:0][CLASS_W-1:0] entry_class;
  // verilator lint_on UNUSEDSIGNAL

  logic rxreq_rsp_valid;
  logic rxreq_rsp_ready;
  rsp_flit_t rxreq_rsp_flit;
  logic rxreq_err_valid;
  err_report_t rxreq_err_report;
  logic retry_busy;
  // The event registers count their own pulses, so the ingress counters have no reader.
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] request_count;
  logic [31:0] retry_count;
  logic [31:0] grant_count;
  logic [31:0] credit_return_count;
  // verilator lint_on UNUSEDSIGNAL

  logic [TRACKER_MAX-1:0] dbid_ord_request;
  logic dbid_ord_sent_valid;
  logic [ENTRY_W-1:0] dbid_ord_sent_entry;
  logic [TRACKER_MAX-1:0] stream_pred_observed;
  logic observed_valid;
  logic [ENTRY_W-1:0] observed_entry;

  logic [TRACKER_MAX-1:0] second_pass_request;
  pass_kind_e [TRACKER_MAX-1:0] second_pass_kind;
  logic second_pass_grant_valid;
  logic [ENTRY_W-1:0] second_pass_grant_entry;

  logic pass_count;
  logic idle_count;
  logic hazard_stall_count;

  // REQUEST PIPELINE
  logic pass_valid;
  pass_req_t pass_req;
  excl_result_t excl_result;
  logic excl_update;
  logic [CFG.sf_ways-1:0] sf_held_ways;
  logic [CFG.slc_ways-1:0] slc_held_ways;

  logic sf_lookup_valid;
  sf_lookup_t sf_lookup;
  logic sf_victim_match;
  logic [VictimIndexWidth-1:0] sf_victim_match_index;
  logic tag_lookup_valid;
  tag_lookup_t tag_lookup;
  logic tag_evict_match;
  logic [EvictIndexWidth-1:0] tag_evict_match_index;

  logic sf_cmd_write;
  logic sf_cmd_touch;
  logic [SF_WAY_W-1:0] sf_cmd_way;
  sf_way_t sf_cmd_entry;
  logic sf_cmd_victim_push;
  logic sf_cmd_victim_replay;
  logic sf_cmd_replay_wait_evict;
  logic [EvictIndexWidth-1:0] sf_cmd_replay_evict_index;

  logic tag_cmd_write;
  logic tag_cmd_touch;
  logic [SLC_WAY_W-1:0] tag_cmd_way;
  slc_state_e tag_cmd_state;
  // The tag unit stores the pass's own line, so the decision's copy has no reader.
  // verilator lint_off UNUSEDSIGNAL
  logic [LINE_ADDR_W-1:0] tag_cmd_line;
  // verilator lint_on UNUSEDSIGNAL
  logic tag_cmd_evict_push;

  logic pass_done_valid;
  pass_kind_e pass_done_kind;
  logic [ENTRY_W-1:0] pass_done_entry;
  logic pass_done_replay;
  logic pass_done_blocked;
  logic pass_done_blocked_evict;
  logic [EvictIndexWidth-1:0] pass_done_blocked_index;
  logic pass_done_sf_held_valid;
  logic [SF_SET_W-1:0] pass_done_sf_set;
  logic [SF_WAY_W-1:0] pass_done_sf_way;
  logic pass_done_slc_held_valid;
  logic [SLC_SET_W-1:0] pass_done_slc_set;
  logic [SLC_WAY_W-1:0] pass_done_slc_way;
  logic result_valid;
  pass_result_t result;

  // SF VICTIM BUFFER
  // The count duplicates the valid bits, which are what the tracker and status read.
  // verilator lint_off UNUSEDSIGNAL
  logic [VictimCountWidth-1:0] sf_victim_count;
  // verilator lint_on UNUSEDSIGNAL
  logic sf_victim_full;
  logic [CFG.sf_victim_depth-1:0] sf_victim_valid;
  logic [CFG.sf_victim_depth-1:0][LINE_ADDR_W-1:0] sf_victim_line;
  // Snoop targets already name the owner, so its copy here has no reader yet.
  // verilator lint_off UNUSEDSIGNAL
  logic [CFG.sf_victim_depth-1:0] sf_victim_owner_valid;
  logic [CFG.sf_victim_depth-1:0][RN_ID_W-1:0] sf_victim_owner;
  // verilator lint_on UNUSEDSIGNAL
  logic [CFG.sf_victim_depth-1:0] sf_victim_free;
  logic [CFG.sf_victim_depth-1:0] sf_victim_pass_request;
  logic sf_victim_pass_grant_valid;
  logic [VictimIndexWidth-1:0] sf_victim_pass_grant_index;
  logic victim_release_valid;
  logic [VictimIndexWidth-1:0] victim_release_index;

  logic victim_snoop_valid;
  logic victim_snoop_ready;
  logic [LINE_ADDR_W-1:0] victim_snoop_line;
  logic [RN_MAX-1:0] victim_snoop_targets;
  snp_opcode_e victim_snoop_opcode;
  logic [DBUF_LINE_W-1:0] victim_snoop_id;
  logic victim_done_valid;
  logic [DBUF_LINE_W-1:0] victim_done_id;
  logic victim_done_dirty;

  logic sf_error_valid;
  err_type_e sf_error_type;
  // The set is implied by the line address.
  // verilator lint_off UNUSEDSIGNAL
  logic [SF_SET_W-1:0] sf_error_set;
  // verilator lint_on UNUSEDSIGNAL
  logic [SF_WAY_W-1:0] sf_error_way;
  logic [7:0] sf_error_syndrome;
  logic [LINE_ADDR_W-1:0] sf_error_line;

  // SLC EVICTION QUEUE
  // The count and full flag duplicate the valid bits, apart from the pass input.
  // verilator lint_off UNUSEDSIGNAL
  logic [EvictCountWidth-1:0] evict_count;
  logic [CFG.evict_depth-1:0][SLC_SET_W-1:0] evict_set;
  logic [CFG.evict_depth-1:0][SLC_WAY_W-1:0] evict_way;
  logic [CFG.evict_depth-1:0] evict_unread;
  // verilator lint_on UNUSEDSIGNAL
  logic evict_full;
  logic evict_nearly_full;
  logic [CFG.evict_depth-1:0] evict_valid;
  logic [CFG.evict_depth-1:0][LINE_ADDR_W-1:0] evict_line;
  logic [CFG.evict_depth-1:0] evict_free;

  logic victim_read_valid;
  logic victim_read_ready;
  logic [SLC_SET_W-1:0] victim_read_set;
  logic [SLC_WAY_W-1:0] victim_read_way;
  logic [DBUF_LINE_W-1:0] victim_read_buffer_line;
  logic victim_read_done_valid;
  logic [DBUF_LINE_W-1:0] victim_read_done_buffer_line;

  logic evict_write_valid;
  logic evict_write_ready;
  logic [EvictIndexWidth-1:0] evict_write_index;
  logic [LINE_ADDR_W-1:0] evict_write_line;
  logic evict_write_reissue;
  logic evict_done_valid;
  logic [EvictIndexWidth-1:0] evict_done_index;
  logic evict_done_error;
  err_report_t evict_done_report;
  err_report_t sn_put_back_report;
  logic putback_outcome_valid;
  logic [EvictIndexWidth-1:0] putback_outcome_index;
  logic putback_outcome_dropped;
  logic putback_outcome_owner;
  logic [CFG.evict_depth-1:0] putback_request;
  logic putback_grant_valid;
  logic [EvictIndexWidth-1:0] putback_grant_index;
  logic victim_read_putback;
  logic putback_store_done_valid;
  logic [DBUF_LINE_W-1:0] putback_store_done_buffer_line;
  logic owner_putback_storing;
  logic owner_putback_write_done;
  logic owner_putback_done;

  logic tag_error_valid;
  // The tag unit reports one type only.
  // verilator lint_off UNUSEDSIGNAL
  err_type_e tag_error_type;
  logic [SLC_SET_W-1:0] tag_error_set;
  // verilator lint_on UNUSEDSIGNAL
  logic tag_error_uncorrectable;
  logic [SLC_WAY_W-1:0] tag_error_way;
  logic [7:0] tag_error_syndrome;
  logic [LINE_ADDR_W-1:0] tag_error_line;

  // SLC DATA
  logic slc_req_valid;
  logic slc_req_ready;
  logic slc_req_write;
  logic [SLC_SET_W-1:0] slc_req_set;
  logic [SLC_WAY_W-1:0] slc_req_way;
  logic [DBUF_LINE_W-1:0] slc_req_line;
  logic flow_slc_req_valid;
  logic flow_slc_req_ready;
  logic flow_slc_req_write;
  logic [SLC_SET_W-1:0] flow_slc_req_set;
  logic [SLC_WAY_W-1:0] flow_slc_req_way;
  logic [DBUF_LINE_W-1:0] flow_slc_req_line;
  logic [CFG.slc_data_banks-1:0] slc_bank_room;
  logic [SlcDoneSlots-1:0] slc_done_valid;
  logic [SlcDoneSlots-1:0] flow_slc_done_valid;
  logic [SlcDoneSlots-1:0] owner_store_done;
  logic [SlcDoneSlots-1:0][DBUF_LINE_W-1:0] slc_done_line;
  logic [SlcDoneSlots-1:0] slc_done_write;
  logic [SlcDoneSlots-1:0] slc_done_uncorrectable;

  logic slc_fill_valid;
  logic slc_fill_ready;
  dbuf_write_t slc_fill;
  logic slc_store_req_valid;
  logic slc_store_req_ready;
  logic [DBUF_LINE_W-1:0] slc_store_req_line;
  logic slc_store_req_beat;
  logic slc_store_rsp_valid;
  dbuf_beat_t slc_store_rsp;
  dbuf_beat_t slc_store_rsp_upper;

  logic data_error_valid;
  err_type_e data_error_type;
  // The record names the line through the buffer line of the read.
  // verilator lint_off UNUSEDSIGNAL
  logic [SLC_SET_W-1:0] data_error_set;
  logic [SLC_WAY_W-1:0] data_error_way;
  // verilator lint_on UNUSEDSIGNAL
  logic [DBUF_LINE_W-1:0] data_error_line;
  logic data_error_scrub;
  logic data_error_beat;
  logic [WORDS_PER_BEAT-1:0] data_error_words;
  logic [CheckWidth-1:0] data_error_syndrome;

  // DATA BUFFER
  logic own_write_valid;
  dbuf_write_t own_write;
  logic zero_line_valid;
  logic [ENTRY_W-1:0] zero_line_entry;
  logic zero_line_done;
  logic rxdat_write_valid;
  dbuf_write_t rxdat_write;
  logic rxdat_write_ready;
  logic sn_rxdat_write_valid;
  dbuf_write_t sn_rxdat_write;
  logic sn_rxdat_write_ready;
  logic [DBUF_LINES_MAX-1:0] dbuf_full;

  logic txdat_read_valid;
  logic txdat_read_ready;
  logic [DBUF_LINE_W-1:0] txdat_read_line;
  // TXDAT takes its line a fixed two cycles after the request.
  // verilator lint_off UNUSEDSIGNAL
  logic txdat_read_rsp_valid;
  // verilator lint_on UNUSEDSIGNAL
  dbuf_beat_t txdat_read_data;
  dbuf_beat_t txdat_read_data_upper;
  logic sn_read_valid;
  logic sn_read_ready;
  logic [DBUF_LINE_W-1:0] sn_read_line;
  logic sn_read_beat;
  logic sn_read_rsp_valid;
  dbuf_beat_t sn_read_data;

  logic [DbufSlots-1:0] dbuf_error_valid;
  err_type_e [DbufSlots-1:0] dbuf_error_type;
  logic [DbufSlots-1:0][DBUF_LINE_W-1:0] dbuf_error_line;
  logic [DbufSlots-1:0] dbuf_error_beat;
  logic [DbufSlots-1:0][WORDS_PER_BEAT-1:0] dbuf_error_words;
  logic [DbufSlots-1:0][CheckWidth-1:0] dbuf_error_syndrome;

  // RN MESSAGES AND SNOOPS
  logic ack_valid;
  rsp_flit_t ack_flit;
  logic wdata_valid;
  dat_flit_t wdata_flit;
  logic snp_valid;
  logic snp_ready;
  snp_flit_t snp_flit;
  // Transaction snoops
  logic snoop_req_valid;
  logic snoop_req_ready;
  logic [ENTRY_W-1:0] snoop_req_entry;
  snp_opcode_e snoop_req_opcode;
  logic [RN_MAX-1:0] snoop_req_targets;
  logic [LINE_ADDR_W-1:0] snoop_req_line;
  logic snoop_req_ns;
  logic [QOS_W-1:0] snoop_req_qos;
  logic snoop_req_ret_to_src;
  logic snoop_done_valid;
  logic [ENTRY_W-1:0] snoop_done_entry;
  logic snoop_done_data;
  logic snoop_done_dirty;
  logic snoop_done_partial;
  logic snoop_done_poisoned;
  logic [TRACKER_MAX-1:0] snoop_full;
  place_pass_e [TRACKER_MAX-1:0] place_pass;
  // The responder, the states left and the Resp check are reported by the snoop engine itself.
  // verilator lint_off UNUSEDSIGNAL
  logic [RN_ID_W-1:0] snoop_done_data_rn;
  logic [RN_MAX-1:0] snoop_done_kept;
  logic snoop_done_error;
  // verilator lint_on UNUSEDSIGNAL
  // The watchdog takes snoop waits from the flow entries and the back-invalidation handshakes,
  // so the snoop engine's own list of outstanding snoops is not read.
  // verilator lint_off UNUSEDSIGNAL
  logic [TRACKER_MAX+SF_VICTIM_MAX-1:0] snoop_waiting;
  // verilator lint_on UNUSEDSIGNAL

  // TX REQUESTS
  logic [TRACKER_MAX-1:0] rsp_request;
  rsp_opcode_e rsp_opcode[TRACKER_MAX];
  resp_err_e rsp_resp_err[TRACKER_MAX];
  logic [2:0] rsp_resp[TRACKER_MAX];
  logic rsp_grant_valid;
  logic [ENTRY_W-1:0] rsp_grant_entry;
  logic [TRACKER_MAX-1:0] dat_request;
  resp_e dat_resp[TRACKER_MAX];
  resp_err_e dat_resp_err[TRACKER_MAX];
  logic dat_grant_valid;
  logic [ENTRY_W-1:0] dat_grant_entry;
  logic dat_done_valid;
  logic [ENTRY_W-1:0] dat_done_entry;

  // SUBORDINATE REQUESTER
  logic sn_req_valid;
  logic sn_req_ready;
  logic [TXN_ID_W-1:0] sn_req_txn_id;
  sn_req_t sn_req;
  logic sn_event_valid;
  logic [DBUF_LINE_W-1:0] sn_event_owner;
  logic sn_event_comp;
  logic sn_done_persist_notice;
  logic sn_done_comp_arrived;
  logic sn_ack_live;
  logic [LINE_ADDR_W-1:0] sn_ack_line;
  logic sn_retry_valid;
  logic [DBUF_LINE_W-1:0] sn_retry_owner;
  resp_err_e sn_retry_resp_err;
  logic sn_retry_aborted;
  logic sn_put_back_valid;
  logic [DBUF_LINE_W-1:0] sn_put_back_owner;
  logic [LINE_ADDR_W-1:0] sn_put_back_line;
  // The flow sequencer has these from the SN events, and jun_sn logs data faults itself. The
  // DBID and CompCMO flags of an event serve the checks in jun_sn.
  // verilator lint_off UNUSEDSIGNAL
  logic sn_event_data_fault;
  logic sn_event_comp_cmo;
  logic sn_event_dbid;
  logic sn_done_comp;
  logic sn_done_comp_cmo;
  logic sn_done_data_fault;
  logic sn_done_put_back;
  // verilator lint_on UNUSEDSIGNAL
  logic sn_done_aborted;
  logic sn_done_dbid_notice;
  logic sn_done_data_notice;
  resperr_map_t flow_resperr_map;
  logic [DBUF_LINES_MAX-1:0] dbuf_poisoned;
  logic abort_poison_valid;
  logic [DBUF_LINE_W-1:0] abort_poison_line;
  logic merge_poison_valid;
  logic [DBUF_LINE_W-1:0] merge_poison_line;
  logic [TRACKER_MAX-1:0][RN_WAIT_KINDS-1:0] rn_wait_start;
  logic [TRACKER_MAX-1:0][RN_WAIT_KINDS-1:0] rn_wait_stop;
  logic sn_event_dbid_notice;
  logic sn_event_data_notice;
  logic sn_event_persist_notice;
  resp_err_e sn_event_resp_err;
  sn_event_e sn_event_kind;
  logic sn_event_owner_known;
  logic sn_done_valid;
  logic [DBUF_LINE_W-1:0] sn_done_owner;
  resp_err_e sn_done_resp_err;
  logic sn_done_read_data;
  logic [CFG.sn_slots-1:0] sn_wait_start;
  logic [CFG.sn_slots-1:0] sn_wait_stop;
  logic [CFG.sn_slots-1:0] sn_wait_abort;
  logic [SnFreeWidth-1:0] sn_free_slots;

  // ERROR REPORTS
  logic [WflowReports-1:0] wflow_err_valid;
  err_report_t wflow_err_report[WflowReports];
  logic [SnpReports-1:0] snp_err_valid;
  err_report_t [SnpReports-1:0] snp_err_report;
  logic [SnReports-1:0] sn_err_valid;
  err_report_t [SnReports-1:0] sn_err_report;
  logic [PassReports-1:0] record_valid;
  err_report_t [PassReports-1:0] record_report;
  logic [Reports-1:0] report_valid;
  err_report_t [Reports-1:0] report;

  // INIT
  // Credits are given only once the pipeline sweep and the data-array sweep have both ended.
  assign init_done = pipe_init_done && data_init_done;

  // INGRESS
  jun_rxreq #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_rxreq (
      .clk                (clk),
      .rst_n              (sync_rst_n),
      .init_done          (init_done),
      .rxreq_flit_valid   (rxreq_flit_valid),
      .rxreq_flit         (rxreq_flit),
      .rxreq_credit_return(rxreq_credit_return),
      .reserved           (qos_reserve),
      .alloc_valid        (alloc_valid),
      .alloc_req          (alloc_req),
      .alloc_entry        (alloc_entry),
      .release_valid      (released_valid),
      .release_class      (released_class),
      .rsp_valid          (rxreq_rsp_valid),
      .rsp_ready          (rxreq_rsp_ready),
      .rsp_flit           (rxreq_rsp_flit),
      .pass_valid         (pass_valid),
      .pass_req           (pass_req),
      .entry_info         (entry_info),
      .excl_result        (excl_result),
      .excl_update        (excl_update),
      .err_valid          (rxreq_err_valid),
      .err_report         (rxreq_err_report),
      .retry_busy         (retry_busy),
      .request_count      (request_count),
      .retry_count        (retry_count),
      .grant_count        (grant_count),
      .credit_return_count(credit_return_count)
  );

  // TRACKER
  jun_pocq #(
      .CFG      (CFG),
      .COUNTER_W(1)
  ) u_pocq (
      .clk                       (clk),
      .rst_n                     (sync_rst_n),
      .alloc_valid               (alloc_valid),
      .alloc_req                 (alloc_req),
      .alloc_entry               (alloc_entry),
      .release_valid             (release_valid),
      .release_entry             (release_entry),
      .released_valid            (released_valid),
      .released_class            (released_class),
      .entry_valid               (entry_valid),
      .entry_info                (entry_info),
      .entry_class               (entry_class),
      .dbid_ord_request          (dbid_ord_request),
      .dbid_ord_sent_valid       (dbid_ord_sent_valid),
      .dbid_ord_sent_entry       (dbid_ord_sent_entry),
      .stream_pred_observed      (stream_pred_observed),
      .observed_valid            (observed_valid),
      .observed_entry            (observed_entry),
      .sf_victim_valid           (sf_victim_valid),
      .sf_victim_line            (sf_victim_line),
      .sf_victim_free            (sf_victim_free),
      .sf_victim_pass_request    (sf_victim_pass_request),
      .sf_victim_pass_grant_valid(sf_victim_pass_grant_valid),
      .sf_victim_pass_grant_index(sf_victim_pass_grant_index),
      .evict_valid               (evict_valid),
      .evict_line                (evict_line),
      .evict_free                (evict_free),
      .putback_request           (putback_request),
      .putback_grant_valid       (putback_grant_valid),
      .putback_grant_index       (putback_grant_index),
      .second_pass_request       (second_pass_request),
      .second_pass_kind          (second_pass_kind),
      .second_pass_grant_valid   (second_pass_grant_valid),
      .second_pass_grant_entry   (second_pass_grant_entry),
      .pass_valid                (pass_valid),
      .pass_req                  (pass_req),
      .init_done                 (pipe_init_done),
      .pass_done_valid           (pass_done_valid),
      .pass_done_kind            (pass_done_kind),
      .pass_done_entry           (pass_done_entry),
      .pass_done_replay          (pass_done_replay),
      .pass_done_blocked         (pass_done_blocked),
      .pass_done_blocked_evict   (pass_done_blocked_evict),
      .pass_done_blocked_index   (pass_done_blocked_index),
      .pass_done_sf_held_valid   (pass_done_sf_held_valid),
      .pass_done_sf_set          (pass_done_sf_set),
      .pass_done_sf_way          (pass_done_sf_way),
      .pass_done_slc_held_valid  (pass_done_slc_held_valid),
      .pass_done_slc_set         (pass_done_slc_set),
      .pass_done_slc_way         (pass_done_slc_way),
      .sf_held_ways              (sf_held_ways),
      .slc_held_ways             (slc_held_ways),
      .pass_count                (pass_count),
      .idle_count                (idle_count),
      .hazard_stall_count        (hazard_stall_count)
  );

  for (genvar e = 0; e < TRACKER_MAX; e++) begin : gen_entry_info
    assign entry_info_array[e] = entry_info[e];
  end

  // SNOOP FILTER
  jun_sf #(
      .CFG(CFG)
  ) u_sf (
      .clk                    (clk),
      .rst_n                  (sync_rst_n),
      .pass_valid             (pass_valid),
      .pass_req               (pass_req),
      .held_ways              (sf_held_ways),
      .lookup_valid           (sf_lookup_valid),
      .lookup                 (sf_lookup),
      .victim_match           (sf_victim_match),
      .victim_match_index     (sf_victim_match_index),
      .cmd_write              (sf_cmd_write),
      .cmd_touch              (sf_cmd_touch),
      .cmd_way                (sf_cmd_way),
      .cmd_entry              (sf_cmd_entry),
      .cmd_victim_push        (sf_cmd_victim_push),
      .cmd_victim_replay      (sf_cmd_victim_replay),
      .cmd_replay_wait_evict  (sf_cmd_replay_wait_evict),
      .cmd_replay_evict_index (sf_cmd_replay_evict_index),
      .error_valid            (sf_error_valid),
      .error_type             (sf_error_type),
      .error_set              (sf_error_set),
      .error_way              (sf_error_way),
      .error_syndrome         (sf_error_syndrome),
      .error_line             (sf_error_line),
      .victim_count           (sf_victim_count),
      .victim_full            (sf_victim_full),
      .victim_valid           (sf_victim_valid),
      .victim_line            (sf_victim_line),
      .victim_owner_valid     (sf_victim_owner_valid),
      .victim_owner           (sf_victim_owner),
      .victim_free            (sf_victim_free),
      .victim_pass_request    (sf_victim_pass_request),
      .victim_pass_grant_valid(sf_victim_pass_grant_valid),
      .victim_pass_grant_index(sf_victim_pass_grant_index),
      .victim_release_valid   (victim_release_valid),
      .victim_release_index   (victim_release_index),
      .evict_free             (evict_free),
      .snoop_valid            (victim_snoop_valid),
      .snoop_ready            (victim_snoop_ready),
      .snoop_line             (victim_snoop_line),
      .snoop_targets          (victim_snoop_targets),
      .snoop_opcode           (victim_snoop_opcode),
      .snoop_id               (victim_snoop_id),
      .snoop_done_valid       (victim_done_valid),
      .snoop_done_id          (victim_done_id),
      .snoop_done_dirty       (victim_done_dirty)
  );

  // SLC TAGS
  jun_slc_tag #(
      .CFG(CFG)
  ) u_slc_tag (
      .clk                       (clk),
      .rst_n                     (sync_rst_n),
      .pass_valid                (pass_valid),
      .pass_req                  (pass_req),
      .held_ways                 (slc_held_ways),
      .lookup_valid              (tag_lookup_valid),
      .lookup                    (tag_lookup),
      .evict_match               (tag_evict_match),
      .evict_match_index         (tag_evict_match_index),
      .cmd_write                 (tag_cmd_write),
      .cmd_touch                 (tag_cmd_touch),
      .cmd_way                   (tag_cmd_way),
      .cmd_state                 (tag_cmd_state),
      .cmd_evict_push            (tag_cmd_evict_push),
      .error_valid               (tag_error_valid),
      .error_type                (tag_error_type),
      .error_uncorrectable       (tag_error_uncorrectable),
      .error_set                 (tag_error_set),
      .error_way                 (tag_error_way),
      .error_syndrome            (tag_error_syndrome),
      .error_line                (tag_error_line),
      .evict_count               (evict_count),
      .evict_full                (evict_full),
      .evict_nearly_full         (evict_nearly_full),
      .evict_valid               (evict_valid),
      .evict_line                (evict_line),
      .evict_set                 (evict_set),
      .evict_way                 (evict_way),
      .evict_unread              (evict_unread),
      .evict_free                (evict_free),
      .data_read_valid           (victim_read_valid),
      .data_read_ready           (victim_read_ready),
      .data_read_set             (victim_read_set),
      .data_read_way             (victim_read_way),
      .data_read_buffer_line     (victim_read_buffer_line),
      .data_read_done_valid      (victim_read_done_valid),
      .data_read_done_buffer_line(victim_read_done_buffer_line),
      .sn_write_valid            (evict_write_valid),
      .sn_write_ready            (evict_write_ready),
      .sn_write_index            (evict_write_index),
      .sn_write_line             (evict_write_line),
      .sn_write_reissue          (evict_write_reissue),
      .sn_write_done_valid       (evict_done_valid),
      .sn_write_done_index       (evict_done_index),
      .sn_write_done_error       (evict_done_error),
      .putback_request           (putback_request),
      .putback_grant_valid       (putback_grant_valid),
      .putback_grant_index       (putback_grant_index),
      .data_read_putback         (victim_read_putback),
      .data_putback_done_valid   (putback_store_done_valid),
      .data_putback_done_buffer_line(putback_store_done_buffer_line),
      .owner_putback_valid       (sn_put_back_valid),
      .owner_putback_buffer_line (sn_put_back_owner),
      .owner_putback_line        (sn_put_back_line),
      .owner_putback_storing     (owner_putback_storing),
      .owner_putback_write_done  (owner_putback_write_done),
      .owner_putback_done        (owner_putback_done),
      .putback_outcome_valid     (putback_outcome_valid),
      .putback_outcome_index     (putback_outcome_index),
      .putback_outcome_dropped   (putback_outcome_dropped),
      .putback_outcome_owner     (putback_outcome_owner)
  );

  // P3 DECISION
  jun_pass #(
      .CFG(CFG)
  ) u_pass (
      .clk                      (clk),
      .rst_n                    (sync_rst_n),
      .pass_valid               (pass_valid),
      .pass_req                 (pass_req),
      .entry_info               (entry_info),
      .mode                     (mode),
      .alloc_policy             (alloc_policy),
      .resperr_map              (flow_resperr_map),
      .dbuf_full                (dbuf_full),
      .snoop_full               (snoop_full),
      .place_pass               (place_pass),
      .sf_lookup_valid          (sf_lookup_valid),
      .sf_lookup                (sf_lookup),
      .sf_victim_match          (sf_victim_match),
      .sf_victim_match_index    (sf_victim_match_index),
      .sf_victim_full           (sf_victim_full),
      .tag_lookup_valid         (tag_lookup_valid),
      .tag_lookup               (tag_lookup),
      .tag_evict_match          (tag_evict_match),
      .tag_evict_match_index    (tag_evict_match_index),
      .tag_evict_full           (evict_full),
      .tag_evict_nearly_full    (evict_nearly_full),
      .excl_result              (excl_result),
      .sf_cmd_write             (sf_cmd_write),
      .sf_cmd_touch             (sf_cmd_touch),
      .sf_cmd_way               (sf_cmd_way),
      .sf_cmd_entry             (sf_cmd_entry),
      .sf_cmd_victim_push       (sf_cmd_victim_push),
      .sf_cmd_victim_replay     (sf_cmd_victim_replay),
      .sf_cmd_replay_wait_evict (sf_cmd_replay_wait_evict),
      .sf_cmd_replay_evict_index(sf_cmd_replay_evict_index),
      .tag_cmd_write            (tag_cmd_write),
      .tag_cmd_touch            (tag_cmd_touch),
      .tag_cmd_way              (tag_cmd_way),
      .tag_cmd_state            (tag_cmd_state),
      .tag_cmd_line             (tag_cmd_line),
      .tag_cmd_evict_push       (tag_cmd_evict_push),
      .pass_done_valid          (pass_done_valid),
      .pass_done_kind           (pass_done_kind),
      .pass_done_entry          (pass_done_entry),
      .pass_done_replay         (pass_done_replay),
      .pass_done_blocked        (pass_done_blocked),
      .pass_done_blocked_evict  (pass_done_blocked_evict),
      .pass_done_blocked_index  (pass_done_blocked_index),
      .pass_done_sf_held_valid  (pass_done_sf_held_valid),
      .pass_done_sf_set         (pass_done_sf_set),
      .pass_done_sf_way         (pass_done_sf_way),
      .pass_done_slc_held_valid (pass_done_slc_held_valid),
      .pass_done_slc_set        (pass_done_slc_set),
      .pass_done_slc_way        (pass_done_slc_way),
      .result_valid             (result_valid),
      .result                   (result)
  );

  assign excl_update = result_valid && result.kind == PASS_REQUEST;

  // FLOW SEQUENCER
  jun_wflow #(
      .CFG       (CFG),
      .rsp_flit_t(rsp_flit_t),
      .dat_flit_t(dat_flit_t)
  ) u_wflow (
      .clk                    (clk),
      .rst_n                  (sync_rst_n),
      .entry_info             (entry_info),
      .entry_valid            (entry_valid),
      .dbid_ord_request       (dbid_ord_request),
      .dbid_ord_sent_valid    (dbid_ord_sent_valid),
      .dbid_ord_sent_entry    (dbid_ord_sent_entry),
      .stream_pred_observed   (stream_pred_observed),
      .observed_valid         (observed_valid),
      .observed_entry         (observed_entry),
      .release_valid          (release_valid),
      .release_entry          (release_entry),
      .second_pass_request    (second_pass_request),
      .second_pass_kind       (second_pass_kind),
      .second_pass_grant_valid(second_pass_grant_valid),
      .second_pass_grant_entry(second_pass_grant_entry),
      .pass_done_valid        (pass_done_valid),
      .pass_done_kind         (pass_done_kind),
      .pass_done_entry        (pass_done_entry),
      .pass_done_replay       (pass_done_replay),
      .result_valid           (result_valid),
      .result                 (result),
      .rxrsp_valid            (ack_valid),
      .rxrsp_flit             (ack_flit),
      .rxdat_valid            (wdata_valid),
      .rxdat_flit             (wdata_flit),
      .dbuf_write_valid       (own_write_valid),
      .dbuf_write             (own_write),
      .dbuf_full              (dbuf_full),
      .dbuf_poisoned          (dbuf_poisoned),
      .rsp_request            (rsp_request),
      .rsp_opcode             (rsp_opcode),
      .rsp_resp_err           (rsp_resp_err),
      .rsp_resp               (rsp_resp),
      .rsp_grant_valid        (rsp_grant_valid),
      .rsp_grant_entry        (rsp_grant_entry),
      .dat_request            (dat_request),
      .dat_resp               (dat_resp),
      .dat_resp_err           (dat_resp_err),
      .dat_grant_valid        (dat_grant_valid),
      .dat_grant_entry        (dat_grant_entry),
      .dat_done_valid         (dat_done_valid),
      .dat_done_entry         (dat_done_entry),
      .sn_req_valid           (sn_req_valid),
      .sn_req_ready           (sn_req_ready),
      .sn_req                 (sn_req),
      .sn_req_txn_id          (sn_req_txn_id),
      .sn_ack_live            (sn_ack_live),
      .sn_ack_line            (sn_ack_line),
      .sn_event_valid         (sn_event_valid && sn_event_owner_known),
      .sn_event_kind          (sn_event_kind),
      .sn_event_owner         (sn_event_owner),
      .sn_event_resp_err      (sn_event_resp_err),
      .sn_read_done_valid     (sn_done_valid && sn_done_read_data),
      .sn_read_done_owner     (sn_done_owner),
      .sn_read_done_resp_err  (sn_done_resp_err),
      .sn_write_read_valid    (sn_done_valid && !sn_done_read_data),
      .sn_write_read_owner    (sn_done_owner),
      .sn_retry_valid         (sn_retry_valid),
      .sn_retry_owner         (sn_retry_owner),
      .sn_retry_resp_err      (sn_retry_resp_err),
      .sn_retry_aborted       (sn_retry_aborted),
      .resperr_map            (flow_resperr_map),
      .sn_abort_valid         (sn_done_valid && sn_done_aborted),
      .sn_abort_owner         (sn_done_owner),
      .sn_abort_dbid_notice   (sn_done_dbid_notice),
      .sn_abort_data_notice   (sn_done_data_notice),
      .sn_persist_notice      (sn_done_persist_notice),
      .sn_comp_arrived        (sn_done_comp_arrived),
      .dbuf_poison_valid      (abort_poison_valid),
      .dbuf_poison_line       (abort_poison_line),
      .dbuf_merge_poison_valid(merge_poison_valid),
      .dbuf_merge_poison_line (merge_poison_line),
      .rn_wait_start          (rn_wait_start),
      .rn_wait_stop           (rn_wait_stop),
      .snoop_req_valid        (snoop_req_valid),
      .snoop_req_ready        (snoop_req_ready),
      .snoop_req_entry        (snoop_req_entry),
      .snoop_req_opcode       (snoop_req_opcode),
      .snoop_req_targets      (snoop_req_targets),
      .snoop_req_line         (snoop_req_line),
      .snoop_req_ns           (snoop_req_ns),
      .snoop_req_qos          (snoop_req_qos),
      .snoop_req_ret_to_src   (snoop_req_ret_to_src),
      .snoop_done_valid       (snoop_done_valid),
      .snoop_done_entry       (snoop_done_entry),
      .snoop_done_data        (snoop_done_data),
      .snoop_done_dirty       (snoop_done_dirty),
      .snoop_done_partial     (snoop_done_partial),
      .snoop_done_poisoned    (snoop_done_poisoned),
      .snoop_full             (snoop_full),
      .place_pass             (place_pass),
      .slc_req_valid          (flow_slc_req_valid),
      .slc_req_ready          (flow_slc_req_ready),
      .slc_bank_room          (slc_bank_room),
      .slc_req_write          (flow_slc_req_write),
      .slc_req_set            (flow_slc_req_set),
      .slc_req_way            (flow_slc_req_way),
      .slc_req_line           (flow_slc_req_line),
      .slc_done_valid         (flow_slc_done_valid),
      .slc_done_line          (slc_done_line),
      .slc_done_uncorrectable (slc_done_uncorrectable),
      .zero_valid             (zero_line_valid),
      .zero_line              (zero_line_entry),
      .zero_done              (zero_line_done),
      .victim_release_valid   (victim_release_valid),
      .victim_release_index   (victim_release_index),
      .error_valid            (wflow_err_valid),
      .error_report           (wflow_err_report)
  );

  // SN EVENT KIND
  // The subordinate requester flags each event by message, and the flow sequencer takes one kind
  // a cycle. A CompCMO event is not passed on, because the flows take it from the slot's
  // completion.
  assign sn_event_owner_known = sn_event_comp || sn_event_dbid_notice || sn_event_data_notice
      || sn_event_persist_notice;

  always_comb begin
    if (sn_event_comp) sn_event_kind = SN_EVENT_COMP;
    else if (sn_event_dbid_notice) sn_event_kind = SN_EVENT_DBID;
    else if (sn_event_data_notice) sn_event_kind = SN_EVENT_COMP_DATA;
    else sn_event_kind = SN_EVENT_PERSIST;
  end

  // SLC DATA REQUESTS
  // Eviction reads go first, because the eviction queue must drain for replayed passes to get in.
  // A request that waits keeps the port, since readiness depends on the bank it names.
  logic select_victim;
  logic slc_lock_q;
  logic slc_lock_victim_q;

  assign select_victim = slc_lock_q ? slc_lock_victim_q : victim_read_valid;

  always_ff @(posedge clk or negedge sync_rst_n) begin
    if (!sync_rst_n) begin
      slc_lock_q        <= 1'b0;
      slc_lock_victim_q <= 1'b0;
    end else begin
      slc_lock_q        <= slc_req_valid && !slc_req_ready;
      slc_lock_victim_q <= select_victim;
    end
  end

  assign slc_req_valid      = select_victim ? victim_read_valid : flow_slc_req_valid;
  assign slc_req_write      = select_victim ? victim_read_putback : flow_slc_req_write;
  assign slc_req_set        = select_victim ? victim_read_set : flow_slc_req_set;
  assign slc_req_way        = select_victim ? victim_read_way : flow_slc_req_way;
  assign slc_req_line       = select_victim ? victim_read_buffer_line : flow_slc_req_line;
  assign victim_read_ready  = slc_req_ready && select_victim;
  assign flow_slc_req_ready = slc_req_ready && !select_victim;

  // The cache write of a put-back for a tracker or victim-buffer line is answered to the
  // eviction queue, not to the flows, whose own writes of that buffer line are all done.
  always_comb begin
    for (int slot = 0; slot < SlcDoneSlots; slot++) begin
      owner_store_done[slot] = owner_putback_storing && slc_done_valid[slot]
          && slc_done_write[slot] && slc_done_line[slot] == sn_put_back_owner;
    end
  end

  assign owner_putback_write_done = (owner_store_done != '0);
  assign flow_slc_done_valid      = slc_done_valid & ~owner_store_done;

  always_comb begin
    victim_read_done_valid         = 1'b0;
    victim_read_done_buffer_line   = '0;
    putback_store_done_valid       = 1'b0;
    putback_store_done_buffer_line = '0;
    for (int slot = 0; slot < SlcDoneSlots; slot++) begin
      if (slc_done_valid[slot] && !slc_done_write[slot]
          && slc_done_line[slot] >= DBUF_LINE_W'(DBUF_EVICT_BASE)) begin
        victim_read_done_valid       = 1'b1;
        victim_read_done_buffer_line = slc_done_line[slot];
      end
      if (slc_done_valid[slot] && slc_done_write[slot]
          && slc_done_line[slot] >= DBUF_LINE_W'(DBUF_EVICT_BASE)) begin
        putback_store_done_valid       = 1'b1;
        putback_store_done_buffer_line = slc_done_line[slot];
      end
    end
  end

  // Eviction lines are written into the cache only by a put-back, whose words are all stored
  // poisoned, as are those of a tracker or victim-buffer line put back. The buffer answers a
  // fetch two cycles after it is taken.
  logic             putback_fetch;
  logic       [1:0] putback_fetch_q;
  dbuf_beat_t       slc_store_data;
  dbuf_beat_t       slc_store_data_upper;

  assign putback_fetch = slc_store_req_valid && slc_store_req_ready
      && (slc_store_req_line >= DBUF_LINE_W'(DBUF_EVICT_BASE)
          || (owner_putback_storing && slc_store_req_line == sn_put_back_owner));

  always_ff @(posedge clk or negedge sync_rst_n) begin
    if (!sync_rst_n) begin
      putback_fetch_q <= '0;
    end else begin
      putback_fetch_q <= {putback_fetch_q[0], putback_fetch};
    end
  end

  // A parked line of a partial write holds only its own bytes. Every word goes in poisoned, so
  // the bytes it lacks are never read as data and the line counts as whole.
  always_comb begin
    slc_store_data       = slc_store_rsp;
    slc_store_data_upper = slc_store_rsp_upper;
    if (putback_fetch_q[1]) begin
      slc_store_data.poison            = '1;
      slc_store_data.byte_enable       = '1;
      slc_store_data_upper.poison      = '1;
      slc_store_data_upper.byte_enable = '1;
    end
  end

  jun_slc_data #(
      .CFG(CFG)
  ) u_slc_data (
      .clk               (clk),
      .rst_n             (sync_rst_n),
      .scrub_interval    (scrub_interval),
      .req_valid         (slc_req_valid),
      .req_ready         (slc_req_ready),
      .req_write         (slc_req_write),
      .req_set           (slc_req_set),
      .req_way           (slc_req_way),
      .req_line          (slc_req_line),
      .bank_room         (slc_bank_room),
      .fill_valid        (slc_fill_valid),
      .fill_ready        (slc_fill_ready),
      .fill              (slc_fill),
      .store_req_valid   (slc_store_req_valid),
      .store_req_ready   (slc_store_req_ready),
      .store_req_line    (slc_store_req_line),
      .store_req_beat    (slc_store_req_beat),
      .store_rsp_valid   (slc_store_rsp_valid),
      .store_rsp         (slc_store_data),
      .store_rsp_upper   (slc_store_data_upper),
      .done_valid        (slc_done_valid),
      .done_line         (slc_done_line),
      .done_write        (slc_done_write),
      .done_uncorrectable(slc_done_uncorrectable),
      .error_valid       (data_error_valid),
      .error_type        (data_error_type),
      .error_set         (data_error_set),
      .error_way         (data_error_way),
      .error_line        (data_error_line),
      .error_scrub       (data_error_scrub),
      .error_beat        (data_error_beat),
      .error_words       (data_error_words),
      .error_syndrome    (data_error_syndrome),
      .init_done         (data_init_done)
  );

  // VICTIM AND EVICTION LINE CLEARS
  // An entry turns valid only on its push, so the rising edge of its valid clears its buffer
  // line. The clear reaches the buffer one cycle after the push and is applied ahead of any
  // write presented in that cycle, while the snoop or SLC read that fetches the new data is
  // offered one cycle later still.
  logic [CFG.sf_victim_depth-1:0] sf_victim_valid_q;
  logic [    CFG.evict_depth-1:0] evict_valid_q;
  logic [      SF_VICTIM_MAX-1:0] victim_line_clear;
  logic [          EVICT_MAX-1:0] evict_line_clear;

  always_ff @(posedge clk or negedge sync_rst_n) begin
    if (!sync_rst_n) begin
      sf_victim_valid_q <= '0;
      evict_valid_q     <= '0;
    end else begin
      sf_victim_valid_q <= sf_victim_valid;
      evict_valid_q     <= evict_valid;
    end
  end

  always_comb begin
    victim_line_clear = '0;
    evict_line_clear = '0;
    victim_line_clear[CFG.sf_victim_depth-1:0] = sf_victim_valid & ~sf_victim_valid_q;
    evict_line_clear[CFG.evict_depth-1:0] = evict_valid & ~evict_valid_q;
  end

  // DATA BUFFER
  jun_dbuf #(
      .CFG            (CFG),
      .SLC_LINE_READ  (1'b1),
      .TXDAT_LINE_READ(1'b1)
  ) u_dbuf (
      .clk               (clk),
      .rst_n             (sync_rst_n),
      .rxdat_valid       (rxdat_write_valid),
      .rxdat_ready       (rxdat_write_ready),
      .rxdat_write       (rxdat_write),
      .sn_rxdat_valid    (sn_rxdat_write_valid),
      .sn_rxdat_ready    (sn_rxdat_write_ready),
      .sn_rxdat_write    (sn_rxdat_write),
      .slc_fill_valid    (slc_fill_valid),
      .slc_fill_ready    (slc_fill_ready),
      .slc_fill_write    (slc_fill),
      .line_clear_valid  (alloc_valid),
      .line_clear_line   (DBUF_LINE_W'(alloc_entry)),
      .victim_clear      (victim_line_clear),
      .evict_clear       (evict_line_clear),
      .parity_poison     (parity_poison),
      .poison_line_valid (abort_poison_valid),
      .poison_line       (abort_poison_line),
      .merge_poison_valid(merge_poison_valid),
      .merge_poison_line (merge_poison_line),
      .txdat_req_valid   (txdat_read_valid),
      .txdat_req_ready   (txdat_read_ready),
      .txdat_req_line    (txdat_read_line),
      .txdat_req_beat    (1'b0),
      .txdat_rsp_valid   (txdat_read_rsp_valid),
      .txdat_rsp         (txdat_read_data),
      .txdat_rsp_upper   (txdat_read_data_upper),
      .sn_txdat_req_valid(sn_read_valid),
      .sn_txdat_req_ready(sn_read_ready),
      .sn_txdat_req_line (sn_read_line),
      .sn_txdat_req_beat (sn_read_beat),
      .sn_txdat_rsp_valid(sn_read_rsp_valid),
      .sn_txdat_rsp      (sn_read_data),
      .slc_req_valid     (slc_store_req_valid),
      .slc_req_ready     (slc_store_req_ready),
      .slc_req_line      (slc_store_req_line),
      .slc_req_beat      (slc_store_req_beat),
      .slc_rsp_valid     (slc_store_rsp_valid),
      .slc_rsp           (slc_store_rsp),
      .slc_rsp_upper     (slc_store_rsp_upper),
      .full              (dbuf_full),
      .poisoned          (dbuf_poisoned),
      .error_valid       (dbuf_error_valid),
      .error_type        (dbuf_error_type),
      .error_line        (dbuf_error_line),
      .error_beat        (dbuf_error_beat),
      .error_words       (dbuf_error_words),
      .error_syndrome    (dbuf_error_syndrome)
  );

  // SNOOP ENGINE AND RN RECEIVE CHANNELS
  jun_snp #(
      .CFG       (CFG),
      .rsp_flit_t(rsp_flit_t),
      .dat_flit_t(dat_flit_t),
      .snp_flit_t(snp_flit_t)
  ) u_snp (
      .clk                 (clk),
      .rst_n               (sync_rst_n),
      .link_enable         (init_done),
      .rxrsp_flit_valid    (rxrsp_flit_valid),
      .rxrsp_flit          (rxrsp_flit),
      .rxrsp_credit_return (rxrsp_credit_return),
      .rxdat_flit_valid    (rxdat_flit_valid),
      .rxdat_flit          (rxdat_flit),
      .rxdat_credit_return (rxdat_credit_return),
      .ack_valid           (ack_valid),
      .ack_flit            (ack_flit),
      .wdata_valid         (wdata_valid),
      .wdata_flit          (wdata_flit),
      .own_write_valid     (own_write_valid),
      .own_write           (own_write),
      .dbuf_write_valid    (rxdat_write_valid),
      .dbuf_write_ready    (rxdat_write_ready),
      .dbuf_write          (rxdat_write),
      .zero_valid          (zero_line_valid),
      .zero_line           (zero_line_entry),
      .zero_done           (zero_line_done),
      .snoop_req_valid     (snoop_req_valid),
      .snoop_req_ready     (snoop_req_ready),
      .snoop_req_entry     (snoop_req_entry),
      .snoop_req_opcode    (snoop_req_opcode),
      .snoop_req_targets   (snoop_req_targets),
      .snoop_req_line      (snoop_req_line),
      .snoop_req_ns        (snoop_req_ns),
      .snoop_req_qos       (snoop_req_qos),
      .snoop_req_ret_to_src(snoop_req_ret_to_src),
      .victim_snoop_valid  (victim_snoop_valid),
      .victim_snoop_ready  (victim_snoop_ready),
      .victim_snoop_line   (victim_snoop_line),
      .victim_snoop_targets(victim_snoop_targets),
      .victim_snoop_opcode (victim_snoop_opcode),
      .victim_snoop_id     (victim_snoop_id),
      .snp_valid           (snp_valid),
      .snp_ready           (snp_ready),
      .snp_flit            (snp_flit),
      .snoop_done_valid    (snoop_done_valid),
      .snoop_done_entry    (snoop_done_entry),
      .snoop_done_data     (snoop_done_data),
      .snoop_done_dirty    (snoop_done_dirty),
      .snoop_done_partial  (snoop_done_partial),
      .snoop_done_poisoned (snoop_done_poisoned),
      .snoop_done_data_rn  (snoop_done_data_rn),
      .snoop_done_kept     (snoop_done_kept),
      .snoop_done_error    (snoop_done_error),
      .victim_done_valid   (victim_done_valid),
      .victim_done_id      (victim_done_id),
      .victim_done_dirty   (victim_done_dirty),
      .entry_info          (entry_info),
      .entry_valid         (entry_valid),
      .victim_line         (sf_victim_line),
      .waiting             (snoop_waiting),
      .error_valid         (snp_err_valid),
      .error_report        (snp_err_report)
  );

  // SUBORDINATE REQUESTER
  jun_sn #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t),
      .dat_flit_t(dat_flit_t)
  ) u_sn (
      .clk                   (clk),
      .rst_n                 (sync_rst_n),
      .link_enable           (init_done),
      .sn_txreq_flit_valid   (sn_txreq_flit_valid),
      .sn_txreq_flit         (sn_txreq_flit),
      .sn_txreq_credit_return(sn_txreq_credit_return),
      .sn_txdat_flit_valid   (sn_txdat_flit_valid),
      .sn_txdat_flit         (sn_txdat_flit),
      .sn_txdat_credit_return(sn_txdat_credit_return),
      .sn_rxrsp_flit_valid   (sn_rxrsp_flit_valid),
      .sn_rxrsp_flit         (sn_rxrsp_flit),
      .sn_rxrsp_credit_return(sn_rxrsp_credit_return),
      .sn_rxdat_flit_valid   (sn_rxdat_flit_valid),
      .sn_rxdat_flit         (sn_rxdat_flit),
      .sn_rxdat_credit_return(sn_rxdat_credit_return),
      .sn_error_poison       (sn_error_poison),
      .req_valid             (sn_req_valid),
      .req_ready             (sn_req_ready),
      .req                   (sn_req),
      .req_reissue           (1'b0),
      .req_txn_id            (sn_req_txn_id),
      .owner_release_valid   (release_valid),
      .owner_release_entry   (release_entry),
      .lookup_txn_id         (ack_flit.txn_id),
      .lookup_live           (sn_ack_live),
      .lookup_line           (sn_ack_line),
      .evict_write_valid     (evict_write_valid),
      .evict_write_ready     (evict_write_ready),
      .evict_write_index     (evict_write_index),
      .evict_write_line      (evict_write_line),
      .evict_write_reissue   (evict_write_reissue),
      .evict_done_valid      (evict_done_valid),
      .evict_done_index      (evict_done_index),
      .evict_done_error      (evict_done_error),
      .evict_done_report     (evict_done_report),
      .dbuf_read_valid       (sn_read_valid),
      .dbuf_read_ready       (sn_read_ready),
      .dbuf_read_line        (sn_read_line),
      .dbuf_read_beat        (sn_read_beat),
      .dbuf_read_rsp_valid   (sn_read_rsp_valid),
      .dbuf_read_data        (sn_read_data),
      .dbuf_write_valid      (sn_rxdat_write_valid),
      .dbuf_write_ready      (sn_rxdat_write_ready),
      .dbuf_write            (sn_rxdat_write),
      .event_valid           (sn_event_valid),
      .event_owner           (sn_event_owner),
      .event_dbid            (sn_event_dbid),
      .event_comp            (sn_event_comp),
      .event_comp_cmo        (sn_event_comp_cmo),
      .event_dbid_notice     (sn_event_dbid_notice),
      .event_data_notice     (sn_event_data_notice),
      .event_persist_notice  (sn_event_persist_notice),
      .event_resp_err        (sn_event_resp_err),
      .event_data_fault      (sn_event_data_fault),
      .done_valid            (sn_done_valid),
      .done_owner            (sn_done_owner),
      .done_resp_err         (sn_done_resp_err),
      .done_aborted          (sn_done_aborted),
      .done_read_data        (sn_done_read_data),
      .done_comp             (sn_done_comp),
      .done_comp_arrived     (sn_done_comp_arrived),
      .done_comp_cmo         (sn_done_comp_cmo),
      .done_dbid_notice      (sn_done_dbid_notice),
      .done_data_notice      (sn_done_data_notice),
      .done_persist_notice   (sn_done_persist_notice),
      .done_data_fault       (sn_done_data_fault),
      .done_put_back         (sn_done_put_back),
      .retry_valid           (sn_retry_valid),
      .retry_owner           (sn_retry_owner),
      .retry_resp_err        (sn_retry_resp_err),
      .retry_aborted         (sn_retry_aborted),
      .put_back_valid        (sn_put_back_valid),
      .put_back_owner        (sn_put_back_owner),
      .put_back_line         (sn_put_back_line),
      .put_back_report       (sn_put_back_report),
      .put_back_done         (owner_putback_done),
      .wait_start            (sn_wait_start),
      .wait_stop             (sn_wait_stop),
      .wait_abort            (sn_wait_abort),
      .free_slots            (sn_free_slots),
      .error_valid           (sn_err_valid),
      .error_report          (sn_err_report)
  );

  // EGRESS
  jun_tx #(
      .CFG       (CFG),
      .rsp_flit_t(rsp_flit_t),
      .dat_flit_t(dat_flit_t),
      .snp_flit_t(snp_flit_t)
  ) u_tx (
      .clk                (clk),
      .rst_n              (sync_rst_n),
      .txrsp_flit_valid   (txrsp_flit_valid),
      .txrsp_flit         (txrsp_flit),
      .txrsp_credit_return(txrsp_credit_return),
      .txdat_flit_valid   (txdat_flit_valid),
      .txdat_flit         (txdat_flit),
      .txdat_credit_return(txdat_credit_return),
      .txsnp_flit_valid   (txsnp_flit_valid),
      .txsnp_flit         (txsnp_flit),
      .txsnp_credit_return(txsnp_credit_return),
      .entry_info         (entry_info_array),
      .rxreq_rsp_valid    (rxreq_rsp_valid),
      .rxreq_rsp_ready    (rxreq_rsp_ready),
      .rxreq_rsp_flit     (rxreq_rsp_flit),
      .rsp_request        (rsp_request),
      .rsp_opcode         (rsp_opcode),
      .rsp_resp_err       (rsp_resp_err),
      .rsp_resp           (rsp_resp),
      .rsp_grant_valid    (rsp_grant_valid),
      .rsp_grant_entry    (rsp_grant_entry),
      .dat_request        (dat_request),
      .dat_resp           (dat_resp),
      .dat_resp_err       (dat_resp_err),
      .dat_grant_valid    (dat_grant_valid),
      .dat_grant_entry    (dat_grant_entry),
      .dat_done_valid     (dat_done_valid),
      .dat_done_entry     (dat_done_entry),
      .dbuf_read_valid    (txdat_read_valid),
      .dbuf_read_ready    (txdat_read_ready),
      .dbuf_read_line     (txdat_read_line),
      .dbuf_read_data     (txdat_read_data),
      .dbuf_read_data_upper(txdat_read_data_upper),
      .snp_valid          (snp_valid),
      .snp_ready          (snp_ready),
      .snp_flit           (snp_flit)
  );

  // ERROR RECORDS
  // The snoop engine writes an RXDAT beat into the buffer a cycle after the beat, and the buffer
  // reports its parity two cycles after that, so the sender's NodeID is delayed to match.
  localparam int unsigned ParitySourceDelay = 3;
  logic [ParitySourceDelay-1:0][NODE_ID_W-1:0] parity_source_q;

  always_ff @(posedge clk) begin
    parity_source_q <= {parity_source_q[ParitySourceDelay-2:0], wdata_flit.src_id};
  end

  always_comb begin
    record_valid = {sn_err_valid, snp_err_valid, wflow_err_valid, rxreq_err_valid};
    record_report = '0;
    record_report[0] = rxreq_err_report;
    for (int slot = 0; slot < WflowReports; slot++) begin
      record_report[RxreqReports+slot] = wflow_err_report[slot];
    end
    for (int slot = 0; slot < SnpReports; slot++) begin
      record_report[RxreqReports+WflowReports+slot] = snp_err_report[slot];
    end
    for (int slot = 0; slot < SnReports; slot++) begin
      record_report[RxreqReports+WflowReports+SnpReports+slot] = sn_err_report[slot];
    end
  end

  jun_hn_errors #(
      .CFG         (CFG),
      .PASS_REPORTS(PassReports)
  ) u_errors (
      .clk              (clk),
      .rst_n            (sync_rst_n),
      .pass_valid       (record_valid),
      .pass_report      (record_report),
      .entry_info       (entry_info),
      .sf_victim_line   (sf_victim_line),
      .evict_line       (evict_line),
      .sf_valid         (sf_error_valid),
      .sf_type          (sf_error_type),
      .sf_way           (sf_error_way),
      .sf_syndrome      (sf_error_syndrome),
      .sf_line          (sf_error_line),
      .tag_valid        (tag_error_valid),
      .tag_uncorrectable(tag_error_uncorrectable),
      .tag_way          (tag_error_way),
      .tag_syndrome     (tag_error_syndrome),
      .tag_line         (tag_error_line),
      .data_valid       (data_error_valid),
      .data_type        (data_error_type),
      .data_line        (data_error_line),
      .data_scrub       (data_error_scrub),
      .data_beat        (data_error_beat),
      .data_words       (data_error_words),
      .data_syndrome    (data_error_syndrome),
      .dbuf_rxdat_source(parity_source_q[ParitySourceDelay-1]),
      .dbuf_valid       (dbuf_error_valid),
      .dbuf_type        (dbuf_error_type),
      .dbuf_line        (dbuf_error_line),
      .dbuf_beat        (dbuf_error_beat),
      .dbuf_words       (dbuf_error_words),
      .dbuf_syndrome    (dbuf_error_syndrome),
      .evict_failure_valid (evict_done_valid && evict_done_error),
      .evict_failure_index (evict_done_index),
      .evict_failure_report(evict_done_report),
      .owner_failure_report(sn_put_back_report),
      .putback_valid    (putback_outcome_valid),
      .putback_index    (putback_outcome_index),
      .putback_dropped  (putback_outcome_dropped),
      .putback_owner    (putback_outcome_owner),
      .report_valid     (report_valid),
      .report           (report)
  );

  // STATUS
  logic                 busy_q;
  logic [LiveWidth-1:0] live_entries_q;

  always_ff @(posedge clk or negedge sync_rst_n) begin
    if (!sync_rst_n) begin
      busy_q         <= 1'b0;
      live_entries_q <= '0;
    end else begin
      busy_q <= (entry_valid != '0) || (sf_victim_valid != '0) || (evict_valid != '0)
          || retry_busy || (sn_free_slots != SnFreeWidth'(CFG.sn_slots));
      live_entries_q <= LiveWidth'($countones(entry_valid));
    end
  end

  // EVENT PULSES
  // The tracker counters are one bit wide, so each of their steps shows as a toggle.
  logic pass_toggle_q;
  logic idle_toggle_q;
  logic hazard_toggle_q;
  logic event_pass;
  logic event_pick_idle;
  logic event_hazard_stall;
  logic event_retry;
  logic event_grant;

  always_ff @(posedge clk or negedge sync_rst_n) begin
    if (!sync_rst_n) begin
      pass_toggle_q   <= 1'b0;
      idle_toggle_q   <= 1'b0;
      hazard_toggle_q <= 1'b0;
    end else begin
      pass_toggle_q   <= pass_count;
      idle_toggle_q   <= idle_count;
      hazard_toggle_q <= hazard_stall_count;
    end
  end

  assign event_pass = pass_count != pass_toggle_q;
  assign event_pick_idle = idle_count != idle_toggle_q;
  assign event_hazard_stall = hazard_stall_count != hazard_toggle_q;
  assign event_retry = rxreq_rsp_valid && rxreq_rsp_ready && rxreq_rsp_flit.opcode == RETRY_ACK;
  assign event_grant = rxreq_rsp_valid && rxreq_rsp_ready && rxreq_rsp_flit.opcode == PCRD_GRANT;

  // REGISTERS
  logic        [          IrqBits-1:0]       irq_enable;
  logic        [ RecordIndexWidth-1:0]       record_index;
  logic                                      record_valid_out;
  logic                                      record_overflow;
  err_report_t                               record_out;
  logic        [CFG.error_records-1:0]       record_clear;
  logic        [          IrqBits-1:0]       irq_status;
  logic        [          IrqBits-1:0]       irq_status_clear;
  logic        [       CeCounters-1:0][15:0] ce_count;
  logic        [                  1:0]       ce_count_clear;
  // The flows read the mapped values of the errors they answer for.
  // verilator lint_off UNUSEDSIGNAL
  resp_err_e   [         ErrTypes-1:0]       type_resp_err;
  // verilator lint_on UNUSEDSIGNAL

  assign flow_resperr_map = '{
      poison: type_resp_err[ERR_POISON],
      sn_nderr: type_resp_err[ERR_SN_NDERR],
      sn_derr: type_resp_err[ERR_SN_DERR],
      sn_timeout: type_resp_err[ERR_SN_TIMEOUT]
  };

  jun_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk               (clk),
      .rst_n             (sync_rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pprot             (pprot),
      .pwdata            (pwdata),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .mode              (mode),
      .alloc_policy      (alloc_policy),
      .qos_reserve       (qos_reserve),
      .wdog_tick         (wdog_tick),
      .wdog_limit        (wdog_limit),
      .scrub_interval    (scrub_interval),
      .resperr_map       (resperr_map),
      .parity_poison     (parity_poison),
      .sn_error_poison   (sn_error_poison),
      .irq_enable        (irq_enable),
      .init_done         (init_done),
      .busy              (busy_q),
      .live_entries      (live_entries_q),
      .irq_err           (irq_err),
      .event_pass        (event_pass),
      .event_pick_idle   (event_pick_idle),
      .event_hazard_stall(event_hazard_stall),
      .event_replay      (pass_done_valid && pass_done_replay),
      .event_request     (alloc_valid),
      .event_retry       (event_retry),
      .event_grant       (event_grant),
      .record_index      (record_index),
      .record_valid      (record_valid_out),
      .record_overflow   (record_overflow),
      .record            (record_out),
      .record_clear      (record_clear),
      .irq_status        (irq_status),
      .irq_status_clear  (irq_status_clear),
      .ce_count          (ce_count),
      .ce_count_clear    (ce_count_clear)
  );

  // BACK-INVALIDATION WAITS
  // Registered on their way to the watchdog, as the SN waits are. The snoop engine reports a
  // back-invalidation done at least one cycle after it took it, so the order is kept.
  localparam int unsigned Victims = CFG.sf_victim_depth;

  logic [Victims-1:0] victim_wait_start;
  logic [Victims-1:0] victim_wait_stop;

  always_ff @(posedge clk or negedge sync_rst_n) begin
    if (!sync_rst_n) begin
      victim_wait_start <= '0;
      victim_wait_stop  <= '0;
    end else begin
      for (int victim = 0; victim < Victims; victim++) begin
        victim_wait_start[victim] <= victim_snoop_valid && victim_snoop_ready &&
            (victim_snoop_id == DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + victim));
        victim_wait_stop[victim] <= victim_done_valid &&
            (victim_done_id == DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + victim));
      end
    end
  end

  // RAS
  jun_ras #(
      .CFG    (CFG),
      .REPORTS(Reports)
  ) u_ras (
      .clk              (clk),
      .rst_n            (sync_rst_n),
      .report_valid     (report_valid),
      .report           (report),
      .wdog_tick        (wdog_tick),
      .wdog_limit       (wdog_limit),
      .resperr_map      (resperr_map),
      .irq_enable       (irq_enable),
      .type_resp_err    (type_resp_err),
      .sn_wait_start    (sn_wait_start),
      .sn_wait_stop     (sn_wait_stop),
      .sn_wait_abort    (sn_wait_abort),
      .rn_wait_start    (rn_wait_start),
      .rn_wait_stop     (rn_wait_stop),
      .entry_info       (entry_info),
      .release_valid    (release_valid),
      .release_entry    (release_entry),
      .victim_wait_start(victim_wait_start),
      .victim_wait_stop (victim_wait_stop),
      .victim_line      (sf_victim_line),
      .victim_free      (sf_victim_free),
      .record_index     (record_index),
      .record_valid     (record_valid_out),
      .record_overflow  (record_overflow),
      .record           (record_out),
      .record_clear     (record_clear),
      .irq_status       (irq_status),
      .irq_status_clear (irq_status_clear),
      .ce_count         (ce_count),
      .ce_count_clear   (ce_count_clear),
      .irq_err          (irq_err)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!sync_rst_n);

  // Init and links
  init_done_held :
  assert property (init_done |=> init_done)
  else $error("jun_hn: init_done fell without a reset");

  no_credit_before_init :
  assert property (!init_done |-> !(rxreq_credit_return || rxrsp_credit_return
      || rxdat_credit_return || sn_rxrsp_credit_return || sn_rxdat_credit_return))
  else $error("jun_hn: link credit returned before the init sweep ended");

  own_write_in_beat_slot :
  assert property (own_write_valid |-> wdata_valid)
  else $error("jun_hn: buffer write of RN data outside the cycle of its beat");

  slc_request_held :
  assert property (slc_req_valid && !slc_req_ready |=> slc_req_valid && $stable(
      {slc_req_write, slc_req_set, slc_req_way, slc_req_line}
  ))
  else $error("jun_hn: SLC data request changed while it waited");

  // The eviction read done is taken from whichever slot reports a read.
  one_read_done :
  assert property ($onehot0(slc_done_valid & ~slc_done_write))
  else $error("jun_hn: two SLC reads completed in one cycle");

  parity_source_aligned :
  assert property (dbuf_error_valid[0] |-> $past(rxdat_write_valid, 2))
  else $error("jun_hn: RXDAT parity report out of step with the sender's NodeID");

  // Buffer line clears
  logic [SF_VICTIM_MAX-1:0] victim_written;
  logic [    EVICT_MAX-1:0] evict_written;

  function automatic logic buffer_write_to(input logic [DBUF_LINE_W-1:0] line);
    return (rxdat_write_valid && (rxdat_write.line == line)) ||
        (sn_rxdat_write_valid && (sn_rxdat_write.line == line)) ||
        (slc_fill_valid && slc_fill_ready && (slc_fill.line == line));
  endfunction

  always_comb begin
    for (int k = 0; k < SF_VICTIM_MAX; k++) begin
      victim_written[k] = buffer_write_to(DBUF_LINE_W'(DBUF_SF_VICTIM_BASE + k));
    end
    for (int k = 0; k < EVICT_MAX; k++) begin
      evict_written[k] = buffer_write_to(DBUF_LINE_W'(DBUF_EVICT_BASE + k));
    end
  end

  victim_clear_before_data :
  assert property ((victim_line_clear & $past(victim_written)) == '0)
  else $error("jun_hn: victim line cleared one cycle after a write to it, %b", victim_line_clear);

  evict_clear_before_data :
  assert property ((evict_line_clear & $past(evict_written)) == '0)
  else $error("jun_hn: eviction line cleared one cycle after a write to it, %b", evict_line_clear);

  // SF victims
  // A passed entry holds the SF way of its line, so its line never becomes an SF victim.
  logic [TRACKER_MAX-1:0] entry_passed_q;
  logic [CFG.sf_victim_depth-1:0] victim_valid_q;
  logic [CFG.sf_victim_depth-1:0] victim_of_passed;

  always_ff @(posedge clk or negedge sync_rst_n) begin
    if (!sync_rst_n) begin
      entry_passed_q <= '0;
      victim_valid_q <= '0;
    end else begin
      victim_valid_q <= sf_victim_valid;
      for (int e = 0; e < TRACKER_MAX; e++) begin
        if (release_valid && release_entry == ENTRY_W'(e)) begin
          entry_passed_q[e] <= 1'b0;
        end else if (pass_done_valid && !pass_done_replay && pass_done_kind == PASS_REQUEST
                     && pass_done_entry == ENTRY_W'(e)) begin
          entry_passed_q[e] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    victim_of_passed = '0;
    for (int k = 0; k < CFG.sf_victim_depth; k++) begin
      for (int e = 0; e < TRACKER_MAX; e++) begin
        if (entry_valid[e] && entry_passed_q[e]
            && entry_info[e].addr[ADDR_W-1:LINE_OFFSET_W] == sf_victim_line[k]) begin
          victim_of_passed[k] = 1'b1;
        end
      end
    end
  end

  victim_not_held :
  assert property ((sf_victim_valid & ~victim_valid_q & victim_of_passed) == '0)
  else $error("jun_hn: SF victim line held by a passed tracker entry, %b", victim_of_passed);

  // SLC reads after the pass
  // A passed request that reads its SLC way later still finds its own line there.
  logic [TRACKER_MAX-1:0] slc_read_q;
  logic [TRACKER_MAX-1:0][SLC_SET_W-1:0] slc_read_set_q;
  logic [TRACKER_MAX-1:0][SLC_WAY_W-1:0] slc_read_way_q;
  logic [TRACKER_MAX-1:0] slc_read_overwritten;

  always_ff @(posedge clk or negedge sync_rst_n) begin
    if (!sync_rst_n) begin
      slc_read_q     <= '0;
      slc_read_set_q <= '0;
      slc_read_way_q <= '0;
    end else begin
      for (int e = 0; e < TRACKER_MAX; e++) begin
        if (release_valid && release_entry == ENTRY_W'(e)) begin
          slc_read_q[e] <= 1'b0;
        end else if (result_valid && result.kind == PASS_REQUEST
                     && pass_done_entry == ENTRY_W'(e) && result.read_source == READ_SLC) begin
          slc_read_q[e]     <= 1'b1;
          slc_read_set_q[e] <= result.slc_set;
          slc_read_way_q[e] <= result.slc_way;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < TRACKER_MAX; e++) begin
      slc_read_overwritten[e] = tag_cmd_write && slc_read_q[e] && entry_valid[e]
          && pass_done_slc_set == slc_read_set_q[e] && tag_cmd_way == slc_read_way_q[e]
          && !(pass_done_kind inside {PASS_REQUEST, PASS_PLACE, PASS_UNDO}
               && pass_done_entry == ENTRY_W'(e));
    end
  end

  slc_read_way_kept :
  assert property (slc_read_overwritten == '0)
  else $error("jun_hn: SLC way read later by a passed tracker entry rewritten, %b",
              $sampled(slc_read_overwritten));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
