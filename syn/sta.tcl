# Two-corner timing after synthesis

set netlist $::env(RIM_NETLIST)
set reports $::env(RIM_REPORTS)
set design $::env(RIM_DESIGN)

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

# Time data pins only. The reset net has no buffer tree before placement, so
# its slew would swamp every recovery check and any path that starts at rst_n.
sta::set_recovery_removal_checks_enabled 0
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# Find the worst path of one corner and check
proc worst_slack {corner delay args} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
    -sort_by_slack {*}$args]
  if {[llength $paths] == 0} {
    error "no $delay path at the $corner corner"
  }
  return [format %.1f [sta::time_sta_ui [[lindex $paths 0] slack]]]
}

# Report the worst setup path at WC and the worst hold path at BC
puts "sta: $design, worst setup path at WC"
report_checks -path_delay max -scenes WC -group_path_count 1 -format full \
  -fields {fanout} -digits 1 > $reports/sta_setup.txt
report_checks -path_delay max -scenes WC -group_path_count 1 -format full -fields {fanout} \
  -digits 1 -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  > $reports/sta_internal.txt
puts "sta: $design, worst hold path at BC"
report_checks -path_delay min -scenes BC -group_path_count 1 -format full -digits 1 \
  > $reports/sta_hold.txt

# Record the worst slacks of both checks at both corners
set slack(setup_wc_ps) [worst_slack WC max]
set slack(hold_bc_ps) [worst_slack BC min]
set slack(setup_bc_ps) [worst_slack BC max]
set slack(hold_wc_ps) [worst_slack WC min]
set slack(internal_wc_ps) [worst_slack WC max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins]]
set out [open $reports/sta_summary.txt w]
foreach name {setup_wc_ps hold_bc_ps setup_bc_ps hold_wc_ps internal_wc_ps} {
  puts $out "$name $slack($name)"
}
close $out
puts "sta: $design, setup slack $slack(setup_wc_ps) ps at WC, hold slack $slack(hold_bc_ps) ps at BC"
