# M33 against the product: the 4 KB cut of the write engine, with the FIFOs
# as black boxes so that only the engine's own logic is compared
[gold]
read_slang dmn_pkg.sv dmn_fifo_box.sv gold.sv --top dmn_axi_dma_wr
prep -top dmn_axi_dma_wr
memory_map
opt_clean

[gate]
read_slang dmn_pkg.sv dmn_fifo_box.sv gate.sv --top dmn_axi_dma_wr
prep -top dmn_axi_dma_wr
memory_map
opt_clean

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
