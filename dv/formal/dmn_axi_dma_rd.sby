[tasks]
bus
client0 client
client1 client
client2 client
client3 client
last
cover

[options]
bus: mode prove
client: mode prove
client: depth 1
last: mode bmc
last: depth 14
cover: mode cover
cover: depth 14

[engines]
bus: abc pdr
client: smtbmc yices
last: abc bmc3
cover: smtbmc yices

[script]
# Each client task tracks one client; OBSERVED=4 (NUM_RD) tracks them all
bus: read_slang --top dmn_axi_dma_rd_formal dmn_pkg.sv dmn_formal_start.sv dmn_fifo.sv dmn_dma_request.sv dmn_dma_burst_queue.sv dmn_dma_ctx_track.sv dmn_rr_arbiter.sv dmn_axi_dma_rd.sv dmn_axi_dma_rd_formal.sv
client0: read_slang --top dmn_axi_dma_rd_formal -G OBSERVED=0 -G BURST_QUEUE_DEPTH=1 -G REQUEST_BEATS_MAX=4 -G PAGE_END=1 dmn_pkg.sv dmn_formal_start.sv dmn_fifo.sv dmn_dma_request.sv dmn_dma_burst_queue.sv dmn_dma_ctx_track.sv dmn_rr_arbiter.sv dmn_axi_dma_rd.sv dmn_axi_dma_rd_formal.sv
client1: read_slang --top dmn_axi_dma_rd_formal -G OBSERVED=1 -G BURST_QUEUE_DEPTH=1 -G REQUEST_BEATS_MAX=4 -G PAGE_END=1 dmn_pkg.sv dmn_formal_start.sv dmn_fifo.sv dmn_dma_request.sv dmn_dma_burst_queue.sv dmn_dma_ctx_track.sv dmn_rr_arbiter.sv dmn_axi_dma_rd.sv dmn_axi_dma_rd_formal.sv
client2: read_slang --top dmn_axi_dma_rd_formal -G OBSERVED=2 -G BURST_QUEUE_DEPTH=1 -G REQUEST_BEATS_MAX=4 -G PAGE_END=1 dmn_pkg.sv dmn_formal_start.sv dmn_fifo.sv dmn_dma_request.sv dmn_dma_burst_queue.sv dmn_dma_ctx_track.sv dmn_rr_arbiter.sv dmn_axi_dma_rd.sv dmn_axi_dma_rd_formal.sv
client3: read_slang --top dmn_axi_dma_rd_formal -G OBSERVED=3 -G BURST_QUEUE_DEPTH=1 -G REQUEST_BEATS_MAX=4 -G PAGE_END=1 dmn_pkg.sv dmn_formal_start.sv dmn_fifo.sv dmn_dma_request.sv dmn_dma_burst_queue.sv dmn_dma_ctx_track.sv dmn_rr_arbiter.sv dmn_axi_dma_rd.sv dmn_axi_dma_rd_formal.sv
last: read_slang --top dmn_axi_dma_rd_formal -G OBSERVED=4 -G BURST_QUEUE_DEPTH=1 -G REQUEST_BEATS_MAX=4 -G PAGE_END=1 dmn_pkg.sv dmn_formal_start.sv dmn_fifo.sv dmn_dma_request.sv dmn_dma_burst_queue.sv dmn_dma_ctx_track.sv dmn_rr_arbiter.sv dmn_axi_dma_rd.sv dmn_axi_dma_rd_formal.sv
cover: read_slang --top dmn_axi_dma_rd_formal -G OBSERVED=4 -G BURST_QUEUE_DEPTH=1 -G REQUEST_BEATS_MAX=4 -G PAGE_END=1 dmn_pkg.sv dmn_formal_start.sv dmn_fifo.sv dmn_dma_request.sv dmn_dma_burst_queue.sv dmn_dma_ctx_track.sv dmn_rr_arbiter.sv dmn_axi_dma_rd.sv dmn_axi_dma_rd_formal.sv
prep -top dmn_axi_dma_rd_formal
memory_map
opt -fast
# Bit-level cells, so that the data and address bits no property reads are removed
simplemap
opt_clean
cd dmn_axi_dma_rd_formal
bus: chformal -assert -remove t:$check n:*client_* n:*invariant_* %u %i
# The last flag is proved to the stated depth only, in its own task
client: chformal -assert -remove t:$check n:*in_page n:*client_last_on_last %u %i
last: chformal -assert -remove t:$check n:*client_last_on_last %d
cover: chformal -assert -remove
bus: chformal -cover -remove
client: chformal -cover -remove
last: chformal -cover -remove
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
dmn_axi_dma_rd_formal.sv
