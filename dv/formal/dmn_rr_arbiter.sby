[tasks]
clients2
clients3
clients4

[options]
mode prove

[engines]
abc pdr

[script]
clients2: read_slang --top dmn_rr_arbiter_formal -G CLIENTS=2 dmn_formal_start.sv dmn_formal_track.sv dmn_rr_arbiter.sv dmn_rr_arbiter_formal.sv
clients3: read_slang --top dmn_rr_arbiter_formal -G CLIENTS=3 dmn_formal_start.sv dmn_formal_track.sv dmn_rr_arbiter.sv dmn_rr_arbiter_formal.sv
clients4: read_slang --top dmn_rr_arbiter_formal -G CLIENTS=4 dmn_formal_start.sv dmn_formal_track.sv dmn_rr_arbiter.sv dmn_rr_arbiter_formal.sv
prep -top dmn_rr_arbiter_formal
memory_map
opt -fast

[files]
dmn_formal_start.sv
dmn_formal_track.sv
../../rtl/dmn_rr_arbiter.sv
dmn_rr_arbiter_formal.sv
