// Job controller invariants per context: completions, queue space, load order, parameters, banks
module dmn_job_ctrl_checker
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input logic                          clk,
  input logic                          rst_n,
  input host_cfg_t                     host_cfg,
  input logic                          ring_reset,
  input logic                          cq_reset,
  input logic                          abort_valid,
  input ring_ptr_t                     abort_ptr,
  input host_status_t                  host_status,
  input host_events_t                  host_events,
  input ctx_status_t [CONTEXTS-1:0]    ctx_status,
  input job_params_t [CONTEXTS-1:0]    ctx_params,
  input job_params_t                   job_params,
  input logic                          sig_load_start,
  input ctx_t                          sig_load_ctx,
  input logic [CONTEXTS-1:0]           sig_load_done,
  input logic [CONTEXTS-1:0]           fill_start,
  input logic [CONTEXTS-1:0]           fill_done,
  input logic [CONTEXTS-1:0]           fill_error,
  input logic [CONTEXTS-1:0]           job_end,
  input logic [CONTEXTS-1:0]           engine_start,
  input logic [CONTEXTS-1:0]           ctx_flush,
  input logic                          desc_req_valid,
  input ctx_t                          desc_req_ctx,
  input logic                          desc_req_ready,
  input logic [ADDR_W-1:0]             desc_req_addr,
  input logic                          cpl_req_valid,
  input ctx_t                          cpl_req_ctx,
  input logic                          cpl_req_ready,
  input logic [ADDR_W-1:0]             cpl_req_addr,
  input logic                          cpl_data_valid,
  input logic                          cpl_data_ready,
  input logic [DATA_W-1:0]             cpl_data,
  input logic                          cpl_wr_idle,
  input logic [CONTEXTS-1:0]           dma_error,
  input logic [CONTEXTS-1:0]           owns_fetch,
  input logic [CONTEXTS-1:0]           set_waiting,
  input bank_mask_t [CONTEXTS-1:0]     held_banks,
  input logic [CONTEXTS-1:0]           banks_held,
  input logic [CONTEXTS-1:0]           fill_active,
  input logic [CONTEXTS-1:0]           params_take,
  input logic [CONTEXTS-1:0]           cpl_ready,
  input logic [CONTEXTS-1:0]           cpl_grant,
  input ctx_t                          older_ctx,
  input logic [CONTEXTS-1:0]           holds_job,
  input logic [CONTEXTS-1:0]           halt_start
);

  logic        cpl_fire;
  logic        cq_full;
  completion_t entry;
  logic        any_flush;
  logic        fetch_new;
  logic        halting_q;

  assign cpl_fire  = cpl_req_valid && cpl_req_ready;
  assign cq_full = (host_status.cq_tail.index == host_cfg.cq_head.index)
                && (host_status.cq_tail.wrap != host_cfg.cq_head.wrap);
  assign entry = completion_t'(cpl_data);
  assign any_flush = (ctx_flush != '0);

  logic unused_fields;
  assign unused_fields = ^{host_cfg, host_status, entry.job_tag, entry.reserved_0e, ctx_status};

  // Global bookkeeping: the one completion writer and the fetch order
  logic      cpl_issued_q;
  logic      cpl_beat_q;
  logic      answered_q;
  logic      busy_q;
  logic      work_waiting_q;
  ring_ptr_t fetch_next_q;
  logic      desc_open_q;

  assign fetch_new = desc_req_valid && !desc_open_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_issued_q <= 1'b0;
      desc_open_q  <= 1'b0;
      halting_q    <= 1'b0;
    end else begin
      if (cpl_req_valid) begin
        cpl_issued_q <= 1'b1;
      end else if (host_events.completion || host_events.halt) begin
        cpl_issued_q <= 1'b0;
      end

      if (desc_req_valid) begin
        desc_open_q <= 1'b1;
      end else if (owns_fetch == '0) begin
        desc_open_q <= 1'b0;
      end

      if (halt_start != '0) begin
        halting_q <= 1'b1;
      end else if (host_events.halt) begin
        halting_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_next_q <= '0;
      cpl_beat_q <= 1'b0;
      answered_q <= 1'b0;
      busy_q <= 1'b0;
      work_waiting_q <= 1'b0;
    end else begin
      if (ring_reset) begin
        fetch_next_q <= '0;
      end else if (fetch_new) begin
        if (host_status.ring_head.index == host_cfg.ring_size - 1'b1) begin
          fetch_next_q <= '{wrap: !host_status.ring_head.wrap, index: '0};
        end else begin
          fetch_next_q <= '{wrap: host_status.ring_head.wrap,
                            index: host_status.ring_head.index + 1'b1};
        end
      end

      if (cpl_req_valid && !cpl_issued_q) begin
        cpl_beat_q <= 1'b0;
        answered_q <= 1'b0;
      end
      if (cpl_data_valid && cpl_data_ready) begin
        cpl_beat_q <= 1'b1;
      end
      if (cpl_beat_q && cpl_wr_idle) begin
        answered_q <= 1'b1;
      end

      busy_q <= host_status.busy;
      work_waiting_q <= host_cfg.enable && !host_status.busy && !host_status.halted
                     && (host_cfg.ring_size != '0) && (host_status.ring_head != host_cfg.ring_tail);
    end
  end

  // Proved on the job controller with the register file in dv/formal
  fetch_in_ring_order: assert property (@(posedge clk) disable iff (!rst_n)
    fetch_new |-> host_status.ring_head == fetch_next_q)
    else $error("dmn_job_ctrl_checker: fetch of %0d/%0d, next in the ring is %0d/%0d",
                host_status.ring_head.index, host_status.ring_head.wrap, fetch_next_q.index,
                fetch_next_q.wrap);

  busy_after_answer: assert property (@(posedge clk) disable iff (!rst_n)
    busy_q && !host_status.busy |-> answered_q || host_status.halted)
    else $error("dmn_job_ctrl_checker: BUSY fell before the completion write was answered");

  fetch_without_delay: assert property (@(posedge clk) disable iff (!rst_n)
    work_waiting_q |-> host_status.busy ##1 desc_req_valid)
    else $error("dmn_job_ctrl_checker: descriptor queued with the engine enabled and idle");

  one_fetch_at_a_time: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(owns_fetch))
    else $error("dmn_job_ctrl_checker: two contexts own the fetch unit");

  no_fetch_while_set_wait: assert property (@(posedge clk) disable iff (!rst_n)
    fetch_new |-> (set_waiting == '0))
    else $error("dmn_job_ctrl_checker: descriptor fetched while a job waits for its set or banks");

  // No bank is held by two contexts at once
  if (CONTEXTS > 1) begin : g_banks_apart
    banks_apart: assert property (@(posedge clk) disable iff (!rst_n)
      (held_banks[0] & held_banks[1]) == '0)
      else $error("dmn_job_ctrl_checker: banks %b held by both contexts",
                  held_banks[0] & held_banks[1]);
  end

  one_fill_at_a_time: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(fill_active))
    else $error("dmn_job_ctrl_checker: two Σ_y fills at once");

  done_without_write: assert property (@(posedge clk) disable iff (!rst_n)
    host_events.completion |-> cpl_issued_q && !cpl_req_valid && !cpl_data_valid)
    else $error("dmn_job_ctrl_checker: completion event before the entry was written");

  failed_entry_zero: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_fire && (entry.status != STATUS_OK) |-> (entry.flags == '0) && (entry.sweeps == '0)
                                             && (entry.active_count == '0)
                                             && (entry.list_count == '0))
    else $error("dmn_job_ctrl_checker: failed completion with status %0d carries results",
                entry.status);

  events_match_entry: assert property (@(posedge clk) disable iff (!rst_n)
    host_events.completion |-> (host_events.flags == entry.flags)
                            && (host_events.param_error == (entry.status == STATUS_PARAM_ERROR))
                            && (host_events.bus_error == (entry.status == STATUS_BUS_ERROR))
                            && (host_events.aborted == (entry.status == STATUS_ABORTED))
                            && (host_events.stream_error
                                == (entry.status == STATUS_STREAM_ERROR))
                            && !host_events.halt)
    else $error("dmn_job_ctrl_checker: completion events disagree with the entry");

  // Completion queue space
  write_into_full_queue: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_req_valid && !cpl_issued_q |-> !cq_full && (host_cfg.cq_size != '0))
    else $error("dmn_job_ctrl_checker: completion write issued into a full queue");

  tail_moves_on_completion: assert property (@(posedge clk) disable iff (!rst_n)
    (host_status.cq_tail != $past(host_status.cq_tail)) |-> host_events.completion
                                                         || $past(cq_reset))
    else $error("dmn_job_ctrl_checker: CQ tail moved without a completion");

  tail_passes_head: assert property (@(posedge clk) disable iff (!rst_n)
    host_events.completion |-> !$past(cq_full))
    else $error("dmn_job_ctrl_checker: CQ tail advanced past the head");

  // Completions of jobs that end in one cycle go in descriptor order
  if (CONTEXTS > 1) begin : g_order
    tie_goes_to_older: assert property (@(posedge clk) disable iff (!rst_n)
      (cpl_ready == '1) && $past(cpl_ready == '0) && (cpl_grant != '0) |-> cpl_grant[older_ctx])
      else $error("dmn_job_ctrl_checker: completion tie granted to the younger job");

    shared_set: assert property (@(posedge clk) disable iff (!rst_n)
      (ctx_status[0].phase inside {PHASE_LOAD, PHASE_SWEEP})
      && (ctx_status[1].phase inside {PHASE_LOAD, PHASE_SWEEP})
      |-> (ctx_params[0].sig_tag == ctx_params[1].sig_tag)
       && (ctx_params[0].sig_base == ctx_params[1].sig_base)
       && (ctx_params[0].num_users == ctx_params[1].num_users)
       && (ctx_params[0].sig_len == ctx_params[1].sig_len))
      else $error("dmn_job_ctrl_checker: two jobs load or sweep with different sets");
  end

  // Per context: one completion or halt for every fetched descriptor, an
  // abort acts only on the job it names
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_context
    logic      owed_q;
    ring_ptr_t owed_ptr_q;
    logic      named_q;
    logic      failed_q;
    logic      sig_seen_q;
    logic      fill_seen_q;
    logic      fill_error_seen_q;
    logic      ctx_fetch_new;
    logic      ctx_cpl_fire;
    logic      ctx_cpl_new;
    ring_ptr_t job_ptr;

    assign ctx_fetch_new = fetch_new && (desc_req_ctx == ctx_t'(index));
    assign ctx_cpl_fire  = cpl_fire && (cpl_req_ctx == ctx_t'(index));
    assign ctx_cpl_new   = cpl_req_valid && !cpl_issued_q && (cpl_req_ctx == ctx_t'(index));
    assign job_ptr       = ctx_fetch_new ? host_status.ring_head : owed_ptr_q;

    always @(posedge clk) begin
      if (!rst_n) begin
        owed_q            <= 1'b0;
        owed_ptr_q        <= '0;
        named_q           <= 1'b0;
        failed_q          <= 1'b0;
        sig_seen_q        <= 1'b0;
        fill_seen_q       <= 1'b0;
        fill_error_seen_q <= 1'b0;
      end else begin
        if (ctx_fetch_new) begin
          owed_q     <= 1'b1;
          owed_ptr_q <= host_status.ring_head;
        end else if (ctx_cpl_fire || host_events.halt) begin
          owed_q <= 1'b0;
        end

        if (ctx_fetch_new) begin
          named_q           <= 1'b0;
          failed_q          <= 1'b0;
          fill_error_seen_q <= 1'b0;
        end
        if (abort_valid && (abort_ptr == job_ptr)) begin
          named_q <= 1'b1;
        end
        if (dma_error[index] || fill_error[index]) begin
          failed_q <= 1'b1;
        end
        if (fill_error[index]) begin
          fill_error_seen_q <= 1'b1;
        end

        if (sig_load_start && (sig_load_ctx == ctx_t'(index))) begin
          sig_seen_q  <= 1'b0;
          fill_seen_q <= 1'b0;
        end else begin
          sig_seen_q  <= sig_seen_q || sig_load_done[index];
          fill_seen_q <= fill_seen_q || fill_done[index];
        end
      end
    end

    // A job past its fetch request, not yet failed, in a phase where it
    // runs for certain, is flushed in the cycle after an abort names it. The
    // set and bank waits are among those phases.
    logic abort_acts;

    assign abort_acts = abort_valid && (owed_q || ctx_fetch_new) && (abort_ptr == job_ptr)
                     && !named_q && !failed_q && !dma_error[index] && !fill_error[index]
                     && !halting_q && (halt_start == '0)
                     && (ctx_status[index].phase inside {PHASE_FETCH, PHASE_SET_WAIT,
                                                         PHASE_BANK_WAIT, PHASE_LOAD,
                                                         PHASE_SWEEP, PHASE_RESULTS});

    // Registered here, because Verilator's |=> on this generate-local net
    // fired in a cycle where the net was low
    logic abort_acts_q;

    always @(posedge clk) begin
      abort_acts_q <= rst_n && abort_acts;
    end

    abort_acts_on_named: assert property (@(posedge clk) disable iff (!rst_n)
      abort_acts_q |-> ctx_flush[index])
      else $error("dmn_job_ctrl_checker: abort of %0d/%0d left context %0d running",
                  $past(abort_ptr.index), $past(abort_ptr.wrap), index);

    abort_names_job: assert property (@(posedge clk) disable iff (!rst_n)
      ctx_cpl_fire && (entry.status == STATUS_ABORTED) |-> named_q)
      else $error("dmn_job_ctrl_checker: context %0d job %0d aborted without an abort naming it",
                  index, owed_ptr_q.index);

    flush_has_cause: assert property (@(posedge clk) disable iff (!rst_n)
      ctx_flush[index] && !host_status.halted && !halting_q |-> named_q || failed_q)
      else $error("dmn_job_ctrl_checker: context %0d flushed without an abort naming its job or an error",
                  index);

    fetch_while_owed: assert property (@(posedge clk) disable iff (!rst_n)
      ctx_fetch_new |-> !owed_q)
      else $error("dmn_job_ctrl_checker: context %0d fetched before its job completed", index);

    completion_unowed: assert property (@(posedge clk) disable iff (!rst_n)
      ctx_cpl_fire |-> owed_q)
      else $error("dmn_job_ctrl_checker: completion write of context %0d without a job", index);

    completion_pointer: assert property (@(posedge clk) disable iff (!rst_n)
      ctx_cpl_fire |-> (entry.desc_index == owed_ptr_q.index)
                    && (entry.desc_wrap == 8'(owed_ptr_q.wrap)))
      else $error("dmn_job_ctrl_checker: completion names %0d/%0d, context %0d holds %0d/%0d",
                  entry.desc_index, entry.desc_wrap, index, owed_ptr_q.index, owed_ptr_q.wrap);

    // The stream front end learns from this pulse that the job ended
    job_end_with_request: assert property (@(posedge clk) disable iff (!rst_n)
      !halting_q && !host_events.halt |-> job_end[index] == ctx_cpl_new)
      else $error("dmn_job_ctrl_checker: context %0d job end %0d without its completion request",
                  index, job_end[index]);

    stream_error_cause: assert property (@(posedge clk) disable iff (!rst_n)
      ctx_cpl_fire && (entry.status == STATUS_STREAM_ERROR) |-> fill_error_seen_q)
      else $error("dmn_job_ctrl_checker: stream error status without a stream error");

    start_before_loads: assert property (@(posedge clk) disable iff (!rst_n)
      engine_start[index] |-> sig_seen_q && fill_seen_q)
      else $error("dmn_job_ctrl_checker: context %0d engine_start with sig %0d fill %0d done",
                  index, sig_seen_q, fill_seen_q);

    // Shadow parameters change only as the job passes its check
    params_stable: assert property (@(posedge clk) disable iff (!rst_n)
      !$past(params_take[index]) |-> $stable(ctx_params[index]))
      else $error("dmn_job_ctrl_checker: context %0d parameters changed outside its check", index);

    // Banks: AP i of the job in bank job_bank(index, i), held from the load
    // start to the job's end or a halt, whatever its status
    bank_mask_t expected_banks;

    always_comb begin
      expected_banks = '0;
      for (int unsigned ap = 0; ap < NBANKS; ap++) begin
        if ((ap == 0) || (ap < 32'(ctx_params[index].num_aps))) begin
          expected_banks[job_bank(ctx_t'(index), AP_BANK_W'(ap))] = 1'b1;
        end
      end
    end

    banks_of_job: assert property (@(posedge clk) disable iff (!rst_n)
      held_banks[index] == (banks_held[index] ? expected_banks : '0))
      else $error("dmn_job_ctrl_checker: context %0d holds banks %b, its job has %b", index,
                  held_banks[index], expected_banks);

    banks_in_range: assert property (@(posedge clk) disable iff (!rst_n)
      banks_held[index] |-> holds_job[index] && (ctx_params[index].num_aps <= APS_W'(NBANKS))
                         && (ctx_params[index].first_bank == job_bank(ctx_t'(index), '0)))
      else $error("dmn_job_ctrl_checker: context %0d holds banks without a checked job", index);

    banks_before_load: assert property (@(posedge clk) disable iff (!rst_n)
      fill_start[index] || engine_start[index]
      || (sig_load_start && (sig_load_ctx == ctx_t'(index))) |-> banks_held[index])
      else $error("dmn_job_ctrl_checker: context %0d loads or sweeps without its banks", index);

    // A halt also ends a job in its flush, which sends no job end
    banks_released_at_end: assert property (@(posedge clk) disable iff (!rst_n)
      $past(banks_held[index]) && !banks_held[index] |-> job_end[index]
                                                      || $past(halt_start != '0))
      else $error("dmn_job_ctrl_checker: context %0d released its banks before its job ended",
                  index);

    banks_free_after_end: assert property (@(posedge clk) disable iff (!rst_n)
      job_end[index] |-> !banks_held[index])
      else $error("dmn_job_ctrl_checker: context %0d keeps its banks after its job ended", index);

    flush_after_issue: assert property (@(posedge clk) disable iff (!rst_n)
      cpl_issued_q && (cpl_req_ctx == ctx_t'(index)) && ctx_flush[index] |-> $past(dma_error[index]))
      else $error("dmn_job_ctrl_checker: flush after the completion request (abort %0d)",
                  $past(abort_valid));
  end

  // Once the completion request is out, only the write's own error acts
  status_after_issue: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_issued_q && !host_events.completion && !host_events.halt |-> $stable(cpl_data))
    else $error("dmn_job_ctrl_checker: completion entry changed after its request");

  // Request handshakes
  desc_req_held: assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid && !desc_req_ready |=> (desc_req_valid && $stable(desc_req_addr)) || any_flush)
    else $error("dmn_job_ctrl_checker: descriptor request dropped or changed");

  cpl_req_held: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_req_valid && !cpl_req_ready |=> (cpl_req_valid && $stable(cpl_req_addr)) || any_flush)
    else $error("dmn_job_ctrl_checker: completion request dropped or changed");

  cpl_data_held: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_data_valid && !cpl_data_ready |=> cpl_data_valid || any_flush)
    else $error("dmn_job_ctrl_checker: completion data dropped");

  // Pointers stay inside their rings
  head_in_ring: assert property (@(posedge clk) disable iff (!rst_n)
    (host_cfg.ring_size != '0) && !ring_reset |-> host_status.ring_head.index < host_cfg.ring_size)
    else $error("dmn_job_ctrl_checker: ring head %0d, size %0d",
                host_status.ring_head.index, host_cfg.ring_size);

  tail_in_queue: assert property (@(posedge clk) disable iff (!rst_n)
    (host_cfg.cq_size != '0) && !cq_reset |-> host_status.cq_tail.index < host_cfg.cq_size)
    else $error("dmn_job_ctrl_checker: CQ tail %0d, size %0d",
                host_status.cq_tail.index, host_cfg.cq_size);

  // Cover points
  localparam int unsigned BACK_TO_BACK_GAP = 4;

  logic [2:0]     since_completion_q;
  logic           back_to_back_q;
  logic [L_W-1:0] last_length_q;
  logic           length_seen_q;
  logic           job_status_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_completion_q <= '1;
      back_to_back_q     <= 1'b0;
      last_length_q      <= '0;
      length_seen_q      <= 1'b0;
    end else begin
      if (host_events.completion) begin
        since_completion_q <= '0;
      end else if (since_completion_q != '1) begin
        since_completion_q <= since_completion_q + 1'b1;
      end

      if (fetch_new) begin
        back_to_back_q <= since_completion_q <= 3'(BACK_TO_BACK_GAP);
      end

      if (engine_start != '0) begin
        last_length_q <= job_params.sig_len;
        length_seen_q <= 1'b1;
      end
    end
  end

  assign job_status_ok = cpl_fire && (entry.status == STATUS_OK);

  // Job status of every completion
  cover_status_ok : cover property (@(posedge clk) disable iff (!rst_n) job_status_ok);

  cover_status_param_error : cover property (@(posedge clk) disable iff (!rst_n)
    cpl_fire && (entry.status == STATUS_PARAM_ERROR));

  cover_status_bus_error : cover property (@(posedge clk) disable iff (!rst_n)
    cpl_fire && (entry.status == STATUS_BUS_ERROR));

  cover_status_aborted : cover property (@(posedge clk) disable iff (!rst_n)
    cpl_fire && (entry.status == STATUS_ABORTED));

`ifdef DMN_SAMPLE_TOP
  // Only the sample top has a stream
  cover_status_stream_error : cover property (@(posedge clk) disable iff (!rst_n)
    cpl_fire && (entry.status == STATUS_STREAM_ERROR));
`endif

  cover_ok_rejected : cover property (@(posedge clk) disable iff (!rst_n)
    job_status_ok && entry.flags[FLAG_REJECTED]);

  cover_ok_saturated : cover property (@(posedge clk) disable iff (!rst_n)
    job_status_ok && entry.flags[FLAG_SATURATED]);

  cover_ok_list_overflow : cover property (@(posedge clk) disable iff (!rst_n)
    job_status_ok && entry.flags[FLAG_LIST_OVERFLOW]);

  cover_ok_early_exit : cover property (@(posedge clk) disable iff (!rst_n)
    job_status_ok && entry.flags[FLAG_EARLY_EXIT]);

  // Abort acting in each phase of the job it names, and one that comes after
  // the request
  logic [CONTEXTS-1:0] abort_hit;
  job_phase_e          abort_phase;

  always_comb begin
    abort_hit   = '0;
    abort_phase = PHASE_IDLE;
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      if (abort_valid && ctx_status[index].busy && (abort_ptr == ctx_status[index].job_ptr)) begin
        abort_hit[index] = 1'b1;
        abort_phase      = ctx_status[index].phase;
      end
    end
  end

`define DMN_ABORT_COVER(phase_name, phase_value) \
  cover_abort_``phase_name : cover property (@(posedge clk) disable iff (!rst_n) \
    (abort_hit != '0) && (abort_phase == phase_value));

  `DMN_ABORT_COVER(fetch, PHASE_FETCH)
  `DMN_ABORT_COVER(check, PHASE_CHECK)
  `DMN_ABORT_COVER(set_wait, PHASE_SET_WAIT)
  `DMN_ABORT_COVER(load, PHASE_LOAD)
  `DMN_ABORT_COVER(sweep, PHASE_SWEEP)
  `DMN_ABORT_COVER(results, PHASE_RESULTS)
  `DMN_ABORT_COVER(drain, PHASE_DRAIN)
  `DMN_ABORT_COVER(complete, PHASE_COMPLETE)
  `DMN_ABORT_COVER(cq_wait, PHASE_CQ_WAIT)

`undef DMN_ABORT_COVER

  cover_abort_after_issue : cover property (@(posedge clk) disable iff (!rst_n)
    abort_valid && cpl_issued_q && (abort_ptr.index == entry.desc_index)
    && (abort_ptr.wrap == entry.desc_wrap[0]));

  // Two jobs at once
  cover_two_jobs : cover property (@(posedge clk) disable iff (!rst_n) holds_job == '1);

  cover_set_wait : cover property (@(posedge clk) disable iff (!rst_n) set_waiting != '0);

  // Results and queues
  cover_active_above_length : cover property (@(posedge clk) disable iff (!rst_n)
    job_status_ok && (entry.active_count > 16'(job_params.sig_len)));

  cover_back_to_back_length : cover property (@(posedge clk) disable iff (!rst_n)
    (engine_start != '0) && back_to_back_q && length_seen_q
    && (job_params.sig_len != last_length_q));

  cover_cq_full : cover property (@(posedge clk) disable iff (!rst_n)
    host_status.phase == PHASE_CQ_WAIT);

  cover_ring_wrap : cover property (@(posedge clk) disable iff (!rst_n)
    (host_status.ring_head.wrap != $past(host_status.ring_head.wrap)) && !$past(ring_reset));

  cover_halt : cover property (@(posedge clk) disable iff (!rst_n) host_events.halt);

endmodule

bind dmn_job_ctrl dmn_job_ctrl_checker #(
  .CONTEXTS(CONTEXTS)
) u_job_ctrl_checker (.*);
