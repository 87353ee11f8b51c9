BUILD_DIR ?= build
BUILD_ROOT ?= /tmp/thn_flow
THN_BUILD ?= default
THN_UNIT ?= thn_top
export THN_BUILD THN_UNIT
JOBS ?= $(shell nproc)
TESTS ?=
COVERAGE ?= 0
BUILDS := rtl/thn.f rtl/thn_min.f
TOP := thn_top

export TMPDIR := /tmp

ORFS = $(MAKE) -C $(BUILD_ROOT) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(BUILD_ROOT)

.PHONY: lint elab test coverage model formal synth pnr gls mutants mutant-proofs format format-check clean

lint:
	@status=0; for build in $(BUILDS); do \
	  echo "== verilator $$build"; \
	  verilator --lint-only -Wall rtl/lint/verilator.vlt -f $$build --top-module $(TOP) || status=1; \
	  echo "== slang $$build"; \
	  slang -q --error-limit=0 -Werror -f rtl/lint/slang.f -f $$build --top $(TOP) || status=1; \
	done; exit $$status

# Undriven bits reach the netlist as x constants.
UNDRIVEN := ^  connect .*[0-9]+'[01xz-]*x
elab:
	@mkdir -p $(BUILD_DIR); status=0; for build in $(BUILDS); do \
	  name=$$(basename $$build .f); echo "== yosys $$build"; \
	  yosys -q -l $(BUILD_DIR)/elab_$$name.log -p "script syn/elab.ys cells:read; \
	    read_slang -f $$build --top $(TOP) -D THN_ASAP7; script syn/elab.ys check:; \
	    write_rtlil $(BUILD_DIR)/elab_$$name.il" || { \
	    grep -iE "error" $(BUILD_DIR)/elab_$$name.log | head -20; status=1; continue; }; \
	  if grep -qE "$(UNDRIVEN)" $(BUILD_DIR)/elab_$$name.il; then status=1; \
	    grep -E "$(UNDRIVEN)" $(BUILD_DIR)/elab_$$name.il | cut -c1-160 | head -50; \
	    echo "undriven bits above"; fi; \
	done; exit $$status

# With COVERAGE=1 the test builds carry line and covergroup coverage, and
# make coverage merges and checks what that run wrote.
test:
	python3 dv/run_tests.py --build-dir $(BUILD_DIR) --jobs $(JOBS) $(if $(TESTS),--tests $(TESTS)) \
	  $(if $(SEED),--seed $(SEED)) $(if $(filter 1,$(COVERAGE)),--coverage)

# The sources are annotated even when the check fails, to show the misses.
MERGED := $(BUILD_DIR)/coverage/merged_all.dat
coverage:
	@status=0; python3 dv/coverage/report.py --build-dir $(BUILD_DIR) || status=1; \
	if [ -f $(MERGED) ]; then rm -rf $(BUILD_DIR)/coverage/annotated; \
	  verilator_coverage --annotate $(BUILD_DIR)/coverage/annotated $(MERGED) > /dev/null || status=1; \
	fi; exit $$status

model:
	$(MAKE) -C dv/model

formal:
	$(MAKE) -C formal -j $(JOBS)

# Mutant builds share the compiler cache of the test builds, and their logs
# are kept in mutants/ of the build folder.
mutants:
	dv/mutants/run --jobs $(JOBS) --cache-dir $(BUILD_DIR)/ccache --log-dir $(BUILD_DIR)/mutants

mutant-proofs:
	dv/mutants/eqy/run --jobs $(JOBS)

