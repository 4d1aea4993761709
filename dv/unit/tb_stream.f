rtl/dmn_pkg.sv
rtl/dmn_stream_rx.sv
rtl/dmn_cov_builder.sv
dv/checkers/dmn_stream_rx_checker.sv
dv/checkers/dmn_cov_builder_checker.sv
dv/checkers/dmn_sample_binds.sv
dv/unit/tb_stream.sv
