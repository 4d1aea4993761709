rtl/dmn_pkg.sv
rtl/dmn_cov_loader.sv
dv/checkers/dmn_host_units_checker.sv
dv/unit/tb_cov_loader.sv
