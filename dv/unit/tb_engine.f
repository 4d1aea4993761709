rtl/dmn_pkg.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeram7_64x256.sv
rtl/dmn_ram_1rw.sv
rtl/dmn_ram_1r1w.sv
rtl/dmn_multiplier.sv
rtl/dmn_divider.sv
rtl/dmn_scalar_combine.sv
rtl/dmn_scalar.sv
rtl/dmn_add_select.sv
rtl/dmn_token_pipe.sv
rtl/dmn_mult_pipe.sv
rtl/dmn_lane_role.sv
rtl/dmn_tri_mem.sv
rtl/dmn_row_bcast.sv
rtl/dmn_sum_tree.sv
rtl/dmn_adder_tree.sv
rtl/dmn_mac_lane.sv
rtl/dmn_mac_column.sv
rtl/dmn_mac_array.sv
rtl/dmn_pass_arbiter.sv
rtl/dmn_sequencer.sv
rtl/dmn_engine.sv
dv/checkers/dmn_engine_checker.sv
dv/checkers/dmn_engine_context_checker.sv
dv/checkers/dmn_mac_lane_checker.sv
dv/checkers/dmn_engine_bind.sv
dv/unit/tb_engine.sv
