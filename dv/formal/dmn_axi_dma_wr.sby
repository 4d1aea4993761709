[tasks]
bus
client

[options]
bus: mode prove
client: mode prove
client: depth 1

[engines]
bus: abc pdr
client: smtbmc yices

[script]
bus: read_slang --top dmn_axi_dma_wr_formal dmn_pkg.sv dmn_formal_start.sv dmn_fifo.sv dmn_dma_request.sv dmn_dma_burst_queue.sv dmn_dma_ctx_track.sv dmn_rr_arbiter.sv dmn_axi_dma_wr.sv dmn_axi_dma_wr_formal.sv
client: read_slang --top dmn_axi_dma_wr_formal -G BURST_QUEUE_DEPTH=1 -G REQUEST_BEATS_MAX=4 dmn_pkg.sv dmn_formal_start.sv dmn_fifo.sv dmn_dma_request.sv dmn_dma_burst_queue.sv dmn_dma_ctx_track.sv dmn_rr_arbiter.sv dmn_axi_dma_wr.sv dmn_axi_dma_wr_formal.sv
prep -top dmn_axi_dma_wr_formal
memory_map
opt -fast
# Bit-level cells, so that the data and address bits no property reads are removed
simplemap
opt_clean
cd dmn_axi_dma_wr_formal
bus: chformal -assert -remove t:$check n:*client_* n:*invariant_* %u %i
client: chformal -assert -remove t:$check n:*client_* n:*invariant_* %u %d
cd ..

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_fifo.sv
../../rtl/dmn_dma_request.sv
../../rtl/dmn_dma_burst_queue.sv
../../rtl/dmn_dma_ctx_track.sv
../../rtl/dmn_rr_arbiter.sv
../../rtl/dmn_axi_dma_wr.sv
dmn_formal_start.sv
dmn_axi_dma_wr_formal.sv
