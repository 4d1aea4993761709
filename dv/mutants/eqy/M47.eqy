# M47 against the product: the reset value of the registered APB write in the
# power controller. The clock gates are modelled without their latch.
#
# sim writes each design's own reset values as its initial state, so the
# proof covers every run that starts with a reset. The registered write, the
# host event and the started flag differ only in the first cycle after reset,
# when every gate is open, so they are left unmatched and the enables, gated
# clocks and quiet outputs are compared.
[gold]
read_slang dmn_pkg.sv dmn_clock_gate_box.sv gold.sv --top dmn_power_ctrl
prep -top dmn_power_ctrl
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[gate]
read_slang dmn_pkg.sv dmn_clock_gate_box.sv gate.sv --top dmn_power_ctrl
prep -top dmn_power_ctrl
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[match dmn_power_ctrl]
gold-nomatch host_write_q
gold-nomatch host_event
gold-nomatch power_started_q

[strategy sby]
use sby
xprop off
engine abc pdr
