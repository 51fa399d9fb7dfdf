// Snoop response collection: one row per snoop id, taken or dropped beats and SnpResps.
module jun_snp_collect
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type rsp_flit_t = jun_pkg::rsp_flit_t,
    parameter type dat_flit_t = jun_pkg::dat_flit_t,
    localparam int unsigned Ids = TRACKER_MAX + SF_VICTIM_MAX,
    localparam int unsigned IdWidth = DBUF_LINE_W,
    localparam int unsigned IdSpace = 2 ** IdWidth  // state arrays cover every id a flit can name
) (
    input logic clk,
    input logic rst_n,

    // Snoop issue
    input logic                      open_valid,
    input logic        [IdWidth-1:0] open_id,
    input logic        [ RN_MAX-1:0] open_targets,
    input snp_opcode_e               open_opcode,
    input logic                      open_ret_to_src,

    // SnpResp and snoop data beats, routed and registered
    input logic                           rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    input rsp_flit_t                      rsp_flit,
    input dat_flit_t                      dat_flit,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [        RN_MAX-1:0] rsp_rn_hot,  // source RN of rsp_flit, zero if none
    input logic      [        RN_MAX-1:0] dat_rn_hot,  // source RN of dat_flit, zero if none
    input logic                           dat_valid,
    input logic      [WORDS_PER_BEAT-1:0] dat_poison,

    // Message checks, for the error reports and the data buffer write
    output logic [IdWidth-1:0] rsp_id,
    output logic               rsp_known,
    output logic               rsp_take,
    output logic               rsp_resp_ok,
    output logic [IdWidth-1:0] dat_id,
    output logic               dat_known,
    output logic               dat_take,
    output logic               dat_apply,    // taken or dropped
    output logic               dat_quiet,    // dropped because dirty data replaced its message
    output logic               dat_resp_ok,

    // Completion, one a cycle
    output logic               done_valid,
    output logic [IdWidth-1:0] done_id,
    output logic [ RN_MAX-1:0] done_kept,
    output logic [RN_ID_W-1:0] done_data_rn,
    output logic               done_data,
    output logic               done_dirty,
    output logic               done_partial,
    output logic               done_poisoned,
    output logic               done_error,

    output logic [Ids-1:0] waiting  // responses outstanding
);

  // Collection state of one snoop
  typedef struct packed {
    logic [RN_MAX-1:0]         pending;
    logic [RN_MAX-1:0]         kept;
    logic [RN_ID_W-1:0]        data_rn;
    logic [BEATS_PER_LINE-1:0] beats;     // beats of data_rn seen while its message is open
    logic                      data;
    logic                      dirty;
    logic                      partial;
    logic                      poisoned;
    logic                      error;
  } row_t;

  function automatic logic id_exists(input int unsigned id);
    return (id < CFG.tracker_depth) || ((id >= DBUF_SF_VICTIM_BASE) &&
        (id < DBUF_SF_VICTIM_BASE + CFG.sf_victim_depth));
  endfunction

  // Resp values each snoop allows, by message kind
  function automatic logic resp_allowed(input snp_opcode_e opcode, input logic ret_to_src,
                                        input logic data, input logic partial,
                                        input logic [2:0] resp);
    logic allowed;
    allowed = 1'b0;
    if (partial) begin
      allowed = (opcode != SNP_MAKE_INVALID) && (resp == RESP_I_PD);
    end else if (!data) begin
      unique case (opcode)
        SNP_CLEAN, SNP_NOT_SHARED_DIRTY, SNP_SHARED:
        allowed = (resp == RESP_I) || ((resp == RESP_SC) && !ret_to_src);
        SNP_ONCE: allowed = (resp == RESP_I) || ((resp inside {RESP_SC, RESP_UC}) && !ret_to_src);
        SNP_CLEAN_SHARED: allowed = resp inside {RESP_I, RESP_SC, RESP_UC};
        default: allowed = (resp == RESP_I);
      endcase
    end else begin
      unique case (opcode)
        SNP_CLEAN, SNP_NOT_SHARED_DIRTY, SNP_SHARED:
        allowed = (resp inside {RESP_SC_PD, RESP_I_PD}) || ((resp inside {RESP_I, RESP_SC}) &&
                                                              ret_to_src);
        SNP_ONCE:
        allowed = (resp inside {RESP_SC_PD, RESP_I_PD}) ||
            ((resp inside {RESP_I, RESP_SC, RESP_UC}) && ret_to_src);
        SNP_UNIQUE, SNP_CLEAN_INVALID:
        allowed = (resp == RESP_I_PD) || ((resp == RESP_I) && ret_to_src);
        SNP_CLEAN_SHARED: allowed = resp inside {RESP_SC_PD, RESP_I_PD};
        default: allowed = 1'b0;
      endcase
    end
    return allowed;
  endfunction

  // SNOOP STATE
  logic        [IdSpace-1:0]             busy_q;  // issued, completion not yet reported
  logic        [IdSpace-1:0]             done_q;  // every response in
  row_t        [IdSpace-1:0]             row_q;
  snp_opcode_e [IdSpace-1:0]             opcode_q;
  logic        [IdSpace-1:0]             ret_to_src_q;
  logic        [IdSpace-1:0][RN_MAX-1:0] dropping_q;  // a later data message has one beat in
  logic        [IdSpace-1:0][RN_MAX-1:0] superseded_q;  // its open message lost to dirty data
  logic        [IdSpace-1:0]             live;

  assign live    = busy_q & ~done_q;
  assign waiting = live[Ids-1:0];

  // OPEN
  // A snoop's row is written a cycle after its issue, which keeps the flow sequencer's grant off
  // the rows. No response can come back that soon, because the snoop itself leaves through the
  // issue queue at the earliest in the next cycle.
  logic                      open_valid_q;
  logic        [IdWidth-1:0] open_id_q;
  logic        [ RN_MAX-1:0] open_targets_q;
  snp_opcode_e               open_opcode_q;
  logic                      open_ret_to_src_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
    end else begin
      open_valid_q <= open_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (open_valid) begin
      open_id_q         <= open_id;
      open_targets_q    <= open_targets;
      open_opcode_q     <= open_opcode;
      open_ret_to_src_q <= open_ret_to_src;
    end
  end

  // SNOOP RESPONSES
  // A beat and a SnpResp for one snoop can meet here. The beat is applied first and the SnpResp
  // to its result. A SnpResp from the RN whose beat arrives in the same cycle is refused whether
  // or not the beat is taken, which keeps the beat check off the SnpResp path.
  // The first data message of a snoop is kept, unless it is clean and a later one carries
  // dirty data, which then replaces it. A clean message still open then drops its remaining beat
  // quietly. Any other second message is illegal, and it is dropped and logged but still counts
  // as that RN's response once both its beats are in, so the snoop completes and no late beat
  // can reach a reused id.
  // The checks below read the named row for the error reports and the data buffer write. Each
  // row repeats them on its own state in the STATE UPDATE, so no row update waits on a read of
  // the row array.
  logic [RN_ID_W-1:0] rsp_rn;
  logic [RN_ID_W-1:0] dat_rn;
  // The checks read only the pending, data and open-beat fields.
  // verilator lint_off UNUSEDSIGNAL
  row_t               rsp_row;
  row_t               dat_row;
  // verilator lint_on UNUSEDSIGNAL
  logic               same_responder;
  logic               dat_drop;
  logic               dat_partial;
  logic               dat_dirty;
  logic               dat_over;

  assign rsp_id = rsp_flit.txn_id[IdWidth-1:0];
  assign dat_id = dat_flit.txn_id[IdWidth-1:0];
  assign rsp_known = (rsp_flit.txn_id < TXN_ID_W'(IdSpace)) && live[rsp_id];
  assign dat_known = (dat_flit.txn_id < TXN_ID_W'(IdSpace)) && live[dat_id];
  assign rsp_rn = rsp_flit.src_id[RN_ID_W-1:0];
  assign dat_rn = dat_flit.src_id[RN_ID_W-1:0];
  assign rsp_row = row_q[rsp_id];
  assign dat_row = row_q[dat_id];
  assign dat_partial = (dat_flit.opcode == SNP_RESP_DATA_PTL);
  assign dat_dirty = dat_flit.resp[2] || dat_partial;
  assign same_responder = dat_valid && (dat_id == rsp_id) && (dat_flit.src_id == rsp_flit.src_id);

  assign dat_over = dat_valid && dat_known && ((dat_row.pending & dat_rn_hot) != '0) &&
      dat_row.data && !dat_row.dirty && dat_dirty && ((dropping_q[dat_id] & dat_rn_hot) == '0) &&
      !((dat_row.beats != '0) && (dat_row.data_rn == dat_rn));
  assign dat_take = dat_over || (dat_valid && dat_known &&
      ((dat_row.pending & dat_rn_hot) != '0) && (!dat_row.data || ((dat_row.beats != '0) &&
      (dat_row.data_rn == dat_rn) && !dat_row.beats[dat_flit.beat])));
  assign dat_drop = dat_valid && dat_known && ((dat_row.pending & dat_rn_hot) != '0) &&
      dat_row.data && !((dat_row.beats != '0) && (dat_row.data_rn == dat_rn)) && !dat_over;
  assign dat_apply = dat_take || dat_drop;
  assign dat_quiet = dat_drop && ((superseded_q[dat_id] & dat_rn_hot) != '0);

  assign rsp_take = rsp_valid && rsp_known && ((rsp_row.pending & rsp_rn_hot) != '0) &&
      !((rsp_row.beats != '0) && (rsp_row.data_rn == rsp_rn)) &&
      ((dropping_q[rsp_id] & rsp_rn_hot) == '0) &&
      !same_responder;

  assign dat_resp_ok = resp_allowed(
      opcode_q[dat_id], ret_to_src_q[dat_id], 1'b1, dat_partial, dat_flit.resp
  );
  assign rsp_resp_ok = resp_allowed(
      opcode_q[rsp_id], ret_to_src_q[rsp_id], 1'b0, 1'b0, rsp_flit.resp
  );

  // COMPLETION REPORT
  logic [    Ids-1:0] report_grant;
  logic [IdWidth-1:0] report_index;
  logic               report_valid;

  jun_rr_arb #(
      .N(Ids)
  ) u_report_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (done_q[Ids-1:0]),
      .advance    (report_valid),
      .grant      (report_grant),
      .grant_index(report_index),
      .grant_valid(report_valid)
  );

  // STATE UPDATE
  // A dropped message holds its RN pending, so the dropping bits are clear whenever a snoop
  // completes and an issue need not clear them. The done bit is registered from the next state,
  // so the completion arbiter starts from a register.
  for (genvar id = 0; id < IdSpace; id++) begin : gen_id
    if (id_exists(id)) begin : gen_held
      row_t row;
      logic here_live;
      logic dat_pending;
      logic dat_dropping;
      logic dat_superseded;
      logic rsp_pending;
      logic rsp_dropping;
      logic open_hit;
      logic rsp_hit;
      logic dat_hit;
      logic report_hit;
      logic here_take;
      logic here_drop;
      logic here_over;
      logic here_dat_ok;
      logic here_rsp_ok;
      logic here_closes;
      logic [RN_MAX-1:0] dat_kept;
      row_t dat_new;
      row_t rsp_new;
      row_t row_next;
      logic busy_next;

      assign row = row_q[id];
      assign here_live = busy_q[id] && !done_q[id];
      assign dat_pending = (row.pending & dat_rn_hot) != '0;
      assign dat_dropping = (dropping_q[id] & dat_rn_hot) != '0;
      assign dat_superseded = (superseded_q[id] & dat_rn_hot) != '0;
      assign rsp_pending = (row.pending & rsp_rn_hot) != '0;
      assign rsp_dropping = (dropping_q[id] & rsp_rn_hot) != '0;

      assign here_over = dat_valid && (dat_flit.txn_id == TXN_ID_W'(id)) && here_live &&
          dat_pending && row.data && !row.dirty && dat_dirty && !dat_dropping &&
          !((row.beats != '0) && (row.data_rn == dat_rn));
      assign here_take = here_over || (dat_valid && (dat_flit.txn_id == TXN_ID_W'(id)) &&
          here_live && dat_pending && (!row.data || ((row.beats != '0) && (row.data_rn == dat_rn) &&
                         !row.beats[dat_flit.beat])));
      assign here_drop = dat_valid && (dat_flit.txn_id == TXN_ID_W'(id)) && here_live &&
          dat_pending && row.data && !((row.beats != '0) && (row.data_rn == dat_rn)) && !here_over;
      assign dat_hit = here_take || here_drop;

      assign rsp_hit = rsp_valid && (rsp_flit.txn_id == TXN_ID_W'(id)) && here_live &&
          rsp_pending && !((row.beats != '0) && (row.data_rn == rsp_rn)) && !rsp_dropping &&
          !same_responder;

      assign open_hit = open_valid_q && (open_id_q == IdWidth'(id));
      assign report_hit = report_valid && report_grant[id];

      assign here_dat_ok = resp_allowed(
          opcode_q[id], ret_to_src_q[id], 1'b1, dat_partial, dat_flit.resp
      );
      assign here_rsp_ok = resp_allowed(opcode_q[id], ret_to_src_q[id], 1'b0, 1'b0, rsp_flit.resp);
      assign here_closes = (row.beats != '0);
      assign dat_kept = (row.kept & ~dat_rn_hot) |
          (dat_rn_hot & {RN_MAX{dat_flit.resp[1:0] != 2'b00}});

      always_comb begin
        dat_new = row;
        if (here_drop) begin
          if (dat_dropping) begin
            dat_new.pending = row.pending & ~dat_rn_hot;
            dat_new.kept    = dat_kept;
          end
          dat_new.error = row.error || !dat_superseded;
        end else if (here_over) begin
          // Partial dirty data keeps the clean bytes beside it, and their poison with them
          dat_new.data_rn              = dat_rn;
          dat_new.beats                = '0;
          dat_new.beats[dat_flit.beat] = 1'b1;
          dat_new.dirty                = 1'b1;
          dat_new.partial              = dat_partial;
          dat_new.poisoned             = (dat_partial && row.poisoned) || (dat_poison != '0);
          dat_new.error                = row.error || !here_dat_ok;
        end else begin
          if (here_closes) begin
            dat_new.pending = row.pending & ~dat_rn_hot;
            dat_new.kept    = dat_kept;
            dat_new.beats   = '0;
          end else begin
            dat_new.data_rn              = dat_rn;
            dat_new.beats[dat_flit.beat] = 1'b1;
          end
          dat_new.data     = 1'b1;
          dat_new.dirty    = row.dirty || dat_flit.resp[2];
          dat_new.partial  = row.partial || dat_partial;
          dat_new.poisoned = row.poisoned || (dat_poison != '0);
          dat_new.error    = row.error || !here_dat_ok;
        end

        rsp_new = dat_hit ? dat_new : row;
        rsp_new.pending = rsp_new.pending & ~rsp_rn_hot;
        rsp_new.kept    = (rsp_new.kept & ~rsp_rn_hot) |
            (rsp_rn_hot & {RN_MAX{rsp_flit.resp[1:0] != 2'b00}});
        rsp_new.error = rsp_new.error || !here_rsp_ok;

        row_next = row;
        busy_next = busy_q[id];
        if (open_hit) begin
          busy_next        = 1'b1;
          row_next         = '0;
          row_next.pending = open_targets_q;
        end else if (rsp_hit) begin
          row_next = rsp_new;
        end else if (dat_hit) begin
          row_next = dat_new;
        end else if (report_hit) begin
          busy_next = 1'b0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q[id] <= 1'b0;
          done_q[id] <= 1'b0;
          row_q[id]  <= '0;
        end else begin
          busy_q[id] <= busy_next;
          done_q[id] <= busy_next && (row_next.pending == '0);
          row_q[id]  <= row_next;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          opcode_q[id]     <= SNP_LCRD_RETURN;
          ret_to_src_q[id] <= 1'b0;
        end else if (open_hit) begin
          opcode_q[id]     <= open_opcode_q;
          ret_to_src_q[id] <= open_ret_to_src_q;
        end
      end

      // A clean message still open when dirty data replaces it has one beat left, which is
      // then dropped like the second beat of an illegal message, but not logged.
      logic [RN_MAX-1:0] dropping_next;
      logic [RN_MAX-1:0] superseded_next;

      always_comb begin
        dropping_next   = dropping_q[id];
        superseded_next = superseded_q[id];
        if (here_drop) begin
          dropping_next = dropping_q[id] ^ dat_rn_hot;
          if (dat_dropping) superseded_next = superseded_q[id] & ~dat_rn_hot;
        end else if (here_over && (row.beats != '0)) begin
          dropping_next[row.data_rn]   = 1'b1;
          superseded_next[row.data_rn] = 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dropping_q[id]   <= '0;
          superseded_q[id] <= '0;
        end else begin
          dropping_q[id]   <= dropping_next;
          superseded_q[id] <= superseded_next;
        end
      end
    end else begin : gen_absent
      assign busy_q[id]       = 1'b0;
      assign done_q[id]       = 1'b0;
      assign row_q[id]        = '0;
      assign opcode_q[id]     = SNP_LCRD_RETURN;
      assign ret_to_src_q[id] = 1'b0;
      assign dropping_q[id]   = '0;
      assign superseded_q[id] = '0;
    end
  end

  // COMPLETION EVENT
  // Pending bits and open beats are all clear by now, so only the summary is kept.
  typedef struct packed {
    logic [RN_MAX-1:0]  kept;
    logic [RN_ID_W-1:0] data_rn;
    logic               data;
    logic               dirty;
    logic               partial;
    logic               poisoned;
    logic               error;
  } summary_t;

  logic                   event_valid_q;
  logic     [IdWidth-1:0] event_id_q;
  summary_t               event_q;
  // verilator lint_off UNUSEDSIGNAL
  row_t                   report_row;
  // verilator lint_on UNUSEDSIGNAL

  // One-hot select, because the arbiter and this select share a cycle.
  always_comb begin
    report_row = '0;
    for (int id = 0; id < Ids; id++) begin
      report_row |= report_grant[id] ? row_q[id] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_id_q    <= '0;
      event_q       <= '0;
    end else begin
      event_valid_q <= report_valid;
      if (report_valid) begin
        event_id_q <= report_index;
        event_q <= '{
            kept: report_row.kept,
            data_rn: report_row.data_rn,
            data: report_row.data,
            dirty: report_row.dirty,
            partial: report_row.partial,
            poisoned: report_row.poisoned,
            error: report_row.error
        };
      end
    end
  end

  assign done_valid    = event_valid_q;
  assign done_id       = event_id_q;
  assign done_kept     = event_q.kept;
  assign done_data_rn  = event_q.data_rn;
  assign done_data     = event_q.data;
  assign done_dirty    = event_q.dirty;
  assign done_partial  = event_q.partial;
  assign done_poisoned = event_q.poisoned;
  assign done_error    = event_q.error;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); open_id_held :
  assert property (open_valid |-> id_exists(int'(open_id)))
  else $error("jun_snp_collect: snoop id %0d does not exist in this build", open_id);

  open_id_free :
  assert property (open_valid |-> !busy_q[open_id])
  else $error("jun_snp_collect: snoop id %0d reused before its completion", open_id);

  take_or_drop :
  assert property (!(dat_take && dat_drop))
  else $error("jun_snp_collect: snoop beat of id %0d both taken and dropped", dat_id);

  dropping_is_pending :
  assert property (dat_valid && dat_known |-> (dropping_q[dat_id] & ~dat_row.pending) == '0)
  else $error("jun_snp_collect: id %0d drops data of an RN that is not pending", dat_id);

  for (genvar id = 0; id < Ids; id++) begin : gen_done_check
    done_from_row :
    assert property (done_q[id] == (busy_q[id] && row_q[id].pending == '0))
    else $error("jun_snp_collect: done bit of id %0d disagrees with its row", id);
  end

  superseded_is_dropping :
  assert property (dat_valid && dat_known |-> (superseded_q[dat_id] & ~dropping_q[dat_id]) == '0)
  else $error("jun_snp_collect: id %0d holds a replaced message with no beat left", dat_id);

  drop_after_data :
  assert property (dat_drop |-> dat_row.data && dat_row.pending[dat_rn])
  else $error("jun_snp_collect: snoop beat of id %0d dropped before any data", dat_id);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
