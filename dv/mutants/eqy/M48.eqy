# M48 against the product: the engine's drain counter in the power controller
# counts up instead of down. The clock gates are modelled without their latch.
#
# sim writes each design's own reset values as its initial state, so the
# proof covers every run that starts with a reset. The counters hold
# different values, so they are left unmatched and the enables, gated clocks
# and quiet outputs are compared.
[gold]
read_slang dmn_pkg.sv dmn_clock_gate_box.sv gold.sv --top dmn_power_ctrl
prep -top dmn_power_ctrl
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[gate]
read_slang dmn_pkg.sv dmn_clock_gate_box.sv gate.sv --top dmn_power_ctrl
prep -top dmn_power_ctrl
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[match dmn_power_ctrl]
gold-nomatch engine_drain_q

[strategy sby]
use sby
xprop off
engine abc pdr
