// Engine unit testbench: two jobs, one per context, started together from preloaded Σ_y,
// signatures and parameters, each checked against the model's run of that job alone
module tb_engine;
  import dmn_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned ST_TERM = 9;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  job_params_t   [CONTEXTS-1:0]             job_params;
  logic          [CONTEXTS-1:0]             engine_start;
  logic          [CONTEXTS-1:0]             job_flush;
  logic          [CONTEXTS-1:0]             engine_done;
  engine_stats_t [CONTEXTS-1:0]             engine_stats;
  logic          [CONTEXTS-1:0]             engine_busy;
  logic                                     engine_inflight;
  logic                                     sy_wr_valid;
  ap_bank_t                                 sy_wr_bank;
  logic          [      WL_W-1:0]           sy_wr_wordline;
  sy_line_t                                 sy_wr_line;
  token_t                                   src_token;
  y_line_t       [           1:0]           src_y_bank;
  logic                                     src_write_last;
  logic                                     src_saturated;
  logic                                     sig_rd_valid;
  logic          [    USER_W-1:0]           sig_rd_user;
  sig_word_t                                sig_rd_data;
  logic          [CONTEXTS-1:0]             gamma_rd_valid;
  logic          [CONTEXTS-1:0][USER_W-1:0] gamma_rd_user;
  gamma_t        [CONTEXTS-1:0]             gamma_rd_data;
  logic          [CONTEXTS-1:0]             gamma_wr_valid;
  logic          [CONTEXTS-1:0][USER_W-1:0] gamma_wr_user;
  gamma_t        [CONTEXTS-1:0]             gamma_wr_data;
  logic          [CONTEXTS-1:0]             rec_valid;
  logic          [CONTEXTS-1:0]             rec_ready;
  conv_record_t  [CONTEXTS-1:0]             rec;

  dmn_engine #(
      .CONTEXTS(CONTEXTS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_params      (job_params),
      .engine_start    (engine_start),
      .job_flush       (job_flush),
      .banks_held      ('1),
      .engine_done     (engine_done),
      .engine_stats    (engine_stats),
      .engine_busy     (engine_busy),
      .engine_inflight (engine_inflight),
      .sy_wr_valid     (sy_wr_valid),
      .sy_wr_bank      (sy_wr_bank),
      .sy_wr_wordline  (sy_wr_wordline),
      .sy_wr_line      (sy_wr_line),
      .src_token       (src_token),
      .src_y_bank      (src_y_bank),
      .src_flags_clear (1'b0),
      .src_flags_bank  ('0),
      .src_write_last  (src_write_last),
      .src_saturated   (src_saturated),
      .src_window_valid(1'b0),
      .src_window      ('0),
      .src_blocked     (),
      .src_room        (),
      .beta_rd_valid   (),
      .beta_rd_user    (),
      .beta_rd_data    ('0),
      .sig_rd_valid    (sig_rd_valid),
      .sig_rd_user     (sig_rd_user),
      .sig_rd_data     (sig_rd_data),
      .gamma_rd_valid  (gamma_rd_valid),
      .gamma_rd_user   (gamma_rd_user),
      .gamma_rd_data   (gamma_rd_data),
      .gamma_wr_valid  (gamma_wr_valid),
      .gamma_wr_user   (gamma_wr_user),
      .gamma_wr_data   (gamma_wr_data),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec             (rec)
  );

  // Job of each context, read from the vectors
  int        num_rows  [CONTEXTS];
  int        num_users [CONTEXTS];
  int        sweeps    [CONTEXTS];
  longint    inv_sigma2[CONTEXTS];
  longint    exit_threshold[CONTEXTS];
  longint    decision_threshold[CONTEXTS];
  sig_word_t sig_mem   [CONTEXTS][K_MAX];
  longint    sy_re     [CONTEXTS][LANES][LANES];
  longint    sy_im     [CONTEXTS][LANES][LANES];
  longint    gamma_queue[CONTEXTS][$];
  longint    record_queue[CONTEXTS][$];
  longint    summary   [CONTEXTS][4];

  task automatic read_vectors(string folder, int ctx);
    int     fd;
    int     count;
    string  tag;
    int     r;
    int     j;
    longint value[4];

    fd = $fopen($sformatf("%s/ctx%0d.txt", folder, ctx), "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/ctx%0d.txt", folder, ctx);
    end
    forever begin
      count = $fscanf(fd, "%s", tag);
      if (count != 1 || tag == "X") begin
        break;
      end
      if (tag == "P") begin
        count = $fscanf(fd, "%d %d %d %d %d %d", num_rows[ctx], num_users[ctx], sweeps[ctx],
                        inv_sigma2[ctx], exit_threshold[ctx], decision_threshold[ctx]);
      end else if (tag == "A") begin
        count = $fscanf(fd, "%d %h", r, sig_mem[ctx][r]);
      end else if (tag == "Y") begin
        count = $fscanf(fd, "%d %d %d %d", r, j, value[0], value[1]);
        sy_re[ctx][r][j] = value[0];
        sy_im[ctx][r][j] = value[1];
      end else if (tag == "G") begin
        count = $fscanf(fd, "%d %d", value[0], value[1]);
        gamma_queue[ctx].push_back(value[0]);
        gamma_queue[ctx].push_back(value[1]);
      end else if (tag == "R") begin
        count = $fscanf(fd, "%d %d %d %d", value[0], value[1], value[2], value[3]);
        for (int i = 0; i < 4; i++) begin
          record_queue[ctx].push_back(value[i]);
        end
      end else if (tag == "S") begin
        count = $fscanf(fd, "%d %d %d %d", summary[ctx][0], summary[ctx][1], summary[ctx][2],
                        summary[ctx][3]);
      end else begin
        $fatal(1, "unknown vector tag %s", tag);
      end
    end
    $fclose(fd);
  endtask

  // Folded Σ_y wordline as the covariance source writes it
  function automatic sy_line_t fold_sigma_y(int ctx, int w);
    sy_line_t line;
    int       reflected;
    line = '0;
    reflected = LANES - 1 - w;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane == w) begin
        line[lane].re = SY_W'(sy_re[ctx][w][w]);
        line[lane].im = (reflected < num_rows[ctx]) ? SY_W'(sy_re[ctx][reflected][reflected]) : '0;
      end else if (lane > w) begin
        if (lane < num_rows[ctx]) begin
          line[lane].re = SY_W'(sy_re[ctx][w][lane]);
          line[lane].im = SY_W'(sy_im[ctx][w][lane]);
        end
      end else if (LANES - 1 - lane < num_rows[ctx]) begin
        line[lane].re = SY_W'(sy_re[ctx][reflected][LANES-1-lane]);
        line[lane].im = SY_W'(sy_im[ctx][reflected][LANES-1-lane]);
      end
    end
    return line;
  endfunction

  // Signature and γ̂ stores. Each context has its own signature table here,
  // served by the context of the reading token, so a chip load for the wrong
  // context shows up as a wrong γ̂.
  gamma_t gamma_mem[CONTEXTS][K_MAX];
  ctx_t   sig_ctx;

  assign sig_ctx = u_dut.tok[ST_TERM].ctx;

  always @(posedge clk) begin
    if (sig_rd_valid) begin
      sig_rd_data <= sig_mem[sig_ctx][sig_rd_user];
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (gamma_rd_valid[ctx]) begin
        gamma_rd_data[ctx] <= gamma_mem[ctx][gamma_rd_user[ctx]];
      end
      if (gamma_wr_valid[ctx]) begin
        gamma_mem[ctx][gamma_wr_user[ctx]] <= gamma_wr_data[ctx];
      end
    end
  end

  always @(posedge clk) begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      rec_ready[ctx] <= ($urandom_range(3) != 0);
    end
  end

  // Checks
  int passed = 0;
  int failed = 0;

  task automatic check(string what, longint got, longint expected);
    if (got == expected) begin
      passed++;
    end else begin
      failed++;
      $error("%s: got %0d, expected %0d", what, got, expected);
    end
  endtask

  longint cycle = 0;
  longint last_progress = 0;
  logic   checking = 1'b0;
  logic   [CONTEXTS-1:0] running;
  logic   [CONTEXTS-1:0] started;
  logic   [CONTEXTS-1:0] done_seen;
  logic   [CONTEXTS-1:0] flushed;

  // Steady state: cycles between the fused passes of one context while every
  // started context sweeps, taken only where no context began a sweep
  longint updates_seen[CONTEXTS];
  longint fused_seen[CONTEXTS];
  longint last_fused[CONTEXTS];
  logic   [CONTEXTS-1:0] disturbed;
  longint pair_min = 0;
  longint pair_max = 0;
  longint pair_total = 0;
  longint pair_count = 0;

  token_t issue;

  assign issue = u_dut.tok[0];

  always @(posedge clk) begin
    if (checking && issue.valid && issue.mode == PASS_FUSED && issue.first) begin
      if (fused_seen[issue.ctx] % num_users[issue.ctx] == 0) begin
        disturbed = '1;
      end
      if (!disturbed[issue.ctx] && running == started && last_fused[issue.ctx] >= 0) begin
        longint gap;
        gap = cycle - last_fused[issue.ctx];
        if (pair_count == 0 || gap < pair_min) pair_min = gap;
        if (gap > pair_max) pair_max = gap;
        pair_total += gap;
        pair_count++;
      end
      disturbed[issue.ctx] = 1'b0;
      last_fused[issue.ctx] = cycle;
      fused_seen[issue.ctx]++;
    end
    if (running != started) begin
      disturbed = '1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (checking) begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (gamma_wr_valid[ctx] && flushed[ctx]) begin
          failed++;
          $error("context %0d: γ̂ write after its flush", ctx);
        end else if (gamma_wr_valid[ctx]) begin
          last_progress = cycle;
          if (gamma_queue[ctx].size() < 2) begin
            failed++;
            $error("context %0d: γ̂ write of user %0d beyond the model's updates", ctx,
                   gamma_wr_user[ctx]);
          end else begin
            check($sformatf("context %0d update %0d user", ctx, updates_seen[ctx]),
                  longint'(gamma_wr_user[ctx]), gamma_queue[ctx].pop_front());
            check($sformatf("context %0d update %0d γ̂", ctx, updates_seen[ctx]),
                  longint'(gamma_wr_data[ctx]), gamma_queue[ctx].pop_front());
          end
          updates_seen[ctx]++;
        end
        if (rec_valid[ctx] && rec_ready[ctx] && flushed[ctx]) begin
          failed++;
          $error("context %0d: record after its flush", ctx);
        end else if (rec_valid[ctx] && rec_ready[ctx]) begin
          if (record_queue[ctx].size() < 4) begin
            failed++;
            $error("context %0d: record beyond the model's sweeps", ctx);
          end else begin
            check($sformatf("context %0d record sweep", ctx), longint'(rec[ctx].sweep),
                  record_queue[ctx].pop_front());
            check($sformatf("context %0d record active count", ctx),
                  longint'(rec[ctx].active_count), record_queue[ctx].pop_front());
            check($sformatf("context %0d record largest |d|", ctx), longint'(rec[ctx].max_abs_d),
                  record_queue[ctx].pop_front());
            check($sformatf("context %0d record rejected", ctx),
                  longint'(rec[ctx].rejected_count), record_queue[ctx].pop_front());
          end
        end
        if (engine_done[ctx]) begin
          last_progress = cycle;
          done_seen[ctx] = 1'b1;
          running[ctx] = 1'b0;
          check($sformatf("context %0d sweeps", ctx), longint'(engine_stats[ctx].sweeps),
                summary[ctx][0]);
          check($sformatf("context %0d early exit", ctx), longint'(engine_stats[ctx].early_exit),
                summary[ctx][1]);
          check($sformatf("context %0d active count", ctx),
                longint'(engine_stats[ctx].active_count), summary[ctx][2]);
          check($sformatf("context %0d updates", ctx), longint'(engine_stats[ctx].updates),
                summary[ctx][3]);
        end
      end
    end
  end

  // Stimulus
  initial begin
    string  folder;
    int     contexts;
    int     pair_limit;
    int     flush_ctx;
    int     flush_cycle;
    longint start_cycle;

    if (!$value$plusargs("vectors=%s", folder)) begin
      $fatal(1, "no +vectors=FOLDER given");
    end
    if (!$value$plusargs("contexts=%d", contexts) || contexts > int'(CONTEXTS)) begin
      contexts = CONTEXTS;
    end
    if (!$value$plusargs("pair_limit=%d", pair_limit)) begin
      pair_limit = 0;
    end
    if (!$value$plusargs("flush_ctx=%d", flush_ctx)) begin
      flush_ctx = -1;
    end
    if (!$value$plusargs("flush_cycle=%d", flush_cycle)) begin
      flush_cycle = 0;
    end
    for (int ctx = 0; ctx < contexts; ctx++) begin
      read_vectors(folder, ctx);
      if (num_rows[ctx] != num_rows[0] || num_users[ctx] != num_users[0]) begin
        $fatal(1, "the jobs of both contexts must share K and L");
      end
      for (int user = 0; user < K_MAX; user++) begin
        gamma_mem[ctx][user] = GAMMA_W'({$urandom(), $urandom()});
      end
    end

    job_params = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      job_params[ctx].first_bank = job_bank(ctx_t'(ctx), '0);
    end
    for (int ctx = 0; ctx < contexts; ctx++) begin
      job_params[ctx].num_users = K_W'(num_users[ctx]);
      job_params[ctx].log2_users = LOGK_W'($clog2(num_users[ctx]));
      job_params[ctx].sig_len = L_W'(num_rows[ctx]);
      job_params[ctx].sweep_limit = SWEEP_W'(sweeps[ctx]);
      job_params[ctx].inv_sigma2 = INV_SIGMA2_W'(inv_sigma2[ctx]);
      job_params[ctx].exit_threshold = GAMMA_W'(exit_threshold[ctx]);
      job_params[ctx].decision_threshold = GAMMA_W'(decision_threshold[ctx]);
      job_params[ctx].aps[0].inv_sigma2 = INV_SIGMA2_W'(inv_sigma2[ctx]);
      job_params[ctx].aps[0].weight = WEIGHT_ONE;
    end
    engine_start = '0;
    job_flush = '0;
    sy_wr_valid = 1'b0;
    sy_wr_bank = '0;
    sy_wr_wordline = '0;
    sy_wr_line = '0;
    src_token = '0;
    src_y_bank = '0;
    running = '0;
    started = '0;
    done_seen = '0;
    flushed = '0;
    disturbed = '1;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      last_fused[ctx] = -1;
      fused_seen[ctx] = 0;
      updates_seen[ctx] = 0;
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Σ_y of each context, one wordline a cycle
    for (int ctx = 0; ctx < contexts; ctx++) begin
      for (int w = 0; w < HALF && w < num_rows[ctx]; w++) begin
        sy_wr_valid <= 1'b1;
        sy_wr_bank <= job_bank(ctx_t'(ctx), '0);
        sy_wr_wordline <= WL_W'(w);
        sy_wr_line <= fold_sigma_y(ctx, w);
        @(posedge clk);
      end
    end
    sy_wr_valid <= 1'b0;
    @(posedge clk);

    // Both jobs start in one cycle
    checking = 1'b1;
    for (int ctx = 0; ctx < contexts; ctx++) begin
      engine_start[ctx] <= 1'b1;
      running[ctx] = 1'b1;
      started[ctx] = 1'b1;
    end
    start_cycle = cycle;
    last_progress = cycle;
    @(posedge clk);
    engine_start <= '0;

    // Abort of one context in mid-job: it must go quiet at once, and the
    // other context must finish exactly as without the abort
    if (flush_ctx >= 0 && flush_ctx < contexts) begin
      repeat (flush_cycle) @(posedge clk);
      job_flush[flush_ctx] <= 1'b1;
      @(posedge clk);
      job_flush[flush_ctx] <= 1'b0;
      flushed[flush_ctx] = 1'b1;
      running[flush_ctx] = 1'b0;
      done_seen[flush_ctx] = 1'b1;
      gamma_queue[flush_ctx].delete();
      record_queue[flush_ctx].delete();
      @(posedge clk);
      check($sformatf("context %0d idle after its flush", flush_ctx),
            longint'(engine_busy[flush_ctx]), 0);
    end

    while (done_seen != CONTEXTS'((1 << contexts) - 1) &&
           cycle - last_progress < WATCHDOG_CYCLES) begin
      @(posedge clk);
    end
    if (done_seen != CONTEXTS'((1 << contexts) - 1)) begin
      failed++;
      $error("watchdog: no engine progress for %0d cycles", WATCHDOG_CYCLES);
    end
    repeat (4) @(posedge clk);
    checking = 1'b0;

    for (int ctx = 0; ctx < contexts; ctx++) begin
      check($sformatf("context %0d γ̂ writes left", ctx), longint'(gamma_queue[ctx].size()), 0);
      check($sformatf("context %0d records left", ctx), longint'(record_queue[ctx].size()), 0);
    end
    check("engine checker failures", longint'(u_dut.u_engine_checker.failures), 0);
    $display("L = %0d, %0d context(s): %0d cycles from start to the last done", num_rows[0],
             contexts, last_progress - start_cycle);
    if (pair_count > 0) begin
      $display("L = %0d: cycles between two fused passes of one context min %0d max %0d mean %0.1f over %0d",
               num_rows[0], pair_min, pair_max, real'(pair_total) / pair_count, pair_count);
      if (pair_limit > 0) begin
        check("largest steady-state interval within its target", longint'(pair_max <= pair_limit),
              1);
      end
    end else if (pair_limit > 0) begin
      failed++;
      $error("no steady-state interval measured");
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
