# Inferred array check

yosys -import

set build $::env(RIM_BUILD)
set unit $::env(RIM_UNIT)
set limit 4096

# Read one unit with the macro models as black boxes, as the flow does
set slang_args [list -f rtl/rim_${build}.f -f rtl/common/rim_common_sim.f --top rim_${unit} --keep-hierarchy \
  --unroll-limit=1000000 --no-proc -D SYNTHESIS --ignore-assertions \
  --blackboxed-module fakeregfile_128x64 --blackboxed-module fakeregfile_64x64]
if {[lsearch {lbuf trk rd atom top} $unit] >= 0} {
  lappend slang_args -G UseMacros=1
}
read_slang {*}$slang_args
hierarchy -top rim_${unit}

# Convert processes and collect arrays, leaving out proc_prune as elab.tcl does
proc_clean
proc_rmdead
proc_init
proc_arst
proc_mux
proc_dlatch
proc_dff
proc_memwr
proc_clean
opt_clean
memory -nomap

# List every array and count those over the flow's limit
set over 0
set arrays [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"]
foreach path $arrays {
  if {$path eq ""} {
    continue
  }
  set index [string first "/" $path]
  set module [string range $path 0 [expr {$index - 1}]]
  set instance [string range $path [expr {$index + 1}] end]
  set width [rtlil::get_param -uint $module $instance WIDTH]
  set size [rtlil::get_param -uint $module $instance SIZE]
  set bits [expr {$width * $size}]
  if {$bits > $limit} {
    incr over
    yosys log "arrays: $build rim_$unit $path $size x $width = $bits bits, over the limit"
  } else {
    yosys log "arrays: $build rim_$unit $path $size x $width = $bits bits"
  }
}
yosys log "arrays: $build rim_$unit, $over arrays over $limit bits"
if {$over > 0} {
  error "arrays over $limit bits in rim_$unit"
}
