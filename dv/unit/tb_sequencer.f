rtl/dmn_pkg.sv
rtl/dmn_pass_arbiter.sv
rtl/dmn_sequencer.sv
dv/checkers/dmn_sequencer_checker.sv
dv/unit/tb_sequencer.sv
