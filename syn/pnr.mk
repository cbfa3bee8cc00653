# Unit layout and netlist tests on ASAP7, outside CI

PNR_BUILD ?= small
PNR_UNITS ?= ras link
PNR_CORES ?= 2

# Give PNR_DIR on the command line to test the netlists of a run made in another clone
PNR_DIR := $(BUILD_DIR)/pnr

# Lower the utilization of a unit whose pins do not fit on the die edge. At
# the shared 40% the die edge of rim_link is too short for its 3,402 pins, so
# its die is grown until the edge is long enough.
PNR_UTILIZATION_link := 22

PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
           WORK_HOME=$(abspath $(PNR_DIR)) RIM_ROOT=$(CURDIR) RIM_BUILD=$(PNR_BUILD) RIM_UNIT=$(RIM_UNIT) \
           NUM_CORES=$(PNR_CORES) \
           $(if $(PNR_UTILIZATION_$(RIM_UNIT)),CORE_UTILIZATION=$(PNR_UTILIZATION_$(RIM_UNIT)))
PNR_RUN = $(PNR_DIR)/rim_$(PNR_BUILD)_$(RIM_UNIT)
PNR_RESULTS = $(abspath $(PNR_DIR))/results/asap7/rim_$(PNR_BUILD)_$(RIM_UNIT)/base
PNR_REPORTS = $(abspath $(PNR_DIR))/reports/asap7/rim_$(PNR_BUILD)_$(RIM_UNIT)/base

NETLIST_UNITS ?= $(PNR_UNITS)

.PHONY: pnr pnr-unit pnr-check test-netlist test-netlist-reset

# Layout of each unit, then the table
pnr:
	@mkdir -p $(PNR_DIR)
	@failed=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit RIM_UNIT=$$unit || failed=1; \
	done; \
	python3 syn/pnr_summary.py $(PNR_DIR) $(PNR_BUILD) $(PNR_UNITS) || failed=1; \
	[ $$failed -eq 0 ]

pnr-unit:
	@mkdir -p $(PNR_DIR) $(PNR_REPORTS)
	@rm -f $(PNR_REPORTS)/pnr_*.txt $(PNR_REPORTS)/rtl_commit.txt
	@# Record the commit that was read, marked dirty when the RTL had local changes
	@commit=$$(git rev-parse --short=7 HEAD 2>/dev/null || echo unknown); \
	  git diff --quiet HEAD -- rtl 2>/dev/null || commit=$$commit-dirty; \
	  echo $$commit > $(PNR_REPORTS)/rtl_commit.txt
	@echo "pnr: rim_$(RIM_UNIT), $(PNR_BUILD) build, log in $(PNR_RUN).log"
	@$(PNR_FLOW) finish > $(PNR_RUN).log 2>&1 || { echo "pnr: rim_$(RIM_UNIT) failed"; exit 1; }
	@$(MAKE) --no-print-directory pnr-check RIM_UNIT=$(RIM_UNIT)

# Time the routed design at both corners and count unrouted nets
pnr-check:
	@echo "pnr: rim_$(RIM_UNIT), routed timing and route check, log in $(PNR_RUN)_check.log"
	@RIM_RESULTS=$(PNR_RESULTS) RIM_REPORTS=$(PNR_REPORTS) \
	  RIM_WC_LIBS="$$($(PNR_FLOW) -s print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')" \
	  RIM_BC_LIBS="$$($(PNR_FLOW) -s print-BC_LIB_FILES 2>/dev/null | sed -n 's/^BC_LIB_FILES: //p')" \
	  openroad -exit -no_init syn/pnr_check.tcl > $(PNR_RUN)_check.log 2>&1 || \
	  { echo "pnr: rim_$(RIM_UNIT) check failed"; exit 1; }
	@grep '^pnr_check: [a-z_]* -\?[0-9]' $(PNR_RUN)_check.log

# Unit testbench against the synthesized and routed netlists in Verilator
test-netlist:
	@for unit in $(NETLIST_UNITS); do \
	  dv/netlist/run_netlist.sh $$unit $(PNR_DIR)/results/asap7/rim_$(PNR_BUILD)_$$unit/base || exit 1; \
	done

# Reset from X in Icarus
test-netlist-reset:
	@for unit in $(NETLIST_UNITS); do \
	  dv/netlist/run_reset.sh $$unit $(PNR_DIR)/results/asap7/rim_$(PNR_BUILD)_$$unit/base || exit 1; \
	done
