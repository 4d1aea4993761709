// Checker binds for the stream front end and the covariance builder

bind dmn_stream_rx dmn_stream_rx_checker u_stream_rx_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .stream_enable      (stream_enable),
  .job_params         (job_params),
  .fill_start         (fill_start),
  .job_flush          (job_flush),
  .job_end            (job_end),
  .smp_tvalid         (smp_tvalid),
  .smp_tready         (smp_tready),
  .smp_tlast          (smp_tlast),
  .sample_valid       (sample_valid),
  .sample_antenna_end (sample_antenna_end),
  .fill_error         (fill_error),
  .owed               (owed_q)
);

bind dmn_cov_builder dmn_cov_builder_checker u_cov_builder_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .job_params         (job_params),
  .fill_start         (fill_start),
  .job_flush          (job_flush),
  .sample_valid       (sample_valid),
  .sample_row         (sample_row),
  .sample_antenna_end (sample_antenna_end),
  .bank_fill          (bank_fill_q),
  .src_token          (src_token),
  .src_flags_clear    (src_flags_clear),
  .src_write_last     (src_write_last),
  .fill_done          (fill_done)
);
