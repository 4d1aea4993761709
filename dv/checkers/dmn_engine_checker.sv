// Token order, Σ⁻¹ access, γ̂, sweep and Σ_y source invariants of the engine, bound to dmn_engine
module dmn_engine_checker
  import dmn_pkg::*;
#(
    parameter int unsigned ST_SUM = 13,
    parameter int unsigned ST_SI_READ = 5,
    parameter int unsigned ST_TERM = 8,
    localparam int unsigned MIRROR_W = SI_W + 1
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input job_params_t                                   job_params,
    input logic                                          engine_start,
    input logic                                          job_flush,
    input logic                                          engine_busy,
    input logic                                          engine_done,
    input token_t        [  ST_SUM:0]                    tok,
    input token_t                                        seq_token,
    input token_t                                        src_token,
    input logic                                          src_flags_clear,
    input logic                                          src_write_last,
    input logic                                          scale_wr_valid,
    input token_t                                        bcast_token,
    input token_t                                        si_rd_token,
    input token_t                                        sy_rd_token,
    input logic                                          si_wr_valid,
    input logic          [ LANES-1:0][1:0][    SI_W-1:0] si_wr_line,
    input logic          [ LANES-1:0][1:0][MIRROR_W-1:0] mirror_line,
    input logic          [ LANES-1:0]                    lane_native,
    input logic          [ LANES-1:0]                    lane_reflected,
    input logic          [ LANES-1:0]                    lane_present,
    input logic          [ LANES-1:0]                    lane_diagonal,
    input logic          [ LANES-1:0]                    lane_present_im,
    input logic          [NBANKS-1:0]                    rank1_active,
    input logic                                          sy_wr_valid,
    input logic                                          c_valid,
    input gamma_t                                        gamma_old,
    input logic                                          result_valid,
    input e_value_t                                      result_d,
    input g_value_t                                      result_g,
    input gamma_t                                        result_gamma,
    input logic                                          result_rejected,
    input logic                                          gamma_wr_valid,
    input logic          [USER_W-1:0]                    gamma_wr_user,
    input gamma_t                                        gamma_wr_data,
    input logic                                          rec_valid,
    input logic                                          rec_ready,
    input conv_record_t                                  rec,
    input logic                                          chips_load,
    input sig_word_t                                     sig_rd_data,
    input logic          [ LANES-1:0][1:0]               col_code,
    input logic                                          datapath_saturated,
    input logic                                          result_saturated,
    input engine_stats_t                                 engine_stats,
    input c_value_t                                      c_value,
    input logic                                          scalar_q_saturated,
    input logic                                          src_saturated
);

  localparam int unsigned READ_TO_WRITE = ST_TERM - ST_SI_READ;
  localparam int unsigned MIN_WORDLINES = (L_MIN < HALF) ? L_MIN : HALF;

  function automatic int unsigned bank_index(ap_bank_t bank);
    return (NBANKS > 1) ? int'(bank) : 0;
  endfunction

  // Failures seen, for testbenches that count them
  int unsigned            failures = 0;

  token_t                 seq;
  logic        [WL_W-1:0] last_wordline;
  logic                   seq_fused;
  logic                   seq_sy;
  logic                   seq_finalize;
  logic                   seq_c;

  assign seq = tok[0];
  assign last_wordline = (job_params.sig_len > L_W'(HALF)) ? WL_W'(HALF - 1) :
                                                           WL_W'(job_params.sig_len - L_W'(1));
  assign seq_fused = seq.valid && seq.mode == PASS_FUSED;
  assign seq_sy = seq.valid && seq.mode == PASS_SY;
  assign seq_finalize = seq.valid && seq.mode == PASS_FINAL && seq.first && !seq.last;
  assign seq_c = seq.valid && seq.mode == PASS_FINAL && !seq.first;

  // The write-back must land before a wordline can be read again
  initial begin
    if (READ_TO_WRITE >= MIN_WORDLINES) begin
      $fatal(1, "dmn_engine_checker: read-to-write latency %0d not below the shortest pass %0d",
             READ_TO_WRITE, MIN_WORDLINES);
    end
  end

  // Token order: wordlines 0 to W-1 in consecutive cycles, first and last marked
  fused_first_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n || job_flush)
    (seq_fused || seq_sy) |-> (seq.first == (seq.wordline == '0)) &&
                              (seq.last == (seq.wordline == last_wordline)))
  else begin
    failures++;
    $error("dmn_engine_checker: wordline %0d marked first %0d last %0d", seq.wordline, seq.first,
           seq.last);
  end

  fused_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || job_flush)
    (seq_fused && !seq.first) |->
        $past(
      seq_fused && !seq.last
  ) && seq.wordline == $past(
      seq.wordline
  ) + WL_W'(1))
  else begin
    failures++;
    $error("dmn_engine_checker: fused token out of order at wordline %0d", seq.wordline);
  end

  sy_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || job_flush)
    (seq_sy && !seq.first) |->
        $past(
      seq_sy && !seq.last
  ) && seq.wordline == $past(
      seq.wordline
  ) + WL_W'(1))
  else begin
    failures++;
    $error("dmn_engine_checker: Σ_y token out of order at wordline %0d", seq.wordline);
  end

  finalize_after_fused :
  assert property (@(posedge clk) disable iff (!rst_n || job_flush) seq_finalize |-> $past(
      seq_fused && seq.last
  ))
  else begin
    failures++;
    $error("dmn_engine_checker: finalize token without a finished fused pass");
  end

  // Pass order inside one update: F_1, finalize, ..., F_C, finalize, then
  // c_1, Y_1, ..., c_C, Y_C and the result. c_j carries its cluster position
  // in the wordline field and runs on the bank of F_j, and so does Y_j.
  typedef enum logic [2:0] {
    PHASE_WAIT,
    PHASE_FUSED,
    PHASE_FINAL,
    PHASE_C,
    PHASE_SY,
    PHASE_SCALAR
  } phase_e;

  phase_e                  phase_q;
  ap_bank_t    [NBANKS-1:0] fused_bank_q;
  int unsigned              fused_count_q;
  int unsigned              c_count_q;
  ap_bank_t                 c_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_WAIT;
      fused_count_q <= 0;
      c_count_q <= 0;
    end else if (job_flush) begin
      phase_q <= PHASE_WAIT;
      fused_count_q <= 0;
      c_count_q <= 0;
    end else begin
      if (seq_fused && seq.first) begin
        if (!(phase_q == PHASE_WAIT || (phase_q == PHASE_FINAL && c_count_q == 0))) begin
          failures++;
          $error("dmn_engine_checker: fused pass started while an update is in flight");
        end
        if (fused_count_q >= NBANKS) begin
          failures++;
          $error("dmn_engine_checker: more than %0d fused passes in one update", NBANKS);
        end else begin
          for (int position = 0; position < fused_count_q; position++) begin
            if (fused_bank_q[position] == seq.ap_bank) begin
              failures++;
              $error("dmn_engine_checker: bank %0d has two fused passes in one update",
                     seq.ap_bank);
            end
          end
          fused_bank_q[fused_count_q] <= seq.ap_bank;
        end
        fused_count_q <= fused_count_q + 1;
        phase_q <= PHASE_FUSED;
      end
      if (seq_finalize) begin
        phase_q <= PHASE_FINAL;
      end
      if (seq_c) begin
        if (!((phase_q == PHASE_FINAL && c_count_q == 0) ||
              (phase_q == PHASE_SCALAR && c_count_q < fused_count_q))) begin
          failures++;
          $error("dmn_engine_checker: c token out of its place in the update");
        end
        if (int'(seq.wordline) != c_count_q || c_count_q >= fused_count_q ||
            seq.ap_bank != fused_bank_q[c_count_q]) begin
          failures++;
          $error("dmn_engine_checker: c token of position %0d on bank %0d, expected position %0d",
                 seq.wordline, seq.ap_bank, c_count_q);
        end
        if (seq.last != (c_count_q + 1 == fused_count_q)) begin
          failures++;
          $error("dmn_engine_checker: c token of position %0d marked last %0d", seq.wordline,
                 seq.last);
        end
        c_bank_q <= seq.ap_bank;
        c_count_q <= c_count_q + 1;
        phase_q <= PHASE_C;
      end
      if (seq_sy && seq.first) begin
        if (phase_q != PHASE_C) begin
          failures++;
          $error("dmn_engine_checker: Σ_y pass before the c token");
        end
        phase_q <= PHASE_SY;
      end
      if (seq_sy && seq.ap_bank != c_bank_q) begin
        failures++;
        $error("dmn_engine_checker: Σ_y token on bank %0d after the c token of bank %0d",
               seq.ap_bank, c_bank_q);
      end
      if (seq_sy && seq.last) begin
        phase_q <= PHASE_SCALAR;
      end
      if (result_valid) begin
        if (phase_q != PHASE_SCALAR || c_count_q != fused_count_q) begin
          failures++;
          $error("dmn_engine_checker: scalar result outside its update");
        end
        phase_q <= PHASE_WAIT;
        fused_count_q <= 0;
        c_count_q <= 0;
      end
    end
  end

  // The row broadcast serves one token at a time
  bcast_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(seq_fused && tok[ST_SUM-1].valid && tok[ST_SUM-1].mode == PASS_SY))
  else begin
    failures++;
    $error("dmn_engine_checker: fused and Σ_y tokens meet at the row broadcast");
  end

  // Σ⁻¹: a write lands on the wordline read READ_TO_WRITE cycles before
  si_write_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n || job_flush) si_wr_valid |-> $past(
      si_rd_token.valid, READ_TO_WRITE
  ) && tok[ST_TERM].wordline == $past(
      si_rd_token.wordline, READ_TO_WRITE
  ))
  else begin
    failures++;
    $error("dmn_engine_checker: Σ⁻¹ write of wordline %0d without its read",
           tok[ST_TERM].wordline);
  end

  // A wordline is never read while its write-back is outstanding. This holds
  // across passes too: a build pass must not read a wordline that the previous
  // build pass has yet to write, nor the scale pass one of the last build pass.
  logic                        si_rd_writes;
  logic [NBANKS-1:0][HALF-1:0] write_pending_q;

  assign si_rd_writes = si_rd_token.valid &&
      ((si_rd_token.mode == PASS_FUSED && rank1_active[bank_index(si_rd_token.ap_bank)]) ||
       si_rd_token.mode == PASS_BUILD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending_q <= '0;
    end else if (job_flush || engine_start) begin
      write_pending_q <= '0;
    end else begin
      if (si_rd_token.valid &&
          write_pending_q[bank_index(si_rd_token.ap_bank)][si_rd_token.wordline]) begin
        failures++;
        $error("dmn_engine_checker: wordline %0d of bank %0d read before its previous write",
               si_rd_token.wordline, si_rd_token.ap_bank);
      end
      if (si_wr_valid) begin
        write_pending_q[bank_index(tok[ST_TERM].ap_bank)][tok[ST_TERM].wordline] <= 1'b0;
      end
      if (si_rd_writes) begin
        write_pending_q[bank_index(si_rd_token.ap_bank)][si_rd_token.wordline] <= 1'b1;
      end
    end
  end

  si_write_and_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (si_wr_valid && si_rd_token.valid) |-> tok[ST_TERM].wordline != si_rd_token.wordline)
  else begin
    failures++;
    $error("dmn_engine_checker: Σ⁻¹ read and write of one wordline in one cycle");
  end

  // One read of every visited wordline of each cluster bank per update, one
  // write when that bank's rank-1 term is non-zero and none otherwise. The
  // counts are checked at the update's first c token, once every fused pass
  // of the cluster has been read.
  logic [NBANKS-1:0][HALF-1:0][1:0] read_count_q;
  logic [NBANKS-1:0][HALF-1:0][1:0] write_count_q;
  logic [NBANKS-1:0]                fused_seen_q;
  logic                             counts_checked_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_count_q     <= '0;
      write_count_q    <= '0;
      fused_seen_q     <= '0;
      counts_checked_q <= 1'b0;
    end else if (job_flush || engine_start) begin
      read_count_q     <= '0;
      write_count_q    <= '0;
      fused_seen_q     <= '0;
      counts_checked_q <= 1'b0;
    end else if (c_valid && !counts_checked_q) begin
      for (int bank = 0; bank < NBANKS; bank++) begin
        for (int w = 0; w < HALF; w++) begin
          if (read_count_q[bank][w] !=
              ((fused_seen_q[bank] && w <= int'(last_wordline)) ? 2'd1 : 2'd0)) begin
            failures++;
            $error("dmn_engine_checker: wordline %0d of bank %0d read %0d times in one update", w,
                   bank, read_count_q[bank][w]);
          end
          if (write_count_q[bank][w] != ((fused_seen_q[bank] && w <= int'(last_wordline) &&
                                          rank1_active[bank]) ? 2'd1 : 2'd0)) begin
            failures++;
            $error("dmn_engine_checker: wordline %0d of bank %0d written %0d times in one update (rank-1 %0d)",
                   w, bank, write_count_q[bank][w], rank1_active[bank]);
          end
        end
      end
      read_count_q     <= '0;
      write_count_q    <= '0;
      fused_seen_q     <= '0;
      counts_checked_q <= 1'b1;
    end else begin
      if (result_valid) begin
        counts_checked_q <= 1'b0;
      end
      if (si_rd_token.valid && si_rd_token.mode == PASS_FUSED) begin
        fused_seen_q[bank_index(si_rd_token.ap_bank)] <= 1'b1;
        if (read_count_q[bank_index(si_rd_token.ap_bank)][si_rd_token.wordline] != 2'd3) begin
          read_count_q[bank_index(si_rd_token.ap_bank)][si_rd_token.wordline] <=
              read_count_q[bank_index(si_rd_token.ap_bank)][si_rd_token.wordline] + 2'd1;
        end
      end
      if (si_wr_valid && tok[ST_TERM].mode == PASS_FUSED &&
          write_count_q[bank_index(tok[ST_TERM].ap_bank)][tok[ST_TERM].wordline] != 2'd3) begin
        write_count_q[bank_index(tok[ST_TERM].ap_bank)][tok[ST_TERM].wordline] <=
            write_count_q[bank_index(tok[ST_TERM].ap_bank)][tok[ST_TERM].wordline] + 2'd1;
      end
    end
  end

  // Σ_y: its single port never reads and writes at once, and it is filled only
  // between jobs
  sy_port_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((sy_wr_valid || scale_wr_valid) && sy_rd_token.valid))
  else begin
    failures++;
    $error("dmn_engine_checker: Σ_y read and write in one cycle");
  end

  sy_writers_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(sy_wr_valid && scale_wr_valid))
  else begin
    failures++;
    $error("dmn_engine_checker: Σ_y written from outside and by the scale pass in one cycle");
  end

  sy_fill_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sy_wr_valid |-> !engine_busy)
  else begin
    failures++;
    $error("dmn_engine_checker: Σ_y write while the engine runs");
  end

  // Mirror halves: the conjugate formed from the stored conjugate equals the
  // conjugate of the written word in every present off-diagonal lane
  always @(posedge clk) begin
    if (rst_n && tok[ST_TERM].valid && tok[ST_TERM].mode == PASS_FUSED) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_present[lane] && (lane_native[lane] || lane_reflected[lane])) begin
          if (mirror_line[lane][0] != MIRROR_W'($signed(
                  si_wr_line[lane][0]
              )) || mirror_line[lane][1] != -MIRROR_W'($signed(
                  si_wr_line[lane][1]
              ))) begin
            failures++;
            $error("dmn_engine_checker: lane %0d mirror is not the conjugate of its word", lane);
          end
        end
      end
    end
  end

  // γ̂: the new estimate is γ̂_old + d and never negative; a rejected update
  // keeps γ̂ and has no rank-1 term
  logic signed [E_W+1:0] gamma_sum;

  assign gamma_sum = (E_W + 2)'(signed'({1'b0, gamma_old})) + (E_W + 2)'(result_d);

  gamma_follows_d :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> gamma_sum >= 0 && gamma_sum == (E_W + 2)'(signed'({1'b0, result_gamma})))
  else begin
    failures++;
    $error("dmn_engine_checker: γ̂ %0d is not γ̂_old %0d + d %0d", result_gamma, gamma_old,
           result_d);
  end

  rejected_is_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (result_valid && result_rejected) |-> result_d == '0 && result_g == '0)
  else begin
    failures++;
    $error("dmn_engine_checker: rejected update with d or g non-zero");
  end

  no_rank1_without_d :
  assert property (@(posedge clk) disable iff (!rst_n)
    (result_valid && result_d == '0) |-> result_g == '0)
  else begin
    failures++;
    $error("dmn_engine_checker: g non-zero with d = 0");
  end

  gamma_written_each_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    (result_valid && !job_flush) |=> job_flush || (gamma_wr_valid && gamma_wr_data == $past(
      result_gamma
  )))
  else begin
    failures++;
    $error("dmn_engine_checker: update without its γ̂ write");
  end

  // Every user exactly once a sweep, in the order (2i-1)·j mod K. A cell-free
  // user with an empty cluster is written once in sweep 1 with γ̂ = 0, with no
  // passes and no scalar result, and is skipped in later sweeps.
  logic        [K_MAX-1:0] visited_q;
  logic        [K_MAX-1:0] empty_q;
  int unsigned             index_q;
  int unsigned             sweep_q;
  logic                    result_q;
  logic                    passes_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= 1'b0;
      passes_q <= 1'b0;
    end else if (job_flush || engine_start) begin
      result_q <= 1'b0;
      passes_q <= 1'b0;
    end else begin
      result_q <= result_valid;
      if (gamma_wr_valid) begin
        passes_q <= 1'b0;
      end
      if (seq.valid && seq.mode inside {PASS_FUSED, PASS_SY}) begin
        passes_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visited_q <= '0;
      empty_q   <= '0;
      index_q   <= 0;
      sweep_q   <= 1;
    end else if (job_flush || engine_start) begin
      visited_q <= '0;
      empty_q   <= '0;
      index_q   <= 0;
      sweep_q   <= 1;
    end else if (gamma_wr_valid) begin
      logic        [K_MAX-1:0] visited;
      int unsigned             index;
      int unsigned             sweep;
      int unsigned             expected;
      visited  = visited_q;
      index    = index_q;
      sweep    = sweep_q;
      expected = ((2 * sweep - 1) * index) % int'(job_params.num_users);

      // skipped empty users of later sweeps
      for (int step = 0; step < K_MAX && sweep > 1 && empty_q[expected]; step++) begin
        if (index + 1 == int'(job_params.num_users)) begin
          visited = '0;
          index   = 0;
          sweep   = sweep + 1;
        end else begin
          visited[expected] = 1'b1;
          index = index + 1;
        end
        expected = ((2 * sweep - 1) * index) % int'(job_params.num_users);
      end

      if (!result_q) begin
        if (sweep != 1 || gamma_wr_data != '0 || job_params.num_aps == '0 || passes_q) begin
          failures++;
          $error("dmn_engine_checker: γ̂ of user %0d written without a result (sweep %0d, data %0h, passes %0d)",
                 gamma_wr_user, sweep, gamma_wr_data, passes_q);
        end
        empty_q[gamma_wr_user] <= 1'b1;
      end else if (empty_q[gamma_wr_user]) begin
        failures++;
        $error("dmn_engine_checker: user %0d with an empty cluster updated", gamma_wr_user);
      end
      if (visited[gamma_wr_user]) begin
        failures++;
        $error("dmn_engine_checker: user %0d visited twice in sweep %0d", gamma_wr_user, sweep);
      end
      if (int'(gamma_wr_user) != expected) begin
        failures++;
        $error("dmn_engine_checker: user %0d at step %0d of sweep %0d, expected %0d",
               gamma_wr_user, index, sweep, expected);
      end
      if (index + 1 == int'(job_params.num_users)) begin
        visited_q <= '0;
        index_q   <= 0;
        sweep_q   <= sweep + 1;
      end else begin
        visited[gamma_wr_user] = 1'b1;
        visited_q <= visited;
        index_q   <= index + 1;
        sweep_q   <= sweep;
      end
    end
  end

  // A record comes only once the sweep's K updates are done
  logic record_new;
  logic record_taken_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_taken_q <= 1'b1;
    end else begin
      record_taken_q <= !rec_valid || rec_ready;
    end
  end

  assign record_new = rec_valid && record_taken_q;

  // The users left in the sweep are all skipped empty ones
  logic sweep_rest_empty;

  always_comb begin
    sweep_rest_empty = rec_valid && sweep_q > 1;
    for (int index = 0; index < K_MAX && sweep_rest_empty; index++) begin
      if (index >= index_q && index < int'(job_params.num_users) &&
          !empty_q[((2 * sweep_q - 1) * index) % int'(job_params.num_users)]) begin
        sweep_rest_empty = 1'b0;
      end
    end
  end

  record_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || job_flush)
    record_new |-> (index_q == 0 && int'(rec.sweep) == sweep_q - 1) ||
                   (sweep_rest_empty && int'(rec.sweep) == sweep_q))
  else begin
    failures++;
    $error("dmn_engine_checker: record of sweep %0d after %0d users", rec.sweep, index_q);
  end

  record_held :
  assert property (@(posedge clk) disable iff (!rst_n || job_flush)
    (rec_valid && !rec_ready) |=> rec_valid && $stable(
      rec
  ))
  else begin
    failures++;
    $error("dmn_engine_checker: record dropped or changed before it was taken");
  end

  // Flush empties the pipeline at once
  logic token_in_flight;

  always_comb begin
    token_in_flight = seq_token.valid;
    for (int stage = 1; stage <= ST_SUM; stage++) begin
      token_in_flight = token_in_flight || tok[stage].valid;
    end
  end

  flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_flush |=> !engine_busy && !rec_valid && !gamma_wr_valid && !token_in_flight)
  else begin
    failures++;
    $error("dmn_engine_checker: work left after a flush");
  end

  done_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) engine_done |=> !engine_busy)
  else begin
    failures++;
    $error("dmn_engine_checker: engine busy after done");
  end

  // Chip codes: a present lane takes the read chip on a load and holds it
  // until the next load
  for (genvar lane = 0; lane < LANES; lane++) begin : g_chip
    logic       lane_load;
    logic       lane_load_q;
    logic [1:0] chip_q;

    assign lane_load = chips_load && (L_W'(lane) < job_params.sig_len);

    // Load and chip of the previous cycle are registered here, because the
    // |=> form failed on lanes that take no load under Verilator 5.052
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_load_q <= 1'b0;
        chip_q <= '0;
      end else begin
        lane_load_q <= lane_load;
        chip_q <= sig_rd_data[2*lane+:2];
      end
    end

    chip_taken_on_load :
    assert property (@(posedge clk) disable iff (!rst_n) lane_load_q |-> col_code[lane] == chip_q)
    else begin
      failures++;
      $error("dmn_engine_checker: lane %0d chip code not loaded", lane);
    end

    chip_held_between_loads :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(col_code[lane]) |-> lane_load_q)
    else begin
      failures++;
      $error("dmn_engine_checker: lane %0d chip code changed without a load", lane);
    end
  end

  // SATURATED: every saturation pulse of a running job reaches the flag, and
  // the flag rises only on one
  saturation_from_datapath :
  assert property (@(posedge clk) disable iff (!rst_n || job_flush)
    (engine_busy && datapath_saturated) |=> engine_stats.saturated)
  else begin
    failures++;
    $error("dmn_engine_checker: datapath saturation lost");
  end

  saturation_from_scalar :
  assert property (@(posedge clk) disable iff (!rst_n || job_flush)
    (engine_busy && result_valid && result_saturated) |=> engine_stats.saturated)
  else begin
    failures++;
    $error("dmn_engine_checker: scalar saturation lost");
  end

  saturation_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    (engine_stats.saturated && !engine_start) |=> engine_stats.saturated)
  else begin
    failures++;
    $error("dmn_engine_checker: SATURATED cleared inside a job");
  end

  saturation_has_source :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      engine_stats.saturated
  ) |-> $past(
      datapath_saturated || (result_valid && result_saturated)
  ))
  else begin
    failures++;
    $error("dmn_engine_checker: SATURATED set without a saturation");
  end

  // Bcast token is the only selector of the row registers
  bcast_from_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    bcast_token.valid |-> bcast_token.mode == PASS_FUSED || bcast_token.mode == PASS_SY)
  else begin
    failures++;
    $error("dmn_engine_checker: row broadcast selected by a token of mode %0d", bcast_token.mode);
  end

  // Σ_y source passes: only while the sequencer is idle, W tokens in
  // consecutive cycles with the fields of the sequencer's wordline tokens
  logic src_pass;
  logic src_build;

  assign src_build = src_token.valid && src_token.mode == PASS_BUILD;
  assign src_pass  = src_build || (src_token.valid && src_token.mode == PASS_SCALE);

  src_idle_sequencer :
  assert property (@(posedge clk) disable iff (!rst_n)
    src_token.valid |-> !engine_busy && !engine_start && !seq_token.valid)
  else begin
    failures++;
    $error("dmn_engine_checker: source token while the sequencer is busy");
  end

  src_mode :
  assert property (@(posedge clk) disable iff (!rst_n) src_token.valid |-> src_pass)
  else begin
    failures++;
    $error("dmn_engine_checker: source token of mode %0d", src_token.mode);
  end

  src_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    src_pass |-> src_token.first == (src_token.wordline == '0) &&
                 src_token.last == (src_token.wordline == last_wordline) &&
                 src_token.row_native == ROW_W'(src_token.wordline) &&
                 src_token.row_reflected == ROW_W'(LANES - 1) - ROW_W'(src_token.wordline) &&
                 src_token.native_present == (L_W'(src_token.row_native) < job_params.sig_len) &&
                 src_token.reflected_present ==
                     (L_W'(src_token.row_reflected) < job_params.sig_len))
  else begin
    failures++;
    $error("dmn_engine_checker: source token fields wrong at wordline %0d", src_token.wordline);
  end

  src_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || job_flush)
    (src_pass && !src_token.first) |->
        $past(
      src_pass && !src_token.last
  ) && src_token.mode == $past(
      src_token.mode
  ) && src_token.bank == $past(
      src_token.bank
  ) && src_token.wordline == $past(
      src_token.wordline
  ) + WL_W'(1))
  else begin
    failures++;
    $error("dmn_engine_checker: source token out of order at wordline %0d", src_token.wordline);
  end

  src_pass_start :
  assert property (@(posedge clk) disable iff (!rst_n || job_flush)
    (src_pass && src_token.first) |-> !$past(
      src_pass && !src_token.last
  ))
  else begin
    failures++;
    $error("dmn_engine_checker: source pass started inside another");
  end

  src_pass_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    (src_pass && !src_token.last && !job_flush) |=> (src_pass || job_flush))
  else begin
    failures++;
    $error("dmn_engine_checker: source pass broken off");
  end

  src_flags_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) src_flags_clear |-> !engine_busy)
  else begin
    failures++;
    $error("dmn_engine_checker: Σ⁻¹ flags cleared while the sequencer is busy");
  end

  // Every part of the accumulator that a build pass writes stays within
  // Y_ACC_W bits, which the scale pass's multiplier operand relies on
  localparam logic signed [SI_W-1:0] ACC_MAX = SI_W'(2 ** (Y_ACC_W - 1) - 1);
  localparam logic signed [SI_W-1:0] ACC_MIN = -SI_W'(2 ** (Y_ACC_W - 1));

  always @(posedge clk) begin
    if (rst_n && si_wr_valid && tok[ST_TERM].mode == PASS_BUILD) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int part = 0; part < 2; part++) begin
          logic signed [SI_W-1:0] value;
          value = si_wr_line[lane][part];
          if (lane_present[lane] && (part == 0 || !lane_diagonal[lane] || lane_present_im[lane]) &&
              (value > ACC_MAX || value < ACC_MIN)) begin
            failures++;
            $error("dmn_engine_checker: accumulator wordline %0d lane %0d part %0d is %0d",
                   tok[ST_TERM].wordline, lane, part, value);
          end
        end
      end
    end
  end

  // The last write of a source pass is reported in its own cycle
  src_last_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    src_write_last == (tok[ST_TERM].valid && tok[ST_TERM].last &&
                       (tok[ST_TERM].mode == PASS_BUILD || tok[ST_TERM].mode == PASS_SCALE)))
  else begin
    failures++;
    $error("dmn_engine_checker: source write of the last wordline misreported");
  end

  // Cover points
  c_value_t c_update_q;
  gamma_t   gamma_update_q;
  logic     record_fire;
  logic     record_exit;
  logic     record_at_limit;

  always_ff @(posedge clk) begin
    if (c_valid) begin
      c_update_q     <= c_value;
      gamma_update_q <= gamma_old;
    end
  end

  assign record_fire = rec_valid && rec_ready;
  assign record_exit = rec.max_abs_d <= job_params.exit_threshold;
  assign record_at_limit = SWEEP_W'(rec.sweep) >= job_params.sweep_limit;

  // Passes of the sequencer and the Σ_y source
  cover_pass_fused : cover property (@(posedge clk) disable iff (!rst_n)
    seq.valid && (seq.mode == PASS_FUSED));

  cover_pass_final : cover property (@(posedge clk) disable iff (!rst_n)
    seq.valid && (seq.mode == PASS_FINAL));

  cover_pass_sy : cover property (@(posedge clk) disable iff (!rst_n)
    seq.valid && (seq.mode == PASS_SY));

