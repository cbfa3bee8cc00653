# Unit constraints at 360 MHz

set clk_name clk
set clk_period 2780

create_clock -name $clk_name -period $clk_period [get_ports clk]

# Budget a fifth of the cycle for the logic outside the unit on each side
set io_delay_max [expr {$clk_period * 0.20}]

# Minimum delays stand for the fastest register launch outside the unit, for hold
set io_delay_min [expr {$clk_period * 0.02}]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Pick one register clock pin of the unit, the first by name
set register_clock_pins [all_registers -edge_triggered -clock_pins]
if {[llength $register_clock_pins] == 0} {
  error "constraints: the design has no edge-triggered register"
}
set reference_pin [lindex [lsort -command {apply {{a b} {
  string compare [get_full_name $a] [get_full_name $b]
}}} $register_clock_pins] 0]

# Time every port delay from the clock at the reference pin instead of the
# clock port. The registers on the far side of a port belong to another unit,
# whose clock tree the top-level tree balances to the same insertion delay,
# so they see the clock when this unit's registers do. Timed from the port,
# every input would miss hold by the unit's own tree delay after clock tree
# synthesis. With an ideal clock the pin sees the clock at the port, so
# synthesis times the same budgets as before.
set_input_delay -max $io_delay_max -clock $clk_name -reference_pin $reference_pin $data_inputs
set_input_delay -min $io_delay_min -clock $clk_name -reference_pin $reference_pin $data_inputs
set_output_delay -max $io_delay_max -clock $clk_name -reference_pin $reference_pin $data_outputs
set_output_delay -min $io_delay_min -clock $clk_name -reference_pin $reference_pin $data_outputs
