// Sequencer proof harness: user order, one visit per user, sweep bound and stop rules of
// ordinary jobs, and the pass order and banks of cell-free clusters
module dmn_sequencer_formal
  import dmn_pkg::*;
#(
  parameter int unsigned USERS = 8,
  parameter int unsigned LOAD_GAP = 11,
  parameter int unsigned C_GAP = 5,
  parameter int unsigned SY_GAP = 9
) (
  input logic          clk,
  input logic          engine_start,
  input logic          job_flush,
  input job_params_t   job_params,
  input gamma_t        gamma_rd_data,
  input logic          result_valid,
  input e_value_t      result_d,
  input g_value_t [NBANKS_MAX-1:0] result_g_all,
  input logic [USERS-1:0][NBANKS-1:0][1:0] beta_code_in,
  input gamma_t        result_gamma,
  input logic          result_rejected,
  input logic          result_saturated,
  input logic          datapath_saturated,
  input logic          rec_ready,
  input logic          pass_grant
);


  localparam int unsigned USERS_LOG2 = $clog2(USERS);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic          engine_done;
  engine_stats_t engine_stats;
  logic          engine_busy;
  token_t        issue_token;
  logic          pass_req;
  logic [PASS_LEN_W-1:0] pass_len;
  logic [NBANKS-1:0] bank_rank1_active;
  g_value_t [NBANKS-1:0] bank_rank1_g;
  logic          beta_rd_valid;
  logic [USER_W-1:0] beta_rd_user;
  beta_t [NBANKS-1:0] beta_rd_data;
  logic [APS_W-1:0] cluster_count;
  beta_t [NBANKS_MAX-1:0] cluster_beta;
  weight_t [NBANKS_MAX-1:0] cluster_weight;
  logic [USER_W-1:0] next_user;
  logic          gamma_rd_valid;
  logic [USER_W-1:0] gamma_rd_user;
  logic          gamma_wr_valid;
  logic [USER_W-1:0] gamma_wr_user;
  gamma_t        gamma_wr_data;
  gamma_t        gamma_old;
  logic          rec_valid;
  conv_record_t  rec;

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
    .issue_token       (issue_token),
    .pass_req          (pass_req),
    .pass_len          (pass_len),
    .pass_grant        (pass_grant),
    .bank_rank1_active (bank_rank1_active),
    .bank_rank1_g      (bank_rank1_g),
    .beta_rd_valid     (beta_rd_valid),
    .beta_rd_user      (beta_rd_user),
    .beta_rd_data      (beta_rd_data),
    .cluster_count     (cluster_count),
    .cluster_beta      (cluster_beta),
    .cluster_weight    (cluster_weight),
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
    .result_g_all      (result_g_all),
    .result_gamma      (result_gamma),
    .result_rejected   (result_rejected),
    .result_saturated  (result_saturated),
    .datapath_saturated(datapath_saturated),
    .rec_valid         (rec_valid),
    .rec_ready         (rec_ready),
    .rec               (rec)
  );

  // Job shape at this size
  logic [WL_W:0] wordlines;

  assign wordlines = (job_params.sig_len > L_W'(HALF)) ? (WL_W + 1)'(HALF) :
                                                         (WL_W + 1)'(job_params.sig_len);

  job_params_t params_q;

  always_ff @(posedge clk) begin
    params_q <= job_params;
  end

  // Sequencer state
  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_START,
    SEQ_LOAD,
    SEQ_FUSED,
    SEQ_FINALIZE,
    SEQ_GAP_C,
    SEQ_SY,
    SEQ_RESULT,
    SEQ_SWEEP_END,
    SEQ_DONE,
    SEQ_BETA,
    SEQ_NEXT,
    SEQ_SKIP
  } seq_state_e;

  seq_state_e state;

  assign state = seq_state_e'(u_sequencer.state_q);

  // Job controller, scalar element and pass arbiter as the sequencer sees
  // them. The scalar's answer, the record's acceptance and a grant may take
  // any time.
  logic result_owed_q;
  logic sy_last;
  logic waiting;

  assign sy_last = issue_token.valid && (issue_token.mode == PASS_SY) && issue_token.last;
  assign waiting = (result_owed_q && !result_valid) || (rec_valid && !rec_ready) ||
      (pass_req && !pass_grant) || (state == SEQ_START);

  logic sy_final;

  always_ff @(posedge clk) begin
    if (!rst_n || job_flush || result_valid) begin
      result_owed_q <= 1'b0;
    end else if (sy_final) begin
      result_owed_q <= 1'b1;
    end
  end

  always_comb begin
    assume (job_params.num_users == K_W'(USERS));
    // Any L from 2 up, which takes in the legal range
    assume (job_params.sig_len >= L_W'(2));
    assume (job_params.sig_len <= L_W'(LANES));
    assume (job_params.sweep_limit != '0);
`ifdef SEQUENCER_CLUSTER
    assume (job_params.num_aps != '0 && job_params.num_aps <= APS_W'(NBANKS));
    assume (job_params.log2_sigs <= LOG2_SIGS_W'(USERS_LOG2 - 1));
    // Two or three wordlines, so that the bounded runs reach several updates
    assume (job_params.sig_len <= L_W'(3));
`else
    assume (job_params.num_aps == '0);
`endif
    if (rst_n && (engine_busy || engine_done)) begin
      assume (job_params == params_q);
    end
    if (engine_start) begin
      assume (!engine_busy && !engine_done && !job_flush);
    end
    if (result_valid) begin
      assume (result_owed_q);
    end
    if (pass_grant) begin
      assume (pass_req);
    end
  end

  // Sweep tracking. The expected user is kept as the running sum j·(2i - 1).
  // A record is issued in the cycle the sequencer leaves its sweep end.
  localparam int unsigned INDEX_W = $clog2(USERS);
  localparam int unsigned UPDATE_W = 8;

  logic                 running_q;
  logic [SWEEP_W-1:0]   sweep_q;
  logic [INDEX_W:0]     visits_q;
  logic [USERS-1:0]     visited_q;
  logic [INDEX_W-1:0]   expected_user_q;
  logic [INDEX_W-1:0]   step_q;
  logic [INDEX_W-1:0]   written_user_q;
  logic [UPDATE_W-1:0]  update_cycles_q;
  gamma_t               max_d_q;
  gamma_t               record_max_d_q;
  logic [SWEEP_W-1:0]   record_sweep_q;
  logic                 record_q;
  logic                 stop_owed_q;
  logic                 early_exit_q;
  logic                 record_issue;
  logic [E_W-1:0]       abs_d;
  logic                 stop_limit;
  logic                 stop_exit;

  assign record_issue = (state == SEQ_SWEEP_END) && (!rec_valid || rec_ready) && !job_flush;
  assign abs_d = result_d[E_W-1] ? E_W'(-result_d) : E_W'(result_d);
  assign stop_limit = sweep_q >= job_params.sweep_limit;
  assign stop_exit = max_d_q <= job_params.exit_threshold;

  always_ff @(posedge clk) begin
    record_q <= rst_n && record_issue;
    if (!rst_n || job_flush) begin
      running_q <= 1'b0;
      sweep_q <= '0;
      visits_q <= '0;
      visited_q <= '0;
      expected_user_q <= '0;
      step_q <= '0;
      update_cycles_q <= '0;
      max_d_q <= '0;
      stop_owed_q <= 1'b0;
      early_exit_q <= 1'b0;
    end else if (engine_start) begin
      running_q <= 1'b1;
      sweep_q <= SWEEP_W'(1);
      visits_q <= '0;
      visited_q <= '0;
      expected_user_q <= '0;
      step_q <= INDEX_W'(1);
      update_cycles_q <= '0;
      max_d_q <= '0;
      stop_owed_q <= 1'b0;
      early_exit_q <= 1'b0;
    end else if (engine_done) begin
      running_q <= 1'b0;
      stop_owed_q <= 1'b0;
    end else if (running_q) begin
      if (!waiting) begin
        update_cycles_q <= update_cycles_q + 1'b1;
      end
      if (result_valid) begin
        visits_q <= visits_q + 1'b1;
        visited_q[expected_user_q] <= 1'b1;
        expected_user_q <= expected_user_q + step_q;
        written_user_q <= expected_user_q;
        update_cycles_q <= '0;
        if (GAMMA_W'(abs_d) > max_d_q) begin
          max_d_q <= GAMMA_W'(abs_d);
        end
      end
      if (record_issue) begin
        update_cycles_q <= '0;
        record_max_d_q <= max_d_q;
        record_sweep_q <= sweep_q;
        if (stop_limit || stop_exit) begin
          stop_owed_q <= 1'b1;
          early_exit_q <= stop_exit && !stop_limit;
        end else begin
          sweep_q <= sweep_q + 1'b1;
          visits_q <= '0;
          visited_q <= '0;
          expected_user_q <= '0;
          step_q <= step_q + INDEX_W'(2);
          max_d_q <= '0;
        end
      end
    end
  end

  // Users of the first n updates of a sweep with the given step
  function automatic logic [USERS-1:0] users_visited(logic [INDEX_W-1:0] step,
                                                     logic [INDEX_W:0] count);
    logic [USERS-1:0]   mask;
    logic [INDEX_W-1:0] user;
    mask = '0;
    user = '0;
    for (int unsigned update = 0; update < USERS; update++) begin
      if ((INDEX_W + 1)'(update) < count) begin
        mask[user] = 1'b1;
      end
      user = user + step;
    end
    return mask;
  endfunction

  // Update bound, not counting the cycles spent waiting for the scalar's
  // answer or for the record's acceptance: two passes of the job's
  // wordlines, the finalize and the two gaps, and the load gap before the
  // first update of a job. A sweep then ends within K times this bound plus
  // K answers and one record.
  logic [UPDATE_W-1:0] update_bound;
  logic [UPDATE_W-1:0] update_left;
  logic [UPDATE_W-1:0] sequencer_gap;
  logic [UPDATE_W-1:0] sequencer_wordline;

  assign update_bound = UPDATE_W'(2) * UPDATE_W'(wordlines) + UPDATE_W'(LOAD_GAP + SY_GAP);
  assign sequencer_gap = UPDATE_W'(u_sequencer.gap_q[0]);
  assign sequencer_wordline = UPDATE_W'(u_sequencer.wordline_q);

  // Counted cycles left in the update from each state. gap_q counts up from
  // the load or finalize token, and may pass a gap while a grant is awaited.
  localparam int unsigned LOAD_WAIT = LOAD_GAP - 2;
  localparam int unsigned SY_WAIT = SY_GAP - 1;
  localparam int unsigned GAP_MAX = LOAD_WAIT > SY_WAIT ? LOAD_WAIT : SY_WAIT;

  logic [UPDATE_W-1:0] sy_rest;
  logic [UPDATE_W-1:0] c_rest;

  assign sy_rest = (sequencer_gap >= UPDATE_W'(SY_WAIT)) ? '0 :
                                                            UPDATE_W'(SY_WAIT) - sequencer_gap;
  assign c_rest = (sequencer_gap + UPDATE_W'(2) >= UPDATE_W'(SY_GAP)) ? UPDATE_W'(2) :
                                                                       UPDATE_W'(SY_GAP) - sequencer_gap;

  always_comb begin
    unique case (state)
      SEQ_START: update_left = UPDATE_W'(2) * UPDATE_W'(wordlines) + UPDATE_W'(LOAD_WAIT + SY_GAP + 2);
      SEQ_LOAD: update_left = UPDATE_W'(LOAD_WAIT) - sequencer_gap
                            + UPDATE_W'(2) * UPDATE_W'(wordlines) + UPDATE_W'(SY_GAP + 2);
      SEQ_FUSED: update_left = UPDATE_W'(2) * UPDATE_W'(wordlines) - sequencer_wordline
                             + UPDATE_W'(SY_GAP + 1);
      SEQ_FINALIZE: update_left = UPDATE_W'(wordlines) + UPDATE_W'(SY_GAP + 1);
      SEQ_GAP_C: update_left = UPDATE_W'(wordlines) + c_rest;
      SEQ_SY: begin
        if (sequencer_wordline == '0) begin
          update_left = UPDATE_W'(wordlines) + UPDATE_W'(1) + sy_rest;
        end else begin
          update_left = UPDATE_W'(wordlines) - sequencer_wordline + UPDATE_W'(1);
        end
      end
      SEQ_RESULT: update_left = UPDATE_W'(sy_last);
      default: update_left = '0;
    endcase
  end

  // Each task proves one group, so that each proof sees only its own cone
  always_comb begin
    if (rst_n) begin
`ifdef SEQUENCER_ORDER
      // Users in the order (2i - 1)·j mod K, each once a sweep
      if (result_valid) begin
        assert (running_q && !stop_owed_q);
        assert (!visited_q[expected_user_q]);
        assert (visits_q < (INDEX_W + 1)'(USERS));
      end
      if (gamma_wr_valid) begin
        assert (gamma_wr_user == USER_W'(written_user_q));
      end
      if (record_issue) begin
        assert (visits_q == (INDEX_W + 1)'(USERS));
        assert (&visited_q);
      end
      if (record_q) begin
        assert (rec_valid && (rec.sweep == record_sweep_q));
      end
`endif

`ifdef SEQUENCER_BOUND
      // Each update, and so each sweep, ends within its bound
      if (running_q && !stop_owed_q) begin
        assert (update_cycles_q <= update_bound);
      end
`endif

`ifdef SEQUENCER_STOP
      // The job ends after the sweep that meets the limit or the threshold
      if (record_q) begin
        assert (rec.max_abs_d == record_max_d_q);
      end
      if (engine_done) begin
        assert (running_q && stop_owed_q);
        assert (engine_stats.sweeps == sweep_q);
        assert (engine_stats.early_exit == early_exit_q);
      end
      if (running_q) begin
        assert (sweep_q <= job_params.sweep_limit);
      end
      assert ((engine_busy || engine_done) == running_q);
`endif

`ifndef SEQUENCER_CLUSTER
      // Invariants that make the proofs inductive
`ifdef SEQUENCER_BOUND
      if (running_q && !stop_owed_q) begin
        assert ((UPDATE_W + 1)'(update_cycles_q) + (UPDATE_W + 1)'(update_left)
                <= (UPDATE_W + 1)'(update_bound));
      end
`endif
      for (int position = 0; position < NBANKS_MAX; position++) begin
        assert (u_sequencer.gap_q[position] <= 5'(GAP_MAX));
      end
      if (state == SEQ_LOAD) begin
        assert (u_sequencer.gap_q[0] <= 5'(LOAD_WAIT));
      end
      if (state == SEQ_SY && u_sequencer.wordline_q == '0) begin
        assert (u_sequencer.gap_q[u_sequencer.pos_q] >= 5'(C_GAP));
      end
`ifndef SEQUENCER_CLUSTER
      // An ordinary job: one bank at β = 1.0, no β reads and no skipped users
      assert (u_sequencer.pos_q == '0);
      assert (!u_sequencer.beta_rd_q && !u_sequencer.beta_wait_q);
      assert (state != SEQ_BETA && state != SEQ_NEXT && state != SEQ_SKIP);
      if (running_q) begin
        assert (u_sequencer.cluster_q.count == APS_W'(1));
        assert (u_sequencer.next_cluster_q.count == APS_W'(1));
      end
      if (running_q && state != SEQ_START) begin
        assert (u_sequencer.chips_ready_q);
      end
`endif
      if ((state == SEQ_FUSED) || (state == SEQ_SY)) begin
        assert (UPDATE_W'(u_sequencer.wordline_q) < UPDATE_W'(wordlines));
      end
      assert (running_q == ((state != SEQ_IDLE) || u_sequencer.done_q));
      assert (result_owed_q == ((state == SEQ_RESULT) && !sy_last));
      if (running_q) begin
        assert (sweep_q == u_sequencer.sweep_q);
        assert (step_q == u_sequencer.step_q[INDEX_W-1:0]);
        assert (step_q == INDEX_W'(2 * sweep_q - 1));
        assert (visited_q == users_visited(step_q, visits_q));
        assert (expected_user_q == INDEX_W'(visits_q * step_q));
        assert (max_d_q == u_sequencer.max_d_q);
        assert (u_sequencer.user_q[USER_W-1:INDEX_W] == '0);
        assert (visits_q <= (INDEX_W + 1)'(USERS));
        assert (u_sequencer.index_q < K_W'(USERS));
        assert (stop_owed_q == ((state == SEQ_DONE) || u_sequencer.done_q));
      end
      if (running_q && !stop_owed_q && (state != SEQ_SWEEP_END)) begin
        assert (K_W'(visits_q) == u_sequencer.index_q);
        assert (expected_user_q == u_sequencer.user_q[INDEX_W-1:0]);
      end
      if ((state == SEQ_SWEEP_END) || stop_owed_q) begin
        assert (visits_q == (INDEX_W + 1)'(USERS));
        assert (u_sequencer.index_q == K_W'(USERS - 1));
      end
      if (stop_owed_q) begin
        assert (u_sequencer.stat_sweeps_q == sweep_q);
        assert (u_sequencer.stat_early_exit_q == early_exit_q);
      end
      if (u_sequencer.gamma_wr_valid_q) begin
        assert (running_q);
        assert (u_sequencer.gamma_wr_user_q == USER_W'(written_user_q));
      end
      if (record_q) begin
        assert (u_sequencer.rec_valid_q);
        assert (u_sequencer.rec_q.sweep == record_sweep_q);
        assert (u_sequencer.rec_q.max_abs_d == record_max_d_q);
      end
      assert (u_sequencer.sweep_q != '0 || !running_q);
`endif
    end
  end

  // Cell-free clusters. The β store holds one of four values per user and
  // AP: zero, the smallest step, 1.0 and the largest word, which reads as 1.0.
  // The β codes are taken in the reset cycle and held for the whole trace
  logic [USERS-1:0][NBANKS-1:0][1:0] beta_code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beta_code <= beta_code_in;
    end
  end

  function automatic beta_t beta_value(logic [1:0] code);
    unique case (code)
      2'd0: return '0;
      2'd1: return BETA_W'(1);
      2'd2: return BETA_ONE;
      default: return '1;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NBANKS; bank++) begin
      beta_rd_data[bank] <= beta_value(beta_code[beta_rd_user[USERS_LOG2-1:0]][bank]);
    end
  end

  // A step is one more update in the statistics
  logic [31:0] updates_q;
  logic        step;

  always_ff @(posedge clk) begin
    updates_q <= engine_stats.updates;
  end

  assign step = rst_n && running_q && (engine_stats.updates == updates_q + 32'd1);

  // Signature in hand, counted by steps; after K steps the running sum is
  // back at zero for the next sweep
  logic [INDEX_W-1:0] step_sig_q;
  logic [INDEX_W-1:0] sig_step_q;
  logic [INDEX_W-1:0] sig_now;
  logic [NBANKS-1:0]  cluster_now;

  always_ff @(posedge clk) begin
    if (!rst_n || engine_start) begin
      step_sig_q <= '0;
      sig_step_q <= INDEX_W'(1);
    end else begin
      if (step) begin
        step_sig_q <= step_sig_q + sig_step_q;
      end
      if (record_issue && !(stop_limit || stop_exit)) begin
        sig_step_q <= sig_step_q + INDEX_W'(2);
      end
    end
  end

  assign sig_now = step ? step_sig_q + sig_step_q : step_sig_q;

  // Cluster of the user stepping this cycle, and of the user in hand after it
  logic [NBANKS-1:0] cluster_stepped;

  always_comb begin
    cluster_now = '0;
    cluster_stepped = '0;
    for (int bank = 0; bank < NBANKS; bank++) begin
      cluster_now[bank] = APS_W'(bank) < job_params.num_aps &&
          beta_code[sig_now >> job_params.log2_sigs][bank] != 2'd0;
      cluster_stepped[bank] = APS_W'(bank) < job_params.num_aps &&
          beta_code[step_sig_q >> job_params.log2_sigs][bank] != 2'd0;
    end
  end

  // Passes of the update in hand: the fused passes in bank order, then a
  // c token and a Σ_y pass per bank in the same order
  logic                            fused_first;
  logic                            finalize;
  logic                            c_token;
  logic                            load_token;
  logic [2:0]                      fused_count_q;
  logic [2:0]                      c_count_q;
  logic [NBANKS_MAX-1:0][AP_BANK_W-1:0] fused_bank_q;
  logic [NBANKS-1:0]               fused_seen_q;
  logic                            sy_owed_q;
  g_value_t [NBANKS_MAX-1:0]       result_g_q;
  logic [NBANKS-1:0]               bank_active_q;
  g_value_t [NBANKS-1:0]           bank_g_q;
  logic                            start_q;
  logic                            flush_q;

  assign fused_first = issue_token.valid && issue_token.mode == PASS_FUSED &&
      issue_token.wordline == '0;
  assign finalize = issue_token.valid && issue_token.mode == PASS_FINAL && issue_token.first &&
      !issue_token.last;
  assign c_token = issue_token.valid && issue_token.mode == PASS_FINAL && !issue_token.first;
  assign load_token = issue_token.valid && issue_token.mode == PASS_FINAL && issue_token.first &&
      issue_token.last;
`ifdef SEQUENCER_CLUSTER
  assign sy_final = sy_last && (c_count_q == fused_count_q);
`else
  assign sy_final = sy_last;
`endif

  always_ff @(posedge clk) begin
    start_q <= engine_start;
    flush_q <= job_flush;
    bank_active_q <= bank_rank1_active;
    bank_g_q <= bank_rank1_g;
    if (result_valid) begin
      result_g_q <= result_g_all;
    end
    if (!rst_n || job_flush || engine_start || step) begin
      fused_count_q <= '0;
      c_count_q <= '0;
      fused_seen_q <= '0;
      sy_owed_q <= 1'b0;
    end
    // A token in the cycle of a step belongs to the next update
    if (rst_n && !job_flush) begin
      if (fused_first) begin
        fused_count_q <= (step ? 3'd0 : fused_count_q) + 3'd1;
        fused_bank_q[step ? 3'd0 : fused_count_q] <= issue_token.ap_bank;
        fused_seen_q <= (step ? '0 : fused_seen_q) | (NBANKS'(1) << issue_token.ap_bank);
      end
      if (c_token) begin
        c_count_q <= c_count_q + 3'd1;
        sy_owed_q <= 1'b1;
      end
      if (sy_last) begin
        sy_owed_q <= 1'b0;
      end
    end
  end

`ifdef SEQUENCER_CLUSTER
  always_comb begin
    if (rst_n && !job_flush) begin
      // Every token on a bank of the user's cluster, none for an empty one
      if (issue_token.valid) begin
        assert (running_q && cluster_now != '0);
        assert (APS_W'(issue_token.ap_bank) < job_params.num_aps);
        assert (cluster_now[issue_token.ap_bank]);
      end
      if (load_token) begin
        assert ((step || fused_count_q == '0) && !sy_owed_q);
      end
      // Fused passes first, one per cluster bank, in bank order
      if (fused_first) begin
        assert (step || c_count_q == '0);
        assert (step || !fused_seen_q[issue_token.ap_bank]);
        if (!step && fused_count_q != '0) begin
          assert (issue_token.ap_bank > fused_bank_q[fused_count_q - 3'd1]);
        end
      end
      if (finalize) begin
        assert (!step && fused_count_q != '0 && c_count_q == '0);
        assert (issue_token.ap_bank == fused_bank_q[fused_count_q - 3'd1]);
      end
      // Then a c token and a Σ_y pass per bank, in the same order; the last
      // c token loads the next user's chips
      if (c_token) begin
        assert (!step && fused_seen_q == cluster_now);
        assert (!sy_owed_q && c_count_q < fused_count_q);
        assert (issue_token.wordline == WL_W'(c_count_q));
        assert (issue_token.ap_bank == fused_bank_q[c_count_q]);
        assert (issue_token.last == (c_count_q == fused_count_q - 3'd1));
        assert (cluster_count == APS_W'(fused_count_q));
      end
      if (issue_token.valid && issue_token.mode == PASS_SY) begin
        assert (!step && sy_owed_q && c_count_q != '0);
        assert (issue_token.ap_bank == fused_bank_q[c_count_q - 3'd1]);
      end
      // An update's step comes after all its passes, a user of empty
      // cluster steps without any
      if (step && cluster_stepped == '0) begin
        assert (fused_count_q == '0);
      end else if (step) begin
        assert (fused_seen_q == cluster_stepped && c_count_q == fused_count_q && !sy_owed_q);
      end
      // Each bank's pending update changes only at the step of an update
      // whose fused pass of that bank applied it, to that bank's new g
      for (int bank = 0; bank < NBANKS; bank++) begin
        if (step && fused_seen_q[bank]) begin
          for (int position = 0; position < NBANKS_MAX; position++) begin
            if (position < int'(fused_count_q) && fused_bank_q[position] == AP_BANK_W'(bank)) begin
              assert (bank_rank1_g[bank] == result_g_q[position]);
              assert (bank_rank1_active[bank] == (result_g_q[position] != '0));
            end
          end
        end else if (!start_q && !flush_q && !engine_done) begin
          assert (bank_rank1_g[bank] == bank_g_q[bank]);
          assert (bank_rank1_active[bank] == bank_active_q[bank]);
        end
        if (bank_rank1_active[bank]) begin
          assert (APS_W'(bank) < job_params.num_aps);
        end
      end
    end
  end
`endif

endmodule
