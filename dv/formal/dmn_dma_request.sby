[tasks]
two_contexts
one_context

[options]
mode prove

[engines]
abc pdr

[script]
two_contexts: read_slang --top dmn_dma_request_formal dmn_pkg.sv dmn_formal_start.sv dmn_dma_request.sv dmn_dma_request_formal.sv
one_context: read_slang --top dmn_dma_request_formal -G CONTEXTS=1 dmn_pkg.sv dmn_formal_start.sv dmn_dma_request.sv dmn_dma_request_formal.sv
prep -top dmn_dma_request_formal
memory_map
opt -fast

[files]
../../rtl/dmn_pkg.sv
../../rtl/dmn_dma_request.sv
dmn_formal_start.sv
dmn_dma_request_formal.sv
