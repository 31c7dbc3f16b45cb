# Medway-SF flow configuration for ASAP7

# Build, unit and RTL snapshot
MSF_BUILD ?= large
MSF_UNIT ?= top
MSF_RTL_DIR ?= build/synth/rtl

# Parameters that msf_top passes to each unit
MSF_PARAMS_top = NUM_LAYERS NUM_STRIPS NUM_PORTS NUM_SLOPES NUM_BINS NUM_SEGMENTS LINK_W HB_SLOTS
MSF_PARAMS_intake_port = NUM_LAYERS NUM_STRIPS
MSF_PARAMS_merge = NUM_LAYERS NUM_STRIPS NUM_PORTS
MSF_PARAMS_voter = NUM_LAYERS NUM_STRIPS NUM_SLOPES NUM_BINS
MSF_PARAMS_hitbuf = NUM_LAYERS NUM_STRIPS HB_SLOTS
MSF_PARAMS_collector = NUM_LAYERS NUM_SLOPES NUM_BINS NUM_SEGMENTS
MSF_PARAMS_fitter = NUM_LAYERS NUM_STRIPS NUM_SLOPES NUM_BINS NUM_SEGMENTS LINK_W HB_SLOTS
MSF_PARAMS_framer = NUM_LAYERS NUM_STRIPS NUM_PORTS NUM_SLOPES NUM_BINS NUM_SEGMENTS LINK_W
MSF_PARAMS_config = NUM_LAYERS NUM_STRIPS NUM_PORTS NUM_SLOPES
MSF_PARAMS_counter_events = NUM_PORTS
MSF_BUILD_PARAMS := $(shell sed -n 's/^-G\([A-Z_]*\)=\([0-9]*\)$$/\1=\2/p' $(MSF_RTL_DIR)/msf_$(MSF_BUILD).f)

# Design
export PLATFORM = asap7
ifeq ($(MSF_UNIT),top)
export DESIGN_NAME = msf_top
export DESIGN_NICKNAME = msf_$(MSF_BUILD)
else
export DESIGN_NAME = msf_$(MSF_UNIT)
export DESIGN_NICKNAME = msf_$(MSF_UNIT)_$(MSF_BUILD)
endif
export VERILOG_FILES := $(patsubst rtl/%,$(MSF_RTL_DIR)/%,$(shell grep -h '\.v$$' $(MSF_RTL_DIR)/msf_large.f))
export VERILOG_INCLUDE_DIRS = $(MSF_RTL_DIR)
export VERILOG_DEFINES = -DMSF_ASAP7_MACROS
# Lay out the last intake port, whose mask reads add the port's layer base
MSF_NUM_PORTS := $(patsubst NUM_PORTS=%,%,$(filter NUM_PORTS=%,$(MSF_BUILD_PARAMS)))
MSF_EXTRA_PARAMS_intake_port = PORT_INDEX $(shell expr $(MSF_NUM_PORTS) - 1)
export VERILOG_TOP_PARAMS := $(subst =, ,$(filter $(addsuffix =%,$(MSF_PARAMS_$(MSF_UNIT))),$(MSF_BUILD_PARAMS))) \
                             $(MSF_EXTRA_PARAMS_$(MSF_UNIT))
export SDC_FILE = syn/constraints.sdc

# Register file macros behind msf_ram_1r1w
MSF_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MSF_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MSF_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners, slow first
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = syn/keep_units.tcl

# Keep only the units marked by syn/keep_units.tcl. The threshold is set
# above any module so that no other module keeps its hierarchy.
export SYNTH_MINIMUM_KEEP_SIZE = 100000000

# The strip masks and offsets are read on several ports or in full every
# cycle, so they stay in flops. With check bits the offsets hold 19,456 bits,
# more than one macro.
export SYNTH_MEMORY_MAX_BITS = 32768

# Floorplan
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2

# Repair every failing endpoint. Hold is repaired against global-route
# parasitics, so a 20 ps margin keeps it positive after extraction.
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 20

# Keep 100 ps of setup slack through the repairs after the clock tree and
# after global routing. The port delays are set against the ideal clock
# while the flops see the clock tree's insertion delay, so every input path
# needs a few hundred ps of hold buffers. Without the margin the hold repair
# spends the setup slack of the input paths down to a few ps, which the
# routed parasitics then turn negative.
export SETUP_SLACK_MARGIN = 100

export NUM_CORES ?= $(shell nproc)
