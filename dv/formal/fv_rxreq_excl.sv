// Formal harness of the exclusive monitor with four agents on four entries and two lines.
module fv_rxreq_excl (
    input logic clk,
    input logic rst_n,

    // Free stimulus, made legal below
    input logic                pass_offer,
    input logic                pass_other_kind,
    input logic                line_select,
    input jun_pkg::req_info_t  info_offer,
    input logic                update_offer
);

  import jun_pkg::*;

  localparam int unsigned AGENTS = 4;

  localparam jun_cfg_t CFG = fv_cfg_pkg::fv_cfg_excl(AGENTS);

  // RESET
  logic reset_done_q;

  fv_reset u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .reset_done(reset_done_q)
  );

  // STIMULUS
  // Agents are SrcID 0 or 1 with LPID 0 or 1. Every tracker entry shows the same request,
  // so the entry read in P1 is the request of the pass.
  logic                          pass_valid;
  pass_req_t                     pass_req;
  req_info_t                     info;
  req_info_t [TRACKER_MAX-1:0]   entry_info;
  excl_result_t                  excl_result;
  logic                          excl_update;

  always_comb begin
    info = info_offer;
    info.info = op_info(info_offer.opcode);
    info.src_id = NODE_ID_W'(info_offer.src_id[0]);
    info.lpid = LPID_W'(info_offer.lpid[0]);
    entry_info = {TRACKER_MAX{info}};
  end

  always_comb begin
    pass_req = '0;
    pass_req.kind = pass_other_kind ? PASS_UNDO : PASS_REQUEST;
    pass_req.line_addr = LINE_ADDR_W'(line_select);
  end

  assign pass_valid = pass_offer;

  jun_rxreq_excl #(
      .CFG(CFG)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .pass_valid (pass_valid),
      .pass_req   (pass_req),
      .entry_info (entry_info),
      .excl_result(excl_result),
      .excl_update(excl_update)
  );

  // REFERENCE CLASSES
  // Taken from the opcode lists of the exclusive accesses in the flows specification.
  function automatic logic spec_load(input req_info_t request);
    return request.excl && request.opcode inside {READ_NO_SNP, READ_CLEAN,
        READ_NOT_SHARED_DIRTY, READ_SHARED, READ_PREFER_UNIQUE};
  endfunction

  function automatic logic spec_store(input req_info_t request);
    return request.excl && request.opcode inside {CLEAN_UNIQUE, MAKE_READ_UNIQUE,
        WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL, WRITE_NO_SNP_DEF, WRITE_NO_SNP_PTL_CLEAN_INV,
        WRITE_NO_SNP_PTL_CLEAN_SH, WRITE_NO_SNP_FULL_CLEAN_INV, WRITE_NO_SNP_FULL_CLEAN_SH,
        WRITE_NO_SNP_PTL_CLEAN_INV_POPA, WRITE_NO_SNP_FULL_CLEAN_INV_POPA,
        WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP, WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP};
  endfunction

  function automatic logic spec_clears(input req_info_t request);
    return request.opcode inside {READ_UNIQUE, READ_PREFER_UNIQUE, MAKE_READ_UNIQUE,
        CLEAN_UNIQUE, MAKE_UNIQUE, WRITE_NO_SNP_PTL, WRITE_NO_SNP_FULL, WRITE_NO_SNP_DEF,
        WRITE_UNIQUE_PTL, WRITE_UNIQUE_FULL, WRITE_UNIQUE_PTL_STASH, WRITE_UNIQUE_FULL_STASH,
        WRITE_NO_SNP_ZERO, WRITE_UNIQUE_ZERO, WRITE_NO_SNP_PTL_CLEAN_INV,
        WRITE_NO_SNP_PTL_CLEAN_SH, WRITE_NO_SNP_FULL_CLEAN_INV, WRITE_NO_SNP_FULL_CLEAN_SH,
        WRITE_UNIQUE_PTL_CLEAN_SH, WRITE_UNIQUE_FULL_CLEAN_SH, WRITE_NO_SNP_PTL_CLEAN_INV_POPA,
        WRITE_NO_SNP_FULL_CLEAN_INV_POPA, WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
        WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP, WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP,
        WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP};
  endfunction

  // PASS COPY
  // The request is read in P1 as the monitor reads it, and decided in P3.
  typedef struct packed {
    logic [1:0] agent;
    logic       line;
    logic       load;
    logic       store;
    logic       clears;
  } pass_t;

  logic        p1_valid_q;
  logic        p1_line_q;
  logic [3:2]  stage_valid_q;
  pass_t [3:2] stage_q;
  pass_t       p1_pass;

  always_comb begin
    p1_pass.agent  = {info.src_id[0], info.lpid[0]};
    p1_pass.line   = p1_line_q;
    p1_pass.load   = spec_load(info);
    p1_pass.store  = spec_store(info);
    p1_pass.clears = spec_clears(info);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q    <= 1'b0;
      p1_line_q     <= 1'b0;
      stage_valid_q <= '0;
      stage_q       <= '0;
    end else begin
      p1_valid_q    <= pass_valid && pass_req.kind == PASS_REQUEST;
      p1_line_q     <= line_select;
      stage_valid_q <= {stage_valid_q[2], p1_valid_q};
      stage_q       <= {stage_q[2], p1_pass};
    end
  end

  // A request pass in P3 is taken or replayed
  assign excl_update = update_offer && stage_valid_q[3];

  // REFERENCE MONITOR
  // With as many entries as agents no entry is ever replaced, so the monitor is one line
  // per agent.
  logic [AGENTS-1:0] held_q;
  logic [AGENTS-1:0] held_line_q;
  pass_t             decide;
  logic              own_hit;

  assign decide  = stage_q[3];
  assign own_hit = held_q[decide.agent] && held_line_q[decide.agent] == decide.line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      held_line_q <= '0;
    end else if (excl_update) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (a != int'(decide.agent) && decide.clears && !(decide.store && !own_hit)
            && held_line_q[a] == decide.line) begin
          held_q[a] <= 1'b0;
        end
      end
      if (decide.load || (decide.store && !own_hit)) begin
        held_q[decide.agent] <= 1'b1;
        held_line_q[decide.agent] <= decide.line;
      end else if (decide.store && own_hit) begin
        held_q[decide.agent] <= 1'b0;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (reset_done_q && rst_n) begin
      a_excl_kind : assert (excl_result.load == (stage_valid_q[3] && decide.load)
                            && excl_result.store == (stage_valid_q[3] && decide.store));

      // A store passes exactly when its own entry holds the line
      if (stage_valid_q[3] && decide.store) begin
        a_excl_store_hit : assert (excl_result.hit == own_hit);
      end
    end
  end

endmodule
