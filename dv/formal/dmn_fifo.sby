[tasks]
depth4
depth3
depth1

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang --top dmn_fifo_formal -G DEPTH=4 -G WIDTH=4 dmn_formal_start.sv dmn_formal_track.sv dmn_fifo.sv dmn_fifo_formal.sv
depth3: read_slang --top dmn_fifo_formal -G DEPTH=3 -G WIDTH=4 dmn_formal_start.sv dmn_formal_track.sv dmn_fifo.sv dmn_fifo_formal.sv
depth1: read_slang --top dmn_fifo_formal -G DEPTH=1 -G WIDTH=4 dmn_formal_start.sv dmn_formal_track.sv dmn_fifo.sv dmn_fifo_formal.sv
prep -top dmn_fifo_formal
memory_map
opt -fast

[files]
dmn_formal_start.sv
dmn_formal_track.sv
../../rtl/dmn_fifo.sv
dmn_fifo_formal.sv
