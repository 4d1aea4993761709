[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

# The cover task shows that the proof's environment fills both registers,
# takes a tlast out of the second and a tracked beat that waited at the head
[script]
prove: read_slang --top dmn_stream_skid_formal dmn_pkg.sv dmn_formal_start.sv dmn_formal_track.sv dmn_stream_skid.sv dmn_stream_skid_formal.sv
cover: read_slang --top dmn_stream_skid_formal -D STREAM_SKID_COVER dmn_pkg.sv dmn_formal_start.sv dmn_formal_track.sv dmn_stream_skid.sv dmn_stream_skid_formal.sv
prep -top dmn_stream_skid_formal
memory_map
opt -fast

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_stream_skid.sv
dmn_formal_start.sv
dmn_formal_track.sv
dmn_stream_skid_formal.sv
