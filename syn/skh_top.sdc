# Skomer-HTM timing constraints, in picoseconds as the ASAP7 libraries count

set clock_period 1875
set io_max_fraction 0.6
set io_max_delay [expr {$clock_period * $io_max_fraction}]

# Minimum port delays at the fast corner (BC). The least CLK to QN delay of
# DFFHQNx1_ASAP7_75t_R in asap7sc7p5t_SEQ_RVT_FF_nldm_220123 is 32.2 ps, so an
# input may change 30 ps after the edge. That cell's hold time on D is 12.3 to
# 15.3 ps at slews of 20 to 40 ps, so an output must hold for 15 ps.
set io_min_input_delay 30
set io_min_output_delay -15

# Clock
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -min $io_min_input_delay $data_inputs
set_input_delay -clock clk -max $io_max_delay $data_inputs
set_output_delay -clock clk -min $io_min_output_delay [all_outputs]
set_output_delay -clock clk -max $io_max_delay [all_outputs]

# Reset
# rst_n is asserted asynchronously and released through the two-flop
# synchronizer inside the top (u_rst_sync), so the port itself is untimed.
# Recovery and removal of every flop are timed from the synchronizer's last
# flop instead, once the flow has buffered the reset.
set_false_path -from [get_ports rst_n]
