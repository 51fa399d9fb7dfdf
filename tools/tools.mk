SIM_TOOL = poppy
SYNTH_TOOL = gatesyn
LAYOUT_TOOL = laypnr
EQUIV_TOOL = eqcheck
REQUIRED_TOOLS += $(SIM_TOOL) $(SYNTH_TOOL)

# SIMULATION
# $(call sim_cmd,FILE_LIST,TOP,SEED)
# One thread a run, because make already runs one simulation per core. Runs of one
# build share its elaborated image through the cache, which checks every source.
# Build and output threads are capped at one too. With Poppy's default of one per
# core, six top-level runs in a row on a cache of their own took 391 s of processor
# time against 229 s, with the same logs, and make already keeps every core busy.
sim_cmd = $(SIM_TOOL) sim --threads 1 --build-threads 1 --timescale 1ns/1ps --cache $(BUILD)/sim-cache \
  -f $(1) --top $(2) --seed $(3) +seed=$(3)

# $(call sim_build_cmd,FILE_LIST,TOP) compiles and elaborates without running
sim_build_cmd = $(SIM_TOOL) sim --lint-only --timescale 1ns/1ps -f $(1) --top $(2)

# $(call netlist_sim_cmd,FILE_LIST,NETLIST,TOP,SEED) runs a synthesized netlist on the cell
# models without their timing. Registers start unknown, as no -initreg is given.
netlist_sim_cmd = $(SIM_TOOL) sim --threads 1 --timescale 1ns/1ps -nospecify \
  $(addprefix -v ,$(CELL_MODEL_FILES)) -f $(1) $(2) --top $(3) --seed $(4) +seed=$(4)

# ELABORATION CHECK
# $(call elab_cmd,TOP,FILE_LIST)
elab_cmd = $(SYNTH_TOOL) lint --top $(1) --rules chip --no-latches $(addprefix -D ,$(RTL_DEFINES)) \
  $(addprefix --ours ,$(ELAB_TRUSTED)) $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) -f $(2)

# SYNTHESIS
# $(call synth_cmd,TOP,FILE_LIST,OUT_DIR[,PARAMETERS]) takes the parameters of TOP as name=value
# words without spaces
synth_cmd = SYNTH_TOP=$(1) SYNTH_LIST=$(2) SYNTH_OUT=$(3) SYNTH_SDC=$(SDC) SYNTH_DEFINES="$(RTL_DEFINES)" \
  SYNTH_PARAMETERS="$(4)" \
  SYNTH_LIBS="$(SLOW_LIB_FILES)" SYNTH_MACRO_LIBS="$(MACRO_LIB_FILES)" \
  SYNTH_DONT_USE="$(DONT_USE_CELLS)" SYNTH_THREADS=$(JOBS) SYNTH_KEEP="$(SYNTH_KEEP)" \
  $(SYNTH_TOOL) tools/synth.tcl

# LAYOUT
# $(call pnr_cmd,WORK_DIR,RESULTS_DIR) runs OpenROAD-flow-scripts under laypnr. The netlist and
# SDC are copied into RESULTS_DIR beforehand, and -o keeps the flow from running its own
# synthesis over them.
pnr_cmd = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(1) \
  OPENROAD_EXE=$(shell command -v $(LAYOUT_TOOL)) NUM_CORES=$(PNR_CORES) \
  PNR_TOP=$(TOP) PNR_NETLIST=$(2)/1_2_yosys.v PNR_SDC=$(abspath $(SDC)) \
  -o $(2)/1_2_yosys.v -o $(2)/1_2_yosys.sdc

# EQUIVALENCE
# $(call equiv_cmd,TOP,FILE_LIST,NETLIST,WORK_DIR,STAGES_DIR) writes the RTL of TOP as the
# reference and proves NETLIST equal to it. The checker wants its inputs one folder below the
# folder it runs in. Registers without a reset (data behind a valid bit) are compared under
# mode replace, where each power-up of the netlist must act as one of the RTL. Where the
# reference holds an x (a read past the end of an array of 2^n-1 entries), the netlist may
# give any value there (golden_x: dont_care); else it must agree with every value (free).
EQUIV_BUDGET ?= 1800
equiv_job = input_paths:| - ['in/ref.v', 'in/ref.v.boxes']| - ['in/net.v', 'in/ref.v.boxes']|\
  verilog_design1_top: '$(1)'|verilog_design2_top: '$(1)'|\
  liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(SLOW_LIB_FILES) $(MACRO_LIB_FILES),'$(lib)'))]|\
  mode: replace|reset: {rst_n: 0}|reset_cycles: 2|golden_x: GOLDEN_X|coarse_cells: true|\
  clock: ['clk']|hints: ['in/stages']|\
  budget_wall_s: $(EQUIV_BUDGET)|report_json: 'report.json'
comma = ,
equiv_cmd = rm -rf $(4) && mkdir -p $(4)/in && cp $(3) $(4)/in/net.v && cp -r $(5) $(4)/in/stages && \
  $(SYNTH_TOOL) ref --top $(1) $(addprefix --lib ,$(SLOW_LIB_FILES) $(MACRO_LIB_FILES)) \
    $(addprefix -D ,$(RTL_DEFINES)) -f $(2) -o $(4)/in/ref.v --findings $(4)/findings.txt \
    > $(4)/ref.log 2>&1 && \
  golden_x=$$(grep -q '^x ' $(4)/findings.txt && echo dont_care || echo free) && \
  echo "$(equiv_job)" | tr '|' '\n' | sed -e 's/^ *- /  - /' -e 's/^ *\([a-z_]\)/\1/' \
    -e "s/GOLDEN_X/$$golden_x/" > $(4)/job.yaml && \
  cd $(4) && $(EQUIV_TOOL) --config job.yaml > equiv.log 2>&1

# VERSIONS
tool-versions:
	@$(SIM_TOOL) --version
	@$(SYNTH_TOOL) --version
	@$(LAYOUT_TOOL) -version
	@$(EQUIV_TOOL) --version

.PHONY: tool-versions
