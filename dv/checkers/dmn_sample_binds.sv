// Checker binds for the stream front end and the covariance builder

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
  .frame_room         (frame_room),
  .smp_tvalid         (smp_tvalid),
  .smp_tready         (smp_tready),
  .smp_tlast          (smp_tlast),
  .sample_valid       (sample_valid),
  .sample_ctx         (sample_ctx),
  .sample_antenna_end (sample_antenna_end),
  .fill_error         (fill_error),
  .owners             (owner_q),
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
  .sample_valid       (sample_valid),
  .sample_ctx         (sample_ctx),
  .sample_row         (sample_row),
  .sample_antenna_end (sample_antenna_end),
  .bank_fill          (bank_fill_q),
  .src_token          (src_token),
  .src_flags_clear    (src_flags_clear),
  .src_flags_ctx      (src_flags_ctx),
  .src_write_last     (src_write_last),
  .src_window_valid   (src_window_valid),
  .src_window         (src_window),
  .frame_room         (frame_room),
  .window_release     (release_q),
  .fill_done          (fill_done)
);
