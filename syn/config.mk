# UNIT
# CRB_UNIT picks the top module. The default is the whole design for make
# synth, and make pnr sets it to one unit per layout.
CRB_UNIT ?= crb_rdc

export DESIGN_NAME = $(CRB_UNIT)
export DESIGN_NICKNAME = $(CRB_UNIT)
export PLATFORM = asap7

CRB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# SOURCES
# The synthesis file list is expanded here, so the flow reads the same files
# as lint and elab. Option lines (+incdir+ and the like) and comments are
# dropped.
CRB_SYN_LIST := $(CRB_ROOT)/rtl/crb_rdc_syn.f
export VERILOG_FILES = $(addprefix $(CRB_ROOT)/,$(filter %.v %.sv,$(shell sed -e 's://.*$$::' -e 's:\#.*$$::' $(CRB_SYN_LIST))))
export VERILOG_INCLUDE_DIRS = $(CRB_ROOT)/rtl/include
export SDC_FILE = $(CRB_ROOT)/syn/crb_rdc.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ABC_AREA = 0
export ADDER_MAP_FILE :=

ifeq ($(CRB_UNIT),crb_rdc)
export SYNTH_HIERARCHICAL = 1

# Every module keeps its boundary, so the cell report has a count per unit.
# The slang frontend names each module after its instance path, so the units
# cannot be listed ahead in SYNTH_KEEP_MODULES.
export SYNTH_MINIMUM_KEEP_SIZE = 0
endif

# UNIT SIZE
# The detector and the FDTS unit are laid out with fewer engines or lanes
# than the product has, because the full units do not fit the memory of the
# layout machine. At three lanes crb_fdts has 74,000 cells, and a run at
# 84,000 ran out of 24 GiB in detailed route, so it is laid out at two,
# where every lane takes the lookahead of the next beat. CRB_VIT_ENGINES and CRB_FDTS_LANES can be raised where
# memory allows.
CRB_VIT_ENGINES ?= 1
CRB_FDTS_LANES ?= 2

ifeq ($(CRB_UNIT),crb_vit)
export VERILOG_TOP_PARAMS = ENGINES $(CRB_VIT_ENGINES)
endif
ifeq ($(CRB_UNIT),crb_fdts)
export VERILOG_TOP_PARAMS = LANES $(CRB_FDTS_LANES)
endif

# FLOORPLAN
# The core is sized from the cell area. Units with many ports for their
# area get a lower utilization, so every port fits on the edge as a pin.
CRB_UTILIZATION_crb_sync = 30
CRB_UTILIZATION_crb_regs = 40
CRB_UTILIZATION_crb_frc = 40
CRB_CORE_UTILIZATION = $(or $(CRB_UTILIZATION_$(CRB_UNIT)),50)

# The RAM wrapper is a row of four 33.25 x 84 um macros with a read mux and
# the falling-edge request registers, so its core is given as a fixed size
# instead, with room below the macros for the buffers of the long port nets.
#
# The reset synchronizer is two flops, whose core by utilization would be
# narrower than one flop and than the 5.4 um pitch of the power straps, so
# it gets a fixed 16.2 x 16.2 um die.
ifeq ($(CRB_UNIT),crb_ram_sp)
export DIE_AREA = 0 0 180 140
export CORE_AREA = 2 2 178 138
else ifeq ($(CRB_UNIT),crb_reset_sync)
export DIE_AREA = 0 0 16.2 16.2
export CORE_AREA = 1.08 1.08 15.12 15.12
else ifneq ($(CRB_UNIT),crb_rdc)
export CORE_UTILIZATION = $(CRB_CORE_UTILIZATION)
endif

ifneq ($(CRB_UNIT),crb_rdc)
export PLACE_DENSITY = 0.60
export POST_FINAL_REPORT_TCL = $(CRB_ROOT)/syn/pnr_corners.tcl
endif

# RAM MACRO
# Only the RAM wrapper holds the macros, so the settings go with the whole
# design and with that unit.
ifneq ($(filter crb_rdc crb_ram_sp,$(CRB_UNIT)),)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
