// Coordinate sequencer. It visits the users of sweep i in the order
// p = (2i-1)·j mod K, kept as a running sum, and for each update issues the
// fused Σ⁻¹ passes of the user's cluster banks, then a c token and a Σ_y pass
// per bank, one token per wordline. An ordinary job's cluster is its one bank;
// a cell-free job reads the user's β row to find it, and a user with an empty
// cluster gets no passes. The scalar result sets each cluster bank's pending
// rank-1 term, writes γ̂ and feeds the sweep statistics, the record and the
// stop decision. Each pass is requested from the pass arbiter with its length
// and issues from the cycle after its grant.
module dmn_sequencer
  import dmn_pkg::*;
#(
  parameter int unsigned CTX = 0,
  parameter int unsigned LOAD_GAP = 10,
  parameter int unsigned C_GAP = 7,
  parameter int unsigned SY_GAP = 10
) (
  input  logic                       clk,
  input  logic                       rst_n,
  // verilator lint_off UNUSEDSIGNAL
  input  job_params_t                job_params,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                       engine_start,
  input  logic                       job_flush,
  output logic                       engine_done,
  output engine_stats_t              engine_stats,
  output logic                       engine_busy,
  // tokens and pending rank-1 terms
  output token_t                     issue_token,
  output logic                       pass_req,
  output logic          [PASS_LEN_W-1:0] pass_len,
  input  logic                       pass_grant,
  output logic          [NBANKS-1:0] bank_rank1_active,
  output g_value_t      [NBANKS-1:0] bank_rank1_g,
  output logic          [USER_W-1:0] next_user,
  // β store
  output logic                       beta_rd_valid,
  output logic          [USER_W-1:0] beta_rd_user,
  input  beta_t         [NBANKS-1:0] beta_rd_data = '0,
  // cluster of the update in hand, in cluster position order
  output logic          [ APS_W-1:0] cluster_count,
  output beta_t     [NBANKS_MAX-1:0] cluster_beta,
  output weight_t   [NBANKS_MAX-1:0] cluster_weight,
  // γ̂ store
  output logic                       gamma_rd_valid,
  output logic          [USER_W-1:0] gamma_rd_user,
  input  gamma_t                     gamma_rd_data,
  output logic                       gamma_wr_valid,
  output logic          [USER_W-1:0] gamma_wr_user,
  output gamma_t                     gamma_wr_data,
  output gamma_t                     gamma_old,
  // scalar result
  input  logic                       result_valid,
  input  e_value_t                   result_d,
  input  g_value_t  [NBANKS_MAX-1:0] result_g_all = '0,
  input  gamma_t                     result_gamma,
  input  logic                       result_rejected,
  input  logic                       result_saturated,
  input  logic                       datapath_saturated,
  // convergence record
  output logic                       rec_valid,
  input  logic                       rec_ready,
  output conv_record_t               rec
);

  localparam int unsigned GAP_W = 5;
  localparam int unsigned POS_W = $clog2(NBANKS_MAX);

  // gap_q[p] counts the cycles since the finalize token of cluster position
  // p was set up, so that its c token and Σ_y pass issue no earlier than
  // their gaps after it. Position 0 also times the load gap.
  localparam int unsigned LOAD_WAIT = LOAD_GAP - 2;
  localparam int unsigned C_WAIT = C_GAP - 1;
  localparam int unsigned SY_WAIT = SY_GAP - 1;
  localparam int unsigned GAP_MAX = LOAD_WAIT > SY_WAIT ? LOAD_WAIT : SY_WAIT;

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

  typedef struct packed {
    logic [APS_W-1:0]            count;
    ap_bank_t [NBANKS_MAX-1:0]   bank;
    beta_t [NBANKS_MAX-1:0]      beta;
    weight_t [NBANKS_MAX-1:0]    weight;
  } cluster_t;

  seq_state_e                          state_q;
  logic       [   WL_W-1:0]            wordline_q;
  logic       [NBANKS_MAX-1:0][GAP_W-1:0] gap_q;
  logic       [  POS_W-1:0]            pos_q;
  logic       [ USER_W-1:0]            user_q;
  logic       [ USER_W-1:0]            step_q;
  logic       [    K_W-1:0]            index_q;
  logic       [SWEEP_W-1:0]            sweep_q;
  token_t                              token_q;

  // Job shape
  logic       [ USER_W-1:0] user_mask;
  logic       [   WL_W-1:0] last_wordline;
  logic                     sweep_last_user;
  logic                     cell_free;

  assign user_mask = USER_W'(job_params.num_users - K_W'(1));
  assign last_wordline = (job_params.sig_len > L_W'(HALF)) ? WL_W'(HALF - 1) :
                                                           WL_W'(job_params.sig_len - L_W'(1));
  assign sweep_last_user = index_q == job_params.num_users - K_W'(1);
  assign next_user = sweep_last_user ? '0 : (user_q + step_q) & user_mask;
  assign cell_free = job_params.num_aps != '0;

  // Cluster of a user: the job's banks in AP order whose β is non-zero, β
  // above 1.0 read as 1.0. An ordinary job's cluster is its one bank at 1.0.
  function automatic cluster_t cluster_of(logic [APS_W-1:0] num_aps, ap_params_t [NBANKS_MAX-1:0] aps,
                                          beta_t [NBANKS-1:0] data);
    cluster_t  cluster;
    ap_bank_t  bank;
    beta_t     beta;
    cluster = '0;
    if (num_aps == '0) begin
      cluster.count = APS_W'(1);
      cluster.bank[0] = job_bank(ctx_t'(CTX), '0);
      cluster.beta[0] = BETA_ONE;
      cluster.weight[0] = WEIGHT_ONE;
    end else begin
      for (int ap = 0; ap < NBANKS; ap++) begin
        bank = job_bank(ctx_t'(CTX), AP_BANK_W'(ap));
        beta = '0;
        for (int index = 0; index < NBANKS; index++) begin
          if (AP_BANK_W'(index) == bank) begin
            beta = data[index];
          end
        end
        if (beta > BETA_ONE) begin
          beta = BETA_ONE;
        end
        if (APS_W'(ap) < num_aps && beta != '0) begin
          cluster.bank[POS_W'(cluster.count)] = bank;
          cluster.beta[POS_W'(cluster.count)] = beta;
          cluster.weight[POS_W'(cluster.count)] = aps[ap].weight;
          cluster.count = cluster.count + APS_W'(1);
        end
      end
    end
    return cluster;
  endfunction

  // Cluster of the user in hand, and of the next one once its β row is read
  cluster_t             cluster_q;
  cluster_t             next_cluster_q;
  cluster_t             read_cluster;
  logic     [POS_W-1:0] last_pos;
  ap_bank_t             pass_bank;

  assign read_cluster = cluster_of(job_params.num_aps, job_params.aps, beta_rd_data);
  assign last_pos = POS_W'(cluster_q.count - APS_W'(1));
  assign pass_bank = cluster_q.bank[pos_q];

  // Finalize (first), c token of a cluster position (neither), c token of
  // the last position with the chip load of the next user (last), and chip
  // load alone (both). The wordline field of a c token holds its position.
  function automatic token_t final_token(logic first, logic last, logic [WL_W-1:0] position,
                                         ap_bank_t bank);
    token_t token;
    token = '0;
    token.valid = 1'b1;
    token.ctx = ctx_t'(CTX);
    token.mode = PASS_FINAL;
    token.wordline = position;
    token.first = first;
    token.last = last;
    token.ap_bank = bank;
    return token;
  endfunction

  function automatic token_t pass_token(pass_mode_e mode, logic [WL_W-1:0] wordline,
                                        ap_bank_t bank);
    token_t token;
    token = wordline_token(mode, wordline, last_wordline, job_params.sig_len, 1'b0);
    token.ctx = ctx_t'(CTX);
    token.ap_bank = bank;
    return token;
  endfunction

  // Update bookkeeping
  gamma_t               gamma_old_q;
  logic                 gamma_rd_q;
  logic                 gamma_wait_q;
  // |d| stays below 2^39 because both estimates are in range
  // verilator lint_off UNUSEDSIGNAL
  logic   [    E_W-1:0] abs_d;
  // verilator lint_on UNUSEDSIGNAL
  gamma_t               abs_d_gamma;
  logic                 above_old;
  logic                 above_new;
  gamma_t               max_d_q;
  gamma_t               max_d_next;
  logic   [COUNT_W-1:0] rejected_count_q;
  logic   [COUNT_W-1:0] rejected_count_next;
  logic   [COUNT_W-1:0] active_q;
  logic   [COUNT_W-1:0] active_next;
  logic                 stop_limit;
  logic                 stop_exit;
  logic                 record_free;

  assign abs_d = result_d[E_W-1] ? E_W'(-result_d) : E_W'(result_d);
  assign abs_d_gamma = GAMMA_W'(abs_d);
  assign above_old = gamma_old_q > job_params.decision_threshold;
  assign above_new = result_gamma > job_params.decision_threshold;
  assign max_d_next = (abs_d_gamma > max_d_q) ? abs_d_gamma : max_d_q;
  assign rejected_count_next = rejected_count_q + COUNT_W'(result_rejected);
  assign active_next = active_q + COUNT_W'(above_new) - COUNT_W'(above_old);
  assign stop_limit = sweep_q >= job_params.sweep_limit;
  assign stop_exit = max_d_q <= job_params.exit_threshold;
  assign record_free = !rec_valid || rec_ready;

  // Saturation from the lanes and the row broadcast, or from the scalar
  logic saturated_event;

  assign saturated_event = (datapath_saturated && state_q != SEQ_IDLE) ||
      (result_saturated && result_valid && state_q == SEQ_RESULT);

  // Pass requests
  logic [PASS_LEN_W-1:0] fused_len;
  logic                  fused_wait;
  logic                  c_ready;
  logic                  sy_wait;
  logic                  sy_ready;
  logic                  next_empty;

  assign fused_len = PASS_LEN_W'(last_wordline) + PASS_LEN_W'(2);
  assign fused_wait = state_q == SEQ_FUSED && wordline_q == '0;
  assign c_ready = state_q == SEQ_GAP_C && gap_q[pos_q] >= GAP_W'(C_WAIT);
  assign sy_wait = state_q == SEQ_SY && wordline_q == '0;
  assign sy_ready = sy_wait && gap_q[pos_q] >= GAP_W'(SY_WAIT);
  assign next_empty = next_cluster_q.count == '0;

  always_comb begin
    pass_req = 1'b0;
    pass_len = PASS_LEN_W'(1);
    unique case (state_q)
      SEQ_IDLE:  pass_req = engine_start && !cell_free;
      SEQ_START: pass_req = 1'b1;
      SEQ_FUSED: begin
        pass_req = fused_wait;
        pass_len = fused_len;
      end
      SEQ_GAP_C: pass_req = c_ready;
      SEQ_SY: begin
        pass_req = sy_ready;
        pass_len = PASS_LEN_W'(last_wordline) + PASS_LEN_W'(1);
      end
      SEQ_RESULT: begin
        pass_req = result_valid && !sweep_last_user && !next_empty;
        pass_len = fused_len;
      end
      default: pass_req = 1'b0;
    endcase
    if (job_flush) begin
      pass_req = 1'b0;
    end
  end

  // Where a user goes once its cluster is known: no passes for an empty
  // cluster, and a chip load first when the a registers hold another user
  logic       chips_ready_q;
  seq_state_e dispatch_state;

  always_comb begin
    if (cluster_q.count == '0) begin
      dispatch_state = SEQ_SKIP;
    end else if (chips_ready_q) begin
      dispatch_state = SEQ_FUSED;
    end else begin
      dispatch_state = SEQ_START;
    end
  end

  // Stats
  logic         [       31:0] updates_q;
  logic                       stat_rejected_q;
  logic                       stat_saturated_q;
  logic                       stat_early_exit_q;
  logic         [SWEEP_W-1:0] stat_sweeps_q;
  logic                       done_q;
  logic         [NBANKS-1:0]  bank_rank1_active_q;
  g_value_t     [NBANKS-1:0]  bank_rank1_g_q;
  logic                       beta_rd_q;
  logic                       beta_wait_q;
  logic                       beta_ahead_q;
  logic         [ USER_W-1:0] beta_rd_user_q;
  logic                       gamma_wr_valid_q;
  logic         [ USER_W-1:0] gamma_wr_user_q;
  gamma_t                     gamma_wr_data_q;
  logic                       rec_valid_q;
  conv_record_t               rec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
      wordline_q <= '0;
      gap_q <= '0;
      pos_q <= '0;
      user_q <= '0;
      step_q <= '0;
      index_q <= '0;
      sweep_q <= '0;
      token_q <= '0;
      cluster_q <= '0;
      next_cluster_q <= '0;
      chips_ready_q <= 1'b0;
      gamma_old_q <= '0;
      gamma_rd_q <= 1'b0;
      gamma_wait_q <= 1'b0;
      max_d_q <= '0;
      rejected_count_q <= '0;
      active_q <= '0;
      updates_q <= '0;
      stat_rejected_q <= 1'b0;
      stat_saturated_q <= 1'b0;
      stat_early_exit_q <= 1'b0;
      stat_sweeps_q <= '0;
      done_q <= 1'b0;
      bank_rank1_active_q <= '0;
      bank_rank1_g_q <= '0;
      beta_rd_q <= 1'b0;
      beta_wait_q <= 1'b0;
      beta_ahead_q <= 1'b0;
      beta_rd_user_q <= '0;
      gamma_wr_valid_q <= 1'b0;
      gamma_wr_user_q <= '0;
      gamma_wr_data_q <= '0;
      rec_valid_q <= 1'b0;
      rec_q <= '0;
    end else if (job_flush) begin
      state_q <= SEQ_IDLE;
      token_q.valid <= 1'b0;
      gamma_rd_q <= 1'b0;
      gamma_wait_q <= 1'b0;
      beta_rd_q <= 1'b0;
      beta_wait_q <= 1'b0;
      gamma_wr_valid_q <= 1'b0;
      rec_valid_q <= 1'b0;
      bank_rank1_active_q <= '0;
      bank_rank1_g_q <= '0;
      done_q <= 1'b0;
    end else begin
      token_q.valid <= 1'b0;
      done_q <= 1'b0;
      gamma_wr_valid_q <= 1'b0;
      gamma_rd_q <= 1'b0;
      beta_rd_q <= 1'b0;
      if (rec_valid_q && rec_ready) begin
        rec_valid_q <= 1'b0;
      end

      // γ̂ and β rows arrive the cycle after their reads
      gamma_wait_q <= gamma_rd_q;
      if (gamma_wait_q) begin
        gamma_old_q <= gamma_rd_data;
      end
      beta_wait_q <= beta_rd_q;
      if (beta_wait_q && beta_ahead_q) begin
        next_cluster_q <= read_cluster;
      end else if (beta_wait_q) begin
        cluster_q <= read_cluster;
      end

      // Both sources set the flag here, so that neither masks the other
      if (saturated_event) begin
        stat_saturated_q <= 1'b1;
      end

      for (int position = 0; position < NBANKS_MAX; position++) begin
        if (gap_q[position] < GAP_W'(GAP_MAX)) begin
          gap_q[position] <= gap_q[position] + GAP_W'(1);
        end
      end

      unique case (state_q)
        SEQ_IDLE: begin
          if (engine_start) begin
            user_q <= '0;
            step_q <= USER_W'(1);
            index_q <= '0;
            sweep_q <= SWEEP_W'(1);
            max_d_q <= '0;
            rejected_count_q <= '0;
            active_q <= '0;
            updates_q <= '0;
            stat_rejected_q <= 1'b0;
            stat_saturated_q <= 1'b0;
            stat_early_exit_q <= 1'b0;
            stat_sweeps_q <= '0;
            bank_rank1_active_q <= '0;
            bank_rank1_g_q <= '0;
            gap_q[0] <= '0;
            pos_q <= '0;
            cluster_q <= cluster_of('0, job_params.aps, '0);
            next_cluster_q <= cluster_of('0, job_params.aps, '0);
            beta_rd_q <= cell_free;
            beta_ahead_q <= 1'b0;
            beta_rd_user_q <= '0;
            chips_ready_q <= 1'b0;
            if (cell_free) begin
              state_q <= SEQ_BETA;
            end else if (pass_grant) begin
              token_q <= final_token(1'b1, 1'b1, '0, job_bank(ctx_t'(CTX), '0));
              chips_ready_q <= 1'b1;
              state_q <= SEQ_LOAD;
            end else begin
              state_q <= SEQ_START;
            end
          end
        end

        SEQ_START: begin
          gap_q[0] <= '0;
          if (pass_grant) begin
            token_q <= final_token(1'b1, 1'b1, '0, cluster_q.bank[0]);
            chips_ready_q <= 1'b1;
            state_q <= SEQ_LOAD;
          end
        end

        SEQ_LOAD: begin
          if (gap_q[0] >= GAP_W'(LOAD_WAIT)) begin
            wordline_q <= '0;
            pos_q <= '0;
            state_q <= SEQ_FUSED;
          end
        end

        SEQ_FUSED: begin
          if (!fused_wait || pass_grant) begin
            token_q <= pass_token(PASS_FUSED, wordline_q, pass_bank);
            wordline_q <= wordline_q + WL_W'(1);
            if (wordline_q == '0 && pos_q == '0 && sweep_q == SWEEP_W'(1)) begin
              gamma_old_q <= '0;
            end
            if (wordline_q == last_wordline) begin
              gamma_rd_q <= sweep_q != SWEEP_W'(1) && pos_q == last_pos;
              state_q <= SEQ_FINALIZE;
            end
          end
        end

        // The next user's β row is read while this user's passes run
        SEQ_FINALIZE: begin
          token_q <= final_token(1'b1, 1'b0, '0, pass_bank);
          gap_q[pos_q] <= '0;
          wordline_q <= '0;
          if (pos_q == '0 && cell_free) begin
            beta_rd_q <= 1'b1;
            beta_ahead_q <= 1'b1;
            beta_rd_user_q <= next_user >> job_params.log2_sigs;
          end
          if (pos_q == last_pos) begin
            pos_q <= '0;
            state_q <= SEQ_GAP_C;
          end else begin
            pos_q <= pos_q + POS_W'(1);
            state_q <= SEQ_FUSED;
          end
        end

        // When the c token had to wait for the other context, the Σ_y pass
        // may follow it in the next cycle
        SEQ_GAP_C: begin
          if (c_ready && pass_grant) begin
            token_q <= final_token(1'b0, pos_q == last_pos, WL_W'(pos_q), pass_bank);
            wordline_q <= '0;
            state_q <= SEQ_SY;
          end
        end

        SEQ_SY: begin
          if (!sy_wait || (sy_ready && pass_grant)) begin
            token_q <= pass_token(PASS_SY, wordline_q, pass_bank);
            wordline_q <= wordline_q + WL_W'(1);
            if (wordline_q == last_wordline) begin
              if (pos_q == last_pos) begin
                state_q <= SEQ_RESULT;
              end else begin
                pos_q <= pos_q + POS_W'(1);
                state_q <= SEQ_GAP_C;
              end
            end
          end
        end

        // Every cluster bank takes its new pending update; the job's other
        // banks keep theirs
        SEQ_RESULT: begin
          if (result_valid) begin
            gamma_wr_valid_q <= 1'b1;
            gamma_wr_user_q <= user_q;
            gamma_wr_data_q <= result_gamma;
            max_d_q <= max_d_next;
            rejected_count_q <= rejected_count_next;
            active_q <= active_next;
            updates_q <= updates_q + 32'd1;
            stat_rejected_q <= stat_rejected_q || result_rejected;
            for (int position = 0; position < NBANKS_MAX; position++) begin
              for (int bank = 0; bank < NBANKS; bank++) begin
                if (APS_W'(position) < cluster_q.count &&
                    cluster_q.bank[position] == AP_BANK_W'(bank)) begin
                  bank_rank1_active_q[bank] <= result_g_all[position] != '0;
                  bank_rank1_g_q[bank] <= result_g_all[position];
                end
              end
            end
            chips_ready_q <= 1'b1;
            cluster_q <= next_cluster_q;
            beta_ahead_q <= 1'b0;
            pos_q <= '0;
            if (sweep_last_user) begin
              state_q <= SEQ_SWEEP_END;
            end else begin
              user_q <= next_user;
              index_q <= index_q + K_W'(1);
              wordline_q <= '0;
              if (next_empty) begin
                state_q <= SEQ_SKIP;
              end else begin
                state_q <= SEQ_FUSED;
                if (pass_grant) begin
                  token_q <= pass_token(PASS_FUSED, '0, next_cluster_q.bank[0]);
                  wordline_q <= WL_W'(1);
                end
              end
            end
          end
        end

        // A user with an empty cluster: γ̂ = 0 written in sweep 1, nothing
        // later, and a step of the sweep either way
        SEQ_SKIP: begin
          gamma_wr_valid_q <= sweep_q == SWEEP_W'(1);
          gamma_wr_user_q <= user_q;
          gamma_wr_data_q <= '0;
          updates_q <= updates_q + 32'd1;
          chips_ready_q <= 1'b0;
          if (sweep_last_user) begin
            state_q <= SEQ_SWEEP_END;
          end else begin
            user_q <= next_user;
            index_q <= index_q + K_W'(1);
            beta_rd_q <= 1'b1;
            beta_rd_user_q <= next_user >> job_params.log2_sigs;
            state_q <= SEQ_BETA;
          end
        end

        SEQ_BETA: begin
          if (beta_wait_q) begin
            state_q <= SEQ_NEXT;
          end
        end

        SEQ_NEXT: begin
          wordline_q <= '0;
          pos_q <= '0;
          state_q <= dispatch_state;
        end

        SEQ_SWEEP_END: begin
          if (record_free) begin
            rec_valid_q <= 1'b1;
            rec_q <= '0;
            rec_q.sweep <= sweep_q;
            rec_q.active_count <= active_q;
            rec_q.max_abs_d <= max_d_q;
            rec_q.rejected_count <= rejected_count_q;
            if (stop_limit || stop_exit) begin
              stat_sweeps_q <= sweep_q;
              stat_early_exit_q <= stop_exit && !stop_limit;
              state_q <= SEQ_DONE;
            end else begin
              sweep_q <= sweep_q + SWEEP_W'(1);
              step_q <= step_q + USER_W'(2);
              user_q <= '0;
              index_q <= '0;
              max_d_q <= '0;
              rejected_count_q <= '0;
              wordline_q <= '0;
              pos_q <= '0;
              if (cell_free) begin
                beta_rd_q <= 1'b1;
                beta_ahead_q <= 1'b0;
                beta_rd_user_q <= '0;
                state_q <= SEQ_BETA;
              end else begin
                state_q <= SEQ_FUSED;
              end
            end
          end
        end

        // Pending updates are dropped with the job
        SEQ_DONE: begin
          if (!rec_valid_q || rec_ready) begin
            done_q <= 1'b1;
            bank_rank1_active_q <= '0;
            bank_rank1_g_q <= '0;
            state_q <= SEQ_IDLE;
          end
        end

        default: state_q <= SEQ_IDLE;
      endcase
    end
  end

  assign issue_token = token_q;
  assign bank_rank1_active = bank_rank1_active_q;
  assign bank_rank1_g = bank_rank1_g_q;
  assign engine_busy = state_q != SEQ_IDLE;
  assign engine_done = done_q;

  assign beta_rd_valid = beta_rd_q;
  assign beta_rd_user = beta_rd_user_q;
  assign cluster_count = cluster_q.count;
  assign cluster_beta = cluster_q.beta;
  assign cluster_weight = cluster_q.weight;

  assign gamma_rd_valid = gamma_rd_q;
  assign gamma_rd_user = user_q;
  assign gamma_wr_valid = gamma_wr_valid_q;
  assign gamma_wr_user = gamma_wr_user_q;
  assign gamma_wr_data = gamma_wr_data_q;
  assign gamma_old = gamma_old_q;

  assign rec_valid = rec_valid_q;
  assign rec = rec_q;

  always_comb begin
    engine_stats = '0;
    engine_stats.updates = updates_q;
    engine_stats.sweeps = stat_sweeps_q;
    engine_stats.active_count = active_q;
    engine_stats.rejected = stat_rejected_q;
    engine_stats.saturated = stat_saturated_q;
    engine_stats.early_exit = stat_early_exit_q;
  end

endmodule
