// Job controller invariants: completions, queue space, load order, shadow parameters
module dmn_job_ctrl_checker
  import dmn_pkg::*;
(
  input logic              clk,
  input logic              rst_n,
  input host_cfg_t         host_cfg,
  input logic              ring_reset,
  input logic              cq_reset,
  input logic              abort_valid,
  input ring_ptr_t         abort_ptr,
  input host_status_t      host_status,
  input host_events_t      host_events,
  input job_params_t       job_params,
  input logic              load_start,
  input logic              sig_load_done,
  input logic              fill_done,
  input logic              fill_error,
  input logic              job_end,
  input logic              engine_start,
  input logic              job_flush,
  input logic              desc_req_valid,
  input logic              desc_req_ready,
  input logic [ADDR_W-1:0] desc_req_addr,
  input logic              cpl_req_valid,
  input logic              cpl_req_ready,
  input logic [ADDR_W-1:0] cpl_req_addr,
  input logic              cpl_data_valid,
  input logic              cpl_data_ready,
  input logic [DATA_W-1:0] cpl_data,
  input logic              cpl_wr_idle,
  input logic              dma_error,
  input logic              abort_take,
  input logic              abort_hit
);

  logic        cpl_fire;
  logic        cq_full;
  completion_t entry;

  assign cpl_fire  = cpl_req_valid && cpl_req_ready;
  assign cq_full = (host_status.cq_tail.index == host_cfg.cq_head.index)
                && (host_status.cq_tail.wrap != host_cfg.cq_head.wrap);
  assign entry = completion_t'(cpl_data);

  logic unused_fields;
  assign unused_fields = ^{host_cfg, host_status, entry.job_tag, entry.reserved_0e};

  // Bookkeeping
  logic      owed_q;
  ring_ptr_t owed_ptr_q;
  logic      cpl_issued_q;
  logic      sig_seen_q;
  logic      fill_seen_q;
  logic      fill_error_seen_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_q       <= 1'b0;
      owed_ptr_q   <= '0;
      cpl_issued_q <= 1'b0;
      sig_seen_q   <= 1'b0;
      fill_seen_q  <= 1'b0;
      fill_error_seen_q <= 1'b0;
    end else begin
      if (desc_req_valid && !owed_q) begin
        owed_q     <= 1'b1;
        owed_ptr_q <= host_status.ring_head;
      end else if (cpl_fire || host_events.halt) begin
        owed_q <= 1'b0;
      end

      if (cpl_req_valid) begin
        cpl_issued_q <= 1'b1;
      end else if (host_events.completion || host_events.halt) begin
        cpl_issued_q <= 1'b0;
      end

      if (desc_req_valid && !owed_q) begin
        fill_error_seen_q <= 1'b0;
      end else if (fill_error) begin
        fill_error_seen_q <= 1'b1;
      end

      if (load_start) begin
        sig_seen_q  <= 1'b0;
        fill_seen_q <= 1'b0;
      end else begin
        sig_seen_q  <= sig_seen_q || sig_load_done;
        fill_seen_q <= fill_seen_q || fill_done;
      end
    end
  end

  // Proved on the job controller with the register file in dv/formal
  ring_ptr_t fetch_next_q;
  logic      named_q;
  logic      failed_q;
  logic      cpl_beat_q;
  logic      answered_q;
  logic      busy_q;
  logic      work_waiting_q;
  logic      fetch_new;
  ring_ptr_t job_ptr;

  assign fetch_new = desc_req_valid && !owed_q;
  assign job_ptr = fetch_new ? host_status.ring_head : owed_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_next_q <= '0;
      named_q <= 1'b0;
      failed_q <= 1'b0;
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

      if (fetch_new) begin
        named_q <= 1'b0;
        failed_q <= 1'b0;
        cpl_beat_q <= 1'b0;
        answered_q <= 1'b0;
      end
      if (abort_valid && (abort_ptr == job_ptr)) begin
        named_q <= 1'b1;
      end
      if (dma_error || fill_error) begin
        failed_q <= 1'b1;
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

  fetch_in_ring_order: assert property (@(posedge clk) disable iff (!rst_n)
    fetch_new |-> host_status.ring_head == fetch_next_q)
    else $error("dmn_job_ctrl_checker: fetch of %0d/%0d, next in the ring is %0d/%0d",
                host_status.ring_head.index, host_status.ring_head.wrap, fetch_next_q.index,
                fetch_next_q.wrap);

  abort_names_job: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_fire && (entry.status == STATUS_ABORTED) |-> named_q)
    else $error("dmn_job_ctrl_checker: job %0d aborted without an abort naming it",
                owed_ptr_q.index);

  flush_has_cause: assert property (@(posedge clk) disable iff (!rst_n)
    job_flush && !host_status.halted |-> named_q || failed_q)
    else $error("dmn_job_ctrl_checker: flush without an abort naming the job or an error");

  busy_after_answer: assert property (@(posedge clk) disable iff (!rst_n)
    busy_q && !host_status.busy |-> answered_q || host_status.halted)
    else $error("dmn_job_ctrl_checker: BUSY fell before the completion write was answered");

  fetch_without_delay: assert property (@(posedge clk) disable iff (!rst_n)
    work_waiting_q |-> host_status.busy ##1 desc_req_valid)
    else $error("dmn_job_ctrl_checker: descriptor queued with the engine enabled and idle");

  // One completion for every fetched descriptor
  fetch_while_owed: assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid && !$past(desc_req_valid) |-> !owed_q)
    else $error("dmn_job_ctrl_checker: descriptor fetched before the previous one completed");

  completion_unowed: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_fire |-> owed_q)
    else $error("dmn_job_ctrl_checker: completion write without a fetched descriptor");

  completion_pointer: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_fire |-> (entry.desc_index == owed_ptr_q.index)
              && (entry.desc_wrap == 8'(owed_ptr_q.wrap)))
    else $error("dmn_job_ctrl_checker: completion names %0d/%0d, descriptor was %0d/%0d",
                entry.desc_index, entry.desc_wrap, owed_ptr_q.index, owed_ptr_q.wrap);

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

  // The stream front end counts the frames owed from this pulse
  job_end_with_request: assert property (@(posedge clk) disable iff (!rst_n)
    job_end == (cpl_req_valid && !cpl_issued_q))
    else $error("dmn_job_ctrl_checker: job end %0d without its completion request", job_end);

  stream_error_cause: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_fire && (entry.status == STATUS_STREAM_ERROR) |-> fill_error_seen_q)
    else $error("dmn_job_ctrl_checker: stream error status without a stream error");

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

  // Load order
  start_before_loads: assert property (@(posedge clk) disable iff (!rst_n)
    engine_start |-> sig_seen_q && fill_seen_q)
    else $error("dmn_job_ctrl_checker: engine_start with sig %0d fill %0d done",
                sig_seen_q, fill_seen_q);

  // Shadow parameters change only as a job's load starts
  params_stable: assert property (@(posedge clk) disable iff (!rst_n)
    !load_start |-> $stable(job_params))
    else $error("dmn_job_ctrl_checker: job_params changed outside load_start");

  // Once the completion request is out, only the write's own error acts
  status_after_issue: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_issued_q && !host_events.completion && !host_events.halt |-> $stable(cpl_data))
    else $error("dmn_job_ctrl_checker: completion entry changed after its request");

  flush_after_issue: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_issued_q && job_flush |-> $past(dma_error))
    else $error("dmn_job_ctrl_checker: flush after the completion request (abort %0d)",
                $past(abort_valid));

  // Request handshakes
  desc_req_held: assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid && !desc_req_ready |=> (desc_req_valid && $stable(desc_req_addr)) || job_flush)
    else $error("dmn_job_ctrl_checker: descriptor request dropped or changed");

  cpl_req_held: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_req_valid && !cpl_req_ready |=> (cpl_req_valid && $stable(cpl_req_addr)) || job_flush)
    else $error("dmn_job_ctrl_checker: completion request dropped or changed");

  cpl_data_held: assert property (@(posedge clk) disable iff (!rst_n)
    cpl_data_valid && !cpl_data_ready |=> cpl_data_valid || job_flush)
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

      if (desc_req_valid && !owed_q) begin
        back_to_back_q <= since_completion_q <= 3'(BACK_TO_BACK_GAP);
      end

      if (engine_start) begin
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

  // Abort taken in each phase, and one that comes after the request
