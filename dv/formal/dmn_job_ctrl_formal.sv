// Job controller and register file proof harness: completions, queue space, aborts, busy, halt, fetch and completion bounds
module dmn_job_ctrl_formal
  import dmn_pkg::*;
#(
  parameter int unsigned RING_MAX = 3,
  parameter int unsigned CQ_MAX = 3,
  parameter int unsigned WAIT_MAX = 4
) (
  input logic                  clk,

  // Host writes
  input logic                  host_write,
  input logic [APB_ADDR_W-1:0] host_addr,
  input logic [31:0]           host_data,

  // Units
  input logic                  sig_load_done,
  input logic                  fill_done,
  input logic                  fill_saturated,
  input logic                  fill_error,
  input logic                  engine_done,
  input engine_stats_t         engine_stats,
  input logic                  results_done,
  input logic [COUNT_W-1:0]    results_active_count,
  input logic [COUNT_W-1:0]    results_list_count,
  input logic                  results_overflow,
  input logic                  result_wr_idle,

  // DMA
  input logic                  desc_req_ready,
  input logic                  desc_data_valid,
  input logic [DATA_W-1:0]     desc_data,
  input logic                  desc_data_last,
  input logic                  cpl_req_ready,
  input logic                  cpl_data_ready,
  input logic                  cpl_response,
  input logic                  bus_error
);

  localparam int unsigned POS_W = 4;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // APB master: a write's setup phase, then its access phase
  logic                  apb_psel_q;
  logic                  apb_penable_q;
  logic [APB_ADDR_W-1:0] apb_paddr_q;
  logic [31:0]           apb_pwdata_q;
  logic [31:0]           apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_psel_q <= 1'b0;
      apb_penable_q <= 1'b0;
    end else if (apb_psel_q && apb_penable_q && apb_pready) begin
      apb_psel_q <= 1'b0;
      apb_penable_q <= 1'b0;
    end else if (apb_psel_q) begin
      apb_penable_q <= 1'b1;
    end else if (host_write) begin
      apb_psel_q <= 1'b1;
      apb_paddr_q <= host_addr;
      apb_pwdata_q <= host_data;
    end
  end

  // Register file and job controller
  host_cfg_t    host_cfg;
  logic         ring_reset;
  logic         cq_reset;
  logic         abort_valid;
  ring_ptr_t    abort_ptr;
  logic         halt_clear;
  logic         enable_clear;
  host_status_t host_status;
  host_events_t host_events;
  job_params_t  job_params;
  ctx_status_t  ctx_status;
  job_params_t  ctx_params;
  logic         irq;

  dmn_regs #(
      .CONTEXTS(1)
  ) u_regs (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_psel    (apb_psel_q),
    .apb_penable (apb_penable_q),
    .apb_pwrite  (1'b1),
    .apb_paddr   (apb_paddr_q),
    .apb_pwdata  (apb_pwdata_q),
    .apb_pstrb   (4'hf),
    .apb_pprot   (3'b000),
    .apb_prdata  (apb_prdata),
    .apb_pready  (apb_pready),
    .apb_pslverr (apb_pslverr),
    .build_sample(1'b0),
    .host_cfg    (host_cfg),
    .ring_reset  (ring_reset),
    .cq_reset    (cq_reset),
    .abort_valid (abort_valid),
    .abort_ptr   (abort_ptr),
    .halt_clear  (halt_clear),
    .enable_clear(enable_clear),
    .host_status (host_status),
    .host_events (host_events),
    .job_params  (job_params),
    .ctx_status  (ctx_status),
    .ctx_params  (ctx_params),
    .sig_set     ('0),
    .irq         (irq)
  );

  logic              load_start;
  logic              job_end;
  logic              engine_start;
  logic              results_start;
  logic              job_flush;
  logic              desc_req_valid;
  logic [ADDR_W-1:0] desc_req_addr;
  logic [BEATS_W-1:0] desc_req_beats;
  logic              desc_data_ready;
  logic              cpl_req_valid;
  logic [ADDR_W-1:0] cpl_req_addr;
  logic [BEATS_W-1:0] cpl_req_beats;
  logic              cpl_data_valid;
  logic [DATA_W-1:0] cpl_data;
  logic [STRB_W-1:0] cpl_strb;
  logic              cpl_wr_idle;
  logic              dma_error;
  logic              dma_idle;
  logic              dma_error_clear;

  logic              fill_start;
  logic              sig_load_ctx_unused;
  logic              frame_push_unused;
  logic              frame_drop_unused;
  logic              frame_ctx_unused;
  logic              desc_ctx_unused;
  logic              cpl_ctx_unused;

  dmn_job_ctrl #(
      .CONTEXTS(1)
  ) u_job_ctrl (
    .clk                 (clk),
    .rst_n               (rst_n),
    .host_cfg            (host_cfg),
    .ring_reset          (ring_reset),
    .cq_reset            (cq_reset),
    .abort_valid         (abort_valid),
    .abort_ptr           (abort_ptr),
    .halt_clear          (halt_clear),
    .enable_clear        (enable_clear),
    .host_status         (host_status),
    .host_events         (host_events),
    .ctx_status          (ctx_status),
    .ctx_params          (ctx_params),
    .job_params          (job_params),
    .sig_load_start      (load_start),
    .sig_load_ctx        (sig_load_ctx_unused),
    .sig_load_done       (sig_load_done),
    .fill_start          (fill_start),
    .fill_done           (fill_done),
    .fill_saturated      (fill_saturated),
    .fill_error          (fill_error),
    .job_end             (job_end),
    .frame_push          (frame_push_unused),
    .frame_push_drop     (frame_drop_unused),
    .frame_push_ctx      (frame_ctx_unused),
    .engine_start        (engine_start),
    .engine_done         (engine_done),
    .engine_stats        (engine_stats),
    .results_start       (results_start),
    .results_done        (results_done),
    .results_active_count(results_active_count),
    .results_list_count  (results_list_count),
    .results_overflow    (results_overflow),
    .ctx_flush           (job_flush),
    .desc_req_valid      (desc_req_valid),
    .desc_req_ctx        (desc_ctx_unused),
    .desc_req_ready      (desc_req_ready),
    .desc_req_addr       (desc_req_addr),
    .desc_req_beats      (desc_req_beats),
    .desc_data_valid     (desc_data_valid),
    .desc_data_ready     (desc_data_ready),
    .desc_data           (desc_data),
    .desc_data_last      (desc_data_last),
    .cpl_req_valid       (cpl_req_valid),
    .cpl_req_ctx         (cpl_ctx_unused),
    .cpl_req_ready       (cpl_req_ready),
    .cpl_req_addr        (cpl_req_addr),
    .cpl_req_beats       (cpl_req_beats),
    .cpl_data_valid      (cpl_data_valid),
    .cpl_data_ready      (cpl_data_ready),
    .cpl_data            (cpl_data),
    .cpl_strb            (cpl_strb),
    .cpl_wr_idle         (cpl_wr_idle),
    .ctx_wr_idle         (result_wr_idle),
    .dma_error           (dma_error),
    .dma_idle            (dma_idle),
    .dma_error_clear     (dma_error_clear)
  );

  // With one context the Σ_y fill starts with the signature load, as in a
  // controller without contexts
  always_comb begin
    if (rst_n) begin
      assert (fill_start == load_start);
    end
  end

  // DMA: the descriptor read's beats, one completion write and the error flag
  logic [2:0] read_beats_q;
  logic       cpl_req_taken_q;
  logic       cpl_data_taken_q;
  logic       dma_error_q;
  logic       cpl_fire;
  logic       cpl_beat;
  logic       cpl_answer;

  assign cpl_fire = cpl_req_valid && cpl_req_ready;
  assign cpl_beat = cpl_data_valid && cpl_data_ready;
  assign cpl_answer = cpl_response && cpl_data_taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_beats_q <= '0;
      cpl_req_taken_q <= 1'b0;
      cpl_data_taken_q <= 1'b0;
      dma_error_q <= 1'b0;
    end else begin
      if (desc_req_valid && desc_req_ready) begin
        read_beats_q <= 3'(DESC_BEATS);
      end else if (desc_data_valid) begin
        read_beats_q <= read_beats_q - 1'b1;
      end
      // A flush drops a completion request whose data never came
      if (cpl_fire) begin
        cpl_req_taken_q <= 1'b1;
      end else if (cpl_answer || (job_flush && !cpl_data_taken_q)) begin
        cpl_req_taken_q <= 1'b0;
      end
      if (cpl_beat) begin
        cpl_data_taken_q <= 1'b1;
      end else if (cpl_answer) begin
        cpl_data_taken_q <= 1'b0;
      end
      if (bus_error) begin
        dma_error_q <= 1'b1;
      end else if (dma_error_clear) begin
        dma_error_q <= 1'b0;
      end
    end
  end

  assign cpl_wr_idle = !cpl_req_taken_q;
  assign dma_error = dma_error_q;
  assign dma_idle = (read_beats_q == '0) && cpl_wr_idle && result_wr_idle;

  // Ring positions, the wrap bit counting as one more lap
  function automatic logic [POS_W-1:0] ring_pos(ring_ptr_t ptr, logic [RING_IDX_W-1:0] size);
    return POS_W'(ptr.index) + (ptr.wrap ? POS_W'(size) : '0);
  endfunction

  function automatic logic [POS_W-1:0] ring_used(ring_ptr_t tail, ring_ptr_t head,
                                                 logic [RING_IDX_W-1:0] size);
    logic [POS_W:0] used;
    used = (POS_W + 1)'(ring_pos(tail, size)) + (POS_W + 1)'(2 * size)
         - (POS_W + 1)'(ring_pos(head, size));
    if (used >= (POS_W + 1)'(2 * size)) begin
      used = used - (POS_W + 1)'(2 * size);
    end
    return POS_W'(used);
  endfunction

  function automatic ring_ptr_t ring_step(ring_ptr_t ptr, logic [RING_IDX_W-1:0] size);
    ring_ptr_t next;
    next = ptr;
    if (ptr.index == size - 1'b1) begin
      next.index = '0;
      next.wrap  = !ptr.wrap;
    end else begin
      next.index = ptr.index + 1'b1;
    end
    return next;
  endfunction

  // Host software: small rings, the ring tail inside the ring, and the queue
  // head moved only over written entries
  logic      write_access;
  ring_ptr_t write_ptr;

  assign write_access = apb_psel_q && apb_penable_q;
  assign write_ptr = ring_ptr_t'(apb_pwdata_q[RING_IDX_W:0]);

  always_comb begin
    if (host_write) begin
      assume (host_addr inside {REG_CTRL, REG_ABORT, REG_ERROR, REG_RING_BASE, REG_RING_SIZE,
                                REG_RING_TAIL, REG_CQ_BASE, REG_CQ_SIZE, REG_CQ_HEAD});
    end
    if (write_access) begin
      if (apb_paddr_q == REG_RING_SIZE) begin
        assume (apb_pwdata_q <= 32'(RING_MAX));
      end
      if (apb_paddr_q == REG_CQ_SIZE) begin
        assume (apb_pwdata_q <= 32'(CQ_MAX));
      end
      if (apb_paddr_q == REG_RING_TAIL) begin
        assume (write_ptr.index < host_cfg.ring_size);
        assume (ring_used(write_ptr, host_status.ring_head, host_cfg.ring_size)
                <= POS_W'(host_cfg.ring_size));
      end
      if (apb_paddr_q == REG_CQ_HEAD) begin
        assume (write_ptr.index < host_cfg.cq_size);
        assume (ring_used(host_status.cq_tail, write_ptr, host_cfg.cq_size)
                <= ring_used(host_status.cq_tail, host_cfg.cq_head, host_cfg.cq_size));
      end
    end
    if (desc_data_valid) begin
      assume (read_beats_q != '0);
    end
    // Ordinary jobs only: the AP word at 0x2c, in the third beat, is zero.
    // The AP table read and the bank rules are checked with two contexts.
    if (desc_data_valid && (u_job_ctrl.u_fetch.fetch_beat_q == 2'(DESC_BEATS - 2))) begin
      assume (desc_data[127:96] == '0);
    end
    if (cpl_response) begin
      assume (cpl_data_taken_q);
    end
  end

  // Scoreboard of the fetched descriptor
  logic      owed_q;
  ring_ptr_t owed_ptr_q;
  ring_ptr_t fetch_next_q;
  logic      named_q;
  logic      failed_q;
  logic      answered_q;
  logic      request_new;
  logic      cpl_issue_new;
  logic      cpl_issued_q;
  ring_ptr_t cq_tail_q;
  completion_t entry;

  logic      job_open;
  ring_ptr_t job_ptr;

  assign request_new = desc_req_valid && !owed_q;
  assign job_open = owed_q || request_new;
  assign job_ptr = owed_q ? owed_ptr_q : host_status.ring_head;
  assign cpl_issue_new = cpl_req_valid && !cpl_issued_q;
  assign entry = completion_t'(cpl_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
      owed_ptr_q <= '0;
      fetch_next_q <= '0;
      named_q <= 1'b0;
      failed_q <= 1'b0;
      answered_q <= 1'b0;
      cpl_issued_q <= 1'b0;
      cq_tail_q <= '0;
    end else begin
      if (ring_reset) begin
        fetch_next_q <= '0;
      end else if (request_new) begin
        fetch_next_q <= ring_step(host_status.ring_head, host_cfg.ring_size);
      end

      if (request_new) begin
        owed_q <= 1'b1;
        owed_ptr_q <= host_status.ring_head;
        named_q <= 1'b0;
        failed_q <= 1'b0;
        answered_q <= 1'b0;
      end else if (host_events.completion || host_events.halt) begin
        owed_q <= 1'b0;
      end

      if (job_open && abort_valid && (abort_ptr == job_ptr)) begin
        named_q <= 1'b1;
      end
      if (job_open && (dma_error || fill_error)) begin
        failed_q <= 1'b1;
      end
      if (cpl_answer) begin
        answered_q <= 1'b1;
      end

      if (cpl_req_valid) begin
        cpl_issued_q <= 1'b1;
      end else if (host_events.completion || host_events.halt) begin
        cpl_issued_q <= 1'b0;
      end

      if (cq_reset) begin
        cq_tail_q <= '0;
      end else if (host_events.completion) begin
        cq_tail_q <= ring_step(cq_tail_q, host_cfg.cq_size);
      end
    end
  end

  // Progress: an idle controller with work and the engine enabled starts
  // the fetch at once
  logic work_waiting_q;
  logic work_waited_q;

  always_ff @(posedge clk) begin
    work_waiting_q <= rst_n && host_cfg.enable && !host_status.busy && !host_status.halted
                   && (host_cfg.ring_size != '0) && (host_status.ring_head != host_cfg.ring_tail);
    work_waited_q <= rst_n && work_waiting_q;
  end

  logic busy_q;

  always_ff @(posedge clk) begin
    busy_q <= rst_n && host_status.busy;
  end

  // Loads seen since the job's load start. A unit reports the end of a
  // load only after the load start that began it, and not after a flush.
  logic sig_loading_q;
  logic fill_loading_q;
  logic sig_seen_q;
  logic fill_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n || job_flush) begin
      sig_loading_q <= 1'b0;
      fill_loading_q <= 1'b0;
      sig_seen_q <= 1'b0;
      fill_seen_q <= 1'b0;
    end else if (load_start) begin
      sig_loading_q <= 1'b1;
      fill_loading_q <= 1'b1;
      sig_seen_q <= 1'b0;
      fill_seen_q <= 1'b0;
    end else begin
      if (sig_load_done) begin
        sig_loading_q <= 1'b0;
        sig_seen_q <= 1'b1;
      end
      if (fill_done) begin
        fill_loading_q <= 1'b0;
        fill_seen_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (sig_load_done) begin
      assume (sig_loading_q && !load_start);
    end
    if (fill_done) begin
      assume (fill_loading_q && !load_start);
    end
  end


`ifdef JOB_CTRL_BOUND
  // Fair environment. Each wait below is a run of cycles in which the DMA,
  // a unit or the host owes the controller an answer and has not given it.
  // No run reaches WAIT_MAX cycles, so every answer comes by the WAIT_MAX-th
  // cycle of its wait. The host frees queue space by moving CQ_HEAD, and it
  // enables the engine only once CQ_SIZE is legal, because a queue of size
  // zero holds the engine in the queue wait for good.
  localparam int unsigned WAITS = 11;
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
  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 1);

  logic engine_running_q;
  logic results_running_q;

  always_ff @(posedge clk) begin
    if (!rst_n || job_flush) begin
      engine_running_q <= 1'b0;
      results_running_q <= 1'b0;
    end else begin
      if (engine_done) begin
        engine_running_q <= 1'b0;
      end else if (engine_start) begin
        engine_running_q <= 1'b1;
      end
      if (results_done) begin
        results_running_q <= 1'b0;
      end else if (results_start) begin
        results_running_q <= 1'b1;
      end
    end
  end

  logic [WAITS-1:0]             wait_owed;
  logic [WAITS-1:0]             wait_answer;
  logic [WAITS-1:0][WAIT_W-1:0] wait_run_q;

  always_comb begin
    wait_owed = '0;
    wait_answer = '0;
    wait_owed[WAIT_DESC_REQ] = desc_req_valid;
    wait_answer[WAIT_DESC_REQ] = desc_req_ready;
    wait_owed[WAIT_DESC_BEAT] = read_beats_q != '0;
    wait_answer[WAIT_DESC_BEAT] = desc_data_valid;
    wait_owed[WAIT_SIG] = sig_loading_q;
    wait_answer[WAIT_SIG] = sig_load_done;
    wait_owed[WAIT_FILL] = fill_loading_q;
    wait_answer[WAIT_FILL] = fill_done;
    wait_owed[WAIT_ENGINE] = engine_start || engine_running_q;
    wait_answer[WAIT_ENGINE] = engine_done;
    wait_owed[WAIT_RESULTS] = results_start || results_running_q;
    wait_answer[WAIT_RESULTS] = results_done;
    wait_owed[WAIT_WRITER] = 1'b1;
    wait_answer[WAIT_WRITER] = result_wr_idle;
    wait_owed[WAIT_CQ] = host_status.phase == PHASE_CQ_WAIT;
    wait_owed[WAIT_CPL_REQ] = cpl_req_valid;
    wait_answer[WAIT_CPL_REQ] = cpl_req_ready;
    wait_owed[WAIT_CPL_DATA] = cpl_data_valid;
    wait_answer[WAIT_CPL_DATA] = cpl_data_ready;
    wait_owed[WAIT_CPL_RESP] = cpl_data_taken_q;
    wait_answer[WAIT_CPL_RESP] = cpl_response;
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < WAITS; index++) begin
      if (!rst_n || !wait_owed[index] || wait_answer[index]) begin
        wait_run_q[index] <= '0;
      end else begin
        wait_run_q[index] <= wait_run_q[index] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned index = 0; index < WAITS; index++) begin
        if (wait_owed[index] && !wait_answer[index]) begin
          assume (wait_run_q[index] < WAIT_W'(WAIT_MAX - 1));
        end
      end
      if (write_access && (apb_paddr_q == REG_CQ_SIZE)) begin
        assume (apb_pwdata_q != '0);
      end
      if (write_access && (apb_paddr_q == REG_CTRL) && apb_pwdata_q[0]) begin
        assume (host_cfg.cq_size != '0);
      end
    end
  end

  // Age of the fetched descriptor, and the wait of the descriptor queued at
  // the ring head behind it. The longest path has the job aborted in the
  // last cycle of its queue wait, and its completion write then failing, so
  // it ends in a halt after 16 waits and two cycles. The descriptor behind
  // it waits for the rest of that job after its fetch, and two cycles more.
  localparam int unsigned JOB_BOUND = 16 * WAIT_MAX + 2;
  localparam int unsigned QUEUE_BOUND = 11 * WAIT_MAX + 4;
  localparam int unsigned AGE_W = $clog2(JOB_BOUND + 2);

  logic [AGE_W-1:0] job_age_q;
  logic [AGE_W-1:0] queue_wait_q;
  logic             head_queued;

  assign head_queued = host_cfg.enable && !host_status.halted && (host_cfg.ring_size != '0)
                    && (host_status.ring_head != host_cfg.ring_tail) && !desc_req_valid
                    && !(owed_q && (owed_ptr_q == host_status.ring_head));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_age_q <= '0;
    end else if (request_new) begin
      job_age_q <= AGE_W'(1);
    end else if (job_age_q != '1) begin
      job_age_q <= job_age_q + 1'b1;
    end
    if (!rst_n || !head_queued) begin
      queue_wait_q <= '0;
    end else if (queue_wait_q != '1) begin
      queue_wait_q <= queue_wait_q + 1'b1;
    end
  end
`endif

  // Invariants that make the order and queue proofs inductive
`ifdef JOB_CTRL_INVARIANTS
  typedef enum logic [4:0] {
    CTRL_IDLE,
    CTRL_START,
    CTRL_FETCH_REQ,
    CTRL_FETCH_DATA,
    CTRL_CHECK,
    CTRL_DECIDE,
    CTRL_SET_WAIT,
    CTRL_LOAD,
    CTRL_SWEEP,
    CTRL_RESULTS,
    CTRL_DRAIN,
    CTRL_FLUSH,
    CTRL_CPL_READY,
    CTRL_CPL_REQ,
    CTRL_CPL_DATA,
    CTRL_CPL_WAIT,
    CTRL_CPL_SETTLE,
    CTRL_HALT_FLUSH,
    CTRL_HALTED
  } ctrl_state_e;

  ctrl_state_e state;
  logic        in_job;
  logic        cpl_open;
  logic        ring_reset_owed;
  logic        cq_reset_owed;

  assign state = ctrl_state_e'(u_job_ctrl.g_context[0].u_seq.seq_state_q);
  assign in_job = (state != CTRL_IDLE) && (state != CTRL_START) && (state != CTRL_FETCH_REQ)
               && (state != CTRL_HALTED);
  assign cpl_open = (state == CTRL_CPL_REQ) || (state == CTRL_CPL_DATA)
                 || (state == CTRL_CPL_WAIT) || (state == CTRL_CPL_SETTLE);
  assign ring_reset_owed = u_regs.regs_ring_reset_q;
  assign cq_reset_owed = u_regs.regs_cq_reset_q;

  always_comb begin
    if (rst_n) begin
      assert (u_job_ctrl.g_context[0].u_seq.seq_state_q <= 5'(CTRL_HALTED));
      assert (desc_req_valid == (state == CTRL_FETCH_REQ));

      // Ordinary jobs only, as the descriptor beats are assumed
      assert (!u_job_ctrl.u_fetch.table_mode_q && (ctx_params.num_aps == '0));
      if (state == CTRL_FETCH_REQ) begin
        assert (u_job_ctrl.u_fetch.fetch_beat_q == '0);
      end
      if ((state == CTRL_CHECK) || (state == CTRL_DECIDE)
          || ((state == CTRL_FETCH_DATA) && (u_job_ctrl.u_fetch.fetch_beat_q > 2'(DESC_BEATS - 2))))
      begin
        assert (u_job_ctrl.u_fetch.desc.ap_word == '0);
      end
      assert (cpl_req_valid == (state == CTRL_CPL_REQ));
      assert (cpl_data_valid == (state == CTRL_CPL_DATA));

      // The fetched descriptor
      if (in_job) begin
        assert (owed_q);
      end
      if (state == CTRL_START) begin
        assert (!owed_q);
      end
      if (state == CTRL_IDLE) begin
        assert (owed_q == host_events.completion);
      end
      if (state == CTRL_HALTED) begin
        assert (owed_q == host_events.halt);
      end
      if (owed_q) begin
        assert (owed_ptr_q == u_job_ctrl.g_context[0].u_seq.seq_job_ptr_q);
      end
      if ((state == CTRL_START) || (state == CTRL_FETCH_REQ)) begin
        assert (host_status.ring_head == u_job_ctrl.g_context[0].u_seq.seq_job_ptr_q);
      end
      if (((state == CTRL_FETCH_REQ) || (state == CTRL_FETCH_DATA)) && owed_q) begin
        assert (host_status.ring_head == owed_ptr_q);
        assert (fetch_next_q == ring_step(owed_ptr_q, host_cfg.ring_size));
      end else begin
        assert (host_status.ring_head == fetch_next_q);
      end
      if ((state != CTRL_IDLE) && (state != CTRL_HALTED)) begin
        assert (!ring_reset_owed && !cq_reset_owed);
        assert (host_cfg.ring_size != '0);
      end
      if (!ring_reset_owed && (host_cfg.ring_size != '0)) begin
        assert (host_status.ring_head.index < host_cfg.ring_size);
      end

      // The completion write
      assert (host_events.completion == (u_job_ctrl.u_cpl.cpl_events_q.completion));
      if ((state == CTRL_CPL_DATA) || (state == CTRL_CPL_WAIT) || (state == CTRL_CPL_SETTLE)) begin
        assert (cpl_issued_q);
      end
      if (!cpl_open && (state != CTRL_HALT_FLUSH)
          && !((state == CTRL_HALTED) && host_events.halt)
          && !((state == CTRL_IDLE) && host_events.completion)) begin
        assert (!cpl_issued_q);
      end
      if ((in_job || ((state == CTRL_FETCH_REQ) && owed_q)) && (state != CTRL_CPL_WAIT)
          && (state != CTRL_CPL_SETTLE) && (state != CTRL_HALT_FLUSH)) begin
        assert (!answered_q);
      end
      if (state == CTRL_CPL_REQ) begin
        assert (!cpl_req_taken_q && !cpl_data_taken_q);
      end
      if (state == CTRL_CPL_DATA) begin
        assert (cpl_req_taken_q && !cpl_data_taken_q);
      end
      if (state == CTRL_CPL_WAIT) begin
        assert (cpl_data_taken_q || answered_q);
        assert (cpl_req_taken_q != answered_q);
      end
      if (state == CTRL_CPL_SETTLE) begin
        assert (answered_q && !cpl_req_taken_q);
      end
      if ((state == CTRL_IDLE) && host_events.completion) begin
        assert (answered_q && cpl_issued_q);
      end
      if (!cpl_open && (state != CTRL_HALT_FLUSH)) begin
        assert (!cpl_req_taken_q && !cpl_data_taken_q);
      end
      if (!cpl_data_taken_q) begin
        assert (!cpl_req_taken_q || (state == CTRL_CPL_DATA) || (state == CTRL_HALT_FLUSH));
      end
      if (cpl_data_taken_q) begin
        assert (cpl_req_taken_q);
      end
      if (cpl_open) begin
        assert (u_job_ctrl.u_cpl.cpl_entry_q.desc_index == owed_ptr_q.index);
        assert (u_job_ctrl.u_cpl.cpl_entry_q.desc_wrap == 8'(owed_ptr_q.wrap));
        assert (owed_q);
      end
      if (!owed_q && (state != CTRL_FETCH_REQ)) begin
        assert (!answered_q || host_events.completion || (state == CTRL_IDLE)
                || (state == CTRL_HALTED) || (state == CTRL_START));
      end

      // The register file's copy of the request taken in the setup phase
      assert (apb_psel_q || !apb_penable_q);
      if (write_access) begin
        assert (u_regs.apb_request_q.write);
        assert (u_regs.apb_request_q.word_addr == {apb_paddr_q[APB_ADDR_W-1:2], 2'b00});
        assert (u_regs.apb_request_q.wdata == apb_pwdata_q);
        assert (u_regs.apb_request_q.strb == 4'hf);
      end

      // The completion queue
      assert (host_cfg.ring_size <= RING_IDX_W'(RING_MAX));
      assert (host_cfg.cq_size <= RING_IDX_W'(CQ_MAX));
      if (host_events.completion) begin
        assert (host_status.cq_tail == ring_step(cq_tail_q, host_cfg.cq_size));
      end else begin
        assert (host_status.cq_tail == cq_tail_q);
      end
      if (!cq_reset_owed && (host_cfg.cq_size != '0)) begin
        assert (host_status.cq_tail.index < host_cfg.cq_size);
        assert (ring_used(host_status.cq_tail, host_cfg.cq_head, host_cfg.cq_size)
                <= POS_W'(host_cfg.cq_size));
        assert (cq_tail_q.index < host_cfg.cq_size);
        assert (host_cfg.cq_head.index < host_cfg.cq_size);
        assert (ring_used(cq_tail_q, host_cfg.cq_head, host_cfg.cq_size)
                <= POS_W'(host_cfg.cq_size));
      end
      if (cpl_open) begin
        assert (host_cfg.cq_size != '0);
        assert (ring_used(cq_tail_q, host_cfg.cq_head, host_cfg.cq_size)
                < POS_W'(host_cfg.cq_size));
        assert (host_status.cq_tail == cq_tail_q);
        assert (u_job_ctrl.u_cpl.cpl_addr_q
                == host_cfg.cq_base + (ADDR_W'(cq_tail_q.index) << 4));
      end
      if (state != CTRL_IDLE) begin
        assert (!u_job_ctrl.u_cpl.cpl_events_q.completion || (state == CTRL_START));
      end
    end
  end
`endif

  // Invariants that make the bound proof inductive. The cycles left until
  // the descriptor ends, at the latest, fall by at least one in every cycle,
  // and the age plus what is left never passes the bound.
`ifdef JOB_CTRL_BOUND
`ifdef JOB_CTRL_INVARIANTS
  localparam int unsigned N = WAIT_MAX;

  function automatic int unsigned larger(int unsigned first, int unsigned second);
    return (first > second) ? first : second;
  endfunction

  int unsigned beats_left;
  int unsigned cpl_left;
  int unsigned writer_left;
  int unsigned drain_left;
  int unsigned sig_left;
  int unsigned fill_left;
  int unsigned cq_left;
  int unsigned left;
  logic        cq_room;
  logic        job_failed;

  assign cq_room = u_job_ctrl.cq_has_room;
  assign job_failed = u_job_ctrl.g_context[0].u_seq.job_failed;

  always_comb begin
    beats_left = (read_beats_q != '0) ? int'(read_beats_q) * N - wait_run_q[WAIT_DESC_BEAT] : 0;
    if (!cpl_req_taken_q) begin
      cpl_left = 0;
    end else if (cpl_data_taken_q) begin
      cpl_left = N - wait_run_q[WAIT_CPL_RESP];
    end else begin
      cpl_left = 1;
    end
    writer_left = result_wr_idle ? 0 : N - 1 - wait_run_q[WAIT_WRITER];
    if (larger(beats_left, cpl_left) != 0) begin
      drain_left = larger(beats_left, cpl_left) + N - 1;
    end else begin
      drain_left = writer_left;
    end
    if (u_job_ctrl.g_context[0].u_seq.seq_sig_seen_q) begin
      sig_left = 0;
    end else begin
      sig_left = load_start ? N + 1 : N - wait_run_q[WAIT_SIG];
    end
    if (u_job_ctrl.g_context[0].u_seq.seq_fill_seen_q) begin
      fill_left = 0;
    end else begin
      fill_left = load_start ? N + 1 : N - wait_run_q[WAIT_FILL];
    end
    cq_left = cq_room ? 0 : N - 1 - wait_run_q[WAIT_CQ];

    unique case (state)
      CTRL_CPL_SETTLE: left = 1;
      CTRL_CPL_WAIT: left = cpl_req_taken_q ? 2 * N - wait_run_q[WAIT_CPL_RESP] : 2;
      CTRL_HALT_FLUSH: left = drain_left + 1;
      CTRL_CPL_DATA: left = 3 * N - wait_run_q[WAIT_CPL_DATA];
      CTRL_CPL_REQ: left = 4 * N - wait_run_q[WAIT_CPL_REQ];
      CTRL_CPL_READY: begin
        if (job_failed) begin
          left = cq_room ? 4 * N + 1 : 5 * N - wait_run_q[WAIT_CQ];
        end else begin
          left = cq_room ? 5 * N + 2 : 7 * N - 1 - wait_run_q[WAIT_CQ];
        end
      end
      CTRL_FLUSH: left = drain_left + 1 + (cq_room ? 4 * N + 1 : 5 * N);
      CTRL_DRAIN: left = result_wr_idle ? 7 * N : 8 * N - 1 - wait_run_q[WAIT_WRITER];
      CTRL_RESULTS: left = 9 * N - 1 - wait_run_q[WAIT_RESULTS];
      CTRL_SWEEP: left = 10 * N - 1 - wait_run_q[WAIT_ENGINE];
      CTRL_LOAD: left = larger(sig_left, fill_left) + 10 * N - 1;
      CTRL_DECIDE: left = 11 * N + 1;
      CTRL_CHECK: left = 11 * N + 2;
      CTRL_FETCH_DATA: left = beats_left + 11 * N + 2;
      CTRL_FETCH_REQ: left = 16 * N + 2 - wait_run_q[WAIT_DESC_REQ];
      default: left = 0;
    endcase
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned index = 0; index < WAITS; index++) begin
        assert (wait_run_q[index] <= WAIT_W'(N - 1));
      end

      // The harness's account of the units and the DMA against the phase
      if (read_beats_q != '0) begin
        assert ((state == CTRL_FETCH_DATA) || (state == CTRL_FLUSH));
      end
      if (state == CTRL_FETCH_REQ) begin
        assert (u_job_ctrl.u_fetch.fetch_beat_q == '0);
      end
      if (state == CTRL_FLUSH) begin
        assert (job_failed);
      end
      if (state == CTRL_FETCH_DATA) begin
        assert (int'(read_beats_q) + int'(u_job_ctrl.u_fetch.fetch_beat_q) == DESC_BEATS);
      end
      if (load_start) begin
        assert (state == CTRL_LOAD);
        assert (!u_job_ctrl.g_context[0].u_seq.seq_sig_seen_q && !u_job_ctrl.g_context[0].u_seq.seq_fill_seen_q);
      end
      if ((state == CTRL_LOAD) && !load_start) begin
        assert (u_job_ctrl.g_context[0].u_seq.seq_sig_seen_q || sig_loading_q);
        assert (u_job_ctrl.g_context[0].u_seq.seq_fill_seen_q || fill_loading_q);
      end
      if (state == CTRL_SWEEP) begin
        assert (engine_start || engine_running_q);
      end
      if (state == CTRL_RESULTS) begin
        assert (results_start || results_running_q);
      end
      if ((state == CTRL_HALT_FLUSH) && !job_flush) begin
        assert (!cpl_req_taken_q || cpl_data_taken_q);
      end
      if (state == CTRL_HALT_FLUSH) begin
        assert (owed_q && cpl_issued_q);
      end
      if (host_events.halt) begin
        assert ((state == CTRL_HALTED) && cpl_issued_q);
      end

      // The ranking
      if (owed_q && (state == CTRL_FETCH_REQ)) begin
        assert (job_age_q == AGE_W'(wait_run_q[WAIT_DESC_REQ]));
      end
      if (owed_q) begin
        assert (int'(job_age_q) + left <= JOB_BOUND);
      end

      // The queue wait against what is left of the job ahead
      if ((state == CTRL_FETCH_REQ) || (state == CTRL_FETCH_DATA)) begin
        if (owed_q) begin
          assert (queue_wait_q == '0);
        end
      end else if (owed_q) begin
        assert (int'(queue_wait_q) + left <= 11 * N + 2);
      end
      if (!owed_q && ((state == CTRL_IDLE) || (state == CTRL_HALTED))) begin
        assert (queue_wait_q == '0);
      end
      if (state == CTRL_START) begin
        assert (int'(queue_wait_q) <= 11 * N + 3);
      end
    end
  end
`endif
`endif

`ifdef JOB_CTRL_HALT
  // A write that clears a set ERROR.HALT
  logic halt_cleared_q;

  always_ff @(posedge clk) begin
    halt_cleared_q <= rst_n && write_access && apb_pready && (apb_paddr_q == REG_ERROR)
                   && apb_pwdata_q[0] && u_regs.regs_error_q[0];
  end
`endif

  // Each task proves one group, so that each proof sees only its own cone
  always_comb begin
    if (rst_n) begin
`ifdef JOB_CTRL_ORDER
      // One completion a fetched descriptor, fetched in ring order, naming it
      if (request_new) begin
        assert (host_status.ring_head == fetch_next_q);
      end
      if (cpl_issue_new) begin
        assert (owed_q);
        assert (entry.desc_index == owed_ptr_q.index);
        assert (entry.desc_wrap == 8'(owed_ptr_q.wrap));
      end
      if (host_events.completion) begin
        assert (cpl_issued_q && answered_q);
      end
`endif

`ifdef JOB_CTRL_QUEUE
      // The queue has room for every entry written. The completion event
      // trails the tail's step by a cycle.
      if (host_events.completion) begin
        assert (host_status.cq_tail == ring_step(cq_tail_q, host_cfg.cq_size));
      end else begin
        assert (host_status.cq_tail == cq_tail_q);
      end
      if (cpl_issue_new) begin
        assert (ring_used(cq_tail_q, host_cfg.cq_head, host_cfg.cq_size)
                < POS_W'(host_cfg.cq_size));
        assert (cpl_req_addr == host_cfg.cq_base + (ADDR_W'(cq_tail_q.index) << 4));
      end
`endif

`ifdef JOB_CTRL_ABORT
      // An abort acts only on the job it names
      if (cpl_issue_new && (entry.status == STATUS_ABORTED)) begin
        assert (named_q);
      end
      if (job_flush && !host_status.halted) begin
        assert (named_q || failed_q);
      end
`endif

`ifdef JOB_CTRL_BUSY
      // BUSY falls only after the completion write is answered, or at a halt
      if (busy_q && !host_status.busy) begin
        assert (answered_q || host_status.halted);
      end

      // An idle controller with work and the engine enabled is busy in the
      // next cycle and requests the descriptor in the one after
      if (work_waiting_q) begin
        assert (host_status.busy);
      end
      if (work_waited_q) begin
        assert (desc_req_valid);
      end

      // The engine starts only once both loads of its job are done
      if (engine_start) begin
        assert (sig_seen_q && fill_seen_q);
      end
`endif
`ifdef JOB_CTRL_HALT
      // ERROR.HALT is set only while the context is halted, and the halt
      // ends only in the cycle after a write that cleared the set bit
      if (u_regs.regs_error_q[0]) begin
        assert ((u_job_ctrl.halted == '1) && host_status.halted);
      end
      if (u_job_ctrl.halt_release) begin
        assert (halt_cleared_q && !u_regs.regs_error_q[0]);
      end
`endif
`ifdef JOB_CTRL_BOUND
      // Every fetched descriptor ends within JOB_BOUND cycles of its request
      // in one completion, or in the halt that its failed completion write
      // causes. A descriptor queued at the head is requested within
      // QUEUE_BOUND cycles.
      if (owed_q) begin
        assert (job_age_q <= AGE_W'(JOB_BOUND));
      end
      if (host_events.completion) begin
        assert (owed_q);
      end
      if (host_events.halt) begin
        assert (owed_q && cpl_issued_q);
      end
      assert (queue_wait_q <= AGE_W'(QUEUE_BOUND));
`endif
    end
  end

`ifdef JOB_CTRL_COVER
  // A job that completes with OK is reachable in this environment
  logic ok_issued_q;

  always_ff @(posedge clk) begin
    if (!rst_n || request_new) begin
      ok_issued_q <= 1'b0;
    end else if (cpl_issue_new && (entry.status == STATUS_OK)) begin
      ok_issued_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (host_events.completion && ok_issued_q);
    end
  end
`endif

endmodule
