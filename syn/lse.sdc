# 320 MHz on ASAP7 (times in picoseconds, loads in femtofarads).
set clock_period 3125

# Every unit port is driven and read by a register on the far side, so a path
# across a boundary gets the wire between the two and some margin.
set input_max [expr {$clock_period * 0.3}]
set output_max [expr {$clock_period * 0.3}]

# The earliest input is the fastest clock-to-output of the sending register
# (about 34 ps at the fast corner). An output must be held for the hold time
# of the receiving register (about 20 ps at the slow corner).
set input_min 35
set output_min -20

create_clock -name clk -period $clock_period [get_ports clk]

# Jitter and skew before the clock tree exists. Hold sees no jitter on one
# edge, and layout times skew itself once the tree is built.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# PORT DELAYS
# Port delays count from the clock's arrival at one flop of this unit, which
# stands for the register across the boundary. In the full design both hang
# on trees balanced to the same insertion delay, so after the clock tree is
# built the ports see that delay at each corner. Before there is a netlist no
# flop is found, and the delays count from the ideal clock, which is the same.
set reference_options {}
set reference_pins [get_pins -quiet -hierarchical */CLK]
if {[llength $reference_pins] > 0} {
  set reference_options [list -reference_pin [lindex $reference_pins 0]]
}

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk {*}$reference_options $data_inputs
set_input_delay -min $input_min -clock clk {*}$reference_options $data_inputs
set_output_delay -max $output_max -clock clk {*}$reference_options [all_outputs]
set_output_delay -min $output_min -clock clk {*}$reference_options [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load -max 4 [all_outputs]
set_load -min 1 [all_outputs]

# The reset input asserts asynchronously. At the tops it enters a reset
# synchronizer, and in a unit it is that synchronizer's output. A unit's reset
# nets start at this port, so the false path leaves their recovery and removal
# untimed, in synthesis and in layout alike.
set_false_path -from [get_ports rst_n]
