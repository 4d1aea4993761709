// Job controller: descriptor ring, job sequencing and completion queue
//
// While enabled, we fetch the descriptor at the ring's head, check its fields
// and either run the job (load, sweeps, result writes) or complete it with a
// parameter error. A completion entry is written once every write of the job
// has its response and the completion queue has room. An abort naming the job,
// a bus error or a stream error flushes every unit, and the failed completion
// follows once the DMA has drained. An error on the completion write itself
// halts the engine.
module dmn_job_ctrl
  import dmn_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  host_cfg_t           host_cfg,
  input  logic                ring_reset,
  input  logic                cq_reset,
  input  logic                abort_valid,
  input  ring_ptr_t           abort_ptr,
  input  logic                halt_clear,
  output logic                enable_clear,
  output host_status_t        host_status,
  output host_events_t        host_events,
  output job_params_t         job_params,
  output logic                load_start,
  input  logic                sig_load_done,
  input  logic                fill_done,
  input  logic                fill_saturated,
  input  logic                fill_error,
  output logic                job_end,
  output logic                engine_start,
  input  logic                engine_done,
  input  engine_stats_t       engine_stats,
  output logic                results_start,
  input  logic                results_done,
  input  logic [COUNT_W-1:0]  results_active_count,
  input  logic [COUNT_W-1:0]  results_list_count,
  input  logic                results_overflow,
  output logic                job_flush,
  output logic                desc_req_valid,
  input  logic                desc_req_ready,
  output logic [ADDR_W-1:0]   desc_req_addr,
  output logic [BEATS_W-1:0]  desc_req_beats,
  input  logic                desc_data_valid,
  output logic                desc_data_ready,
  input  logic [DATA_W-1:0]   desc_data,
  input  logic                desc_data_last,
  output logic                cpl_req_valid,
  input  logic                cpl_req_ready,
  output logic [ADDR_W-1:0]   cpl_req_addr,
  output logic [BEATS_W-1:0]  cpl_req_beats,
  output logic                cpl_data_valid,
  input  logic                cpl_data_ready,
  output logic [DATA_W-1:0]   cpl_data,
  output logic [STRB_W-1:0]   cpl_strb,
  input  logic                cpl_wr_idle,
  input  logic                result_wr_idle,
  input  logic                dma_error,
  input  logic                dma_idle,
  output logic                dma_error_clear
);

  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);
  localparam int unsigned DESC_W = DESC_BYTES * 8;

  typedef enum logic [4:0] {
    CTRL_IDLE,
    CTRL_START,
    CTRL_FETCH_REQ,
    CTRL_FETCH_DATA,
    CTRL_CHECK,
    CTRL_DECIDE,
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

  ctrl_state_e ctrl_state_q;

  // Ring pointer arithmetic
  function automatic ring_ptr_t ring_next(input ring_ptr_t ptr, input logic [RING_IDX_W-1:0] size);
    ring_ptr_t next;
    if (ptr.index == size - 1'b1) begin
      next.index = '0;
      next.wrap  = !ptr.wrap;
    end else begin
      next.index = ptr.index + 1'b1;
      next.wrap  = ptr.wrap;
    end
    return next;
  endfunction

  ring_ptr_t ctrl_ring_head_q;
  ring_ptr_t ctrl_cq_tail_q;
  ring_ptr_t ctrl_job_ptr_q;
  logic      ring_has_work;
  logic      cq_has_room;

  // A zero size is outside the legal range. We treat such a ring as empty
  // and such a queue as full rather than let the pointers run past it.
  assign ring_has_work = (host_cfg.ring_size != '0) && (ctrl_ring_head_q != host_cfg.ring_tail);
  assign cq_has_room = (host_cfg.cq_size != '0)
                    && !((ctrl_cq_tail_q.index == host_cfg.cq_head.index)
                      && (ctrl_cq_tail_q.wrap != host_cfg.cq_head.wrap));

  // Phase groups
  logic in_fetch;
  logic job_running;
  logic job_failed;
  logic abort_hit;
  logic abort_take;
  logic error_take;
  logic fail_take;
  status_e ctrl_status_q;

  assign in_fetch = (ctrl_state_q == CTRL_FETCH_REQ) || (ctrl_state_q == CTRL_FETCH_DATA);
  assign job_failed = (ctrl_status_q != STATUS_OK);

  always_comb begin
    unique case (ctrl_state_q)
      CTRL_FETCH_REQ, CTRL_FETCH_DATA, CTRL_CHECK, CTRL_DECIDE, CTRL_LOAD, CTRL_SWEEP,
      CTRL_RESULTS, CTRL_DRAIN, CTRL_CPL_READY:
      job_running = 1'b1;
      default: job_running = 1'b0;
    endcase
  end

  // A job runs from its descriptor request, one cycle after the DMA's error
  // flag was cleared, until its completion request. The first cause of
  // failure sets the status, and later aborts or errors leave it alone. A bus
  // error and a stream error in the same cycle give BUS_ERROR.
  assign abort_hit  = abort_valid && (abort_ptr == ctrl_job_ptr_q);
  assign abort_take = job_running && !job_failed && abort_hit;
  assign error_take = job_running && !job_failed && (dma_error || fill_error);
  assign fail_take  = abort_take || error_take;

  // Descriptor capture
  logic [DESC_W-1:0] ctrl_desc_q;
  logic [BEAT_W-1:0] ctrl_beat_q;
  logic              ctrl_desc_complete_q;
  logic              desc_beat_take;
  logic              desc_last_beat;
  desc_t             desc;

  assign desc = desc_t'(ctrl_desc_q);
  assign desc_beat_take = (ctrl_state_q == CTRL_FETCH_DATA) && desc_data_valid && !fail_take;
  assign desc_last_beat = desc_beat_take && (ctrl_beat_q == BEAT_W'(DESC_BEATS - 1));

  always_ff @(posedge clk) begin
    if (desc_beat_take) begin
      ctrl_desc_q[DATA_W*ctrl_beat_q+:DATA_W] <= desc_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_beat_q <= '0;
    end else if (ctrl_state_q == CTRL_START) begin
      ctrl_beat_q <= '0;
    end else if (desc_beat_take) begin
      ctrl_beat_q <= ctrl_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_desc_complete_q <= 1'b0;
    end else if (ctrl_state_q == CTRL_START) begin
      ctrl_desc_complete_q <= 1'b0;
    end else if (desc_last_beat) begin
      ctrl_desc_complete_q <= 1'b1;
    end
  end

  // Field checks
  logic              check_users;
  logic              check_length;
  logic              check_antennas;
  logic              check_pitch;
  logic              check_align;
  logic              check_other;
  logic              desc_legal;
  logic              ctrl_desc_legal_q;
  logic [ADDR_W-1:0] pitch_min;
  logic [LOGK_W-1:0] desc_log2_users;

  assign pitch_min = ADDR_W'(desc.sig_len) << 2;

  always_comb begin
    check_users = (desc.num_users >= 16'(K_MIN)) && (desc.num_users <= 16'(K_MAX))
               && ((desc.num_users & (desc.num_users - 1'b1)) == '0);
    check_length = (desc.sig_len >= 8'(L_MIN)) && (desc.sig_len <= 8'(L_MAX));
    check_antennas = (desc.num_antennas >= 16'(M_MIN)) && (desc.num_antennas <= 16'(M_MAX));
    check_pitch = (desc.sy_pitch[3:0] == '0) && (desc.sy_pitch >= pitch_min);
    check_align = (desc.sig_base[4:0] == '0) && (desc.sy_base[3:0] == '0)
               && (desc.list_base[3:0] == '0) && (desc.conv_base[3:0] == '0);
    check_other = (desc.sweep_limit != '0) && (desc.inv_sigma2 != '0)
               && (desc.sample_shift <= 8'd7) && (desc.list_capacity <= desc.num_users)
               && (desc.exit_threshold[63:GAMMA_W] == '0)
               && (desc.decision_threshold[63:GAMMA_W] == '0);
    desc_legal = check_users && check_length && check_antennas && check_pitch && check_align
              && check_other;
  end

  always_comb begin
    desc_log2_users = '0;
    for (int unsigned bit_index = 0; bit_index <= USER_W; bit_index++) begin
      if (desc.num_users[bit_index]) begin
        desc_log2_users = LOGK_W'(bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_desc_legal_q <= 1'b0;
    end else if (ctrl_state_q == CTRL_CHECK) begin
      ctrl_desc_legal_q <= desc_legal;
    end
  end

  // Shadow parameters
  job_params_t ctrl_params_q;
  logic        params_take;

  assign params_take = (ctrl_state_q == CTRL_DECIDE) && ctrl_desc_legal_q && !fail_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_params_q <= '0;
    end else if (params_take) begin
      ctrl_params_q.job_tag            <= desc.job_tag;
      ctrl_params_q.desc_ptr           <= ctrl_job_ptr_q;
      ctrl_params_q.num_users          <= desc.num_users[K_W-1:0];
      ctrl_params_q.log2_users         <= desc_log2_users;
      ctrl_params_q.sig_len            <= desc.sig_len[L_W-1:0];
      ctrl_params_q.sweep_limit        <= desc.sweep_limit;
      ctrl_params_q.num_antennas       <= desc.num_antennas[M_W-1:0];
      ctrl_params_q.inv_m              <= desc.inv_m;
      ctrl_params_q.inv_sigma2         <= desc.inv_sigma2;
      ctrl_params_q.sample_shift       <= desc.sample_shift[3:0];
      ctrl_params_q.sig_tag            <= desc.sig_tag;
      ctrl_params_q.sig_base           <= desc.sig_base;
      ctrl_params_q.sy_base            <= desc.sy_base;
      ctrl_params_q.sy_pitch           <= desc.sy_pitch;
      ctrl_params_q.list_base          <= desc.list_base;
      ctrl_params_q.list_capacity      <= desc.list_capacity[USER_W:0];
      ctrl_params_q.conv_base          <= desc.conv_base;
      ctrl_params_q.exit_threshold     <= desc.exit_threshold[GAMMA_W-1:0];
      ctrl_params_q.decision_threshold <= desc.decision_threshold[GAMMA_W-1:0];
    end
  end

  assign job_params = ctrl_params_q;

  // Load completion
  logic ctrl_sig_seen_q;
  logic ctrl_fill_seen_q;
  logic sig_seen;
  logic fill_seen;

  assign sig_seen  = ctrl_sig_seen_q || sig_load_done;
  assign fill_seen = ctrl_fill_seen_q || fill_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_sig_seen_q  <= 1'b0;
      ctrl_fill_seen_q <= 1'b0;
    end else if (params_take) begin
      ctrl_sig_seen_q  <= 1'b0;
      ctrl_fill_seen_q <= 1'b0;
    end else if (ctrl_state_q == CTRL_LOAD) begin
      ctrl_sig_seen_q  <= sig_seen;
      ctrl_fill_seen_q <= fill_seen;
    end
  end

  // Completion entry
  completion_t cpl_entry;
  completion_t ctrl_cpl_q;
  logic        cpl_issue;

  always_comb begin
    cpl_entry            = '0;
    cpl_entry.job_tag    = ctrl_desc_complete_q ? desc.job_tag : '0;
    cpl_entry.desc_index = ctrl_job_ptr_q.index;
    cpl_entry.desc_wrap  = 8'(ctrl_job_ptr_q.wrap);
    cpl_entry.status     = ctrl_status_q;
    if (!job_failed) begin
      cpl_entry.flags[FLAG_REJECTED]      = engine_stats.rejected;
      cpl_entry.flags[FLAG_SATURATED]     = engine_stats.saturated || fill_saturated;
      cpl_entry.flags[FLAG_LIST_OVERFLOW] = results_overflow;
      cpl_entry.flags[FLAG_EARLY_EXIT]    = engine_stats.early_exit;
      cpl_entry.sweeps                    = engine_stats.sweeps;
      cpl_entry.active_count              = results_active_count;
      cpl_entry.list_count                = results_list_count;
    end
  end

  assign cpl_issue = (ctrl_state_q == CTRL_CPL_READY) && cq_has_room && !fail_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_cpl_q <= '0;
    end else if (cpl_issue) begin
      ctrl_cpl_q <= cpl_entry;
    end
  end

  // Main sequence
  ctrl_state_e  ctrl_state_next;
  status_e      ctrl_status_next;
  logic         cpl_wait_fail;
  logic         halt_enter;
  logic         job_done;

  assign cpl_wait_fail = dma_error && !((ctrl_state_q == CTRL_CPL_WAIT) && cpl_wr_idle);

  always_comb begin
    ctrl_state_next  = ctrl_state_q;
    ctrl_status_next = ctrl_status_q;
    halt_enter       = 1'b0;
    job_done         = 1'b0;

    if (fail_take) begin
      ctrl_state_next = CTRL_FLUSH;
      if (abort_take) begin
        ctrl_status_next = STATUS_ABORTED;
      end else if (dma_error) begin
        ctrl_status_next = STATUS_BUS_ERROR;
      end else begin
        ctrl_status_next = STATUS_STREAM_ERROR;
      end
    end else begin
      unique case (ctrl_state_q)
        CTRL_IDLE: begin
          if (host_cfg.enable && ring_has_work) begin
            ctrl_state_next  = CTRL_START;
            ctrl_status_next = STATUS_OK;
          end
        end
        CTRL_START: ctrl_state_next = CTRL_FETCH_REQ;
        CTRL_FETCH_REQ: begin
          if (desc_req_ready) begin
            ctrl_state_next = CTRL_FETCH_DATA;
          end
        end
        CTRL_FETCH_DATA: begin
          if (desc_last_beat) begin
            ctrl_state_next = CTRL_CHECK;
          end
        end
        CTRL_CHECK: ctrl_state_next = CTRL_DECIDE;
        CTRL_DECIDE: begin
          if (ctrl_desc_legal_q) begin
            ctrl_state_next = CTRL_LOAD;
          end else begin
            ctrl_state_next  = CTRL_CPL_READY;
            ctrl_status_next = STATUS_PARAM_ERROR;
          end
        end
        CTRL_LOAD: begin
          if (sig_seen && fill_seen) begin
            ctrl_state_next = CTRL_SWEEP;
          end
        end
        CTRL_SWEEP: begin
          if (engine_done) begin
            ctrl_state_next = CTRL_RESULTS;
          end
        end
        CTRL_RESULTS: begin
          if (results_done) begin
            ctrl_state_next = CTRL_DRAIN;
          end
        end
        CTRL_DRAIN: begin
          if (result_wr_idle) begin
            ctrl_state_next = CTRL_CPL_READY;
          end
        end
        CTRL_FLUSH: begin
          if (dma_idle) begin
            ctrl_state_next = CTRL_CPL_READY;
          end
        end
        CTRL_CPL_READY: begin
          if (cq_has_room) begin
            ctrl_state_next = CTRL_CPL_REQ;
          end
        end
        CTRL_CPL_REQ: begin
          if (cpl_wait_fail) begin
            ctrl_state_next = CTRL_HALT_FLUSH;
          end else if (cpl_req_ready) begin
            ctrl_state_next = CTRL_CPL_DATA;
          end
        end
        CTRL_CPL_DATA: begin
          if (cpl_wait_fail) begin
            ctrl_state_next = CTRL_HALT_FLUSH;
          end else if (cpl_data_ready) begin
            ctrl_state_next = CTRL_CPL_WAIT;
          end
        end
        CTRL_CPL_WAIT: begin
          if (cpl_wr_idle) begin
            ctrl_state_next = CTRL_CPL_SETTLE;
          end else if (cpl_wait_fail) begin
            ctrl_state_next = CTRL_HALT_FLUSH;
          end
        end
        // The error flag may follow the client's idle by a cycle, so we look
        // at it once more before declaring the entry written
        CTRL_CPL_SETTLE: begin
          if (dma_error) begin
            ctrl_state_next = CTRL_HALTED;
            halt_enter      = 1'b1;
          end else begin
            ctrl_state_next = CTRL_IDLE;
            job_done        = 1'b1;
          end
        end
        CTRL_HALT_FLUSH: begin
          if (dma_idle) begin
            ctrl_state_next = CTRL_HALTED;
            halt_enter      = 1'b1;
          end
        end
        CTRL_HALTED: begin
          if (halt_clear) begin
            ctrl_state_next = CTRL_IDLE;
          end
        end
        default: ctrl_state_next = CTRL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_state_q  <= CTRL_IDLE;
      ctrl_status_q <= STATUS_OK;
    end else begin
      ctrl_state_q  <= ctrl_state_next;
      ctrl_status_q <= ctrl_status_next;
    end
  end

  // Job pointer and ring head
  logic job_start;
  logic head_advance;

  assign job_start = (ctrl_state_q == CTRL_IDLE) && (ctrl_state_next == CTRL_START);
  // A fetch that ends early still consumes its descriptor
  assign head_advance = desc_last_beat || (fail_take && in_fetch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_job_ptr_q <= '0;
    end else if (job_start) begin
      ctrl_job_ptr_q <= ctrl_ring_head_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_ring_head_q <= '0;
    end else if (ring_reset) begin
      ctrl_ring_head_q <= '0;
    end else if (head_advance) begin
      ctrl_ring_head_q <= ring_next(ctrl_ring_head_q, host_cfg.ring_size);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_cq_tail_q <= '0;
    end else if (cq_reset) begin
      ctrl_cq_tail_q <= '0;
    end else if (job_done) begin
      ctrl_cq_tail_q <= ring_next(ctrl_cq_tail_q, host_cfg.cq_size);
    end
  end

  // Unit pulses
  logic ctrl_load_start_q;
  logic ctrl_engine_start_q;
  logic ctrl_results_start_q;
  logic ctrl_job_flush_q;
  logic ctrl_job_end_q;
  logic ctrl_error_clear_q;
  logic ctrl_enable_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_load_start_q    <= 1'b0;
      ctrl_engine_start_q  <= 1'b0;
      ctrl_results_start_q <= 1'b0;
      ctrl_job_flush_q     <= 1'b0;
      ctrl_job_end_q       <= 1'b0;
      ctrl_error_clear_q   <= 1'b0;
      ctrl_enable_clear_q  <= 1'b0;
    end else begin
      ctrl_load_start_q    <= params_take;
      ctrl_engine_start_q  <= (ctrl_state_q == CTRL_LOAD) && (ctrl_state_next == CTRL_SWEEP);
      ctrl_results_start_q <= (ctrl_state_q == CTRL_SWEEP) && (ctrl_state_next == CTRL_RESULTS);
      ctrl_job_flush_q     <= (ctrl_state_next == CTRL_FLUSH || ctrl_state_next == CTRL_HALT_FLUSH)
                           && (ctrl_state_q != ctrl_state_next);
      ctrl_job_end_q       <= cpl_issue;
      // The DMA holds back new bursts while its error flag is set, so we
      // clear it before a failed job's completion write as well
      ctrl_error_clear_q   <= job_start
                           || ((ctrl_state_q == CTRL_FLUSH) && (ctrl_state_next == CTRL_CPL_READY));
      ctrl_enable_clear_q  <= halt_enter;
    end
  end

  assign load_start      = ctrl_load_start_q;
  assign engine_start    = ctrl_engine_start_q;
  assign results_start   = ctrl_results_start_q;
  assign job_flush       = ctrl_job_flush_q;
  assign job_end         = ctrl_job_end_q;
  assign dma_error_clear = ctrl_error_clear_q;
  assign enable_clear    = ctrl_enable_clear_q;

  // Descriptor read client
  logic              ctrl_desc_req_valid_q;
  logic [ADDR_W-1:0] ctrl_desc_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_desc_req_valid_q <= 1'b0;
    end else begin
      ctrl_desc_req_valid_q <= (ctrl_state_next == CTRL_FETCH_REQ);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_desc_addr_q <= '0;
    end else if (job_start) begin
      ctrl_desc_addr_q <= host_cfg.ring_base + (ADDR_W'(ctrl_ring_head_q.index) << 6);
    end
  end

  assign desc_req_valid  = ctrl_desc_req_valid_q;
  assign desc_req_addr   = ctrl_desc_addr_q;
  assign desc_req_beats  = BEATS_W'(DESC_BEATS);
  // Beats outside a fetch can only be leftovers of a flushed read
  assign desc_data_ready = 1'b1;

  // Completion write client
  logic              ctrl_cpl_req_valid_q;
  logic              ctrl_cpl_data_valid_q;
  logic [ADDR_W-1:0] ctrl_cpl_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_cpl_req_valid_q  <= 1'b0;
      ctrl_cpl_data_valid_q <= 1'b0;
    end else begin
      ctrl_cpl_req_valid_q  <= (ctrl_state_next == CTRL_CPL_REQ);
      ctrl_cpl_data_valid_q <= (ctrl_state_next == CTRL_CPL_DATA);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_cpl_addr_q <= '0;
    end else if (cpl_issue) begin
      ctrl_cpl_addr_q <= host_cfg.cq_base + (ADDR_W'(ctrl_cq_tail_q.index) << 4);
    end
  end

  assign cpl_req_valid  = ctrl_cpl_req_valid_q;
  assign cpl_req_addr   = ctrl_cpl_addr_q;
  assign cpl_req_beats  = BEATS_W'(1);
  assign cpl_data_valid = ctrl_cpl_data_valid_q;
  assign cpl_data       = ctrl_cpl_q;
  assign cpl_strb       = '1;

  // Job cycle counter, from the descriptor request to the completion's answer
  logic [31:0] ctrl_cycles_q;
  logic        cycles_run;

  assign cycles_run = !((ctrl_state_q == CTRL_IDLE) || (ctrl_state_q == CTRL_START)
                     || (ctrl_state_q == CTRL_HALTED) || (ctrl_state_q == CTRL_CPL_SETTLE)
                     || ((ctrl_state_q == CTRL_CPL_WAIT) && cpl_wr_idle));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_cycles_q <= '0;
    end else if (ctrl_state_q == CTRL_START) begin
      ctrl_cycles_q <= '0;
    end else if (cycles_run && (ctrl_cycles_q != '1)) begin
      ctrl_cycles_q <= ctrl_cycles_q + 1'b1;
    end
  end

  // Figures of the last completed job
  logic [31:0]        ctrl_last_cycles_q;
  logic [31:0]        ctrl_last_updates_q;
  logic [SWEEP_W-1:0] ctrl_last_sweeps_q;
  logic               cpl_ok;

  assign cpl_ok = (ctrl_cpl_q.status == STATUS_OK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_last_cycles_q  <= '0;
      ctrl_last_updates_q <= '0;
      ctrl_last_sweeps_q  <= '0;
    end else if (job_done) begin
      ctrl_last_cycles_q  <= ctrl_cycles_q;
      ctrl_last_updates_q <= cpl_ok ? engine_stats.updates : '0;
      ctrl_last_sweeps_q  <= ctrl_cpl_q.sweeps;
    end
  end

  // Host events, one cycle each
  host_events_t ctrl_events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_events_q <= '0;
    end else begin
      ctrl_events_q.completion  <= job_done;
      ctrl_events_q.halt        <= halt_enter;
      ctrl_events_q.param_error <= job_done && (ctrl_cpl_q.status == STATUS_PARAM_ERROR);
      ctrl_events_q.bus_error   <= job_done && (ctrl_cpl_q.status == STATUS_BUS_ERROR);
      ctrl_events_q.aborted     <= job_done && (ctrl_cpl_q.status == STATUS_ABORTED);
      ctrl_events_q.stream_error <= job_done && (ctrl_cpl_q.status == STATUS_STREAM_ERROR);
      ctrl_events_q.flags       <= job_done ? ctrl_cpl_q.flags : '0;
    end
  end

  assign host_events = ctrl_events_q;

  // Status
  job_phase_e ctrl_phase;

  always_comb begin
    unique case (ctrl_state_q)
      CTRL_IDLE: ctrl_phase = PHASE_IDLE;
      CTRL_START, CTRL_FETCH_REQ, CTRL_FETCH_DATA: ctrl_phase = PHASE_FETCH;
      CTRL_CHECK, CTRL_DECIDE: ctrl_phase = PHASE_CHECK;
      CTRL_LOAD: ctrl_phase = PHASE_LOAD;
      CTRL_SWEEP: ctrl_phase = PHASE_SWEEP;
      CTRL_RESULTS: ctrl_phase = PHASE_RESULTS;
      CTRL_DRAIN, CTRL_FLUSH: ctrl_phase = PHASE_DRAIN;
      CTRL_CPL_READY: ctrl_phase = cq_has_room ? PHASE_COMPLETE : PHASE_CQ_WAIT;
      CTRL_HALTED: ctrl_phase = PHASE_HALTED;
      default: ctrl_phase = PHASE_COMPLETE;
    endcase
  end

  assign host_status.busy         = (ctrl_state_q != CTRL_IDLE) && (ctrl_state_q != CTRL_HALTED);
  assign host_status.halted       = (ctrl_state_q == CTRL_HALTED);
  assign host_status.phase        = ctrl_phase;
  assign host_status.ring_head    = ctrl_ring_head_q;
  assign host_status.cq_tail      = ctrl_cq_tail_q;
  assign host_status.last_cycles  = ctrl_last_cycles_q;
  assign host_status.last_updates = ctrl_last_updates_q;
  assign host_status.last_sweeps  = ctrl_last_sweeps_q;

  // The descriptor's reserved fields, the DMA's last flag, the engine's own
  // active count and the stream enable have no use here
  logic unused_inputs;
  assign unused_inputs = ^{desc.reserved_2c, desc.reserved_27, desc_data_last,
                           engine_stats.active_count, host_cfg.stream_enable};

endmodule
