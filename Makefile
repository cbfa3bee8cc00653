# Rimini-IOCB build and checks

SHELL := /bin/bash
BUILDS := large small reduced
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
MUTANT_JOBS ?= $(shell n=$$(( $$(nproc 2>/dev/null || echo 2) / 2 )); [ $$n -lt 1 ] && n=1; echo $$n)
BUILD_DIR := build

export JOBS

# Compiler cache for the Verilator builds
# The mutant runs rebuild unit testbenches that differ in one module, and
# every testbench compiles the same Verilator runtime, so most objects repeat.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: all ci ci-coverage lint elab test test-unit test-reduced test-top coverage model mutants regress synth synth-arrays \
        synth-stat synth-unit synth-timing synth-top-blackbox sta-bottom-up clean \
        $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix test-top-,$(BUILDS))

all: lint test elab

# Lint
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint-$*: verilator -Wall on the design"
	@verilator --lint-only -Wall --top-module rim_top -f rtl/rim_$*.f
	@# Checkers sample the reset in disable iff, which SYNCASYNCNET reports on the design's reset net
	@echo "lint-$*: verilator -Wall on the design with its checkers"
	@verilator --lint-only -Wall -Wno-SYNCASYNCNET --top-module rim_top -f rtl/rim_$*.f -f rtl/rim_checkers.f
	@echo "lint-$*: slang"
	@slang -q --top rim_top -f rtl/rim_$*.f -f rtl/rim_checkers.f
	@echo "lint-$*: clean"

# Elaboration
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab-$*: yosys read_slang"
	@TMPDIR=/tmp BUILD=$* yosys -q -l $(BUILD_DIR)/elab/elab_$*.log -c syn/elab.tcl
	@echo "elab-$*: no latch, loop, undriven or multiply driven net"

# Tests
# Every test model is built with coverage and leaves its data in
# build/coverage/data, which make coverage reads.
include dv/unit/units.mk
include dv/top.mk

# The top-level lists come first, because they take the longest. Run make
# with -j to run the targets side by side.
test: test-top-large test-top-small test-common $(UNIT_TESTS)

test-unit: test-common $(UNIT_TESTS)

# Tests of the reduced build, outside CI
test-reduced: test-top-reduced test-common-ram $(REDUCED_LEAVES)

# Coverage of the last make test
COVERAGE_DATA := $(addprefix build/coverage/data/,$(UNIT_LEAVES) test-top-large test-top-small)

coverage:
	@python3 dv/cover/report.py --out $(BUILD_DIR)/coverage $(COVERAGE_DATA)

# Continuous integration
# The coverage report follows the tests that wrote its data, and everything
# else runs beside them.
ci: mutants ci-coverage elab lint formal

ci-coverage: test
	@$(MAKE) --no-print-directory coverage

# Mutants of the units whose own tests pass
MUTANT_UNITS := axi_in,trk,snp,lbuf,order,req,rd,atom,link,ras
MUTANT_TESTS := link=test-link-small

# The mutant runs build without coverage and stop at the first failing test
mutants:
	@RIM_COVERAGE=0 RIM_STOP_ON_FAIL=1 python3 dv/mutants/run_mutants.py --units $(MUTANT_UNITS) --test-of $(MUTANT_TESTS) \
	  --jobs $(MUTANT_JOBS)

include dv/formal/formal.mk

# Random stress on many seeds per build, outside CI
# JOBS counts parallel simulations here, two unless you give it. BUILDS on
# the command line names the builds here, Large and Small without it, because
# the BUILDS of lint and elab also holds the reduced build.
SEEDS ?= 10
REGRESS_JOBS = $(if $(filter command line environment,$(origin JOBS)),$(JOBS),2)
REGRESS_BUILDS = $(if $(filter command line,$(origin BUILDS)),$(BUILDS),large small)

regress:
	@SEEDS=$(SEEDS) JOBS=$(REGRESS_JOBS) BUILDS="$(REGRESS_BUILDS)" PLUSARGS="$(PLUSARGS)" dv/regress.sh

# Protocol models, outside CI
model:
	@$(MAKE) --no-print-directory -C model

# Synthesis and two-corner timing on ASAP7, outside CI
SYNTH_BUILDS ?= small
SYNTH_UNITS ?= snp order trk req lbuf rd atom axi_in link ras
SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             WORK_HOME=$(CURDIR)/$(SYNTH_DIR) RIM_ROOT=$(CURDIR) RIM_BUILD=$(RIM_BUILD) RIM_UNIT=$(RIM_UNIT)
SYNTH_RUN = $(SYNTH_DIR)/rim_$(RIM_BUILD)_$(RIM_UNIT)
SYNTH_REPORTS = $(CURDIR)/$(SYNTH_DIR)/reports/asap7/rim_$(RIM_BUILD)_$(RIM_UNIT)/base
SYNTH_NETLIST = $(CURDIR)/$(SYNTH_DIR)/results/asap7/rim_$(RIM_BUILD)_$(RIM_UNIT)/base/1_2_yosys.v

