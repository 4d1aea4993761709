[tasks]
order_k8
order_k16
stop_k8
stop_k16
bound_k8
bound_k16
bound_k16_full
cluster_k4 cluster

[options]
~cluster: mode prove
~cluster: depth 4
cluster: mode bmc
cluster_k4: depth 21

[engines]
smtbmc yices

# The cluster task is a bounded run of 21 cycles at L = 2 or 3, which
# covers the job start, users of empty cluster and the passes of the first
# update, but not its result. Steps past 21 took minutes each.
# The gaps are the engine's own: 11, 5 and 9 cycles on the 16-lane build,
# 11, 6 and 10 on the full build
[script]
order_k8: read_slang -D DMN_SMALL -D SEQUENCER_ORDER -G USERS=8 --top dmn_sequencer_formal dmn_pkg.sv dmn_sequencer.sv dmn_sequencer_formal.sv
order_k16: read_slang -D DMN_SMALL -D SEQUENCER_ORDER -G USERS=16 --top dmn_sequencer_formal dmn_pkg.sv dmn_sequencer.sv dmn_sequencer_formal.sv
stop_k8: read_slang -D DMN_SMALL -D SEQUENCER_STOP -G USERS=8 --top dmn_sequencer_formal dmn_pkg.sv dmn_sequencer.sv dmn_sequencer_formal.sv
stop_k16: read_slang -D DMN_SMALL -D SEQUENCER_STOP -G USERS=16 --top dmn_sequencer_formal dmn_pkg.sv dmn_sequencer.sv dmn_sequencer_formal.sv
bound_k8: read_slang -D DMN_SMALL -D SEQUENCER_BOUND -G USERS=8 --top dmn_sequencer_formal dmn_pkg.sv dmn_sequencer.sv dmn_sequencer_formal.sv
bound_k16: read_slang -D DMN_SMALL -D SEQUENCER_BOUND -G USERS=16 --top dmn_sequencer_formal dmn_pkg.sv dmn_sequencer.sv dmn_sequencer_formal.sv
bound_k16_full: read_slang -D SEQUENCER_BOUND -G USERS=16 -G C_GAP=6 -G SY_GAP=10 --top dmn_sequencer_formal dmn_pkg.sv dmn_sequencer.sv dmn_sequencer_formal.sv
cluster_k4: read_slang -D DMN_SMALL -D SEQUENCER_CLUSTER -G USERS=4 --top dmn_sequencer_formal dmn_pkg.sv dmn_sequencer.sv dmn_sequencer_formal.sv
prep -top dmn_sequencer_formal

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_sequencer.sv
dmn_sequencer_formal.sv
