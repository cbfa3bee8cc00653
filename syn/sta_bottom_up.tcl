# Bottom-up timing of rim_top

set reports $::env(RIM_REPORTS)
set rim_units $::env(RIM_UNITS)

# Print each progress line as it comes, since a pipe reads the output
fconfigure stdout -buffering line

# Leave out the warnings that every read of the ASAP7 libraries gives
# The cells' own Liberty files carry output timing groups and arcs that differ
# between the corners, and one macro model serves both corners, so its second
# read finds the library there. sta.tcl reads the same files in the same way.
suppress_msg 1212 1111 1140

# Read the slow and fast corner libraries
define_corners WC BC
foreach lib $::env(RIM_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(RIM_BC_LIBS) {
  read_liberty -corner BC $lib
}

# Read the glue of rim_top and the netlist of each unit
foreach netlist $::env(RIM_NETLISTS) {
  puts "bottom-up: reading [file tail [file dirname [file dirname $netlist]]]"
  read_verilog $netlist
}

# Link without black boxes, so a unit netlist that is missing stops the run
link_design -no_black_boxes rim_top
read_sdc $::env(RIM_SDC)

# Time data pins only, as sta.tcl does
# The units' reset nets are unbuffered before layout. The release from the
# synchronizer to the ten reset stages, and from each stage to its unit, is
# timed on the glue alone by sta_reset_release.tcl.
sta::set_recovery_removal_checks_enabled 0
set_false_path -from [get_ports rst_n]

# Give the unit of a pin, or glue for the pins of rim_top's own cells
proc unit_of {pin_name} {
  if {[regexp {^u_([a-z_]+)/} $pin_name -> unit] && [lsearch -exact $::rim_units $unit] >= 0} {
    return $unit
  }
  return glue
}

# Check that every unit instance holds its netlist
foreach unit $rim_units {
  set instance [get_cells -quiet u_$unit]
  if {[llength $instance] != 1} {
    error "no instance u_$unit in rim_top"
  }
  if {[get_property $instance ref_name] ne "rim_$unit"} {
    error "u_$unit is an instance of [get_property $instance ref_name], not rim_$unit"
  }
}

# Count the leaf cells of each unit
foreach unit [concat $rim_units glue] {
  set cells($unit) 0
}
foreach cell [get_cells -hierarchical *] {
  if {![get_property $cell is_hierarchical]} {
    incr cells([unit_of [get_full_name $cell]])
  }
}
foreach unit $rim_units {
  if {$cells($unit) == 0} {
    error "u_$unit holds no cells"
  }
  puts "bottom-up: u_$unit holds $cells($unit) cells"
}

# Sort the register pins by unit
foreach unit [concat $rim_units glue] {
  set from($unit) {}
  set to($unit) {}
}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend from([unit_of [get_full_name $pin]]) $pin
}
foreach pin [all_registers -edge_triggered -data_pins] {
  lappend to([unit_of [get_full_name $pin]]) $pin
}
foreach unit $rim_units {
  if {[llength $from($unit)] == 0 || [llength $to($unit)] == 0} {
    error "u_$unit has no registers"
  }
}

# Give the instance at either end of a path, or the port
proc pin_owner {pin} {
  set name [get_full_name $pin]
  if {[string first / $name] < 0} {
    return $name
  }
  return [file dirname $name]
}

proc path_ends {path_end} {
  return [list [pin_owner [get_property $path_end startpoint]] \
    [pin_owner [get_property $path_end endpoint]]]
}

# Record the worst path of one search and write its report
set summary [open $reports/bottom_up_summary.txt w]
sta::set_report_path_format full
proc record {name corner delay args} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
    -sort_by_slack {*}$args]
  if {[llength $paths] == 0} {
    error "no $delay path at the $corner corner for $name"
  }
  set path_end [lindex $paths 0]
  set slack [format %.1f [sta::time_sta_ui [$path_end slack]]]
  lassign [path_ends $path_end] start end
  puts $::summary "$name $slack $start $end"
  flush $::summary
  sta::redirect_file_append_begin $::reports/bottom_up_paths.txt
  puts "=== $name"
  sta::report_path_ends $paths
  sta::redirect_file_end
  puts "bottom-up: $name $slack ps, $start -> $end"
}
file delete -force $reports/bottom_up_paths.txt

# Time the whole design as sta.tcl times a unit
record whole_setup_wc WC max
record whole_hold_bc BC min
record whole_setup_bc BC max
record whole_hold_wc WC min
record whole_internal_wc WC max -from [all_registers -clock_pins] -to [all_registers -data_pins]

# Time the paths that leave each unit for a register elsewhere
foreach unit [concat $rim_units glue] {
  set elsewhere {}
  foreach other [concat $rim_units glue] {
    if {$other ne $unit} {
      lappend elsewhere {*}$to($other)
    }
  }

  # Accept no path from the glue, whose reset synchronizer and stages may
  # drive only the asynchronous resets, which are not timed here
  if {$unit eq "glue" && ([llength $from(glue)] == 0 || [llength [find_timing_paths \
      -path_delay min_max -from $from(glue) -to $elsewhere -group_path_count 1]] == 0)} {
    puts "bottom-up: no timed path from the [llength $from(glue)] registers of the glue"
    continue
  }
  record between_${unit}_setup_wc WC max -from $from($unit) -to $elsewhere
  record between_${unit}_hold_bc BC min -from $from($unit) -to $elsewhere
}

# Time the paths inside each unit
foreach unit $rim_units {
  record inside_${unit}_setup_wc WC max -from $from($unit) -to $to($unit)
  record inside_${unit}_hold_bc BC min -from $from($unit) -to $to($unit)
}

# Record the cells of each unit
foreach unit $rim_units {
  puts $summary "cells_$unit $cells($unit)"
}
close $summary
puts "bottom-up: done"
