[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top dmn_stream_rx_formal -D DMN_SMALL dmn_pkg.sv dmn_formal_start.sv dmn_stream_rx.sv dmn_stream_rx_formal.sv
prep -top dmn_stream_rx_formal
memory_map
opt -fast

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_stream_rx.sv
dmn_formal_start.sv
dmn_stream_rx_formal.sv
