# Elaboration checks

yosys -import

set build $::env(BUILD)

# Read the build without its default process passes
yosys read_slang -f rtl/rim_${build}.f --top rim_top --unroll-limit=1000000 --no-proc
yosys hierarchy -check -top rim_top

# Convert processes, leaving out proc_prune, which takes most of an hour on
# the Large build's tracker loops and only removes redundant assignments
yosys proc_clean
yosys proc_rmdead
yosys proc_init
yosys proc_arst
yosys proc_mux
yosys proc_dlatch
yosys proc_dff
yosys proc_memwr
yosys proc_clean
yosys flatten
yosys opt_clean

# Fail on undriven, multiply driven and combinational loops
yosys check -assert

# Fail on any latch
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Fail on an undefined value that reaches logic
# The front end gives every bit that no path writes the value x, for example
# a struct field left unset in a function, and synthesis may take it as 0 or
# 1 where Verilator reads 0. Multiplexer data inputs may carry x, because a
# case with no match and a variable that only some paths write come out that
# way, and an asynchronous RAM read has an x clock.
set design_file build/elab/elab_${build}.il
yosys write_rtlil $design_file

set allowed_ports {
  $mux {A B}
  $pmux {A B}
  $bwmux {A B}
  $memrd {CLK}
  $memrd_v2 {CLK}
}
set undefined {[0-9]+'[01xzm-]*x}
set outputs {}
set findings {}
set cell_type ""
set cell_source ""
set source ""

# Keep only cells, their sources, the outputs and the connections with x
# Tcl reads the millions of lines of the Large build far slower than grep.
if {[catch {exec grep -E "^  (attribute \\\\src |cell |wire (.* )?output )|^ +connect .*$undefined" \
    $design_file} listing]} {
  error "cannot read $design_file: $listing"
}
foreach line [split $listing "\n"] {
  switch -glob -- $line {
    {  attribute \\src *} {
      set source [lindex [split $line "\""] 1]
    }
    {  wire *} {
      set source ""
      lappend outputs [lindex [split $line " "] end]
    }
    {  cell *} {
      set cell_type [lindex [split $line " "] 3]
      set cell_source $source
      set source ""
    }
    {    connect *} {
      if {[regexp {^ +connect \\(\S+) (.*)$} $line -> port value] &&
          [regexp "(^|\[ \{\])$undefined" $value] &&
          !([dict exists $allowed_ports $cell_type] && $port in [dict get $allowed_ports $cell_type])} {
        lappend findings "$cell_type port $port at $cell_source"
      }
    }
    {  connect *} {
      set target [lindex [split $line " "] 3]
      if {$target in $outputs} {
        lappend findings "output $target"
      }
    }
  }
}

set findings [lsort -unique $findings]
foreach finding $findings {
  puts "ERROR: undefined value reaches $finding"
}
if {[llength $findings] > 0} {
  error "an undefined value reaches [llength $findings] places, see $design_file"
}

# Remove the design file, which takes hundreds of megabytes in the Large build
file delete $design_file
