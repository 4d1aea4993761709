// The datapath units of the engine wired for two contexts, with the stages of
// dmn_engine, for the two-context mode of the datapath testbench. The
// testbench plays the sequencer and the scalar element: it issues the tokens
// and gives each context's rank-1 term and next chips. Each context runs on
// its first bank, as an ordinary job does.
module datapath_contexts
  import dmn_pkg::*;
#(
  parameter  int unsigned CONTEXTS = dmn_pkg::CONTEXTS,
  localparam int unsigned TERM_W   = SY_W + B_W + 2,
  localparam int unsigned MIRROR_W = SI_W + 1
) (
  input  logic                                                clk,
  input  logic                                                rst_n,
  input  logic     [CONTEXTS-1:0]                             flush,
  input  logic     [CONTEXTS-1:0]                             flags_clear,
  input  logic     [CONTEXTS-1:0][         L_W-1:0]           num_rows,
  input  logic     [CONTEXTS-1:0][INV_SIGMA2_W-1:0]           inv_sigma2,
  input  logic     [CONTEXTS-1:0]                             rank1_active,
  input  g_value_t [CONTEXTS-1:0]                             rank1_g,
  input  token_t                                              in_token,
  input  logic                                                sy_wr_valid,
  input  ctx_t                                                sy_wr_ctx,
  input  logic     [        WL_W-1:0]                         sy_wr_wordline,
  input  sy_line_t                                            sy_wr_line,
  input  sig_word_t                                           a_chips,
  output token_t                                              chips_token,
  output b_word_t  [CONTEXTS-1:0][       LANES-1:0]           col_b,
  output token_t                                              sum_token,
  output t_word_t                                             native_sum,
  output t_word_t                                             reflected_sum,
  output b_word_t                                             row_b_native,
  output b_word_t                                             row_b_reflected,
  output token_t                                              si_rd_token,
  output logic                                                si_wr_valid,
  output ctx_t                                                si_wr_ctx,
  output logic     [        WL_W-1:0]                         si_wr_wordline,
  output logic     [       LANES-1:0][             1:0][SI_W-1:0] si_wr_line,
  output logic     [CONTEXTS-1:0][        HALF-1:0]           written,
  output logic     [CONTEXTS-1:0]                             saturated
);

  // Stages of dmn_engine, which this harness must follow
  localparam int unsigned ST_SY_READ = 2;
  localparam int unsigned ST_OPERAND = 4;
  localparam int unsigned ST_SI_READ = 6;
  localparam int unsigned ST_COMBINE = 8;
  localparam int unsigned ST_TERM = 9;
  localparam int unsigned ST_ACC = 10;
  localparam int unsigned ST_CHIPS = ST_TERM + 1;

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

  token_t            bank_token;
  token_t [ST_SUM:1] stage_token;
  token_t [ST_SUM:0] tok;
  logic              token_inflight;

  dmn_token_pipe #(
      .DEPTH   (ST_SUM),
      .CONTEXTS(CONTEXTS)
  ) u_token (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .in_token   (bank_token),
    .stage_token(stage_token),
    .inflight   (token_inflight)
  );

  function automatic int unsigned ctx_index(ctx_t ctx);
    return (CONTEXTS > 1) ? int'(ctx) : 0;
  endfunction

  function automatic int unsigned bank_index(ap_bank_t bank);
    return (NBANKS > 1) ? int'(bank) : 0;
  endfunction

  // Bank of each context and the per-bank values of its job
  logic     [NBANKS-1:0]                     bank_flags_clear;
  logic     [NBANKS-1:0][         L_W-1:0]   bank_rows;
  logic     [NBANKS-1:0][INV_SIGMA2_W-1:0]   bank_inv_sigma2;
  logic     [NBANKS-1:0]                     bank_rank1_active;
  g_value_t [NBANKS-1:0]                     bank_rank1_g;
  b_word_t  [NBANKS-1:0][       LANES-1:0]   bank_col_b;
  logic     [NBANKS-1:0][        HALF-1:0]   bank_written;

  always_comb begin
    bank_token = in_token;
    bank_token.ap_bank = job_bank(in_token.ctx, '0);
    bank_flags_clear = '0;
    bank_rows = '0;
    bank_inv_sigma2 = '0;
    bank_rank1_active = '0;
    bank_rank1_g = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      for (int bank = 0; bank < NBANKS; bank++) begin
        if (job_bank(ctx_t'(ctx), '0) == ap_bank_t'(bank)) begin
          bank_flags_clear[bank] = flags_clear[ctx];
          bank_rows[bank] = num_rows[ctx];
          bank_inv_sigma2[bank] = inv_sigma2[ctx];
          bank_rank1_active[bank] = rank1_active[ctx];
          bank_rank1_g[bank] = rank1_g[ctx];
        end
      end
      col_b[ctx] = bank_col_b[bank_index(job_bank(ctx_t'(ctx), '0))];
      written[ctx] = bank_written[bank_index(job_bank(ctx_t'(ctx), '0))];
    end
  end

  always_comb begin
    tok[0] = bank_token;
    for (int stage = 1; stage <= ST_SUM; stage++) begin
      tok[stage] = stage_token[stage];
    end
  end

  // Row broadcast
  logic    [CONTEXTS-1:0][LANES-1:0][1:0] col_code;
  token_t                                 bcast_token;
  token_t                                 q_token;
  token_t                                 row_y_token;
  y_line_t [         1:0]                 y_bank;
  h_word_t                                h_native;
  h_word_t                                h_reflected;
  logic    [         1:0]                 h_code_native;
  logic    [         1:0]                 h_code_reflected;
  logic    [CONTEXTS-1:0]                 h_saturated;
  logic                                   bcast_inflight;

  always_comb begin
    bcast_token = tok[0];
    bcast_token.valid = tok[0].valid && tok[0].mode == PASS_FUSED;
    q_token = tok[ST_SUM-1];
    q_token.valid = tok[ST_SUM-1].valid && tok[ST_SUM-1].mode == PASS_SY;
    row_y_token = '0;
    y_bank = '0;
  end

  dmn_row_bcast #(
      .CONTEXTS(CONTEXTS),
      .BANKS   (NBANKS)
  ) u_row_bcast (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .sel_token       (bcast_token),
    .rank1_active    (bank_rank1_active),
    .rank1_g         (bank_rank1_g),
    .col_b           (bank_col_b),
    .col_code        (col_code),
    .q_token         (q_token),
    .row_y_token     (row_y_token),
    .y_bank          (y_bank),
    .row_b_native    (row_b_native),
    .row_b_reflected (row_b_reflected),
    .h_native        (h_native),
    .h_reflected     (h_reflected),
    .h_code_native   (h_code_native),
    .h_code_reflected(h_code_reflected),
    .h_saturated     (h_saturated),
    .inflight        (bcast_inflight)
  );

  // Σ_y triangles, one per context
  logic [CONTEXTS-1:0][LANES-1:0][1:0][SY_W-1:0] sy_ctx_word;
  logic [LANES-1:0][1:0][SY_W-1:0]               sy_lane_word;

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_sy
    token_t sy_rd_token;

    always_comb begin
      sy_rd_token = tok[ST_SY_READ];
      sy_rd_token.valid = tok[ST_SY_READ].valid && tok[ST_SY_READ].mode == PASS_SY &&
          ctx_index(tok[ST_SY_READ].ctx) == ctx;
    end

    // verilator lint_off PINCONNECTEMPTY
    dmn_tri_mem #(
        .PART_W  (SY_W),
        .TWO_PORT(1'b0),
        .CONTEXTS(1),
        .BANKS   (1)
    ) u_sy_mem (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush[ctx]),
      .flags_clear    (1'b0),
      .ram_quiet      (1'b0),
      .num_rows       (num_rows[ctx]),
      .inv_sigma2     (inv_sigma2[ctx]),
      .rd_token       (sy_rd_token),
      .lane_token     (),
      .lane_word      (sy_ctx_word[ctx]),
      .lane_mirror_im (),
      .lane_native    (),
      .lane_reflected (),
      .lane_diagonal  (),
      .lane_present   (),
      .lane_present_im(),
      .wr_valid       (sy_wr_valid && ctx_index(sy_wr_ctx) == ctx),
      .wr_bank        ('0),
      .wr_wordline    (sy_wr_wordline),
      .wr_line        (sy_wr_line),
      .written        (),
      .inflight       ()
    );
    // verilator lint_on PINCONNECTEMPTY
  end

  assign sy_lane_word = sy_ctx_word[ctx_index(tok[ST_OPERAND].ctx)];

  // Σ⁻¹ triangles of every bank in one memory
  logic [LANES-1:0][1:0][SI_W-1:0] si_lane_word;
  logic [LANES-1:0][SI_W:0]        si_lane_mirror_im;

  always_comb begin
    si_rd_token = tok[ST_SI_READ];
    si_rd_token.valid = tok[ST_SI_READ].valid && tok[ST_SI_READ].mode == PASS_FUSED;
  end

  assign si_wr_valid = tok[ST_TERM].valid && tok[ST_TERM].mode == PASS_FUSED &&
      bank_rank1_active[bank_index(tok[ST_TERM].ap_bank)];
  assign si_wr_ctx = tok[ST_TERM].ctx;
  assign si_wr_wordline = tok[ST_TERM].wordline;

  // verilator lint_off PINCONNECTEMPTY
  dmn_tri_mem #(
      .PART_W  (SI_W),
      .TWO_PORT(1'b1),
      .CONTEXTS(CONTEXTS),
      .BANKS   (NBANKS)
  ) u_si_mem (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .flags_clear    (bank_flags_clear),
    .ram_quiet      (1'b0),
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
    .wr_wordline    (si_wr_wordline),
    .wr_line        (si_wr_line),
    .written        (bank_written),
    .inflight       ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // MAC array and tree
  token_t                                 tree_token;
  logic    [LANES-1:0][1:0][  TERM_W-1:0] lane_term;
  logic    [LANES-1:0][1:0][  TERM_W-1:0] lane_term_diag;
  logic    [LANES-1:0]                    lane_native;
  logic    [LANES-1:0]                    lane_reflected;
  logic    [LANES-1:0]                    lane_diagonal;
  logic    [LANES-1:0]                    lane_present;
  logic    [LANES-1:0]                    lane_present_im;
  logic    [LANES-1:0][1:0][MIRROR_W-1:0] mirror_line;
  logic                                   scale_saturated;
  logic                                   array_inflight;
  logic                                   tree_inflight;
  logic    [CONTEXTS-1:0]                 array_saturated;
  logic                                   chips_load;

  assign chips_token = tok[ST_CHIPS];
  assign chips_load = tok[ST_CHIPS].valid && tok[ST_CHIPS].mode == PASS_FINAL &&
      tok[ST_CHIPS].last;

  dmn_mac_array #(
      .CONTEXTS(CONTEXTS),
      .BANKS   (NBANKS)
  ) u_array (
    .clk             (clk),
    .rst_n           (rst_n),
    .num_rows        (bank_rows),
    .ctx_rows        (num_rows),
    .rank1_active    (bank_rank1_active),
    .op_token        (tok[ST_OPERAND]),
    .h_native        (h_native),
    .h_reflected     (h_reflected),
    .h_code_native   (h_code_native),
    .h_code_reflected(h_code_reflected),
    .sy_word         (sy_lane_word),
    .col_y           ('0),
    .inv_m           ('0),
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
    .a_chips         (a_chips),
    .col_b           (bank_col_b),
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
    .flush          (flush),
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

  assign saturated = array_saturated | h_saturated;

endmodule
