// Job controller's bounded completion and queue wait, counted on the free clock of the core
module dmn_job_bound_checker
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input logic                       clk,
  input logic                       rst_n,
  input host_cfg_t                  host_cfg,
  input host_status_t               host_status,
  input host_events_t               host_events,
  input ctx_status_t [CONTEXTS-1:0] ctx_status,
  input logic                       sig_load_start,
  input ctx_t                       sig_load_ctx,
  input logic [CONTEXTS-1:0]        sig_load_done,
  input logic [CONTEXTS-1:0]        fill_start,
  input logic [CONTEXTS-1:0]        fill_done,
  input logic [CONTEXTS-1:0]        engine_start,
  input logic [CONTEXTS-1:0]        engine_done,
  input logic [CONTEXTS-1:0]        results_start,
  input logic [CONTEXTS-1:0]        results_done,
  input logic [CONTEXTS-1:0]        job_flush,
  input logic                       desc_req_valid,
  input ctx_t                       desc_req_ctx,
  input logic                       desc_req_ready,
  input logic                       desc_data_valid,
  input logic                       cpl_req_valid,
  input ctx_t                       cpl_req_ctx,
  input logic                       cpl_req_ready,
  input logic                       cpl_data_valid,
  input logic                       cpl_data_ready,
  input logic                       cpl_wr_idle,
  input logic                       result_wr_idle,
  input logic [CONTEXTS-1:0]        ctx_wr_idle,
  input logic [CONTEXTS-1:0]        dma_idle,
  // a job waits for the other context: its set, its fill's turn or the completion writer
  input logic [CONTEXTS-1:0]        set_waiting,
  input logic [CONTEXTS-1:0]        fill_waiting,
  input logic [CONTEXTS-1:0]        cpl_waiting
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
  //
  // With two contexts each job is followed on its own, against its own
  // context's units, transfers and waits. The engine and the result writer
  // serve both contexts, so their share of the other job falls inside the
  // job's own engine, result and write waits. The cycles in which the job
  // waits for the other context as such (its set wait, the other context's
  // Σ_y fill, the other context's completion write) are left out of its age
  // and of the queue wait, because they last as long as the other job and
  // not as one wait of the environment.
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

  logic [CONTEXTS-1:0]       other_wait;
  logic [CONTEXTS-1:0]       job_open;
  ring_ptr_t [CONTEXTS-1:0]  job_ptr;
  logic [CONTEXTS-1:0]       cpl_issued;
  logic [CONTEXTS-1:0][31:0] wait_max;
  logic [CONTEXTS-1:0][31:0] wait_now;
  logic [CONTEXTS-1:0]       completes;
  logic [31:0]               wait_now_all;

  always_comb begin
    wait_now_all = 32'd2;
    for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (wait_now[ctx] > wait_now_all) begin
        wait_now_all = wait_now[ctx];
      end
    end
  end

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    logic [2:0]                 env_beats_q;
    logic                       env_sig_loading_q;
    logic                       env_fill_loading_q;
    logic                       env_engine_running_q;
    logic                       env_results_running_q;
    logic                       env_cpl_taken_q;
    logic                       env_flushing_q;
    logic [ENV_WAITS-1:0]       env_owed;
    logic [ENV_WAITS-1:0]       env_answer;
    logic [ENV_WAITS-1:0][31:0] env_run_q;
    logic [31:0]                env_wait_now;
    logic [31:0]                env_wait_max_q;
    logic [31:0]                env_wait_max;
    logic                       job_open_q;
    ring_ptr_t                  job_ptr_q;
    logic                       cpl_issued_q;
    logic                       fetch_new;
    logic [31:0]                job_age_q;
    logic [31:0]                job_life_q;
    logic [31:0]                both_wait_max_q;
    logic [31:0]                both_wait_max;
    logic                       own_desc;
    logic                       own_cpl;

    assign other_wait[ctx] = (CONTEXTS > 1)
                           && (set_waiting[ctx] || fill_waiting[ctx] || cpl_waiting[ctx]);
    assign own_desc = desc_req_ctx == ctx_t'(ctx);
    assign own_cpl  = cpl_req_ctx == ctx_t'(ctx);

    // The DMA owes the descriptor's beats until the context has no transfer
    // left, since a flushed read may drop them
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
        if (desc_req_valid && desc_req_ready && own_desc) begin
          env_beats_q <= 3'(DESC_BEATS);
        end else if (dma_idle[ctx]) begin
          env_beats_q <= '0;
        end else if (desc_data_valid && (env_beats_q != '0)) begin
          env_beats_q <= env_beats_q - 1'b1;
        end

        if (job_flush[ctx] || sig_load_done[ctx]) begin
          env_sig_loading_q <= 1'b0;
        end else if (sig_load_start && (sig_load_ctx == ctx_t'(ctx))) begin
          env_sig_loading_q <= 1'b1;
        end
        if (job_flush[ctx] || fill_done[ctx]) begin
          env_fill_loading_q <= 1'b0;
        end else if (fill_start[ctx]) begin
          env_fill_loading_q <= 1'b1;
        end
        if (job_flush[ctx] || engine_done[ctx]) begin
          env_engine_running_q <= 1'b0;
        end else if (engine_start[ctx]) begin
          env_engine_running_q <= 1'b1;
        end
        if (job_flush[ctx] || results_done[ctx]) begin
          env_results_running_q <= 1'b0;
        end else if (results_start[ctx]) begin
          env_results_running_q <= 1'b1;
        end

        if (cpl_data_valid && cpl_data_ready && own_cpl) begin
          env_cpl_taken_q <= 1'b1;
        end else if (cpl_wr_idle) begin
          env_cpl_taken_q <= 1'b0;
        end

        if (dma_idle[ctx]) begin
          env_flushing_q <= 1'b0;
        end else if (job_flush[ctx]) begin
          env_flushing_q <= 1'b1;
        end
      end
    end

    always_comb begin
      env_owed = '0;
      env_answer = '0;
      env_owed[WAIT_DESC_REQ] = desc_req_valid && own_desc;
      env_answer[WAIT_DESC_REQ] = desc_req_ready;
      env_owed[WAIT_DESC_BEAT] = env_beats_q != '0;
      env_answer[WAIT_DESC_BEAT] = desc_data_valid;
      env_owed[WAIT_SIG] = env_sig_loading_q;
      env_answer[WAIT_SIG] = sig_load_done[ctx];
      env_owed[WAIT_FILL] = env_fill_loading_q;
      env_answer[WAIT_FILL] = fill_done[ctx];
      env_owed[WAIT_ENGINE] = engine_start[ctx] || env_engine_running_q;
      env_answer[WAIT_ENGINE] = engine_done[ctx];
      env_owed[WAIT_RESULTS] = results_start[ctx] || env_results_running_q;
      env_answer[WAIT_RESULTS] = results_done[ctx];
      env_owed[WAIT_WRITER] = 1'b1;
      env_answer[WAIT_WRITER] = result_wr_idle || ctx_wr_idle[ctx];
      env_owed[WAIT_CQ] = ctx_status[ctx].phase == PHASE_CQ_WAIT;
      env_owed[WAIT_CPL_REQ] = cpl_req_valid && own_cpl;
      env_answer[WAIT_CPL_REQ] = cpl_req_ready;
      env_owed[WAIT_CPL_DATA] = cpl_data_valid && own_cpl;
      env_answer[WAIT_CPL_DATA] = cpl_data_ready;
      env_owed[WAIT_CPL_RESP] = env_cpl_taken_q;
      env_answer[WAIT_CPL_RESP] = cpl_wr_idle;
      env_owed[WAIT_DRAIN] = job_flush[ctx] || env_flushing_q;
      env_answer[WAIT_DRAIN] = dma_idle[ctx];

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

    assign fetch_new = desc_req_valid && own_desc && !job_open_q;
    assign completes[ctx] = host_events.completion && own_cpl;

    always @(posedge clk) begin
      if (!rst_n) begin
        env_run_q <= '0;
        env_wait_max_q <= 32'd2;
        job_open_q <= 1'b0;
        job_ptr_q <= '0;
        cpl_issued_q <= 1'b0;
        job_age_q <= '0;
        job_life_q <= '0;
        both_wait_max_q <= 32'd2;
      end else begin
        for (int unsigned index = 0; index < ENV_WAITS; index++) begin
          if (!env_owed[index] || env_answer[index]) begin
            env_run_q[index] <= '0;
          end else if (env_run_q[index] != '1) begin
            env_run_q[index] <= env_run_q[index] + 1'b1;
          end
        end

        if (cpl_req_valid && own_cpl) begin
          cpl_issued_q <= 1'b1;
        end else if (completes[ctx] || host_events.halt) begin
          cpl_issued_q <= 1'b0;
        end

        if (fetch_new) begin
          job_open_q <= 1'b1;
          job_ptr_q <= host_status.ring_head;
          job_age_q <= 32'd1;
          job_life_q <= 32'd1;
          env_wait_max_q <= env_wait_now;
          both_wait_max_q <= wait_now_all;
        end else begin
          if (completes[ctx] || host_events.halt) begin
            job_open_q <= 1'b0;
          end
          if (job_open_q && !other_wait[ctx] && (job_age_q != '1)) begin
            job_age_q <= job_age_q + 1'b1;
          end
          if (job_open_q && (job_life_q != '1)) begin
            job_life_q <= job_life_q + 1'b1;
          end
          env_wait_max_q <= env_wait_max;
          both_wait_max_q <= both_wait_max;
        end
      end
    end

    assign job_open[ctx]   = job_open_q;
    assign job_ptr[ctx]    = job_ptr_q;
    assign cpl_issued[ctx] = cpl_issued_q;
    assign wait_max[ctx]   = env_wait_max;
    assign wait_now[ctx]   = env_wait_now;
    assign both_wait_max   = (wait_now_all > both_wait_max_q) ? wait_now_all : both_wait_max_q;

    job_ends_in_bound: assert property (@(posedge clk) disable iff (!rst_n)
      job_open_q |-> job_age_q <= 32'd16 * env_wait_max + 32'd2)
      else $error("dmn_job_bound_checker: job %0d/%0d of context %0d open %0d cycles, longest wait %0d",
                  job_ptr_q.index, job_ptr_q.wrap, ctx, job_age_q, env_wait_max);

    // Every cycle of the job counts here, its waits for the other context
    // among them, against the longest wait of either context since its fetch
    job_ends_with_other: assert property (@(posedge clk) disable iff (!rst_n)
      job_open_q |-> job_life_q <= 32'd49 * both_wait_max + 32'd34)
      else $error("dmn_job_bound_checker: job %0d/%0d of context %0d open %0d cycles in all, longest wait of both contexts %0d",
                  job_ptr_q.index, job_ptr_q.wrap, ctx, job_life_q, both_wait_max);

    completion_once: assert property (@(posedge clk) disable iff (!rst_n)
      completes[ctx] |-> job_open_q)
      else $error("dmn_job_bound_checker: completion event of context %0d without an open job",
                  ctx);
  end : g_ctx

  halt_after_issue: assert property (@(posedge clk) disable iff (!rst_n)
    host_events.halt |-> (job_open & cpl_issued) != '0)
    else $error("dmn_job_bound_checker: halt without a completion write of an open job");

  // The descriptor at the ring head waits for a free context. It is not
  // queued while a context fetches it, and its wait stops while a job waits
  // for the other context.
  logic        head_queued;
  logic        head_fetched;
  logic [31:0] queue_wait_q;
  logic [31:0] queue_wait_max;

  always_comb begin
    head_fetched = 1'b0;
    queue_wait_max = 32'd2;
    for (int unsigned ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (job_open[ctx] && (job_ptr[ctx] == host_status.ring_head)) begin
        head_fetched = 1'b1;
      end
      if (wait_max[ctx] > queue_wait_max) begin
        queue_wait_max = wait_max[ctx];
      end
    end
  end

  assign head_queued = host_cfg.enable && !host_status.halted && (host_cfg.ring_size != '0)
                    && (host_status.ring_head != host_cfg.ring_tail) && !desc_req_valid
                    && !head_fetched;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_wait_q <= '0;
    end else if (!head_queued) begin
      queue_wait_q <= '0;
    end else if ((other_wait == '0) && (queue_wait_q != '1)) begin
      queue_wait_q <= queue_wait_q + 1'b1;
    end
  end

  queued_head_bound: assert property (@(posedge clk) disable iff (!rst_n)
    queue_wait_q <= 32'd11 * queue_wait_max + 32'd4)
    else $error("dmn_job_bound_checker: descriptor %0d/%0d queued %0d cycles, longest wait %0d",
                host_status.ring_head.index, host_status.ring_head.wrap, queue_wait_q,
                queue_wait_max);

endmodule

bind dmn_core dmn_job_bound_checker #(
  .CONTEXTS(CONTEXTS)
) u_job_bound_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .host_cfg       (regs_ctrl_cfg),
  .host_status    (ctrl_regs_status),
  .host_events    (ctrl_regs_events),
  .ctx_status     (ctrl_regs_ctx_status),
  .sig_load_start (sig_load_start),
  .sig_load_ctx   (sig_load_ctx),
  .sig_load_done  (sig_load_done),
  .fill_start     (source_fill_start),
  .fill_done      (source_fill_done),
  .engine_start   (engine_start),
  .engine_done    (engine_done),
  .results_start  (results_start),
  .results_done   (results_done),
  .job_flush      (ctx_flush),
  .desc_req_valid (rd_req_valid[RD_DESC]),
  .desc_req_ctx   (desc_req_ctx),
  .desc_req_ready (rd_req_ready[RD_DESC]),
  .desc_data_valid(rd_data_valid[RD_DESC]),
  .cpl_req_valid  (wr_req_valid[WR_COMPLETION]),
  .cpl_req_ctx    (cpl_req_ctx),
  .cpl_req_ready  (wr_req_ready[WR_COMPLETION]),
  .cpl_data_valid (wr_data_valid[WR_COMPLETION]),
  .cpl_data_ready (wr_data_ready[WR_COMPLETION]),
  .cpl_wr_idle    (wr_idle[WR_COMPLETION]),
  .result_wr_idle (wr_idle[WR_RESULT]),
  .ctx_wr_idle    (ctx_wr_idle),
  .dma_idle       (dma_idle),
  .set_waiting    (u_job_ctrl.set_waiting),
  .fill_waiting   (u_job_ctrl.fill_request & ~u_job_ctrl.fill_grant),
  .cpl_waiting    (u_job_ctrl.cpl_ready & ~u_job_ctrl.cpl_grant
                   & {CONTEXTS{u_job_ctrl.cq_has_room}})
);
