rtl/dmn_pkg.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/dmn_ram_1rw.sv
rtl/dmn_fifo.sv
rtl/dmn_dma_burst_queue.sv
rtl/dmn_list_scan.sv
rtl/dmn_result_writer.sv
dv/checkers/dmn_host_units_checker.sv
dv/checkers/dmn_list_scan_checker.sv
dv/checkers/dmn_list_scan_expect.sv
dv/checkers/dmn_list_scan_proof_checker.sv
dv/checkers/dmn_dma_checker.sv
dv/checkers/dmn_dma_binds.sv
dv/unit/tb_result_writer.sv
