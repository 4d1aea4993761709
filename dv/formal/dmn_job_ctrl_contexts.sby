[tasks]
fetch
abort
bound_n2 bound
bound_n6 bound
bound_n10 bound
ring_n2 ring
cover
bound_cover
banks

[options]
fetch: mode prove
fetch: depth 4
abort: mode prove
abort: depth 4
bound: mode prove
bound: depth 6
ring: mode prove
ring: depth 6
cover: mode cover
cover: depth 24
bound_cover: mode cover
bound_cover: depth 26
banks: mode bmc
banks: depth 16

[engines]
smtbmc yices

# Every proving task is a k-induction of the length given in depth, over
# invariants that the harness asserts alongside its properties. The bound
# tasks answer every wait of the surroundings within N = 2, 6 or 10 cycles
# (WAIT_MAX) and prove that every fetched descriptor ends within 49N + 34
# cycles of its request. N = 10 is the smallest of these at which a
# signature load outlasts the fetch and check of the next descriptor. The
# ring task takes the three jobs of the review's set-change ring at N = 2.
# The cover tasks show that two jobs run at once, that a job waits for its
# set and that a job completes with OK, in the free surroundings and in the
# fair ones at N = 2, and in the free ones an abort of a job in its set wait.
# Only the banks tasks fetch cell-free descriptors (B = 1 to 7, their AP
# tables legal or not). The banks task is a bounded check of 16 cycles, not
# a proof: no bank held by both contexts, banks held from the load to the
# job's end, B frames pushed, and the fetch rules, ring order among them.
# No cover task reaches the bank waits or a cell-free completion: a bounded
# cover search of 20 cycles reached only a refused AP table in 9 minutes, so
# those covers were taken out of the harness.
[script]
fetch: read_slang -D DMN_SMALL -D CTX_FETCH -D CTX_INVARIANTS --top dmn_job_ctrl_contexts_formal dmn_pkg.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_contexts_formal.sv
abort: read_slang -D DMN_SMALL -D CTX_ABORT -D CTX_INVARIANTS --top dmn_job_ctrl_contexts_formal dmn_pkg.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_contexts_formal.sv
bound_n2: read_slang -D DMN_SMALL -D CTX_BOUND -D CTX_RANKING -D CTX_INVARIANTS -G WAIT_MAX=2 --top dmn_job_ctrl_contexts_formal dmn_pkg.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_contexts_formal.sv
bound_n6: read_slang -D DMN_SMALL -D CTX_BOUND -D CTX_RANKING -D CTX_INVARIANTS -G WAIT_MAX=6 --top dmn_job_ctrl_contexts_formal dmn_pkg.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_contexts_formal.sv
bound_n10: read_slang -D DMN_SMALL -D CTX_BOUND -D CTX_RANKING -D CTX_INVARIANTS -G WAIT_MAX=10 --top dmn_job_ctrl_contexts_formal dmn_pkg.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_contexts_formal.sv
ring_n2: read_slang -D DMN_SMALL -D CTX_BOUND -D CTX_RANKING -D CTX_INVARIANTS -D CTX_RING -G WAIT_MAX=2 --top dmn_job_ctrl_contexts_formal dmn_pkg.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_contexts_formal.sv
cover: read_slang -D DMN_SMALL -D CTX_ABORT -D CTX_COVER --top dmn_job_ctrl_contexts_formal dmn_pkg.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_contexts_formal.sv
bound_cover: read_slang -D DMN_SMALL -D CTX_BOUND -D CTX_COVER -G WAIT_MAX=2 --top dmn_job_ctrl_contexts_formal dmn_pkg.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_contexts_formal.sv
banks: read_slang -D DMN_SMALL -D CTX_FETCH -D CTX_BANKS --top dmn_job_ctrl_contexts_formal dmn_pkg.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_job_ctrl_contexts_formal.sv
prep -top dmn_job_ctrl_contexts_formal
flatten
techmap t:$shiftx
memory_map
opt_clean
setundef -anyseq

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_job_fetch.sv
../../rtl/dmn_job_seq.sv
../../rtl/dmn_job_cpl.sv
../../rtl/dmn_job_ctrl.sv
dmn_job_ctrl_contexts_formal.sv