# Record the commit that was read, marked dirty when the RTL had local changes
RECORD_COMMIT = commit=$$(git rev-parse --short=7 HEAD 2>/dev/null || echo unknown); \
  git diff --quiet HEAD -- rtl 2>/dev/null || commit=$$commit-dirty; \
  echo $$commit

synth:
	@mkdir -p $(SYNTH_DIR)
	@for build in $(SYNTH_BUILDS); do \
	  for unit in $(SYNTH_UNITS); do \
	    $(MAKE) --no-print-directory synth-unit RIM_BUILD=$$build RIM_UNIT=$$unit || true; \
	  done; \
	done
	@python3 syn/report.py $(SYNTH_DIR) $(SYNTH_BUILDS) -- $(SYNTH_UNITS)

# Quick check for inferred arrays over the flow's limit, before a long run
synth-arrays:
	@mkdir -p $(SYNTH_DIR)
	@failed=0; \
	for build in $(SYNTH_BUILDS); do \
	  for unit in $(SYNTH_UNITS); do \
	    echo "synth-arrays: rim_$$unit, $$build build"; \
	    RIM_BUILD=$$build RIM_UNIT=$$unit yosys -q -l $(SYNTH_DIR)/arrays_$${build}_$$unit.log \
	      -c syn/arrays.tcl > /dev/null 2>&1 || failed=$$((failed + 1)); \
	    grep '^arrays: .*over' $(SYNTH_DIR)/arrays_$${build}_$$unit.log || \
	      echo "synth-arrays: rim_$$unit did not finish, see $(SYNTH_DIR)/arrays_$${build}_$$unit.log"; \
	  done; \
	done; \
	echo "synth-arrays: $$failed runs failed"; \
	[ $$failed -eq 0 ]

# Word-level size of each module before mapping, with its heaviest source lines
synth-stat:
	@mkdir -p $(SYNTH_DIR)
	@for build in $(SYNTH_BUILDS); do \
	  for unit in $(SYNTH_UNITS); do \
	    echo "synth-stat: rim_$$unit, $$build build"; \
	    stem=$(SYNTH_DIR)/stat_$${build}_$$unit; \
	    RIM_BUILD=$$build RIM_UNIT=$$unit RIM_JSON=$$stem.json yosys -q -l $$stem.log -c syn/stat.tcl > /dev/null || \
	      { echo "synth-stat: rim_$$unit did not finish, see $$stem.log"; exit 1; }; \
	    python3 syn/stat.py $$stem.json > $$stem.txt || exit 1; \
	    sed -n '2,/^all /p' $$stem.txt; \
	    echo "synth-stat: source lines in $$stem.txt"; \
	  done; \
	done

synth-unit:
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_REPORTS)/sta_*.txt $(SYNTH_REPORTS)/rtl_commit.txt
	@echo "synth: rim_$(RIM_UNIT), $(RIM_BUILD) build, log in $(SYNTH_RUN).log"
	@mkdir -p $(SYNTH_REPORTS)
	@# Start again when SYNTH_HIERARCHICAL differs from the netlist's, because the
	@# flow does not see that as a change. Runs that left no record were flat.
	@[ ! -f $(SYNTH_NETLIST) ] || \
	  [ "$$(cat $(SYNTH_REPORTS)/hierarchical.txt 2>/dev/null || echo 0)" = $(or $(SYNTH_HIERARCHICAL),0) ] || \
	  { echo "synth: rim_$(RIM_UNIT), hierarchy changed, synthesizing again"; $(SYNTH_FLOW) clean_synth > /dev/null; }
	@echo $(or $(SYNTH_HIERARCHICAL),0) > $(SYNTH_REPORTS)/hierarchical.txt
	@$(RECORD_COMMIT) > $(SYNTH_REPORTS)/rtl_commit.txt
	@$(SYNTH_FLOW) synth > $(SYNTH_RUN).log 2>&1 || { echo "synth: rim_$(RIM_UNIT) failed"; exit 1; }
	@$(MAKE) --no-print-directory synth-timing RIM_BUILD=$(RIM_BUILD) RIM_UNIT=$(RIM_UNIT)

