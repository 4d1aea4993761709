// Job controller's bounded completion and queue wait, counted on the free clock of the core
module dmn_job_bound_checker
  import dmn_pkg::*;
(
  input logic              clk,
  input logic              jobs_overlap,
  input logic              rst_n,
  input host_cfg_t         host_cfg,
  input host_status_t      host_status,
  input host_events_t      host_events,
  input logic              load_start,
  input logic              sig_load_done,
  input logic              fill_done,
  input logic              engine_start,
  input logic              engine_done,
  input logic              results_start,
  input logic              results_done,
  input logic              job_flush,
  input logic              desc_req_valid,
  input logic              desc_req_ready,
  input logic              desc_data_valid,
  input logic              cpl_req_valid,
  input logic              cpl_req_ready,
  input logic              cpl_data_valid,
  input logic              cpl_data_ready,
  input logic              cpl_wr_idle,
  input logic              result_wr_idle,
  input logic              dma_idle
);

  // Bounded completion, proved on the job controller with the register file
  // in dv/formal. The controller's own clock stops while it is idle, which
  // would also stop a checker bound into it, so we count on the core's free
  // clock. The proof lets every wait of the environment (DMA, units, host)
  // last up to N cycles. Here N is the longest wait seen since the job's
  // request, so the bounds follow each test's own environment. The
  // completion write's wait ends when the client is idle again, a cycle
  // after its response, so N comes out one higher there than the proof would
  // count it. The DMA's drain after a flush is a wait of its own here,
  // because the real DMA also drains the transfers of other clients.
  localparam int unsigned ENV_WAITS = 12;
  localparam int unsigned WAIT_DESC_REQ = 0;
  localparam int unsigned WAIT_DESC_BEAT = 1;
  localparam int unsigned WAIT_SIG = 2;
  localparam int unsigned WAIT_FILL = 3;
  localparam int unsigned WAIT_ENGINE = 4;
  localparam int unsigned WAIT_RESULTS = 5;
  localparam int unsigned WAIT_WRITER = 6;
  localparam int unsigned WAIT_CQ = 7;
  localparam int unsigned WAIT_CPL_REQ = 8;
  localparam int unsigned WAIT_CPL_DATA = 9;
  localparam int unsigned WAIT_CPL_RESP = 10;
  localparam int unsigned WAIT_DRAIN = 11;

  logic [2:0]                   env_beats_q;
  logic                         env_sig_loading_q;
  logic                         env_fill_loading_q;
  logic                         env_engine_running_q;
  logic                         env_results_running_q;
  logic                         env_cpl_taken_q;
  logic                         env_flushing_q;
  logic [ENV_WAITS-1:0]         env_owed;
  logic [ENV_WAITS-1:0]         env_answer;
  logic [ENV_WAITS-1:0][31:0]   env_run_q;
  logic [31:0]                  env_wait_now;
  logic [31:0]                  env_wait_max_q;
  logic [31:0]                  env_wait_max;
  logic                         job_open_q;
  ring_ptr_t                    job_ptr_q;
  logic                         cpl_issued_q;
  logic                         fetch_new;
  logic [31:0]                  job_age_q;
  logic [31:0]                  queue_wait_q;
  logic                         head_queued;
  logic                         overlap_seen_q;
  logic                         one_job;

  // The bounds below count one job at a time. Once two jobs have run at
  // once, each job's time depends on the other's, and the bounds stop.
  always @(posedge clk) begin
    if (!rst_n) begin
      overlap_seen_q <= 1'b0;
    end else if (jobs_overlap) begin
      overlap_seen_q <= 1'b1;
    end
  end

  assign one_job = !overlap_seen_q && !jobs_overlap;

  // The DMA owes the descriptor's beats until it is idle, since a flushed
  // read may drop them
  always @(posedge clk) begin
    if (!rst_n) begin
      env_beats_q <= '0;
      env_sig_loading_q <= 1'b0;
      env_fill_loading_q <= 1'b0;
      env_engine_running_q <= 1'b0;
      env_results_running_q <= 1'b0;
      env_cpl_taken_q <= 1'b0;
      env_flushing_q <= 1'b0;
    end else begin
      if (desc_req_valid && desc_req_ready) begin
        env_beats_q <= 3'(DESC_BEATS);
      end else if (dma_idle) begin
        env_beats_q <= '0;
      end else if (desc_data_valid && (env_beats_q != '0)) begin
        env_beats_q <= env_beats_q - 1'b1;
      end

      if (job_flush || sig_load_done) begin
        env_sig_loading_q <= 1'b0;
      end else if (load_start) begin
        env_sig_loading_q <= 1'b1;
      end
      if (job_flush || fill_done) begin
        env_fill_loading_q <= 1'b0;
      end else if (load_start) begin
        env_fill_loading_q <= 1'b1;
      end
      if (job_flush || engine_done) begin
        env_engine_running_q <= 1'b0;
      end else if (engine_start) begin
        env_engine_running_q <= 1'b1;
      end
      if (job_flush || results_done) begin
        env_results_running_q <= 1'b0;
      end else if (results_start) begin
        env_results_running_q <= 1'b1;
      end

      if (cpl_data_valid && cpl_data_ready) begin
        env_cpl_taken_q <= 1'b1;
      end else if (cpl_wr_idle) begin
        env_cpl_taken_q <= 1'b0;
      end

      if (dma_idle) begin
        env_flushing_q <= 1'b0;
      end else if (job_flush) begin
        env_flushing_q <= 1'b1;
      end
    end
  end

  always_comb begin
    env_owed = '0;
    env_answer = '0;
    env_owed[WAIT_DESC_REQ] = desc_req_valid;
    env_answer[WAIT_DESC_REQ] = desc_req_ready;
    env_owed[WAIT_DESC_BEAT] = env_beats_q != '0;
    env_answer[WAIT_DESC_BEAT] = desc_data_valid;
    env_owed[WAIT_SIG] = env_sig_loading_q;
    env_answer[WAIT_SIG] = sig_load_done;
    env_owed[WAIT_FILL] = env_fill_loading_q;
    env_answer[WAIT_FILL] = fill_done;
    env_owed[WAIT_ENGINE] = engine_start || env_engine_running_q;
    env_answer[WAIT_ENGINE] = engine_done;
    env_owed[WAIT_RESULTS] = results_start || env_results_running_q;
    env_answer[WAIT_RESULTS] = results_done;
    env_owed[WAIT_WRITER] = 1'b1;
    env_answer[WAIT_WRITER] = result_wr_idle;
    env_owed[WAIT_CQ] = host_status.phase == PHASE_CQ_WAIT;
    env_owed[WAIT_CPL_REQ] = cpl_req_valid;
    env_answer[WAIT_CPL_REQ] = cpl_req_ready;
    env_owed[WAIT_CPL_DATA] = cpl_data_valid;
    env_answer[WAIT_CPL_DATA] = cpl_data_ready;
    env_owed[WAIT_CPL_RESP] = env_cpl_taken_q;
    env_answer[WAIT_CPL_RESP] = cpl_wr_idle;
    env_owed[WAIT_DRAIN] = job_flush || env_flushing_q;
    env_answer[WAIT_DRAIN] = dma_idle;

    // A wait still open after r cycles needs N of at least r + 2
    env_wait_now = 32'd2;
    for (int unsigned index = 0; index < ENV_WAITS; index++) begin
      if (env_owed[index] && !env_answer[index] && (env_run_q[index] + 32'd2 > env_wait_now))
      begin
        env_wait_now = env_run_q[index] + 32'd2;
      end
    end
    env_wait_max = (env_wait_now > env_wait_max_q) ? env_wait_now : env_wait_max_q;
  end

  assign fetch_new = desc_req_valid && !job_open_q;
  assign head_queued = host_cfg.enable && !host_status.halted && (host_cfg.ring_size != '0)
                    && (host_status.ring_head != host_cfg.ring_tail) && !desc_req_valid
                    && !(job_open_q && (job_ptr_q == host_status.ring_head));

  always @(posedge clk) begin
    if (!rst_n) begin
      env_run_q <= '0;
      env_wait_max_q <= 32'd2;
      job_open_q <= 1'b0;
      job_ptr_q <= '0;
      cpl_issued_q <= 1'b0;
      job_age_q <= '0;
      queue_wait_q <= '0;
    end else begin
      for (int unsigned index = 0; index < ENV_WAITS; index++) begin
        if (!env_owed[index] || env_answer[index]) begin
          env_run_q[index] <= '0;
        end else if (env_run_q[index] != '1) begin
          env_run_q[index] <= env_run_q[index] + 1'b1;
        end
      end

      if (cpl_req_valid) begin
        cpl_issued_q <= 1'b1;
      end else if (host_events.completion || host_events.halt) begin
        cpl_issued_q <= 1'b0;
      end

      if (fetch_new) begin
        job_open_q <= 1'b1;
        job_ptr_q <= host_status.ring_head;
        job_age_q <= 32'd1;
        env_wait_max_q <= env_wait_now;
      end else begin
        if (host_events.completion || host_events.halt) begin
          job_open_q <= 1'b0;
        end
        if (job_open_q && (job_age_q != '1)) begin
          job_age_q <= job_age_q + 1'b1;
        end
        env_wait_max_q <= env_wait_max;
      end

      if (!head_queued) begin
        queue_wait_q <= '0;
      end else if (queue_wait_q != '1) begin
        queue_wait_q <= queue_wait_q + 1'b1;
      end
    end
  end

  job_ends_in_bound: assert property (@(posedge clk) disable iff (!rst_n)
    one_job && job_open_q |-> job_age_q <= 32'd16 * env_wait_max + 32'd2)
    else $error("dmn_job_bound_checker: job %0d/%0d open %0d cycles, longest wait %0d",
                job_ptr_q.index, job_ptr_q.wrap, job_age_q, env_wait_max);

  completion_once: assert property (@(posedge clk) disable iff (!rst_n)
    one_job && host_events.completion |-> job_open_q)
    else $error("dmn_job_bound_checker: completion event without an open job");

  halt_after_issue: assert property (@(posedge clk) disable iff (!rst_n)
    one_job && host_events.halt |-> job_open_q && cpl_issued_q)
    else $error("dmn_job_bound_checker: halt without a completion write of an open job");

  queued_head_bound: assert property (@(posedge clk) disable iff (!rst_n)
    one_job |-> queue_wait_q <= 32'd11 * env_wait_max + 32'd4)
    else $error("dmn_job_bound_checker: descriptor %0d/%0d queued %0d cycles, longest wait %0d",
                host_status.ring_head.index, host_status.ring_head.wrap, queue_wait_q,
                env_wait_max);

endmodule

bind dmn_core dmn_job_bound_checker u_job_bound_checker (
  .clk            (clk),
  .jobs_overlap   (ctrl_regs_ctx_status[CONTEXTS-1].busy && ctrl_regs_ctx_status[0].busy
                   && (CONTEXTS > 1)),
  .rst_n          (rst_n),
  .host_cfg       (regs_ctrl_cfg),
  .host_status    (ctrl_regs_status),
  .host_events    (ctrl_regs_events),
  .load_start     (sig_load_start || (source_fill_start != '0)),
  .sig_load_done  (sig_load_done != '0),
  .fill_done      (source_fill_done != '0),
  .engine_start   (engine_start != '0),
  .engine_done    (engine_done != '0),
  .results_start  (results_start != '0),
  .results_done   (results_done != '0),
  .job_flush      (ctx_flush != '0),
  .desc_req_valid (rd_req_valid[RD_DESC]),
  .desc_req_ready (rd_req_ready[RD_DESC]),
  .desc_data_valid(rd_data_valid[RD_DESC]),
  .cpl_req_valid  (wr_req_valid[WR_COMPLETION]),
  .cpl_req_ready  (wr_req_ready[WR_COMPLETION]),
  .cpl_data_valid (wr_data_valid[WR_COMPLETION]),
  .cpl_data_ready (wr_data_ready[WR_COMPLETION]),
  .cpl_wr_idle    (wr_idle[WR_COMPLETION]),
  .result_wr_idle (wr_idle[WR_RESULT]),
  .dma_idle       (dma_idle == '1)
);
