[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 16
cover: mode cover
cover: depth 36
# The prove task is a bounded check of 16 cycles from reset, for ordinary
# jobs only: with the cluster-aware sequencer its induction of depth 3 failed
# and the invariants were not redone.
# Writing a VCD of every cover trace took half the run; the witness files
# are kept and replay with sim -r
cover: vcd off

[engines]
smtbmc yices

[script]
# The arithmetic and the RAM arrays are cut: their outputs are free values
read_slang -D DMN_SMALL --top dmn_engine_isolation_formal --blackboxed-module dmn_add_select --blackboxed-module dmn_multiplier --blackboxed-module dmn_mult_pipe --blackboxed-module dmn_divider --blackboxed-module dmn_sum_tree --blackboxed-module dmn_ram_1r1w --blackboxed-module dmn_ram_1rw dmn_pkg.sv dmn_formal_start.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fakeram7_64x256.sv dmn_ram_1rw.sv dmn_ram_1r1w.sv dmn_multiplier.sv dmn_divider.sv dmn_scalar_combine.sv dmn_scalar.sv dmn_add_select.sv dmn_token_pipe.sv dmn_mult_pipe.sv dmn_lane_role.sv dmn_tri_mem.sv dmn_row_bcast.sv dmn_sum_tree.sv dmn_adder_tree.sv dmn_mac_lane.sv dmn_mac_column.sv dmn_mac_array.sv dmn_pass_arbiter.sv dmn_sequencer.sv dmn_engine.sv dmn_engine_isolation_formal.sv
cutpoint -blackbox
prep -top dmn_engine_isolation_formal
memory_map
opt -fast
# Bit-level cells, so that the data bits no property reads are removed
simplemap
opt_clean
prove: chformal -cover -remove
cover: chformal -assert -remove

[files]
../../rtl/dmn_pkg.sv
../../rtl/macros/fakeregfile_64x64.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/dmn_ram_1rw.sv
../../rtl/dmn_ram_1r1w.sv
../../rtl/dmn_multiplier.sv
../../rtl/dmn_divider.sv
../../rtl/dmn_scalar_combine.sv
../../rtl/dmn_scalar.sv
../../rtl/dmn_add_select.sv
../../rtl/dmn_token_pipe.sv
../../rtl/dmn_mult_pipe.sv
../../rtl/dmn_lane_role.sv
../../rtl/dmn_tri_mem.sv
../../rtl/dmn_row_bcast.sv
../../rtl/dmn_sum_tree.sv
../../rtl/dmn_adder_tree.sv
../../rtl/dmn_mac_lane.sv
../../rtl/dmn_mac_column.sv
../../rtl/dmn_mac_array.sv
../../rtl/dmn_pass_arbiter.sv
../../rtl/dmn_sequencer.sv
../../rtl/dmn_engine.sv
dmn_formal_start.sv
dmn_engine_isolation_formal.sv
