FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM

# STANDARD CELLS
# RVT only, as in the platform's default build.
asap7_libs = $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_$(1)_nldm_211120.lib.gz \
  INVBUF_RVT_$(1)_nldm_220122.lib.gz \
  OA_RVT_$(1)_nldm_211120.lib.gz \
  SEQ_RVT_$(1)_nldm_220123.lib \
  SIMPLE_RVT_$(1)_nldm_211120.lib.gz)
SLOW_LIB_FILES = $(call asap7_libs,SS)
FAST_LIB_FILES = $(call asap7_libs,FF)

DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# SRAM MACROS
# The fake macros come with one typical Liberty view each and no slow or fast
# variant, so both corners time them with that view.
MACRO_NAMES = $(sort $(basename $(notdir \
  $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib $(ASAP7_LIB_DIR)/fakeregfile_*.lib))))
MACRO_LIB_FILES = $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(MACRO_NAMES)))
MACRO_LEF_FILES = $(addprefix $(PLATFORM_DIR)/lef/,$(addsuffix .lef,$(MACRO_NAMES)))

# CELL MODELS
# Simulation views of the RVT cells, and empty modules for the physical-only cells
CELL_MODEL_FILES = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) $(PLATFORM_DIR)/verilog/stdcell/empty.v
