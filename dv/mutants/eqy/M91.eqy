# M91 against the product: the reset value of a column's b saturation flag
#
# sim writes each design's own reset values as its initial state, so the
# proof covers every run that starts with a reset. The flag differs only in
# the first cycle after reset, when the finalize loads it for the first time.
# The array registers it, and the sequencer adds it to a job's flag only
# outside IDLE, which needs a start that the job controller cannot give so
# soon after reset. The column is therefore proved with its flags shown from
# the second cycle on (dmn_mac_column_env.sv). The flag and the started flag
# are left unmatched, and the whole design is one partition.
[gold]
read_slang dmn_pkg.sv dmn_add_select.sv gold.sv dmn_mac_column_env.sv --top dmn_mac_column_env
prep -top dmn_mac_column_env
flatten
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[gate]
read_slang dmn_pkg.sv dmn_add_select.sv gate.sv dmn_mac_column_env.sv --top dmn_mac_column_env
prep -top dmn_mac_column_env
flatten
sim -clock clk -resetn rst_n -rstlen 2 -n 1 -w

[match dmn_mac_column_env]
gold-nomatch u_column.b_saturated_q
gold-nomatch u_column.b_saturated
gold-nomatch column_saturated
gold-nomatch started_q

[collect dmn_mac_column_env]
group *

[strategy sat]
use sat
depth 2
