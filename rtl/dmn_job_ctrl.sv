// Job controller: descriptor ring, job contexts and completion queue
//
// One sequencer per context runs a job from its fetch to its completion. The
// sequencers share the fetch unit, which one context at a time owns, and the
// completion writer, which writes one entry at a time. Here we decide which
// free context fetches next (context 0 when both are free, never while a
// checked job waits for the other context's signature set or banks), which
// waiting context starts its Σ_y fill, and how a completion-write error in
// one context halts every context.
module dmn_job_ctrl
  import dmn_pkg::*;
#(
  parameter int unsigned CONTEXTS = dmn_pkg::CONTEXTS
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  host_cfg_t                     host_cfg,
  input  logic                          ring_reset,
  input  logic                          cq_reset,
  input  logic                          abort_valid,
  input  ring_ptr_t                     abort_ptr,
  input  logic                          halt_clear,
  output logic                          enable_clear,
  output host_status_t                  host_status,
  output host_events_t                  host_events,
  output ctx_status_t [CONTEXTS-1:0]    ctx_status,
  output job_params_t [CONTEXTS-1:0]    ctx_params,
  output job_params_t                   job_params,
  output logic                          sig_load_start,
  output ctx_t                          sig_load_ctx,
  input  logic [CONTEXTS-1:0]           sig_load_done,
  output logic [CONTEXTS-1:0]           fill_start,
  input  logic [CONTEXTS-1:0]           fill_done,
  input  logic [CONTEXTS-1:0]           fill_saturated,
  input  logic [CONTEXTS-1:0]           fill_error,
  output logic [CONTEXTS-1:0]           job_end,
  output logic                          frame_push,
  output logic                          frame_push_drop,
  output ctx_t                          frame_push_ctx,
  output logic [AP_WORD_B_W-1:0]        frame_push_count,
  output logic [CONTEXTS-1:0]           banks_held,
  output logic [CONTEXTS-1:0]           engine_start,
  input  logic [CONTEXTS-1:0]           engine_done,
  input  engine_stats_t [CONTEXTS-1:0]  engine_stats,
  output logic [CONTEXTS-1:0]           results_start,
  input  logic [CONTEXTS-1:0]           results_done,
  input  logic [CONTEXTS-1:0][COUNT_W-1:0] results_active_count,
  input  logic [CONTEXTS-1:0][COUNT_W-1:0] results_list_count,
  input  logic [CONTEXTS-1:0]           results_overflow,
  output logic [CONTEXTS-1:0]           ctx_flush,
  output logic                          desc_req_valid,
  output ctx_t                          desc_req_ctx,
  input  logic                          desc_req_ready,
  output logic [ADDR_W-1:0]             desc_req_addr,
  output logic [BEATS_W-1:0]            desc_req_beats,
  input  logic                          desc_data_valid,
  output logic                          desc_data_ready,
  input  logic [DATA_W-1:0]             desc_data,
  input  logic                          desc_data_last,
  output logic                          cpl_req_valid,
  output ctx_t                          cpl_req_ctx,
  input  logic                          cpl_req_ready,
  output logic [ADDR_W-1:0]             cpl_req_addr,
  output logic [BEATS_W-1:0]            cpl_req_beats,
  output logic                          cpl_data_valid,
  input  logic                          cpl_data_ready,
  output logic [DATA_W-1:0]             cpl_data,
  output logic [STRB_W-1:0]             cpl_strb,
  input  logic                          cpl_wr_idle,
  input  logic [CONTEXTS-1:0]           ctx_wr_idle,
  input  logic [CONTEXTS-1:0]           dma_error,
  input  logic [CONTEXTS-1:0]           dma_idle,
  output logic [CONTEXTS-1:0]           dma_error_clear
);

  // Per-context sequencer signals
  logic        [CONTEXTS-1:0] fetch_grant;
  logic        [CONTEXTS-1:0] other_holds_job;
  logic        [CONTEXTS-1:0] other_same_set;
  logic        [CONTEXTS-1:0] fill_grant;
  logic        [CONTEXTS-1:0] halt_request;
  logic        [CONTEXTS-1:0] holds_job;
  logic        [CONTEXTS-1:0] owns_fetch;
  logic        [CONTEXTS-1:0] set_waiting;
  bank_mask_t  [CONTEXTS-1:0] held_banks;
  bank_mask_t  [CONTEXTS-1:0] other_banks;
  logic        [CONTEXTS-1:0] params_valid;
  logic        [CONTEXTS-1:0] job_failing;
  logic        [CONTEXTS-1:0] fill_request;
  logic        [CONTEXTS-1:0] fill_active;
  job_phase_e  [CONTEXTS-1:0] phase;
  ring_ptr_t   [CONTEXTS-1:0] job_ptr;
  logic        [CONTEXTS-1:0] params_take;
  logic        [CONTEXTS-1:0] fetch_begin;
  logic        [CONTEXTS-1:0] fetch_request;
  logic        [CONTEXTS-1:0] fetch_receive;
  logic        [CONTEXTS-1:0] fetch_check;
  logic        [CONTEXTS-1:0] fetch_abandon;
  logic        [CONTEXTS-1:0] fetch_table;
  logic        [CONTEXTS-1:0] table_receive;
  logic        [CONTEXTS-1:0] cpl_ready;
  logic        [CONTEXTS-1:0] cpl_busy;
  logic        [CONTEXTS-1:0] cpl_issue;
  completion_t [CONTEXTS-1:0] cpl_entry;
  logic        [CONTEXTS-1:0] cpl_req_valid_ctx;
  logic        [CONTEXTS-1:0] cpl_data_valid_ctx;
  logic        [CONTEXTS-1:0] cpl_grant;
  logic        [CONTEXTS-1:0] halt_start;
  logic        [CONTEXTS-1:0] halted;
  logic        [CONTEXTS-1:0] halted_next;
  logic        [CONTEXTS-1:0] job_done;
  logic [CONTEXTS-1:0][31:0]  cycles;
  logic [CONTEXTS-1:0][31:0]  updates;
  logic        [CONTEXTS-1:0] ctx_load_start;
  logic        [CONTEXTS-1:0] ctx_frame_push;
  logic        [CONTEXTS-1:0] ctx_frame_drop;
  logic [CONTEXTS-1:0][AP_WORD_B_W-1:0] ctx_frame_count;

  // Shared fetch unit
  ring_ptr_t   ring_head;
  logic        ring_has_work;
  logic        desc_last_beat;
  logic        desc_legal;
  logic [AP_WORD_B_W-1:0] desc_frames;
  logic        table_last_beat;
  logic        table_legal;
  logic [31:0] desc_tag;
  job_params_t desc_params;
  logic        cq_has_room;

  dmn_job_fetch u_fetch (
    .clk             (clk),
    .rst_n           (rst_n),
    .host_cfg        (host_cfg),
    .ring_reset      (ring_reset),
    .fetch_start     (|fetch_grant),
    .fetch_begin     (|fetch_begin),
    .fetch_request   (|fetch_request),
    .fetch_receive   (|fetch_receive),
    .fetch_check     (|fetch_check),
    .fetch_abandon   (|fetch_abandon),
    .fetch_table     (|fetch_table),
    .table_receive   (|table_receive),
    .ring_has_work   (ring_has_work),
    .ring_head       (ring_head),
    .desc_last_beat  (desc_last_beat),
    .desc_legal      (desc_legal),
    .desc_frames     (desc_frames),
    .table_last_beat (table_last_beat),
    .table_legal     (table_legal),
    .desc_tag        (desc_tag),
    .desc_params     (desc_params),
    .desc_req_valid  (desc_req_valid),
    .desc_req_addr   (desc_req_addr),
    .desc_req_beats  (desc_req_beats),
    .desc_data_valid (desc_data_valid),
    .desc_data_ready (desc_data_ready),
    .desc_data       (desc_data),
    .desc_data_last  (desc_data_last)
  );

  // Fetch decision
  logic fetch_allowed;
  ctx_t fetch_ctx_q;

  assign fetch_allowed = host_cfg.enable && ring_has_work && (owns_fetch == '0)
                      && (set_waiting == '0) && (halted == '0);

  always_comb begin
    fetch_grant = '0;
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      if (fetch_allowed && !holds_job[index] && !halted[index] && (fetch_grant == '0)) begin
        fetch_grant[index] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ctx_q <= '0;
    end else begin
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        if (fetch_grant[index]) begin
          fetch_ctx_q <= ctx_t'(index);
        end
      end
    end
  end

  assign desc_req_ctx = fetch_ctx_q;

  // Context age, signature-set rule, fill order and halt
  ctx_t older_ctx;

  if (CONTEXTS == 1) begin : g_one_context
    logic rules_unused;

    assign rules_unused    = ^{params_valid, job_failing, fill_request, fill_active, halt_start,
                               held_banks};
    assign older_ctx       = '0;
    assign other_holds_job = '0;
    assign other_same_set  = '0;
    assign other_banks     = '0;
    assign fill_grant      = '1;
    assign halt_request    = '0;
  end else begin : g_two_contexts
    ctx_t older_q;

    // The context that fetched first holds the older job
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        older_q <= '0;
      end else if (fetch_grant[0] && holds_job[1]) begin
        older_q <= 1'b1;
      end else if (fetch_grant[1] && holds_job[0]) begin
        older_q <= 1'b0;
      end else if (fetch_grant[0]) begin
        older_q <= 1'b0;
      end else if (fetch_grant[1]) begin
        older_q <= 1'b1;
      end
    end

    assign older_ctx = (holds_job[older_q] || !holds_job[!older_q]) ? older_q : !older_q;

    for (genvar index = 0; index < 2; index++) begin : g_context_rules
      localparam int unsigned OTHER = 1 - index;

      assign other_holds_job[index] = holds_job[OTHER];
      // A job that fails in this cycle flushes its signature load in the
      // next, the cycle our load start would join it, so we wait for it to end
      assign other_same_set[index]  = holds_job[OTHER] && params_valid[OTHER]
                                     && !job_failing[OTHER]
                                     && (ctx_params[OTHER].sig_tag == desc_params.sig_tag)
                                     && (ctx_params[OTHER].sig_base == desc_params.sig_base)
                                     && (ctx_params[OTHER].num_users == desc_params.num_users)
                                     && (ctx_params[OTHER].sig_len == desc_params.sig_len);
      assign halt_request[index]    = halt_start[OTHER];
      assign other_banks[index]     = held_banks[OTHER];
    end

    // One Σ_y fill at a time, context 0 first when both would start at once
    logic request_unused;

    assign fill_grant[0]  = !fill_active[1];
    assign fill_grant[1]  = !fill_active[0] && !fill_request[0];
    assign request_unused = fill_request[1];
  end

  // A halt clear acts only once every context has halted. A context that
  // halted from idle must not start a job while the other still drains its
  // failed completion write, or the engine would never reach the halt.
  logic halt_release;

  assign halt_release = halt_clear && (halted == '1);

  // Context sequencers
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_context
    dmn_job_seq #(
        .CTX(index)
    ) u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fetch_grant          (fetch_grant[index]),
      .ring_head            (ring_head),
      .desc_req_ready       (desc_req_ready),
      .desc_last_beat       (desc_last_beat),
      .desc_legal           (desc_legal),
      .desc_frames          (desc_frames),
      .table_last_beat      (table_last_beat),
      .table_legal          (table_legal),
      .desc_tag             (desc_tag),
      .desc_params          (desc_params),
      .other_holds_job      (other_holds_job[index]),
      .other_same_set       (other_same_set[index]),
      .other_banks          (other_banks[index]),
      .fill_grant           (fill_grant[index]),
      .abort_valid          (abort_valid),
      .abort_ptr            (abort_ptr),
      .halt_request         (halt_request[index]),
      .halt_clear           (halt_release),
      .sig_load_done        (sig_load_done[index]),
      .fill_done            (fill_done[index]),
      .fill_saturated       (fill_saturated[index]),
      .fill_error           (fill_error[index]),
      .engine_done          (engine_done[index]),
      .engine_stats         (engine_stats[index]),
      .results_done         (results_done[index]),
      .results_active_count (results_active_count[index]),
      .results_list_count   (results_list_count[index]),
      .results_overflow     (results_overflow[index]),
      .wr_idle              (ctx_wr_idle[index]),
      .dma_error            (dma_error[index]),
      .dma_idle             (dma_idle[index]),
      .cq_has_room          (cq_has_room),
      .cpl_grant            (cpl_grant[index]),
      .cpl_req_ready        (cpl_req_ready),
      .cpl_data_ready       (cpl_data_ready),
      .cpl_wr_idle          (cpl_wr_idle),
      .holds_job            (holds_job[index]),
      .owns_fetch           (owns_fetch[index]),
      .set_waiting          (set_waiting[index]),
      .held_banks           (held_banks[index]),
      .params_valid         (params_valid[index]),
      .job_failing          (job_failing[index]),
      .fill_request         (fill_request[index]),
      .fill_active          (fill_active[index]),
      .phase                (phase[index]),
      .job_ptr              (job_ptr[index]),
      .params               (ctx_params[index]),
      .params_take          (params_take[index]),
      .fetch_begin          (fetch_begin[index]),
      .fetch_request        (fetch_request[index]),
      .fetch_receive        (fetch_receive[index]),
      .fetch_check          (fetch_check[index]),
      .fetch_abandon        (fetch_abandon[index]),
      .fetch_table          (fetch_table[index]),
      .table_receive        (table_receive[index]),
      .cpl_ready            (cpl_ready[index]),
      .cpl_busy             (cpl_busy[index]),
      .cpl_issue            (cpl_issue[index]),
      .cpl_entry            (cpl_entry[index]),
      .cpl_req_valid        (cpl_req_valid_ctx[index]),
      .cpl_data_valid       (cpl_data_valid_ctx[index]),
      .halt_start           (halt_start[index]),
      .halted               (halted[index]),
      .halted_next          (halted_next[index]),
      .job_done             (job_done[index]),
      .cycles               (cycles[index]),
      .sig_load_start       (ctx_load_start[index]),
      .fill_start           (fill_start[index]),
      .engine_start         (engine_start[index]),
      .results_start        (results_start[index]),
      .job_flush            (ctx_flush[index]),
      .job_end              (job_end[index]),
      .dma_error_clear      (dma_error_clear[index]),
      .frame_push           (ctx_frame_push[index]),
      .frame_push_drop      (ctx_frame_drop[index]),
      .frame_push_count     (ctx_frame_count[index])
    );

    assign banks_held[index] = held_banks[index] != '0;

    assign updates[index] = engine_stats[index].updates;
    assign ctx_status[index].busy    = holds_job[index];
    assign ctx_status[index].phase   = phase[index];
    assign ctx_status[index].job_ptr = job_ptr[index];
  end

  // Completion writer
  logic halt_enter;
  ctx_t cpl_ctx_q;

  assign halt_enter = (halted_next == '1) && (halted != '1);

  dmn_job_cpl #(
      .CONTEXTS(CONTEXTS)
  ) u_cpl (
    .clk                (clk),
    .rst_n              (rst_n),
    .host_cfg           (host_cfg),
    .cq_reset           (cq_reset),
    .cpl_ready          (cpl_ready),
    .cpl_busy           (cpl_busy),
    .cpl_issue          (cpl_issue),
    .cpl_entry          (cpl_entry),
    .cpl_req_valid_ctx  (cpl_req_valid_ctx),
    .cpl_data_valid_ctx (cpl_data_valid_ctx),
    .job_done           (job_done),
    .cycles             (cycles),
    .updates            (updates),
    .older_ctx          (older_ctx),
    .halt_enter         (halt_enter),
    .cq_has_room        (cq_has_room),
    .cpl_grant          (cpl_grant),
    .cq_tail            (host_status.cq_tail),
    .last_cycles        (host_status.last_cycles),
    .last_updates       (host_status.last_updates),
    .last_sweeps        (host_status.last_sweeps),
    .host_events        (host_events),
    .cpl_req_valid      (cpl_req_valid),
    .cpl_req_addr       (cpl_req_addr),
    .cpl_req_beats      (cpl_req_beats),
    .cpl_data_valid     (cpl_data_valid),
    .cpl_data           (cpl_data),
    .cpl_strb           (cpl_strb)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_ctx_q <= '0;
    end else begin
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        if (cpl_issue[index]) begin
          cpl_ctx_q <= ctx_t'(index);
        end
      end
    end
  end

  assign cpl_req_ctx = cpl_ctx_q;

  // Signature loads, one context at a time by construction
  always_comb begin
    sig_load_start = 1'b0;
    sig_load_ctx   = '0;
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      if (ctx_load_start[index]) begin
        sig_load_start = 1'b1;
        sig_load_ctx   = ctx_t'(index);
      end
    end
  end

  // Frame owners, pushed by the fetch owner in ring order
  assign frame_push      = |ctx_frame_push;
  assign frame_push_drop = |ctx_frame_drop;

  always_comb begin
    frame_push_ctx   = '0;
    frame_push_count = '0;
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      if (ctx_frame_push[index]) begin
        frame_push_ctx   = ctx_t'(index);
        frame_push_count = ctx_frame_count[index];
      end
    end
  end

  // Shadow parameters of the job that passed its check last
  ctx_t checked_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_ctx_q <= '0;
    end else begin
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        if (params_take[index]) begin
          checked_ctx_q <= ctx_t'(index);
        end
      end
    end
  end

  assign job_params = ctx_params[checked_ctx_q];

  // Halt enable clear, one cycle after every context has halted
  logic ctrl_enable_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_clear_q <= 1'b0;
    end else begin
      ctrl_enable_clear_q <= halt_enter;
    end
  end

  assign enable_clear = ctrl_enable_clear_q;

  // Status
  assign host_status.busy      = (holds_job != '0);
  assign host_status.halted    = (halted == '1);
  assign host_status.phase     = phase[older_ctx];
  assign host_status.ring_head = ring_head;

endmodule
