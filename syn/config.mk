THN_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
THN_BUILD ?= default
THN_UNIT ?= thn_top

# PARTITION
# The whole block is synthesized and timed as thn_top. Layout takes one
# partition at a time (THN_UNIT), with these constraints and settings.
export PLATFORM = asap7
export DESIGN_NAME = $(THN_UNIT)
export DESIGN_NICKNAME = $(THN_UNIT)_$(THN_BUILD)

export VERILOG_FILES = $(addprefix $(THN_ROOT)/,$(shell grep '\.sv$$' $(THN_ROOT)/rtl/thn.f))
export VERILOG_DEFINES = -D THN_ASAP7
export SDC_FILE = $(THN_ROOT)/syn/constraint.sdc

# A unit takes only the parameters it declares, and slang ignores the others.
ifeq ($(THN_BUILD),min)
export VERILOG_TOP_PARAMS = NUM_RANKS 1 PER_BIT_DESKEW 0 INBAND_TRACKING 0
endif

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# The top keeps every module above the platform's keep size, so its report
# gives cells and area per unit. A partition is synthesized flat, as it is
# laid out, because a kept module is mapped without the load of the nets it
# drives beyond its ports.
export SYNTH_HIERARCHICAL ?= $(if $(filter thn_top,$(THN_UNIT)),1,0)

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# A partition with many ports per cell (thn_cmp has about 4,800) needs a
# lower utilization, so that its pins fit on the die edge.
export CORE_UTILIZATION ?= $(if $(filter thn_cmp,$(THN_UNIT)),30,40)
export PLACE_DENSITY = 0.55

# CLOCK TREE
# Expected clock tree latency at a neighbouring partition's flops, in ps, used
# by the port constraints. thn_cmp spreads 5,100 sinks over a die sized by its
# pins and has a deeper tree than the other partitions.
export THN_TREE_LATENCY ?= $(if $(filter thn_cmp,$(THN_UNIT)),250,150)
