# Top-level netlist tests of the Small build, outside CI

NETLIST_TOP ?= $(BUILD_DIR)/synth/results/asap7/rim_small_top/base/1_2_yosys.v
NETLIST_TOP_TESTS ?=

.PHONY: test-netlist-top test-netlist-top-reset

# Top-level testbench against the synthesized rim_top in Verilator
test-netlist-top:
	@dv/netlist/run_top_netlist.sh $(NETLIST_TOP) $(NETLIST_TOP_TESTS)

# Reset from X in Icarus
test-netlist-top-reset:
	@dv/netlist/run_top_reset.sh $(NETLIST_TOP)
