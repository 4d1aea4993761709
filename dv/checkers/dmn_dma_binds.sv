// Checker binds for the DMA units, shared by the DMA unit testbench

bind dmn_dma_request dmn_dma_request_checker #(
  .CONTEXTS (CONTEXTS)
) u_request_checker (.*);

bind dmn_dma_burst_queue dmn_dma_burst_queue_checker #(
  .DEPTH    (DEPTH),
  .WIDTH    (WIDTH),
  .CONTEXTS (CONTEXTS)
) u_queue_checker (.*);

bind dmn_rr_arbiter dmn_rr_arbiter_checker #(
  .CLIENTS (CLIENTS),
  .WIDTH   (WIDTH)
) u_arbiter_checker (.*);

bind dmn_axi_dma dmn_axi_dma_checker #(
  .CONTEXTS           (CONTEXTS),
  .RD_OUTSTANDING_MAX (RD_OUTSTANDING_MAX),
  .WR_OUTSTANDING_MAX (WR_OUTSTANDING_MAX)
) u_dma_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .rd_req_valid    (rd_req_valid),
  .rd_req_ready    (rd_req_ready),
  .rd_req_beats    (rd_req_beats),
  .rd_req_ctx      (rd_req_ctx),
  .rd_data_valid   (rd_data_valid),
  .rd_data_ready   (rd_data_ready),
  .rd_data         (rd_data),
  .rd_data_last    (rd_data_last),
  .job_flush       (job_flush),
  .dma_error_clear (dma_error_clear),
  .dma_error       (dma_error),
  .cpl_error       (cpl_error),
  .dma_idle        (dma_idle),
  .rd_grant        (u_rd.grant_any),
  .rd_grant_client (u_rd.grant_index),
  .rd_grant_len    (u_rd.grant_burst.len),
  .rd_grant_ctx    (u_rd.burst_head_ctx[u_rd.grant_index]),
  .wr_grant        (u_wr.grant_any),
  .wr_grant_client (u_wr.grant_index),
  .wr_grant_ctx    (u_wr.burst_head_ctx[u_wr.grant_index]),
  .axi_awid        (axi_awid),
  .axi_awvalid     (axi_awvalid),
  .axi_arid        (axi_arid),
  .axi_arvalid     (axi_arvalid),
  .axi_rid         (axi_rid),
  .axi_rdata       (axi_rdata),
  .axi_rresp       (axi_rresp),
  .axi_rvalid      (axi_rvalid),
  .axi_rready      (axi_rready),
  .axi_bid         (axi_bid),
  .axi_bresp       (axi_bresp),
  .axi_bvalid      (axi_bvalid),
  .axi_bready      (axi_bready),
  .rd_bus_ctx      (rd_bus_ctx),
  .wr_bus_ctx      (wr_bus_ctx),
  .rd_track_ctx_count (u_rd.track_ctx_count),
  .wr_resp_ctx_count  (u_wr.resp_ctx_count)
);

bind dmn_axi_dma_wr dmn_axi_dma_wr_checker #(
  .CONTEXTS        (CONTEXTS),
  .OUTSTANDING_MAX (OUTSTANDING_MAX)
) u_wr_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .grant         (grant_any),
  .grant_client  (grant_index),
  .grant_len     (grant_burst.len),
  .grant_ctx     (burst_head_ctx[grant_index]),
  .wr_req_valid  (wr_req_valid),
  .wr_req_ready  (wr_req_ready),
  .wr_req_beats  (wr_req_beats),
  .wr_req_ctx    (wr_req_ctx),
  .wr_data_valid (wr_data_valid),
  .wr_data_ready (wr_data_ready),
  .wr_data       (wr_data),
  .wr_strb       (wr_strb),
  .wr_idle       (wr_idle),
  .wr_ctx_idle   (wr_ctx_idle),
  .job_flush     (job_flush),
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
