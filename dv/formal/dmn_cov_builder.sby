[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

# The cover task shows that the environment lets a fill end
[script]
prove: read_slang -D DMN_SMALL --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_cov_builder_formal.sv
cover: read_slang -D DMN_SMALL -D COV_BUILDER_COVER --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_cov_builder_formal.sv
prep -top dmn_cov_builder_formal

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_cov_builder.sv
dmn_cov_builder_formal.sv
