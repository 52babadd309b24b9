# Skomer-HTM timing constraints, in picoseconds as the ASAP7 libraries count

set clock_period 1875
set io_min_fraction 0.2
set io_max_fraction 0.6
set io_min_delay [expr {$clock_period * $io_min_fraction}]
set io_max_delay [expr {$clock_period * $io_max_fraction}]

# Clock
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -min $io_min_delay $data_inputs
set_input_delay -clock clk -max $io_max_delay $data_inputs
set_output_delay -clock clk -min $io_min_delay [all_outputs]
set_output_delay -clock clk -max $io_max_delay [all_outputs]

# Reset
# rst_n is asserted asynchronously and released through the two-flop
# synchronizer, so we do not time the port itself. The synchronized reset
# leaves the synchronizer's last flop and is timed from there like any other
# net, once the flow has buffered it.
set_false_path -from [get_ports rst_n]
