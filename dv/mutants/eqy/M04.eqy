# M04 against the product: the reset value of the job controller's
# descriptor check flag
#
# sim writes each design's own reset values as its initial state, so the
# proof covers every run that starts with a reset. The flag differs until the
# first CHECK loads it, and it is read only in DECIDE, which only CHECK enters.
# The state register and its next value are left unmatched as well, so that
# the partitions that read the flag hold the state machine and prove that
# order, not a free state.
#
# The descriptor register has no reset, and its beat write is a shift with
# undefined bits past the last beat. The model checker takes no undefined
# bits, so we start that register at zero in both designs and set the
# shift's unused bits to zero. The proof therefore covers the runs in which
# that register powers up at zero, and the mutant touches neither.
[gold]
read_slang dmn_pkg.sv gold.sv --top dmn_job_ctrl
prep -top dmn_job_ctrl
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
techmap t:$shiftx
setundef -zero -init
opt_clean

[gate]
read_slang dmn_pkg.sv gate.sv --top dmn_job_ctrl
prep -top dmn_job_ctrl
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w
techmap t:$shiftx
setundef -zero -init
opt_clean

[match dmn_job_ctrl]
gold-nomatch ctrl_desc_legal_q
gold-nomatch ctrl_state_q
gold-nomatch ctrl_state_next

[strategy sby]
use sby
xprop off
engine abc pdr
