// Self-test of the reference model on message sequences worked out by hand.
module tb_ref_model;
  import jun_pkg::*;
  import jun_tb_pkg::*;

  localparam int HN = 32;
  localparam int SN = 48;

  jun_ref_model model;
  int           failures;
  int           checks;

  // FLIT BUILDERS

  function automatic req_flit_t request(int rn, int txn_id, req_opcode_e opcode,
                                        logic [ADDR_W-1:0] addr, bit allocate = 1);
    req_flit_t flit;
    flit = '0;
    flit.tgt_id = 7'(HN);
    flit.src_id = 7'(rn);
    flit.txn_id = 8'(txn_id);
    flit.opcode = opcode;
    flit.size = 3'd6;
    flit.addr = addr;
    flit.allow_retry = 1'b1;
    flit.mem_attr = '{allocate: allocate, cacheable: 1'b1, device: 1'b0, early_write_ack: 1'b1};
    flit.exp_comp_ack = opcode inside {READ_CLEAN, READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE};
    return flit;
  endfunction

  function automatic rsp_flit_t home_rsp(int rn, int txn_id, rsp_opcode_e opcode, int dbid,
                                         int resp = 0, int resp_err = 0);
    rsp_flit_t flit;
    flit = '0;
    flit.tgt_id = 7'(rn);
    flit.src_id = 7'(HN);
    flit.txn_id = 8'(txn_id);
    flit.opcode = opcode;
    flit.dbid = 8'(dbid);
    flit.resp = 3'(resp);
    flit.resp_err = resp_err_e'(resp_err);
    return flit;
  endfunction

  function automatic rsp_flit_t sn_rsp(int sn_txn_id, rsp_opcode_e opcode, int dbid = 0,
                                       int resp_err = 0);
    rsp_flit_t flit;
    flit = '0;
    flit.tgt_id = 7'(HN);
    flit.src_id = 7'(SN);
    flit.txn_id = 8'(sn_txn_id);
    flit.opcode = opcode;
    flit.dbid = 8'(dbid);
    flit.resp_err = resp_err_e'(resp_err);
    return flit;
  endfunction

  function automatic rsp_flit_t rn_rsp(int rn, int txn_id, rsp_opcode_e opcode, int resp = 0);
    rsp_flit_t flit;
    flit = '0;
    flit.tgt_id = 7'(HN);
    flit.src_id = 7'(rn);
    flit.txn_id = 8'(txn_id);
    flit.opcode = opcode;
    flit.resp = 3'(resp);
    return flit;
  endfunction

  function automatic tb_data_msg_t data_message(int source, int target, int txn_id,
                                                dat_opcode_e opcode, tb_line_t line, int resp = 0,
                                                int dbid = 0);
    tb_data_msg_t message;
    message.header = '0;
    message.header.src_id = 7'(source);
    message.header.tgt_id = 7'(target);
    message.header.txn_id = 8'(txn_id);
    message.header.opcode = opcode;
    message.header.resp = resp_e'(resp);
    message.header.dbid = 8'(dbid);
    message.header.home_nid = 7'(HN);
    message.line = line;
    message.beats_disagree = 0;
    return message;
  endfunction

  function automatic req_flit_t sn_request(int sn_txn_id, req_opcode_e opcode,
                                           logic [ADDR_W-1:0] addr, int return_nid = HN,
                                           int return_txn_id = -1);
    req_flit_t flit;
    flit = '0;
    flit.tgt_id = 7'(SN);
    flit.src_id = 7'(HN);
    flit.txn_id = 8'(sn_txn_id);
    flit.return_nid = 7'(return_nid);
    flit.return_txn_id = 8'(return_txn_id < 0 ? sn_txn_id : return_txn_id);
    flit.opcode = opcode;
    flit.size = 3'd6;
    flit.addr = addr;
    flit.mem_attr = '{allocate: 1'b1, cacheable: 1'b1, device: 1'b0, early_write_ack: 1'b1};
    return flit;
  endfunction

  function automatic snp_flit_t snoop(int txn_id, snp_opcode_e opcode, logic [15:0] mask,
                                      logic [ADDR_W-1:0] addr, bit ret_to_src);
    snp_flit_t flit;
    flit = '0;
    flit.src_id = 7'(HN);
    flit.txn_id = 8'(txn_id);
    flit.tgt_mask = mask;
    flit.opcode = opcode;
    flit.line_addr = line_of(addr);
    flit.do_not_go_to_sd = 1'b1;
    flit.ret_to_src = ret_to_src;
    return flit;
  endfunction

  function automatic tb_line_t pattern(int seed, bit full = 1);
    tb_line_t line;
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++)
    line.data[8*byte_index+:8] = 8'(seed * 37 + byte_index);
    line.valid  = full ? '1 : 64'h0000_0000_FFFF_0F0F;
    line.poison = '0;
    return line;
  endfunction

  // CHECK HELPERS

  // A message the model must accept without a complaint
  task automatic accept(string what, bit matched);
    checks++;
    if (!matched || model.errors != 0) begin
      failures++;
      $error("%s: rejected (%s)", what, model.last_error);
    end
    model.errors = 0;
  endtask

  // A message the model must reject
  task automatic reject(string what, bit matched);
    checks++;
    if (matched && model.errors == 0) begin
      failures++;
      $error("%s: accepted, should be rejected", what);
    end
    model.errors = 0;
  endtask

  task automatic expect_true(string what, bit condition);
    checks++;
    if (!condition) begin
      failures++;
      $error("%s", what);
    end
  endtask

  // SEQUENCES

  // WriteUniqueFull, SF miss, no DWT, combined responses, no allocation
  task automatic write_unique_full_combined();
    logic [ADDR_W-1:0] addr;
    tb_line_t data;
    tb_line_t memory;
    addr = 52'h0_0000_0001_0000;
    data = pattern(1);
    model = new();
    model.quiet = 1;
    model.observe_request(request(0, 5, WRITE_UNIQUE_FULL, addr, 0));
    reject("DBIDResp with rsp_combined set", model.observe_txrsp(home_rsp(0, 5, DBID_RESP, 3)));
    accept("CompDBIDResp", model.observe_txrsp(home_rsp(0, 5, COMP_DBID_RESP, 3)));
    reject("second CompDBIDResp", model.observe_txrsp(home_rsp(0, 5, COMP_DBID_RESP, 3)));
    reject("SN write before the data", model.observe_sn_txreq(
           sn_request(8'h40, WRITE_NO_SNP_FULL, addr)));
    model.observe_rxdat(data_message(0, HN, 3, NON_COPY_BACK_WR_DATA, data));
    accept("WriteNoSnpFull to the SN", model.observe_sn_txreq(
           sn_request(8'h41, WRITE_NO_SNP_FULL, addr)));
    model.observe_sn_rxrsp(sn_rsp(8'h41, COMP_DBID_RESP, 9));
    expect_true("memory not yet written before the data", !model.expected_memory(
                line_of(addr), memory) || memory != data);
    accept("write data to the SN", model.observe_sn_txdat(
           data_message(HN, SN, 9, NON_COPY_BACK_WR_DATA, data)));
    void'(model.expected_memory(line_of(addr), memory));
    expect_true("memory holds the written line", memory.data == data.data);
    expect_true("transaction released", model.live_count() == 0);

    // The same sequence with a wrong byte in the data sent to the SN
    model = new();
    model.quiet = 1;
    model.observe_request(request(0, 5, WRITE_UNIQUE_FULL, addr, 0));
    void'(model.observe_txrsp(home_rsp(0, 5, COMP_DBID_RESP, 3)));
    model.observe_rxdat(data_message(0, HN, 3, NON_COPY_BACK_WR_DATA, data));
    void'(model.observe_sn_txreq(sn_request(8'h41, WRITE_NO_SNP_FULL, addr)));
    model.observe_sn_rxrsp(sn_rsp(8'h41, DBID_RESP, 9));
    reject("write data with a wrong byte", model.observe_sn_txdat(
           data_message(HN, SN, 9, NON_COPY_BACK_WR_DATA, pattern(2))));
  endtask

  // Separate responses: DBIDResp, then Comp without waiting for data
  task automatic write_unique_full_separate();
    logic [ADDR_W-1:0] addr;
    mode_t mode;
    addr = 52'h0_0000_0002_0000;
    model = new();
    model.quiet = 1;
    mode = MODE_RESET;
    mode.rsp_combined = 0;
    model.write_mode(mode);
    model.observe_request(request(1, 7, WRITE_UNIQUE_FULL, addr, 0));
    reject("CompDBIDResp with rsp_combined clear", model.observe_txrsp(
           home_rsp(1, 7, COMP_DBID_RESP, 4)));
    accept("DBIDResp", model.observe_txrsp(home_rsp(1, 7, DBID_RESP, 4)));
    reject("Comp with another DBID", model.observe_txrsp(home_rsp(1, 7, COMP, 5)));
    model = new();
    model.quiet = 1;
    model.write_mode(mode);
    model.observe_request(request(1, 7, WRITE_UNIQUE_FULL, addr, 0));
    accept("DBIDResp", model.observe_txrsp(home_rsp(1, 7, DBID_RESP, 4)));
    accept("Comp before the data", model.observe_txrsp(home_rsp(1, 7, COMP, 4)));
    model.observe_rxdat(data_message(1, HN, 4, NON_COPY_BACK_WR_DATA, pattern(3)));
    accept("WriteNoSnpFull", model.observe_sn_txreq(sn_request(8'h40, WRITE_NO_SNP_FULL, addr)));
  endtask

  // ReadShared on an empty SF, filled through Home, then a second reader snoops the owner
  task automatic read_shared_fill_then_snoop();
    logic [ADDR_W-1:0] addr;
    tb_line_t memory_line;
    tb_data_msg_t compdata;
    addr = 52'h0_0000_0003_0040;
    memory_line = pattern(4);
    model = new();
    model.quiet = 1;
    model.preload_memory(line_of(addr), memory_line);
    model.observe_request(request(0, 1, READ_SHARED, addr));
    reject("DMT read while a fill is planned", model.observe_sn_txreq(
           sn_request(8'h40, READ_NO_SNP, addr, 0, 1)));
    model = new();
    model.quiet = 1;
    model.preload_memory(line_of(addr), memory_line);
    model.observe_request(request(0, 1, READ_SHARED, addr));
    accept("ReadNoSnp through Home", model.observe_sn_txreq(sn_request(8'h41, READ_NO_SNP, addr)));
    compdata = data_message(HN, 0, 1, COMP_DATA, memory_line, RESP_SC, 6);
    reject("CompData before the SN data", model.observe_txdat(compdata));
    model.observe_sn_rxdat(data_message(SN, HN, 8'h41, COMP_DATA, memory_line, RESP_UC));
    reject("CompData_SC for an empty SF", model.observe_txdat(compdata));
    model = new();
    model.quiet = 1;
    model.preload_memory(line_of(addr), memory_line);
    model.observe_request(request(0, 1, READ_SHARED, addr));
    accept("ReadNoSnp through Home", model.observe_sn_txreq(sn_request(8'h41, READ_NO_SNP, addr)));
    model.observe_sn_rxdat(data_message(SN, HN, 8'h41, COMP_DATA, memory_line, RESP_UC));
    compdata = data_message(HN, 0, 1, COMP_DATA, memory_line, RESP_UC, 6);
    accept("CompData_UC with memory data", model.observe_txdat(compdata));
    model.observe_rxrsp(rn_rsp(0, 6, COMP_ACK));
    expect_true("read released after CompAck", model.live_count() == 0);

    // RN0 is the owner now, so RN1's ReadShared snoops it with RetToSrc
    model.observe_request(request(1, 2, READ_SHARED, addr));
    reject("SnpShared without RetToSrc", model.observe_txsnp(snoop(7, SNP_SHARED, 16'h0001, addr, 0)
           ));
    model = rebuild_owned(addr, memory_line);
    accept("SnpShared to the owner", model.observe_txsnp(snoop(7, SNP_SHARED, 16'h0001, addr, 1)));
    model.observe_rxdat(data_message(0, HN, 7, SNP_RESP_DATA, memory_line, RESP_SC));
    compdata = data_message(HN, 1, 2, COMP_DATA, memory_line, RESP_SC, 7);
    accept("CompData_SC from the snoop data", model.observe_txdat(compdata));
  endtask

  // A model where RN0 owns the line after a filled ReadShared, and RN1 reads it
  function automatic jun_ref_model rebuild_owned(logic [ADDR_W-1:0] addr, tb_line_t memory_line);
    jun_ref_model fresh;
    rsp_flit_t ack;
    fresh = new();
    fresh.quiet = 1;
    fresh.preload_memory(line_of(addr), memory_line);
    fresh.observe_request(request(0, 1, READ_SHARED, addr));
    void'(fresh.observe_sn_txreq(sn_request(8'h41, READ_NO_SNP, addr)));
    fresh.observe_sn_rxdat(data_message(SN, HN, 8'h41, COMP_DATA, memory_line, RESP_UC));
    void'(fresh.observe_txdat(data_message(HN, 0, 1, COMP_DATA, memory_line, RESP_UC, 6)));
    ack = rn_rsp(0, 6, COMP_ACK);
    fresh.observe_rxrsp(ack);
    fresh.observe_request(request(1, 2, READ_SHARED, addr));
    return fresh;
  endfunction

  // Partial write with a poisoned word merges into the SLC copy, and a read returns DERR
  task automatic partial_write_poison();
    logic [ADDR_W-1:0] addr;
    tb_line_t memory_line;
    tb_line_t written;
    tb_line_t merged;
    addr = 52'h0_0000_0004_0000;
    memory_line = pattern(5);
    model = rebuild_owned(addr, memory_line);
    void'(model.observe_txsnp(snoop(7, SNP_SHARED, 16'h0001, addr, 1)));
    model.observe_rxdat(data_message(0, HN, 7, SNP_RESP_DATA, memory_line, RESP_SC));
    void'(model.observe_txdat(data_message(HN, 1, 2, COMP_DATA, memory_line, RESP_SC, 7)));
    model.observe_rxrsp(rn_rsp(1, 7, COMP_ACK));
    expect_true("both reads released", model.live_count() == 0);

    // RN2 writes bytes of words 0 and 1 with word 1 poisoned, both sharers are snooped
    model.observe_request(request(2, 9, WRITE_UNIQUE_PTL, addr));
    reject("SnpUnique to one sharer only", model.observe_txsnp(
           snoop(11, SNP_UNIQUE, 16'h0001, addr, 0)));
    model.errors = 0;
    model = rebuild_owned(addr, memory_line);
    void'(model.observe_txsnp(snoop(7, SNP_SHARED, 16'h0001, addr, 1)));
    model.observe_rxdat(data_message(0, HN, 7, SNP_RESP_DATA, memory_line, RESP_SC));
    void'(model.observe_txdat(data_message(HN, 1, 2, COMP_DATA, memory_line, RESP_SC, 7)));
    model.observe_rxrsp(rn_rsp(1, 7, COMP_ACK));
    model.observe_request(request(2, 9, WRITE_UNIQUE_PTL, addr));
    accept("SnpUnique to both sharers", model.observe_txsnp(snoop(11, SNP_UNIQUE, 16'h0003, addr, 0)
           ));
    reject("CompDBIDResp before the snoop responses", model.observe_txrsp(
           home_rsp(2, 9, COMP_DBID_RESP, 11)));
    model.observe_rxrsp(rn_rsp(0, 11, SNP_RESP, RESP_I));
    model.observe_rxrsp(rn_rsp(1, 11, SNP_RESP, RESP_I));
    accept("CompDBIDResp", model.observe_txrsp(home_rsp(2, 9, COMP_DBID_RESP, 11)));
    written = pattern(6, 0);
    written.poison = 8'b0000_0010;
    model.observe_rxdat(data_message(2, HN, 11, NON_COPY_BACK_WR_DATA, written));
    expect_true("write released", model.live_count() == 0);

    // SLC copy was filled clean by the first read, so the write merges there
    merged = merge_line(memory_line, written);
    expect_true("word 1 poisoned, word 0 clean", merged.poison == 8'b0000_0010);
    model.observe_request(request(3, 4, READ_ONCE, addr));
    begin
      tb_data_msg_t message;
      message = data_message(HN, 3, 4, COMP_DATA, merged, RESP_I, 12);
      message.header.resp_err = RESP_ERR_DERR;
      accept("CompData_I with DERR and the merged line", model.observe_txdat(message));
    end
  endtask

  // The same read answered with RespErr OK must fail
  task automatic partial_write_poison_negative();
    logic [ADDR_W-1:0] addr;
    tb_line_t memory_line;
    tb_line_t written;
    addr = 52'h0_0000_0004_0000;
    memory_line = pattern(5);
    model = rebuild_owned(addr, memory_line);
    void'(model.observe_txsnp(snoop(7, SNP_SHARED, 16'h0001, addr, 1)));
    model.observe_rxdat(data_message(0, HN, 7, SNP_RESP_DATA, memory_line, RESP_SC));
    void'(model.observe_txdat(data_message(HN, 1, 2, COMP_DATA, memory_line, RESP_SC, 7)));
    model.observe_rxrsp(rn_rsp(1, 7, COMP_ACK));
    model.observe_request(request(2, 9, WRITE_UNIQUE_PTL, addr));
    void'(model.observe_txsnp(snoop(11, SNP_UNIQUE, 16'h0003, addr, 0)));
    model.observe_rxrsp(rn_rsp(0, 11, SNP_RESP, RESP_I));
    model.observe_rxrsp(rn_rsp(1, 11, SNP_RESP, RESP_I));
    void'(model.observe_txrsp(home_rsp(2, 9, COMP_DBID_RESP, 11)));
    written = pattern(6, 0);
    written.poison = 8'b0000_0010;
    model.observe_rxdat(data_message(2, HN, 11, NON_COPY_BACK_WR_DATA, written));
    model.observe_request(request(3, 4, READ_ONCE, addr));
    model.errors = 0;
    reject("CompData with RespErr OK for poisoned data", model.observe_txdat(
           data_message(HN, 3, 4, COMP_DATA, merge_line(memory_line, written), RESP_I, 12)));
  endtask

  // Credits go in RetryAck order
  task automatic grant_order();
    model = new();
    model.quiet = 1;
    model.observe_request(request(1, 1, READ_ONCE, 52'h100));
    model.observe_request(request(2, 1, READ_ONCE, 52'h200));
    accept("RetryAck to RN1", model.observe_txrsp(home_rsp(1, 1, RETRY_ACK, 0)));
    accept("RetryAck to RN2", model.observe_txrsp(home_rsp(2, 1, RETRY_ACK, 0)));
    reject("PCrdGrant to RN2 first", model.observe_txrsp(home_rsp(2, 0, PCRD_GRANT, 0)));
    accept("PCrdGrant to RN1", model.observe_txrsp(home_rsp(1, 0, PCRD_GRANT, 0)));
  endtask

  // A request retried one cycle ahead of a credited re-send on its line. The re-send's
  // ReadNoSnp is the first sign of a pass and shows that the CleanShared was retried.
  task automatic retried_ahead_of_resend();
    logic [ADDR_W-1:0] addr;
    req_flit_t resend;
    tb_line_t memory_line;
    addr = 52'h0_0000_0006_0040;
    memory_line = pattern(8);
    model = new();
    model.quiet = 1;
    model.preload_memory(line_of(addr), memory_line);
    model.observe_request(request(1, 1, READ_SHARED, addr));
    accept("RetryAck to the ReadShared", model.observe_txrsp(home_rsp(1, 1, RETRY_ACK, 0)));
    accept("PCrdGrant to RN1", model.observe_txrsp(home_rsp(1, 0, PCRD_GRANT, 0)));
    model.observe_request(request(2, 2, CLEAN_SHARED, addr));
    resend = request(1, 1, READ_SHARED, addr);
    resend.allow_retry = 1'b0;
    model.observe_request(resend);
    accept("ReadNoSnp of the re-sent ReadShared", model.observe_sn_txreq(
           sn_request(8'h42, READ_NO_SNP, addr)));
    accept("RetryAck to the CleanShared", model.observe_txrsp(home_rsp(2, 2, RETRY_ACK, 0)));
    model.observe_sn_rxdat(data_message(SN, HN, 8'h42, COMP_DATA, memory_line, RESP_UC));
    accept("CompData_UC to RN1", model.observe_txdat(
           data_message(HN, 1, 1, COMP_DATA, memory_line, RESP_UC, 6)));
    model.observe_rxrsp(rn_rsp(1, 6, COMP_ACK));
    expect_true("re-sent read released", model.live_count() == 0);
  endtask

  // A ReadShared that arrives while its line is in the SF victim buffer passes only once
  // the back-invalidation's dirty data is placed in the SLC copy, and reads that data
  task automatic read_behind_back_invalidation();
    logic [ADDR_W-1:0] addr;
    req_flit_t request_flit;
    tb_line_t memory_line;
    tb_line_t dirty;
    addr = 52'h0_0000_0007_0080;
    memory_line = pattern(9);
    dirty = pattern(10);
    model = new();
    model.quiet = 1;
    model.preload_memory(line_of(addr), memory_line);
    model.observe_request(request(0, 1, READ_SHARED, addr));
    void'(model.observe_sn_txreq(sn_request(8'h41, READ_NO_SNP, addr)));
    model.observe_sn_rxdat(data_message(SN, HN, 8'h41, COMP_DATA, memory_line, RESP_UC));
    void'(model.observe_txdat(data_message(HN, 0, 1, COMP_DATA, memory_line, RESP_UC, 6)));
    model.observe_rxrsp(rn_rsp(0, 6, COMP_ACK));
    accept("back-invalidation of the owner", model.observe_txsnp(
           snoop(64, SNP_CLEAN_INVALID, 16'h0001, addr, 0)));
    request_flit = request(1, 2, READ_SHARED, addr);
    request_flit.allow_retry = 1'b0;
    model.observe_request(request_flit);
    model.observe_rxdat(data_message(0, HN, 64, SNP_RESP_DATA, dirty, RESP_I_PD));
    accept("CompData_UC with the back-invalidated data", model.observe_txdat(
           data_message(HN, 1, 2, COMP_DATA, dirty, RESP_UC, 7)));
    model.observe_rxrsp(rn_rsp(1, 7, COMP_ACK));
    expect_true("read released", model.live_count() == 0);
  endtask

  // RN0's dirty copy is back-invalidated with no SLC copy, a ReadShared of RN1 waits,
  // and the victim's WriteNoSnpFull fails with NDERR
  function automatic jun_ref_model failed_victim_write(logic [ADDR_W-1:0] addr,
                                                       tb_line_t memory_line, tb_line_t dirty);
    jun_ref_model fresh;
    req_flit_t waiting;
    rsp_flit_t notice;
    fresh = new();
    fresh.quiet = 1;
    fresh.preload_memory(line_of(addr), memory_line);
    fresh.observe_request(request(0, 1, READ_UNIQUE, addr, 0));
    void'(fresh.observe_sn_txreq(sn_request(8'h40, READ_NO_SNP, addr, 0, 1)));
    notice = sn_rsp(8'h40, SN_NOTICE);
    notice.resp = 3'(NOTICE_COMP_DATA);
    fresh.observe_sn_rxrsp(notice);
    fresh.observe_rxrsp(rn_rsp(0, 8'h40, COMP_ACK));
    void'(fresh.observe_txsnp(snoop(64, SNP_CLEAN_INVALID, 16'h0001, addr, 0)));
    waiting = request(1, 2, READ_SHARED, addr);
    waiting.allow_retry = 1'b0;
    fresh.observe_request(waiting);
    fresh.observe_rxdat(data_message(0, HN, 64, SNP_RESP_DATA, dirty, RESP_I_PD));
    void'(fresh.observe_sn_txreq(sn_request(8'h41, WRITE_NO_SNP_FULL, addr)));
    fresh.observe_sn_rxrsp(sn_rsp(8'h41, DBID_RESP, 9));
    void'(fresh.observe_sn_txdat(data_message(HN, SN, 9, NON_COPY_BACK_WR_DATA, dirty)));
    fresh.observe_sn_rxrsp(sn_rsp(8'h41, COMP, 0, RESP_ERR_NDERR));
    return fresh;
  endfunction

  // The waiting read passes once the reissue has succeeded, or after a second failure
  // finds the line parked poisoned, never at the first failure
  task automatic read_behind_failed_victim_write();
    logic [ADDR_W-1:0] addr;
    tb_line_t memory_line;
    tb_line_t dirty;
    tb_line_t memory;
    tb_data_msg_t compdata;
    addr = 52'h0_0000_0008_00c0;
    memory_line = pattern(11);
    dirty = pattern(12);
    model = failed_victim_write(addr, memory_line, dirty);
    expect_true("victim write accepted", model.errors == 0);
    reject("ReadNoSnp of the waiting read after the first failure", model.observe_sn_txreq(
           sn_request(8'h43, READ_NO_SNP, addr)));

    model = failed_victim_write(addr, memory_line, dirty);
    accept("reissued WriteNoSnpFull", model.observe_sn_txreq(
           sn_request(8'h42, WRITE_NO_SNP_FULL, addr)));
    reject("ReadNoSnp of the waiting read before the reissue's Comp", model.observe_sn_txreq(
           sn_request(8'h43, READ_NO_SNP, addr)));

    model = failed_victim_write(addr, memory_line, dirty);
    void'(model.observe_sn_txreq(sn_request(8'h42, WRITE_NO_SNP_FULL, addr)));
    model.observe_sn_rxrsp(sn_rsp(8'h42, COMP_DBID_RESP, 10));
    accept("reissue data", model.observe_sn_txdat(
           data_message(HN, SN, 10, NON_COPY_BACK_WR_DATA, dirty)));
    accept("ReadNoSnp of the waiting read after the reissue", model.observe_sn_txreq(
           sn_request(8'h43, READ_NO_SNP, addr)));
    void'(model.expected_memory(line_of(addr), memory));
    expect_true("memory holds the victim data", memory.data == dirty.data);

    model = failed_victim_write(addr, memory_line, dirty);
    void'(model.observe_sn_txreq(sn_request(8'h42, WRITE_NO_SNP_FULL, addr)));
    model.observe_sn_rxrsp(sn_rsp(8'h42, DBID_RESP, 10));
    void'(model.observe_sn_txdat(data_message(HN, SN, 10, NON_COPY_BACK_WR_DATA, dirty)));
    model.observe_sn_rxrsp(sn_rsp(8'h42, COMP, 0, RESP_ERR_NDERR));
    expect_true("line parked poisoned after the second failure",
                model.lines[line_of(addr)].slc == SLC_ST_POISONED);
    reject("ReadNoSnp of the waiting read after the line was parked", model.observe_sn_txreq(
           sn_request(8'h43, READ_NO_SNP, addr)));
    model = failed_victim_write(addr, memory_line, dirty);
    void'(model.observe_sn_txreq(sn_request(8'h42, WRITE_NO_SNP_FULL, addr)));
    model.observe_sn_rxrsp(sn_rsp(8'h42, DBID_RESP, 10));
    void'(model.observe_sn_txdat(data_message(HN, SN, 10, NON_COPY_BACK_WR_DATA, dirty)));
    model.observe_sn_rxrsp(sn_rsp(8'h42, COMP, 0, RESP_ERR_NDERR));
    compdata = data_message(HN, 1, 2, COMP_DATA, poisoned_line(), RESP_UC, 7);
    compdata.header.resp_err = RESP_ERR_DERR;
    accept("CompData of the parked line, poisoned with DERR", model.observe_txdat(compdata));
  endtask

  // WriteBackFull racing a snoop that took the dirty line: Resp I data is dropped
  task automatic write_back_race();
    logic [ADDR_W-1:0] addr;
    tb_line_t dirty;
    addr = 52'h0_0000_0005_0000;
    dirty = pattern(7);
    model = new();
    model.quiet = 1;
    model.observe_request(request(0, 1, READ_UNIQUE, addr, 0));
    void'(model.observe_sn_txreq(sn_request(8'h40, READ_NO_SNP, addr, 0, 1)));
    begin
      rsp_flit_t notice;
      notice = sn_rsp(8'h40, SN_NOTICE);
      notice.resp = 3'(NOTICE_COMP_DATA);
      model.observe_sn_rxrsp(notice);
    end
    model.observe_rxrsp(rn_rsp(0, 8'h40, COMP_ACK));
    expect_true("DMT read released", model.live_count() == 0);
    model.observe_request(request(1, 2, READ_SHARED, addr));
    model.observe_request(request(0, 3, WRITE_BACK_FULL, addr));
    accept("SnpShared to RN0", model.observe_txsnp(snoop(5, SNP_SHARED, 16'h0001, addr, 1)));
    model.observe_rxdat(data_message(0, HN, 5, SNP_RESP_DATA, dirty, RESP_SC_PD));
    accept("CompData_SC", model.observe_txdat(data_message(HN, 1, 2, COMP_DATA, dirty, RESP_SC, 5)
           ));
    model.observe_rxrsp(rn_rsp(1, 5, COMP_ACK));
    accept("CompDBIDResp to the WriteBackFull", model.observe_txrsp(
           home_rsp(0, 3, COMP_DBID_RESP, 6)));
    model.observe_rxdat(data_message(0, HN, 6, COPY_BACK_WR_DATA, '0, RESP_SC));
    expect_true("all released", model.live_count() == 0);
    expect_true("snoop data kept dirty at Home, Resp SC CopyBack data dropped", model.lines[line_of(
                addr)].slc == SLC_ST_DIRTY && model.lines[line_of(addr
                )].slc_data.data == dirty.data);
    reject("second CompDBIDResp to the WriteBackFull", model.observe_txrsp(
           home_rsp(0, 3, COMP_DBID_RESP, 6)));
  endtask

  initial begin
    write_unique_full_combined();
    write_unique_full_separate();
    read_shared_fill_then_snoop();
    partial_write_poison();
    partial_write_poison_negative();
    grant_order();
    write_back_race();
    retried_ahead_of_resend();
    read_behind_back_invalidation();
    read_behind_failed_victim_write();
    $display("%0d checks, %0d failures", checks, failures);
    if (failures == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
