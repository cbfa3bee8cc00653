# Unit synthesis on ASAP7

# The caller sets RIM_ROOT (repository root), RIM_BUILD (large, small or
# reduced) and RIM_UNIT (a unit name without its rim_ prefix)
export PLATFORM = asap7
export DESIGN_NAME = rim_$(RIM_UNIT)
export DESIGN_NICKNAME = rim_$(RIM_BUILD)_$(RIM_UNIT)

# Expand a file list and the lists it names
rim_expand = $(if $(1),$(foreach line,$(shell cat $(RIM_ROOT)/$(1)),$(if $(filter -f,$(line)),,$(if $(filter %.f,$(line)),$(call rim_expand,$(line)),$(RIM_ROOT)/$(line)))))

# Read the whole build and the macro models, whose bodies the flow replaces
# with the Liberty views
export VERILOG_FILES = $(call rim_expand,rtl/rim_$(RIM_BUILD).f) \
                       $(call rim_expand,rtl/common/rim_common_sim.f)
export SDC_FILE = $(RIM_ROOT)/syn/constraints.sdc

# Set RIM_BLACKBOX to 1 with RIM_UNIT=top to keep the ten units as black boxes,
# so that the netlist holds only the glue of rim_top. Bottom-up timing reads it
# with the netlists of the unit runs.
RIM_UNIT_MODULES = rim_axi_in rim_trk rim_snp rim_lbuf rim_order rim_req rim_rd rim_atom \
                   rim_link rim_ras
ifeq ($(RIM_BLACKBOX),1)
export SYNTH_BLACKBOXES = $(RIM_UNIT_MODULES)
export DESIGN_NICKNAME = rim_$(RIM_BUILD)_$(RIM_UNIT)_blackbox
endif

# Select the register-file macros in the units that have them
RIM_MACRO_UNITS = lbuf lbuf_bank trk rd atom top
ifneq ($(filter $(RIM_UNIT),$(RIM_MACRO_UNITS)),)
export VERILOG_TOP_PARAMS = UseMacros 1
endif

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang

# Set SYNTH_HIERARCHICAL to 1 on the make command line to keep every module
# above the platform's SYNTH_MINIMUM_KEEP_SIZE as its own netlist module, so
# each unit is mapped on its own instead of as one flat rim_top.
export SYNTH_HIERARCHICAL ?= 0
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Raise the front end's unroll limit as elaboration does. The per-tracker loops
# of the Large rim_trk call functions that loop again, which passes the default
# of 4,000 iterations.
export SYNTH_SLANG_ARGS = --unroll-limit=1000000

# Register-file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan for a later layout run
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Repair hold to 20 ps of slack after clock tree synthesis and global routing.
# A repair to zero leaves register-file macro pins, whose models give every
# input a 50 ps hold time, within a few ps of the limit. The global routes
# that follow the repair then took 4 ps more from a rim_atom operand pin.
export HOLD_SLACK_MARGIN = 20
