// Unit testbench of the coordinate sequencers and the pass arbiter, with a β
// store, a γ̂ store and a stand-in scalar that answers a fixed delay after
// each update's last Σ_y token
module tb_sequencer;
  import dmn_pkg::*;

  localparam int unsigned HALF_PERIOD = 1;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned LOAD_GAP = 11;
  localparam int unsigned C_GAP = 6;
  localparam int unsigned SY_GAP = 10;

  // Cycles from an update's last Σ_y token to its result. With this value
  // an ordinary update at L = 100 takes the 183 cycles of the full engine.
  localparam int unsigned RESULT_DELAY = 44;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  // Sequencers and arbiter
  job_params_t   [CONTEXTS-1:0]                           job_params;
  logic          [CONTEXTS-1:0]                           engine_start;
  logic          [CONTEXTS-1:0]                           job_flush;
  logic          [CONTEXTS-1:0]                           engine_done;
  engine_stats_t [CONTEXTS-1:0]                           engine_stats;
  logic          [CONTEXTS-1:0]                           engine_busy;
  token_t        [CONTEXTS-1:0]                           issue_token;
  logic          [CONTEXTS-1:0]                           pass_req;
  logic          [CONTEXTS-1:0][PASS_LEN_W-1:0]           pass_len;
  logic          [CONTEXTS-1:0]                           pass_grant;
  logic          [CONTEXTS-1:0][NBANKS-1:0]               bank_rank1_active;
  g_value_t      [CONTEXTS-1:0][NBANKS-1:0]               bank_rank1_g;
  logic          [CONTEXTS-1:0][USER_W-1:0]               next_user;
  logic          [CONTEXTS-1:0]                           beta_rd_valid;
  logic          [CONTEXTS-1:0][USER_W-1:0]               beta_rd_user;
  beta_t         [CONTEXTS-1:0][NBANKS-1:0]               beta_rd_data;
  logic          [CONTEXTS-1:0][APS_W-1:0]                cluster_count;
  beta_t         [CONTEXTS-1:0][NBANKS_MAX-1:0]           cluster_beta;
  weight_t       [CONTEXTS-1:0][NBANKS_MAX-1:0]           cluster_weight;
  logic          [CONTEXTS-1:0]                           gamma_rd_valid;
  logic          [CONTEXTS-1:0][USER_W-1:0]               gamma_rd_user;
  gamma_t        [CONTEXTS-1:0]                           gamma_rd_data;
  logic          [CONTEXTS-1:0]                           gamma_wr_valid;
  logic          [CONTEXTS-1:0][USER_W-1:0]               gamma_wr_user;
  gamma_t        [CONTEXTS-1:0]                           gamma_wr_data;
  logic          [CONTEXTS-1:0]                           result_valid;
  e_value_t      [CONTEXTS-1:0]                           result_d;
  g_value_t      [CONTEXTS-1:0][NBANKS_MAX-1:0]           result_g_all;
  gamma_t        [CONTEXTS-1:0]                           result_gamma;
  logic          [CONTEXTS-1:0]                           rec_valid;
  conv_record_t  [CONTEXTS-1:0]                           rec;
  logic                                                   src_blocked;
  logic                                                   src_room;

  dmn_pass_arbiter #(
      .CONTEXTS(CONTEXTS)
  ) u_arbiter (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_flush       (job_flush),
    .pass_req        (pass_req),
    .pass_len        (pass_len),
    .src_window_valid(1'b0),
    .src_window      ('0),
    .src_blocked     (src_blocked),
    .src_room        (src_room),
    .pass_grant      (pass_grant)
  );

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
      .issue_token       (issue_token[ctx]),
      .pass_req          (pass_req[ctx]),
      .pass_len          (pass_len[ctx]),
      .pass_grant        (pass_grant[ctx]),
      .bank_rank1_active (bank_rank1_active[ctx]),
      .bank_rank1_g      (bank_rank1_g[ctx]),
      .next_user         (next_user[ctx]),
      .beta_rd_valid     (beta_rd_valid[ctx]),
      .beta_rd_user      (beta_rd_user[ctx]),
      .beta_rd_data      (beta_rd_data[ctx]),
      .cluster_count     (cluster_count[ctx]),
      .cluster_beta      (cluster_beta[ctx]),
      .cluster_weight    (cluster_weight[ctx]),
      .gamma_rd_valid    (gamma_rd_valid[ctx]),
      .gamma_rd_user     (gamma_rd_user[ctx]),
      .gamma_rd_data     (gamma_rd_data[ctx]),
      .gamma_wr_valid    (gamma_wr_valid[ctx]),
      .gamma_wr_user     (gamma_wr_user[ctx]),
      .gamma_wr_data     (gamma_wr_data[ctx]),
      .gamma_old         (),
      .result_valid      (result_valid[ctx]),
      .result_d          (result_d[ctx]),
      .result_g_all      (result_g_all[ctx]),
      .result_gamma      (result_gamma[ctx]),
      .result_rejected   (1'b0),
      .result_saturated  (1'b0),
      .datapath_saturated(1'b0),
      .rec_valid         (rec_valid[ctx]),
      .rec_ready         (1'b1),
      .rec               (rec[ctx])
    );
  end

  // β rows of each context's job, by user and AP, and the banks' words as
  // the store returns them one cycle after the read
  beta_t beta_table[CONTEXTS][K_MAX][NBANKS_MAX];

  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (beta_rd_valid[ctx]) begin
        for (int bank = 0; bank < NBANKS; bank++) begin
          beta_rd_data[ctx][bank] <= 16'hdead;
        end
        for (int ap = 0; ap < NBANKS; ap++) begin
          if (ap < int'(job_params[ctx].num_aps)) begin
            beta_rd_data[ctx][job_bank(ctx_t'(ctx), AP_BANK_W'(ap))] <=
                beta_table[ctx][beta_rd_user[ctx]][ap];
          end
        end
      end else begin
        beta_rd_data[ctx] <= 'x;
      end
    end
  end

  assign gamma_rd_data = '0;

  int unsigned tests_passed;
  int unsigned tests_failed;
  int unsigned errors;

  task automatic tb_error(string text);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0t: %s", $time, text);
    end
  endtask

  // Model of one context: user order, clusters, pending updates per bank
  typedef struct {
    int unsigned count;
    int unsigned bank[NBANKS_MAX];
    int unsigned ap[NBANKS_MAX];
    beta_t       beta[NBANKS_MAX];
  } cluster_s;

  function automatic cluster_s cluster_of(int ctx, int unsigned sig);
    cluster_s    cluster;
    int unsigned user;
    beta_t       beta;
    cluster.count = 0;
    if (job_params[ctx].num_aps == '0) begin
      cluster.count = 1;
      cluster.bank[0] = int'(job_bank(ctx_t'(ctx), '0));
      cluster.ap[0] = 0;
      cluster.beta[0] = BETA_ONE;
      return cluster;
    end
    user = sig >> job_params[ctx].log2_sigs;
    for (int ap = 0; ap < int'(job_params[ctx].num_aps); ap++) begin
      beta = beta_table[ctx][user][ap];
      if (beta > BETA_ONE) begin
        beta = BETA_ONE;
      end
      if (beta != 0) begin
        cluster.bank[cluster.count] = int'(job_bank(ctx_t'(ctx), AP_BANK_W'(ap)));
        cluster.ap[cluster.count] = ap;
        cluster.beta[cluster.count] = beta;
        cluster.count++;
      end
    end
    return cluster;
  endfunction

  typedef struct packed {
    logic [1:0]          kind;  // 0 fused, 1 finalize, 2 c, 3 Σ_y
    logic [WL_W-1:0]     wordline;
    logic                last;
    ap_bank_t            bank;
  } expect_t;

  int unsigned   model_sweep[CONTEXTS];
  int unsigned   model_index[CONTEXTS];
  int unsigned   model_sig[CONTEXTS];
  int unsigned   model_step[CONTEXTS];
  int unsigned   chips_user[CONTEXTS];
  logic          running[CONTEXTS];
  expect_t       expected[CONTEXTS][$];
  logic          in_update[CONTEXTS];
  logic          result_owed[CONTEXTS];
  logic          result_seen[CONTEXTS];
  int            result_countdown[CONTEXTS];
  logic          pend_active[CONTEXTS][NBANKS];
  g_value_t      pend_g[CONTEXTS][NBANKS];
  g_value_t      model_g[CONTEXTS][NBANKS_MAX];
  logic          bank_used[CONTEXTS][NBANKS];
  gamma_t        last_gamma[CONTEXTS];
  int unsigned   steps[CONTEXTS];
  int unsigned   records[CONTEXTS];
  logic [31:0]   updates_q[CONTEXTS];
  longint        last_result_cycle[CONTEXTS];
  longint        interval_max[CONTEXTS];
  longint        interval_min[CONTEXTS];
  int unsigned   interval_count[CONTEXTS];
  longint        cycle;
  int unsigned   job_wordlines[CONTEXTS];

  function automatic void build_expected(int ctx);
    cluster_s cluster;
    expect_t  item;
    cluster = cluster_of(ctx, model_sig[ctx]);
    expected[ctx].delete();
    for (int position = 0; position < int'(cluster.count); position++) begin
      for (int wordline = 0; wordline < int'(job_wordlines[ctx]); wordline++) begin
        item = '{kind: 2'd0, wordline: WL_W'(wordline), last: 1'b0,
                 bank: ap_bank_t'(cluster.bank[position])};
        expected[ctx].push_back(item);
      end
      item = '{kind: 2'd1, wordline: '0, last: 1'b0, bank: ap_bank_t'(cluster.bank[position])};
      expected[ctx].push_back(item);
    end
    for (int position = 0; position < int'(cluster.count); position++) begin
      item = '{kind: 2'd2, wordline: WL_W'(position), last: position == int'(cluster.count) - 1,
               bank: ap_bank_t'(cluster.bank[position])};
      expected[ctx].push_back(item);
      for (int wordline = 0; wordline < int'(job_wordlines[ctx]); wordline++) begin
        item = '{kind: 2'd3, wordline: WL_W'(wordline), last: 1'b0,
                 bank: ap_bank_t'(cluster.bank[position])};
        expected[ctx].push_back(item);
      end
    end
  endfunction

  // Token, step and result monitor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        token_t   token;
        expect_t  item;
        expect_t  got;
        cluster_s cluster;
        logic     step;

        token = issue_token[ctx];
        step = running[ctx] && engine_stats[ctx].updates == updates_q[ctx] + 32'd1;
        updates_q[ctx] = engine_stats[ctx].updates;

        // A step: the result of the update in hand, or a user of empty cluster
        if (step) begin
          cluster = cluster_of(ctx, model_sig[ctx]);
          steps[ctx]++;
          if (cluster.count == 0) begin
            if (in_update[ctx] || result_seen[ctx]) begin
              tb_error($sformatf("context %0d empty user %0d with passes", ctx, model_sig[ctx]));
            end
            if (gamma_wr_valid[ctx] != (model_sweep[ctx] == 1) ||
                (gamma_wr_valid[ctx] && (gamma_wr_user[ctx] != USER_W'(model_sig[ctx]) ||
                                         gamma_wr_data[ctx] != '0))) begin
              tb_error($sformatf("context %0d empty user %0d in sweep %0d: write %0b user %0d",
                                 ctx, model_sig[ctx], model_sweep[ctx], gamma_wr_valid[ctx],
                                 gamma_wr_user[ctx]));
            end
          end else begin
            if (!result_seen[ctx] || expected[ctx].size() != 0) begin
              tb_error($sformatf("context %0d step of user %0d without its passes and result",
                                 ctx, model_sig[ctx]));
            end
            if (!gamma_wr_valid[ctx] || gamma_wr_user[ctx] != USER_W'(model_sig[ctx]) ||
                gamma_wr_data[ctx] != last_gamma[ctx]) begin
              tb_error($sformatf("context %0d γ̂ write of user %0d missing or wrong", ctx,
                                 model_sig[ctx]));
            end
          end
          for (int position = 0; position < int'(cluster.count); position++) begin
            pend_active[ctx][cluster.bank[position]] = model_g[ctx][position] != '0;
            pend_g[ctx][cluster.bank[position]] = model_g[ctx][position];
          end
          in_update[ctx] = 1'b0;
          result_seen[ctx] = 1'b0;
          model_index[ctx]++;
          model_sig[ctx] = (model_sig[ctx] + model_step[ctx]) % int'(job_params[ctx].num_users);
          if (model_index[ctx] == int'(job_params[ctx].num_users)) begin
            model_index[ctx] = 0;
            model_sig[ctx] = 0;
            model_sweep[ctx]++;
            model_step[ctx] += 2;
          end
        end else if (gamma_wr_valid[ctx]) begin
          tb_error($sformatf("context %0d γ̂ write outside a step", ctx));
        end

        // Pending updates dropped with the job
        if (engine_done[ctx]) begin
          running[ctx] = 1'b0;
          for (int bank = 0; bank < NBANKS; bank++) begin
            pend_active[ctx][bank] = 1'b0;
            pend_g[ctx][bank] = '0;
          end
        end

        // Pending updates only on the job's banks, and as the model has them
        for (int bank = 0; bank < NBANKS; bank++) begin
          if (running[ctx] && (bank_rank1_active[ctx][bank] !== pend_active[ctx][bank] ||
                               bank_rank1_g[ctx][bank] !== pend_g[ctx][bank])) begin
            tb_error($sformatf("context %0d bank %0d pending %0b/%0d, model %0b/%0d", ctx, bank,
                               bank_rank1_active[ctx][bank], bank_rank1_g[ctx][bank],
                               pend_active[ctx][bank], pend_g[ctx][bank]));
          end
        end

        if (token.valid) begin
          if (token.ctx != ctx_t'(ctx)) begin
            tb_error($sformatf("token of context %0d from sequencer %0d", token.ctx, ctx));
          end
          if (token.mode == PASS_FINAL && token.first && token.last) begin
            if (in_update[ctx]) begin
              tb_error($sformatf("context %0d chip load inside an update", ctx));
            end
            chips_user[ctx] = gamma_rd_user[ctx];
          end else begin
            if (!in_update[ctx]) begin
              cluster = cluster_of(ctx, model_sig[ctx]);
              if (cluster.count == 0) begin
                tb_error($sformatf("context %0d passes for user %0d of empty cluster", ctx,
                                   model_sig[ctx]));
              end
              if (chips_user[ctx] != model_sig[ctx]) begin
                tb_error($sformatf("context %0d update of user %0d with the chips of user %0d",
                                   ctx, model_sig[ctx], chips_user[ctx]));
              end
              build_expected(ctx);
              in_update[ctx] = 1'b1;
              for (int bank = 0; bank < NBANKS; bank++) begin
                bank_used[ctx][bank] = 1'b0;
              end
            end
            got.kind = token.mode == PASS_FUSED ? 2'd0 :
                       token.mode == PASS_SY ? 2'd3 :
                       (token.mode == PASS_FINAL && token.first) ? 2'd1 : 2'd2;
            got.wordline = (got.kind == 2'd1) ? '0 : token.wordline;
            got.last = (got.kind == 2'd2) ? token.last : 1'b0;
            got.bank = token.ap_bank;
            if (expected[ctx].size() == 0) begin
              tb_error($sformatf("context %0d token past the end of the update", ctx));
            end else begin
              item = expected[ctx].pop_front();
              if (got != item) begin
                tb_error($sformatf(
                    "context %0d user %0d token kind %0d wl %0d last %0b bank %0d, expected kind %0d wl %0d last %0b bank %0d",
                    ctx, model_sig[ctx], got.kind, got.wordline, got.last, got.bank, item.kind,
                    item.wordline, item.last, item.bank));
              end
            end
            // Each fused pass applies its bank's pending update once
            if (got.kind == 2'd0 && token.wordline == '0) begin
              if (bank_used[ctx][token.ap_bank]) begin
                tb_error($sformatf("context %0d bank %0d has two fused passes in one update",
                                   ctx, token.ap_bank));
              end
              bank_used[ctx][token.ap_bank] = 1'b1;
            end
            if (got.kind == 2'd2 && token.wordline == '0) begin
              cluster = cluster_of(ctx, model_sig[ctx]);
              if (cluster_count[ctx] != APS_W'(cluster.count)) begin
                tb_error($sformatf("context %0d cluster count %0d, expected %0d", ctx,
                                   cluster_count[ctx], cluster.count));
              end
              for (int position = 0; position < int'(cluster.count); position++) begin
                if (cluster_beta[ctx][position] != cluster.beta[position] ||
                    cluster_weight[ctx][position] !=
                        (job_params[ctx].num_aps == '0 ? WEIGHT_ONE :
                         job_params[ctx].aps[cluster.ap[position]].weight)) begin
                  tb_error($sformatf("context %0d cluster position %0d β %h weight %h", ctx,
                                     position, cluster_beta[ctx][position],
                                     cluster_weight[ctx][position]));
                end
              end
            end
            if (got.kind == 2'd2 && token.last) begin
              chips_user[ctx] = next_user[ctx];
            end
            if (got.kind == 2'd3 && expected[ctx].size() == 0) begin
              result_owed[ctx] = 1'b1;
              result_countdown[ctx] = RESULT_DELAY;
            end
          end
        end

        if (rec_valid[ctx]) begin
          records[ctx]++;
        end

        // Stand-in scalar
        result_valid[ctx] <= 1'b0;
        if (result_owed[ctx]) begin
          if (result_countdown[ctx] == 0) begin
            cluster = cluster_of(ctx, model_sig[ctx]);
            result_owed[ctx] = 1'b0;
            result_seen[ctx] = 1'b1;
            result_valid[ctx] <= 1'b1;
            result_d[ctx] <= e_value_t'($urandom_range(1, 1000));
            last_gamma[ctx] = gamma_t'($urandom_range(0, 100000));
            result_gamma[ctx] <= last_gamma[ctx];
            for (int position = 0; position < NBANKS_MAX; position++) begin
              g_value_t g;
              g = ($urandom_range(0, 3) == 0) ? '0 : g_value_t'($urandom_range(1, 1 << 30));
              if (position >= int'(cluster.count)) begin
                g = g_value_t'($urandom());
              end
              result_g_all[ctx][position] <= g;
              model_g[ctx][position] = g;
            end
            if (last_result_cycle[ctx] >= 0) begin
              longint interval;
              interval = cycle - last_result_cycle[ctx];
              if (interval > interval_max[ctx]) interval_max[ctx] = interval;
              if (interval < interval_min[ctx]) interval_min[ctx] = interval;
              interval_count[ctx]++;
            end
            last_result_cycle[ctx] = cycle;
          end else begin
            result_countdown[ctx]--;
          end
        end

      end
    end
  end

  // One job in each of the given contexts, both started together
  task automatic run_jobs(logic [CONTEXTS-1:0] contexts, int unsigned users, int unsigned rows,
                          int unsigned sweeps, int unsigned aps[CONTEXTS],
                          int unsigned log2_sigs[CONTEXTS], string name);
    int unsigned   start_errors;
    int unsigned   expected_records;
    start_errors = errors;
    @(negedge clk);
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      job_params[ctx] = '0;
      job_params[ctx].num_users = K_W'(users);
      job_params[ctx].sig_len = L_W'(rows);
      job_params[ctx].sweep_limit = SWEEP_W'(sweeps);
      job_params[ctx].log2_sigs = LOG2_SIGS_W'(log2_sigs[ctx]);
      job_params[ctx].num_aps = APS_W'(aps[ctx]);
      job_params[ctx].exit_threshold = '0;
      job_params[ctx].decision_threshold = gamma_t'(50000);
      for (int ap = 0; ap < NBANKS_MAX; ap++) begin
        job_params[ctx].aps[ap].weight = weight_t'($urandom_range(1, 32768));
      end
      job_wordlines[ctx] = rows > HALF ? HALF : rows;
      model_sweep[ctx] = 1;
      model_index[ctx] = 0;
      model_sig[ctx] = 0;
      model_step[ctx] = 1;
      chips_user[ctx] = '1;
      in_update[ctx] = 1'b0;
      result_owed[ctx] = 1'b0;
      result_seen[ctx] = 1'b0;
      steps[ctx] = 0;
      records[ctx] = 0;
      last_result_cycle[ctx] = -1;
      interval_max[ctx] = 0;
      interval_min[ctx] = 1 << 30;
      interval_count[ctx] = 0;
      for (int bank = 0; bank < NBANKS; bank++) begin
        pend_active[ctx][bank] = 1'b0;
        pend_g[ctx][bank] = '0;
      end
      running[ctx] = contexts[ctx];
      engine_start[ctx] = contexts[ctx];
    end
    @(negedge clk);
    engine_start = '0;
    fork
      begin
        wait ((engine_busy & contexts) == '0);
      end
      begin
        repeat (WATCHDOG) @(posedge clk);
        tb_error($sformatf("%s: watchdog", name));
      end
    join_any
    disable fork;
    repeat (4) @(negedge clk);
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (contexts[ctx]) begin
        expected_records = engine_stats[ctx].sweeps;
        if (steps[ctx] != users * expected_records ||
            engine_stats[ctx].updates != 32'(users * expected_records) ||
            records[ctx] != expected_records) begin
          tb_error($sformatf("%s: context %0d took %0d steps, %0d records in %0d sweeps", name,
                             ctx, steps[ctx], records[ctx], expected_records));
        end
        if (bank_rank1_active[ctx] != '0 || bank_rank1_g[ctx] != '0) begin
          tb_error($sformatf("%s: context %0d pending updates left after the job", name, ctx));
        end
      end
    end
    if (errors == start_errors) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s", name);
    end
  endtask

  // β rows: each AP of a user in its cluster with the given chance, some
  // words above 1.0; or exactly `size` APs of every user
  task automatic fill_beta(int ctx, int unsigned percent, int unsigned size);
    for (int user = 0; user < K_MAX; user++) begin
      for (int ap = 0; ap < NBANKS_MAX; ap++) begin
        if (size != 0) begin
          beta_table[ctx][user][ap] = (ap < int'(size)) ? BETA_ONE : '0;
        end else if ($urandom_range(0, 99) < percent) begin
          beta_table[ctx][user][ap] = beta_t'($urandom_range(1, 16'hffff));
        end else begin
          beta_table[ctx][user][ap] = '0;
        end
      end
    end
  endtask

  initial begin
    int unsigned aps[CONTEXTS];
    int unsigned log2_sigs[CONTEXTS];
    int unsigned cycles[3];
    tests_passed = 0;
    tests_failed = 0;
    errors = 0;
    job_params = '0;
    engine_start = '0;
    job_flush = '0;
    result_valid = '0;
    result_d = '0;
    result_g_all = '0;
    result_gamma = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      running[ctx] = 1'b0;
      updates_q[ctx] = '0;
      aps[ctx] = 0;
      log2_sigs[ctx] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Ordinary jobs in both contexts
    run_jobs('1, 64, 16, 3, aps, log2_sigs, "ordinary_k64_l16");

    // Cell-free jobs of two banks each, random clusters with empty ones
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      aps[ctx] = NBANKS / CONTEXTS;
      log2_sigs[ctx] = ctx;
      fill_beta(ctx, 60, 0);
    end
    run_jobs('1, 64, 16, 3, aps, log2_sigs, "cell_free_b2_k64_l16");
    run_jobs('1, 64, 5, 2, aps, log2_sigs, "cell_free_b2_k64_l5");

    // One context with every bank, clusters of one to four banks
    aps[0] = NBANKS;
    log2_sigs[0] = 2;
    fill_beta(0, 50, 0);
    run_jobs(CONTEXTS'(1), 64, 16, 3, aps, log2_sigs, "cell_free_b4_k64_l16_s4");

    // Every cluster empty: γ̂ = 0 written once, then the sweep exits early
    fill_beta(0, 0, 0);
    run_jobs(CONTEXTS'(1), 64, 16, 3, aps, log2_sigs, "cell_free_all_empty");
    if (engine_stats[0].sweeps != 1 || !engine_stats[0].early_exit) begin
      tb_error("all-empty job did not stop after its first sweep");
      tests_failed++;
    end

    // Cycles per update at L = 100 with clusters of 1, 2 and 4 banks, one
    // context, against an ordinary job
    aps[0] = 0;
    log2_sigs[0] = 0;
    run_jobs(CONTEXTS'(1), 256, 100, 1, aps, log2_sigs, "ordinary_k256_l100");
    $display("MEASURE sequencer_update ordinary L=100 cycles min=%0d max=%0d", interval_min[0],
             interval_max[0]);
    aps[0] = NBANKS;
    foreach (cycles[size]) begin
      int unsigned banks;
      banks = 1 << size;
      if (banks <= NBANKS) begin
        fill_beta(0, 0, banks);
        run_jobs(CONTEXTS'(1), 256, 100, 1, aps, log2_sigs,
                 $sformatf("cell_free_c%0d_k256_l100", banks));
        $display("MEASURE sequencer_update C=%0d L=100 cycles min=%0d max=%0d limit=%0d", banks,
                 interval_min[0], interval_max[0], 130 * banks + 95);
        if (interval_max[0] > 130 * banks + 95) begin
          tb_error($sformatf("update of %0d banks took %0d cycles", banks, interval_max[0]));
          tests_failed++;
        end
      end
    end

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $error("%0d sequencer tests failed", tests_failed);
    end
    $finish;
  end

endmodule

bind dmn_sequencer dmn_sequencer_checker #(
  .CTX     (CTX),
  .LOAD_GAP(LOAD_GAP),
  .SY_GAP  (SY_GAP)
) u_sequencer_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .job_params       (job_params),
  .engine_start     (engine_start),
  .job_flush        (job_flush),
  .engine_done      (engine_done),
  .engine_stats     (engine_stats),
  .issue_token      (issue_token),
  .pass_req         (pass_req),
  .pass_grant       (pass_grant),
  .bank_rank1_active(bank_rank1_active),
  .cluster_count    (cluster_count),
  .gamma_wr_valid   (gamma_wr_valid),
  .gamma_wr_user    (gamma_wr_user),
  .result_valid     (result_valid),
  .result_d         (result_d),
  .rec_valid        (rec_valid),
  .rec_ready        (rec_ready),
  .rec              (rec)
);
