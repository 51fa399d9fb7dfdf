SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
MAKEFLAGS += --no-builtin-rules --no-print-directory

BUILD ?= build
JOBS ?= $(shell nproc)
SEEDS ?= 1 2 3
TEST_TIMEOUT ?= 600
export TEST_TIMEOUT
MODEL_TIMEOUT ?= 300
REQUIRED_TOOLS = verilator verilator_coverage slang sby yosys yosys-abc bitwuzla timeout cc awk sed python3
VERILATOR_VERSION = 5.052

include syn/asap7.mk
include tools/tools.mk

# SHIPPED BUILD
# Arrays over 4,096 bits are tiled from the ASAP7 macros. Lint reads the macro
# simulation models, elaboration keeps the macros as black boxes and synthesis
# takes them from their Liberty views.
RTL_DEFINES ?= JUN_RAM_MACROS
MACRO_MODEL_LIST ?= rtl/common/sim/macro_models.f
list_words = $(shell sed -e 's://.*::' -e 's:#.*::' $(1) 2>/dev/null)
MACRO_MODELS = $(call list_words,$(MACRO_MODEL_LIST))
ELAB_TRUSTED = $(MACRO_MODELS)
ELAB_BLACKBOXES ?= $(filter fakeram% fakeregfile%,$(basename $(notdir $(MACRO_MODELS))))

# LINT SETS
# Each set is checked from its file list rtl/<set>.f. A set's top is <set> or
# jun_<set> when the list holds that module, or else every module file of the
# list. LINT_TOPS_<set> overrides either choice.
LINT_SETS ?= common rxreq tx pocq dbuf slc_data regs ras pass wflow snp sn sf slc_tag $(if $(wildcard rtl/jun_hn.f),jun_hn)
list_modules = $(basename $(notdir $(filter-out %_pkg.sv,$(filter %.sv,$(call list_words,rtl/$(1).f)))))
unit_top = $(firstword $(filter $(1) jun_$(1),$(call list_modules,$(1))))
tops_of = $(or $(LINT_TOPS_$(1)),$(call unit_top,$(1)),$(call list_modules,$(1)))
SET_TOPS = $(foreach set,$(LINT_SETS),$(addprefix $(set)/,$(call tops_of,$(set))))

