[tasks]
order prove
queue prove
abort prove
busy prove
halt prove
bound_n2 bound
bound_n4 bound
bound_n6 bound
cover
bound_cover

[options]
prove: mode prove
bound: mode prove
cover: mode cover
cover: depth 36
bound_cover: mode cover
bound_cover: depth 36
order: depth 3
queue: depth 3
bound: depth 4

[engines]
order: smtbmc yices
queue: smtbmc yices
abort: abc pdr
busy: abc pdr
halt: abc pdr
bound: smtbmc yices
cover: smtbmc yices
bound_cover: smtbmc yices

# The order, queue and bound groups carry their inductive invariants. The
# bound group answers every wait of the environment within 2, 4 or 6 cycles
# (WAIT_MAX). The cover tasks show that the environment, and the bound
# group's fair one at 4 cycles, let a job complete with OK.
# The halt task ties ERROR.HALT to the halt: the bit is set only while the
# context is halted, and the halt ends only in the cycle after a write that
# cleared the set bit.
[script]
order: read_slang -D DMN_SMALL -D JOB_CTRL_ORDER -D JOB_CTRL_INVARIANTS --top dmn_job_ctrl_formal dmn_pkg.sv dmn_regs.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_formal.sv
queue: read_slang -D DMN_SMALL -D JOB_CTRL_QUEUE -D JOB_CTRL_INVARIANTS --top dmn_job_ctrl_formal dmn_pkg.sv dmn_regs.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_formal.sv
abort: read_slang -D DMN_SMALL -D JOB_CTRL_ABORT --top dmn_job_ctrl_formal dmn_pkg.sv dmn_regs.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_formal.sv
cover: read_slang -D DMN_SMALL -D JOB_CTRL_COVER --top dmn_job_ctrl_formal dmn_pkg.sv dmn_regs.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_formal.sv
bound_cover: read_slang -D DMN_SMALL -D JOB_CTRL_BOUND -D JOB_CTRL_COVER -G RING_MAX=4 -G CQ_MAX=4 -G WAIT_MAX=4 --top dmn_job_ctrl_formal dmn_pkg.sv dmn_regs.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_formal.sv
busy: read_slang -D DMN_SMALL -D JOB_CTRL_BUSY --top dmn_job_ctrl_formal dmn_pkg.sv dmn_regs.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_formal.sv
halt: read_slang -D DMN_SMALL -D JOB_CTRL_HALT --top dmn_job_ctrl_formal dmn_pkg.sv dmn_regs.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_formal.sv
bound_n2: read_slang -D DMN_SMALL -D JOB_CTRL_BOUND -D JOB_CTRL_INVARIANTS -G RING_MAX=4 -G CQ_MAX=4 -G WAIT_MAX=2 --top dmn_job_ctrl_formal dmn_pkg.sv dmn_regs.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_formal.sv
bound_n4: read_slang -D DMN_SMALL -D JOB_CTRL_BOUND -D JOB_CTRL_INVARIANTS -G RING_MAX=4 -G CQ_MAX=4 -G WAIT_MAX=4 --top dmn_job_ctrl_formal dmn_pkg.sv dmn_regs.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_formal.sv
bound_n6: read_slang -D DMN_SMALL -D JOB_CTRL_BOUND -D JOB_CTRL_INVARIANTS -G RING_MAX=4 -G CQ_MAX=4 -G WAIT_MAX=6 --top dmn_job_ctrl_formal dmn_pkg.sv dmn_regs.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_formal.sv
prep -top dmn_job_ctrl_formal
flatten
techmap t:$shiftx
memory_map
opt_clean
setundef -anyseq

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_regs.sv
../../rtl/dmn_job_fetch.sv
../../rtl/dmn_job_seq.sv
../../rtl/dmn_job_cpl.sv
../../rtl/dmn_job_ctrl.sv
dmn_job_ctrl_formal.sv