# Synthesis stops at the netlist and leaves BLOCKS empty, so a parent's
# children stay black boxes and are not laid out first. The timing script
# reads the partition tree as a Tcl dictionary of parents and children.
THN_NETLIST = $(BUILD_ROOT)/results/asap7/$(THN_UNIT)_$(THN_BUILD)/base/1_2_yosys.v
include syn/partition.mk
THN_PARENTS = $(patsubst THN_CHILDREN_%,%,$(filter THN_CHILDREN_%,$(.VARIABLES)))
THN_TREE = $(foreach parent,$(THN_PARENTS),$(parent) {$(THN_CHILDREN_$(parent))})
synth: $(FLOW_HOME)/Makefile
	mkdir -p $(BUILD_ROOT)
	$(ORFS) $(THN_NETLIST) BLOCKS=
	THN_NETLIST=$(THN_NETLIST) THN_TREE="$(THN_TREE)" \
	  THN_SDC=$(CURDIR)/syn/constraint.sdc sta -no_splash -exit syn/sta_synth.tcl \
	  | tee $(BUILD_ROOT)/sta_synth.txt | grep -A3 -E "^(worst slack|tns)"

# The layout of a parent takes the netlist of its own logic from make synth
# into <BUILD_ROOT>/own/<parent>. The flow's own synthesis would read each
# child as its timing model, which has none of the parameters that the
# parent passes, and stop at the hierarchy check.
THN_OWN_ROOT = $(BUILD_ROOT)/own
THN_OWN_PARENTS = $(if $(filter 1,$(THN_MACROS)),$(if $(filter thn_top,$(THN_UNIT)),$(THN_PARENTS),$(filter $(THN_UNIT),$(THN_PARENTS))))
pnr: $(FLOW_HOME)/Makefile
	mkdir -p $(BUILD_ROOT)
	$(foreach parent,$(THN_OWN_PARENTS),$(MAKE) synth THN_UNIT=$(parent) THN_MACROS=1 \
	  BUILD_ROOT=$(THN_OWN_ROOT)/$(parent) || exit 1;)
	$(ORFS) all $(if $(THN_OWN_PARENTS),THN_OWN_ROOT=$(THN_OWN_ROOT))

# Gate-level runs take the netlist of make synth on the default build.
# GLS_UNITS puts the flat netlist of each named module in place of its RTL,
# and GLS_PARENTS the netlist of each named parent's own logic, its children
# left as RTL. Each is synthesized into a build root of its own
# (BUILD_ROOT_<module>, or BUILD_ROOT_<parent>_own) unless its netlist is there.
GLS_NETLIST ?= $(BUILD_ROOT)/results/asap7/thn_top_default/base/1_2_yosys.v
GLS_UNITS ?=
GLS_PARENTS ?=
GLS_ROOTS := $(foreach unit,$(GLS_UNITS),$(unit):$(BUILD_ROOT)_$(unit):0) \
             $(foreach unit,$(GLS_PARENTS),$(unit):$(BUILD_ROOT)_$(unit)_own:1)
gls_netlist = $(word 2,$(1))/results/asap7/$(word 1,$(1))_default/base/1_2_yosys.v
gls: $(FLOW_HOME)/Makefile
ifeq ($(strip $(GLS_ROOTS)),)
	dv/gls/run $(GLS_NETLIST) $(BUILD_DIR)
else
	$(foreach root,$(GLS_ROOTS),$(let unit dir macros,$(subst :, ,$(root)),\
	  [ -f $(call gls_netlist,$(unit) $(dir)) ] || $(MAKE) synth THN_BUILD=default \
	  THN_UNIT=$(unit) THN_MACROS=$(macros) BUILD_ROOT=$(dir) || exit 1;))
	dv/gls/run --units $(BUILD_DIR) $(foreach root,$(GLS_ROOTS),$(call gls_netlist,$(subst :, ,$(root))))
endif

$(FLOW_HOME)/Makefile:
	@echo "FLOW_HOME must point to the OpenROAD flow scripts"; exit 1

format:
	verible-verilog-format --inplace rtl/*.sv $$(find dv -name '*.sv')

format-check:
	verible-verilog-format --verify --inplace rtl/*.sv

clean:
	rm -rf $(BUILD_DIR)
