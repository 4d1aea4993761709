[tasks]
one
two
two_end

[options]
mode prove
one: depth 6
two: depth 6
two_end: depth 6

[engines]
smtbmc yices

# With one context the queue must follow the owed-frame count of the
# single-job front end; with two, the frame-owner properties, and in two_end
# also that the end of one job leaves the other's flowing frame in place.
# Pushes carry 1 to 31 frames, at most NBANKS for a job that holds banks.
# All three are k-induction proofs of depth 6, so they hold for any run
# length, but only while fewer than 2^16 - 64 frames are owed, which the
# environment assumes.
[script]
one: read_slang --top dmn_stream_rx_formal -D DMN_SMALL -D DMN_ONE_CONTEXT dmn_pkg.sv dmn_formal_start.sv dmn_stream_rx.sv dmn_stream_rx_formal.sv
two: read_slang --top dmn_stream_rx_formal -D DMN_SMALL dmn_pkg.sv dmn_formal_start.sv dmn_stream_rx.sv dmn_stream_rx_formal.sv
two_end: read_slang --top dmn_stream_rx_formal -D DMN_SMALL -D STREAM_RX_OTHER_END dmn_pkg.sv dmn_formal_start.sv dmn_stream_rx.sv dmn_stream_rx_formal.sv
prep -top dmn_stream_rx_formal
memory_map
opt -fast

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_stream_rx.sv
dmn_formal_start.sv
dmn_stream_rx_formal.sv
