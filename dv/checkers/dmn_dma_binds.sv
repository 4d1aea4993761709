// Checker binds for the DMA units, shared by the DMA unit testbench

bind dmn_dma_request dmn_dma_request_checker u_request_checker (.*);

bind dmn_dma_burst_queue dmn_dma_burst_queue_checker #(
  .DEPTH (DEPTH),
  .WIDTH (WIDTH)
) u_queue_checker (.*);

bind dmn_rr_arbiter dmn_rr_arbiter_checker #(
  .CLIENTS (CLIENTS),
  .WIDTH   (WIDTH)
) u_arbiter_checker (.*);

bind dmn_axi_dma dmn_axi_dma_checker u_dma_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .rd_req_valid    (rd_req_valid),
  .rd_req_ready    (rd_req_ready),
  .rd_req_beats    (rd_req_beats),
  .rd_data_valid   (rd_data_valid),
  .rd_data_ready   (rd_data_ready),
  .rd_data         (rd_data),
  .rd_data_last    (rd_data_last),
  .job_flush       (job_flush),
  .dma_error_clear (dma_error_clear),
  .dma_error       (dma_error),
  .rd_grant        (u_rd.grant_any),
  .wr_grant        (u_wr.grant_any),
  .axi_awid        (axi_awid),
  .axi_awvalid     (axi_awvalid),
  .axi_arid        (axi_arid),
  .axi_arlen       (axi_arlen),
  .axi_arvalid     (axi_arvalid),
  .axi_arready     (axi_arready),
  .axi_rid         (axi_rid),
  .axi_rdata       (axi_rdata),
  .axi_rresp       (axi_rresp),
  .axi_rvalid      (axi_rvalid),
  .axi_rready      (axi_rready),
  .axi_bresp       (axi_bresp),
  .axi_bvalid      (axi_bvalid),
  .axi_bready      (axi_bready)
);

bind dmn_axi_dma_wr dmn_axi_dma_wr_checker #(
  .OUTSTANDING_MAX (OUTSTANDING_MAX)
) u_wr_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .grant         (grant_any),
  .grant_client  (grant_index),
  .grant_len     (grant_burst.len),
  .wr_data_valid (wr_data_valid),
  .wr_data_ready (wr_data_ready),
  .wr_data       (wr_data),
  .wr_strb       (wr_strb),
  .wr_idle       (wr_idle),
  .job_flush     (job_flush),
  .drain         (drain_q),
  .tx_empty      (tx_empty),
  .w_take        (w_take),
  .tx_data       (tx_data),
  .tx_strb       (tx_strb),
  .resp_pending  (resp_pending_q),
  .outstanding   (outstanding_q),
  .axi_awid      (axi_awid),
  .axi_awlen     (axi_awlen),
  .axi_awvalid   (axi_awvalid),
  .axi_awready   (axi_awready),
  .axi_wdata     (axi_wdata),
  .axi_wstrb     (axi_wstrb),
  .axi_wlast     (axi_wlast),
  .axi_wvalid    (axi_wvalid),
  .axi_wready    (axi_wready),
  .axi_bid       (axi_bid),
  .axi_bvalid    (axi_bvalid),
  .axi_bready    (axi_bready)
);
