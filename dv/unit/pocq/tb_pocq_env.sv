// One tracker under random traffic, with its pipeline, buffer and sequencer models.
module tb_pocq_env #(
    parameter jun_pkg::jun_cfg_t CFG = jun_pkg::JUN_CFG_DEFAULT,
    parameter int unsigned ENV_ID = 0,
    parameter int unsigned TRAFFIC_CYCLES = 12000
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  import jun_pkg::*;
  import tb_pocq_pkg::*;

  localparam int DEPTH = CFG.tracker_depth;
  localparam int VICTIMS = CFG.sf_victim_depth;
  localparam int EVICTS = CFG.evict_depth;
  localparam int SF_WAYS = CFG.sf_ways;
  localparam int SLC_WAYS = CFG.slc_ways;
  localparam int PROFILE_CYCLES = 1500;
  localparam int RESET_CYCLES = 3;
  localparam int DRAIN_LIMIT = 6000;
  localparam int UNLOADED_REQUESTS = 16;
  localparam int STORM_CYCLES = 1000;
  localparam int STARVE_LIMIT = 8 * (TRACKER_MAX + VICTIMS);

  // DUT
  logic                                                    rst_n;
  logic                                                    alloc_valid;
  alloc_req_t                                              alloc_req;
  logic       [              ENTRY_W-1:0]                  alloc_entry;
  logic                                                    release_valid;
  logic       [              ENTRY_W-1:0]                  release_entry;
  logic                                                    released_valid;
  logic       [              CLASS_W-1:0]                  released_class;
  logic       [          TRACKER_MAX-1:0]                  entry_valid;
  req_info_t  [          TRACKER_MAX-1:0]                  entry_info;
  logic       [          TRACKER_MAX-1:0][    CLASS_W-1:0] entry_class;
  logic       [          TRACKER_MAX-1:0]                  dbid_ord_request;
  logic                                                    dbid_ord_sent_valid;
  logic       [              ENTRY_W-1:0]                  dbid_ord_sent_entry;
  logic       [          TRACKER_MAX-1:0]                  stream_pred_observed;
  logic                                                    observed_valid;
  logic       [              ENTRY_W-1:0]                  observed_entry;
  logic       [              VICTIMS-1:0]                  sf_victim_valid;
  logic       [              VICTIMS-1:0][LINE_ADDR_W-1:0] sf_victim_line;
  logic       [              VICTIMS-1:0]                  sf_victim_free;
  logic       [              VICTIMS-1:0]                  sf_victim_pass_request;
  logic                                                    sf_victim_pass_grant_valid;
  logic       [$clog2(SF_VICTIM_MAX)-1:0]                  sf_victim_pass_grant_index;
  logic       [               EVICTS-1:0]                  evict_valid;
  logic       [               EVICTS-1:0][LINE_ADDR_W-1:0] evict_line;
  logic       [               EVICTS-1:0]                  evict_free;
  logic       [               EVICTS-1:0]                  putback_request;
  logic                                                    putback_grant_valid;
  logic       [        $clog2(EVICT_MAX)-1:0]              putback_grant_index;
  logic       [          TRACKER_MAX-1:0]                  second_pass_request;
  pass_kind_e [          TRACKER_MAX-1:0]                  second_pass_kind;
  logic                                                    second_pass_grant_valid;
  logic       [              ENTRY_W-1:0]                  second_pass_grant_entry;
  logic                                                    pass_valid;
  pass_req_t                                               pass_req;
  logic                                                    init_done;
  logic                                                    pass_done_valid;
  pass_kind_e                                              pass_done_kind;
  logic       [              ENTRY_W-1:0]                  pass_done_entry;
  logic                                                    pass_done_replay;
  logic                                                    pass_done_blocked;
  logic                                                    pass_done_blocked_evict;
  logic       [    $clog2(EVICT_MAX)-1:0]                  pass_done_blocked_index;
  logic                                                    pass_done_sf_held_valid;
  logic       [             SF_SET_W-1:0]                  pass_done_sf_set;
  logic       [             SF_WAY_W-1:0]                  pass_done_sf_way;
  logic                                                    pass_done_slc_held_valid;
  logic       [            SLC_SET_W-1:0]                  pass_done_slc_set;
  logic       [            SLC_WAY_W-1:0]                  pass_done_slc_way;
  logic       [              SF_WAYS-1:0]                  sf_held_ways;
  logic       [             SLC_WAYS-1:0]                  slc_held_ways;
  logic       [                     31:0]                  pass_count;
  logic       [                     31:0]                  idle_count;
  logic       [                     31:0]                  hazard_stall_count;

  jun_pocq #(
      .CFG(CFG)
  ) dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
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
      .init_done                 (init_done),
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

  // TESTBENCH STATE
  typedef enum int {
    PHASE_TRAFFIC,
    PHASE_DRAIN,
    PHASE_STORM,
    PHASE_UNLOADED,
    PHASE_DONE
  } test_phase_e;

  pocq_model model;
  traffic_profile profile;
  test_phase_e phase;
  int cycle;
  int reset_left;
  int reset_at;
  int phase_start;

  // Buffer models
  bit victim_live[SF_VICTIM_MAX];
  longint victim_addr[SF_VICTIM_MAX];
  int victim_pass[SF_VICTIM_MAX];  // 0 none, 1 asking, 2 in flight, 3 done
  int victim_age[SF_VICTIM_MAX];
  bit evict_live[EVICT_MAX];
  longint evict_addr[EVICT_MAX];
  int evict_age[EVICT_MAX];
  int putback_pass[EVICT_MAX];  // 0 none, 1 asking, 2 in flight, 3 done

  // Sequencer model
  bit second_pending[TRACKER_MAX];
  bit second_flight[TRACKER_MAX];
  int second_used[TRACKER_MAX];
  pass_kind_e second_kind_held[TRACKER_MAX];
  int age[TRACKER_MAX];

  // Pipeline history and expectations for the next pick
  seen_pass_t history[3];
  bit expect_valid;
  bit expect_init;
  bit expect_init_pick;
  candidate_t expect_set[$];
  bit expect_direct;
  int expect_direct_entry;
  bit last_held_back;
  bit last_init_done;
  bit last_second_grant;
  int last_second_entry;
  pass_kind_e last_second_kind;
  bit last_victim_grant;
  int last_victim_index;
  bit last_putback_grant;
  int last_putback_index;
  bit last_release;
  int last_release_class;
  bit mask_expected;
  logic [15:0] expect_sf_mask;
  logic [15:0] expect_slc_mask;
  int init_last_cycle;
  longint model_passes;
  longint model_idle;
  longint model_stalls;
  longint counted_passes;  // counts a cycle behind the picks
  longint counted_idle;
  longint counted_stalls;
  int direct_checks;
  int starving[DBUF_LINES_MAX];
  bit requesting[DBUF_LINES_MAX];
  int storm_allocs;
  int unloaded_sent;

  // CHECKING
  function automatic void check(bit ok, string what, string stimulus, string expected, string seen);
    checks++;
    if (!ok) begin
      errors++;
      $error("env%0d depth %0d cycle %0d: %s. stimulus: %s. expected: %s. seen: %s. traffic: %s",
             ENV_ID, DEPTH, cycle, what, stimulus, expected, seen, profile.show());
      if (errors >= 10) $fatal(1, "env%0d: too many failures", ENV_ID);
    end
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic string pass_text(seen_pass_t p);
    if (!p.valid) return "no pass";
    return $sformatf("%s owner %0d line 0x%0h", p.kind.name(), p.owner, p.line);
  endfunction

  // Lines come from a small space so that lines, sets and banks meet often
  function automatic longint random_line();
    longint group = longint'($urandom_range(profile.line_groups - 1));
    longint low = longint'($urandom_range(5)) + longint'($urandom_range(2)) * CFG.slc_sets;
    if (chance(5)) return {$urandom(), $urandom()} & ((64'd1 << LINE_ADDR_W) - 1);
    return (group << 20) | low;
  endfunction

  // DRIVE
  task automatic drive_idle();
    alloc_valid = 1'b0;
    alloc_req = '0;
    release_valid = 1'b0;
    release_entry = '0;
    dbid_ord_sent_valid = 1'b0;
    dbid_ord_sent_entry = '0;
    observed_valid = 1'b0;
    observed_entry = '0;
    sf_victim_valid = '0;
    sf_victim_line = '0;
    sf_victim_free = '0;
    sf_victim_pass_request = '0;
    putback_request = '0;
    evict_valid = '0;
    evict_line = '0;
    evict_free = '0;
    second_pass_request = '0;
    second_pass_kind = '0;
    pass_done_valid = 1'b0;
    pass_done_kind = PASS_REQUEST;
    pass_done_entry = '0;
    pass_done_replay = 1'b0;
    pass_done_blocked = 1'b0;
    pass_done_blocked_evict = 1'b0;
    pass_done_blocked_index = '0;
    pass_done_sf_held_valid = 1'b0;
    pass_done_sf_set = '0;
    pass_done_sf_way = '0;
    pass_done_slc_held_valid = 1'b0;
    pass_done_slc_set = '0;
    pass_done_slc_way = '0;
  endtask

  task automatic drive_pass_done();
    seen_pass_t p3;
    int unsigned replay_rate;
    int candidates[$];
    p3 = history[2];
    if (!p3.valid) return;
    case (phase)
      PHASE_TRAFFIC: replay_rate = profile.replay_percent;
      PHASE_DRAIN: replay_rate = 10;
      PHASE_STORM:
      replay_rate = (storm_active() && p3.kind inside {PASS_UNDO, PASS_PLACE}) ? 90 : 0;
      default: replay_rate = 0;
    endcase
    pass_done_valid = 1'b1;
    pass_done_kind = p3.kind;
    pass_done_entry = ENTRY_W'(p3.owner);
    pass_done_replay = (p3.kind != PASS_INIT) && chance(replay_rate);
    pass_done_sf_held_valid = !pass_done_replay && chance(profile.held_percent);
    pass_done_sf_set = SF_SET_W'(p3.sf_set);
    pass_done_sf_way = SF_WAY_W'($urandom_range(SF_WAYS - 1));
    pass_done_slc_held_valid = !pass_done_replay && chance(profile.held_percent);
    pass_done_slc_set = SLC_SET_W'(p3.slc_set);
    pass_done_slc_way = SLC_WAY_W'($urandom_range(SLC_WAYS - 1));
    if (p3.kind inside {PASS_SF_VICTIM, PASS_PUTBACK, PASS_INIT}) begin
      // Outcomes of passes that own no entry must leave the tracker alone
      pass_done_entry = ENTRY_W'($urandom());
    end
    if (pass_done_replay && p3.kind == PASS_REQUEST && chance(profile.block_percent)) begin
      for (int k = 0; k < VICTIMS; k++) if (victim_live[k]) candidates.push_back(k);
      for (int k = 0; k < EVICTS; k++) if (evict_live[k]) candidates.push_back(100 + k);
      if (candidates.size() > 0) begin
        int pick = candidates[$urandom_range(candidates.size()-1)];
        pass_done_blocked = 1'b1;
        pass_done_blocked_evict = pick >= 100;
        pass_done_blocked_index = 3'(pick % 100);
      end
    end
  endtask

  task automatic drive_buffers();
    bit growing = (phase == PHASE_TRAFFIC);
    for (int k = 0; k < VICTIMS; k++) begin
      if (victim_live[k]) begin
        if ((victim_pass[k] == 0 || victim_pass[k] == 3) && victim_age[k] > 2 && chance(
                phase == PHASE_TRAFFIC ? 10 : 30
            )) begin
          sf_victim_free[k] = 1'b1;
        end
      end else if (growing && chance(profile.buffer_percent)) begin
        victim_live[k] = 1;
        victim_addr[k] = random_line();
        victim_pass[k] = chance(60) ? 1 : 0;
        victim_age[k]  = 0;
      end
      sf_victim_valid[k] = victim_live[k];
      sf_victim_line[k] = victim_live[k] ? LINE_ADDR_W'(victim_addr[k]) : LINE_ADDR_W'($urandom());
      sf_victim_pass_request[k] = victim_live[k] && victim_pass[k] == 1;
    end
    for (int k = 0; k < EVICTS; k++) begin
      if (evict_live[k]) begin
        if ((putback_pass[k] == 0 || putback_pass[k] == 3) && evict_age[k] > 2
            && chance(phase == PHASE_TRAFFIC ? 8 : 30))
          evict_free[k] = 1'b1;
      end else if (growing && chance(profile.buffer_percent)) begin
        evict_live[k] = 1;
        evict_addr[k] = random_line();
        evict_age[k]  = 0;
        putback_pass[k] = chance(40) ? 1 : 0;
      end
      evict_valid[k] = evict_live[k];
      evict_line[k]  = evict_live[k] ? LINE_ADDR_W'(evict_addr[k]) : LINE_ADDR_W'($urandom());
      putback_request[k] = evict_live[k] && putback_pass[k] == 1;
    end
  endtask

  task automatic drive_sequencer();
    int choices[$];
    int release_choice = -1;

    // Second passes
    for (int e = 0; e < DEPTH; e++) begin
      if (model.live[e] && model.phase[e] == MODEL_PASSED && !second_pending[e]
          && !second_flight[e] && (storm_active() || (second_used[e] < 2
          && phase inside {PHASE_TRAFFIC, PHASE_DRAIN} && chance(
              profile.second_percent
          )))) begin
        second_pending[e] = 1;
        second_used[e]++;
        second_kind_held[e] = chance(50) ? PASS_UNDO : PASS_PLACE;
      end
      second_pass_request[e] = second_pending[e];
      second_pass_kind[e] = second_pending[e] ? second_kind_held[e] :
          pass_kind_e'($urandom_range(4));
    end

    // Release
    choices.delete();
    for (int e = 0; e < DEPTH; e++) begin
      if (model.live[e] && model.phase[e] == MODEL_PASSED && !second_pending[e]
          && !second_flight[e] && age[e] > 2
          && (!model.ordered[e] || (model.observed[e] && !model.dbid_pending[e]))) begin
        choices.push_back(e);
      end
    end
    if (choices.size() > 0 && !storm_active() && chance(
            phase == PHASE_TRAFFIC ? profile.release_percent : 50
        )) begin
      release_choice = choices[$urandom_range(choices.size()-1)];
      release_valid  = 1'b1;
      release_entry  = ENTRY_W'(release_choice);
    end

    // DBIDRespOrd sent
    choices.delete();
    for (int e = 0; e < DEPTH; e++)
      if (model.live[e] && model.dbid_pending[e]) choices.push_back(e);
    if (choices.size() > 0 && chance(50)) begin
      dbid_ord_sent_valid = 1'b1;
      dbid_ord_sent_entry = ENTRY_W'(choices[$urandom_range(choices.size()-1)]);
    end

    // Ordered write made observable
    choices.delete();
    for (int e = 0; e < DEPTH; e++) begin
      if (model.live[e] && model.ordered[e] && model.phase[e] == MODEL_PASSED
          && !model.observed[e] && !model.dbid_pending[e] && model.stream_observed(
              e
          )) begin
        choices.push_back(e);
      end
    end
    if (choices.size() > 0 && chance(50)) begin
      observed_valid = 1'b1;
      observed_entry = ENTRY_W'(choices[$urandom_range(choices.size()-1)]);
    end
  endtask

  task automatic drive_alloc(bit force_one, longint fixed_line = -1);
    req_opcode_e opcodes[] = '{
        WRITE_NO_SNP_FULL,
        WRITE_NO_SNP_PTL,
        WRITE_UNIQUE_FULL,
        WRITE_UNIQUE_PTL,
        WRITE_BACK_FULL,
        WRITE_UNIQUE_ZERO,
        READ_SHARED,
        READ_NO_SNP,
        CLEAN_SHARED,
        MAKE_UNIQUE
    };
    req_info_t request;
    longint line_addr;
    if (model.live_count() >= DEPTH) return;
    if (!force_one && !(phase == PHASE_TRAFFIC && chance(profile.alloc_percent))) return;
    request = '0;
    request.opcode = opcodes[$urandom_range(opcodes.size()-1)];
    request.info = op_info(request.opcode);
    request.qos = QOS_W'($urandom());
    request.qos_class = qos_class(request.qos);
    request.src_id = NODE_ID_W'($urandom_range(3) + 1);
    request.txn_id = TXN_ID_W'($urandom());
    line_addr = (fixed_line >= 0) ? fixed_line : random_line();
    request.addr = {LINE_ADDR_W'(line_addr), LINE_OFFSET_W'($urandom())};
    request.order = (fixed_line < 0 && chance(profile.ordered_percent)) ? ORDER_REQUEST :
        ORDER_NONE;
    alloc_valid = 1'b1;
    alloc_req = '0;
    alloc_req.req = request;
    alloc_req.used_credit = chance(10);
  endtask

  // SAMPLE AND CHECK
  function automatic seen_pass_t sample_pass();
    seen_pass_t p;
    p.valid = pass_valid;
    p.kind = pass_req.kind;
    p.owner = int'(pass_req.owner);
    p.line = longint'(pass_req.line_addr);
    p.sf_set = int'(pass_req.sf_set);
    p.slc_set = int'(pass_req.slc_set);
    return p;
  endfunction

  function automatic void check_pick(seen_pass_t seen);
    string wanted;
    bit found;
    if (!expect_valid) return;
    if (seen.valid) begin
      check(seen.sf_set == model.sf_set_of(seen.line) && seen.slc_set == model.slc_set_of(seen.line
            ), "pass sets follow the line", pass_text(seen), $sformatf(
            "sf %0d slc %0d", model.sf_set_of(seen.line), model.slc_set_of(seen.line)), $sformatf(
            "sf %0d slc %0d", seen.sf_set, seen.slc_set));
    end
    if (expect_init) begin
      wanted = expect_init_pick ? $sformatf("PASS_INIT line 0x%0h", model.init_count) : "no pass";
      check(
          expect_init_pick ? (seen.valid && seen.kind == PASS_INIT
                                && seen.line == longint'(model.init_count))
                             : !seen.valid,
          "init sweep walks every set in order", "init sweep", wanted, pass_text(seen));
      return;
    end
    update_starving(seen);
    if (expect_set.size() > 0) begin
      found  = 0;
      wanted = "";
      foreach (expect_set[i]) begin
        wanted = {wanted, $sformatf(" %s/%0d", expect_set[i].kind.name(), expect_set[i].owner)};
        if (seen.valid && seen.kind == expect_set[i].kind && seen.owner == expect_set[i].owner)
          found = 1;
      end
      check(found, "pick is one of the eligible passes", "registered candidates", {"one of", wanted
            }, pass_text(seen));
    end else if (expect_direct) begin
      direct_checks++;
      check(seen.valid && seen.kind == PASS_REQUEST && seen.owner == expect_direct_entry,
            "unhazarded new entry loads the pick register directly", $sformatf(
            "allocation of entry %0d with nothing else eligible", expect_direct_entry), $sformatf(
            "PASS_REQUEST owner %0d", expect_direct_entry), pass_text(seen));
    end else begin
      check(!seen.valid, "no pass without an eligible candidate", "nothing eligible", "no pass",
            pass_text(seen));
    end

    // Grants name the pass that follows
    check(last_second_grant == (seen.valid && seen.kind inside {PASS_UNDO, PASS_PLACE}),
          "second-pass grant matches the pick", $sformatf("grant %0b", last_second_grant),
          "grant exactly when an undo or place pass is picked", pass_text(seen));
    if (last_second_grant && seen.valid) begin
      check(seen.owner == last_second_entry && seen.kind == last_second_kind,
            "second pass is the one granted", $sformatf("grant entry %0d", last_second_entry),
            $sformatf("%s owner %0d", last_second_kind.name(), last_second_entry), pass_text(seen));
    end
    check(last_victim_grant == (seen.valid && seen.kind == PASS_SF_VICTIM),
          "victim-pass grant matches the pick", $sformatf("grant %0b", last_victim_grant),
          "grant exactly when a victim pass is picked", pass_text(seen));
    if (last_victim_grant && seen.valid) begin
      check(
          seen.owner == DBUF_SF_VICTIM_BASE + last_victim_index
            && seen.line == victim_addr[last_victim_index],
          "victim pass is the one granted", $sformatf("grant index %0d", last_victim_index),
          $sformatf(
          "owner %0d line 0x%0h",
          DBUF_SF_VICTIM_BASE + last_victim_index,
          victim_addr[last_victim_index]
          ), pass_text(seen));
    end
    check(last_putback_grant == (seen.valid && seen.kind == PASS_PUTBACK),
          "put-back grant matches the pick", $sformatf("grant %0b", last_putback_grant),
          "grant exactly when a put-back pass is picked", pass_text(seen));
    if (last_putback_grant && seen.valid) begin
      check(
          seen.owner == DBUF_EVICT_BASE + last_putback_index
            && seen.line == evict_addr[last_putback_index],
          "put-back pass is the one granted", $sformatf("grant index %0d", last_putback_index),
          $sformatf(
          "owner %0d line 0x%0h", DBUF_EVICT_BASE + last_putback_index,
          evict_addr[last_putback_index]
          ), pass_text(seen));
    end
    if (seen.valid && seen.kind inside {PASS_REQUEST, PASS_UNDO, PASS_PLACE}) begin
      check(seen.owner < DEPTH && model.live[seen.owner] && seen.line == model.line[seen.owner],
            "entry pass carries the entry line", pass_text(seen), $sformatf(
            "line 0x%0h", model.line[seen.owner]), $sformatf("line 0x%0h", seen.line));
    end
    if (seen.valid && seen.kind == PASS_REQUEST) begin
      check(!model.older_on_line(seen.owner), "same-line passes in acceptance order", pass_text(seen
            ), "no older live entry on the line", "an older entry still live");
      check(model.stream_passed(seen.owner), "ordered write waits for its stream predecessor",
            pass_text(seen), "older stream writes passed", "an older stream write not passed");
    end
  endfunction

  // A requester is passed over while eligible only until the round robin comes round to it.
  // Hazards can hide it at its turn, so the limit allows several rounds.
  function automatic void update_starving(seen_pass_t seen);
    bit eligible[DBUF_LINES_MAX];
    foreach (eligible[i]) eligible[i] = 0;
    foreach (expect_set[i]) eligible[expect_set[i].owner] = 1;
    foreach (starving[i]) begin
      if (!requesting[i] || (seen.valid && seen.owner == i)) starving[i] = 0;
      else if (eligible[i]) starving[i]++;
      if (starving[i] > STARVE_LIMIT) begin
        check(0, "round robin serves every requester", $sformatf("owner %0d", i), $sformatf(
              "a pick within %0d eligible cycles", STARVE_LIMIT), $sformatf(
              "passed over for %0d", starving[i]));
        starving[i] = 0;
      end
    end
  endfunction

  function automatic bit storm_active();
    return phase == PHASE_STORM && cycle - phase_start < STORM_CYCLES;
  endfunction

  // Expectations for the pick made in this cycle, seen in the next
  function automatic void plan_pick(seen_pass_t now);
    seen_pass_t ahead[3];
    ahead[0] = now;
    ahead[1] = history[0];
    ahead[2] = history[1];
    expect_valid = 1;
    expect_set.delete();
    foreach (requesting[i]) requesting[i] = 0;
    expect_direct = 0;
    last_held_back = 0;
    expect_init = model.init_count < model.init_passes;
    if (expect_init) begin
      expect_init_pick = !model.hazard(longint'(model.init_count), ahead);
      return;
    end
    for (int e = 0; e < DEPTH; e++) begin
      if (model.first_pass_ready(e)) begin
        requesting[e] = 1;
        if (model.hazard(model.line[e], ahead)) last_held_back = 1;
        else expect_set.push_back(candidate_t'{PASS_REQUEST, e});
      end
      if (second_pass_request[e]) begin
        requesting[e] = 1;
        if (model.hazard(model.line[e], ahead)) last_held_back = 1;
        else expect_set.push_back(candidate_t'{second_pass_kind[e], e});
      end
    end
    for (int k = 0; k < VICTIMS; k++) begin
      if (sf_victim_pass_request[k]) begin
        requesting[DBUF_SF_VICTIM_BASE+k] = 1;
        if (model.hazard(victim_addr[k], ahead)) last_held_back = 1;
        else expect_set.push_back(candidate_t'{PASS_SF_VICTIM, DBUF_SF_VICTIM_BASE + k});
      end
    end
    for (int k = 0; k < EVICTS; k++) begin
      if (putback_request[k]) begin
        requesting[DBUF_EVICT_BASE+k] = 1;
        if (model.hazard(evict_addr[k], ahead)) last_held_back = 1;
        else expect_set.push_back(candidate_t'{PASS_PUTBACK, DBUF_EVICT_BASE + k});
      end
    end
    if (alloc_valid && new_entry_unblocked()) begin
      if (model.hazard(longint'(alloc_req.req.addr[ADDR_W-1:LINE_OFFSET_W]), ahead))
        last_held_back = 1;
      else begin
        expect_direct = 1;
        expect_direct_entry = int'(alloc_entry);
      end
    end
  endfunction

  function automatic bit new_ordered();
    return alloc_req.req.order == ORDER_REQUEST && alloc_req.req.info.flow inside {
        FLOW_IMMEDIATE, FLOW_WRITE_ZERO, FLOW_COPY_BACK};
  endfunction

  // A new entry may go straight to the pick register only with nothing older on its line,
  // no buffer entry on its line and every live write of its stream already passed.
  function automatic bit new_entry_unblocked();
    longint line_addr = longint'(alloc_req.req.addr[ADDR_W-1:LINE_OFFSET_W]);
    for (int e = 0; e < DEPTH; e++) begin
      if (model.live[e] && model.line[e] == line_addr) return 0;
      if (new_ordered() && model.live[e] && model.ordered[e]
          && model.src[e] == int'(alloc_req.req.src_id) && model.phase[e] != MODEL_PASSED)
        return 0;
    end
    for (int k = 0; k < VICTIMS; k++) if (victim_live[k] && victim_addr[k] == line_addr) return 0;
    for (int k = 0; k < EVICTS; k++) if (evict_live[k] && evict_addr[k] == line_addr) return 0;
    return 1;
  endfunction

  function automatic void check_outputs();
    for (int e = 0; e < TRACKER_MAX; e++) begin
      bit live = (e < DEPTH) ? model.live[e] : 0;
      check(entry_valid[e] == live, "entry valid follows allocation and release", $sformatf(
            "entry %0d", e), $sformatf("%0b", live), $sformatf("%0b", entry_valid[e]));
      if (!live) continue;
      check(
          entry_info[e].addr[ADDR_W-1:LINE_OFFSET_W] == LINE_ADDR_W'(model.line[e])
            && int'(entry_class[e]) == model.qos_class[e],
          "entry keeps its request", $sformatf("entry %0d", e), $sformatf(
          "line 0x%0h class %0d", model.line[e], model.qos_class[e]), $sformatf(
          "line 0x%0h class %0d", entry_info[e].addr[ADDR_W-1:LINE_OFFSET_W], entry_class[e]));
      check(dbid_ord_request[e] == model.dbid_pending[e],
            "DBIDRespOrd requested from allocation until sent", $sformatf(
            "entry %0d ordered %0b", e, model.ordered[e]), $sformatf("%0b", model.dbid_pending[e]),
            $sformatf("%0b", dbid_ord_request[e]));
      check(stream_pred_observed[e] == model.stream_observed(e),
            "observable only after the stream predecessor", $sformatf(
            "entry %0d ordered %0b src %0d", e, model.ordered[e], model.src[e]), $sformatf(
            "%0b", model.stream_observed(e)), $sformatf("%0b", stream_pred_observed[e]));
    end
    check(
        released_valid == last_release
          && (!last_release || int'(released_class) == last_release_class),
        "release reported to rxreq a cycle later", $sformatf("release %0b", last_release),
        $sformatf("valid %0b class %0d", last_release, last_release_class), $sformatf(
        "valid %0b class %0d", released_valid, released_class));
    if (mask_expected) begin
      check(
          sf_held_ways == expect_sf_mask[SF_WAYS-1:0]
            && slc_held_ways == expect_slc_mask[SLC_WAYS-1:0],
          "held-way masks at P2", pass_text(history[1]), $sformatf(
          "sf %b slc %b", expect_sf_mask[SF_WAYS-1:0], expect_slc_mask[SLC_WAYS-1:0]), $sformatf(
          "sf %b slc %b", sf_held_ways, slc_held_ways));
    end
    check(init_done == (init_last_cycle >= 0 && cycle >= init_last_cycle + 4),
          "init done after the last init pass leaves P3", "init sweep", $sformatf(
          "%0b", init_last_cycle >= 0 && cycle >= init_last_cycle + 4), $sformatf("%0b", init_done
          ));
    check(
        longint'(pass_count) == counted_passes && longint'(idle_count) == counted_idle
          && longint'(hazard_stall_count) == counted_stalls,
        "event counters", "pick history", $sformatf(
        "%0d %0d %0d", counted_passes, counted_idle, counted_stalls), $sformatf(
        "%0d %0d %0d", pass_count, idle_count, hazard_stall_count));
  endfunction

  // MODEL UPDATE
  function automatic void apply_events();
    bit victim_block[SF_VICTIM_MAX];
    bit evict_block[EVICT_MAX];
    longint line_addr;
    int e;

    // Pass outcome
    if (pass_done_valid) begin
      e = history[2].owner;
      case (history[2].kind)
        PASS_REQUEST: begin
          if (!pass_done_replay) begin
            model.phase[e] = MODEL_PASSED;
            model.record_held(e, pass_done_sf_held_valid, int'(pass_done_sf_set),
                              int'(pass_done_sf_way), pass_done_slc_held_valid,
                              int'(pass_done_slc_set), int'(pass_done_slc_way));
          end else begin
            model.phase[e] = MODEL_WAITING;
            if (pass_done_blocked && !pass_done_blocked_evict
                && sf_victim_valid[pass_done_blocked_index]
                && !sf_victim_free[pass_done_blocked_index])
              model.wait_victim[e][pass_done_blocked_index] = 1;
            if (pass_done_blocked && pass_done_blocked_evict
                && evict_valid[pass_done_blocked_index] && !evict_free[pass_done_blocked_index])
              model.wait_evict[e][pass_done_blocked_index] = 1;
          end
        end
        PASS_UNDO, PASS_PLACE: begin
          second_flight[e] = 0;
          if (pass_done_replay) second_pending[e] = 1;
          else
            model.record_held(e, pass_done_sf_held_valid, int'(pass_done_sf_set),
                              int'(pass_done_sf_way), pass_done_slc_held_valid,
                              int'(pass_done_slc_set), int'(pass_done_slc_way));
        end
        PASS_PUTBACK: begin
          putback_pass[e-DBUF_EVICT_BASE] = pass_done_replay ? 1 : 3;
          if (!pass_done_replay && pass_done_slc_held_valid)
            model.record_buffer_held(SF_VICTIM_MAX + e - DBUF_EVICT_BASE, int'(pass_done_slc_set),
                                     int'(pass_done_slc_way));
        end
        PASS_SF_VICTIM: begin
          victim_pass[e-DBUF_SF_VICTIM_BASE] = pass_done_replay ? 1 : 3;
          if (!pass_done_replay && pass_done_slc_held_valid)
            model.record_buffer_held(e - DBUF_SF_VICTIM_BASE, int'(pass_done_slc_set),
                                     int'(pass_done_slc_way));
        end
        default: ;
      endcase
    end

    // Buffer entries leaving
    for (int k = 0; k < VICTIMS; k++) begin
      if (sf_victim_free[k]) begin
        victim_live[k] = 0;
        model.buffer_held[k] = 0;
        for (int x = 0; x < DEPTH; x++) model.wait_victim[x][k] = 0;
      end
      if (victim_live[k]) victim_age[k]++;
    end
    for (int k = 0; k < EVICTS; k++) begin
      if (evict_free[k]) begin
        evict_live[k] = 0;
        model.buffer_held[SF_VICTIM_MAX+k] = 0;
        for (int x = 0; x < DEPTH; x++) model.wait_evict[x][k] = 0;
      end
      if (evict_live[k]) evict_age[k]++;
    end

    // Grants
    if (second_pass_grant_valid) begin
      second_pending[second_pass_grant_entry] = 0;
      second_flight[second_pass_grant_entry]  = 1;
    end
    if (sf_victim_pass_grant_valid) victim_pass[sf_victim_pass_grant_index] = 2;
    if (putback_grant_valid) putback_pass[putback_grant_index] = 2;
    last_putback_grant = putback_grant_valid;
    last_putback_index = int'(putback_grant_index);
    last_second_grant = second_pass_grant_valid;
    last_second_entry = int'(second_pass_grant_entry);
    last_second_kind  = second_pass_kind[second_pass_grant_entry];
    last_victim_grant = sf_victim_pass_grant_valid;
    last_victim_index = int'(sf_victim_pass_grant_index);

    // Sequencer events
    if (dbid_ord_sent_valid) model.dbid_pending[dbid_ord_sent_entry] = 0;
    if (observed_valid) model.observed[observed_entry] = 1;
    last_release = release_valid;
    if (release_valid) begin
      last_release_class = model.qos_class[release_entry];
      model.clear_entry(int'(release_entry));
      second_used[release_entry] = 0;
    end

    // Allocation
    model.end_fresh();
    if (alloc_valid) begin
      line_addr = longint'(alloc_req.req.addr[ADDR_W-1:LINE_OFFSET_W]);
      foreach (victim_block[k]) victim_block[k] = 0;
      foreach (evict_block[k]) evict_block[k] = 0;
      for (int k = 0; k < VICTIMS; k++)
      victim_block[k] = sf_victim_valid[k] && !sf_victim_free[k] && victim_addr[k] == line_addr;
      for (int k = 0; k < EVICTS; k++)
      evict_block[k] = evict_valid[k] && !evict_free[k] && evict_addr[k] == line_addr;
      model.allocate(int'(alloc_entry), line_addr, int'(alloc_req.req.src_id),
                     int'(alloc_req.req.qos_class), new_ordered(), victim_block, evict_block);
      age[alloc_entry] = 0;
    end
    for (int x = 0; x < DEPTH; x++) if (model.live[x]) age[x]++;
  endfunction

  function automatic void reset_state();
    model.reset();
    foreach (victim_live[k]) begin
      victim_live[k] = 0;
      victim_pass[k] = 0;
    end
    foreach (evict_live[k]) begin
      evict_live[k] = 0;
      putback_pass[k] = 0;
    end
    foreach (second_pending[e]) begin
      second_pending[e] = 0;
      second_flight[e] = 0;
      second_used[e] = 0;
    end
    foreach (history[s]) history[s].valid = 0;
    foreach (starving[i]) starving[i] = 0;
    expect_valid = 0;
    last_second_grant = 0;
    last_victim_grant = 0;
    last_putback_grant = 0;
    last_release = 0;
    last_init_done = 0;
    last_held_back = 0;
    mask_expected = 0;
    init_last_cycle = -1;
    model_passes = 0;
    counted_passes = 0;
    counted_idle = 0;
    counted_stalls = 0;
    model_idle = 0;
    model_stalls = 0;
  endfunction

  // MAIN LOOP
  initial begin
    automatic bit first_after_reset;
    done   = 0;
    errors = 0;
    checks = 0;
    void'($urandom(seed * 16 + ENV_ID));
    model =
        new(DEPTH, CFG.sf_sets, CFG.slc_sets, CFG.sf_banks, CFG.slc_tag_banks, SF_WAYS, SLC_WAYS);
    profile = new();
    if (!profile.randomize()) $fatal(1, "profile randomization failed");
    reset_state();
    drive_idle();
    rst_n = 1'b0;
    reset_left = RESET_CYCLES;
    reset_at = TRAFFIC_CYCLES / 3 + int'($urandom_range(TRAFFIC_CYCLES / 3));
    phase = PHASE_TRAFFIC;
    phase_start = 0;
    direct_checks = 0;
    unloaded_sent = 0;
    cycle = 0;
    first_after_reset = 0;

    while (phase != PHASE_DONE) begin
      @(negedge clk);
      cycle++;
      drive_idle();

      // Reset in mid-traffic
      if (cycle == reset_at) begin
        rst_n = 1'b0;
        reset_left = RESET_CYCLES;
      end
      if (reset_left > 0) begin
        reset_left--;
        reset_state();
        if (reset_left == 0) begin
          rst_n = 1'b1;
          first_after_reset = 1;
        end
      end
      if (rst_n) run_cycle(first_after_reset);
      first_after_reset = 0;
    end

    $display("env%0d depth %0d: %0d checks, %0d direct loads, %0d passes, %0d idle, %0d stalls",
             ENV_ID, DEPTH, checks, direct_checks, model_passes, model_idle, model_stalls);
    done = 1;
  end

  function automatic bit pipeline_empty();
    return !history[0].valid && !history[1].valid && !history[2].valid && !pass_valid;
  endfunction

  // One cycle of traffic and checks, from the falling edge
  task automatic run_cycle(bit first_after_reset);
    seen_pass_t now;

    // Phase changes
    if (phase == PHASE_TRAFFIC && cycle - phase_start >= PROFILE_CYCLES) begin
      if (!profile.randomize()) $fatal(1, "profile randomization failed");
      phase_start = cycle;
    end
    if (phase == PHASE_TRAFFIC && cycle >= TRAFFIC_CYCLES && cycle > reset_at + 200) begin
      phase = PHASE_DRAIN;
      phase_start = cycle;
    end
    if (phase == PHASE_DRAIN) begin
      automatic bit buffers_empty = 1;
      foreach (victim_live[k]) if (victim_live[k]) buffers_empty = 0;
      foreach (evict_live[k]) if (evict_live[k]) buffers_empty = 0;
      if (model.live_count() == 0 && buffers_empty) begin
        phase = PHASE_STORM;
        phase_start = cycle;
        storm_allocs = 0;
      end else if (cycle - phase_start > DRAIN_LIMIT) begin
        automatic string left = $sformatf("%0d entries live,", model.live_count());
        foreach (victim_live[k])
        if (victim_live[k]) left = {left, $sformatf(" victim %0d pass %0d", k, victim_pass[k])};
        foreach (evict_live[k]) if (evict_live[k]) left = {left, $sformatf(" eviction %0d", k)};
        check(0, "every entry passes and is released", "drain with no new requests",
              "tracker and buffers empty", left);
        phase = PHASE_DONE;
      end
    end

    if (phase == PHASE_STORM && !storm_active()) begin
      if (model.live_count() == 0) begin
        phase = PHASE_UNLOADED;
        phase_start = cycle;
      end else if (cycle - phase_start > STORM_CYCLES + DRAIN_LIMIT) begin
        check(0, "every entry is released after the second-pass storm", "storm", "tracker empty",
              $sformatf("%0d entries live", model.live_count()));
        phase = PHASE_DONE;
      end
    end

    // Inputs of this cycle
    drive_pass_done();
    if (first_after_reset) begin
      drive_alloc(1);
    end else begin
      drive_buffers();
      drive_sequencer();
      if (phase == PHASE_TRAFFIC) drive_alloc(0);
      // Every entry on its own sets, so that the storm is limited by arbitration alone
      if (storm_active() && storm_allocs < DEPTH) begin
        drive_alloc(1, longint'(storm_allocs) + 64'h4000_0000);
        storm_allocs++;
      end
      if (phase == PHASE_UNLOADED && model.live_count() == 0 && pipeline_empty()
          && cycle - phase_start > 8) begin
        drive_alloc(1);
        unloaded_sent++;
        phase_start = cycle;
        if (unloaded_sent > UNLOADED_REQUESTS) begin
          drive_idle();
          phase = PHASE_DONE;
        end
      end
    end

    #1;

    // Sampled outputs of this cycle
    now = sample_pass();
    if (!first_after_reset) check_pick(now);
    counted_passes = model_passes;
    counted_idle = model_idle;
    counted_stalls = model_stalls;
    if (last_init_done && !first_after_reset) begin
      if (now.valid) model_passes++;
      else begin
        model_idle++;
        if (last_held_back) model_stalls++;
      end
    end
    if (now.valid && now.kind == PASS_REQUEST) model.phase[now.owner] = MODEL_IN_PASS;
    if (now.valid && now.kind == PASS_INIT) begin
      model.init_count++;
      if (model.init_count == model.init_passes) init_last_cycle = cycle;
    end
    if (alloc_valid) begin
      check(int'(alloc_entry) < DEPTH && !model.live[alloc_entry],
            "DBID never reused before release", "allocation", $sformatf(
            "a free entry below %0d", DEPTH), $sformatf("entry %0d", alloc_entry));
    end
    check_outputs();
    plan_pick(now);
    last_init_done  = init_done;

    // Held masks for the pass now in P1, due next cycle
    mask_expected   = 1;
    expect_sf_mask  = history[0].valid ? model.sf_mask(history[0].sf_set) : '0;
    expect_slc_mask = history[0].valid ? model.slc_mask(history[0].slc_set) : '0;

    apply_events();
    history[2] = history[1];
    history[1] = history[0];
    history[0] = now;
  endtask

endmodule
