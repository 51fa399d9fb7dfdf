// Flow table of the P3 decision: the pass result, SF change and tag change of each pass kind.
module jun_pass_flow
  import jun_pkg::*;
#(
    parameter type req_info_t = jun_pkg::req_info_t,
    parameter type pass_result_t = jun_pkg::pass_result_t
) (
    input logic clk,
    input logic rst_n,
    input logic live,   // P3 holds a pass other than an init sweep

    // Pass and request
    input pass_kind_e kind,
    input logic [DBUF_LINE_W-1:0] owner,
    input logic [LINE_ADDR_W-1:0] line_addr,
    input logic [SLC_SET_W-1:0] slc_set,
    // Only some request and mode fields are read here.
    // verilator lint_off UNUSEDSIGNAL
    input req_info_t request,
    input req_opcode_e opcode,
    input op_info_t info,
    input mode_t mode,
    // verilator lint_on UNUSEDSIGNAL
    input logic line_full,
    input place_pass_e place_pass,
    input resp_err_e poison_err,

    // Opcode groups
    input logic op_read_no_snp,
    input logic op_read_once,
    input logic op_read_shared,
    input logic op_read_unique,
    input logic op_make_unique,
    input logic op_make_invalid,
    input logic op_clean_unique,
    input logic op_evict,
    input logic op_immediate,
    input logic op_write_zero,
    input logic op_copy_back,
    input logic op_def,
    input logic op_cmo,
    input logic unsupported,
    input logic copy_back_cmo,
    input logic tag_match_ok,
    input logic ordered,
    input logic ewa,
    input logic separate,

    // Exclusive check
    input logic excl_fail_dataless,
    input logic excl_fail_write,
    input logic excl_okay,

    // SF and SLC state
    input logic sf_others,
    input logic sf_owner_self,
    input logic requester_present,
    input logic slc_hit,
    input logic slc_valid_copy,
    input logic slc_dirty,
    input logic slc_poisoned,

    // Snoop, CMO and write choices
    input logic snoop_send,
    input logic cmo_any,
    input logic cmo_invalidating,
    input logic cmo_down,
    input logic cmo_combined,
    input logic persist_home,
    input logic comp_alone,
    input logic dwt_path,
    input logic write_through,
    input logic zero_through,
    input logic allocate,

    // Values carried into the result
    input snp_opcode_e snoop_opcode,
    input logic [RN_MAX-1:0] snoop_targets,
    input logic snoop_ret_to_src,
    input req_opcode_e cmo_opcode,
    input tag_op_e tag_op,
    input resp_err_e excl_resp_err,
    input logic [SLC_WAY_W-1:0] hit_way,
    input logic [SLC_WAY_W-1:0] victim_way,

    // Decision
    output pass_result_t flow,
    output sf_action_e   sf_action,
    output tag_action_e  tag_action
);

  // POISONED COPY UNDER A CMO TO MEMORY
  // The pass leaves a poisoned copy as it is, held and unread, so that the buffer line gathers
  // only the flow's own data. The entry decides once that data is in.
  // A persist CMO over it plans its Persist from Home, since the SN sees the CMO only if a full
  // line of that data comes. The entry takes that plan back when the line goes down.
  logic persist_skipped;
  logic persist_local;

  assign persist_skipped = cmo_down && info.cmo == CMO_PERSIST_SEP && slc_poisoned;
  assign persist_local   = persist_home || persist_skipped;

  // CMO TO MEMORY OF A WRITE OR COPYBACK
  // The merged line goes down once all is in. A valid copy is read under it and left clean, or
  // invalid for CleanInv, and dirty SLC data goes down with it.
  function automatic pass_result_t with_cmo_down(input pass_result_t plan);
    plan.cmo_down        = 1'b1;
    plan.cmo_gather      = 1'b1;
    plan.cmo_combined    = cmo_combined;
    plan.cmo_dirty_home  = slc_dirty && !slc_poisoned;
    plan.cmo_poison_copy = slc_poisoned;
    plan.slc_read_now    = slc_valid_copy;
    plan.cmo_slc_clean   = slc_valid_copy && !cmo_invalidating;
    return plan;
  endfunction

  always_comb begin
    flow                  = '0;
    flow.kind             = kind;
    flow.owner            = owner;
    flow.line_addr        = line_addr;
    flow.resp_err         = excl_resp_err;
    flow.comp_resp        = RESP_I;
    flow.data_resp        = RESP_I;
    flow.read_source      = READ_NONE;
    flow.place            = PLACE_DROP;
    flow.slc_set          = slc_set;
    flow.slc_way          = slc_hit ? hit_way : victim_way;
    flow.sn_opcode        = WRITE_NO_SNP_FULL;
    flow.field_error      = request.tag_op == TAG_OP_MATCH && !tag_match_ok;
    flow.ordered          = ordered;
    flow.expect_ack       = request.exp_comp_ack;
    flow.snoop_opcode     = snoop_opcode;
    flow.snoop_targets    = snoop_targets;
    flow.snoop_ret_to_src = snoop_ret_to_src;
    flow.cmo_opcode       = cmo_opcode;
    sf_action             = SF_KEEP;
    tag_action            = slc_hit ? TAG_TOUCH : TAG_KEEP;

    unique case (kind)
      PASS_REQUEST: begin
        if (unsupported || excl_fail_write) begin
          // Complete with NDERR, or with OK for a failed exclusive store, and change nothing.
          // Dirty CopyBack data is still placed, so that no data is lost.
          flow.unsupported = unsupported;
          flow.resp_err = (unsupported && !copy_back_cmo) ? RESP_ERR_NDERR : RESP_ERR_OK;
          tag_action = TAG_KEEP;
          flow.rsp_comp_cmo = info.cmo != CMO_NONE && info.flow != FLOW_DATALESS;
          flow.rsp_persist   = (info.cmo == CMO_PERSIST_SEP && info.flow != FLOW_DATALESS)
              || opcode == CLEAN_SHARED_PERSIST_SEP;
          if (info.flow == FLOW_READ) begin
            flow.comp_data = 1'b1;
          end else if (info.flow inside {FLOW_DATALESS, FLOW_ILLEGAL}) begin
            flow.rsp_comp = 1'b1;
          end else begin
            flow.rsp_dbid      = !ordered && !mode.rsp_combined;
            flow.rsp_comp_dbid = !ordered && mode.rsp_combined;
            flow.rsp_comp      = ordered || !mode.rsp_combined;
            flow.expect_data   = !op_write_zero;
            flow.copy_back     = op_copy_back;
            flow.place         = op_copy_back ? PLACE_SECOND : PLACE_DROP;
          end
        end else if (op_read_no_snp || op_read_once || op_read_shared || op_read_unique) begin
          // With a snoop, the SLC or memory read waits for the last snoop response and is
          // skipped when a whole line of snoop data came.
          flow.comp_data = 1'b1;
          flow.snoop = snoop_send;
          flow.snoop_pass_dirty = op_read_unique;
          if (op_read_shared && sf_others) begin
            flow.data_resp = RESP_SC;
            sf_action      = SF_ADD;
          end else if (op_read_shared || op_read_unique) begin
            flow.data_resp = RESP_UC;
            sf_action      = SF_OWNER;
          end
          if (slc_hit) begin
            flow.read_source  = READ_SLC;
            flow.slc_read_now = !snoop_send;
            flow.slc_poisoned = slc_poisoned;
            flow.resp_err     = (slc_poisoned && !snoop_send) ? poison_err : excl_resp_err;
          end else if (allocate) begin
            flow.read_source = READ_MEMORY;
            flow.fill        = 1'b1;
            flow.allocated   = 1'b1;
            tag_action       = TAG_ALLOCATE;
          end else begin
            // The SN cannot give EXOKAY, so an exclusive read comes through Home
            flow.read_source = (flow.data_resp == RESP_SC || excl_okay) ? READ_MEMORY : READ_DIRECT;
          end
          flow.sn_now    = flow.read_source inside {READ_MEMORY, READ_DIRECT} && !snoop_send;
          flow.sn_opcode = READ_NO_SNP;
          flow.sn_direct = flow.read_source == READ_DIRECT;
        end else if (excl_fail_dataless) begin
          // MakeReadUnique with the requester absent is taken above as ReadShared
          flow.rsp_comp  = 1'b1;
          flow.comp_resp = requester_present ? RESP_SC : RESP_I;
          tag_action     = TAG_KEEP;
        end else if (op_make_unique || op_clean_unique) begin
          flow.rsp_comp  = 1'b1;
          flow.comp_resp = RESP_UC;
          flow.snoop     = snoop_send;
          sf_action      = SF_OWNER;
          tag_action     = (op_make_unique && slc_hit) ? TAG_HIT_INVALID : TAG_KEEP;
        end else if (op_make_invalid) begin
          flow.rsp_comp = 1'b1;
          flow.snoop    = snoop_send;
          sf_action     = SF_REMOVE_ENTRY;
          tag_action    = slc_hit ? TAG_HIT_INVALID : TAG_KEEP;
        end else if (op_cmo) begin
          // A CMO that reaches memory writes the dirty data at Home down first. The SLC copy is
          // read under any partial snoop data and ends clean, or invalid for CleanInvalid.
          flow.rsp_comp = 1'b1;
          flow.snoop    = snoop_send;
          sf_action     = cmo_invalidating ? SF_REMOVE_ENTRY : SF_KEEP;
          if (cmo_down) begin
            flow.cmo_down = 1'b1;
            flow.cmo_gather = 1'b1;
            flow.cmo_poison_copy = slc_poisoned;
            flow.cmo_poisoned = slc_poisoned;
            flow.cmo_dirty_home = slc_dirty && !slc_poisoned;
            flow.resp_err = slc_poisoned ? poison_err : RESP_ERR_OK;
            flow.comp_wait_write = 1'b1;
            // Comp goes last, after Persist from Home or after the SN has finished the CMO and
            // noticed its Persist, so that the requester has every message once it sees Comp.
            flow.comp_wait_cmo = 1'b1;
            flow.comp_persist    = opcode == CLEAN_SHARED_PERSIST_SEP && persist_local
                && mode.rsp_combined;
            flow.rsp_persist     = opcode == CLEAN_SHARED_PERSIST_SEP && persist_local
                && !mode.rsp_combined;
            if (slc_valid_copy) begin
              flow.slc_read_now  = slc_dirty || snoop_send;
              flow.cmo_slc_clean = !cmo_invalidating && snoop_send;
              tag_action         = cmo_invalidating ? TAG_HIT_INVALID : TAG_HIT_CLEAN;
            end
          end
        end else if (op_evict) begin
          flow.rsp_comp = 1'b1;
          sf_action     = SF_REMOVE_SELF;
          tag_action    = TAG_KEEP;
        end else if (op_immediate && dwt_path) begin
          flow.snoop = snoop_send;
          flow.rsp_comp = 1'b1;
          flow.comp_after_sn = 1'b1;
          flow.sn_now = 1'b1;
          flow.sn_dwt = 1'b1;
          flow.sn_direct = 1'b1;
          flow.sn_opcode     = op_def ? WRITE_NO_SNP_DEF
                                      : (info.full_line ? WRITE_NO_SNP_FULL : WRITE_NO_SNP_PTL);
          sf_action = info.snoopable ? SF_REMOVE_ENTRY : SF_KEEP;
          tag_action = slc_hit ? TAG_HIT_INVALID : TAG_KEEP;
          if (cmo_down) begin
            flow.cmo_down      = 1'b1;
            flow.cmo_write_now = 1'b1;
            flow.cmo_combined  = cmo_combined;
            if (cmo_combined) flow.sn_opcode = write_with_cmo(cmo_opcode, info.full_line);
          end
        end else if (op_immediate || op_write_zero) begin
          // Separate responses whenever Comp has to wait for the SN
          flow.rsp_dbid      = !ordered && separate;
          flow.rsp_comp_dbid = !ordered && !separate;
          flow.rsp_comp      = ordered || separate;
          flow.comp_after_sn = !ewa || op_def;
          flow.expect_data   = op_immediate;
          flow.sn_direct     = tag_op == TAG_OP_MATCH;
          flow.sn_opcode     = op_def ? WRITE_NO_SNP_DEF : WRITE_NO_SNP_FULL;
          flow.snoop         = snoop_send;
          sf_action          = info.snoopable ? SF_REMOVE_ENTRY : SF_KEEP;
          if (op_write_zero && !zero_through && (slc_hit || allocate)) begin
            // The zero line is built in the buffer line and written whole into the way.
            flow.place     = PLACE_SLC;
            flow.zero_fill = 1'b1;
            flow.allocated = !slc_hit;
            tag_action     = slc_hit ? TAG_HIT_DIRTY : TAG_ALLOCATE;
          end else if (op_write_zero) begin
            flow.sn_now    = 1'b1;
            flow.sn_opcode = WRITE_NO_SNP_ZERO;
            tag_action     = slc_hit ? TAG_HIT_INVALID : TAG_KEEP;
          end else if (cmo_down) begin
            flow = with_cmo_down(flow);
            if (slc_valid_copy) tag_action = cmo_invalidating ? TAG_HIT_INVALID : TAG_HIT_CLEAN;
          end else if (write_through) begin
            // A copy is invalidated by a place pass once the data is in, so that a cancelled
            // write leaves a dirty copy in place.
            flow.place = slc_hit ? PLACE_THROUGH : PLACE_DOWN;
          end else if ((slc_valid_copy && !slc_dirty) || slc_poisoned) begin
            // A clean copy is marked dirty by a place pass once the data is in, so that a
            // cancelled write leaves it clean. A poisoned copy waits the same way, because
            // only the data and any dirty snoop data together tell whether a full line
            // replaces it.
            flow.place = PLACE_SECOND;
          end else if (slc_hit) begin
            flow.place        = info.full_line ? PLACE_SLC : PLACE_SLC_MERGE;
            flow.slc_read_now = !info.full_line;
            tag_action        = TAG_HIT_DIRTY;
          end else if (allocate) begin
            flow.place     = PLACE_SLC;
            flow.allocated = 1'b1;
            tag_action     = TAG_ALLOCATE;
          end else begin
            flow.place = PLACE_DOWN;
          end
        end else if (op_copy_back) begin
          flow.snoop = snoop_send;
          if (cmo_invalidating) begin
            sf_action = SF_REMOVE_ENTRY;
          end else if (opcode inside {WRITE_CLEAN_FULL, WRITE_CLEAN_FULL_CLEAN_SH,
                                      WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP}) begin
            sf_action = SF_KEEP;
          end else begin
            sf_action = SF_REMOVE_SELF;
          end
          if (cmo_down) begin
            flow = with_cmo_down(flow);
            if (slc_valid_copy) tag_action = cmo_invalidating ? TAG_HIT_INVALID : TAG_HIT_CLEAN;
          end
          if (comp_alone) begin
            flow.rsp_comp   = 1'b1;
            flow.expect_ack = 1'b1;
          end else begin
            flow.rsp_comp_dbid = !ordered;
            flow.rsp_comp      = ordered;
            flow.expect_data   = 1'b1;
            flow.copy_back     = 1'b1;
            if (cmo_down) begin
              // Placement is decided with the CMO above
            end else if (tag_op != TAG_OP_INVALID) begin
              // Home keeps no tags, so tagged data is written through, also from a non-owner or
              // onto a clean copy. Data with Resp UC, SC or I is dropped and leaves the copy.
              flow.place = slc_hit ? PLACE_THROUGH : PLACE_DOWN;
            end else if (!sf_owner_self || (slc_valid_copy && !slc_dirty)
                         || (slc_poisoned && info.full_line)) begin
              // A clean copy stays clean unless the data comes dirty, so a place pass marks it.
              // A poisoned copy that a full line replaces is marked the same way, so that data
              // with Resp I leaves it poisoned.
              flow.place = PLACE_SECOND;
            end else if (slc_hit) begin
              // A dirty or poisoned tag is marked before the data arrives, so that a
              // WriteBackFull hit needs one pass.
              flow.place        = info.full_line ? PLACE_SLC : PLACE_SLC_MERGE;
              flow.slc_read_now = !info.full_line;
              tag_action        = slc_poisoned ? TAG_TOUCH : TAG_HIT_DIRTY;
            end else if (allocate) begin
              flow.place     = PLACE_SLC;
              flow.allocated = 1'b1;
              tag_action     = TAG_ALLOCATE;
            end else begin
              flow.place = PLACE_DOWN;
            end
          end
        end

        // CompCMO of a write, with Persist from Home or both as one CompPersist
        if (!unsupported && !excl_fail_write && cmo_any && info.flow != FLOW_DATALESS) begin
          flow.rsp_comp_cmo = 1'b1;
          flow.cmo_poisoned = slc_poisoned;
          flow.cmo_persist  = persist_local && mode.rsp_combined;
          flow.rsp_persist  = persist_local && !mode.rsp_combined;
        end
      end

      PASS_UNDO: begin
        flow.expect_ack = 1'b0;
        tag_action      = slc_hit ? TAG_HIT_INVALID : TAG_KEEP;
      end

      // The buffer line decides between a whole-line write and a merge, because dirty snoop
      // data and victim data can be partial whatever the opcode.
      PASS_PLACE: begin
        flow.expect_ack = 1'b0;
        if (place_pass == PLACE_PASS_THROUGH) begin
          flow.place        = (slc_dirty && !line_full) ? PLACE_DOWN_MERGE : PLACE_DOWN;
          flow.slc_read_now = slc_dirty && !line_full;
          tag_action        = slc_hit ? TAG_HIT_INVALID : TAG_KEEP;
        end else if (place_pass == PLACE_PASS_CLEAN && slc_hit) begin
          flow.place = PLACE_SLC;
          tag_action = TAG_HIT_CLEAN;
        end else if (place_pass inside {PLACE_PASS_POISON_CMO, PLACE_PASS_POISON_OWN,
                                        PLACE_PASS_POISON_MERGE}) begin
          // Only a full line of the flow's data replaces the poisoned way that the entry has
          // held since its request pass.
          unique case (place_pass)
            PLACE_PASS_POISON_CMO: flow.cmo_poison_copy = !line_full;
            PLACE_PASS_POISON_OWN: flow.cmo_poison_copy = !info.full_line;
            default:               flow.cmo_poison_copy = 1'b1;
          endcase
          if (slc_hit && flow.cmo_poison_copy) begin
            flow.place        = PLACE_SLC_MERGE;
            flow.slc_read_now = 1'b1;
          end else if (slc_hit) begin
            flow.place = cmo_invalidating ? PLACE_DROP : PLACE_SLC;
            tag_action = cmo_invalidating ? TAG_HIT_INVALID : TAG_HIT_CLEAN;
          end
        end else if (slc_hit) begin
          flow.place        = line_full ? PLACE_SLC : PLACE_SLC_MERGE;
          flow.slc_read_now = !line_full;
          tag_action        = (slc_poisoned && !line_full) ? TAG_TOUCH : TAG_HIT_DIRTY;
        end else if (allocate) begin
          flow.place     = PLACE_SLC;
          flow.allocated = 1'b1;
          tag_action     = TAG_ALLOCATE;
        end else begin
          flow.place = PLACE_DOWN;
        end
      end

      PASS_SF_VICTIM: begin
        flow.expect_ack = 1'b0;
        if (slc_hit) begin
          flow.place        = line_full ? PLACE_SLC : PLACE_SLC_MERGE;
          flow.slc_read_now = !line_full;
          tag_action        = (slc_poisoned && !line_full) ? TAG_TOUCH : TAG_HIT_DIRTY;
        end else begin
          flow.place = PLACE_DOWN;
        end
      end

      // A twice-failed line takes the way holding it, or else a new one, as poisoned
      PASS_PUTBACK: begin
        flow.expect_ack = 1'b0;
        tag_action      = TAG_KEEP;
        if (slc_hit) begin
          flow.place = PLACE_SLC;
          tag_action = TAG_HIT_POISON;
        end else if (allocate) begin
          flow.place     = PLACE_SLC;
          flow.allocated = 1'b1;
          tag_action     = TAG_ALLOCATE;
        end
      end

      default: begin
        flow.expect_ack = 1'b0;
        tag_action      = TAG_KEEP;
      end
    endcase

    // A merge into a poisoned copy leaves every word of it poisoned, whatever bytes it brings.
    flow.slc_merge_poisoned = slc_poisoned && (flow.place == PLACE_SLC_MERGE);
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_through_place_of_write :
  assert property (live && kind == PASS_PLACE && place_pass == PLACE_PASS_THROUGH
                   |-> op_immediate || (op_copy_back && tag_op != TAG_OP_INVALID))
  else $error("jun_pass_flow: through place pass for line %h of an untagged write", line_addr);

  a_tagged_copy_back_not_kept :
  assert property (live && kind == PASS_REQUEST && op_copy_back && tag_op != TAG_OP_INVALID
                   |-> !flow.allocated && !(tag_action inside {TAG_HIT_DIRTY, TAG_ALLOCATE})
                   && !(flow.place inside {PLACE_SLC, PLACE_SLC_MERGE, PLACE_SECOND}))
  else $error("jun_pass_flow: tagged CopyBack to line %h kept in the SLC", line_addr);

  a_clean_place_of_copy_back :
  assert property (live && kind == PASS_PLACE && place_pass == PLACE_PASS_CLEAN |-> op_copy_back)
  else $error("jun_pass_flow: clean place pass for line %h of a non-CopyBack", line_addr);

  // Only a partial CopyBack, which leaves every word poisoned, merges at the request pass
  a_poisoned_copy_kept_until_data :
  assert property (live && kind == PASS_REQUEST && slc_poisoned
                   && (flow.expect_data || flow.cmo_down)
                   |-> tag_action inside {TAG_KEEP, TAG_TOUCH} && flow.place != PLACE_SLC
                   && (flow.place == PLACE_SLC_MERGE || !flow.slc_read_now)
                   && (flow.place != PLACE_SLC_MERGE || !(info.full_line || flow.cmo_down)))
  else $error("jun_pass_flow: poisoned line %h placed or read before its data", line_addr);

  a_poisoned_copy_not_home_data :
  assert property (live && kind == PASS_REQUEST && slc_poisoned |-> !flow.cmo_dirty_home)
  else $error("jun_pass_flow: poisoned line %h planned as dirty data to write down", line_addr);

  a_poison_ended_by_full_line :
  assert property (live && kind == PASS_PLACE && slc_poisoned && place_pass != PLACE_PASS_THROUGH
                   && tag_action inside {TAG_HIT_DIRTY, TAG_HIT_CLEAN, TAG_HIT_INVALID}
                   |-> line_full)
  else
    $error("jun_pass_flow: poisoned line %h ended by a place pass without a full line", line_addr);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
