rtl/dmn_pkg.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/dmn_ram_1rw.sv
rtl/dmn_ram_1r1w.sv
rtl/dmn_fifo.sv
rtl/dmn_reset_sync.sv
rtl/dmn_clock_gate.sv
rtl/dmn_power_ctrl.sv
rtl/dmn_multiplier.sv
rtl/dmn_mult_pipe.sv
rtl/dmn_token_pipe.sv
rtl/dmn_lane_role.sv
rtl/dmn_row_bcast.sv
rtl/dmn_add_select.sv
rtl/dmn_sum_tree.sv
rtl/dmn_adder_tree.sv
rtl/dmn_mac_lane.sv
rtl/dmn_mac_column.sv
rtl/dmn_mac_array.sv
rtl/dmn_tri_mem.sv
rtl/dmn_pass_arbiter.sv
rtl/dmn_sequencer.sv
rtl/dmn_divider.sv
rtl/dmn_scalar_combine.sv
rtl/dmn_scalar.sv
rtl/dmn_engine.sv
rtl/dmn_regs.sv
rtl/dmn_job_fetch.sv
rtl/dmn_job_seq.sv
rtl/dmn_job_cpl.sv
rtl/dmn_job_ctrl.sv
rtl/dmn_dma_request.sv
rtl/dmn_dma_burst_queue.sv
rtl/dmn_dma_ctx_track.sv
rtl/dmn_rr_arbiter.sv
rtl/dmn_axi_dma_rd.sv
rtl/dmn_axi_dma_wr.sv
rtl/dmn_axi_dma.sv
rtl/dmn_sig_store.sv
rtl/dmn_beta_loader.sv
rtl/dmn_beta_store.sv
rtl/dmn_list_scan.sv
rtl/dmn_result_writer.sv
rtl/dmn_cov_loader.sv
rtl/dmn_core.sv
rtl/dmn_top_covariance.sv