VLT_WAIVERS = $(wildcard rtl/lint/*.vlt)
SLANG_WAIVERS = $(addprefix -f ,$(wildcard rtl/lint/slang.f))
LINT_RESULTS = $(foreach run,$(SET_TOPS),$(BUILD)/lint/$(run).verilator.result $(BUILD)/lint/$(run).slang.result)
ELAB_RESULTS = $(foreach run,$(SET_TOPS),$(BUILD)/elab/$(run).result)

# TESTS
# Every folder of dv/unit is a test, so one without files.f fails instead of
# dropping out of the count.
TESTS ?= $(sort $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/))))
per_seed = $(foreach test,$(TESTS),$(foreach seed,$(SEEDS),$(1)/$(test)/seed$(seed).result))

# Top-level tests run tb_jun_hn with +test=NAME. TOP_KNOWN_FAIL lists the tests
# that fail today, each in the README's known issues. They run on every seed,
# because some fail on a few seeds only, and are reported, but do not decide the
# target.
TOP_PASSING ?= write_unique_full_miss latency evict_or_evict_comp flow_dataless \
  cancel_after_snoop write_back_race cancel_allocating_miss flow_reads \
  copy_back_resp_i_miss ordered_stream_set_fill retry_storm bandwidth parity_rxdat \
  silent_sn_after_dbid random_carried reset_first_cycle reset_carried_traffic \
  evict_snoop_race read_unique_copy_back dmt_late_comp_ack copy_back_snoop_race \
  shared_line_flows flow_copy_back persist_cancel_dirty_owner persist_cancel_dirty_slc \
  flow_cmo poison_snoop_data dwt_persist_poison mode_sweep dbuf_bit_flip slc_bit_flip \
  scrub_single_bit scrub_double_bit silent_sn_dwt silent_sn_dmt rn_timeout resperr_map \
  poison_policy sf_double_bit flow_writes excl_clean_unique excl_make_read_unique \
  excl_write_no_snp excl_monitor_full excl_local_load_store excl_race shared_line_cmo \
  copy_back_cmo_race persist_copy_back_lost_line observed_cmo_cancel sf_victim_slc_meet \
  flow_write_zero late_dbid_dead_slot ram_flip_sweep reset_mid_traffic own_write_fail \
  lost_write_after_comp event_counter_hold error_record_fill random \
  back_invalidation_evict_queue random_small write_zero_forms requester_held_flows \
  snoop_data_extra late_dbid_newer_write sf_lost_owner_copy_back dirty_victim_parked \
  silent_sn_after_dbid_messages victim_waits_for_eviction victim_write_fail recovery \
  silent_persist_owed ordered_read_receipt poison_write_data direct_data_faults \
  fill_way_at_pass dirty_victim_dwt cmo_write_dropped_copy partial_write_dropped_copy \
  invalidated_dropped_copy victim_write_after_drain \
  read_behind_dropped_copy \
  random_set_pressure
TOP_PASSING += tag_write_slot
TOP_PASSING += random_tracker_pressure
TOP_PASSING += recovery_sn_choices
TOP_PASSING += random_sf_pressure
TOP_KNOWN_FAIL ?=
TOP_PASSING += put_back_queue_full
TOP_PASSING += random_tracker_set_pressure recovery_sf_pressure
TOP_PASSING += back_invalidation_rn_timeout
TOP_PASSING += register_fields
TOP_PASSING += ce_counters
TOP_PASSING += resperr_exokay
TOP_PASSING += watchdog_off
TOP_PASSING += late_snoop_rn_timeout
TOP_PASSING += watchdog_burst
TOP_PASSING += imprecise_set_flows
TOP_PASSING += write_through_sf_states
TOP_PASSING += dropped_copy_flows
TOP_PASSING += poisoned_line_flows
TOP_PASSING += put_back_race
TOP_PASSING += sf_victim_accepted_write imprecise_make_read_unique
TOP_PASSING += clean_copy_back_snoop_race
TOP_PASSING += silent_sn_write_def
TOP_PASSING += poisoned_copy_persist_from_sn
TOP_PASSING += imprecise_set_reads
TOP_PASSING += write_zero_sn_error
TOP_PASSING += sf_state_choices imprecise_set_choices
TOP_PASSING += slc_read_held
TOP_PASSING += write_unique_self_allocate copy_back_clean_fill ordered_read_stream
TOP_PASSING += slc_bank_wait
TOP_PASSING += random_set_flips
TOP_PASSING += full_write_dropped_copy clean_invalid_holds_way
TOP_PASSING += poison_clean_copy_back
TOP_PASSING += reset_direct_dbid
TOP_PASSING += sf_victim_write_silent
TOP_PASSING += sf_victim_reissue_fail eviction_reissue_fail
TOP_PASSING += rn_timeout_reused_entry
TOP_PASSING += read_shared_self
TOP_PASSING += tx_credit_edges
TOP_PASSING += rn_wait_logged_once
TOP_PASSING += write_data_behind_fill
TOP_PASSING += partial_snoop_read_miss partial_snoop_read_once partial_snoop_poisoned_memory \
  partial_snoop_sn_derr
TOP_PASSING += tag_write_through tag_match_silent_sn
TOP_PASSING += poisoned_copy_full_write_cmo poisoned_copy_partial_write_cmo poisoned_copy_copy_back_cmo
TOP_PASSING += home_cmo_holds_way free_entry_messages sn_comp_before_data
TOP_PASSING += poisoned_copy_cancelled_write_cmo poisoned_copy_dropped_copy_back_cmo \
  poisoned_copy_snoop_full_cmo poisoned_copy_snoop_partial_cmo poisoned_copy_cancel_snoop_cmo
TOP_PASSING += tag_copy_back_full tag_copy_back_dirty_partial tag_match_answered_write \
  partial_snoop_read_aborted direct_ack_names_nothing
TOP_PASSING += poisoned_copy_cancelled_full_write tag_copy_back_dropped_snoop_kept
TOP_PASSING += poisoned_copy_cancel_snoop_partial poisoned_copy_clean_snoop_cmo
TOP_PASSING += poisoned_copy_partial_write_snoop
top_runs = $(if $(wildcard rtl/jun_hn.f),$(foreach test,$(1),$(foreach seed,$(2),$(BUILD)/top/$(test)/seed$(seed).result)))
TOP_RESULTS = $(call top_runs,$(TOP_PASSING),$(SEEDS))
KNOWN_RESULTS = $(call top_runs,$(TOP_KNOWN_FAIL),$(SEEDS))

# PARAMETER RANGE
# Each configuration builds tb_jun_hn with the ranged fields at their ends, named
# rn<RN count>_t<tracker depth>_sf<SF sets>, and runs a few tests on every seed.
# TOP_CONFIG_KNOWN_FAIL lists configuration/test pairs that fail today, which run
# on every seed because they fail on some seeds only.
TOP_CONFIGS ?= rn2_t8_sf64 rn16_t8_sf64 rn2_t64_sf4096
TOP_CONFIG_TESTS ?= write_unique_full_miss flow_reads flow_writes retry_storm random_carried \
  reset_first_cycle
TOP_CONFIG_KNOWN_FAIL ?=
TOP_CONFIG_TESTS += random random_small random_sf_pressure random_tracker_pressure
# Single configuration/test pairs, run beside the full cross above
TOP_CONFIG_PAIRS ?= rn16_t64_sf64/random_sf_pressure rn16_t64_sf64/recovery_sf_pressure
TOP_CONFIG_PAIRS += $(foreach config,rn2_t8_sf64 rn16_t8_sf64 rn2_t64_sf4096, \
  $(config)/sf_victim_reissue_fail $(config)/eviction_reissue_fail)
config_field = $(patsubst $(2)%,%,$(filter $(2)%,$(subst _, ,$(1))))
config_defines = +define+JUN_TB_RN_COUNT=$(call config_field,$(1),rn) \
  +define+JUN_TB_TRACKER_DEPTH=$(call config_field,$(1),t) +define+JUN_TB_SF_SETS=$(call config_field,$(1),sf)
CONFIG_RUNS = $(foreach config,$(TOP_CONFIGS),$(addprefix $(config)/,$(TOP_CONFIG_TESTS))) \
  $(TOP_CONFIG_PAIRS)
config_runs = $(if $(wildcard rtl/jun_hn.f),$(foreach run,$(1),$(foreach seed,$(2),$(BUILD)/config/$(run)/seed$(seed).result)))
CONFIG_RESULTS = $(call config_runs,$(filter-out $(TOP_CONFIG_KNOWN_FAIL),$(CONFIG_RUNS)),$(SEEDS))
KNOWN_RESULTS := $(strip $(KNOWN_RESULTS) $(call config_runs,$(TOP_CONFIG_KNOWN_FAIL),$(SEEDS)))

# RUN ORDER
# Make starts the runs of a list in its order. The runs of SLOW_TESTS, longest first
# by the simulator's run times on seed 1, go to the front of the test and coverage
# lists, so that no long run is left to finish alone at the end.
SLOW_TESTS ?= mode_sweep bandwidth recovery_sn_choices recovery sf_victim_slc_meet put_back_race \
  random_small random_set_pressure recovery_sf_pressure random_sf_pressure \
  random_tracker_set_pressure random random_tracker_pressure random_carried ram_flip_sweep \
  random_set_flips
slow_runs = $(foreach test,$(1),$(foreach seed,$(sort 1 $(SEEDS)),%/$(test)/seed$(seed).result))
slow_first = $(foreach test,$(SLOW_TESTS),$(filter $(call slow_runs,$(test)),$(1))) \
  $(filter-out $(call slow_runs,$(SLOW_TESTS)),$(1))

TEST_RESULTS = $(call slow_first,$(call per_seed,$(BUILD)/test) $(TOP_RESULTS) $(CONFIG_RESULTS))
VERILATOR_RESULTS = $(call per_seed,$(BUILD)/verilator)

# The top-level testbench is built once in Verilator and runs every passing test
# on the first seed from random initial state. TOP_VERILATOR_KNOWN_FAIL lists the
# tests that fail in Verilator alone, each in the README's known issues. They run
# and are reported, but do not decide the target.
TOP_VERILATOR_KNOWN_FAIL ?=
TOP_VERILATOR_TESTS ?= $(filter-out $(TOP_VERILATOR_KNOWN_FAIL),$(TOP_PASSING))
TOP_VERILATOR_SEEDS ?= $(firstword $(SEEDS))
verilator_top_runs = $(foreach test,$(1),$(foreach seed,$(TOP_VERILATOR_SEEDS),$(BUILD)/verilator-top/$(test)/seed$(seed).result))
TOP_VERILATOR_RESULTS = $(call verilator_top_runs,$(TOP_VERILATOR_TESTS))
TOP_VERILATOR_KNOWN_RESULTS = $(call verilator_top_runs,$(TOP_VERILATOR_KNOWN_FAIL))
seed_of = $(patsubst seed%,%,$(*F))

# Line and branch coverage of rtl/ comes from the unit tests and the top-level
# tests below, each on seed 1, built with COVERAGE=1 under $(BUILD)/coverage.
# The top-level list is every passing test but mode_sweep, which needs over ten
# minutes of CPU in a Verilator build, and those that fail in Verilator (README,
# known issues). The unit list holds the unit tests that add lines or branches to the
# top-level runs.
COVERAGE_TOP_TESTS ?= $(filter-out mode_sweep $(TOP_VERILATOR_KNOWN_FAIL),$(TOP_PASSING))
COVERAGE_UNITS ?= rxreq pocq ram sn slc_scrub dbuf
COVERAGE_RESULTS = $(call slow_first,$(patsubst %,$(BUILD)/coverage/verilator-top/%/seed1.result,$(COVERAGE_TOP_TESTS)) \
  $(patsubst %,$(BUILD)/coverage/verilator/%/seed1.result,$(COVERAGE_UNITS)))

# Testbench code is not held to the RTL lint rules, so Verilator warnings stay
# in the build log instead of stopping the build.
# The C++ is split into small files and functions so the compile spreads over
# JOBS cores. -O1 keeps the compile of the large testbench functions short.
VERILATOR_OPT ?= -O1
VERILATOR_TEST_FLAGS = --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
  --x-assign unique --x-initial unique --build-jobs $(JOBS) \
  --output-split 5000 --output-split-cfuncs 500 --output-groups 64 \
  -MAKEFLAGS "OPT_FAST=$(VERILATOR_OPT) OPT_SLOW=$(VERILATOR_OPT) OPT_GLOBAL=$(VERILATOR_OPT)" \
  $(if $(COVERAGE),--coverage-line --coverage-user)

# Units whose own tests pass; their rows of the mutant table run
MUTANT_UNITS ?= rxreq pocq dbuf pass wflow snp sn sf slc_data slc_tag tx ras regs
MUTANT_RESULTS = $(patsubst %,$(BUILD)/mutants/%.result,$(shell python3 dv/mutants/run.py --units "$(MUTANT_UNITS)" --list))

# Each dv/formal/NAME.sby is one formal job, run in $(BUILD)/formal/NAME. The jobs of
# FORMAL_SLOW, longest first, start ahead of the others. FORMAL_KNOWN_FAIL lists the
# jobs that fail today, each in the README's known issues. They run and are
# reported, but do not decide the target.
FORMAL_SLOW ?= pocq_tracker rxreq_retry slc_evict_store rxreq_reserve pocq_cover rxreq_excl rxreq_retry_fair64 \
  pocq_pick_turn sn_report_bound
FORMAL_KNOWN_FAIL ?=
FORMAL_ALL = $(filter-out $(FORMAL_KNOWN_FAIL),$(patsubst dv/formal/%.sby,%,$(wildcard dv/formal/*.sby)))
FORMAL_JOBS = $(foreach job,$(FORMAL_SLOW),$(filter $(job),$(FORMAL_ALL))) $(filter-out $(FORMAL_SLOW),$(FORMAL_ALL))
FORMAL_RESULTS = $(FORMAL_JOBS:%=$(BUILD)/formal/%.result)
FORMAL_KNOWN_RESULTS = $(FORMAL_KNOWN_FAIL:%=$(BUILD)/formal/%.result)

MODELS = $(wildcard dv/murphi/*.m)
MODEL_RESULTS = $(patsubst dv/murphi/%.m,$(BUILD)/model/%.result,$(MODELS))

# SYNTHESIS
TOP ?= $(if $(wildcard rtl/jun_hn.f),jun_hn)
SYNTH_LIST ?= $(firstword $(wildcard rtl/$(patsubst jun_%,%,$(TOP)).f rtl/jun_hn.f) rtl/common.f)
SDC ?= syn/constraints.sdc

# The top keeps its module hierarchy, optimised across it, so that cells and area are
# reported per unit
SYNTH_KEEP = $(if $(filter jun_hn,$(TOP)),1)
SYNTH_DIR = $(BUILD)/synth/$(TOP)

# A sub-make takes JOBS cores, or joins the jobserver of a parallel make above it,
# so that steps started together in one make share its cores.
SUB_JOBS = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# $(call run_all,NAME,PREFIX,RESULTS) builds the result files in parallel and
# prints the closing count. A result that is missing or not PASS counts as failed.
# The step's lines are kept in its results.log and printed in one piece at its end,
# so that steps running together do not mix their lines.
define run_all
@rm -rf $(BUILD)/$(1)/summary.txt $(3) && mkdir -p $(BUILD)/$(1) && : > $(BUILD)/$(1)/results.log
@$(if $(3),$(MAKE) -O $(SUB_JOBS) $(3) > $(BUILD)/$(1)/results.log 2>&1 || true)
@cat $(BUILD)/$(1)/results.log
@passed=$$(cat $(3) /dev/null 2>/dev/null | grep -c '^PASS' || true); \
total=$(words $(3)); \
echo "$(2)$$passed passed, $$((total - passed)) failed" | tee $(BUILD)/$(1)/summary.txt; \
test $$total -gt 0 && test $$passed -eq $$total
endef

# TARGETS
all: lint test elab

lint:
	$(call run_all,lint,lint: ,$(LINT_RESULTS))

test: known-issues
	$(call run_all,test,,$(TEST_RESULTS))

# Runs the failing top-level tests and reports them without failing.
known-issues:
	@rm -f $(KNOWN_RESULTS) && mkdir -p $(BUILD)/top
	@$(if $(KNOWN_RESULTS),$(MAKE) -O $(SUB_JOBS) $(KNOWN_RESULTS) > $(BUILD)/top/known.log || true)
	@still=$$(cat $(KNOWN_RESULTS) /dev/null 2>/dev/null | grep -c '^FAIL' || true); \
	fixed=$$(grep -h '^PASS' $(KNOWN_RESULTS) /dev/null 2>/dev/null | sed 's/^PASS top /now passes: /' || true); \
	echo "known issues: $$still of $(words $(KNOWN_RESULTS)) listed top-level runs still fail"; \
	[[ -z $$fixed ]] || echo "$$fixed"

latency:
	@rm -f $(BUILD)/top/latency/seed1.result && $(MAKE) $(BUILD)/top/latency/seed1.result
	@grep '^latency:' $(BUILD)/top/latency/seed1.log

# OUTSTANDING sets the requests each RN keeps in flight, 8 unless given
bandwidth:
	@rm -f $(BUILD)/top/bandwidth/seed1.result
	@$(MAKE) $(BUILD)/top/bandwidth/seed1.result $(if $(OUTSTANDING),TOP_PLUSARGS=+outstanding=$(OUTSTANDING)) || true
	@grep '^bandwidth:' $(BUILD)/top/bandwidth/seed1.log || { echo "bandwidth: no figure measured"; exit 1; }

# Worst fault-to-completion distance of the recovery run on each seed
RECOVERY_RESULTS = $(foreach seed,$(SEEDS),$(BUILD)/top/recovery/seed$(seed).result)
recovery:
	@rm -f $(RECOVERY_RESULTS) && $(MAKE) -O $(SUB_JOBS) $(RECOVERY_RESULTS) || true
	@for seed in $(SEEDS); do \
	  figure=$$(grep -h '^recovery:' $(BUILD)/top/recovery/seed$$seed.log || echo "recovery: no figure, the run did not finish"); \
	  echo "seed $$seed $$figure"; \
	done
	@for result in $(RECOVERY_RESULTS); do grep -q '^PASS' $$result 2>/dev/null || exit 1; done

# The random tests on many seeds with longer runs, outside CI. Each run prints one
# line, and any failure fails the target. The reset tests keep their own length.
SOAK_TESTS ?= random random_small random_carried random_set_pressure random_sf_pressure \
  random_tracker_pressure random_tracker_set_pressure recovery recovery_sn_choices \
  recovery_sf_pressure reset_mid_traffic reset_carried_traffic random_set_flips
SOAK_SEEDS ?= $(shell seq 1 20)
SOAK_TRANSACTIONS ?= 2000
SOAK_RESULTS = $(foreach test,$(SOAK_TESTS),$(foreach seed,$(SOAK_SEEDS),$(BUILD)/soak/$(test)/seed$(seed).result))
soak:
	@rm -f $(SOAK_RESULTS) && mkdir -p $(BUILD)/soak
	@$(MAKE) -O $(SUB_JOBS) $(SOAK_RESULTS) > $(BUILD)/soak/make.log 2>&1 || true
	@for result in $(SOAK_RESULTS); do \
	  line=$$(cat $$result 2>/dev/null || echo "FAIL $$result not written"); \
	  case $$line in PASS*) echo "$$line" ;; *) echo "$$line, log in $${result%.result}.log" ;; esac; \
	done
	@passed=$$(cat $(SOAK_RESULTS) /dev/null 2>/dev/null | grep -c '^PASS' || true); \
	total=$(words $(SOAK_RESULTS)); \
	echo "soak: $$passed of $$total runs passed, $(SOAK_TRANSACTIONS) transactions each" | tee $(BUILD)/soak/summary.txt; \
	test $$passed -eq $$total

test-verilator:
	$(call run_all,verilator,verilator: ,$(VERILATOR_RESULTS))

top-verilator:
	@rm -rf $(BUILD)/verilator-top/summary.txt $(TOP_VERILATOR_RESULTS) $(TOP_VERILATOR_KNOWN_RESULTS)
	@mkdir -p $(BUILD)/verilator-top
	@$(MAKE) -O $(SUB_JOBS) $(TOP_VERILATOR_RESULTS) $(TOP_VERILATOR_KNOWN_RESULTS) || true
	@still=$$(cat $(TOP_VERILATOR_KNOWN_RESULTS) /dev/null 2>/dev/null | grep -c '^FAIL' || true); \
	echo "top verilator known issues: $$still of $(words $(TOP_VERILATOR_KNOWN_RESULTS)) listed runs still fail"
	@passed=$$(cat $(TOP_VERILATOR_RESULTS) /dev/null 2>/dev/null | grep -c '^PASS' || true); \
	total=$(words $(TOP_VERILATOR_RESULTS)); \
	echo "top verilator: $$passed passed, $$((total - passed)) failed" | tee $(BUILD)/verilator-top/summary.txt; \
	test $$total -gt 0 && test $$passed -eq $$total

# Fails when a run fails, a figure cannot be computed, a unit is under 90% of its
# lines or branches, or a cover bin that no exclusion names was never hit
coverage:
	@rm -f $(COVERAGE_RESULTS) $(BUILD)/coverage/summary.txt && mkdir -p $(BUILD)/coverage
	@$(MAKE) -O $(SUB_JOBS) BUILD=$(BUILD)/coverage COVERAGE=1 $(COVERAGE_RESULTS) \
	  > $(BUILD)/coverage/results.log 2>&1 || true
	@cat $(BUILD)/coverage/results.log
	@python3 dv/coverage/summary.py --exclusions dv/coverage/exclusions --sets "$(LINT_SETS)" \
	  --out $(BUILD)/coverage $(COVERAGE_RESULTS)

.PHONY: coverage

elab:
	$(call run_all,elab,elab: ,$(ELAB_RESULTS))

formal:
	@rm -f $(FORMAL_KNOWN_RESULTS) && mkdir -p $(BUILD)/formal
	@$(if $(FORMAL_KNOWN_RESULTS),$(MAKE) -O $(SUB_JOBS) $(FORMAL_KNOWN_RESULTS) || true)
	@still=$$(cat $(FORMAL_KNOWN_RESULTS) /dev/null 2>/dev/null | grep -c '^FAIL' || true); \
	echo "formal known issues: $$still of $(words $(FORMAL_KNOWN_RESULTS)) listed jobs still fail"
	$(call run_all,formal,formal: ,$(FORMAL_RESULTS))

model:
	@command -v rumur >/dev/null || { apt-get update && apt-get install -y rumur; }
	$(call run_all,model,model: ,$(MODEL_RESULTS))

synth:
	@test -n "$(TOP)" || { echo "synth: no jun_hn yet, give TOP=<module>"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@echo "synth $(TOP) from $(SYNTH_LIST), results in $(SYNTH_DIR)"
	@$(call synth_cmd,$(TOP),$(SYNTH_LIST),$(SYNTH_DIR)) > $(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 30 $(SYNTH_DIR)/synth.log; exit 1; }
	@grep -v '^#' $(SYNTH_DIR)/results.rpt
	@$(if $(SYNTH_KEEP),python3 tools/synth_table.py $(SYNTH_DIR)/cells.rpt $(TOP) > $(SYNTH_DIR)/units.rst)

# Layout of TOP from its synthesis netlist, outside CI, on PNR_CORES cores (all of the machine's unless given).
PNR_CORES ?= $(shell nproc)
PNR_DIR = $(abspath $(BUILD))/pnr/$(TOP)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(TOP)/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(TOP)/base

pnr: synth
	@rm -rf $(PNR_DIR) && mkdir -p $(PNR_RESULTS)
	@cp $(BUILD)/synth/$(TOP)/$(TOP).v $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr $(TOP), logs in $(PNR_DIR)"
	@$(call pnr_cmd,$(PNR_DIR),$(PNR_RESULTS)) > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }
	@python3 syn/pnr_report.py $(PNR_REPORTS)

pnr-report:
	@python3 syn/pnr_report.py $(PNR_REPORTS)

# Equivalence of the routed netlist of TOP with its RTL, after make pnr
EQUIV_DIR = $(abspath $(BUILD))/equiv/$(TOP)

equiv:
	@test -f $(PNR_RESULTS)/6_final.v || { echo "equiv: no routed netlist, run make pnr TOP=$(TOP)"; exit 1; }
	@echo "equiv $(TOP), logs in $(EQUIV_DIR)"
	@$(call equiv_cmd,$(TOP),$(SYNTH_LIST),$(PNR_RESULTS)/6_final.v,$(EQUIV_DIR),$(abspath $(SYNTH_DIR))/stages) \
	  || { tail -n 5 $(EQUIV_DIR)/equiv.log $(EQUIV_DIR)/ref.log 2>/dev/null; echo "equiv $(TOP): not proved"; exit 1; }
	@echo "equiv $(TOP): routed netlist proved equal to the RTL"

# NETLIST SIMULATION
# Outside CI. Synthesis builds the top at NETLIST_CONFIG, named as in the parameter
# range, with every other field of the configuration at its default. The simulator
# runs the netlist from X through reset, then each test of NETLIST_TESTS on seed 1.
NETLIST_CONFIG ?= rn2_t8_sf64
NETLIST_TESTS ?= flow_writes
NETLIST_DIR = $(BUILD)/netlist/$(NETLIST_CONFIG)
NETLIST_DEFAULT_FIELDS = sf_ways sf_banks sf_victim_depth slc_sets slc_ways slc_tag_banks \
  slc_data_banks evict_depth sn_slots link_depth excl_entries error_records hn_node_id sn_node_id \
  init_sets
comma := ,
space := $(subst x, ,x)
netlist_fields = rn_count:$(call config_field,$(1),rn) tracker_depth:$(call config_field,$(1),t) \
  sf_sets:$(call config_field,$(1),sf) $(foreach field,$(NETLIST_DEFAULT_FIELDS),$(field):jun_pkg::JUN_CFG_DEFAULT.$(field))
netlist_parameter = CFG='{$(subst $(space),$(comma),$(strip $(call netlist_fields,$(1))))}
NETLIST_RESULTS = $(NETLIST_DIR)/x_start.result $(foreach test,$(NETLIST_TESTS),$(NETLIST_DIR)/$(test).result)

netlist-sim:
	@rm -f $(NETLIST_RESULTS)
	@$(MAKE) $(NETLIST_DIR)/jun_hn.v
	@$(MAKE) -O $(SUB_JOBS) $(NETLIST_RESULTS) || true
	@for result in $(NETLIST_RESULTS); do cat $$result 2>/dev/null || echo "FAIL $$result not written"; done
	@passed=$$(cat $(NETLIST_RESULTS) /dev/null 2>/dev/null | grep -c '^PASS' || true); \
	total=$(words $(NETLIST_RESULTS)); \
	echo "netlist $(NETLIST_CONFIG): $$passed of $$total runs passed" | tee $(NETLIST_DIR)/summary.txt; \
	test $$passed -eq $$total

$(NETLIST_DIR)/jun_hn.v: $(filter %.sv,$(call list_words,rtl/jun_hn.f)) tools/synth.tcl
	@mkdir -p $(@D)
	@echo "synth jun_hn at $(NETLIST_CONFIG), results in $(@D)"
	@$(call synth_cmd,jun_hn,rtl/jun_hn.f,$(@D),$(call netlist_parameter,$(NETLIST_CONFIG))) \
	  > $(@D)/synth.log 2>&1 || { tail -n 30 $(@D)/synth.log; rm -f $@; exit 1; }
	@grep -v '^#' $(@D)/results.rpt

# The x-start run idles the netlist through reset and the init sweep, and the tests
# run tb_jun_hn built with JUN_TB_NETLIST, which has no RAM backdoor or covers.
NETLIST_TIMEOUT ?= 3600
$(NETLIST_DIR)/x_start.result: FORCE
	@TEST_TIMEOUT=$(NETLIST_TIMEOUT) dv/run_test.sh "netlist $(NETLIST_CONFIG) x start" $(basename $@) \
	  $(call netlist_sim_cmd,dv/netlist/files.f,$(NETLIST_DIR)/jun_hn.v,tb_jun_hn_x_start,1)

$(NETLIST_DIR)/%.result: FORCE
	@TEST_TIMEOUT=$(NETLIST_TIMEOUT) dv/run_test.sh "netlist $(NETLIST_CONFIG) $* seed 1" $(basename $@) \
	  $(call netlist_sim_cmd,dv/netlist/files.f,$(NETLIST_DIR)/jun_hn.v,tb_jun_hn,1) \
	  $(call config_defines,$(NETLIST_CONFIG)) +test=$*

mutants:
	@rm -f $(MUTANT_RESULTS) && mkdir -p $(BUILD)/mutants && : > $(BUILD)/mutants/results.log
	@$(if $(MUTANT_RESULTS),$(MAKE) -O $(SUB_JOBS) $(MUTANT_RESULTS) > $(BUILD)/mutants/results.log 2>&1 || true)
	@cat $(BUILD)/mutants/results.log
	@python3 dv/mutants/run.py --units "$(MUTANT_UNITS)" --out $(BUILD)/mutants --summary

check-tools:
	@missing=""; \
	for tool in $(REQUIRED_TOOLS); do command -v $$tool >/dev/null || missing="$$missing $$tool"; done; \
	if [[ -n $$missing ]]; then echo "missing tools:$$missing"; exit 1; fi
	@verilator --version | grep -q '^Verilator $(VERILATOR_VERSION) ' \
	  || { echo "lint needs Verilator $(VERILATOR_VERSION), found: $$(verilator --version)"; exit 1; }

clean:
	rm -rf $(BUILD)

.PHONY: all lint test known-issues latency bandwidth recovery soak test-verilator top-verilator elab formal model synth pnr pnr-report equiv netlist-sim mutants check-tools clean FORCE

# RESULT RULES
$(BUILD)/lint/%.verilator.result: FORCE
	@dv/run_test.sh --expect "" "verilator $*" $(basename $@) \
	  verilator --lint-only -Wall $(VLT_WAIVERS) $(addprefix +define+,$(RTL_DEFINES)) \
	  $(addprefix -f ,$(MACRO_MODEL_LIST)) -f rtl/$(*D).f --top-module $(*F)

$(BUILD)/lint/%.slang.result: FORCE
	@dv/run_test.sh --expect "" "slang $*" $(basename $@) \
	  slang -q --error-limit=0 -Wextra -Werror $(SLANG_WAIVERS) $(addprefix -D,$(RTL_DEFINES)) \
	  $(addprefix -f ,$(MACRO_MODEL_LIST)) -f rtl/$(*D).f --top $(*F)

$(BUILD)/elab/%.result: FORCE
	@dv/run_test.sh --expect "" "elab $*" $(basename $@) $(call elab_cmd,$(*F),rtl/$(*D).f)

# The wall-clock limit only guards against a stuck simulator, since every test has
# its own cycle and idle watchdogs. The bandwidth run (20,000 busy cycles) and
# mode_sweep (every run-time mode in turn) take most of the default limit on a loaded
# machine, and mode_sweep needs about 640 s of CPU in the Verilator build, so they
# get four times as long.
LONG_TEST_TIMEOUT ?= 2400
LONG_TESTS ?= bandwidth mode_sweep
$(foreach test,$(LONG_TESTS),$(BUILD)/top/$(test)/%.result $(BUILD)/verilator-top/$(test)/%.result): \
  TEST_TIMEOUT = $(LONG_TEST_TIMEOUT)

$(BUILD)/top/%.result: FORCE
	@dv/run_test.sh "top $(*D) seed $(seed_of)" $(basename $@) \
	  $(call sim_cmd,dv/top/files.f,tb_jun_hn,$(seed_of)) +test=$(*D) $(TOP_PLUSARGS)

$(BUILD)/config/%.result: FORCE
	@dv/run_test.sh "top $(*D) seed $(seed_of)" $(basename $@) \
	  $(call sim_cmd,dv/top/files.f,tb_jun_hn,$(seed_of)) \
	  $(call config_defines,$(patsubst %/,%,$(dir $(*D)))) +test=$(notdir $(*D))

$(BUILD)/soak/%.result: FORCE
	@dv/run_test.sh "soak $(*D) seed $(seed_of)" $(basename $@) \
	  $(call sim_cmd,dv/top/files.f,tb_jun_hn,$(seed_of)) +test=$(*D) +transactions=$(SOAK_TRANSACTIONS)

$(BUILD)/test/%.result: FORCE
	@dv/run_test.sh "$(*D) seed $(seed_of)" $(basename $@) \
	  $(call sim_cmd,dv/unit/$(*D)/files.f,tb_$(*D),$(seed_of))

# A unit testbench compiled and elaborated in the simulator, not run
$(BUILD)/sim-build/%.result: FORCE
	@dv/run_test.sh --expect "" "sim build $*" $(basename $@) \
	  $(call sim_build_cmd,dv/unit/$*/files.f,tb_$*)

