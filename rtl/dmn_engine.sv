// Detection datapath: one sequencer and one scalar element per job context,
// the pass arbiter, the Σ⁻¹ and Σ_y triangles, row broadcast, MAC array and
// adder tree. Every token from a sequencer or from the Σ_y source moves down
// one delay line with its context and bank, and each unit takes it at its
// own stage, so the stage numbers below are the whole schedule of a pass. Shared
// units use one stage in every mode; the arbiter keeps the scale pass's early
// Σ⁻¹ read clear of the other passes.
module dmn_engine
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input  logic                                     clk,
  input  logic                                     rst_n,
  input  job_params_t   [      CONTEXTS-1:0]       job_params,
  input  logic          [      CONTEXTS-1:0]       engine_start,
  input  logic          [      CONTEXTS-1:0]       job_flush,
  // a context holds the banks of its job
  input  logic          [      CONTEXTS-1:0]       banks_held,
  // RAM quiet mode from the power controller
  input  logic                                     si_ram_quiet = 1'b0,
  input  logic          [        NBANKS-1:0]       sy_ram_quiet = '0,
  output logic          [      CONTEXTS-1:0]       engine_done,
  output engine_stats_t [      CONTEXTS-1:0]       engine_stats,
  output logic          [      CONTEXTS-1:0]       engine_busy,
  // a token or result anywhere in the datapath, for the clock gate
  output logic                                     engine_inflight,
  // Σ_y wordline writes
  input  logic                                     sy_wr_valid,
  input  ap_bank_t                                 sy_wr_bank,
  input  logic          [          WL_W-1:0]       sy_wr_wordline,
  input  sy_line_t                                 sy_wr_line,
  // Σ_y source passes (sample variant)
  input  token_t                                   src_token,
  input  y_line_t       [               1:0]       src_y_bank,
  input  logic                                     src_flags_clear,
  input  ap_bank_t                                 src_flags_bank,
  output logic                                     src_write_last,
  output logic                                     src_saturated,
  input  logic                                     src_window_valid,
  input  logic          [FRAME_WINDOW_W-1:0]       src_window,
  output logic                                     src_blocked,
  output logic                                     src_room,
  // β of the users in hand, one word of every bank
  output logic          [      CONTEXTS-1:0]       beta_rd_valid,
  output logic          [      CONTEXTS-1:0][USER_W-1:0] beta_rd_user,
  input  beta_t         [        NBANKS-1:0]       beta_rd_data,
  // signature read
  output logic                                     sig_rd_valid,
  output logic          [        USER_W-1:0]       sig_rd_user,
  input  sig_word_t                                sig_rd_data,
  // γ̂ stores
  output logic          [      CONTEXTS-1:0]       gamma_rd_valid,
  output logic          [      CONTEXTS-1:0][USER_W-1:0] gamma_rd_user,
  input  gamma_t        [      CONTEXTS-1:0]       gamma_rd_data,
  output logic          [      CONTEXTS-1:0]       gamma_wr_valid,
  output logic          [      CONTEXTS-1:0][USER_W-1:0] gamma_wr_user,
  output gamma_t        [      CONTEXTS-1:0]       gamma_wr_data,
  // convergence records
  output logic          [      CONTEXTS-1:0]       rec_valid,
  input  logic          [      CONTEXTS-1:0]       rec_ready,
  output conv_record_t  [      CONTEXTS-1:0]       rec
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

  // Token delay line. A source token never meets a sequencer token, because
  // the arbiter grants only passes that end before the next source pass.
  token_t [CONTEXTS-1:0] seq_token;
  token_t                issue_token;
  token_t                engine_token;
  token_t [  ST_SUM:1]   stage_token;
  token_t [  ST_SUM:0]   tok;
  logic                  token_inflight;

  function automatic int unsigned bank_index(ap_bank_t bank);
    return (NBANKS > 1) ? int'(bank) : 0;
  endfunction

  // Bank ownership. AP i of the job in context c sits in bank job_bank(c, i),
  // and an ordinary job (no AP word) has one AP. A bank is held while the
  // context holding its job's banks says so, and takes its parameters from
  // that job's AP record.
  logic     [NBANKS-1:0]                   bank_held;
  ctx_t     [NBANKS-1:0]                   bank_owner;
  ap_bank_t [NBANKS-1:0]                   bank_ap;
  logic     [NBANKS-1:0][CONTEXTS-1:0]     bank_of_job;

  always_comb begin
    for (int bank = 0; bank < NBANKS; bank++) begin
      bank_held[bank] = 1'b0;
      bank_owner[bank] = '0;
      bank_ap[bank] = '0;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        bank_of_job[bank][ctx] = 1'b0;
        for (int ap = 0; ap < NBANKS; ap++) begin
          if (job_bank(ctx_t'(ctx), ap_bank_t'(ap)) == ap_bank_t'(bank) &&
              (ap == 0 || ap < int'(job_params[ctx].num_aps))) begin
            bank_of_job[bank][ctx] = 1'b1;
            if (banks_held[ctx] || !bank_held[bank]) begin
              bank_owner[bank] = ctx_t'(ctx);
              bank_ap[bank] = ap_bank_t'(ap);
            end
          end
        end
        bank_held[bank] = bank_held[bank] || (bank_of_job[bank][ctx] && banks_held[ctx]);
      end
    end
  end

  // Job values of each bank from its owner, and each context's own L
  logic [  NBANKS-1:0][         L_W-1:0]  bank_rows;
  logic [  NBANKS-1:0][INV_SIGMA2_W-1:0]  bank_inv_sigma2;
  logic [  NBANKS-1:0][     INV_M_W-1:0]  bank_inv_m;
  logic [CONTEXTS-1:0][         L_W-1:0]  ctx_rows;

  always_comb begin
    for (int bank = 0; bank < NBANKS; bank++) begin
      bank_rows[bank] = job_params[bank_owner[bank]].sig_len;
      bank_inv_sigma2[bank] = job_params[bank_owner[bank]].aps[bank_ap[bank]].inv_sigma2;
      bank_inv_m[bank] = job_params[bank_owner[bank]].aps[bank_ap[bank]].inv_m;
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      ctx_rows[ctx] = job_params[ctx].sig_len;
    end
  end

  // Pending rank-1 terms by bank, each from the sequencer of the bank's owner
  logic     [CONTEXTS-1:0][NBANKS-1:0]     seq_rank1_active;
  g_value_t [CONTEXTS-1:0][NBANKS-1:0]     seq_rank1_g;
  logic     [  NBANKS-1:0]                 rank1_active;
  g_value_t [  NBANKS-1:0]                 rank1_g;

  always_comb begin
    for (int bank = 0; bank < NBANKS; bank++) begin
      rank1_active[bank] = bank_held[bank] && seq_rank1_active[bank_owner[bank]][bank];
      rank1_g[bank] = bank_held[bank] ? seq_rank1_g[bank_owner[bank]][bank] : '0;
    end
  end

  always_comb begin
    issue_token = seq_token[0];
    for (int ctx = 1; ctx < CONTEXTS; ctx++) begin
      if (seq_token[ctx].valid) begin
        issue_token = seq_token[ctx];
      end
    end
  end

  assign engine_token = src_token.valid ? src_token : issue_token;

  dmn_token_pipe #(
      .DEPTH   (ST_SUM),
      .CONTEXTS(CONTEXTS)
  ) u_token (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (job_flush),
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

  // Sequencers and pass arbiter
  logic     [CONTEXTS-1:0]                 pass_req;
  logic     [CONTEXTS-1:0][PASS_LEN_W-1:0] pass_len;
  logic     [CONTEXTS-1:0]                 pass_grant;
  logic     [CONTEXTS-1:0][    USER_W-1:0] next_user;
  gamma_t   [CONTEXTS-1:0]                 gamma_old;
  logic     [CONTEXTS-1:0]                 result_valid;
  e_value_t [CONTEXTS-1:0]                 result_d;
  // g of the first cluster position, observed by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  g_value_t [CONTEXTS-1:0]                 result_g;
  // verilator lint_on UNUSEDSIGNAL
  gamma_t   [CONTEXTS-1:0]                 result_gamma;
  logic     [CONTEXTS-1:0]                 result_rejected;
  logic     [CONTEXTS-1:0]                 result_saturated;
  logic     [CONTEXTS-1:0]                 datapath_saturated;
  g_value_t [CONTEXTS-1:0][NBANKS_MAX-1:0] result_g_all;
  logic     [CONTEXTS-1:0][     APS_W-1:0] cluster_count;
  beta_t    [CONTEXTS-1:0][NBANKS_MAX-1:0] cluster_beta;
  weight_t  [CONTEXTS-1:0][NBANKS_MAX-1:0] cluster_weight;

  dmn_pass_arbiter #(
      .CONTEXTS   (CONTEXTS),
      .SOURCE_LEAD(ST_SI_READ - ST_SY_READ)
  ) u_arbiter (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_flush       (job_flush),
    .pass_req        (pass_req),
    .pass_len        (pass_len),
    .src_window_valid(src_window_valid),
    .src_window      (src_window),
    .src_blocked     (src_blocked),
    .src_room        (src_room),
    .pass_grant      (pass_grant)
  );

  // verilator lint_off PINCONNECTEMPTY
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_sequencer
    dmn_sequencer #(
        .CTX     (ctx),
        .LOAD_GAP(LOAD_GAP),
        .C_GAP   (C_GAP),
        .SY_GAP  (SY_GAP)
    ) u_sequencer (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_params        (job_params[ctx]),
      .engine_start      (engine_start[ctx]),
      .job_flush         (job_flush[ctx]),
      .engine_done       (engine_done[ctx]),
      .engine_stats      (engine_stats[ctx]),
      .engine_busy       (engine_busy[ctx]),
      .issue_token       (seq_token[ctx]),
      .pass_req          (pass_req[ctx]),
      .pass_len          (pass_len[ctx]),
      .pass_grant        (pass_grant[ctx]),
      .bank_rank1_active (seq_rank1_active[ctx]),
      .bank_rank1_g      (seq_rank1_g[ctx]),
      .beta_rd_valid     (beta_rd_valid[ctx]),
      .beta_rd_user      (beta_rd_user[ctx]),
      .beta_rd_data      (beta_rd_data),
      .cluster_count     (cluster_count[ctx]),
      .cluster_beta      (cluster_beta[ctx]),
      .cluster_weight    (cluster_weight[ctx]),
      .result_g_all      (result_g_all[ctx]),
      .next_user         (next_user[ctx]),
      .gamma_rd_valid    (gamma_rd_valid[ctx]),
      .gamma_rd_user     (gamma_rd_user[ctx]),
      .gamma_rd_data     (gamma_rd_data[ctx]),
      .gamma_wr_valid    (gamma_wr_valid[ctx]),
      .gamma_wr_user     (gamma_wr_user[ctx]),
      .gamma_wr_data     (gamma_wr_data[ctx]),
      .gamma_old         (gamma_old[ctx]),
      .result_valid      (result_valid[ctx]),
      .result_d          (result_d[ctx]),
      .result_gamma      (result_gamma[ctx]),
      .result_rejected   (result_rejected[ctx]),
      .result_saturated  (result_saturated[ctx]),
      .datapath_saturated(datapath_saturated[ctx]),
      .rec_valid         (rec_valid[ctx]),
      .rec_ready         (rec_ready[ctx]),
      .rec               (rec[ctx])
    );
  end
  // verilator lint_on PINCONNECTEMPTY

  // Column registers: b of each bank, chips of each context
  b_word_t [  NBANKS-1:0][LANES-1:0]      col_b;
  logic    [CONTEXTS-1:0][LANES-1:0][1:0] col_code;

  // Row broadcast: fused tokens select at issue, Σ_y tokens take their b
  // rows one cycle before the sum stage on a port of their own.
  //
  // A build token reads its row samples one cycle before the operand stage
  // (stage 3) and its column samples at the operand stage (stage 4). The source
  // rewrites sample r of a bank no earlier than L + r cycles after the first
  // token of the pass on it, and token t reads no sample below r = t, so both
  // reads come in time for every L of at least five.
  token_t                                 bcast_token;
  token_t                                 q_token;
  token_t                                 row_y_token;
  y_line_t                                col_y;
  b_word_t                                row_b_native;
  b_word_t                                row_b_reflected;
  h_word_t                                h_native;
  h_word_t                                h_reflected;
  logic    [      1:0]                    h_code_native;
  logic    [      1:0]                    h_code_reflected;
  logic    [CONTEXTS-1:0]                 h_saturated;
  logic                                   bcast_inflight;

  always_comb begin
    bcast_token = issue_token;
    bcast_token.valid = issue_token.valid && issue_token.mode == PASS_FUSED;
  end

  always_comb begin
    q_token = tok[ST_SUM-1];
    q_token.valid = tok[ST_SUM-1].valid && tok[ST_SUM-1].mode == PASS_SY;
  end

  always_comb begin
    row_y_token = tok[ST_OPERAND-1];
    row_y_token.valid = tok[ST_OPERAND-1].valid && tok[ST_OPERAND-1].mode == PASS_BUILD;
  end

  assign col_y = src_y_bank[tok[ST_OPERAND].bank];

  dmn_row_bcast #(
      .CONTEXTS(CONTEXTS),
      .BANKS   (NBANKS)
  ) u_row_bcast (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (job_flush),
    .sel_token       (bcast_token),
    .rank1_active    (rank1_active),
    .rank1_g         (rank1_g),
    .col_b           (col_b),
    .col_code        (col_code),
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

  // Σ_y triangles, one per bank, written by the loader or by the scale pass.
  // The two never overlap, because the loader fills Σ_y only in the
  // covariance variant and the builder only in the sample variant.
  token_t   [  NBANKS-1:0]                             sy_rd_token;
  logic     [  NBANKS-1:0][LANES-1:0][1:0][SY_W-1:0]   sy_bank_word;
  logic     [   LANES-1:0][      1:0][SY_W-1:0]        sy_lane_word;
  logic     [  NBANKS-1:0][LANES-1:0]                  sy_bank_present;
  logic                                                scale_wr_valid;
  logic     [  NBANKS-1:0]                             sy_mem_wr_valid;
  logic     [        WL_W-1:0]                         sy_mem_wr_wordline;
  sy_line_t                                            sy_mem_wr_line;
  sy_line_t                                            scale_wr_line;
  logic     [   LANES-1:0][      1:0][SI_W-1:0]        si_wr_line;
  logic     [  NBANKS-1:0]                             sy_mem_inflight;
  logic     [  NBANKS-1:0]                             sy_mem_quiet;

  assign scale_wr_valid = tok[ST_TERM].valid && tok[ST_TERM].mode == PASS_SCALE;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      scale_wr_line[lane].re = SY_W'(si_wr_line[lane][0]);
      scale_wr_line[lane].im = SY_W'(si_wr_line[lane][1]);
    end
  end

  assign sy_mem_wr_wordline = scale_wr_valid ? tok[ST_TERM].wordline : sy_wr_wordline;
  assign sy_mem_wr_line = scale_wr_valid ? scale_wr_line : sy_wr_line;

  // Σ_y words to the lanes. Each triangle holds the words of its absent
  // lanes, but the banks hold different ones, so a lane keeps the bank it
  // last took a present word from until it is present again. Otherwise the
  // words of absent lanes would move at every change of bank.
  if (NBANKS > 1) begin : g_sy_select
    ap_bank_t [LANES-1:0] sy_select_q;
    logic                 sy_operand;

    assign sy_operand = tok[ST_OPERAND].valid && tok[ST_OPERAND].mode == PASS_SY;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic     sy_take;
      ap_bank_t sy_select;

      assign sy_take   = sy_operand && sy_bank_present[bank_index(tok[ST_OPERAND].ap_bank)][lane];
      assign sy_select = sy_take ? tok[ST_OPERAND].ap_bank : sy_select_q[lane];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sy_select_q[lane] <= '0;
        end else if (sy_take) begin
          sy_select_q[lane] <= tok[ST_OPERAND].ap_bank;
        end
      end

      assign sy_lane_word[lane] = sy_bank_word[bank_index(sy_select)][lane];
    end
  end else begin : g_sy_one_bank
    logic sy_present_unused;

    assign sy_present_unused = |sy_bank_present;
    assign sy_lane_word      = sy_bank_word[0];
  end

  // Each Σ_y instance holds one bank, so it ignores the token's bank
  for (genvar bank = 0; bank < NBANKS; bank++) begin : g_sy_mem
    logic     sy_rd_valid;
    sy_line_t sy_bank_wr_line;

    assign sy_rd_valid = tok[ST_SY_READ].valid && tok[ST_SY_READ].mode == PASS_SY &&
        bank_index(tok[ST_SY_READ].ap_bank) == bank;

    assign sy_mem_wr_valid[bank] = (sy_wr_valid && bank_index(sy_wr_bank) == bank) ||
        (scale_wr_valid && bank_index(tok[ST_TERM].ap_bank) == bank);

    // A bank that no job holds stays quiet whatever the power controller says
    assign sy_mem_quiet[bank] = sy_ram_quiet[bank] || !bank_held[bank];

    // The other banks' reads and writes pass the same wordline and line
    // nets. We hold this RAM's read wordline and zero its write line between
    // its own accesses, so that its pins stay still while it is quiet.
    if (NBANKS > 1) begin : g_pin_hold
      logic [WL_W-1:0] rd_wordline_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_wordline_q <= '0;
        end else if (sy_rd_valid) begin
          rd_wordline_q <= tok[ST_SY_READ].wordline;
        end
      end

      always_comb begin
        sy_rd_token[bank] = tok[ST_SY_READ];
        sy_rd_token[bank].valid = sy_rd_valid;
        sy_rd_token[bank].ap_bank = '0;
        if (!sy_rd_valid) begin
          sy_rd_token[bank].wordline = rd_wordline_q;
        end
      end

      assign sy_bank_wr_line = sy_mem_wr_valid[bank] ? sy_mem_wr_line : '0;
    end else begin : g_no_pin_hold
      always_comb begin
        sy_rd_token[bank] = tok[ST_SY_READ];
        sy_rd_token[bank].valid = sy_rd_valid;
        sy_rd_token[bank].ap_bank = '0;
      end

      assign sy_bank_wr_line = sy_mem_wr_line;
    end

    // verilator lint_off PINCONNECTEMPTY
    dmn_tri_mem #(
        .PART_W  (SY_W),
        .TWO_PORT(1'b0),
        .CONTEXTS(CONTEXTS),
        .BANKS   (1)
    ) u_sy_mem (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (job_flush),
      .flags_clear    (1'b0),
      .ram_quiet      (sy_mem_quiet[bank]),
      .num_rows       (bank_rows[bank]),
      .inv_sigma2     (bank_inv_sigma2[bank]),
      .rd_token       (sy_rd_token[bank]),
      .lane_token     (),
      .lane_word      (sy_bank_word[bank]),
      .lane_mirror_im (),
      .lane_native    (),
      .lane_reflected (),
      .lane_diagonal  (),
      .lane_present   (sy_bank_present[bank]),
      .lane_present_im(),
      .wr_valid       (sy_mem_wr_valid[bank]),
      .wr_bank        ('0),
      .wr_wordline    (sy_mem_wr_wordline),
      .wr_line        (sy_bank_wr_line),
      .written        (),
      .inflight       (sy_mem_inflight[bank])
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  // Σ⁻¹ triangles of every bank in one memory, the bank in the top address
  // bits: read at ST_SI_READ, written back at ST_TERM. In the sample
  // variant it holds the accumulator of the build passes. A scale token reads
  // it at ST_SY_READ instead, so that the accumulator reaches the operand
  // stage; the arbiter keeps the other passes' reads out of its way.
  token_t                                              si_rd_token;
  logic     [   LANES-1:0][      1:0][SI_W-1:0]        si_lane_word;
  logic     [   LANES-1:0][SI_W:0]                     si_lane_mirror_im;
  logic                                                si_wr_valid;
  logic     [  NBANKS-1:0]                             si_flags_clear;
  logic                                                si_mem_inflight;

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
      ((tok[ST_TERM].mode == PASS_FUSED && rank1_active[bank_index(tok[ST_TERM].ap_bank)]) ||
       tok[ST_TERM].mode == PASS_BUILD);

  // The flags of a bank clear at the start of the job it belongs to and when
  // the builder hands the bank back
  for (genvar bank = 0; bank < NBANKS; bank++) begin : g_flags_clear
    assign si_flags_clear[bank] = |(engine_start & bank_of_job[bank]) ||
        (src_flags_clear && bank_index(src_flags_bank) == bank);
  end

  // verilator lint_off PINCONNECTEMPTY
  dmn_tri_mem #(
      .PART_W  (SI_W),
      .TWO_PORT(1'b1),
      .CONTEXTS(CONTEXTS),
      .BANKS   (NBANKS)
  ) u_si_mem (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (job_flush),
    .flags_clear    (si_flags_clear),
    .ram_quiet      (si_ram_quiet),
    .num_rows       (bank_rows),
    .inv_sigma2     (bank_inv_sigma2),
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
    .wr_bank        (tok[ST_TERM].ap_bank),
    .wr_wordline    (tok[ST_TERM].wordline),
    .wr_line        (si_wr_line),
    .written        (),
    .inflight       (si_mem_inflight)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Chips of the context's next user: read with its c token, loaded into its
  // column registers one cycle later
  logic chips_load;

  assign sig_rd_valid = tok[ST_TERM].valid && tok[ST_TERM].mode == PASS_FINAL && tok[ST_TERM].last;
  assign sig_rd_user = tok[ST_TERM].first ? gamma_rd_user[tok[ST_TERM].ctx] :
                                            next_user[tok[ST_TERM].ctx];
  assign chips_load = tok[ST_CHIPS].valid && tok[ST_CHIPS].mode == PASS_FINAL &&
      tok[ST_CHIPS].last;

  // MAC array and tree. Build and scale tokens stop at the term stage.
  token_t                                              tree_token;
  logic     [   LANES-1:0][1:0][  TERM_W-1:0]          lane_term;
  logic     [   LANES-1:0]                             lane_native;
  logic     [   LANES-1:0]                             lane_diagonal;
  logic     [   LANES-1:0]                             lane_present;

  // Lanes at or above LANES/2 are never reflected or diagonal, so the tree
  // takes the lower half of these
  // verilator lint_off UNUSEDSIGNAL
  logic     [   LANES-1:0][1:0][  TERM_W-1:0]          lane_term_diag;
  logic     [   LANES-1:0]                             lane_reflected;
  logic     [   LANES-1:0]                             lane_present_im;
  // verilator lint_on UNUSEDSIGNAL
  // Observed by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic     [   LANES-1:0][1:0][MIRROR_W-1:0]          mirror_line;
  // verilator lint_on UNUSEDSIGNAL
  logic     [CONTEXTS-1:0]                             array_saturated;
  logic                                                scale_saturated;
  token_t                                              sum_token;
  t_word_t                                             native_sum;
  t_word_t                                             reflected_sum;
  logic                                                array_inflight;
  logic                                                tree_inflight;

  dmn_mac_array #(
      .CONTEXTS(CONTEXTS),
      .BANKS   (NBANKS)
  ) u_array (
    .clk             (clk),
    .rst_n           (rst_n),
    .num_rows        (bank_rows),
    .ctx_rows        (ctx_rows),
    .rank1_active    (rank1_active),
    .op_token        (tok[ST_OPERAND]),
    .h_native        (h_native),
    .h_reflected     (h_reflected),
    .h_code_native   (h_code_native),
    .h_code_reflected(h_code_reflected),
    .sy_word         (sy_lane_word),
    .col_y           (col_y),
    .inv_m           (bank_inv_m),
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
    .col_b           (col_b),
    .col_code        (col_code),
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
      .LATENCY (TREE_REGISTERS),
      .CONTEXTS(CONTEXTS)
  ) u_tree (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (job_flush),
    .in_token       (tree_token),
    .lane_term      (lane_term),
    .lane_term_diag (lane_term_diag[HALF-1:0]),
    .lane_native    (lane_native),
    .lane_reflected (lane_reflected[HALF-1:0]),
    .lane_diagonal  (lane_diagonal),
    .lane_present   (lane_present),
    .lane_present_im(lane_present_im[HALF-1:0]),
    .col_code       (col_code),
    .out_token      (sum_token),
    .native_sum     (native_sum),
    .reflected_sum  (reflected_sum),
    .inflight       (tree_inflight)
  );

  assign datapath_saturated = array_saturated | h_saturated;

  // Source pass results, both in the cycle of the wordline write
  assign src_write_last = tok[ST_TERM].valid && tok[ST_TERM].last &&
      (tok[ST_TERM].mode == PASS_BUILD || tok[ST_TERM].mode == PASS_SCALE);
  assign src_saturated = scale_saturated;

  // Scalar elements, each fed by the sum-stage tokens of its own context
  logic     [CONTEXTS-1:0] c_valid;
  logic     [CONTEXTS-1:0] q_valid;
  logic     [CONTEXTS-1:0] c_first;
  c_value_t                c_value;
  logic     [CONTEXTS-1:0] scalar_inflight;

  assign c_value = C_W'(native_sum.re);

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_scalar
    logic own_token;

    assign own_token = sum_token.valid && sum_token.ctx == ctx_t'(ctx);
    // c tokens of a cluster carry their position in the wordline field
    assign c_valid[ctx] = own_token && sum_token.mode == PASS_FINAL && !sum_token.first;
    assign c_first[ctx] = sum_token.wordline == '0;
    assign q_valid[ctx] = own_token && sum_token.mode == PASS_SY;

    dmn_scalar u_scalar (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (job_flush[ctx]),
      .c_valid            (c_valid[ctx]),
      .c_first            (c_first[ctx]),
      .cluster_count      (cluster_count[ctx]),
      .cluster_beta       (cluster_beta[ctx]),
      .cluster_weight     (cluster_weight[ctx]),
      .c_value            (c_value),
      .gamma_old          (gamma_old[ctx]),
      .q_valid            (q_valid[ctx]),
      .q_last             (q_valid[ctx] && sum_token.last),
      .q_native_present   (sum_token.native_present),
      .q_b_native         (row_b_native),
      .q_t_native         (native_sum),
      .q_reflected_present(sum_token.reflected_present),
      .q_b_reflected      (row_b_reflected),
      .q_t_reflected      (reflected_sum),
      .result_valid       (result_valid[ctx]),
      .result_d           (result_d[ctx]),
      .result_g           (result_g[ctx]),
      .result_g_all       (result_g_all[ctx]),
      .result_gamma       (result_gamma[ctx]),
      .result_rejected    (result_rejected[ctx]),
      .result_saturated   (result_saturated[ctx]),
      .inflight           (scalar_inflight[ctx])
    );
  end

  // In-flight indication. Each unit registers the occupancy of its own
  // stages, including the token or flag that enters in the cycle it is
  // formed, so this is a small OR of flops. The sequencers' state and γ̂ and
  // record writes are covered by engine_busy and engine_done.
  assign engine_inflight = token_inflight || (|sy_mem_inflight) || si_mem_inflight ||
      bcast_inflight || array_inflight || tree_inflight || (|scalar_inflight);

endmodule