synth-timing:
	@rm -f $(SYNTH_REPORTS)/sta_*.txt
	@echo "synth: rim_$(RIM_UNIT), setup at the slow corner and hold at the fast corner"
	@$(STA_RUN) RIM_NETLIST=$(CURDIR)/$(SYNTH_DIR)/results/asap7/rim_$(RIM_BUILD)_$(RIM_UNIT)/base/1_2_yosys.v \
	  RIM_REPORTS=$(SYNTH_REPORTS) RIM_DESIGN=rim_$(RIM_UNIT) \
	  sta -exit -no_init syn/sta.tcl > $(SYNTH_RUN)_sta.log 2>&1 || { echo "synth: rim_$(RIM_UNIT) timing failed"; exit 1; }
	@grep '^sta: .*slack' $(SYNTH_RUN)_sta.log
	@echo "synth: rim_$(RIM_UNIT), hold repair at the fast corner"
	@$(STA_RUN) $(HOLD_RUN) RIM_NETLIST=$(CURDIR)/$(SYNTH_DIR)/results/asap7/rim_$(RIM_BUILD)_$(RIM_UNIT)/base/1_2_yosys.v \
	  RIM_REPORTS=$(SYNTH_REPORTS) RIM_DESIGN=rim_$(RIM_UNIT) \
	  openroad -exit -no_init syn/hold_repair.tcl > $(SYNTH_RUN)_hold.log 2>&1 || { echo "synth: rim_$(RIM_UNIT) hold repair failed"; exit 1; }
	@grep '^hold: .*after repair' $(SYNTH_RUN)_hold.log

# Two-corner timing with the libraries of the flow configuration
STA_RUN = RIM_SDC=$(CURDIR)/syn/constraints.sdc \
  RIM_WC_LIBS="$$($(SYNTH_FLOW) -s print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')" \
  RIM_BC_LIBS="$$($(SYNTH_FLOW) -s print-BC_LIB_FILES 2>/dev/null | sed -n 's/^BC_LIB_FILES: //p')"

# Cell abstracts and the cells the layout flow may not use, for hold repair
HOLD_RUN = RIM_TECH_LEF="$$($(SYNTH_FLOW) -s print-TECH_LEF 2>/dev/null | sed -n 's/^TECH_LEF: //p')" \
  RIM_SC_LEF="$$($(SYNTH_FLOW) -s print-SC_LEF 2>/dev/null | sed -n 's/^SC_LEF: //p')" \
  RIM_MACRO_LEFS="$$($(SYNTH_FLOW) -s print-ADDITIONAL_LEFS 2>/dev/null | sed -n 's/^ADDITIONAL_LEFS: //p')" \
  RIM_DONT_USE="$$($(SYNTH_FLOW) -s print-DONT_USE_CELLS 2>/dev/null | sed -n 's/^DONT_USE_CELLS: //p')"

# Bottom-up timing of rim_top, outside CI
# The glue of rim_top is synthesized with the ten units as black boxes, and
# OpenSTA times it together with the netlists of the units' own runs, which
# BOTTOM_UP_DIR holds (the synthesis folder by default).
BOTTOM_UP_BUILD ?= small
BOTTOM_UP_UNITS := axi_in trk snp lbuf order req rd atom link ras
BOTTOM_UP_DIR ?= $(SYNTH_DIR)
BLACKBOX_NAME = rim_$(BOTTOM_UP_BUILD)_top_blackbox
BLACKBOX_REPORTS = $(CURDIR)/$(SYNTH_DIR)/reports/asap7/$(BLACKBOX_NAME)/base
BLACKBOX_NETLIST = $(SYNTH_DIR)/results/asap7/$(BLACKBOX_NAME)/base/1_2_yosys.v
BOTTOM_UP_TOP ?= $(BLACKBOX_NETLIST)
BOTTOM_UP_REPORTS = $(SYNTH_DIR)/bottom_up_$(BOTTOM_UP_BUILD)

synth-top-blackbox: RIM_BUILD = $(BOTTOM_UP_BUILD)
synth-top-blackbox: RIM_UNIT = top
synth-top-blackbox:
	@mkdir -p $(BLACKBOX_REPORTS)
	@echo "synth-top-blackbox: rim_top with the units as black boxes, $(BOTTOM_UP_BUILD) build, log in $(SYNTH_DIR)/$(BLACKBOX_NAME).log"
	@$(RECORD_COMMIT) > $(BLACKBOX_REPORTS)/rtl_commit.txt
	@# Stop at the netlist, because the flow cannot load a netlist with black boxes
	@$(SYNTH_FLOW) RIM_BLACKBOX=1 $(CURDIR)/$(BLACKBOX_NETLIST) > $(SYNTH_DIR)/$(BLACKBOX_NAME).log 2>&1 || \
	  { echo "synth-top-blackbox: failed"; exit 1; }
	@echo "synth-top-blackbox: netlist in $(BOTTOM_UP_TOP)"

sta-bottom-up: RIM_BUILD = $(BOTTOM_UP_BUILD)
sta-bottom-up: RIM_UNIT = top
sta-bottom-up:
	@mkdir -p $(BOTTOM_UP_REPORTS)
	@$(STA_RUN) python3 syn/bottom_up.py --build $(BOTTOM_UP_BUILD) --top $(BOTTOM_UP_TOP) \
	  --units-dir $(BOTTOM_UP_DIR) --reports $(BOTTOM_UP_REPORTS) -- $(BOTTOM_UP_UNITS)

include syn/pnr.mk
include dv/netlist/netlist_top.mk

clean:
	rm -rf $(BUILD_DIR)
