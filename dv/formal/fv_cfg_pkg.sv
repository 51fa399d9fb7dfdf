// Small configuration shared by the formal harnesses.
package fv_cfg_pkg;

  import jun_pkg::*;

  // Eight tracker entries, two RNs, SF and SLC of 4 sets in 2 banks, and an init sweep of one
  // pass, so that a harness reaches traffic within a few cycles of reset
  localparam jun_cfg_t FV_CFG = '{
      rn_count: 2,
      tracker_depth: 8,
      sf_sets: 4,
      sf_ways: 2,
      sf_banks: 2,
      sf_victim_depth: 1,
      slc_sets: 4,
      slc_ways: 2,
      slc_tag_banks: 2,
      slc_data_banks: 1,
      evict_depth: 1,
      sn_slots: 4,
      link_depth: 2,
      excl_entries: 2,
      error_records: 2,
      hn_node_id: 32,
      sn_node_id: 48,
      init_sets: 1
  };

  function automatic jun_cfg_t fv_cfg_excl(input int unsigned entries);
    jun_cfg_t cfg;
    cfg = FV_CFG;
    cfg.excl_entries = entries;
    return cfg;
  endfunction

  function automatic jun_cfg_t fv_cfg_sn(input int unsigned slots, input int unsigned evictions);
    jun_cfg_t cfg;
    cfg = FV_CFG;
    cfg.sn_slots = slots;
    cfg.evict_depth = evictions;
    return cfg;
  endfunction

  function automatic jun_cfg_t fv_cfg_pick(input int unsigned entries, input int unsigned victims,
                                          input int unsigned evictions);
    jun_cfg_t cfg;
    cfg = FV_CFG;
    cfg.tracker_depth = entries;
    cfg.sf_victim_depth = victims;
    cfg.evict_depth = evictions;
    return cfg;
  endfunction

  function automatic jun_cfg_t fv_cfg_buffers(input int unsigned victims,
                                             input int unsigned evictions);
    jun_cfg_t cfg;
    cfg = FV_CFG;
    cfg.sf_victim_depth = victims;
    cfg.evict_depth = evictions;
    return cfg;
  endfunction

  function automatic jun_cfg_t fv_cfg_slc_banks(input int unsigned banks);
    jun_cfg_t cfg;
    cfg = FV_CFG;
    cfg.slc_data_banks = banks;
    return cfg;
  endfunction

endpackage
