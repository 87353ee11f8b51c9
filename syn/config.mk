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
# drives beyond its ports. With its children as black boxes the top is a
# partition too, and the flow cannot keep modules around black boxes.
export SYNTH_HIERARCHICAL ?= $(if $(filter thn_top,$(THN_UNIT)),$(if $(filter 1,$(THN_MACROS)),0,1),0)

# HIERARCHY
include $(THN_ROOT)/syn/partition.mk

THN_MACROS ?= 0
ifeq ($(THN_MACROS),1)
export SYNTH_BLACKBOXES = $(THN_CHILDREN_$(THN_UNIT))
export BLOCKS = $(SYNTH_BLACKBOXES)
export SYNTH_CANONICALIZE_TCL = $(THN_ROOT)/syn/blackbox.tcl
endif

# MACROS
THN_RAM_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
               $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
THN_RAM_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
               $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LEFS = $(THN_RAM_LEFS)
export ADDITIONAL_LIBS = $(THN_RAM_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CHILD MODELS
# A child laid out with CORNERS writes <child>_WC.lib and <child>_BC.lib, but
# the flow adds <child>_typ.lib, which is never written, to the parent's
# libraries. The parent replaces that list, so that synthesis reads the slow
# model and each corner reads its own. Make builds both with the child's LEF.
ifneq ($(BLOCKS),)
FLOW_VARIANT ?= base
THN_CHILD_MODELS = $(foreach child,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(child)/$(FLOW_VARIANT)/$(child))
override export ADDITIONAL_LIBS = $(THN_RAM_LIBS) $(THN_CHILD_MODELS:=_WC.lib)
$(THN_CHILD_MODELS:=_WC.lib): %_WC.lib: %.lef
$(THN_CHILD_MODELS:=_BC.lib): %_BC.lib: %.lef

# The netlist of a parent's own logic comes from make synth, run by make pnr
# before the layout with the children as black boxes.
ifneq ($(THN_OWN_ROOT),)
export SYNTH_NETLIST_FILES = $(THN_OWN_ROOT)/$(THN_UNIT)/results/$(PLATFORM)/$(THN_UNIT)_$(THN_BUILD)/base/1_2_yosys.v
endif

# The platform's power grid for a parent has a ring on M5 and M6, which needs
# about 1.7 um between core and die, where the flow leaves 1 um by default.
export CORE_MARGIN = 2

# CHILD VIEWS
# The flow's abstract of a child blocks M7 over the whole child, because a
# leaf routes a few short wires on M7, and the parent grid then cannot reach
# the M6 power pins below (PDN-0006). The parent reads instead a view of each
# child with the real shapes above its power pins, written from the routed
# child (see child_view.tcl), and its grid connects to the pins from M7 (see
# pdn_parent.tcl).
THN_VIEW_DIR = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)/$(FLOW_VARIANT)/views
THN_CHILD_VIEWS = $(foreach child,$(BLOCKS),$(THN_VIEW_DIR)/$(child).lef)
override export ADDITIONAL_LEFS = $(THN_RAM_LEFS) $(THN_CHILD_VIEWS)
define THN_VIEW_RULE
$(THN_VIEW_DIR)/$(1).lef: $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(1)/$(FLOW_VARIANT)/$(1).lef
	mkdir -p $$(@D)
	THN_CHILD_ODB=$$(<D)/6_final.odb THN_VIEW=$$@ $$(OPENROAD_CMD) $(THN_ROOT)/syn/child_view.tcl
endef
$(foreach child,$(BLOCKS),$(eval $(call THN_VIEW_RULE,$(child))))
export PDN_TCL = $(THN_ROOT)/syn/pdn_parent.tcl

# In thn_apply the default displacement of detailed placement left 14 port
# and repeater buffers without a legal site beside the children. With 300 um
# by 60 um every cell was placed, in 45 minutes.
export DETAIL_PLACEMENT_ARGS = -max_displacement {300 60}

# Leaves route up to M7. Each parent routes one layer above its children so
# that its nets can cross them.
export MAX_ROUTING_LAYER = $(if $(filter thn_top,$(THN_UNIT)),M9,M8)
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(THN_RAM_LIBS) $(if $(BLOCKS),$(THN_CHILD_MODELS:=_WC.lib))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(THN_RAM_LIBS) $(if $(BLOCKS),$(THN_CHILD_MODELS:=_BC.lib))

# FLOORPLAN
# A partition with many ports per cell needs a lower utilization, so that its
# pins fit on the die edge. thn_cmp has about 4,800 ports. thn_lvl has 3,636
# ports, which need a die perimeter of about 350 um, and at 40% its die gave
# 254 um. At 17% (1,500 um2 of cells) the die is about 96 um square, with
# 3,932 pin slots. thn_regs has 4,164 ports, which need a perimeter of
# 400 um, and at 40% its die gave 301 um. The parent thn_apply has 13,254
# ports, which need about 1,275 um, and its die holds about 22,300 um2 of
# cells with its children, which is 22%. A module that would need less than
# 10% is laid out with its parent (see partition.mk).
THN_UTILIZATION_thn_apply = 20
THN_UTILIZATION_thn_cmp = 30
THN_UTILIZATION_thn_fsp = 25
THN_UTILIZATION_thn_lvl = 17
THN_UTILIZATION_thn_regs = 20
export CORE_UTILIZATION ?= $(or $(THN_UTILIZATION_$(THN_UNIT)),40)
export PLACE_DENSITY = 0.55

# SRAM OF THN_FSP
# The 256x256 SRAM blocks M1 to M4 and has its 524 pins on every M4 track of
# one 84 um edge. The macro placer put it 2 um from the left die edge, where
# the ports are on M4 and cannot pass it. It is placed by hand in the lower
# left corner (see place_fsp.tcl), 84 um high and 33 um wide, and the ports
# are kept off the die edges behind it. The die is enlarged to 25% for the
# 2,994 ports, and 6 um beside the SRAM are kept free of cells and power
# stripes for the pin wires to turn.
ifeq ($(THN_UNIT),thn_fsp)
export MACRO_PLACEMENT_TCL = $(THN_ROOT)/syn/place_fsp.tcl
export MACRO_ROWS_HALO_X = 6
export PLACE_PINS_ARGS = -exclude left:0-92 -exclude bottom:0-42
endif

# CLOCK TREE
# Ideal clock latency in ps until the tree is built. The ports are then timed
# against the tree measured at one register of the partition, at each corner
# (see the constraints), so the figure no longer stands for the neighbour.
export THN_TREE_LATENCY ?= 40

# TIMING REPAIR
# Hold is repaired to 10 ps above zero, because detailed routing took up to
# 3.7 ps from the hold slack that repair had left at the fast corner.
export HOLD_SLACK_MARGIN ?= 10
