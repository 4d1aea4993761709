// Job sequencer of one context
//
// The sequencer takes its context's job from the fetch start to the response
// of its completion write: fetch and check through the shared fetch unit
// (with the AP table of a cell-free job), the wait for the other context's
// signature set or banks where needed, load, sweeps, result writes and drain,
// then the completion write through the shared completion writer. The job
// holds its banks from the end of that wait to its completion. An abort
// naming the job, a bus error or a stream error of this context flushes the
// context, and the failed completion follows once its transfers have
// drained. A completion-write error, here or in the other context, halts the
// context.
module dmn_job_seq
  import dmn_pkg::*;
#(
  parameter int unsigned CTX = 0
) (
  input  logic                clk,
  input  logic                rst_n,
  input  logic                fetch_grant,
  input  ring_ptr_t           ring_head,
  input  logic                desc_req_ready,
  input  logic                desc_last_beat,
  input  logic                desc_legal,
  input  logic [AP_WORD_B_W-1:0] desc_frames,
  input  logic                table_last_beat,
  input  logic                table_legal,
  input  logic [31:0]         desc_tag,
  input  job_params_t         desc_params,
  input  logic                other_holds_job,
  input  logic                other_same_set,
  input  bank_mask_t          other_banks,
  input  logic                fill_grant,
  input  logic                abort_valid,
  input  ring_ptr_t           abort_ptr,
  input  logic                halt_request,
  input  logic                halt_clear,
  input  logic                sig_load_done,
  input  logic                fill_done,
  input  logic                fill_saturated,
  input  logic                fill_error,
  input  logic                engine_done,
  input  engine_stats_t       engine_stats,
  input  logic                results_done,
  input  logic [COUNT_W-1:0]  results_active_count,
  input  logic [COUNT_W-1:0]  results_list_count,
  input  logic                results_overflow,
  input  logic                wr_idle,
  input  logic                dma_error,
  input  logic                dma_idle,
  input  logic                cq_has_room,
  input  logic                cpl_grant,
  input  logic                cpl_req_ready,
  input  logic                cpl_data_ready,
  input  logic                cpl_wr_idle,
  output logic                holds_job,
  output logic                owns_fetch,
  output logic                set_waiting,
  output bank_mask_t          held_banks,
  output logic                params_valid,
  output logic                job_failing,
  output logic                fill_request,
  output logic                fill_active,
  output job_phase_e          phase,
  output ring_ptr_t           job_ptr,
  output job_params_t         params,
  output logic                params_take,
  output logic                fetch_begin,
  output logic                fetch_request,
  output logic                fetch_receive,
  output logic                fetch_check,
  output logic                fetch_abandon,
  output logic                fetch_table,
  output logic                table_receive,
  output logic                cpl_ready,
  output logic                cpl_busy,
  output logic                cpl_issue,
  output completion_t         cpl_entry,
  output logic                cpl_req_valid,
  output logic                cpl_data_valid,
  output logic                halt_start,
  output logic                halted,
  output logic                halted_next,
  output logic                job_done,
  output logic [31:0]         cycles,
  output logic                sig_load_start,
  output logic                fill_start,
  output logic                engine_start,
  output logic                results_start,
  output logic                job_flush,
  output logic                job_end,
  output logic                dma_error_clear,
  output logic                frame_push,
  output logic                frame_push_drop,
  output logic [AP_WORD_B_W-1:0] frame_push_count
);

  typedef enum logic [4:0] {
    SEQ_IDLE,
    SEQ_START,
    SEQ_FETCH_REQ,
    SEQ_FETCH_DATA,
    SEQ_CHECK,
    SEQ_DECIDE,
    SEQ_WAIT,
    SEQ_LOAD,
    SEQ_SWEEP,
    SEQ_RESULTS,
    SEQ_DRAIN,
    SEQ_FLUSH,
    SEQ_CPL_READY,
    SEQ_CPL_REQ,
    SEQ_CPL_DATA,
    SEQ_CPL_WAIT,
    SEQ_CPL_SETTLE,
    SEQ_HALT_FLUSH,
    SEQ_HALTED,
    SEQ_TABLE_REQ,
    SEQ_TABLE_DATA,
    SEQ_TABLE_DECIDE
  } seq_state_e;

  seq_state_e seq_state_q;
  seq_state_e seq_state_next;
  status_e    seq_status_q;
  status_e    seq_status_next;
  ring_ptr_t  seq_job_ptr_q;

  // Phase groups
  logic in_fetch;
  logic in_check;
  logic in_table;
  logic job_running;
  logic job_failed;
  logic abort_take;
  logic error_take;
  logic fail_take;
  logic fetch_stop;

  assign in_fetch = (seq_state_q == SEQ_FETCH_REQ) || (seq_state_q == SEQ_FETCH_DATA);
  assign in_check = (seq_state_q == SEQ_CHECK) || (seq_state_q == SEQ_DECIDE);
  assign in_table = (seq_state_q == SEQ_TABLE_REQ) || (seq_state_q == SEQ_TABLE_DATA)
                 || (seq_state_q == SEQ_TABLE_DECIDE);
  assign job_failed = (seq_status_q != STATUS_OK);

  always_comb begin
    unique case (seq_state_q)
      SEQ_FETCH_REQ, SEQ_FETCH_DATA, SEQ_CHECK, SEQ_DECIDE, SEQ_TABLE_REQ, SEQ_TABLE_DATA,
      SEQ_TABLE_DECIDE, SEQ_WAIT, SEQ_LOAD, SEQ_SWEEP, SEQ_RESULTS, SEQ_DRAIN, SEQ_CPL_READY:
      job_running = 1'b1;
      default: job_running = 1'b0;
    endcase
  end

  // A job runs from its descriptor request, one cycle after the DMA's error
  // flag was cleared, until its completion request. The first cause of
  // failure sets the status, and later aborts or errors leave it alone. A bus
  // error and a stream error in the same cycle give BUS_ERROR.
  assign abort_take = job_running && !job_failed && abort_valid && (abort_ptr == seq_job_ptr_q);
  assign error_take = job_running && !job_failed && (dma_error || fill_error);
  assign fail_take  = abort_take || error_take;
  assign fetch_stop = fail_take || halt_request;
  assign job_failing = fail_take;

  // Shadow parameters
  job_params_t seq_params_q;
  logic        seq_params_valid_q;

  // A cell-free job's parameters are taken once its AP records have passed
  // their checks
  logic desc_cell_free;

  assign desc_cell_free = desc_params.num_aps != '0;
  assign params_take = !fetch_stop
                    && (((seq_state_q == SEQ_DECIDE) && desc_legal && !desc_cell_free)
                        || ((seq_state_q == SEQ_TABLE_DECIDE) && table_legal));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_params_q <= '0;
    end else if (params_take) begin
      seq_params_q            <= desc_params;
      seq_params_q.desc_ptr   <= seq_job_ptr_q;
      seq_params_q.first_bank <= job_bank(ctx_t'(CTX), '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_params_valid_q <= 1'b0;
    end else if (fetch_grant) begin
      seq_params_valid_q <= 1'b0;
    end else if (params_take) begin
      seq_params_valid_q <= 1'b1;
    end
  end

  assign params       = seq_params_q;
  assign params_valid = seq_params_valid_q;

  // Tag for the completion entry, zero while the descriptor is incomplete
  logic [31:0] seq_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tag_q <= '0;
    end else if (in_fetch || in_check || in_table) begin
      seq_tag_q <= desc_tag;
    end
  end

  // Load completion
  logic seq_sig_seen_q;
  logic seq_fill_seen_q;
  logic sig_seen;
  logic fill_seen;

  assign sig_seen  = seq_sig_seen_q || sig_load_done;
  assign fill_seen = seq_fill_seen_q || fill_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sig_seen_q  <= 1'b0;
      seq_fill_seen_q <= 1'b0;
    end else if (params_take) begin
      seq_sig_seen_q  <= 1'b0;
      seq_fill_seen_q <= 1'b0;
    end else if (seq_state_q == SEQ_LOAD) begin
      seq_sig_seen_q  <= sig_seen;
      seq_fill_seen_q <= fill_seen;
    end
  end

  // Completion entry
  always_comb begin
    cpl_entry            = '0;
    cpl_entry.job_tag    = seq_tag_q;
    cpl_entry.desc_index = seq_job_ptr_q.index;
    cpl_entry.desc_wrap  = 8'(seq_job_ptr_q.wrap);
    cpl_entry.status     = seq_status_q;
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

  assign cpl_issue = (seq_state_q == SEQ_CPL_READY) && cpl_grant && !fail_take && !halt_request;

  // Banks of the job: AP i in bank job_bank(CTX, i), one bank for an
  // ordinary job
  function automatic bank_mask_t job_banks(logic [APS_W-1:0] num_aps);
    bank_mask_t banks;
    banks = '0;
    for (int unsigned ap = 0; ap < NBANKS; ap++) begin
      if ((ap == 0) || (ap < 32'(num_aps))) begin
        banks[job_bank(ctx_t'(CTX), AP_BANK_W'(ap))] = 1'b1;
      end
    end
    return banks;
  endfunction

  // Waits for the other context's set or banks. A set wait lasts until the
  // other job has ended, which also frees its banks.
  logic seq_set_wait_q;
  logic seq_banks_held_q;
  logic set_wait_enter;
  logic bank_wait_enter;
  logic wait_enter;
  logic set_wait_pending;
  logic bank_wait_pending;

  assign set_wait_enter    = other_holds_job && !other_same_set;
  assign bank_wait_enter   = (job_banks(desc_params.num_aps) & other_banks) != '0;
  assign wait_enter        = set_wait_enter || bank_wait_enter;
  assign set_wait_pending  = seq_set_wait_q && other_holds_job;
  assign bank_wait_pending = (job_banks(seq_params_q.num_aps) & other_banks) != '0;

  // Main sequence
  logic cpl_wait_fail;

  assign cpl_wait_fail = dma_error && !((seq_state_q == SEQ_CPL_WAIT) && cpl_wr_idle);

  // The completion-write error of this context, which halts every context
  always_comb begin
    unique case (seq_state_q)
      SEQ_CPL_REQ, SEQ_CPL_DATA: halt_start = cpl_wait_fail;
      SEQ_CPL_WAIT: halt_start = !cpl_wr_idle && cpl_wait_fail;
      SEQ_CPL_SETTLE: halt_start = dma_error;
      default: halt_start = 1'b0;
    endcase
  end

  always_comb begin
    seq_state_next  = seq_state_q;
    seq_status_next = seq_status_q;
    job_done        = 1'b0;

    if (halt_request && (seq_state_q != SEQ_HALT_FLUSH) && (seq_state_q != SEQ_HALTED)) begin
      seq_state_next = ((seq_state_q == SEQ_IDLE) || (seq_state_q == SEQ_START)) ? SEQ_HALTED
                                                                                 : SEQ_HALT_FLUSH;
    end else if (fail_take) begin
      seq_state_next = SEQ_FLUSH;
      if (abort_take) begin
        seq_status_next = STATUS_ABORTED;
      end else if (dma_error) begin
        seq_status_next = STATUS_BUS_ERROR;
      end else begin
        seq_status_next = STATUS_STREAM_ERROR;
      end
    end else begin
      unique case (seq_state_q)
        SEQ_IDLE: begin
          if (fetch_grant) begin
            seq_state_next  = SEQ_START;
            seq_status_next = STATUS_OK;
          end
        end
        SEQ_START: seq_state_next = SEQ_FETCH_REQ;
        SEQ_FETCH_REQ: begin
          if (desc_req_ready) begin
            seq_state_next = SEQ_FETCH_DATA;
          end
        end
        SEQ_FETCH_DATA: begin
          if (desc_last_beat) begin
            seq_state_next = SEQ_CHECK;
          end
        end
        SEQ_CHECK: seq_state_next = SEQ_DECIDE;
        SEQ_DECIDE: begin
          if (!desc_legal) begin
            seq_state_next  = SEQ_CPL_READY;
            seq_status_next = STATUS_PARAM_ERROR;
          end else if (desc_cell_free) begin
            seq_state_next = SEQ_TABLE_REQ;
          end else if (wait_enter) begin
            seq_state_next = SEQ_WAIT;
          end else begin
            seq_state_next = SEQ_LOAD;
          end
        end
        SEQ_TABLE_REQ: begin
          if (desc_req_ready) begin
            seq_state_next = SEQ_TABLE_DATA;
          end
        end
        SEQ_TABLE_DATA: begin
          if (table_last_beat) begin
            seq_state_next = SEQ_TABLE_DECIDE;
          end
        end
        SEQ_TABLE_DECIDE: begin
          if (!table_legal) begin
            seq_state_next  = SEQ_CPL_READY;
            seq_status_next = STATUS_PARAM_ERROR;
          end else if (wait_enter) begin
            seq_state_next = SEQ_WAIT;
          end else begin
            seq_state_next = SEQ_LOAD;
          end
        end
        SEQ_WAIT: begin
          if (!set_wait_pending && !bank_wait_pending) begin
            seq_state_next = SEQ_LOAD;
          end
        end
        SEQ_LOAD: begin
          if (sig_seen && fill_seen) begin
            seq_state_next = SEQ_SWEEP;
          end
        end
        SEQ_SWEEP: begin
          if (engine_done) begin
            seq_state_next = SEQ_RESULTS;
          end
        end
        SEQ_RESULTS: begin
          if (results_done) begin
            seq_state_next = SEQ_DRAIN;
          end
        end
        SEQ_DRAIN: begin
          if (wr_idle) begin
            seq_state_next = SEQ_CPL_READY;
          end
        end
        SEQ_FLUSH: begin
          if (dma_idle) begin
            seq_state_next = SEQ_CPL_READY;
          end
        end
        SEQ_CPL_READY: begin
          if (cpl_grant) begin
            seq_state_next = SEQ_CPL_REQ;
          end
        end
        SEQ_CPL_REQ: begin
          if (cpl_wait_fail) begin
            seq_state_next = SEQ_HALT_FLUSH;
          end else if (cpl_req_ready) begin
            seq_state_next = SEQ_CPL_DATA;
          end
        end
        SEQ_CPL_DATA: begin
          if (cpl_wait_fail) begin
            seq_state_next = SEQ_HALT_FLUSH;
          end else if (cpl_data_ready) begin
            seq_state_next = SEQ_CPL_WAIT;
          end
        end
        SEQ_CPL_WAIT: begin
          if (cpl_wr_idle) begin
            seq_state_next = SEQ_CPL_SETTLE;
          end else if (cpl_wait_fail) begin
            seq_state_next = SEQ_HALT_FLUSH;
          end
        end
        // The error flag may follow the client's idle by a cycle, so we look
        // at it once more before declaring the entry written
        SEQ_CPL_SETTLE: begin
          if (dma_error) begin
            seq_state_next = SEQ_HALTED;
          end else begin
            seq_state_next = SEQ_IDLE;
            job_done       = 1'b1;
          end
        end
        SEQ_HALT_FLUSH: begin
          if (dma_idle) begin
            seq_state_next = SEQ_HALTED;
          end
        end
        SEQ_HALTED: begin
          if (halt_clear) begin
            seq_state_next = SEQ_IDLE;
          end
        end
        default: seq_state_next = SEQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q  <= SEQ_IDLE;
      seq_status_q <= STATUS_OK;
    end else begin
      seq_state_q  <= seq_state_next;
      seq_status_q <= seq_status_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_job_ptr_q <= '0;
    end else if (fetch_grant && (seq_state_q == SEQ_IDLE)) begin
      seq_job_ptr_q <= ring_head;
    end
  end

  assign job_ptr = seq_job_ptr_q;

  // Fetch unit controls, while this context owns it
  logic load_enter;

  assign fetch_begin   = (seq_state_q == SEQ_START);
  assign fetch_request = (seq_state_next == SEQ_FETCH_REQ) || (seq_state_next == SEQ_TABLE_REQ);
  assign fetch_receive = (seq_state_q == SEQ_FETCH_DATA) && !fetch_stop;
  assign fetch_check   = (seq_state_q == SEQ_CHECK);
  assign fetch_abandon = in_fetch && fetch_stop;
  assign fetch_table   = (seq_state_q == SEQ_DECIDE) && (seq_state_next == SEQ_TABLE_REQ);
  assign table_receive = (seq_state_q == SEQ_TABLE_DATA) && !fetch_stop;
  assign load_enter    = (seq_state_next == SEQ_LOAD) && (seq_state_q != SEQ_LOAD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_set_wait_q <= 1'b0;
    end else if ((seq_state_q != SEQ_WAIT) && (seq_state_next == SEQ_WAIT)) begin
      seq_set_wait_q <= set_wait_enter;
    end
  end

  // Banks are taken as the load starts and released with the completion
  // request, or at a halt. A job that has failed is no longer running, but a
  // halt during its flush still ends it, so any halt releases the banks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_banks_held_q <= 1'b0;
    end else if (load_enter) begin
      seq_banks_held_q <= 1'b1;
    end else if (cpl_issue || halt_request) begin
      seq_banks_held_q <= 1'b0;
    end
  end

  assign held_banks = seq_banks_held_q ? job_banks(seq_params_q.num_aps) : '0;

  // Σ_y fill, one context at a time; the grant comes from the controller
  logic seq_fill_wait_q;
  logic seq_fill_active_q;
  logic fill_go;

  assign fill_request = load_enter || seq_fill_wait_q;
  assign fill_go      = fill_request && fill_grant && (seq_state_next == SEQ_LOAD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fill_wait_q <= 1'b0;
    end else begin
      seq_fill_wait_q <= fill_request && !fill_go && (seq_state_next == SEQ_LOAD);
    end
  end

  // Unit pulses
  logic seq_load_start_q;
  logic seq_fill_start_q;
  logic seq_engine_start_q;
  logic seq_results_start_q;
  logic seq_job_flush_q;
  logic seq_job_end_q;
  logic seq_error_clear_q;
  logic seq_frame_push_q;
  logic seq_frame_drop_q;
  logic [AP_WORD_B_W-1:0] seq_frame_count_q;
  logic check_leave;

  assign check_leave = (in_fetch || in_check) && (seq_state_next != SEQ_FETCH_REQ)
                    && (seq_state_next != SEQ_FETCH_DATA) && (seq_state_next != SEQ_CHECK)
                    && (seq_state_next != SEQ_DECIDE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_load_start_q    <= 1'b0;
      seq_fill_start_q    <= 1'b0;
      seq_engine_start_q  <= 1'b0;
      seq_results_start_q <= 1'b0;
      seq_job_flush_q     <= 1'b0;
      seq_job_end_q       <= 1'b0;
      seq_error_clear_q   <= 1'b0;
      seq_frame_push_q    <= 1'b0;
      seq_frame_drop_q    <= 1'b0;
      seq_frame_count_q   <= '0;
    end else begin
      seq_load_start_q    <= load_enter;
      seq_fill_start_q    <= fill_go;
      seq_engine_start_q  <= (seq_state_q == SEQ_LOAD) && (seq_state_next == SEQ_SWEEP);
      seq_results_start_q <= (seq_state_q == SEQ_SWEEP) && (seq_state_next == SEQ_RESULTS);
      seq_job_flush_q     <= ((seq_state_next == SEQ_FLUSH) || (seq_state_next == SEQ_HALT_FLUSH))
                          && (seq_state_q != seq_state_next);
      seq_job_end_q       <= cpl_issue || (halt_request && job_running);
      // The DMA holds back new bursts while its error flag is set, so we
      // clear it before a failed job's completion write as well
      seq_error_clear_q   <= (fetch_grant && (seq_state_q == SEQ_IDLE))
                          || ((seq_state_q == SEQ_FLUSH) && (seq_state_next == SEQ_CPL_READY));
      seq_frame_push_q    <= check_leave;
      seq_frame_drop_q    <= check_leave && (seq_state_next != SEQ_LOAD)
                          && (seq_state_next != SEQ_WAIT) && (seq_state_next != SEQ_TABLE_REQ);
      // A job that fails before its descriptor is complete owes one frame
      seq_frame_count_q   <= in_check ? desc_frames : AP_WORD_B_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fill_active_q <= 1'b0;
    end else if (fill_go) begin
      seq_fill_active_q <= 1'b1;
    end else if (fill_done || seq_job_flush_q) begin
      seq_fill_active_q <= 1'b0;
    end
  end

  assign fill_active     = seq_fill_active_q;
  assign sig_load_start  = seq_load_start_q;
  assign fill_start      = seq_fill_start_q;
  assign engine_start    = seq_engine_start_q;
  assign results_start   = seq_results_start_q;
  assign job_flush       = seq_job_flush_q;
  assign job_end         = seq_job_end_q;
  assign dma_error_clear = seq_error_clear_q;
  assign frame_push      = seq_frame_push_q;
  assign frame_push_drop = seq_frame_drop_q;
  assign frame_push_count = seq_frame_count_q;

  // Completion write client
  logic seq_cpl_req_valid_q;
  logic seq_cpl_data_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cpl_req_valid_q  <= 1'b0;
      seq_cpl_data_valid_q <= 1'b0;
    end else begin
      seq_cpl_req_valid_q  <= (seq_state_next == SEQ_CPL_REQ);
      seq_cpl_data_valid_q <= (seq_state_next == SEQ_CPL_DATA);
    end
  end

  assign cpl_req_valid  = seq_cpl_req_valid_q;
  assign cpl_data_valid = seq_cpl_data_valid_q;

  // Job cycle counter, from the descriptor request to the completion's answer
  logic [31:0] seq_cycles_q;
  logic        cycles_run;

  assign cycles_run = !((seq_state_q == SEQ_IDLE) || (seq_state_q == SEQ_START)
                     || (seq_state_q == SEQ_HALTED) || (seq_state_q == SEQ_CPL_SETTLE)
                     || ((seq_state_q == SEQ_CPL_WAIT) && cpl_wr_idle));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_cycles_q <= '0;
    end else if (seq_state_q == SEQ_START) begin
      seq_cycles_q <= '0;
    end else if (cycles_run && (seq_cycles_q != '1)) begin
      seq_cycles_q <= seq_cycles_q + 1'b1;
    end
  end

  assign cycles = seq_cycles_q;

  // Status
  always_comb begin
    unique case (seq_state_q)
      SEQ_IDLE: phase = PHASE_IDLE;
      SEQ_START, SEQ_FETCH_REQ, SEQ_FETCH_DATA, SEQ_TABLE_REQ, SEQ_TABLE_DATA: phase = PHASE_FETCH;
      SEQ_CHECK, SEQ_DECIDE, SEQ_TABLE_DECIDE: phase = PHASE_CHECK;
      SEQ_WAIT: phase = (bank_wait_pending || !seq_set_wait_q) ? PHASE_BANK_WAIT : PHASE_SET_WAIT;
      SEQ_LOAD: phase = PHASE_LOAD;
      SEQ_SWEEP: phase = PHASE_SWEEP;
      SEQ_RESULTS: phase = PHASE_RESULTS;
      SEQ_DRAIN, SEQ_FLUSH: phase = PHASE_DRAIN;
      SEQ_CPL_READY: phase = cq_has_room ? PHASE_COMPLETE : PHASE_CQ_WAIT;
      SEQ_HALTED: phase = PHASE_HALTED;
      default: phase = PHASE_COMPLETE;
    endcase
  end

  assign holds_job   = (seq_state_q != SEQ_IDLE) && (seq_state_q != SEQ_HALTED);
  assign owns_fetch  = (seq_state_q == SEQ_START) || in_fetch || in_check || in_table;
  assign set_waiting = (seq_state_q == SEQ_WAIT);
  assign cpl_ready   = (seq_state_q == SEQ_CPL_READY);
  assign cpl_busy    = (seq_state_q == SEQ_CPL_REQ) || (seq_state_q == SEQ_CPL_DATA)
                    || (seq_state_q == SEQ_CPL_WAIT) || (seq_state_q == SEQ_CPL_SETTLE);
  assign halted      = (seq_state_q == SEQ_HALTED);
  assign halted_next = (seq_state_next == SEQ_HALTED);

  // The engine's own active count has no use here
  logic unused_inputs;
  assign unused_inputs = ^{engine_stats.active_count, engine_stats.updates};

endmodule
