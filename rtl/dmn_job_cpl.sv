// Completion writer, shared by the job contexts
//
// We own the completion queue's tail and write one entry at a time. Among the
// contexts whose job has ended, the one that ended first is granted, and the
// older descriptor when both ended in the same cycle. The tail, the interrupt
// events and the figures of the last job advance when the entry's write
// response has arrived.
module dmn_job_cpl
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  host_cfg_t                         host_cfg,
  input  logic                              cq_reset,
  input  logic [CONTEXTS-1:0]               cpl_ready,
  input  logic [CONTEXTS-1:0]               cpl_busy,
  input  logic [CONTEXTS-1:0]               cpl_issue,
  input  completion_t [CONTEXTS-1:0]        cpl_entry,
  input  logic [CONTEXTS-1:0]               cpl_req_valid_ctx,
  input  logic [CONTEXTS-1:0]               cpl_data_valid_ctx,
  input  logic [CONTEXTS-1:0]               job_done,
  input  logic [CONTEXTS-1:0][31:0]         cycles,
  input  logic [CONTEXTS-1:0][31:0]         updates,
  input  ctx_t                              older_ctx,
  input  logic                              halt_enter,
  output logic                              cq_has_room,
  output logic [CONTEXTS-1:0]               cpl_grant,
  output ring_ptr_t                         cq_tail,
  output logic [31:0]                       last_cycles,
  output logic [31:0]                       last_updates,
  output logic [SWEEP_W-1:0]                last_sweeps,
  output host_events_t                      host_events,
  output logic                              cpl_req_valid,
  output logic [ADDR_W-1:0]                 cpl_req_addr,
  output logic [BEATS_W-1:0]                cpl_req_beats,
  output logic                              cpl_data_valid,
  output logic [DATA_W-1:0]                 cpl_data,
  output logic [STRB_W-1:0]                 cpl_strb
);

  ring_ptr_t cpl_cq_tail_q;

  // A zero size is outside the legal range. We treat such a queue as full
  // rather than let the tail run past it.
  assign cq_has_room = (host_cfg.cq_size != '0)
                    && !((cpl_cq_tail_q.index == host_cfg.cq_head.index)
                      && (cpl_cq_tail_q.wrap != host_cfg.cq_head.wrap));
  assign cq_tail = cpl_cq_tail_q;

  // Grant
  logic writer_free;
  ctx_t grant_ctx;
  logic grant_any;

  assign writer_free = (cpl_busy == '0);

  if (CONTEXTS == 1) begin : g_one_context
    ctx_t older_unused;

    assign grant_any    = cpl_ready[0];
    assign grant_ctx    = '0;
    assign older_unused = older_ctx;
  end else begin : g_two_contexts
    ctx_t cpl_first_q;
    logic both_ready;

    // cpl_first_q names the context that has waited longer when both are
    // ready. A context that becomes ready while the other already waits
    // comes second; both in one cycle go in descriptor order.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cpl_first_q <= '0;
      end else if (cpl_ready[0] && !cpl_ready[1]) begin
        cpl_first_q <= 1'b0;
      end else if (cpl_ready[1] && !cpl_ready[0]) begin
        cpl_first_q <= 1'b1;
      end else if (!cpl_ready[0] && !cpl_ready[1]) begin
        cpl_first_q <= older_ctx;
      end
    end

    assign both_ready = cpl_ready[0] && cpl_ready[1];
    assign grant_any  = cpl_ready[0] || cpl_ready[1];
    assign grant_ctx  = both_ready ? cpl_first_q : ctx_t'(cpl_ready[1]);
  end

  always_comb begin
    cpl_grant = '0;
    if (grant_any && writer_free && cq_has_room) begin
      cpl_grant[grant_ctx] = 1'b1;
    end
  end

  // Entry and address, taken when the job's write is issued
  completion_t cpl_entry_q;
  logic [ADDR_W-1:0] cpl_addr_q;
  completion_t issue_entry;
  logic        issue_any;
  logic        done_any;
  ctx_t        done_ctx;

  always_comb begin
    issue_entry = '0;
    issue_any   = 1'b0;
    done_any    = 1'b0;
    done_ctx    = '0;
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      if (cpl_issue[index]) begin
        issue_entry = cpl_entry[index];
        issue_any   = 1'b1;
      end
      if (job_done[index]) begin
        done_any = 1'b1;
        done_ctx = ctx_t'(index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_entry_q <= '0;
    end else if (issue_any) begin
      cpl_entry_q <= issue_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_addr_q <= '0;
    end else if (issue_any) begin
      cpl_addr_q <= host_cfg.cq_base + (ADDR_W'(cpl_cq_tail_q.index) << 4);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_cq_tail_q <= '0;
    end else if (cq_reset) begin
      cpl_cq_tail_q <= '0;
    end else if (done_any) begin
      cpl_cq_tail_q <= ring_next(cpl_cq_tail_q, host_cfg.cq_size);
    end
  end

  assign cpl_req_valid  = |cpl_req_valid_ctx;
  assign cpl_req_addr   = cpl_addr_q;
  assign cpl_req_beats  = BEATS_W'(1);
  assign cpl_data_valid = |cpl_data_valid_ctx;
  assign cpl_data       = cpl_entry_q;
  assign cpl_strb       = '1;

  // Figures of the last completed job
  logic [31:0]        cpl_last_cycles_q;
  logic [31:0]        cpl_last_updates_q;
  logic [SWEEP_W-1:0] cpl_last_sweeps_q;
  logic               cpl_ok;

  assign cpl_ok = (cpl_entry_q.status == STATUS_OK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_last_cycles_q  <= '0;
      cpl_last_updates_q <= '0;
      cpl_last_sweeps_q  <= '0;
    end else if (done_any) begin
      cpl_last_cycles_q  <= cycles[done_ctx];
      cpl_last_updates_q <= cpl_ok ? updates[done_ctx] : '0;
      cpl_last_sweeps_q  <= cpl_entry_q.sweeps;
    end
  end

  assign last_cycles  = cpl_last_cycles_q;
  assign last_updates = cpl_last_updates_q;
  assign last_sweeps  = cpl_last_sweeps_q;

  // Host events, one cycle each
  host_events_t cpl_events_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_events_q <= '0;
    end else begin
      cpl_events_q.completion   <= done_any;
      cpl_events_q.halt         <= halt_enter;
      cpl_events_q.param_error  <= done_any && (cpl_entry_q.status == STATUS_PARAM_ERROR);
      cpl_events_q.bus_error    <= done_any && (cpl_entry_q.status == STATUS_BUS_ERROR);
      cpl_events_q.aborted      <= done_any && (cpl_entry_q.status == STATUS_ABORTED);
      cpl_events_q.stream_error <= done_any && (cpl_entry_q.status == STATUS_STREAM_ERROR);
      cpl_events_q.flags        <= done_any ? cpl_entry_q.flags : '0;
    end
  end

  assign host_events = cpl_events_q;

  logic unused_inputs;
  assign unused_inputs = ^{host_cfg.enable, host_cfg.stream_enable, host_cfg.ring_base,
                           host_cfg.ring_size, host_cfg.ring_tail};

endmodule
