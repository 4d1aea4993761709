// Detection datapath: sequencer, the Σ⁻¹ and Σ_y triangles, row broadcast,
// MAC array, adder tree and scalar element. Every token from the sequencer, or
// from the Σ_y source while the sequencer is idle, moves down one delay line,
// and each unit takes it at its own stage, so the stage numbers below are the
// whole schedule of a pass.
module dmn_engine
  import dmn_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  job_params_t                job_params,
  input  logic                       engine_start,
  input  logic                       job_flush,
  // RAM quiet mode from the power controller
  input  logic                       si_ram_quiet = 1'b0,
  input  logic                       sy_ram_quiet = 1'b0,
  output logic                       engine_done,
  output engine_stats_t              engine_stats,
  output logic                       engine_busy,
  // a token or result anywhere in the datapath, for the clock gate
  output logic                       engine_inflight,
  // Σ_y wordline writes
  input  logic                       sy_wr_valid,
  input  logic          [  WL_W-1:0] sy_wr_wordline,
  input  sy_line_t                   sy_wr_line,
  // Σ_y source passes (sample variant)
  input  token_t                     src_token,
  input  y_line_t              [1:0] src_y_bank,
  input  logic                       src_flags_clear,
  output logic                       src_write_last,
  output logic                       src_saturated,
  // signature read
  output logic                       sig_rd_valid,
  output logic          [USER_W-1:0] sig_rd_user,
  input  sig_word_t                  sig_rd_data,
  // γ̂ store
  output logic                       gamma_rd_valid,
  output logic          [USER_W-1:0] gamma_rd_user,
  input  gamma_t                     gamma_rd_data,
  output logic                       gamma_wr_valid,
  output logic          [USER_W-1:0] gamma_wr_user,
  output gamma_t                     gamma_wr_data,
  // convergence record
  output logic                       rec_valid,
  input  logic                       rec_ready,
  output conv_record_t               rec
);

  localparam int unsigned TERM_W = SY_W + B_W + 2;
  localparam int unsigned MIRROR_W = SI_W + 1;

  // Stage of each step, counted from the sequencer's token register
  localparam int unsigned ST_SY_READ = 2;
  localparam int unsigned ST_OPERAND = 4;
  localparam int unsigned ST_SI_READ = 6;
  localparam int unsigned ST_COMBINE = 8;
  localparam int unsigned ST_TERM = 9;
  localparam int unsigned ST_ACC = 10;
  localparam int unsigned ST_CHIPS = ST_TERM + 1;

  // Sum stages of the tree: carry-save groups of 16 until two vectors are
  // left, then one carry-propagate stage
  function automatic int unsigned tree_registers(int unsigned inputs);
    int unsigned vectors;
    int unsigned stages;
    vectors = inputs;
    stages  = 1;
    while (vectors > 2) begin
      vectors = 2 * ((vectors + 15) / 16);
      stages++;
    end
    return stages;
  endfunction

  localparam int unsigned TREE_REGISTERS = tree_registers(LANES);
  localparam int unsigned ST_SUM = ST_TERM + 1 + TREE_REGISTERS;

  // Spacing of the tokens: b is final one cycle after the finalize token's
  // row-sum stage, and the chips land one cycle after the load token's
  localparam int unsigned LOAD_GAP = ST_CHIPS + 1;
  localparam int unsigned C_GAP = ST_SUM + 1 - ST_COMBINE;
  localparam int unsigned SY_GAP = ST_SUM + 1 - ST_OPERAND;

  // Token delay line. Source tokens come only while the sequencer is idle.
  token_t            seq_token;
  token_t            engine_token;

  // One job: every per-context input of the datapath units takes its value
  logic     [CONTEXTS-1:0]                   unit_flush;
  logic     [CONTEXTS-1:0]                   unit_rank1_active;
  g_value_t [CONTEXTS-1:0]                   unit_rank1_g;
  logic     [CONTEXTS-1:0][         L_W-1:0] unit_num_rows;
  logic     [CONTEXTS-1:0][INV_SIGMA2_W-1:0] unit_inv_sigma2;
  logic     [CONTEXTS-1:0][     INV_M_W-1:0] unit_inv_m;
  logic     [CONTEXTS-1:0]                   unit_si_flags_clear;

  assign unit_flush = {CONTEXTS{job_flush}};
  assign unit_num_rows = {CONTEXTS{job_params.sig_len}};
  assign unit_inv_sigma2 = {CONTEXTS{job_params.inv_sigma2}};
  assign unit_inv_m = {CONTEXTS{job_params.inv_m}};

  token_t [ST_SUM:1] stage_token;
  token_t [ST_SUM:0] tok;
  logic              token_inflight;

  assign engine_token = src_token.valid ? src_token : seq_token;

  dmn_token_pipe #(
      .DEPTH(ST_SUM)
  ) u_token (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (unit_flush),
    .in_token   (engine_token),
    .stage_token(stage_token),
    .inflight   (token_inflight)
  );

  always_comb begin
    tok[0] = engine_token;
    for (int stage = 1; stage <= ST_SUM; stage++) begin
      tok[stage] = stage_token[stage];
    end
  end

  // Sequencer
  logic                  rank1_active;
  g_value_t              rank1_g;
  logic     [USER_W-1:0] next_user;
  logic     [USER_W-1:0] current_user;
  gamma_t                gamma_old;
  logic                  result_valid;
  e_value_t              result_d;
  g_value_t              result_g;
  gamma_t                result_gamma;
  logic                  result_rejected;
  logic                  result_saturated;
  logic                  datapath_saturated;

  dmn_sequencer #(
      .LOAD_GAP(LOAD_GAP),
      .C_GAP   (C_GAP),
      .SY_GAP  (SY_GAP)
  ) u_sequencer (
    .clk               (clk),
    .rst_n             (rst_n),
    .job_params        (job_params),
    .engine_start      (engine_start),
    .job_flush         (job_flush),
    .engine_done       (engine_done),
    .engine_stats      (engine_stats),
    .engine_busy       (engine_busy),
    .issue_token       (seq_token),
    .rank1_active      (rank1_active),
    .rank1_g           (rank1_g),
    .next_user         (next_user),
    .gamma_rd_valid    (gamma_rd_valid),
    .gamma_rd_user     (gamma_rd_user),
    .gamma_rd_data     (gamma_rd_data),
    .gamma_wr_valid    (gamma_wr_valid),
    .gamma_wr_user     (gamma_wr_user),
    .gamma_wr_data     (gamma_wr_data),
    .gamma_old         (gamma_old),
    .result_valid      (result_valid),
    .result_d          (result_d),
    .result_g          (result_g),
    .result_gamma      (result_gamma),
    .result_rejected   (result_rejected),
    .result_saturated  (result_saturated),
    .datapath_saturated(datapath_saturated),
    .rec_valid         (rec_valid),
    .rec_ready         (rec_ready),
    .rec               (rec)
  );

  assign current_user = gamma_rd_user;
  assign unit_rank1_active = {CONTEXTS{rank1_active}};
  assign unit_rank1_g = {CONTEXTS{rank1_g}};

  // Column registers. Context 0 is observed by the testbench and the checker.
  b_word_t [CONTEXTS-1:0][LANES-1:0]      ctx_col_b;
  logic    [CONTEXTS-1:0][LANES-1:0][1:0] ctx_col_code;
  // verilator lint_off UNUSEDSIGNAL
  b_word_t [   LANES-1:0]                 col_b;
  logic    [   LANES-1:0][     1:0]       col_code;
  // verilator lint_on UNUSEDSIGNAL

  assign col_b = ctx_col_b[0];
  assign col_code = ctx_col_code[0];

  // Row broadcast: fused tokens select at issue, Σ_y tokens take their q
  // operands on a select of their own one cycle before their row sums.
  //
  // A build token reads its row samples one cycle before the operand stage
  // (stage 3) and its column samples at the operand stage (stage 4). The source
  // rewrites sample r of a bank no earlier than L + r cycles after the first
  // token of the pass on it, and token t reads no sample below r = t, so both
  // reads come in time for every L of at least five.
  token_t                   bcast_token;
  token_t                   q_token;
  token_t                   row_y_token;
  y_line_t                  col_y;
  b_word_t                  row_b_native;
  b_word_t                  row_b_reflected;
  h_word_t                  h_native;
  h_word_t                  h_reflected;
  logic    [      1:0]      h_code_native;
  logic    [      1:0]      h_code_reflected;
  logic    [CONTEXTS-1:0]   h_saturated;
  logic                     bcast_inflight;

  always_comb begin
    bcast_token = seq_token;
    bcast_token.valid = seq_token.valid && seq_token.mode == PASS_FUSED;
    q_token = tok[ST_SUM-1];
    q_token.valid = tok[ST_SUM-1].valid && tok[ST_SUM-1].mode == PASS_SY;
  end

  always_comb begin
    row_y_token = tok[ST_OPERAND-1];
    row_y_token.valid = tok[ST_OPERAND-1].valid && tok[ST_OPERAND-1].mode == PASS_BUILD;
  end

  assign col_y = src_y_bank[tok[ST_OPERAND].bank];

  dmn_row_bcast u_row_bcast (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (unit_flush),
    .sel_token       (bcast_token),
    .rank1_active    (unit_rank1_active),
    .rank1_g         (unit_rank1_g),
    .col_b           (ctx_col_b),
    .col_code        (ctx_col_code),
    .q_token         (q_token),
    .row_y_token     (row_y_token),
    .y_bank          (src_y_bank),
    .row_b_native    (row_b_native),
    .row_b_reflected (row_b_reflected),
    .h_native        (h_native),
    .h_reflected     (h_reflected),
    .h_code_native   (h_code_native),
    .h_code_reflected(h_code_reflected),
    .h_saturated     (h_saturated),
    .inflight        (bcast_inflight)
  );

  // Σ_y triangle, written from outside or by the scale pass. The two never
  // overlap, because the loader fills Σ_y only in the covariance variant.
  token_t                                      sy_rd_token;
  logic     [LANES-1:0][1:0][SY_W-1:0]         sy_lane_word;
  logic                                        scale_wr_valid;
  logic                                        sy_mem_wr_valid;
  logic     [ WL_W-1:0]                        sy_mem_wr_wordline;
  sy_line_t                                    sy_mem_wr_line;
  sy_line_t                                    scale_wr_line;
  logic     [LANES-1:0][1:0][SI_W-1:0]         si_wr_line;
  logic                                        sy_mem_inflight;

  always_comb begin
    sy_rd_token = tok[ST_SY_READ];
    sy_rd_token.valid = tok[ST_SY_READ].valid && tok[ST_SY_READ].mode == PASS_SY;
  end

  assign scale_wr_valid = tok[ST_TERM].valid && tok[ST_TERM].mode == PASS_SCALE;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      scale_wr_line[lane].re = SY_W'(si_wr_line[lane][0]);
      scale_wr_line[lane].im = SY_W'(si_wr_line[lane][1]);
    end
  end

  assign sy_mem_wr_valid = sy_wr_valid || scale_wr_valid;
  assign sy_mem_wr_wordline = scale_wr_valid ? tok[ST_TERM].wordline : sy_wr_wordline;
  assign sy_mem_wr_line = scale_wr_valid ? scale_wr_line : sy_wr_line;

  // verilator lint_off PINCONNECTEMPTY
  dmn_tri_mem #(
      .PART_W  (SY_W),
      .TWO_PORT(1'b0),
      .CONTEXTS(1)
  ) u_sy_mem (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (job_flush),
    .flags_clear    (1'b0),
    .ram_quiet      (sy_ram_quiet),
    .num_rows       (job_params.sig_len),
    .inv_sigma2     (job_params.inv_sigma2),
    .rd_token       (sy_rd_token),
    .lane_token     (),
    .lane_word      (sy_lane_word),
    .lane_mirror_im (),
    .lane_native    (),
    .lane_reflected (),
    .lane_diagonal  (),
    .lane_present   (),
    .lane_present_im(),
    .wr_valid       (sy_mem_wr_valid),
    .wr_ctx         ('0),
    .wr_wordline    (sy_mem_wr_wordline),
    .wr_line        (sy_mem_wr_line),
    .written        (),
    .inflight       (sy_mem_inflight)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Σ⁻¹ triangle: read at ST_SI_READ, written back at ST_TERM. In the sample
  // variant it holds the accumulator of the build passes. A scale token reads
  // it at ST_SY_READ instead, so that the accumulator reaches the operand
  // stage; a scale pass never overlaps another pass.
  token_t                               si_rd_token;
  logic   [LANES-1:0][   1:0][SI_W-1:0] si_lane_word;
  logic   [LANES-1:0][SI_W:0]           si_lane_mirror_im;
  logic                                 si_wr_valid;
  logic                                 si_flags_clear;
  logic                                 si_mem_inflight;

  always_comb begin
    if (tok[ST_SY_READ].valid && tok[ST_SY_READ].mode == PASS_SCALE) begin
      si_rd_token = tok[ST_SY_READ];
    end else begin
      si_rd_token = tok[ST_SI_READ];
      si_rd_token.valid = tok[ST_SI_READ].valid &&
          (tok[ST_SI_READ].mode == PASS_FUSED || tok[ST_SI_READ].mode == PASS_BUILD);
    end
  end

  assign si_wr_valid = tok[ST_TERM].valid &&
      ((tok[ST_TERM].mode == PASS_FUSED && rank1_active) || tok[ST_TERM].mode == PASS_BUILD);
  assign si_flags_clear = engine_start || src_flags_clear;
  assign unit_si_flags_clear = {CONTEXTS{si_flags_clear}};

  // verilator lint_off PINCONNECTEMPTY
  dmn_tri_mem #(
      .PART_W  (SI_W),
      .TWO_PORT(1'b1)
  ) u_si_mem (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (unit_flush),
    .flags_clear    (unit_si_flags_clear),
    .ram_quiet      (si_ram_quiet),
    .num_rows       (unit_num_rows),
    .inv_sigma2     (unit_inv_sigma2),
    .rd_token       (si_rd_token),
    .lane_token     (),
    .lane_word      (si_lane_word),
    .lane_mirror_im (si_lane_mirror_im),
    .lane_native    (),
    .lane_reflected (),
    .lane_diagonal  (),
    .lane_present   (),
    .lane_present_im(),
    .wr_valid       (si_wr_valid),
    .wr_ctx         (tok[ST_TERM].ctx),
    .wr_wordline    (tok[ST_TERM].wordline),
    .wr_line        (si_wr_line),
    .written        (),
    .inflight       (si_mem_inflight)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Chips of the next user: read with the c token, loaded one cycle later
  logic chips_load;

  assign sig_rd_valid = tok[ST_TERM].valid && tok[ST_TERM].mode == PASS_FINAL && tok[ST_TERM].last;
  assign sig_rd_user = tok[ST_TERM].first ? current_user : next_user;
  assign chips_load = tok[ST_CHIPS].valid && tok[ST_CHIPS].mode == PASS_FINAL && tok[ST_CHIPS].last;

  // MAC array and tree. Build and scale tokens stop at the term stage.
  token_t                                 tree_token;
  logic    [LANES-1:0][1:0][  TERM_W-1:0] lane_term;
  logic    [LANES-1:0]                    lane_native;
  logic    [LANES-1:0]                    lane_diagonal;
  logic    [LANES-1:0]                    lane_present;

  // Lanes at or above LANES/2 are never reflected or diagonal, so the tree
  // takes the lower half of these
  // verilator lint_off UNUSEDSIGNAL
  logic    [LANES-1:0][1:0][  TERM_W-1:0] lane_term_diag;
  logic    [LANES-1:0]                    lane_reflected;
  logic    [LANES-1:0]                    lane_present_im;
  // verilator lint_on UNUSEDSIGNAL
  // Observed by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic    [LANES-1:0][1:0][MIRROR_W-1:0] mirror_line;
  // verilator lint_on UNUSEDSIGNAL
  logic    [CONTEXTS-1:0]                 array_saturated;
  logic                                   scale_saturated;
  token_t                                 sum_token;
  t_word_t                                native_sum;
  t_word_t                                reflected_sum;
  logic                                   array_inflight;
  logic                                   tree_inflight;

  dmn_mac_array u_array (
    .clk             (clk),
    .rst_n           (rst_n),
    .num_rows        (unit_num_rows),
    .rank1_active    (unit_rank1_active),
    .op_token        (tok[ST_OPERAND]),
    .h_native        (h_native),
    .h_reflected     (h_reflected),
    .h_code_native   (h_code_native),
    .h_code_reflected(h_code_reflected),
    .sy_word         (sy_lane_word),
    .col_y           (col_y),
    .inv_m           (unit_inv_m),
    .comb_token      (tok[ST_COMBINE]),
    .si_word         (si_lane_word),
    .si_mirror_im    (si_lane_mirror_im),
    .term_token      (tok[ST_TERM]),
    .lane_term       (lane_term),
    .lane_term_diag  (lane_term_diag),
    .lane_native     (lane_native),
    .lane_reflected  (lane_reflected),
    .lane_diagonal   (lane_diagonal),
    .lane_present    (lane_present),
    .lane_present_im (lane_present_im),
    .wr_line         (si_wr_line),
    .mirror_line     (mirror_line),
    .acc_token       (tok[ST_ACC]),
    .sum_token       (sum_token),
    .native_sum      (native_sum),
    .reflected_sum   (reflected_sum),
    .a_load          (chips_load),
    .a_ctx           (tok[ST_CHIPS].ctx),
    .a_chips         (sig_rd_data),
    .col_b           (ctx_col_b),
    .col_code        (ctx_col_code),
    .saturated       (array_saturated),
    .scale_saturated (scale_saturated),
    .inflight        (array_inflight)
  );

  always_comb begin
    tree_token = tok[ST_TERM];
    tree_token.valid = tok[ST_TERM].valid && tok[ST_TERM].mode != PASS_BUILD &&
        tok[ST_TERM].mode != PASS_SCALE;
  end

  dmn_adder_tree #(
      .LATENCY(TREE_REGISTERS)
  ) u_tree (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (unit_flush),
    .in_token       (tree_token),
    .lane_term      (lane_term),
    .lane_term_diag (lane_term_diag[HALF-1:0]),
    .lane_native    (lane_native),
    .lane_reflected (lane_reflected[HALF-1:0]),
    .lane_diagonal  (lane_diagonal),
    .lane_present   (lane_present),
    .lane_present_im(lane_present_im[HALF-1:0]),
    .col_code       (ctx_col_code),
    .out_token      (sum_token),
    .native_sum     (native_sum),
    .reflected_sum  (reflected_sum),
    .inflight       (tree_inflight)
  );

  assign datapath_saturated = (|array_saturated) || (|h_saturated);

  // Source pass results, both in the cycle of the wordline write
  assign src_write_last = tok[ST_TERM].valid && tok[ST_TERM].last &&
      (tok[ST_TERM].mode == PASS_BUILD || tok[ST_TERM].mode == PASS_SCALE);
  assign src_saturated = scale_saturated;

  // Scalar element
  logic     c_valid;
  c_value_t c_value;
  logic     q_valid;
  logic     scalar_inflight;

  assign c_valid = sum_token.valid && sum_token.mode == PASS_FINAL && sum_token.last &&
      !sum_token.first;
  assign c_value = C_W'(native_sum.re);
  assign q_valid = sum_token.valid && sum_token.mode == PASS_SY;

  dmn_scalar u_scalar (
    .clk                (clk),
    .rst_n              (rst_n),
    .flush              (job_flush),
    .c_valid            (c_valid),
    .c_value            (c_value),
    .gamma_old          (gamma_old),
    .q_valid            (q_valid),
    .q_last             (q_valid && sum_token.last),
    .q_native_present   (sum_token.native_present),
    .q_b_native         (row_b_native),
    .q_t_native         (native_sum),
    .q_reflected_present(sum_token.reflected_present),
    .q_b_reflected      (row_b_reflected),
    .q_t_reflected      (reflected_sum),
    .result_valid       (result_valid),
    .result_d           (result_d),
    .result_g           (result_g),
    .result_gamma       (result_gamma),
    .result_rejected    (result_rejected),
    .result_saturated   (result_saturated),
    .inflight           (scalar_inflight)
  );

  // In-flight indication. Each unit registers the occupancy of its own
  // stages, including the token or flag that enters in the cycle it is
  // formed, so this is a small OR of flops. The sequencer's state and γ̂ and
  // record writes are covered by engine_busy and engine_done.
  assign engine_inflight = token_inflight || sy_mem_inflight || si_mem_inflight || bcast_inflight
                        || array_inflight || tree_inflight || scalar_inflight;

endmodule
