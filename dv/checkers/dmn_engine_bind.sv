// Checker binds for the detection datapath

bind dmn_engine dmn_engine_checker #(
    .ST_SUM    (ST_SUM),
    .ST_SI_READ(ST_SI_READ),
    .ST_TERM   (ST_TERM)
) u_engine_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_params        (job_params),
    .engine_start      (engine_start),
    .job_flush         (job_flush),
    .engine_busy       (engine_busy),
    .engine_done       (engine_done),
    .tok               (tok),
    .seq_token         (seq_token),
    .src_token         (src_token),
    .src_flags_clear   (src_flags_clear),
    .src_write_last    (src_write_last),
    .scale_wr_valid    (scale_wr_valid),
    .bcast_token       (bcast_token),
    .si_rd_token       (si_rd_token),
    .sy_rd_token       (sy_rd_token),
    .si_wr_valid       (si_wr_valid),
    .si_wr_line        (si_wr_line),
    .mirror_line       (mirror_line),
    .lane_native       (lane_native),
    .lane_reflected    (lane_reflected),
    .lane_present      (lane_present),
    .lane_diagonal     (lane_diagonal),
    .lane_present_im   (lane_present_im),
    .rank1_active      (rank1_active),
    .sy_wr_valid       (sy_wr_valid),
    .c_valid           (c_valid),
    .gamma_old         (gamma_old),
    .result_valid      (result_valid),
    .result_d          (result_d),
    .result_g          (result_g),
    .result_gamma      (result_gamma),
    .result_rejected   (result_rejected),
    .gamma_wr_valid    (gamma_wr_valid),
    .gamma_wr_user     (gamma_wr_user),
    .gamma_wr_data     (gamma_wr_data),
    .rec_valid         (rec_valid),
    .rec_ready         (rec_ready),
    .rec               (rec),
    .chips_load        (chips_load),
    .sig_rd_data       (sig_rd_data),
    .col_code          (col_code),
    .datapath_saturated(datapath_saturated),
    .result_saturated  (result_saturated),
    .engine_stats      (engine_stats)
);

bind dmn_mac_lane dmn_mac_lane_checker #(
    .LANE(LANE)
) u_lane_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .rank1_active(rank1_active),
    .op_token    (op_token),
    .role_op     (role_op),
    .op_x_q      (op_x_q),
    .op_y_q      (op_y_q),
    .sy_word     (sy_word),
    .comb_token  (comb_token),
    .comb_present(comb_present),
    .si_word     (si_word)
);
