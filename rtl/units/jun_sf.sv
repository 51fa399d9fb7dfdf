// Snoop filter arrays and their lookup and update in pipeline stages P0 to P3.
module jun_sf
  import jun_pkg::*;
#(
    parameter jun_cfg_t CFG = JUN_CFG_DEFAULT,
    parameter type pass_req_t = jun_pkg::pass_req_t,
    parameter type sf_way_t = jun_pkg::sf_way_t,
    parameter type sf_lookup_t = jun_pkg::sf_lookup_t,
    localparam int unsigned VictimDepth = CFG.sf_victim_depth,
    localparam int unsigned VictimIndexWidth = $clog2(SF_VICTIM_MAX),
    localparam int unsigned VictimCountWidth = $clog2(SF_VICTIM_MAX + 1),
    localparam int unsigned EvictIndexWidth = $clog2(EVICT_MAX)
) (
    input logic clk,
    input logic rst_n,

    // Pass in P0
    input logic      pass_valid,
    // The SLC set is the tag unit's, and only the victim index is taken from the owner.
    // verilator lint_off UNUSEDSIGNAL
    input pass_req_t pass_req,
    // verilator lint_on UNUSEDSIGNAL

    // Ways of the pass's set held by live entries, in P2
    input logic [CFG.sf_ways-1:0] held_ways,

    // Lookup in P3
    output logic                              lookup_valid,
    output sf_lookup_t                        lookup,
    output logic                              victim_match,
    output logic       [VictimIndexWidth-1:0] victim_match_index,

    // Write command in P3
    input logic                          cmd_write,
    input logic                          cmd_touch,
    input logic    [       SF_WAY_W-1:0] cmd_way,
    input sf_way_t                       cmd_entry,
    input logic                          cmd_victim_push,
    input logic                          cmd_victim_replay,      // victim pass in P3 replays
    input logic                          cmd_replay_wait_evict,
    input logic    [EvictIndexWidth-1:0] cmd_replay_evict_index,

    // Error report in P3
    output logic                        error_valid,
    output err_type_e                   error_type,
    output logic      [   SF_SET_W-1:0] error_set,
    output logic      [   SF_WAY_W-1:0] error_way,
    output logic      [            7:0] error_syndrome,
    output logic      [LINE_ADDR_W-1:0] error_line,

    // Victim buffer state
    output logic [VictimCountWidth-1:0]                  victim_count,
    output logic                                         victim_full,
    output logic [     VictimDepth-1:0]                  victim_valid,
    output logic [     VictimDepth-1:0][LINE_ADDR_W-1:0] victim_line,
    output logic [     VictimDepth-1:0]                  victim_owner_valid,
    output logic [     VictimDepth-1:0][    RN_ID_W-1:0] victim_owner,
    output logic [     VictimDepth-1:0]                  victim_free,

    // Victim passes
    output logic [     VictimDepth-1:0] victim_pass_request,
    input  logic                        victim_pass_grant_valid,
    input  logic [VictimIndexWidth-1:0] victim_pass_grant_index,
    input  logic                        victim_release_valid,
    input  logic [VictimIndexWidth-1:0] victim_release_index,
    input  logic [ CFG.evict_depth-1:0] evict_free,

    // Back-invalidation snoops
    output logic                          snoop_valid,
    input  logic                          snoop_ready,
    output logic        [LINE_ADDR_W-1:0] snoop_line,
    output logic        [     RN_MAX-1:0] snoop_targets,
    output snp_opcode_e                   snoop_opcode,
    output logic        [DBUF_LINE_W-1:0] snoop_id,
    input  logic                          snoop_done_valid,
    input  logic        [DBUF_LINE_W-1:0] snoop_done_id,
    input  logic                          snoop_done_dirty
);

  localparam int unsigned Ways = CFG.sf_ways;
  localparam int unsigned Banks = CFG.sf_banks;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned SetWidth = $clog2(CFG.sf_sets);
  localparam int unsigned Rows = CFG.sf_sets / Banks;
  localparam int unsigned RowWidth = SetWidth - BankWidth;
  localparam int unsigned TagWidth = LINE_ADDR_W - SetWidth;
  localparam int unsigned DataWidth = TagWidth + RN_MAX + 1 + RN_ID_W;
  localparam int unsigned CheckWidth = secded_check_width(DataWidth);
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  localparam int unsigned TreeWidth = Ways - 1;
  localparam int unsigned ImpreciseCopies = 3;
  localparam int unsigned TreeBase = Ways * CodeWidth;
  localparam int unsigned ImpreciseBase = TreeBase + TreeWidth;
  localparam int unsigned RowBits = ImpreciseBase + ImpreciseCopies;
  localparam int unsigned WriteGroups = (Banks < 4) ? Banks : 4;  // copies of the write row
  localparam int unsigned GroupWidth = (WriteGroups > 1) ? $clog2(WriteGroups) : 1;

  // A way is valid exactly when a presence bit is set, so no valid bit is stored. That keeps the
  // default row at 1,010 bits, inside four 256-bit macro columns.
  typedef struct packed {
    logic [TagWidth-1:0] tag;
    logic [RN_MAX-1:0]   presence;
    logic                owner_valid;
    logic [RN_ID_W-1:0]  owner;
  } stored_way_t;

  // WAY PACKING
  function automatic sf_way_t unpack_way(input stored_way_t stored, input logic [SetWidth-1:0] set);
    sf_way_t entry;
    entry.valid       = (stored.presence != '0);
    entry.line_addr   = {stored.tag, set};
    entry.presence    = stored.presence;
    entry.owner_valid = stored.owner_valid;
    entry.owner       = stored.owner;
    return entry;
  endfunction

  // PIPELINE REGISTERS
  // The victim index is the low bits of the owner, since victim-buffer dbuf lines start at 64.
  typedef struct packed {
    pass_kind_e                  kind;
    logic [VictimIndexWidth-1:0] victim_index;
    logic [LINE_ADDR_W-1:0]      line_addr;
    logic [SetWidth-1:0]         set;
  } stage_t;

  stage_t                            p0_stage;
  logic                              p1_valid_q;
  logic                              p2_valid_q;
  logic                              p3_valid_q;
  stage_t                            p1_q;
  stage_t                            p2_q;
  pass_kind_e                        p3_kind_q;
  logic       [VictimIndexWidth-1:0] p3_victim_index_q;
  logic       [        SetWidth-1:0] p3_set_q;

  assign p0_stage = '{
          kind: pass_req.kind,
          victim_index: VictimIndexWidth'(pass_req.owner),
          line_addr: pass_req.line_addr,
          set: pass_req.sf_set[SetWidth-1:0]
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q        <= 1'b0;
      p2_valid_q        <= 1'b0;
      p3_valid_q        <= 1'b0;
      p1_q              <= '0;
      p2_q              <= '0;
      p3_kind_q         <= PASS_REQUEST;
      p3_victim_index_q <= '0;
      p3_set_q          <= '0;
    end else begin
      p1_valid_q        <= pass_valid;
      p2_valid_q        <= p1_valid_q;
      p3_valid_q        <= p2_valid_q;
      p1_q              <= p0_stage;
      p2_q              <= p1_q;
      p3_kind_q         <= p2_q.kind;
      p3_victim_index_q <= p2_q.victim_index;
      p3_set_q          <= p2_q.set;
    end
  end

  // P0 READ ADDRESS
  // Bank = set mod banks, row = set / banks. The init sweep reads nothing.
  logic                 p0_read;
  logic [BankWidth-1:0] p0_bank;
  logic [ RowWidth-1:0] p0_row;

  assign p0_read = pass_valid && pass_req.kind != PASS_INIT;
  assign p0_bank = p0_stage.set[BankWidth-1:0];
  assign p0_row  = p0_stage.set[SetWidth-1:BankWidth];

  // BANKS
  logic                                p3_write;
  logic [  BankWidth-1:0]              p3_bank;
  logic [   RowWidth-1:0]              p3_row;
  logic [WriteGroups-1:0][RowBits-1:0] group_row;
  logic [      Banks-1:0][RowBits-1:0] bank_read_data;

  assign p3_bank = p3_set_q[BankWidth-1:0];
  assign p3_row  = p3_set_q[SetWidth-1:BankWidth];

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    logic read_here;
    logic write_here;

    assign read_here  = p0_read && p0_bank == BankWidth'(bank);
    assign write_here = p3_write && p3_bank == BankWidth'(bank);

    jun_ram_sp #(
        .WIDTH(RowBits),
        .DEPTH(Rows)
    ) u_ram (
        .clk         (clk),
        .rst_n       (rst_n),
        .enable      (read_here || write_here),
        .write_enable(write_here),
        .address     (write_here ? p3_row : p0_row),
        .write_data  (group_row[bank%WriteGroups]),
        .read_data   (bank_read_data[bank])
    );
  end

  // P1 AND P2 CHECK
  // Everything read is zeroed for an init pass, which then writes the zeroed row back.
  localparam int unsigned SetBits = RowBits - TreeBase;  // tree and imprecise copies

  logic                                      p1_read;
  logic                                      p2_read;
  stored_way_t [   Ways-1:0]                 raw_data;
  stored_way_t [   Ways-1:0]                 corrected_data;
  stored_way_t [   Ways-1:0]                 clean_data;
  logic        [   Ways-1:0][CheckWidth-1:0] syndrome;
  logic        [   Ways-1:0]                 single_error;
  logic        [   Ways-1:0]                 double_error;
  logic        [   Ways-1:0]                 way_corrected;
  logic        [   Ways-1:0]                 way_lost;
  logic        [SetBits-1:0]                 p2_set_bits_q;

  assign p1_read = p1_valid_q && p1_q.kind != PASS_INIT;
  assign p2_read = p2_valid_q && p2_q.kind != PASS_INIT;

  jun_lookup_check #(
      .way_t     (stored_way_t),
      .WAYS      (Ways),
      .COPIES    (1),
      .BANKS     (Banks),
      .ROW_BITS  (RowBits),
      .EXTRA_BITS(SetBits)
  ) u_check (
      .clk           (clk),
      .p1_read       (p1_read),
      .p1_bank       (p1_q.set[BankWidth-1:0]),
      .bank_read_data(bank_read_data),
      .raw_data      (raw_data),
      .corrected_data(corrected_data),
      .single_error  (single_error),
      .double_error  (double_error),
      .syndrome      (syndrome),
      .extra         (p2_set_bits_q)
  );

  for (genvar way = 0; way < Ways; way++) begin : gen_check
    assign way_corrected[way] = p2_read && single_error[way];
    assign way_lost[way]      = p2_read && double_error[way];
    assign clean_data[way]    = (p2_read && !double_error[way]) ? corrected_data[way] : '0;
  end

  logic [      TreeWidth-1:0] p2_tree;
  logic [ImpreciseCopies-1:0] imprecise_copies;
  logic                       p2_imprecise;
  logic                       copies_differ;

  assign p2_tree          = p2_read ? p2_set_bits_q[TreeWidth-1:0] : '0;
  assign imprecise_copies = p2_read ? p2_set_bits_q[TreeWidth+:ImpreciseCopies] : '0;

  // A set stays imprecise if any copy of its flag survives, and every row write restores all
  // three copies.
  assign p2_imprecise     = (imprecise_copies != '0) || (way_lost != '0);
  assign copies_differ    = (imprecise_copies != '0) && (imprecise_copies != '1);

  // P2 TAG COMPARE
  logic        [TagWidth-1:0] p2_tag;
  logic        [SetWidth-1:0] p2_set;
  logic        [    Ways-1:0] way_valid;
  logic        [    Ways-1:0] tag_match;
  logic        [SF_WAY_W-1:0] hit_way;
  stored_way_t                hit_data;

  assign p2_tag = p2_q.line_addr[LINE_ADDR_W-1:SetWidth];
  assign p2_set = p2_q.set;

  always_comb begin
    hit_data = '0;
    for (int way = 0; way < Ways; way++) begin
      way_valid[way] = (clean_data[way].presence != '0);
      tag_match[way] = way_valid[way] && clean_data[way].tag == p2_tag;
      if (tag_match[way]) hit_data = hit_data | clean_data[way];
    end
  end

  assign hit_way = onehot_way(tag_match);

  // P2 VICTIM CHOICE
  // The victim is chosen from the raw ways to keep the decoder off this path. A set with any
  // error therefore offers no victim and reports every way held, so a pass that needs a victim
  // replays and finds the set repaired by its own P3 write. A free way is taken first, and held
  // ways are never offered, even when free.
  logic [    Ways-1:0] raw_valid;
  logic [    Ways-1:0] eligible;
  logic [    Ways-1:0] free_ways;
  logic [    Ways-1:0] victim_mask;
  logic [SF_WAY_W-1:0] victim_way;
  logic                row_error;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      raw_valid[way] = (raw_data[way].presence != '0);
    end
  end

  assign eligible    = ~held_ways;
  assign free_ways   = eligible & ~raw_valid;
  assign victim_mask = (free_ways != '0) ? free_ways : eligible;
  assign victim_way  = plru_victim(p2_tree, victim_mask);
  assign row_error   = (way_corrected != '0) || (way_lost != '0);

  // P2 VICTIM BUFFER COMPARE
  logic                               buffer_match;
  logic        [VictimIndexWidth-1:0] buffer_match_index;

  // P2 TAG CODE
  // Check bits are linear in the data. A write always stores the pass's own line, so the tag's
  // share of the code is made here and P3 encodes only the fields that come from the decision.
  stored_way_t                        tag_only;
  logic        [      CheckWidth-1:0] tag_check;

  assign tag_only = '{tag: p2_tag, presence: '0, owner_valid: 1'b0, owner: '0};

  jun_secded_enc #(
      .DATA_WIDTH(DataWidth)
  ) u_tag_code (
      .data (tag_only),
      .check(tag_check)
  );

  // P2 ERROR SELECT
  logic                error_lost;
  logic [SF_WAY_W-1:0] error_pick;

  assign error_lost = (way_lost != '0);
  assign error_pick = error_lost ? first_way(way_lost) : first_way(way_corrected);

  // P3 REGISTERS
  stored_way_t [            Ways-1:0] p3_data_q;
  logic        [       TreeWidth-1:0] p3_tree_q;
  logic                               p3_imprecise_q;
  logic        [        TagWidth-1:0] p3_tag_q;
  logic        [      CheckWidth-1:0] p3_tag_check_q;
  logic                               p3_repair_q;
  sf_lookup_t                         lookup_q;
  logic                               victim_match_q;
  logic        [VictimIndexWidth-1:0] victim_match_index_q;
  logic                               error_valid_q;
  logic                               error_lost_q;
  logic        [        SF_WAY_W-1:0] error_way_q;
  logic        [                 7:0] error_syndrome_q;
  logic        [     LINE_ADDR_W-1:0] error_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_repair_q    <= 1'b0;
      victim_match_q <= 1'b0;
      error_valid_q  <= 1'b0;
    end else begin
      p3_repair_q    <= row_error || (p2_read && copies_differ);
      victim_match_q <= p2_read && buffer_match;
      error_valid_q  <= row_error;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_data_q              <= clean_data;
      p3_tree_q              <= p2_tree;
      lookup_q.hit           <= (tag_match != '0);
      lookup_q.hit_way       <= hit_way;
      p3_tag_q               <= p2_tag;
      p3_tag_check_q         <= tag_check;
      lookup_q.entry         <= unpack_way(hit_data, p2_set);
      lookup_q.entry.valid   <= (tag_match != '0);
      lookup_q.imprecise     <= p2_imprecise;
      lookup_q.victim_valid  <= !row_error && (eligible != '0);
      lookup_q.victim_way    <= victim_way;
      lookup_q.victim        <= unpack_way(raw_data[victim_way], p2_set);
      lookup_q.all_held      <= row_error || (eligible == '0);
      lookup_q.corrected     <= (way_corrected != '0);
      lookup_q.uncorrectable <= error_lost;
      victim_match_index_q   <= buffer_match_index;
      error_lost_q           <= error_lost;
      error_way_q            <= error_pick;
      error_syndrome_q       <= 8'(syndrome[error_pick]);
      error_line_q           <= p2_q.line_addr;
    end
  end

  // The row's flag copies are loaded every cycle, unlike lookup_q.imprecise, so that synthesis
  // keeps the two registers apart. Merged, the flag drove the write data of every bank besides the
  // pass decision. Both hold the same value whenever P3 is valid.
  always_ff @(posedge clk) begin
    p3_imprecise_q <= p2_imprecise;
  end

  // P3 OUTPUTS
  logic p3_init;
  logic p3_live;

  assign p3_init            = p3_valid_q && p3_kind_q == PASS_INIT;
  assign p3_live            = p3_valid_q && !p3_init;
  assign lookup_valid       = p3_live;
  assign lookup             = lookup_q;
  assign victim_match       = victim_match_q;
  assign victim_match_index = victim_match_index_q;
  assign error_valid        = error_valid_q;
  assign error_type         = error_lost_q ? ERR_SF_UE : ERR_SF_CE;

  always_comb begin
    error_set               = '0;
    error_set[SetWidth-1:0] = p3_set_q;
  end
  assign error_way      = error_way_q;
  assign error_syndrome = error_syndrome_q;
  assign error_line     = error_line_q;

  // P3 WRITE
  // The macros have no write mask, so every write stores the whole set. Unchanged ways are
  // re-encoded from their corrected contents, which is how a pass scrubs a corrected way or
  // drops a lost one even when the command leaves that way alone. A replayed pass that found
  // an error still writes, because the repaired row holds the same state.
  logic                         write_command;
  logic                         touch_command;
  stored_way_t                  fields_only;
  logic        [CheckWidth-1:0] fields_check;
  stored_way_t                  new_data;
  logic        [CheckWidth-1:0] new_check;

  assign write_command = p3_live && cmd_write;
  assign touch_command = p3_live && cmd_touch;
  assign p3_write = p3_init || write_command || touch_command || (p3_live && p3_repair_q);
  assign fields_only = '{
          tag: '0,
          presence: cmd_entry.presence,
          owner_valid: cmd_entry.owner_valid,
          owner: cmd_entry.owner
      };

  jun_secded_enc #(
      .DATA_WIDTH(DataWidth)
  ) u_fields_code (
      .data (fields_only),
      .check(fields_check)
  );

  // An invalid way is stored as all zeros, whose check bits are zero too.
  assign new_data = cmd_entry.valid ?
      '{
          tag: p3_tag_q,
          presence: cmd_entry.presence,
          owner_valid: cmd_entry.owner_valid,
          owner: cmd_entry.owner
      }
      : '0;
  assign new_check = cmd_entry.valid ? (fields_check ^ p3_tag_check_q) : '0;

  logic [RowBits-1:0] keep_row;

  for (genvar way = 0; way < Ways; way++) begin : gen_keep
    logic [CheckWidth-1:0] keep_check;

    jun_secded_enc #(
        .DATA_WIDTH(DataWidth)
    ) u_keep_code (
        .data (p3_data_q[way]),
        .check(keep_check)
    );

    assign keep_row[way*CodeWidth+:CodeWidth] = {keep_check, p3_data_q[way]};
  end

  assign keep_row[TreeBase+:TreeWidth] = p3_tree_q;
  assign keep_row[ImpreciseBase+:ImpreciseCopies] = {ImpreciseCopies{p3_imprecise_q}};

  // The row is built once for each group of banks, and only the group of the written bank takes
  // the new way and tree. Each late select then drives a quarter of the macro pins. The rows of
  // the other groups go to banks that are not written.
  for (genvar group = 0; group < WriteGroups; group++) begin : gen_write_group
    logic group_hit;

    assign group_hit = (WriteGroups == 1) || (p3_bank[GroupWidth-1:0] == GroupWidth'(group));

    always_comb begin
      group_row[group] = keep_row;
      for (int way = 0; way < Ways; way++) begin
        if (group_hit && write_command && cmd_way == SF_WAY_W'(way)) begin
          group_row[group][way*CodeWidth+:CodeWidth] = {new_check, new_data};
        end
      end
      if (group_hit && touch_command) begin
        group_row[group][TreeBase+:TreeWidth] = plru_touch(p3_tree_q, cmd_way);
      end
    end
  end

  // VICTIM BUFFER
  jun_sf_victim #(
      .CFG     (CFG),
      .sf_way_t(sf_way_t)
  ) u_victim (
      .clk               (clk),
      .rst_n             (rst_n),
      .push_valid        (p3_live && cmd_victim_push),
      .push_way          (lookup_q.victim),
      .count             (victim_count),
      .full              (victim_full),
      .entry_valid       (victim_valid),
      .entry_line        (victim_line),
      .entry_owner_valid (victim_owner_valid),
      .entry_owner       (victim_owner),
      .free              (victim_free),
      .compare_valid     (p2_read),
      .compare_line      (p2_q.line_addr),
      .compare_own       (p2_q.kind == PASS_SF_VICTIM),
      .compare_own_index (p2_q.victim_index),
      .match             (buffer_match),
      .match_index       (buffer_match_index),
      .snoop_valid       (snoop_valid),
      .snoop_ready       (snoop_ready),
      .snoop_line        (snoop_line),
      .snoop_targets     (snoop_targets),
      .snoop_opcode      (snoop_opcode),
      .snoop_id          (snoop_id),
      .snoop_done_valid  (snoop_done_valid),
      .snoop_done_id     (snoop_done_id),
      .snoop_done_dirty  (snoop_done_dirty),
      .pass_request      (victim_pass_request),
      .pass_grant_valid  (victim_pass_grant_valid),
      .pass_grant_index  (victim_pass_grant_index),
      .replay_valid      (p3_live && p3_kind_q == PASS_SF_VICTIM && cmd_victim_replay),
      .replay_index      (p3_victim_index_q),
      .replay_wait_evict (cmd_replay_wait_evict),
      .replay_evict_index(cmd_replay_evict_index),
      .evict_free        (evict_free),
      .release_valid     (victim_release_valid),
      .release_index     (victim_release_index)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Reset only disables the properties below. Verilator counts that as a synchronous use of rst_n.
  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  if (Ways != (1 << SF_WAY_W)) begin : gen_ways_check
    $error("jun_sf: %0d ways, but the tree and way fields are built for %0d", Ways, 1 << SF_WAY_W);
  end
  if ((1 << SetWidth) != CFG.sf_sets || (1 << BankWidth) != Banks || Rows < 2) begin : gen_set_check
    $error(
        "jun_sf: sets %0d and banks %0d must be powers of two, two rows a bank or more",
        CFG.sf_sets,
        Banks
    );
  end

  a_pass_known :
  assert property (!$isunknown(pass_valid) && (!pass_valid || !$isunknown(pass_req)))
  else $error("jun_sf: unknown pass in P0");

  a_set_from_line :
  assert property (pass_valid && pass_req.kind != PASS_INIT |->
                   pass_req.sf_set[SetWidth-1:0] == pass_req.line_addr[SetWidth-1:0])
  else $error("jun_sf: set %h does not match line %h", pass_req.sf_set, pass_req.line_addr);

  a_no_bank_meet :
  assert property (!(p0_read && p3_write && p0_bank == p3_bank))
  else $error("jun_sf: P0 read and P3 write meet in bank %0d", p0_bank);

  a_no_set_behind_write :
  assert property (p3_write |-> !(p2_valid_q && p2_q.set == p3_set_q)
                   && !(p1_valid_q && p1_q.set == p3_set_q))
  else $error("jun_sf: a pass on set %h read it before the write ahead", p3_set_q);

  a_one_hit :
  assert property (p2_read |-> $onehot0(tag_match))
  else $error("jun_sf: line %h hits ways %b", p2_q.line_addr, tag_match);

  a_held_known :
  assert property (p2_read |-> !$isunknown(held_ways))
  else $error("jun_sf: unknown held ways in P2");

  a_init_no_command :
  assert property (p3_init |-> !cmd_write && !cmd_touch && !cmd_victim_push)
  else $error("jun_sf: write command for an init pass");

  a_command_known :
  assert property (p3_live |-> !$isunknown({cmd_write, cmd_touch, cmd_victim_push}))
  else $error("jun_sf: unknown write command in P3");

  a_entry_own_line :
  assert property (write_command && cmd_entry.valid |-> cmd_entry.line_addr == {p3_tag_q, p3_set_q})
  else
    $error(
        "jun_sf: entry for line %h written by a pass on line %h",
        cmd_entry.line_addr,
        {
          p3_tag_q, p3_set_q
        }
    );

  a_entry_present :
  assert property (write_command && cmd_entry.valid |-> cmd_entry.presence != '0)
  else $error("jun_sf: valid entry with no presence bit");

  a_owner_alone :
  assert property (write_command && cmd_entry.valid && cmd_entry.owner_valid |->
                   cmd_entry.presence == RN_MAX'(1) << cmd_entry.owner)
  else $error("jun_sf: owner %0d named with presence %b", cmd_entry.owner, cmd_entry.presence);

  // A request waits while its line sits in the victim buffer, so the arrays never track the
  // line again before its back-invalidation ends.
  logic [VictimDepth-1:0] p3_line_in_victim;

  for (genvar entry = 0; entry < VictimDepth; entry++) begin : gen_in_victim
    assign p3_line_in_victim[entry] = victim_valid[entry]
        && victim_line[entry] == {p3_tag_q, p3_set_q};
  end

  a_victim_line_not_tracked :
  assert property (write_command && cmd_entry.valid |-> p3_line_in_victim == '0)
  else $error("jun_sf: line %h written while the victim buffer holds it", {p3_tag_q, p3_set_q});

  a_push_replaces_victim :
  assert property (p3_live && cmd_victim_push |-> lookup_q.victim_valid && lookup_q.victim.valid
                   && write_command && cmd_way == lookup_q.victim_way)
  else $error("jun_sf: victim push without a write over way %0d", lookup_q.victim_way);

  a_replay_victim_pass :
  assert property (p3_live && cmd_victim_replay |-> p3_kind_q == PASS_SF_VICTIM
                   && !write_command && !touch_command && !cmd_victim_push)
  else $error("jun_sf: victim replay on a %s pass, or with a write", p3_kind_q.name());
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
