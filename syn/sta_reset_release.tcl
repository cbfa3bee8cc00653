# Reset release of rim_top from the glue netlist

set reports $::env(RIM_REPORTS)
set rim_units $::env(RIM_UNITS)

# Print each progress line as it comes, since a pipe reads the output
fconfigure stdout -buffering line

# Leave out the warnings of the ASAP7 libraries, as sta_bottom_up.tcl does,
# and the black box warning of each unit, which this run expects
suppress_msg 1212 1111 1140 198

# Read the slow and fast corner libraries
define_corners WC BC
foreach lib $::env(RIM_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(RIM_BC_LIBS) {
  read_liberty -corner BC $lib
}

# Read the glue alone, with the ten units as black boxes
# The unit netlists have no reset buffer tree before layout, so the stage
# outputs are timed to the unit pins and no further.
puts "reset-release: reading the glue of rim_top"
read_verilog $::env(RIM_GLUE)
link_design rim_top
read_sdc $::env(RIM_SDC)

# Check recovery and removal, with the asynchronous input itself a false path
sta::set_recovery_removal_checks_enabled 1
set_false_path -from [get_ports rst_n]

# Find the synchronizer's last register and the ten stage registers
set sync_pins [get_pins -quiet {u_reset_sync.sync_q[1]$_DFF_PN0_/CLK}]
if {[llength $sync_pins] != 1} {
  error "no last register of u_reset_sync in the glue"
}
set stage_reset_pins {}
foreach unit $rim_units {
  set pins [get_pins -quiet u_reset_stage_$unit/*/RESETN]
  if {[llength $pins] != 1} {
    error "u_reset_stage_$unit holds [llength $pins] reset pins, expected one register"
  }
  lappend stage_reset_pins {*}$pins
}

# Load each unit pin with one buffer input
# The unit layouts buffer rst_n behind the pin, so the pin sees a buffer.
set buffer_pin [lindex [get_lib_pins */BUFx2_ASAP7_75t_R/A] 0]
set pin_load [get_property $buffer_pin capacitance]
puts "reset-release: unit pin load $pin_load from BUFx2_ASAP7_75t_R/A"

# End a path at each unit's reset pin with the budget of the unit constraint
# A pin of a black box is no timing endpoint, and OpenSTA makes it one when
# it carries an output delay. The max delay leaves a fifth of the cycle for
# the arrival at WC and the negative min delay asks for at least the min
# input delay of syn/constraints.sdc at BC.
set period [get_property [get_clocks clk] period]
set budget_max [expr {$period * 0.20}]
set budget_min [expr {$period * 0.02}]
set unit_pins {}
foreach unit $rim_units {
  set pin [get_pins -quiet u_$unit/rst_n]
  if {[llength $pin] != 1} {
    error "no reset pin on u_$unit"
  }
  set_load $pin_load [get_nets -of_objects $pin]
  set_output_delay -max [expr {$period - $budget_max}] -clock clk $pin
  set_output_delay -min [expr {-$budget_min}] -clock clk $pin
  lappend unit_pins $pin
}

# Give the instance at either end of a path
proc pin_owner {pin} {
  set name [get_full_name $pin]
  if {[string first / $name] < 0} {
    return $name
  }
  return [file dirname $name]
}

# Record the worst path of one search and write its report
set summary [open $reports/reset_release_summary.txt w]
sta::set_report_path_format full
file delete -force $reports/reset_release_paths.txt
proc record {name corner delay args} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
    -sort_by_slack {*}$args]
  if {[llength $paths] == 0} {
    error "no $delay path at the $corner corner for $name"
  }
  set path_end [lindex $paths 0]
  set slack [format %.1f [sta::time_sta_ui [$path_end slack]]]
  set start [pin_owner [get_property $path_end startpoint]]
  set end [pin_owner [get_property $path_end endpoint]]
  puts $::summary "$name $slack $start $end"
  flush $::summary
  sta::redirect_file_append_begin $::reports/reset_release_paths.txt
  puts "=== $name"
  sta::report_path_ends $paths
  sta::redirect_file_end
  puts "reset-release: $name $slack ps, $start -> $end"
}

# Time the release from the synchronizer to the stages
record reset_recovery_wc WC max -from $sync_pins -to $stage_reset_pins
record reset_removal_bc BC min -from $sync_pins -to $stage_reset_pins

# Time the released reset from each stage to its unit against the budget
record reset_budget_max_wc WC max -rise_to $unit_pins
record reset_budget_min_bc BC min -rise_to $unit_pins

close $summary
puts "reset-release: done"
