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

# Port delays refer to a virtual copy of the clock, which stands for the
# register on the far side. Layout gives it the latency of this unit's clock
# tree, since both ends hang on the same tree in the full design.
create_clock -name clk_port -period $clock_period

# Jitter and skew before the clock tree exists. Hold sees no jitter on one
# edge, and layout times skew itself once the tree is built.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_port}]
set_clock_uncertainty -hold 10 [get_clocks {clk clk_port}]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk_port $data_inputs
set_input_delay -min $input_min -clock clk_port $data_inputs
set_output_delay -max $output_max -clock clk_port [all_outputs]
set_output_delay -min $output_min -clock clk_port [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load -max 4 [all_outputs]
set_load -min 1 [all_outputs]

# The reset input asserts asynchronously. At the tops it enters a reset
# synchronizer, and in a unit it is that synchronizer's output, whose tree is
# only built in layout, where recovery and removal are timed.
set_false_path -from [get_ports rst_n]
