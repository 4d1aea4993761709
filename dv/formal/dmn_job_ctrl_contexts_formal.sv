// Job controller with two contexts, bounded: one fetch at a time, none while
// a job waits for its set, one completion or halt per job, flushes only of
// the job an abort names or that failed, a shared set while both sweep
module dmn_job_ctrl_contexts_formal
  import dmn_pkg::*;
(
  input logic                          clk,
  input logic                          rst_n,
  input host_cfg_t                     host_cfg,
  input logic                          ring_reset,
  input logic                          cq_reset,
  input logic                          abort_valid,
  input ring_ptr_t                     abort_ptr,
  input logic                          halt_clear,
  input logic [1:0]                    sig_load_done,
  input logic [1:0]                    fill_done,
  input logic [1:0]                    fill_saturated,
  input logic [1:0]                    fill_error,
  input logic [1:0]                    engine_done,
  input engine_stats_t [1:0]           engine_stats,
  input logic [1:0]                    results_done,
  input logic [1:0][COUNT_W-1:0]       results_active_count,
  input logic [1:0][COUNT_W-1:0]       results_list_count,
  input logic [1:0]                    results_overflow,
  input logic                          desc_req_ready,
  input logic                          desc_data_valid,
  input logic [DATA_W-1:0]             desc_data,
  input logic                          desc_data_last,
  input logic                          cpl_req_ready,
  input logic                          cpl_data_ready,
  input logic                          cpl_wr_idle,
  input logic [1:0]                    ctx_wr_idle,
  input logic [1:0]                    dma_error,
  input logic [1:0]                    dma_idle
);

  localparam int unsigned CONTEXTS = 2;

  logic                          enable_clear;
  host_status_t                  host_status;
  host_events_t                  host_events;
  ctx_status_t [CONTEXTS-1:0]    ctx_status;
  job_params_t [CONTEXTS-1:0]    ctx_params;
  job_params_t                   job_params;
  logic                          sig_load_start;
  ctx_t                          sig_load_ctx;
  logic [CONTEXTS-1:0]           fill_start;
  logic [CONTEXTS-1:0]           job_end;
  logic                          frame_push;
  logic                          frame_push_drop;
  ctx_t                          frame_push_ctx;
  logic [CONTEXTS-1:0]           engine_start;
  logic [CONTEXTS-1:0]           results_start;
  logic [CONTEXTS-1:0]           ctx_flush;
  logic                          desc_req_valid;
  ctx_t                          desc_req_ctx;
  logic [ADDR_W-1:0]             desc_req_addr;
  logic [BEATS_W-1:0]            desc_req_beats;
  logic                          desc_data_ready;
  logic                          cpl_req_valid;
  ctx_t                          cpl_req_ctx;
  logic [ADDR_W-1:0]             cpl_req_addr;
  logic [BEATS_W-1:0]            cpl_req_beats;
  logic                          cpl_data_valid;
  logic [DATA_W-1:0]             cpl_data;
  logic [STRB_W-1:0]             cpl_strb;
  logic [CONTEXTS-1:0]           dma_error_clear;

  dmn_job_ctrl #(
      .CONTEXTS(CONTEXTS)
  ) u_job_ctrl (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_cfg             (host_cfg),
    .ring_reset           (ring_reset),
    .cq_reset             (cq_reset),
    .abort_valid          (abort_valid),
    .abort_ptr            (abort_ptr),
    .halt_clear           (halt_clear),
    .enable_clear         (enable_clear),
    .host_status          (host_status),
    .host_events          (host_events),
    .ctx_status           (ctx_status),
    .ctx_params           (ctx_params),
    .job_params           (job_params),
    .sig_load_start       (sig_load_start),
    .sig_load_ctx         (sig_load_ctx),
    .sig_load_done        (sig_load_done),
    .fill_start           (fill_start),
    .fill_done            (fill_done),
    .fill_saturated       (fill_saturated),
    .fill_error           (fill_error),
    .job_end              (job_end),
    .frame_push           (frame_push),
    .frame_push_drop      (frame_push_drop),
    .frame_push_ctx       (frame_push_ctx),
    .engine_start         (engine_start),
    .engine_done          (engine_done),
    .engine_stats         (engine_stats),
    .results_start        (results_start),
    .results_done         (results_done),
    .results_active_count (results_active_count),
    .results_list_count   (results_list_count),
    .results_overflow     (results_overflow),
    .ctx_flush            (ctx_flush),
    .desc_req_valid       (desc_req_valid),
    .desc_req_ctx         (desc_req_ctx),
    .desc_req_ready       (desc_req_ready),
    .desc_req_addr        (desc_req_addr),
    .desc_req_beats       (desc_req_beats),
    .desc_data_valid      (desc_data_valid),
    .desc_data_ready      (desc_data_ready),
    .desc_data            (desc_data),
    .desc_data_last       (desc_data_last),
    .cpl_req_valid        (cpl_req_valid),
    .cpl_req_ctx          (cpl_req_ctx),
    .cpl_req_ready        (cpl_req_ready),
    .cpl_req_addr         (cpl_req_addr),
    .cpl_req_beats        (cpl_req_beats),
    .cpl_data_valid       (cpl_data_valid),
    .cpl_data_ready       (cpl_data_ready),
    .cpl_data             (cpl_data),
    .cpl_strb             (cpl_strb),
    .cpl_wr_idle          (cpl_wr_idle),
    .ctx_wr_idle          (ctx_wr_idle),
    .dma_error            (dma_error),
    .dma_idle             (dma_idle),
    .dma_error_clear      (dma_error_clear)
  );

  dmn_formal_start u_start (
    .clk   (clk),
    .rst_n (rst_n)
  );

  // Bookkeeping per context
  logic [CONTEXTS-1:0] started_q;
  logic [CONTEXTS-1:0] answered_q;
  logic [CONTEXTS-1:0] cause_q;
  logic [CONTEXTS-1:0] ready_q;

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_context
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started_q[index]  <= 1'b0;
        answered_q[index] <= 1'b0;
        cause_q[index]    <= 1'b0;
      end else begin
        if (u_job_ctrl.fetch_grant[index]) begin
          started_q[index]  <= 1'b1;
          answered_q[index] <= 1'b0;
        end else if (u_job_ctrl.cpl_issue[index] || u_job_ctrl.halted[index]) begin
          answered_q[index] <= 1'b1;
        end
        cause_q[index] <= (abort_valid && (abort_ptr == u_job_ctrl.job_ptr[index]))
                       || dma_error[index] || fill_error[index]
                       || (u_job_ctrl.halt_start != '0);
      end
    end

    always_comb begin
      if (rst_n) begin
        // The previous job of a context was answered before its next fetch
        fetch_after_answer : assert (!u_job_ctrl.fetch_grant[index] || !started_q[index]
                                     || answered_q[index]);
        one_completion : assert (!u_job_ctrl.cpl_issue[index]
                                 || (started_q[index] && !answered_q[index]));
        flush_has_cause : assert (!ctx_flush[index] || cause_q[index]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= u_job_ctrl.cpl_ready;
    end
  end

  function automatic logic same_set(job_params_t first, job_params_t second);
    return (first.sig_tag == second.sig_tag) && (first.sig_base == second.sig_base)
        && (first.num_users == second.num_users) && (first.sig_len == second.sig_len);
  endfunction

  always_comb begin
    if (rst_n) begin
      one_fetch_owner : assert ((u_job_ctrl.owns_fetch & (u_job_ctrl.owns_fetch - 1'b1)) == '0);
      request_from_owner : assert (!desc_req_valid || u_job_ctrl.owns_fetch[desc_req_ctx]);
      no_fetch_in_set_wait : assert ((u_job_ctrl.fetch_grant == '0)
                                     || (u_job_ctrl.set_waiting == '0));
      one_fill : assert (u_job_ctrl.fill_active != '1);
      if ((ctx_status[0].phase inside {PHASE_LOAD, PHASE_SWEEP})
          && (ctx_status[1].phase inside {PHASE_LOAD, PHASE_SWEEP})) begin
        shared_set : assert (same_set(ctx_params[0], ctx_params[1]));
      end
      if ((u_job_ctrl.cpl_ready == '1) && (ready_q == '0) && (u_job_ctrl.cpl_grant != '0)) begin
        tie_to_older : assert (u_job_ctrl.cpl_grant[u_job_ctrl.older_ctx]);
      end
    end
  end

  // Both contexts hold a job, and a job waits for the other's set
  always_comb begin
    if (rst_n) begin
      cover_two_jobs : cover (u_job_ctrl.holds_job == '1);
      cover_set_wait : cover (u_job_ctrl.set_waiting != '0);
    end
  end

endmodule
