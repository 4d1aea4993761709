# Timing constraints of both tops; times in ps, loads in fF

set clock_period 2777
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budget
# Every port but the clock meets a flop of the system on clk (APB, AXI,
# stream, irq and test_mode alike). The system gets 40% of the period on each
# side of the block for its own clock-to-output, wires and logic, and we keep
# 60% inside. The minimum input delay is the fastest clock-to-output of a flop
# of the kit at the fast corner, and the minimum output delay allows a
# receiving flop a hold time of 20 ps.
set port_max_delay [expr {0.4 * $clock_period}]
set input_min_delay 30
set output_min_delay -20

set input_ports [all_inputs -no_clocks]
set_input_delay -clock clk -max $port_max_delay $input_ports
set_input_delay -clock clk -min $input_min_delay $input_ports
set_output_delay -clock clk -max $port_max_delay [all_outputs]
set_output_delay -clock clk -min $output_min_delay [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load 4 [all_outputs]

# Resets
# rst_n reaches only the clear pins of the reset synchronizer, whose two
# stages take up its release, so no path from it is timed.
set_false_path -from [get_ports rst_n]

# Before placement the synchronized reset is one unbuffered net to every
# flop, so its recovery and removal checks mean nothing there and only the
# data pins are timed. From floorplan on the router's flow times them.
if {[info exists dmn_before_placement] && $dmn_before_placement} {
  set_false_path -to [all_registers -async_pins]
}
