# Rimini-IOCB build and checks

SHELL := /bin/bash
BUILDS := large small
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

.PHONY: all lint elab test test-unit test-top model mutants synth synth-unit clean \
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
elab:
	@$(MAKE) --no-print-directory -j2 $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab-$*: yosys read_slang"
	@TMPDIR=/tmp BUILD=$* yosys -q -l $(BUILD_DIR)/elab/elab_$*.log -c syn/elab.tcl
	@echo "elab-$*: no latch, loop, undriven or multiply driven net"

# Tests
include dv/unit/common/Makefile.inc
include dv/unit/units.mk

# The common tests share one Verilator runtime build, so they run one at a time
TEST_JOBS ?= 4

test:
	@$(MAKE) --no-print-directory test-common
	@$(MAKE) --no-print-directory -j$(TEST_JOBS) $(UNIT_TESTS) test-top-large test-top-small

test-unit:
	@$(MAKE) --no-print-directory test-common
	@$(MAKE) --no-print-directory -j$(TEST_JOBS) $(UNIT_TESTS)

include dv/top.mk

# Mutants of the units whose own tests pass
MUTANT_UNITS := axi_in,trk,snp,lbuf,order,req,rd,atom,link,ras
MUTANT_TESTS := link=test-link-small

mutants:
	@python3 dv/mutants/run_mutants.py --units $(MUTANT_UNITS) --test-of $(MUTANT_TESTS) \
	  --jobs $(MUTANT_JOBS)

# Protocol models, outside CI
model:
	@$(MAKE) --no-print-directory -C model

# Unit synthesis and slow-corner timing on ASAP7, outside CI
SYNTH_BUILDS ?= small
SYNTH_UNITS ?= snp order trk req lbuf rd atom axi_in link ras
SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             WORK_HOME=$(CURDIR)/$(SYNTH_DIR) RIM_ROOT=$(CURDIR) RIM_BUILD=$(RIM_BUILD) RIM_UNIT=$(RIM_UNIT)
SYNTH_RUN = $(SYNTH_DIR)/rim_$(RIM_BUILD)_$(RIM_UNIT)
SYNTH_REPORTS = $(CURDIR)/$(SYNTH_DIR)/reports/asap7/rim_$(RIM_BUILD)_$(RIM_UNIT)/base

synth:
	@mkdir -p $(SYNTH_DIR)
	@for build in $(SYNTH_BUILDS); do \
	  for unit in $(SYNTH_UNITS); do \
	    $(MAKE) --no-print-directory synth-unit RIM_BUILD=$$build RIM_UNIT=$$unit || true; \
	  done; \
	done
	@python3 syn/report.py $(SYNTH_DIR) $(SYNTH_BUILDS) -- $(SYNTH_UNITS)

synth-unit:
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_REPORTS)/sta_*.txt
	@echo "synth: rim_$(RIM_UNIT), $(RIM_BUILD) build, log in $(SYNTH_RUN).log"
	@$(SYNTH_FLOW) synth > $(SYNTH_RUN).log 2>&1 || { echo "synth: rim_$(RIM_UNIT) failed"; exit 1; }
	@echo "synth: rim_$(RIM_UNIT), slow-corner timing"
	@RIM_RESULTS=$(CURDIR)/$(SYNTH_DIR)/results/asap7/rim_$(RIM_BUILD)_$(RIM_UNIT)/base \
	  RIM_REPORTS=$(SYNTH_REPORTS) RIM_DESIGN=rim_$(RIM_UNIT) RIM_SDC=$(CURDIR)/syn/constraints.sdc \
	  RIM_LIBS="$$($(SYNTH_FLOW) -s print-LIB_FILES 2>/dev/null | sed -n 's/^LIB_FILES: //p')" \
	  sta -exit -no_init syn/sta.tcl > $(SYNTH_RUN)_sta.log 2>&1 || { echo "synth: rim_$(RIM_UNIT) timing failed"; exit 1; }

include syn/pnr.mk

clean:
	rm -rf $(BUILD_DIR)
