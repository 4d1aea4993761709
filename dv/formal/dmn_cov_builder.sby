[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

# The write counts, the window already given and the end of the fill were
# not decided by abc pdr in 15 minutes, so the bmc task checks them to a
# depth only. The cover task shows that the environment lets both contexts
# fill.
[script]
prove: read_slang -D DMN_SMALL --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_cov_builder_formal.sv
bmc: read_slang -D DMN_SMALL -D COV_BUILDER_COUNTS -D COV_BUILDER_WINDOW --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_cov_builder_formal.sv
cover: read_slang -D DMN_SMALL -D COV_BUILDER_COVER --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_cov_builder_formal.sv
prep -top dmn_cov_builder_formal

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_cov_builder.sv
dmn_cov_builder_formal.sv
