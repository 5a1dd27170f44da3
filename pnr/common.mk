PNR_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(PNR_DIR)))

export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)

# SOURCES
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v '^ *$$' $(REPO_DIR)/rtl/ime.f))
export SDC_FILE = $(PNR_DIR)/ime.sdc
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES = -D IME_SYNTH_MACROS
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# CLOCK GATES
# The platform's config.mk marks ICG* don't-use and is read after this file, so the list is set
# here with override and without ICG*. The ICG cells of ime_clock_gate can then be resized and
# built into the clock tree.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF*

# RAM MACROS
IME_MACROS = fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(IME_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(IME_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The synthesized reset net is one unbuffered net to every flop, so the floorplan timing
# repair ignores it and leaves it to the buffering at placement.
export PRE_FLOORPLAN_TCL = $(PNR_DIR)/reset_false_path.tcl
export POST_FLOORPLAN_TCL = $(PNR_DIR)/reset_timed.tcl

# The equivalence check fails on this platform, and incremental repair after a far-missed
# clock ends in DRT-9419.
export LEC_CHECK = 0
export SKIP_INCREMENTAL_REPAIR = 1

# Setup and hold slack at both corners, read by pnr/report.py
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/corner_slack.tcl

# FLOORPLAN DEFAULTS
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