`define DMN_ABORT_COVER(phase_name, phase_value) \
  cover_abort_``phase_name : cover property (@(posedge clk) disable iff (!rst_n) \
    abort_take && (host_status.phase == phase_value));

  `DMN_ABORT_COVER(fetch, PHASE_FETCH)
  `DMN_ABORT_COVER(check, PHASE_CHECK)
  `DMN_ABORT_COVER(load, PHASE_LOAD)
  `DMN_ABORT_COVER(sweep, PHASE_SWEEP)
  `DMN_ABORT_COVER(results, PHASE_RESULTS)
  `DMN_ABORT_COVER(drain, PHASE_DRAIN)
  `DMN_ABORT_COVER(complete, PHASE_COMPLETE)
  `DMN_ABORT_COVER(cq_wait, PHASE_CQ_WAIT)

`undef DMN_ABORT_COVER

  cover_abort_after_issue : cover property (@(posedge clk) disable iff (!rst_n)
    abort_hit && cpl_issued_q);

  // Results and queues
  cover_active_above_length : cover property (@(posedge clk) disable iff (!rst_n)
    job_status_ok && (entry.active_count > 16'(job_params.sig_len)));

  cover_back_to_back_length : cover property (@(posedge clk) disable iff (!rst_n)
    engine_start && back_to_back_q && length_seen_q && (job_params.sig_len != last_length_q));

  cover_cq_full : cover property (@(posedge clk) disable iff (!rst_n)
    host_status.phase == PHASE_CQ_WAIT);

  cover_ring_wrap : cover property (@(posedge clk) disable iff (!rst_n)
    (host_status.ring_head.wrap != $past(host_status.ring_head.wrap)) && !$past(ring_reset));

  cover_halt : cover property (@(posedge clk) disable iff (!rst_n) host_events.halt);

endmodule

bind dmn_job_ctrl dmn_job_ctrl_checker u_job_ctrl_checker (.*);
