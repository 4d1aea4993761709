[tasks]
charge
client
cover

[options]
charge: mode prove
charge: depth 4
client: mode bmc
client: depth 13
cover: mode cover
cover: depth 13

[engines]
charge: smtbmc yices
client: abc bmc3
cover: smtbmc yices

[script]
charge: read_slang --top dmn_axi_dma_rd_contexts_formal dmn_pkg.sv dmn_formal_start.sv dmn_fifo.sv dmn_dma_request.sv dmn_dma_burst_queue.sv dmn_dma_ctx_track.sv dmn_rr_arbiter.sv dmn_axi_dma_rd.sv dmn_axi_dma_rd_contexts_formal.sv
client: read_slang --top dmn_axi_dma_rd_contexts_formal -G BURST_QUEUE_DEPTH=1 dmn_pkg.sv dmn_formal_start.sv dmn_fifo.sv dmn_dma_request.sv dmn_dma_burst_queue.sv dmn_dma_ctx_track.sv dmn_rr_arbiter.sv dmn_axi_dma_rd.sv dmn_axi_dma_rd_contexts_formal.sv
cover: read_slang --top dmn_axi_dma_rd_contexts_formal -G BURST_QUEUE_DEPTH=1 dmn_pkg.sv dmn_formal_start.sv dmn_fifo.sv dmn_dma_request.sv dmn_dma_burst_queue.sv dmn_dma_ctx_track.sv dmn_rr_arbiter.sv dmn_axi_dma_rd.sv dmn_axi_dma_rd_contexts_formal.sv
prep -top dmn_axi_dma_rd_contexts_formal
memory_map
opt -fast
# Bit-level cells, so that the data and address bits no property reads are removed
simplemap
opt_clean
cd dmn_axi_dma_rd_contexts_formal
charge: chformal -assert -remove t:$check n:*client_* %i
client: chformal -assert -remove t:$check n:*client_* %d
cover: chformal -assert -remove
charge: chformal -cover -remove
client: chformal -cover -remove
cd ..

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_fifo.sv
../../rtl/dmn_dma_request.sv
../../rtl/dmn_dma_burst_queue.sv
../../rtl/dmn_dma_ctx_track.sv
../../rtl/dmn_rr_arbiter.sv
../../rtl/dmn_axi_dma_rd.sv
dmn_formal_start.sv
dmn_axi_dma_rd_contexts_formal.sv