`ifdef DMN_SAMPLE_TOP
  // Only the sample top builds and scales Σ_y in the lanes
  cover_pass_build : cover property (@(posedge clk) disable iff (!rst_n)
    seq.valid && (seq.mode == PASS_BUILD));

  cover_pass_scale : cover property (@(posedge clk) disable iff (!rst_n)
    seq.valid && (seq.mode == PASS_SCALE));

  cover_sigma_y_scale_saturated : cover property (@(posedge clk) disable iff (!rst_n)
    src_write_last && src_saturated);
`endif

  // Sweep ends
  cover_early_exit : cover property (@(posedge clk) disable iff (!rst_n)
    record_fire && record_exit && !record_at_limit);

  cover_exit_at_limit : cover property (@(posedge clk) disable iff (!rst_n)
    record_fire && record_exit && record_at_limit);

  // Update corners
  cover_gamma_to_zero : cover property (@(posedge clk) disable iff (!rst_n)
    result_valid && !result_rejected && (gamma_update_q != '0) && (result_gamma == '0));

  cover_rejected_c : cover property (@(posedge clk) disable iff (!rst_n)
    result_valid && result_rejected && (c_update_q <= 0));

  cover_rejected_denominator : cover property (@(posedge clk) disable iff (!rst_n)
    result_valid && result_rejected && (c_update_q > 0));

  cover_q_saturated : cover property (@(posedge clk) disable iff (!rst_n)
    result_valid && scalar_q_saturated);

endmodule
