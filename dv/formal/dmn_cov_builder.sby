[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D DMN_SMALL --top dmn_cov_builder_formal dmn_pkg.sv dmn_cov_builder.sv dmn_cov_builder_formal.sv
prep -top dmn_cov_builder_formal

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_cov_builder.sv
dmn_cov_builder_formal.sv
