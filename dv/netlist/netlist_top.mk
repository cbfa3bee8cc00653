# Top-level netlist tests of the Small build, outside CI

NETLIST_TOP ?= $(BUILD_DIR)/synth/results/asap7/rim_small_top/base/1_2_yosys.v

# Tests and their seeds from the default top-level list
# Tests that flip line buffer bits are left out, because the netlist build has
# no RTL line buffer. The last four answer a grant that comes after its
# request timed out, which the netlist of older RTL failed.
NETLIST_TOP_TESTS ?= test_smoke_write:1 test_read_latency:16 test_write_after_reset:2 test_atomics:20 \
                     test_write_grant_after_timeout:106 test_write_timeout_ordered:80 \
                     test_write_timeout_relaxed:81 test_write_timeout_id_ordered:82

.PHONY: test-netlist-top test-netlist-top-reset

# Top-level testbench against the synthesized rim_top in Verilator
test-netlist-top:
	@dv/netlist/run_top_netlist.sh $(NETLIST_TOP) $(NETLIST_TOP_TESTS)

# Reset from X in Icarus
test-netlist-top-reset:
	@dv/netlist/run_top_reset.sh $(NETLIST_TOP)
