SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
include $(SYN_DIR)/asap7.mk
export PLATFORM_DIR

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SRAM MACROS
export ADDITIONAL_LEFS = $(MACRO_LEF_FILES)
export ADDITIONAL_LIBS = $(MACRO_LIB_FILES)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
# Units laid out alone carry the wide buses of the top as pins. Pins take every track of M4
# and M5, and a unit with many pins gets a lower utilization to leave room for them.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
PNR_UTILIZATION_jun_rxreq = 20
PNR_UTILIZATION_jun_tx = 5
PNR_UTILIZATION_jun_pass = 1.5
PNR_UTILIZATION_jun_ras = 20
PNR_UTILIZATION_jun_hn_errors = 8
PNR_UTILIZATION_jun_snp = 30
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION_$(PNR_TOP)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
# jun_slc_data's return registers drive the fill port through the bank and beat selects, the SECDED
# correction and the byte parity, and at 0.50 its placement left that path 206 ps short of
# the output budget at WC. At 0.40 the same RTL met.
PNR_DENSITY_jun_slc_data = 0.40
export PLACE_DENSITY = $(or $(PNR_DENSITY),$(PNR_DENSITY_$(PNR_TOP)),0.50)

# TIMING REPAIR
# jun_slc_data's port delays follow a register whose clock arrives about 90 ps before
# that of some input registers, and a 20 ps margin left 6 ps of hold short at WC after
# routing, so its hold repair aims higher.
PNR_HOLD_MARGIN_jun_slc_data = 40
export HOLD_SLACK_MARGIN = $(or $(PNR_HOLD_MARGIN_$(PNR_TOP)),20)
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100

# REPORTS
# Slack of each corner, routed nets and the router's DRC count, for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_corners.tcl
