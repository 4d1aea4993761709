[tasks]
one
two
two_end

[options]
one: mode prove
two: mode bmc
two_end: mode bmc
one: depth 6
two: depth 7
two_end: depth 7

[engines]
one: smtbmc yices
two: smtbmc bitwuzla
two_end: smtbmc bitwuzla

# With one context the queue must follow the owed-frame count of the
# single-job front end; with two, the frame-owner properties, and in two_end
# also that the end of one job leaves the other's flowing frame in place.
# Pushes carry 1 to 31 frames, at most NBANKS for a job that holds banks.
# The one-context task is a k-induction proof of depth 6, so it holds for any
# run length while fewer than 2^16 - 64 frames are owed, which the
# environment assumes. Since the entries carry frame counts, the two-context
# tasks are bounded checks of 7 cycles from reset only. Their induction was
# not decided in 30 minutes with yices, nor in 5 minutes with bitwuzla at
# depth 6. With bitwuzla the first 7 steps take under 2 minutes and step 8
# did not finish in 4, while yices did not finish step 6 in several minutes.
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
