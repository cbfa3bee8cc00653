# Word-level size of one unit

yosys -import

set build $::env(RIM_BUILD)
set unit $::env(RIM_UNIT)
set json $::env(RIM_JSON)

# Read one unit with its hierarchy, as arrays.tcl does
set slang_args [list -f rtl/rim_${build}.f -f rtl/common/rim_common_sim.f --top rim_${unit} --keep-hierarchy \
  --unroll-limit=1000000 --no-proc -D SYNTHESIS --ignore-assertions \
  --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64 --blackboxed-module fakeregfile_32x46]
if {[lsearch {lbuf trk rd atom top} $unit] >= 0} {
  lappend slang_args -G UseMacros=1
}
yosys log "stat: reading rim_$unit, $build build"
read_slang {*}$slang_args
hierarchy -top rim_${unit}

# Convert processes, leaving out proc_prune as elab.tcl does
yosys log "stat: converting processes"
proc_clean
proc_rmdead
proc_init
proc_arst
proc_mux
proc_dlatch
proc_dff
proc_memwr
proc_clean

# Optimize at word level and stop before any mapping
yosys log "stat: optimizing"
opt -fast
memory -nomap
opt_clean

yosys log "stat: cells per module"
stat
write_json $json
yosys log "stat: netlist written"
