# Hold repair after synthesis

set netlist $::env(RIM_NETLIST)
set reports $::env(RIM_REPORTS)
set design $::env(RIM_DESIGN)

# Read the cell and macro abstracts
foreach lef [concat $::env(RIM_TECH_LEF) $::env(RIM_SC_LEF) $::env(RIM_MACRO_LEFS)] {
  read_lef $lef
}

# Read the slow and fast corner libraries
define_corners WC BC
foreach lib $::env(RIM_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(RIM_BC_LIBS) {
  read_liberty -corner BC $lib
}

# Read the netlist and the constraints
read_verilog $netlist
link_design $design
read_sdc $::env(RIM_SDC)

# Time data pins only, as syn/sta.tcl does
sta::set_recovery_removal_checks_enabled 0
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# Keep the cells the layout flow may not use
foreach pattern $::env(RIM_DONT_USE) {
  set_dont_use [get_lib_cells -quiet $pattern]
}

# Find the worst path of one corner and check
proc worst_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
    -sort_by_slack]
  if {[llength $paths] == 0} {
    error "no $delay path at the $corner corner"
  }
  return [format %.1f [sta::time_sta_ui [[lindex $paths 0] slack]]]
}

proc instance_count {} {
  return [llength [[ord::get_db_block] getInsts]]
}

# Repair hold at the fast corner
# This is the repair that the layout flow runs after clock tree synthesis,
# here with the ideal clock, so it shows what closing hold costs the netlist.
set hold_before [worst_slack BC min]
set instances_before [instance_count]
puts "hold: $design, hold slack $hold_before ps at BC before repair"
repair_timing -hold -setup_margin 0 -verbose
set buffers [expr {[instance_count] - $instances_before}]

# Report the worst hold path after repair
report_checks -path_delay min -scenes BC -group_path_count 1 -format full -digits 1 \
  > $reports/sta_hold_repaired.txt

# Record the slacks after repair
set out [open $reports/hold_summary.txt w]
puts $out "hold_buffers $buffers"
puts $out "hold_repaired_bc_ps [worst_slack BC min]"
puts $out "setup_repaired_wc_ps [worst_slack WC max]"
close $out
puts "hold: $design, $buffers hold buffers, hold slack [worst_slack BC min] ps at BC,\
  setup slack [worst_slack WC max] ps at WC after repair"
