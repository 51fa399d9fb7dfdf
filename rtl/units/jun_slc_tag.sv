// System cache tag arrays and their lookup and update in pipeline stages P0 to P3.
module jun_slc_tag
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type pass_req_t = jun_pkg::pass_req_t,
    parameter type tag_lookup_t = jun_pkg::tag_lookup_t,
    localparam int unsigned EvictDepth = CFG.evict_depth,
    localparam int unsigned EvictIndexWidth = $clog2(EVICT_MAX),
    localparam int unsigned EvictCountWidth = $clog2(EVICT_MAX + 1)
) (
    input logic clk,
    input logic rst_n,

    // Pass in P0
    input logic      pass_valid,
    // The SF set and the owner belong to the other arrays and the decision.
    // verilator lint_off UNUSEDSIGNAL
    input pass_req_t pass_req,
    // verilator lint_on UNUSEDSIGNAL

    // Ways of the pass's set held by live entries, in P2
    input logic [CFG.slc_ways-1:0] held_ways,

    // Lookup in P3
    output logic                              lookup_valid,
    output tag_lookup_t                       lookup,
    output logic                              evict_match,
    output logic        [EvictIndexWidth-1:0] evict_match_index,

    // Write command in P3
    input logic                       cmd_write,
    input logic                       cmd_touch,
    input logic       [SLC_WAY_W-1:0] cmd_way,
    input slc_state_e                 cmd_state,      // stored with the pass's own line
    input logic                       cmd_evict_push,

    // Error report in P3
    output logic                        error_valid,
    output err_type_e                   error_type,
    output logic                        error_uncorrectable,  // both copies failed
    output logic      [  SLC_SET_W-1:0] error_set,
    output logic      [  SLC_WAY_W-1:0] error_way,
    output logic      [            7:0] error_syndrome,
    output logic      [LINE_ADDR_W-1:0] error_line,

    // Eviction queue state
    output logic [EvictCountWidth-1:0]                  evict_count,
    output logic                                        evict_full,
    output logic                                        evict_nearly_full,
    output logic [     EvictDepth-1:0]                  evict_valid,
    output logic [     EvictDepth-1:0][LINE_ADDR_W-1:0] evict_line,
    output logic [     EvictDepth-1:0][  SLC_SET_W-1:0] evict_set,
    output logic [     EvictDepth-1:0][  SLC_WAY_W-1:0] evict_way,
    output logic [     EvictDepth-1:0]                  evict_unread,
    output logic [     EvictDepth-1:0]                  evict_free,

    // Victim line read into the data buffer
    output logic                   data_read_valid,
    input  logic                   data_read_ready,
    output logic [  SLC_SET_W-1:0] data_read_set,
    output logic [  SLC_WAY_W-1:0] data_read_way,
    output logic [DBUF_LINE_W-1:0] data_read_buffer_line,
    input  logic                   data_read_done_valid,
    input  logic [DBUF_LINE_W-1:0] data_read_done_buffer_line,

    // Downstream write of the victim
    output logic                       sn_write_valid,
    input  logic                       sn_write_ready,
    output logic [EvictIndexWidth-1:0] sn_write_index,
    output logic [    LINE_ADDR_W-1:0] sn_write_line,
    output logic                       sn_write_reissue,
    input  logic                       sn_write_done_valid,
    input  logic [EvictIndexWidth-1:0] sn_write_done_index,
    input  logic                       sn_write_done_error,

    // Return of a twice-failed line as poisoned
    output logic [EvictDepth-1:0] putback_request,
    input logic putback_grant_valid,
    input logic [EvictIndexWidth-1:0] putback_grant_index,
    output logic data_read_putback,  // writes the line into the cache
    input logic data_putback_done_valid,
    input logic [DBUF_LINE_W-1:0] data_putback_done_buffer_line,

    // Return of a twice-failed tracker or SF victim-buffer line as poisoned
    input  logic                   owner_putback_valid,
    input  logic [DBUF_LINE_W-1:0] owner_putback_buffer_line,
    input  logic [LINE_ADDR_W-1:0] owner_putback_line,
    output logic                   owner_putback_storing,
    input  logic                   owner_putback_write_done,
    output logic                   owner_putback_done,

    // Outcome of a put-back pass, for the failure record of the line
    output logic                       putback_outcome_valid,
    output logic [EvictIndexWidth-1:0] putback_outcome_index,
    output logic                       putback_outcome_dropped,
    output logic                       putback_outcome_owner
);

  localparam int unsigned Copies = 2;
  localparam int unsigned Ways = CFG.slc_ways;
  localparam int unsigned Banks = CFG.slc_tag_banks;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned SetWidth = $clog2(CFG.slc_sets);
  localparam int unsigned Rows = CFG.slc_sets / Banks;
  localparam int unsigned TagWidth = LINE_ADDR_W - SetWidth;
  localparam int unsigned DataWidth = $bits(slc_state_e) + TagWidth;
  localparam int unsigned CheckWidth = secded_check_width(DataWidth);
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  localparam int unsigned TreeWidth = Ways - 1;
  localparam int unsigned TreeBase = Ways * CodeWidth;
  localparam int unsigned RowBits = TreeBase + TreeWidth;

  typedef struct packed {
    slc_state_e          state;
    logic [TagWidth-1:0] tag;
  } stored_way_t;

  // PIPELINE REGISTERS
  typedef struct packed {
    pass_kind_e                 kind;
    logic [EvictIndexWidth-1:0] evict_index;  // of a put-back pass
    logic [LINE_ADDR_W-1:0]     line_addr;
    logic [SetWidth-1:0]        set;
  } stage_t;

  stage_t                           p0_stage;
  logic                             p1_valid_q;
  logic                             p2_valid_q;
  logic                             p3_valid_q;
  stage_t                           p1_q;
  stage_t                           p2_q;
  pass_kind_e                       p3_kind_q;
  logic       [       SetWidth-1:0] p3_set_q;
  logic       [EvictIndexWidth-1:0] p3_evict_index_q;

  assign p0_stage = '{
          kind: pass_req.kind,
          evict_index: EvictIndexWidth'(pass_req.owner - DBUF_LINE_W'(DBUF_EVICT_BASE)),
          line_addr: pass_req.line_addr,
          set: pass_req.slc_set[SetWidth-1:0]
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q       <= 1'b0;
      p2_valid_q       <= 1'b0;
      p3_valid_q       <= 1'b0;
      p1_q             <= '0;
      p2_q             <= '0;
      p3_kind_q        <= PASS_REQUEST;
      p3_set_q         <= '0;
      p3_evict_index_q <= '0;
    end else begin
      p1_valid_q       <= pass_valid;
      p2_valid_q       <= p1_valid_q;
      p3_valid_q       <= p2_valid_q;
      p1_q             <= p0_stage;
      p2_q             <= p1_q;
      p3_kind_q        <= p2_q.kind;
      p3_set_q         <= p2_q.set;
      p3_evict_index_q <= p2_q.evict_index;
    end
  end

  // TAG STORE
  // A way is taken from the first copy that decodes, corrected if it needs it. It is lost only
  // when neither copy decodes, and is then read as invalid whatever state it held, so a dirty
  // line in it is gone. Everything read is zeroed for an init pass.
  logic                                                  p0_read;
  logic                                                  p1_read;
  logic                                                  p2_read;
  logic                                                  p3_write;
  logic        [  RowBits-1:0]                           write_row;
  logic        [TreeWidth-1:0]                           read_tree;
  // Only the first copy's raw ways choose the victim.
  // verilator lint_off UNUSEDSIGNAL
  stored_way_t [   Copies-1:0][Ways-1:0]                 raw_data;
  // verilator lint_on UNUSEDSIGNAL
  stored_way_t [   Copies-1:0][Ways-1:0]                 corrected_data;
  logic        [   Copies-1:0][Ways-1:0][CheckWidth-1:0] syndrome;
  logic        [   Copies-1:0][Ways-1:0]                 single_error;
  logic        [   Copies-1:0][Ways-1:0]                 double_error;
  logic        [   Copies-1:0][Ways-1:0]                 copy_failed;
  stored_way_t [     Ways-1:0]                           clean_data;
  logic        [     Ways-1:0]                           way_fixed;
  logic        [     Ways-1:0]                           way_lost;

  assign p0_read = pass_valid && pass_req.kind != PASS_INIT;
  assign p1_read = p1_valid_q && p1_q.kind != PASS_INIT;
  assign p2_read = p2_valid_q && p2_q.kind != PASS_INIT;

  jun_slc_tag_store #(
      .CFG  (CFG),
      .way_t(stored_way_t)
  ) u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .p0_read       (p0_read),
      .p0_set        (p0_stage.set),
      .p1_read       (p1_read),
      .p1_set        (p1_q.set),
      .raw_data      (raw_data),
      .corrected_data(corrected_data),
      .single_error  (single_error),
      .double_error  (double_error),
      .syndrome      (syndrome),
      .read_tree     (read_tree),
      .p3_write      (p3_write),
      .p3_set        (p3_set_q),
      .write_row     (write_row)
  );

  for (genvar copy = 0; copy < Copies; copy++) begin : gen_check_copy
    for (genvar way = 0; way < Ways; way++) begin : gen_check_way
      assign copy_failed[copy][way] = single_error[copy][way] || double_error[copy][way];
    end
  end

  for (genvar way = 0; way < Ways; way++) begin : gen_merge
    assign way_lost[way] = p2_read && double_error[0][way] && double_error[1][way];
    assign way_fixed[way] = p2_read && (copy_failed[0][way] || copy_failed[1][way])
        && !way_lost[way];
    assign clean_data[way] = (!p2_read || way_lost[way]) ? '0
        : (double_error[0][way] ? corrected_data[1][way] : corrected_data[0][way]);
  end

  logic [TreeWidth-1:0] p2_tree;

  assign p2_tree = p2_read ? read_tree : '0;

  // P2 TAG COMPARE
  // Both copies are compared in parallel and the merge picks the result.
  logic       [ TagWidth-1:0]           p2_tag;
  logic       [   Copies-1:0][Ways-1:0] copy_match;
  logic       [     Ways-1:0]           tag_match;
  logic       [SLC_WAY_W-1:0]           hit_way;
  slc_state_e                           hit_state;

  assign p2_tag = p2_q.line_addr[LINE_ADDR_W-1:SetWidth];

  always_comb begin
    for (int copy = 0; copy < Copies; copy++) begin
      for (int way = 0; way < Ways; way++) begin
        copy_match[copy][way] = corrected_data[copy][way].state != SLC_INVALID
            && corrected_data[copy][way].tag == p2_tag;
      end
    end
    hit_state = SLC_INVALID;
    for (int way = 0; way < Ways; way++) begin
      tag_match[way] = p2_read && !way_lost[way]
          && (double_error[0][way] ? copy_match[1][way] : copy_match[0][way]);
      if (tag_match[way]) hit_state = clean_data[way].state;
    end
  end

  assign hit_way = onehot_way(tag_match);

  // P2 VICTIM CHOICE
  // The victim is chosen from the raw first copy to keep the decoders off this path. A set
  // with an error in either copy therefore offers no victim and reports every way held, so a
  // pass that needs a victim replays and finds the set repaired by its own P3 write. A free
  // way is taken first. Held and poisoned ways are never offered.
  logic        [     Ways-1:0] raw_valid;
  logic        [     Ways-1:0] raw_poisoned;
  logic        [     Ways-1:0] eligible;
  logic        [     Ways-1:0] free_ways;
  logic        [     Ways-1:0] victim_mask;
  logic        [SLC_WAY_W-1:0] victim_way;
  logic                        row_error;
  stored_way_t                 victim_data;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      raw_valid[way]    = (raw_data[0][way].state != SLC_INVALID);
      raw_poisoned[way] = (raw_data[0][way].state == SLC_POISONED);
    end
  end

  assign eligible    = ~held_ways & ~raw_poisoned;
  assign free_ways   = eligible & ~raw_valid;
  assign victim_mask = (free_ways != '0) ? free_ways : eligible;
  assign victim_way  = plru_victim(p2_tree, victim_mask);
  assign victim_data = raw_data[0][victim_way];

  // P2 TAG CODE
  // Check bits are linear in the data. A write always stores the pass's own line, so the tag's
  // share of the code is made here and P3 adds only the share of the state.
  stored_way_t                  tag_only;
  logic        [CheckWidth-1:0] tag_check;

  assign tag_only = '{state: SLC_INVALID, tag: p2_tag};

  jun_secded_enc #(
      .DATA_WIDTH(DataWidth)
  ) u_tag_code (
      .data (tag_only),
      .check(tag_check)
  );

  // P2 ERROR SELECT
  logic [      Ways-1:0] way_errors;
  logic                  error_lost;
  logic [ SLC_WAY_W-1:0] error_pick;
  logic [CheckWidth-1:0] error_pick_syndrome;

  assign way_errors = way_fixed | way_lost;
  assign row_error = (way_errors != '0);
  assign error_lost = (way_lost != '0);
  assign error_pick = error_lost ? first_way(way_lost) : first_way(way_errors);
  assign error_pick_syndrome = copy_failed[0][error_pick] ? syndrome[0][error_pick]
                                                          : syndrome[1][error_pick];

  // P2 EVICTION QUEUE COMPARE
  logic                              queue_match;
  logic        [EvictIndexWidth-1:0] queue_match_index;

  // P3 REGISTERS
  stored_way_t [           Ways-1:0] p3_data_q;
  logic        [      TreeWidth-1:0] p3_tree_q;
  logic        [       TagWidth-1:0] p3_tag_q;
  logic        [     CheckWidth-1:0] p3_tag_check_q;
  logic                              p3_repair_q;
  tag_lookup_t                       lookup_q;
  logic                              evict_match_q;
  logic        [EvictIndexWidth-1:0] evict_match_index_q;
  logic                              error_valid_q;
  logic                              error_lost_q;
  logic        [      SLC_WAY_W-1:0] error_way_q;
  logic        [                7:0] error_syndrome_q;
  logic        [    LINE_ADDR_W-1:0] error_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_repair_q   <= 1'b0;
      evict_match_q <= 1'b0;
      error_valid_q <= 1'b0;
    end else begin
      p3_repair_q   <= row_error;
      evict_match_q <= p2_read && queue_match;
      error_valid_q <= row_error;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_data_q                 <= clean_data;
      p3_tree_q                 <= p2_tree;
      p3_tag_q                  <= p2_tag;
      p3_tag_check_q            <= tag_check;
      lookup_q.hit              <= (tag_match != '0);
      lookup_q.hit_way          <= hit_way;
      lookup_q.hit_state        <= hit_state;
      lookup_q.victim_valid     <= !row_error && (eligible != '0);
      lookup_q.victim_way       <= victim_way;
      lookup_q.victim_state     <= victim_data.state;
      lookup_q.victim_line_addr <= {victim_data.tag, p2_q.set};
      lookup_q.all_held         <= row_error || (held_ways == '1);
      lookup_q.corrected        <= (way_fixed != '0);
      lookup_q.uncorrectable    <= error_lost;
      evict_match_index_q       <= queue_match_index;
      error_lost_q              <= error_lost;
      error_way_q               <= error_pick;
      error_syndrome_q          <= 8'(error_pick_syndrome);
      error_line_q              <= p2_q.line_addr;
    end
  end

  // P3 OUTPUTS
  logic p3_init;
  logic p3_live;

  assign p3_init             = p3_valid_q && p3_kind_q == PASS_INIT;
  assign p3_live             = p3_valid_q && !p3_init;
  assign lookup_valid        = p3_live;
  assign lookup              = lookup_q;
  assign evict_match         = evict_match_q;
  assign evict_match_index   = evict_match_index_q;
  assign error_valid         = error_valid_q;
  assign error_type          = ERR_SLC_TAG;
  assign error_uncorrectable = error_lost_q;
  assign error_way           = error_way_q;
  assign error_syndrome      = error_syndrome_q;
  assign error_line          = error_line_q;

  logic [SLC_SET_W-1:0] p3_slc_set;

  always_comb begin
    p3_slc_set               = '0;
    p3_slc_set[SetWidth-1:0] = p3_set_q;
  end

  assign error_set = p3_slc_set;

  // P3 WRITE
  // The macros have no write mask, so every write stores the whole set into both copies.
  // Unchanged ways are re-encoded from the merged contents, which repairs a failed copy and
  // clears a lost way even when the command leaves that way alone. A replayed pass that found
  // an error still writes, because the repaired row holds the same state.
  logic                         write_command;
  logic                         touch_command;
  stored_way_t                  new_data;
  logic        [CheckWidth-1:0] new_check;

  assign write_command = p3_live && cmd_write;
  assign touch_command = p3_live && cmd_touch;
  assign p3_write      = p3_init || write_command || touch_command || (p3_live && p3_repair_q);

  stored_way_t                  state_only;
  logic        [CheckWidth-1:0] state_check;

  assign state_only = '{state: cmd_state, tag: '0};

  jun_secded_enc #(
      .DATA_WIDTH(DataWidth)
  ) u_state_code (
      .data (state_only),
      .check(state_check)
  );

  // An invalid way is stored as all zeros, whose check bits are zero too.
  assign new_data  = (cmd_state != SLC_INVALID) ? '{state: cmd_state, tag: p3_tag_q} : '0;
  assign new_check = (cmd_state != SLC_INVALID) ? (state_check ^ p3_tag_check_q) : '0;

  for (genvar way = 0; way < Ways; way++) begin : gen_keep
    logic [CheckWidth-1:0] keep_check;

    jun_secded_enc #(
        .DATA_WIDTH(DataWidth)
    ) u_keep_code (
        .data (p3_data_q[way]),
        .check(keep_check)
    );

    assign write_row[way*CodeWidth+:CodeWidth] = (write_command && cmd_way == SLC_WAY_W'(way))
        ? {new_check, new_data} : {keep_check, p3_data_q[way]};
  end

  assign write_row[TreeBase+:TreeWidth] = touch_command ? plru_touch(
      p3_tree_q, cmd_way
  ) : p3_tree_q;

  // PUT-BACK OUTCOME
  // A put-back pass that writes no tag replays, unless every way it could take is poisoned,
  // in which case the line is dropped.
  logic [EvictDepth-1:0] evict_owner;
  logic putback_done;
  logic putback_dropped;

  assign putback_done    = p3_live && p3_kind_q == PASS_PUTBACK;
  assign putback_dropped = !write_command && !lookup_q.victim_valid && !lookup_q.all_held;

  assign putback_outcome_valid   = putback_done && (write_command || putback_dropped);
  assign putback_outcome_index   = p3_evict_index_q;
  assign putback_outcome_dropped = putback_dropped;
  assign putback_outcome_owner   = evict_owner[p3_evict_index_q];

  // EVICTION QUEUE
  jun_slc_tag_evict #(
      .CFG(CFG)
  ) u_evict (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .push_valid                    (p3_live && cmd_evict_push),
      .push_line                     (lookup_q.victim_line_addr),
      .push_set                      (p3_slc_set),
      .push_way                      (lookup_q.victim_way),
      .count                         (evict_count),
      .full                          (evict_full),
      .nearly_full                   (evict_nearly_full),
      .entry_valid                   (evict_valid),
      .entry_line                    (evict_line),
      .entry_set                     (evict_set),
      .entry_way                     (evict_way),
      .entry_unread                  (evict_unread),
      .free                          (evict_free),
      .compare_valid                 (p2_read),
      .compare_line                  (p2_q.line_addr),
      .match                         (queue_match),
      .match_index                   (queue_match_index),
      .read_valid                    (data_read_valid),
      .read_ready                    (data_read_ready),
      .read_set                      (data_read_set),
      .read_way                      (data_read_way),
      .read_buffer_line              (data_read_buffer_line),
      .read_done_valid               (data_read_done_valid),
      .read_done_buffer_line         (data_read_done_buffer_line),
      .write_valid                   (sn_write_valid),
      .write_ready                   (sn_write_ready),
      .write_index                   (sn_write_index),
      .write_line                    (sn_write_line),
      .write_reissue                 (sn_write_reissue),
      .write_done_valid              (sn_write_done_valid),
      .write_done_index              (sn_write_done_index),
      .write_done_error              (sn_write_done_error),
      .putback_request               (putback_request),
      .putback_grant_valid           (putback_grant_valid),
      .putback_grant_index           (putback_grant_index),
      .putback_done_valid            (putback_done),
      .putback_done_index            (p3_evict_index_q),
      .putback_done_written          (write_command),
      .putback_done_dropped          (putback_dropped),
      .putback_done_way              (cmd_way),
      .read_putback                  (data_read_putback),
      .putback_write_done_valid      (data_putback_done_valid),
      .putback_write_done_buffer_line(data_putback_done_buffer_line),
      .owner_valid                   (owner_putback_valid),
      .owner_buffer_line             (owner_putback_buffer_line),
      .owner_line                    (owner_putback_line),
      .entry_owner                   (evict_owner),
      .owner_storing                 (owner_putback_storing),
      .owner_write_done              (owner_putback_write_done),
      .owner_done                    (owner_putback_done)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  if (Ways != (1 << SLC_WAY_W)) begin : gen_ways_check
    $error(
        "jun_slc_tag: %0d ways, but the tree and way fields are built for %0d", Ways, 1 << SLC_WAY_W
    );
  end
  if ((1 << SetWidth) != CFG.slc_sets || (1 << BankWidth) != Banks || Rows < 2)
  begin : gen_set_check
    $error(
        "jun_slc_tag: sets %0d and banks %0d must be powers of two, two rows a bank or more",
        CFG.slc_sets,
        Banks
    );
  end

  a_pass_known :
  assert property (!$isunknown(pass_valid) && (!pass_valid || !$isunknown(pass_req)))
  else $error("jun_slc_tag: unknown pass in P0");

  a_set_from_line :
  assert property (pass_valid && pass_req.kind != PASS_INIT |->
                   pass_req.slc_set[SetWidth-1:0] == pass_req.line_addr[SetWidth-1:0])
  else $error("jun_slc_tag: set %h does not match line %h", pass_req.slc_set, pass_req.line_addr);




  a_no_set_behind_write :
  assert property (p3_write |-> !(p2_valid_q && p2_q.set == p3_set_q)
                   && !(p1_valid_q && p1_q.set == p3_set_q))
  else $error("jun_slc_tag: a pass on set %h read it before the write ahead", p3_set_q);

  a_one_hit :
  assert property (p2_read |-> $onehot0(tag_match))
  else $error("jun_slc_tag: line %h hits ways %b", p2_q.line_addr, tag_match);

  a_held_known :
  assert property (p2_read |-> !$isunknown(held_ways))
  else $error("jun_slc_tag: unknown held ways in P2");

  a_init_no_command :
  assert property (p3_init |-> !cmd_write && !cmd_touch && !cmd_evict_push)
  else $error("jun_slc_tag: write command for an init pass");

  a_command_known :
  assert property (p3_live |-> !$isunknown({cmd_write, cmd_touch, cmd_evict_push}))
  else $error("jun_slc_tag: unknown write command in P3");

  a_write_not_held :
  assert property (write_command && cmd_state != SLC_INVALID && !(lookup_q.hit
                   && cmd_way == lookup_q.hit_way) |-> lookup_q.victim_valid
                   && cmd_way == lookup_q.victim_way)
  else $error("jun_slc_tag: write into way %0d, neither the hit nor the victim", cmd_way);

  a_push_replaces_victim :
  assert property (p3_live && cmd_evict_push |-> lookup_q.victim_valid
                   && lookup_q.victim_state == SLC_DIRTY && write_command
                   && cmd_way == lookup_q.victim_way)
  else $error("jun_slc_tag: eviction push without a write over dirty way %0d", lookup_q.victim_way);

  // A request waits while its line sits in the eviction queue, so no pass other than the
  // put-back of that entry may store the line again before the SN's Comp frees it.
  logic [EvictDepth-1:0] p3_line_evicting;

  for (genvar entry = 0; entry < EvictDepth; entry++) begin : gen_evicting
    assign p3_line_evicting[entry] = evict_valid[entry]
        && evict_line[entry] == {p3_tag_q, p3_set_q};
  end

  a_evicting_line_not_stored :
  assert property (write_command && cmd_state != SLC_INVALID && p3_kind_q != PASS_PUTBACK
                   |-> p3_line_evicting == '0)
  else
    $error("jun_slc_tag: line %h stored while the eviction queue holds it", {p3_tag_q, p3_set_q});

  // The eviction queue entry blocks its line, so the line cannot be back in the cache. An
  // owner's line can be, and is then poisoned in its way.
  a_putback_misses :
  assert property (putback_done && !evict_owner[p3_evict_index_q] |-> !lookup_q.hit)
  else $error("jun_slc_tag: put-back of line %h found it cached", lookup_q.victim_line_addr);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
