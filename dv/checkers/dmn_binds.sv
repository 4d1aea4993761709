// Checker binds for the FIFOs, the AXI4 master and the APB4 slave

bind dmn_fifo dmn_fifo_checker #(
  .DEPTH (DEPTH),
  .WIDTH (WIDTH)
) u_fifo_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .push      (push),
  .push_data (push_data),
  .full      (full),
  .pop       (pop),
  .pop_data  (pop_data),
  .empty     (empty),
  .count     (count)
);

bind dmn_axi_dma dmn_axi_checker u_axi_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .axi_awid    (axi_awid),
  .axi_awaddr  (axi_awaddr),
  .axi_awlen   (axi_awlen),
  .axi_awsize  (axi_awsize),
  .axi_awburst (axi_awburst),
  .axi_awcache (axi_awcache),
  .axi_awprot  (axi_awprot),
  .axi_awvalid (axi_awvalid),
  .axi_awready (axi_awready),
  .axi_wdata   (axi_wdata),
  .axi_wstrb   (axi_wstrb),
  .axi_wlast   (axi_wlast),
  .axi_wvalid  (axi_wvalid),
  .axi_wready  (axi_wready),
  .axi_bid     (axi_bid),
  .axi_bresp   (axi_bresp),
  .axi_bvalid  (axi_bvalid),
  .axi_bready  (axi_bready),
  .axi_arid    (axi_arid),
  .axi_araddr  (axi_araddr),
  .axi_arlen   (axi_arlen),
  .axi_arsize  (axi_arsize),
  .axi_arburst (axi_arburst),
  .axi_arcache (axi_arcache),
  .axi_arprot  (axi_arprot),
  .axi_arvalid (axi_arvalid),
  .axi_arready (axi_arready),
  .axi_rid     (axi_rid),
  .axi_rdata   (axi_rdata),
  .axi_rresp   (axi_rresp),
  .axi_rlast   (axi_rlast),
  .axi_rvalid  (axi_rvalid),
  .axi_rready  (axi_rready)
);

bind dmn_regs dmn_apb_checker u_apb_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .apb_psel    (apb_psel),
  .apb_penable (apb_penable),
  .apb_pwrite  (apb_pwrite),
  .apb_paddr   (apb_paddr),
  .apb_pwdata  (apb_pwdata),
  .apb_pstrb   (apb_pstrb),
  .apb_pprot   (apb_pprot),
  .apb_prdata  (apb_prdata),
  .apb_pready  (apb_pready),
  .apb_pslverr (apb_pslverr)
);

bind dmn_sequencer dmn_sequencer_checker #(
  .CTX     (CTX),
  .LOAD_GAP(LOAD_GAP),
  .SY_GAP  (SY_GAP)
) u_sequencer_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .job_params    (job_params),
  .engine_start  (engine_start),
  .job_flush     (job_flush),
  .engine_done   (engine_done),
  .engine_stats  (engine_stats),
  .issue_token   (issue_token),
  .pass_req      (pass_req),
  .pass_grant    (pass_grant),
  .bank_rank1_active(bank_rank1_active),
  .cluster_count (cluster_count),
  .gamma_wr_valid(gamma_wr_valid),
  .gamma_wr_user (gamma_wr_user),
  .result_valid  (result_valid),
  .result_d      (result_d),
  .rec_valid     (rec_valid),
  .rec_ready     (rec_ready),
  .rec           (rec)
);

bind dmn_power_ctrl dmn_power_ctrl_checker #(
  .BUILDER_GATE(BUILDER_GATE),
  .CONTEXTS    (CONTEXTS)
) u_power_ctrl_checker (.*);

// Cover points of the two job contexts, which a build with one context lacks
`ifndef DMN_ONE_CONTEXT
bind dmn_top_covariance dmn_context_cover u_context_cover (
  .clk             (clk),
  .rst_n           (u_core.rst_n),
  .ctx_status      (u_core.ctrl_regs_ctx_status),
  .holds_job       (u_core.u_job_ctrl.holds_job),
  .set_waiting     (u_core.u_job_ctrl.set_waiting),
  .older_ctx       (u_core.u_job_ctrl.older_ctx),
  .cpl_ready       (u_core.u_job_ctrl.cpl_ready),
  .cpl_issue       (u_core.u_job_ctrl.cpl_issue),
  .cq_has_room     (u_core.u_job_ctrl.cq_has_room),
  .abort_take      ({u_core.u_job_ctrl.g_context[1].u_seq.abort_take,
                     u_core.u_job_ctrl.g_context[0].u_seq.abort_take}),
  .error_take      ({u_core.u_job_ctrl.g_context[1].u_seq.error_take,
                     u_core.u_job_ctrl.g_context[0].u_seq.error_take}),
  .dma_error       (u_core.dma_error),
  .load_ctx        (u_core.u_sig_store.load_ctx),
  .join_load       (u_core.u_sig_store.join_load),
  .issue_token     (u_core.u_engine.issue_token),
  .engine_token    (u_core.u_engine.engine_token),
  .pass_req        (u_core.u_engine.pass_req),
  .pass_grant      (u_core.u_engine.pass_grant),
  .src_window_valid(1'b0),
  .frame_push      (1'b0),
  .frame_push_drop (1'b0),
  .frame_push_ctx  (1'b0),
  .owners          ('0),
  .tail_drops      ('0)
);
`endif
