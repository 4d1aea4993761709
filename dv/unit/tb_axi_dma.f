rtl/dmn_pkg.sv
rtl/dmn_fifo.sv
rtl/dmn_dma_request.sv
rtl/dmn_dma_burst_queue.sv
rtl/dmn_dma_ctx_track.sv
rtl/dmn_rr_arbiter.sv
rtl/dmn_axi_dma_rd.sv
rtl/dmn_axi_dma_wr.sv
rtl/dmn_axi_dma.sv
dv/bfm/dmn_axi_mem.sv
dv/checkers/dmn_fifo_checker.sv
dv/checkers/dmn_axi_checker.sv
dv/checkers/dmn_dma_checker.sv
dv/checkers/dmn_dma_binds.sv
dv/unit/tb_axi_dma.sv
