# Routed timing and route check

set results $::env(RIM_RESULTS)
set reports $::env(RIM_REPORTS)
set corners {WC BC}

# Read the slow and fast corner libraries
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(RIM_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}

# Read the routed design and its parasitics
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Time the reset recovery and removal checks, which synthesis left out, now
# that the reset net has its buffer tree
sta::set_recovery_removal_checks_enabled 1

# Find the worst path of one corner and check
proc worst_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
    -sort_by_slack]
  if {[llength $paths] == 0} {
    error "no $delay path at the $corner corner"
  }
  return [sta::time_sta_ui [[lindex $paths 0] slack]]
}

# Report the worst setup and hold path of each corner
set summary {}
foreach corner $corners {
  foreach {check delay} {setup max hold min} {
    puts "pnr_check: worst $check path at $corner"
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 -format full_clock \
      -fields {fanout} -digits 1 > $reports/pnr_${check}_[string tolower $corner].txt
    lappend summary "${check}_[string tolower $corner]_ps [format %.1f [worst_slack $corner $delay]]"
  }
}

# Report the clock tree insertion delay of each corner, which the port delays
# take from their reference register
foreach corner $corners {
  puts "pnr_check: clock latency at $corner"
  report_clock_latency -scenes $corner -digits 1 > $reports/pnr_clock_[string tolower $corner].txt
}

# Count signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [lsearch {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts "pnr_check: unrouted net [$net getName]"
  }
}
lappend summary "unrouted_nets $unrouted"

# Write the summary
set out [open $reports/pnr_summary.txt w]
foreach line $summary {
  puts $out $line
  puts "pnr_check: $line"
}
close $out
