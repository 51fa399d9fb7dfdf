// Reference model and traffic classes of the tracker testbench.
package tb_pocq_pkg;

  import jun_pkg::*;

  localparam int MAX_ENTRIES = TRACKER_MAX;

  typedef enum int {
    MODEL_WAITING,
    MODEL_IN_PASS,
    MODEL_PASSED
  } model_phase_e;

  // One pass as seen in the pick register
  typedef struct {
    bit         valid;
    pass_kind_e kind;
    int         owner;
    longint     line;
    int         sf_set;
    int         slc_set;
  } seen_pass_t;

  // One candidate the pick stage may choose
  typedef struct {
    pass_kind_e kind;
    int         owner;
  } candidate_t;

  // TRAFFIC PROFILE
  // Drawn once a phase, so randomize() stays rare.
  class traffic_profile;
    rand int unsigned alloc_percent;
    rand int unsigned release_percent;
    rand int unsigned replay_percent;
    rand int unsigned block_percent;
    rand int unsigned second_percent;
    rand int unsigned ordered_percent;
    rand int unsigned buffer_percent;
    rand int unsigned held_percent;
    rand int unsigned line_groups;

    constraint c_rates {
      alloc_percent inside {[10 : 95]};
      release_percent inside {[5 : 60]};
      replay_percent inside {[0 : 40]};
      block_percent inside {[0 : 80]};
      second_percent inside {[0 : 30]};
      ordered_percent inside {[0 : 70]};
      buffer_percent inside {[0 : 20]};
      held_percent inside {[30 : 100]};
      line_groups inside {[1 : 6]};
    }

    function string show();
      return $sformatf(
          "alloc %0d%% release %0d%% replay %0d%% block %0d%% second %0d%% ordered %0d%%",
          alloc_percent,
          release_percent,
          replay_percent,
          block_percent,
          second_percent,
          ordered_percent
      );
    endfunction
  endclass

  // REFERENCE MODEL
  // Written from the tracker rules: acceptance order per line, buffer blocking, ordered-write
  // streams, held-way records, and which passes the pick stage may choose in a cycle.
  class pocq_model;
    int           depth;
    int           sf_sets;
    int           slc_sets;
    int           sf_banks;
    int           tag_banks;
    int           sf_ways;
    int           slc_ways;
    int           init_passes;

    bit           live        [MAX_ENTRIES];
    longint       line        [MAX_ENTRIES];
    int           src         [MAX_ENTRIES];
    int           qos_class   [MAX_ENTRIES];
    bit           ordered     [MAX_ENTRIES];
    model_phase_e phase       [MAX_ENTRIES];
    bit           fresh       [MAX_ENTRIES];
    longint       accepted    [MAX_ENTRIES];
    bit           observed    [MAX_ENTRIES];
    bit           dbid_pending[MAX_ENTRIES];
    bit           wait_victim [MAX_ENTRIES] [SF_VICTIM_MAX];
    bit           wait_evict  [MAX_ENTRIES] [    EVICT_MAX];
    bit           sf_held     [MAX_ENTRIES];
    int           sf_held_set [MAX_ENTRIES];
    int           sf_held_way [MAX_ENTRIES];
    bit           slc_held    [MAX_ENTRIES];
    // Victim-buffer entries, then eviction-queue entries
    bit           buffer_held    [SF_VICTIM_MAX + EVICT_MAX];
    int           buffer_held_set[SF_VICTIM_MAX + EVICT_MAX];
    int           buffer_held_way[SF_VICTIM_MAX + EVICT_MAX];
    int           slc_held_set[MAX_ENTRIES];
    int           slc_held_way[MAX_ENTRIES];
    longint       next_accept;
    int           init_count;

    function new(int depth, int sf_sets, int slc_sets, int sf_banks, int tag_banks, int sf_ways,
                 int slc_ways);
      this.depth = depth;
      this.sf_sets = sf_sets;
      this.slc_sets = slc_sets;
      this.sf_banks = sf_banks;
      this.tag_banks = tag_banks;
      this.sf_ways = sf_ways;
      this.slc_ways = slc_ways;
      this.init_passes = (sf_sets > slc_sets) ? sf_sets : slc_sets;
      reset();
    endfunction

    function void reset();
      for (int e = 0; e < MAX_ENTRIES; e++) clear_entry(e);
      foreach (buffer_held[k]) buffer_held[k] = 0;
      next_accept = 0;
      init_count  = 0;
    endfunction

    function void clear_entry(int e);
      live[e] = 0;
      phase[e] = MODEL_WAITING;
      fresh[e] = 0;
      observed[e] = 0;
      dbid_pending[e] = 0;
      ordered[e] = 0;
      sf_held[e] = 0;
      slc_held[e] = 0;
      foreach (wait_victim[e][k]) wait_victim[e][k] = 0;
      foreach (wait_evict[e][k]) wait_evict[e][k] = 0;
    endfunction

    function int sf_set_of(longint line_addr);
      return int'(line_addr % longint'(sf_sets));
    endfunction

    function int slc_set_of(longint line_addr);
      return int'(line_addr % longint'(slc_sets));
    endfunction

    function int live_count();
      int count = 0;
      for (int e = 0; e < depth; e++) count += live[e];
      return count;
    endfunction

    function bit blocked(int e);
      foreach (wait_victim[e][k]) if (wait_victim[e][k]) return 1;
      foreach (wait_evict[e][k]) if (wait_evict[e][k]) return 1;
      return 0;
    endfunction

    // An older live entry on the same line keeps this one from its pass
    function bit older_on_line(int e);
      for (int o = 0; o < depth; o++) begin
        if (o != e && live[o] && line[o] == line[e] && accepted[o] < accepted[e]) return 1;
      end
      return 0;
    endfunction

    // Every older live write of the same ordered stream has passed
    function bit stream_passed(int e);
      if (!ordered[e]) return 1;
      for (int o = 0; o < depth; o++) begin
        if (o != e && live[o] && ordered[o] && src[o] == src[e] && accepted[o] < accepted[e]
            && phase[o] != MODEL_PASSED)
          return 0;
      end
      return 1;
    endfunction

    function bit stream_observed(int e);
      if (!ordered[e]) return 1;
      for (int o = 0; o < depth; o++) begin
        if (o != e && live[o] && ordered[o] && src[o] == src[e] && accepted[o] < accepted[e]
            && !observed[o])
          return 0;
      end
      return 1;
    endfunction

    // A new entry joins the ready vector one cycle after allocation
    function bit first_pass_ready(int e);
      return live[e] && !fresh[e] && phase[e] == MODEL_WAITING && !older_on_line(e)
          && !blocked(e) && stream_passed(e);
    endfunction

    function void end_fresh();
      foreach (fresh[e]) fresh[e] = 0;
    endfunction

    // Pick hazard against the passes ahead: ahead[0] is P0, ahead[1] P1 and ahead[2] P2 in
    // the pick cycle. Sets must differ from all three, banks from P2.
    function bit hazard(longint line_addr, seen_pass_t ahead[3]);
      int sf = sf_set_of(line_addr);
      int slc = slc_set_of(line_addr);
      for (int s = 0; s < 3; s++) begin
        if (!ahead[s].valid) continue;
        if (ahead[s].sf_set == sf || ahead[s].slc_set == slc) return 1;
      end
      if (ahead[2].valid && ((ahead[2].sf_set % sf_banks) == (sf % sf_banks)
                             || (ahead[2].slc_set % tag_banks) == (slc % tag_banks)))
        return 1;
      return 0;
    endfunction

    function void allocate(int e, longint line_addr, int src_id, int qos_class, bit is_ordered,
                           bit victim_block[SF_VICTIM_MAX], bit evict_block[EVICT_MAX]);
      clear_entry(e);
      live[e] = 1;
      fresh[e] = 1;
      line[e] = line_addr;
      src[e] = src_id;
      this.qos_class[e] = qos_class;
      ordered[e] = is_ordered;
      dbid_pending[e] = is_ordered;
      accepted[e] = next_accept++;
      foreach (victim_block[k]) wait_victim[e][k] = victim_block[k];
      foreach (evict_block[k]) wait_evict[e][k] = evict_block[k];
    endfunction

    function void record_held(int e, bit sf_valid, int sf_set, int sf_way, bit slc_valid,
                              int slc_set, int slc_way);
      if (sf_valid) begin
        sf_held[e] = 1;
        sf_held_set[e] = sf_set;
        sf_held_way[e] = sf_way;
      end
      if (slc_valid) begin
        slc_held[e] = 1;
        slc_held_set[e] = slc_set;
        slc_held_way[e] = slc_way;
      end
    endfunction

    function logic [(1 << SF_WAY_W)-1:0] sf_mask(int set);
      logic [(1 << SF_WAY_W)-1:0] mask = '0;
      for (int e = 0; e < depth; e++)
      if (live[e] && sf_held[e] && sf_held_set[e] == set) mask[sf_held_way[e]] = 1;
      return mask;
    endfunction

    // A buffer line that went into the SLC holds its way until the entry leaves
    function void record_buffer_held(int k, int slc_set, int slc_way);
      buffer_held[k] = 1;
      buffer_held_set[k] = slc_set;
      buffer_held_way[k] = slc_way;
    endfunction

    function logic [(1 << SLC_WAY_W)-1:0] slc_mask(int set);
      logic [(1 << SLC_WAY_W)-1:0] mask = '0;
      for (int e = 0; e < depth; e++)
      if (live[e] && slc_held[e] && slc_held_set[e] == set) mask[slc_held_way[e]] = 1;
      foreach (buffer_held[k])
      if (buffer_held[k] && buffer_held_set[k] == set) mask[buffer_held_way[k]] = 1;
      return mask;
    endfunction
  endclass

endpackage
