# DESIGN
export DESIGN_NAME = crb_rdc
export DESIGN_NICKNAME = crb_rdc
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
export SYNTH_HIERARCHICAL = 1

# Every module keeps its boundary, so the cell report has a count per unit.
# The slang frontend names each module after its instance path, so the units
# cannot be listed ahead in SYNTH_KEEP_MODULES.
export SYNTH_MINIMUM_KEEP_SIZE = 0

# RAM MACRO
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
