[tasks]
depth2
depth3
depth1

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang --top dmn_dma_burst_queue_formal -G DEPTH=2 -G WIDTH=4 dmn_pkg.sv dmn_formal_start.sv dmn_formal_track.sv dmn_dma_burst_queue.sv dmn_dma_burst_queue_formal.sv
depth3: read_slang --top dmn_dma_burst_queue_formal -G DEPTH=3 -G WIDTH=4 dmn_pkg.sv dmn_formal_start.sv dmn_formal_track.sv dmn_dma_burst_queue.sv dmn_dma_burst_queue_formal.sv
depth1: read_slang --top dmn_dma_burst_queue_formal -G DEPTH=1 -G WIDTH=4 dmn_pkg.sv dmn_formal_start.sv dmn_formal_track.sv dmn_dma_burst_queue.sv dmn_dma_burst_queue_formal.sv
prep -top dmn_dma_burst_queue_formal
memory_map
opt -fast

[files]
dmn_formal_start.sv
dmn_formal_track.sv
../../rtl/dmn_pkg.sv
../../rtl/dmn_dma_burst_queue.sv
dmn_dma_burst_queue_formal.sv
