# M60 against the product: the reset value of the registered halt clear of
# the register file
#
# sim writes each design's own reset values as its initial state, so the
# proof covers every run that starts with a reset. The pulse differs only in
# the first cycle after reset. In that cycle the job controller is in IDLE,
# and it reads halt_clear only in HALTED, while the power controller already
# opens the job controller's gate because it has not started. The register
# file is therefore proved with halt_clear shown from the second cycle on,
# behind the same model of the APB master as M58 (dmn_regs_env.sv). The
# pulse and the started flag are left unmatched, and the whole design is one
# partition.
[gold]
read_slang dmn_pkg.sv gold.sv dmn_regs_env.sv --top dmn_regs_env
prep -top dmn_regs_env
flatten
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[gate]
read_slang dmn_pkg.sv gate.sv dmn_regs_env.sv --top dmn_regs_env
prep -top dmn_regs_env
flatten
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[match dmn_regs_env]
gold-nomatch u_regs.regs_halt_clear_q
gold-nomatch u_regs.halt_clear
gold-nomatch regs_halt_clear
gold-nomatch started_q

[collect dmn_regs_env]
group *

[strategy sby]
use sby
xprop off
engine abc pdr
