[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

# Bounded from reset only: these properties carry no inductive invariants yet
[script]
read_slang -D DMN_SMALL --top dmn_job_ctrl_contexts_formal dmn_pkg.sv dmn_job_fetch.sv dmn_job_seq.sv dmn_job_cpl.sv dmn_job_ctrl.sv dmn_formal_start.sv dmn_job_ctrl_contexts_formal.sv
prep -top dmn_job_ctrl_contexts_formal
flatten
memory_map
opt_clean
setundef -anyseq

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_job_fetch.sv
../../rtl/dmn_job_seq.sv
../../rtl/dmn_job_cpl.sv
../../rtl/dmn_job_ctrl.sv
dmn_formal_start.sv
dmn_job_ctrl_contexts_formal.sv
