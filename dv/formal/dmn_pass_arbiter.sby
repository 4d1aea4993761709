[tasks]
safety_ctx2
safety_ctx1
safety_ctx2_full
turns_ctx2
turns_ctx2_full

[options]
mode prove

[engines]
smtbmc yices

[script]
safety_ctx2: read_slang -D DMN_SMALL --top dmn_pass_arbiter_formal dmn_pkg.sv dmn_formal_start.sv dmn_pass_arbiter.sv dmn_pass_arbiter_formal.sv
safety_ctx1: read_slang -D DMN_SMALL -D DMN_ONE_CONTEXT --top dmn_pass_arbiter_formal dmn_pkg.sv dmn_formal_start.sv dmn_pass_arbiter.sv dmn_pass_arbiter_formal.sv
safety_ctx2_full: read_slang --top dmn_pass_arbiter_formal dmn_pkg.sv dmn_formal_start.sv dmn_pass_arbiter.sv dmn_pass_arbiter_formal.sv
turns_ctx2: read_slang -D DMN_SMALL -D ARBITER_TURNS --top dmn_pass_arbiter_formal dmn_pkg.sv dmn_formal_start.sv dmn_pass_arbiter.sv dmn_pass_arbiter_formal.sv
turns_ctx2_full: read_slang -D ARBITER_TURNS --top dmn_pass_arbiter_formal dmn_pkg.sv dmn_formal_start.sv dmn_pass_arbiter.sv dmn_pass_arbiter_formal.sv
prep -top dmn_pass_arbiter_formal

[files]
../../rtl/dmn_pkg.sv
dmn_formal_start.sv
../../rtl/dmn_pass_arbiter.sv
dmn_pass_arbiter_formal.sv
