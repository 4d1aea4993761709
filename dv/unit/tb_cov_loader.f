rtl/dmn_pkg.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/dmn_ram_1rw.sv
rtl/dmn_cov_loader.sv
rtl/dmn_beta_loader.sv
rtl/dmn_beta_store.sv
dv/checkers/dmn_host_units_checker.sv
dv/unit/tb_cov_loader.sv
