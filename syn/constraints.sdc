# Timing constraints of dmn_top_covariance; times in ps, loads in fF

set clock_period 2777
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Ports: the interconnect and the host take 30% of the period on each side
set input_ports [all_inputs -no_clocks]
set_input_delay -clock clk -max [expr {0.3 * $clock_period}] $input_ports
set_input_delay -clock clk -min 20 $input_ports
set_output_delay -clock clk -max [expr {0.3 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 4 [all_outputs]

# Resets
# The reset nets are not buffered before placement, so only data pins are
# timed here. The external reset is synchronized inside the block, and the
# recovery of the flops behind the synchronizer is checked once the reset
# tree is built.
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
