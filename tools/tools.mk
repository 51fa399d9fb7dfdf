SIM_TOOL = poppy
SYNTH_TOOL = gatesyn
LAYOUT_TOOL = laypnr
EQUIV_TOOL = eqcheck
REQUIRED_TOOLS += $(SIM_TOOL) $(SYNTH_TOOL)

# SIMULATION
# $(call sim_cmd,FILE_LIST,TOP,SEED)
# One thread a run, because make already runs one simulation per core.
sim_cmd = $(SIM_TOOL) sim --threads 1 --timescale 1ns/1ps -f $(1) --top $(2) --seed $(3) +seed=$(3)

# $(call sim_build_cmd,FILE_LIST,TOP) compiles and elaborates without running
sim_build_cmd = $(SIM_TOOL) sim --lint-only --timescale 1ns/1ps -f $(1) --top $(2)

# ELABORATION CHECK
# $(call elab_cmd,TOP,FILE_LIST)
elab_cmd = $(SYNTH_TOOL) lint --top $(1) --rules chip --no-latches $(addprefix -D ,$(RTL_DEFINES)) \
  $(addprefix --ours ,$(ELAB_TRUSTED)) $(addprefix --blackbox ,$(ELAB_BLACKBOXES)) -f $(2)

# SYNTHESIS
# $(call synth_cmd,TOP,FILE_LIST,OUT_DIR)
synth_cmd = SYNTH_TOP=$(1) SYNTH_LIST=$(2) SYNTH_OUT=$(3) SYNTH_SDC=$(SDC) SYNTH_DEFINES="$(RTL_DEFINES)" \
  SYNTH_LIBS="$(SLOW_LIB_FILES)" SYNTH_MACRO_LIBS="$(MACRO_LIB_FILES)" \
  SYNTH_DONT_USE="$(DONT_USE_CELLS)" SYNTH_THREADS=$(JOBS) \
  $(SYNTH_TOOL) tools/synth.tcl

# VERSIONS
tool-versions:
	@$(SIM_TOOL) --version
	@$(SYNTH_TOOL) --version
	@$(LAYOUT_TOOL) -version
	@$(EQUIV_TOOL) --version

.PHONY: tool-versions
