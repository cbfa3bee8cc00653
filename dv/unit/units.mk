# Unit tests

# Shared settings
# A leaf target is test-<unit>-<build>, and its settings are target-specific
# variables of that leaf in the unit's Makefile.inc. UNIT_COVER names the
# cover modules that bind to the unit under test. UNIT_TIMEOUT is a wall-clock
# limit in seconds behind each testbench's own cycle watchdog, with room for a
# loaded machine and the coverage counters.
UNIT_BUILD = $(word 3,$(subst -, ,$@))
UNIT_CFG = rtl/cfg/$(UNIT_BUILD)/rim_cfg_pkg.sv
UNIT_TB_COMMON := dv/unit/common/rim_common_tb_pkg.sv dv/unit/common/rim_tb_watchdog.sv
UNIT_LIST_ARGS := +TEST=@TEST@ +SEED=@SEED@
UNIT_LIST_PASS := ^@TEST@: PASS
UNIT_LEAVES :=
REDUCED_LEAVES :=

include dv/unit/common/Makefile.inc
include dv/unit/snp/Makefile.inc
include dv/unit/req/Makefile.inc
include dv/unit/order/Makefile.inc
include dv/unit/axi_in/Makefile.inc
include dv/unit/lbuf/Makefile.inc
include dv/unit/lbuf_bank/Makefile.inc
include dv/unit/atom/Makefile.inc
include dv/unit/rd/Makefile.inc
include dv/unit/trk_snp/Makefile.inc
include dv/unit/link/Makefile.inc
include dv/unit/ras/Makefile.inc

UNIT_TESTS := test-snp test-req test-order test-axi_in test-lbuf test-lbuf_bank test-atom test-rd \
              test-trk_snp test-link test-ras

# Build and run one leaf
# The leaves of the reduced build run only from make test-reduced.
$(UNIT_LEAVES) $(REDUCED_LEAVES):
	@UNIT_CASES='$(UNIT_CASES)' UNIT_RUN_ARGS='$(UNIT_RUN_ARGS)' UNIT_PASS='$(UNIT_PASS)' \
	  UNIT_TIMEOUT='$(UNIT_TIMEOUT)' \
	  dv/unit/run_unit.sh $@ $(UNIT_BUILD) $(UNIT_TOP) -- $(UNIT_FLAGS) $(UNIT_SOURCES) $(UNIT_COVER)
