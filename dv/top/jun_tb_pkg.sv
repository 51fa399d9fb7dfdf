// Testbench classes of the home node slice: reference model, node models and scoreboard.
package jun_tb_pkg;
  import jun_pkg::*;

  int unsigned bound_check_errors;  // raised by checkers bound into the design

  // SLC request port waits, from the checker bound into jun_wflow_down
  int unsigned slc_waits;
  int unsigned slc_waits_full_bank;  // grants after the requester's bank showed no room
  int unsigned slc_wait_longest;  // cycles
  int unsigned slc_wait_most_passes;  // grants into the bank ahead of one requester

  `include "jun_tb_types.svh"
  `include "jun_ref_model.svh"
  `include "jun_tb_backdoor.svh"
  `include "jun_tb_pass_log.svh"
  `include "jun_coverage.svh"
  `include "jun_tb_agents.svh"
  `include "jun_scoreboard.svh"
  typedef class jun_reach_tests;
  typedef class jun_register_tests;
  typedef class jun_check_tests;
  typedef class jun_trace_tests;
  typedef class jun_cover_tests;
  typedef class jun_fault_tests;
  typedef class jun_tag_tests;
  `include "jun_tb_tests.svh"
  `include "jun_tb_tests_reach.svh"
  `include "jun_tb_tests_coherence.svh"
  `include "jun_tb_tests_mutants.svh"
  `include "jun_tb_tests_checks.svh"
  `include "jun_tb_tests_pressure.svh"
  `include "jun_tb_tests_trace.svh"
  `include "jun_tb_tests_cover.svh"
  `include "jun_tb_tests_faults.svh"
  `include "jun_tb_tests_tags.svh"
endpackage
