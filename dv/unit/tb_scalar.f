rtl/dmn_pkg.sv
rtl/dmn_multiplier.sv
rtl/dmn_divider.sv
rtl/dmn_scalar_combine.sv
rtl/dmn_scalar.sv
dv/checkers/dmn_scalar_checker.sv
dv/unit/tb_scalar.sv
