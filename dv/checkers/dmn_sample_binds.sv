// Checker binds for the stream port register, the stream front end and the covariance builder

// Bound to the top, which also holds the builder's room for the open frame
bind dmn_top_sample dmn_stream_skid_checker u_stream_skid_checker (
  .clk          (clk),
  .rst_n        (rst_n_sync),
  .stream_enable(stream_enable),
  .smp_tvalid   (smp_tvalid),
  .smp_tready   (smp_tready),
  .smp_tdata    (smp_tdata),
  .smp_tlast    (smp_tlast),
  .port_valid   (port_valid),
  .port_data    (port_data),
  .port_last    (port_last),
  .port_ready   (port_ready),
  .port_wanted  (port_wanted),
  .port_offered (port_offered),
  .frame_open   (frame_open),
  .frame_room   (frame_room)
);

bind dmn_stream_rx dmn_stream_rx_checker #(
    .CONTEXTS(CONTEXTS)
) u_stream_rx_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .stream_enable      (stream_enable),
  .job_params         (job_params),
  .fill_start         (fill_start),
  .job_flush          (job_flush),
  .job_end            (job_end),
  .frame_push         (frame_push),
  .frame_push_drop    (frame_push_drop),
  .frame_push_ctx     (frame_push_ctx),
  .frame_push_count   (frame_push_count),
  .banks_held         (banks_held),
  .frame_ctx          (frame_ctx),
  .frame_ap           (frame_ap),
  .frame_room         (frame_room),
  .frame_room_next    (frame_room_next),
  .port_valid         (port_valid),
  .port_ready         (port_ready),
  .port_last          (port_last),
  .port_wanted        (port_wanted),
  .sample_valid       (sample_valid),
  .sample_ctx         (sample_ctx),
  .sample_antenna_end (sample_antenna_end),
  .fill_error         (fill_error),
  .fill               (fill_q),
  .owners             (owner_q),
  .owner_frames       (frames_q),
  .tail_drops         (tail_drops_q)
);

bind dmn_cov_builder dmn_cov_builder_checker #(
    .CONTEXTS(CONTEXTS)
) u_cov_builder_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .job_params         (job_params),
  .fill_start         (fill_start),
  .job_flush          (job_flush),
  .frame_begin        (frame_begin),
  .frame_ctx          (frame_ctx),
  .frame_ap           (frame_ap),
  .sample_valid       (sample_valid),
  .sample_ctx         (sample_ctx),
  .sample_row         (sample_row),
  .sample_antenna_end (sample_antenna_end),
  .bank_fill          (bank_fill_q),
  .src_token          (src_token),
  .src_flags_clear    (src_flags_clear),
  .src_flags_ctx      (src_flags_ctx),
  .src_flags_bank     (src_flags_bank),
  .src_write_last     (src_write_last),
  .src_window_valid   (src_window_valid),
  .src_window         (src_window),
  .frame_room         (frame_room),
  .window_release     (release_q),
  .fill_done          (fill_done)
);

`ifndef DMN_ONE_CONTEXT
bind dmn_top_sample dmn_context_cover u_context_cover (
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
  .src_window_valid(u_core.u_engine.src_window_valid),
  .frame_push      (u_core.source_frame_push),
  .frame_push_drop (u_core.source_frame_push_drop),
  .frame_push_ctx  (u_core.source_frame_push_ctx),
  .owners          (u_stream_rx.owner_q),
  .tail_drops      (u_stream_rx.tail_drops_q)
);
`endif
