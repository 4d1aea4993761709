// Sequencer rules: user order, one step per user a sweep, update bound, stop rules and banks
module dmn_sequencer_checker
  import dmn_pkg::*;
#(
  parameter int unsigned CTX = 0,
  parameter int unsigned LOAD_GAP = 10,
  parameter int unsigned SY_GAP = 10
) (
  input logic                clk,
  input logic                rst_n,
  input job_params_t         job_params,
  input logic                engine_start,
  input logic                job_flush,
  input logic                engine_done,
  input engine_stats_t       engine_stats,
  input token_t              issue_token,
  input logic                pass_req,
  input logic                pass_grant,
  input logic [NBANKS-1:0]   bank_rank1_active,
  input logic [APS_W-1:0]    cluster_count,
  input logic                gamma_wr_valid,
  input logic [USER_W-1:0]   gamma_wr_user,
  input logic                result_valid,
  input e_value_t            result_d,
  input logic                rec_valid,
  input logic                rec_ready,
  input conv_record_t        rec
);

  localparam int unsigned CYCLE_W = 16;

  // Job shape. Each further cluster bank adds a fused pass with its
  // finalize, a c token and a Σ_y pass. A user after one with an empty
  // cluster may wait for its β row, its dispatch and a chip load.
  logic [USER_W-1:0]  user_mask;
  logic [CYCLE_W-1:0] wordlines;
  logic [CYCLE_W-1:0] banks;
  logic [CYCLE_W-1:0] update_bound;
  logic               cell_free;

  assign user_mask = USER_W'(job_params.num_users - 1'b1);
  assign wordlines = (job_params.sig_len > L_W'(HALF)) ? CYCLE_W'(HALF) :
                                                         CYCLE_W'(job_params.sig_len);
  assign cell_free = job_params.num_aps != '0;
  assign banks = (cluster_count > APS_W'(1)) ? CYCLE_W'(cluster_count) : CYCLE_W'(1);
  assign update_bound = banks * (CYCLE_W'(2) * wordlines + CYCLE_W'(2)) - CYCLE_W'(2)
      + CYCLE_W'(LOAD_GAP + SY_GAP) + (cell_free ? CYCLE_W'(4) : '0);

  // Banks of the job, in AP order from the context's end
  logic [NBANKS-1:0] job_banks;

  always_comb begin
    job_banks = '0;
    for (int ap = 0; ap < NBANKS; ap++) begin
      if (ap == 0 || APS_W'(ap) < job_params.num_aps) begin
        job_banks[job_bank(ctx_t'(CTX), AP_BANK_W'(ap))] = 1'b1;
      end
    end
  end

  // Scalar answer owed, and the cycles spent waiting for it, for a record or
  // for the other context's passes. The job's first pass is asked for in the
  // cycle of its start, before the count runs. When the other context's pass
  // delays it, the cycle of its grant is a cycle of that wait too, so that
  // the first update is counted from the same point as with one context.
  logic result_owed_q;
  logic first_owed_q;
  logic waiting;

  assign waiting = (result_owed_q && !result_valid) || (rec_valid && !rec_ready) ||
      (pass_req && !pass_grant) || first_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_owed_q <= 1'b0;
    end else if (job_flush || pass_grant) begin
      first_owed_q <= 1'b0;
    end else if (engine_start) begin
      first_owed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_owed_q <= 1'b0;
    end else if (job_flush || result_valid) begin
      result_owed_q <= 1'b0;
    end else if (issue_token.valid && (issue_token.mode == PASS_SY) && issue_token.last) begin
      result_owed_q <= 1'b1;
    end
  end

  // A step is one more update in the statistics: an update's result, or a
  // user with an empty cluster, which has a γ̂ write only in sweep 1
  logic [31:0] updates_q;
  logic        step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      updates_q <= '0;
    end else begin
      updates_q <= engine_stats.updates;
    end
  end

  assign step = engine_stats.updates == updates_q + 32'd1;

  // A record is new in the cycle it appears or follows an accepted one
  logic rec_valid_q;
  logic rec_ready_q;
  logic record_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_ready_q <= 1'b0;
    end else begin
      rec_valid_q <= rec_valid && !job_flush;
      rec_ready_q <= rec_ready;
    end
  end

  assign record_new = rec_valid && (!rec_valid_q || rec_ready_q);

  // Sweep tracking, with the expected user as the running sum j·(2i - 1)
  logic                 running_q;
  logic [SWEEP_W-1:0]   sweep_q;
  logic [K_W-1:0]       visits_q;
  logic [K_MAX-1:0]     visited_q;
  logic [USER_W-1:0]    expected_user_q;
  logic [USER_W-1:0]    step_q;
  logic [CYCLE_W-1:0]   update_cycles_q;
  gamma_t               max_d_q;
  logic                 stop_owed_q;
  logic                 early_exit_q;
  logic [E_W-1:0]       abs_d;
  logic                 stop_limit;
  logic                 stop_exit;

  assign abs_d = result_d[E_W-1] ? E_W'(-result_d) : E_W'(result_d);
  assign stop_limit = sweep_q >= job_params.sweep_limit;
  assign stop_exit = max_d_q <= job_params.exit_threshold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
    end else if (job_flush) begin
      running_q <= 1'b0;
      stop_owed_q <= 1'b0;
    end else if (engine_start) begin
      running_q <= 1'b1;
      sweep_q <= SWEEP_W'(1);
      visits_q <= '0;
      visited_q <= '0;
      expected_user_q <= '0;
      step_q <= USER_W'(1);
      update_cycles_q <= '0;
      max_d_q <= '0;
      stop_owed_q <= 1'b0;
      early_exit_q <= 1'b0;
    end else if (engine_done) begin
      running_q <= 1'b0;
      stop_owed_q <= 1'b0;
    end else if (running_q) begin
      if (!waiting && (update_cycles_q != '1)) begin
        update_cycles_q <= update_cycles_q + 1'b1;
      end
      if (step) begin
        visits_q <= visits_q + 1'b1;
        visited_q[expected_user_q] <= 1'b1;
        expected_user_q <= (expected_user_q + step_q) & user_mask;
        update_cycles_q <= '0;
      end
      if (result_valid) begin
        update_cycles_q <= '0;
        if (GAMMA_W'(abs_d) > max_d_q) begin
          max_d_q <= GAMMA_W'(abs_d);
        end
      end
      if (record_new) begin
        update_cycles_q <= '0;
        if (stop_limit || stop_exit) begin
          stop_owed_q <= 1'b1;
          early_exit_q <= stop_exit && !stop_limit;
        end else begin
          sweep_q <= sweep_q + 1'b1;
          visits_q <= '0;
          visited_q <= '0;
          expected_user_q <= '0;
          step_q <= step_q + USER_W'(2);
          max_d_q <= '0;
        end
      end
    end
  end

  // Proved at K = 8 and 16 in dv/formal, checked here at every K
  seq_user_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    gamma_wr_valid |-> running_q && !stop_owed_q && (gamma_wr_user == expected_user_q))
  else $error("dmn_sequencer_checker: update of user %0d, expected %0d in sweep %0d",
              gamma_wr_user, expected_user_q, sweep_q);

  seq_user_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    step |-> running_q && !visited_q[expected_user_q] && (visits_q < job_params.num_users))
  else $error("dmn_sequencer_checker: user %0d updated twice in sweep %0d", expected_user_q,
              sweep_q);

  seq_write_is_step :
  assert property (@(posedge clk) disable iff (!rst_n) gamma_wr_valid |-> step)
  else $error("dmn_sequencer_checker: γ̂ write of user %0d outside a step", gamma_wr_user);

  seq_sweep_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_new |-> running_q && !stop_owed_q && (visits_q == job_params.num_users)
                   && (rec.sweep == sweep_q) && (rec.max_abs_d == max_d_q))
  else $error("dmn_sequencer_checker: record of sweep %0d after %0d updates", rec.sweep,
              visits_q);

  seq_update_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    running_q && !stop_owed_q |-> update_cycles_q <= update_bound)
  else $error("dmn_sequencer_checker: update took over %0d cycles", update_bound);

  seq_stop_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_done |-> running_q && stop_owed_q && (engine_stats.sweeps == sweep_q)
                    && (engine_stats.early_exit == early_exit_q))
  else $error("dmn_sequencer_checker: job ended after sweep %0d with early exit %0d",
              engine_stats.sweeps, engine_stats.early_exit);

  // Tokens carry the sequencer's context, and a grant answers a request
  seq_token_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_token.valid |-> issue_token.ctx == ctx_t'(CTX))
  else $error("dmn_sequencer_checker: token of context %0d from sequencer %0d", issue_token.ctx,
              CTX);

  // Chip load spacing. A chip load (a finalize token with last set) must
  // lead the context's next fused wordline 0 by LOAD_GAP cycles, because the
  // chips land one cycle after the load token's chip stage.
  logic [CYCLE_W-1:0] since_chips_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_chips_q <= '1;
    end else if (issue_token.valid && (issue_token.mode == PASS_FINAL) && issue_token.last) begin
      since_chips_q <= CYCLE_W'(1);
    end else if (since_chips_q != '1) begin
      since_chips_q <= since_chips_q + CYCLE_W'(1);
    end
  end

  seq_chip_load_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_token.valid && (issue_token.mode == PASS_FUSED) && (issue_token.wordline == '0)
    |-> since_chips_q >= CYCLE_W'(LOAD_GAP))
  else $error("dmn_sequencer_checker: fused pass %0d cycles after the chip load, at least %0d",
              since_chips_q, LOAD_GAP);

  // Tokens and pending updates stay on the job's own banks
  seq_token_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_token.valid |-> job_banks[issue_token.ap_bank])
  else $error("dmn_sequencer_checker: token on bank %0d outside the job", issue_token.ap_bank);

  seq_pending_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    running_q |-> (bank_rank1_active & ~job_banks) == '0)
  else $error("dmn_sequencer_checker: pending update on a bank outside the job");

  seq_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) pass_grant |-> pass_req)
  else $error("dmn_sequencer_checker: grant without a request");

  seq_sweep_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    running_q |-> sweep_q <= job_params.sweep_limit)
  else $error("dmn_sequencer_checker: sweep %0d past the limit %0d", sweep_q,
              job_params.sweep_limit);

endmodule