# A failed build removes the binary, so each of its runs fails too.
$(BUILD)/verilator/%/sim: FORCE
	@rm -f $@ && mkdir -p $(@D)
	@verilator $(VERILATOR_TEST_FLAGS) $(VLT_WAIVERS) -f dv/unit/$*/files.f --top-module tb_$* \
	  -Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 || echo "FAIL verilator build $*, log in $(@D)/build.log"

.SECONDEXPANSION:
$(BUILD)/verilator/%.result: $$(@D)/sim FORCE
	@dv/run_test.sh "verilator $(*D) seed $(seed_of)" $(basename $@) \
	  $(@D)/sim +seed=$(seed_of) +verilator+seed+$(seed_of) +verilator+rand+reset+2 \
	  $(if $(COVERAGE),+verilator+coverage+file+$(basename $@).dat)

# Tests read counts that the testbench's cover properties keep in their action
# blocks, and Verilator drops every cover property without --coverage-user. The
# top-level build therefore always has it, and each run writes its points beside
# its log.
$(BUILD)/verilator-top/sim: FORCE
	@rm -f $@ && mkdir -p $(@D)
	@verilator $(VERILATOR_TEST_FLAGS) $(if $(COVERAGE),,--coverage-user) -f dv/top/files.f \
	  --top-module tb_jun_hn -Mdir $(@D)/obj -o ../sim > $(@D)/build.log 2>&1 \
	  || echo "FAIL verilator build tb_jun_hn, log in $(@D)/build.log"

$(BUILD)/verilator-top/%.result: $(BUILD)/verilator-top/sim FORCE
	@dv/run_test.sh "verilator top $(*D) seed $(seed_of)" $(basename $@) \
	  $(BUILD)/verilator-top/sim +test=$(*D) +seed=$(seed_of) +verilator+seed+$(seed_of) \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(basename $@).dat

$(BUILD)/mutants/%.result: FORCE
	@python3 dv/mutants/run.py --units "$(MUTANT_UNITS)" --ids $* --seeds "$(SEEDS)" --out $(BUILD)/mutants

$(BUILD)/formal/%.result: FORCE
	@dv/formal/run_job.sh $* $(abspath $(BUILD))/formal

$(BUILD)/model/%.result: dv/murphi/%.m FORCE
	@mkdir -p $(@D)
	@TEST_TIMEOUT=$(MODEL_TIMEOUT) dv/run_test.sh --expect "No error found." "model $*" $(basename $@) \
	  sh -c 'rumur --output $(basename $@).c $< && cc -O2 -mcx16 -o $(basename $@) $(basename $@).c -lpthread && $(basename $@)'

FORCE:
