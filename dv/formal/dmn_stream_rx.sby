[tasks]
one
two
two_end

[options]
one: mode prove
two: mode bmc
two_end: mode bmc
one: depth 6
two: depth 5
two_end: depth 5

[engines]
smtbmc yices

# With one context the queue must follow the owed-frame count of the
# single-job front end; with two, the frame-owner properties, and in two_end
# also that the end of one job leaves the other's flowing frame in place.
# Pushes carry 1 to 31 frames, at most NBANKS for a job that holds banks.
# The one-context task is a k-induction proof of depth 6, so it holds for any
# run length while fewer than 2^16 - 64 frames are owed, which the
# environment assumes. Since the entries carry frame counts, the two-context
# tasks are bounded checks of 5 cycles from reset only: the solver did not
# finish step 6 of either in several minutes, and their induction was not
# decided in 30 minutes.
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
