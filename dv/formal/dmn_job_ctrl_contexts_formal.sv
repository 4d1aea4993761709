// Job controller with two contexts: fetch rules, aborts, completions, banks and their bound
module dmn_job_ctrl_contexts_formal
  import dmn_pkg::*;
#(
  parameter int unsigned WAIT_MAX = 2
) (
  input logic                clk,

  // Host
  input logic                host_enable,
  input logic                host_push,
  input logic                host_pop,
  input logic                halt_clear,
  input logic                abort_valid,
  input ring_ptr_t           abort_ptr,
  input logic                desc_legal_pick,
  input logic                desc_set_pick,
  input logic [2:0]          desc_aps_pick,
  input logic                table_legal_pick,

  // Units
  input logic                sig_resident,
  input logic                sig_end,
  input logic [1:0]          fill_done,
  input logic [1:0]          fill_error,
  input logic [1:0]          engine_done,
  input logic [1:0]          results_done,
  input logic [1:0]          ctx_wr_idle,
  input logic [1:0]          ctx_rd_idle,

  // DMA
  input logic                desc_req_ready,
  input logic                desc_data_valid,
  input logic                cpl_req_ready,
  input logic                cpl_data_ready,
  input logic                cpl_response,
  input logic [1:0]          bus_error
);

  localparam int unsigned CONTEXTS = 2;
  localparam int unsigned RING_SIZE = 4;
  localparam int unsigned CQ_SIZE = 2;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Host: a ring of four descriptors and a queue of two entries. Software
  // only appends to the ring and frees written queue entries.
  ring_ptr_t host_tail_q;
  ring_ptr_t host_cq_head_q;
  host_cfg_t host_cfg;

  always_comb begin
    host_cfg           = '0;
    host_cfg.enable    = host_enable;
    host_cfg.ring_size = RING_IDX_W'(RING_SIZE);
    host_cfg.ring_tail = host_tail_q;
    host_cfg.cq_size   = RING_IDX_W'(CQ_SIZE);
    host_cfg.cq_head   = host_cq_head_q;
  end

  // Job controller
  logic                          enable_clear;
  host_status_t                  host_status;
  host_events_t                  host_events;
  ctx_status_t [CONTEXTS-1:0]    ctx_status;
  job_params_t [CONTEXTS-1:0]    ctx_params;
  job_params_t                   job_params;
  logic                          sig_load_start;
  ctx_t                          sig_load_ctx;
  logic [CONTEXTS-1:0]           sig_load_done;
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
  logic [DATA_W-1:0]             desc_data;
  logic                          cpl_req_valid;
  ctx_t                          cpl_req_ctx;
  logic [ADDR_W-1:0]             cpl_req_addr;
  logic [BEATS_W-1:0]            cpl_req_beats;
  logic                          cpl_data_valid;
  logic [DATA_W-1:0]             cpl_data;
  logic [STRB_W-1:0]             cpl_strb;
  logic                          cpl_wr_idle;
  logic [CONTEXTS-1:0]           dma_error;
  logic [CONTEXTS-1:0]           dma_idle;
  logic [CONTEXTS-1:0]           dma_error_clear;
  logic [AP_WORD_B_W-1:0]        frame_push_count;
  logic [CONTEXTS-1:0]           banks_held;

  dmn_job_ctrl #(
      .CONTEXTS(CONTEXTS)
  ) u_job_ctrl (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_cfg             (host_cfg),
    .ring_reset           (1'b0),
    .cq_reset             (1'b0),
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
    .fill_saturated       ('0),
    .fill_error           (fill_error),
    .job_end              (job_end),
    .frame_push           (frame_push),
    .frame_push_drop      (frame_push_drop),
    .frame_push_ctx       (frame_push_ctx),
    .frame_push_count     (frame_push_count),
    .banks_held           (banks_held),
    .engine_start         (engine_start),
    .engine_done          (engine_done),
    .engine_stats         ('0),
    .results_start        (results_start),
    .results_done         (results_done),
    .results_active_count ('0),
    .results_list_count   ('0),
    .results_overflow     ('0),
    .ctx_flush            (ctx_flush),
    .desc_req_valid       (desc_req_valid),
    .desc_req_ctx         (desc_req_ctx),
    .desc_req_ready       (desc_req_ready),
    .desc_req_addr        (desc_req_addr),
    .desc_req_beats       (desc_req_beats),
    .desc_data_valid      (desc_data_valid),
    .desc_data_ready      (desc_data_ready),
    .desc_data            (desc_data),
    .desc_data_last       (1'b0),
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

  // Ring and queue pointers of the host
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_tail_q    <= '0;
      host_cq_head_q <= '0;
    end else begin
      if (host_push) begin
        host_tail_q <= ring_next(host_tail_q, RING_IDX_W'(RING_SIZE));
      end
      if (host_pop) begin
        host_cq_head_q <= ring_next(host_cq_head_q, RING_IDX_W'(CQ_SIZE));
      end
    end
  end

  function automatic logic [3:0] ring_used(ring_ptr_t tail, ring_ptr_t head, int unsigned size);
    logic [3:0] tail_pos;
    logic [3:0] head_pos;
    tail_pos = 4'(tail.index) + (tail.wrap ? 4'(size) : 4'd0);
    head_pos = 4'(head.index) + (head.wrap ? 4'(size) : 4'd0);
    return (tail_pos >= head_pos) ? tail_pos - head_pos : tail_pos + 4'(2 * size) - head_pos;
  endfunction

  always_comb begin
    if (host_push) begin
      assume (ring_used(host_tail_q, host_status.ring_head, RING_SIZE) < 4'(RING_SIZE));
    end
    if (host_pop) begin
      assume (host_cq_head_q != host_status.cq_tail);
    end
    assume ((abort_ptr.index < RING_IDX_W'(RING_SIZE)) || !abort_valid);
  end

  // Descriptor read: four beats of one of two signature sets, legal or not.
  // With CTX_BANKS a descriptor may name an AP table of B = 1 to 7 records
  // at TABLE_ADDR, each record legal or not as picked at the table request;
  // without it every job is ordinary.
  localparam logic [ADDR_W-1:0] TABLE_ADDR = 32'h0000_1000;

  logic [3:0] desc_beats_q;
  ctx_t       desc_ctx_q;
  logic       desc_legal_q;
  logic       desc_set_q;
  logic [2:0] desc_aps_q;
  logic       table_q;
  logic       table_legal_q;
  logic [3:0] table_beat_q;
  desc_t      desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_beats_q  <= '0;
      desc_ctx_q    <= '0;
      desc_legal_q  <= 1'b0;
      desc_set_q    <= 1'b0;
      desc_aps_q    <= '0;
      table_q       <= 1'b0;
      table_legal_q <= 1'b0;
      table_beat_q  <= '0;
    end else if (desc_req_valid && desc_req_ready) begin
      desc_ctx_q   <= desc_req_ctx;
      table_beat_q <= '0;
`ifdef CTX_BANKS
      if (desc_req_addr == TABLE_ADDR) begin
`else
      if (1'b0) begin
`endif
        desc_beats_q  <= 4'(desc_req_beats);
        table_q       <= 1'b1;
        table_legal_q <= table_legal_pick;
      end else begin
        desc_beats_q <= 4'(DESC_BEATS);
        table_q      <= 1'b0;
        desc_legal_q <= desc_legal_pick;
        desc_set_q   <= desc_set_pick;
`ifdef CTX_BANKS
        desc_aps_q   <= desc_aps_pick;
`else
        desc_aps_q   <= '0;
`endif
      end
    end else if (ctx_flush[desc_ctx_q]) begin
      desc_beats_q <= '0;
    end else if (desc_data_valid) begin
      desc_beats_q <= desc_beats_q - 1'b1;
      table_beat_q <= table_beat_q + 1'b1;
    end
  end

  // Every record the same: M = 16, 1/σ² = 1, ω = 1.0 or, in an illegal
  // table, zero
  logic [DATA_W-1:0] table_data;

  always_comb begin
    table_data = '0;
    if (table_beat_q >= 4'd2) begin
      if (!table_beat_q[0]) begin
        table_data[15:0]  = 16'(M_MIN);
        table_data[63:32] = 32'd1;
        table_data[79:64] = table_legal_q ? WEIGHT_ONE : '0;
      end else begin
        table_data[63:32] = 32'd64;
      end
    end
  end

  always_comb begin
    desc              = '0;
    desc.num_users    = desc_legal_q ? 16'(K_MIN) : '0;
    desc.sig_len      = 8'(L_MIN);
    desc.sweep_limit  = 8'd1;
    desc.num_antennas = 16'(M_MIN);
    desc.inv_sigma2   = 32'd1;
    desc.sig_tag      = 32'(desc_set_q);
    desc.sy_pitch     = 32'd64;
    desc.ap_word      = (desc_aps_q == '0) ? '0 : (TABLE_ADDR | 32'(desc_aps_q));
  end

  always_comb begin
    if (table_q) begin
      desc_data = table_data;
    end else begin
      unique case (desc_beats_q)
        4'd4: desc_data = desc[0+:DATA_W];
        4'd3: desc_data = desc[DATA_W+:DATA_W];
        4'd2: desc_data = desc[2*DATA_W+:DATA_W];
        default: desc_data = desc[3*DATA_W+:DATA_W];
      endcase
    end
  end

  always_comb begin
    if (desc_data_valid) begin
      assume ((desc_beats_q != '0) && !ctx_flush[desc_ctx_q]);
    end
  end

  // Completion write, one at a time. A flush drops a request whose data
  // never came, as the DMA does.
  logic cpl_req_taken_q;
  logic cpl_data_taken_q;
  ctx_t cpl_ctx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_req_taken_q  <= 1'b0;
      cpl_data_taken_q <= 1'b0;
      cpl_ctx_q        <= '0;
    end else begin
      if (cpl_req_valid && cpl_req_ready) begin
        cpl_req_taken_q <= 1'b1;
        cpl_ctx_q       <= cpl_req_ctx;
      end else if ((cpl_response && cpl_data_taken_q)
                   || (ctx_flush[cpl_ctx_q] && !cpl_data_taken_q)) begin
        cpl_req_taken_q <= 1'b0;
      end
      if (cpl_data_valid && cpl_data_ready) begin
        cpl_data_taken_q <= 1'b1;
      end else if (cpl_response) begin
        cpl_data_taken_q <= 1'b0;
      end
    end
  end

  assign cpl_wr_idle = !cpl_req_taken_q;

  always_comb begin
    if (cpl_response) begin
      assume (cpl_data_taken_q);
    end
  end

  // Transfers and error flags of each context. An error response comes
  // only to a context with a transfer outstanding.
  logic [CONTEXTS-1:0] dma_error_q;
  logic [CONTEXTS-1:0] transfers;

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_dma
    assign transfers[index] = ((desc_beats_q != '0) && (desc_ctx_q == ctx_t'(index)))
                           || (cpl_req_taken_q && (cpl_ctx_q == ctx_t'(index)))
                           || !ctx_wr_idle[index] || !ctx_rd_idle[index];
    assign dma_idle[index] = !transfers[index];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dma_error_q[index] <= 1'b0;
      end else if (bus_error[index]) begin
        dma_error_q[index] <= 1'b1;
      end else if (dma_error_clear[index]) begin
        dma_error_q[index] <= 1'b0;
      end
    end

    always_comb begin
      if (bus_error[index]) begin
        assume (transfers[index]);
      end
    end
  end

  assign dma_error = dma_error_q;

  // Signature store. A load start is answered at once when the set is
  // resident, starts a load when none runs, or joins the load in progress.
  // The load answers every context on it. When the loading context is
  // flushed, the load starts again for a context still on it.
  logic                sig_busy_q;
  ctx_t                sig_loader_q;
  logic [CONTEXTS-1:0] sig_on_load_q;
  logic [CONTEXTS-1:0] sig_done_q;
  logic                sig_restart;

  assign sig_restart = sig_busy_q && ctx_flush[sig_loader_q]
                    && sig_on_load_q[!sig_loader_q] && !ctx_flush[!sig_loader_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sig_busy_q    <= 1'b0;
      sig_loader_q  <= '0;
      sig_on_load_q <= '0;
      sig_done_q    <= '0;
    end else begin
      sig_done_q <= '0;
      if (sig_busy_q && sig_end) begin
        sig_busy_q    <= 1'b0;
        sig_on_load_q <= '0;
        sig_done_q    <= sig_on_load_q & ~ctx_flush;
      end else if (sig_restart) begin
        sig_loader_q                <= !sig_loader_q;
        sig_on_load_q[sig_loader_q] <= 1'b0;
      end else if (sig_busy_q && ctx_flush[sig_loader_q]) begin
        sig_busy_q    <= 1'b0;
        sig_on_load_q <= '0;
      end else begin
        sig_on_load_q <= sig_on_load_q & ~ctx_flush;
      end

      if (sig_load_start && !ctx_flush[sig_load_ctx]) begin
        if (sig_busy_q) begin
          sig_on_load_q[sig_load_ctx] <= 1'b1;
        end else if (sig_resident) begin
          sig_done_q[sig_load_ctx] <= 1'b1;
        end else begin
          sig_busy_q                  <= 1'b1;
          sig_loader_q                <= sig_load_ctx;
          sig_on_load_q[sig_load_ctx] <= 1'b1;
        end
      end
    end
  end

  assign sig_load_done = sig_done_q;

  always_comb begin
    if (sig_end) begin
      assume (sig_busy_q && !ctx_flush[sig_loader_q] && !sig_load_start);
    end
  end

  // Fill, engine and result phase of each context, each answered only after
  // its start and not after a flush
  logic [CONTEXTS-1:0] fill_running_q;
  logic [CONTEXTS-1:0] engine_running_q;
  logic [CONTEXTS-1:0] results_running_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_running_q    <= '0;
      engine_running_q  <= '0;
      results_running_q <= '0;
    end else begin
      fill_running_q    <= (fill_running_q | fill_start) & ~fill_done & ~ctx_flush;
      engine_running_q  <= (engine_running_q | engine_start) & ~engine_done & ~ctx_flush;
      results_running_q <= (results_running_q | results_start) & ~results_done & ~ctx_flush;
    end
  end

  always_comb begin
    assume ((fill_done & ~fill_running_q) == '0);
    assume ((fill_error & ~fill_running_q) == '0);
    assume ((fill_done & ctx_flush) == '0);
    assume ((engine_done & ~engine_running_q) == '0);
    assume ((engine_done & ctx_flush) == '0);
    assume ((results_done & ~results_running_q) == '0);
    assume ((results_done & ctx_flush) == '0);
  end

  // Sequencer state of each context
  typedef enum logic [4:0] {
    SEQ_IDLE,
    SEQ_START,
    SEQ_FETCH_REQ,
    SEQ_FETCH_DATA,
    SEQ_CHECK,
    SEQ_DECIDE,
    SEQ_SET_WAIT,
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

  seq_state_e [CONTEXTS-1:0] seq_state;
  status_e [CONTEXTS-1:0]    seq_status;
  logic [CONTEXTS-1:0]       running;
  logic [CONTEXTS-1:0]       failed;
  logic [CONTEXTS-1:0]       abort_names;

  logic [CONTEXTS-1:0]       cpl_open;

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_view
    assign cpl_open[index]    = seq_state[index] inside {SEQ_CPL_REQ, SEQ_CPL_DATA, SEQ_CPL_WAIT,
                                                         SEQ_CPL_SETTLE};
    assign seq_state[index]   = seq_state_e'(u_job_ctrl.g_context[index].u_seq.seq_state_q);
    assign seq_status[index]  = u_job_ctrl.g_context[index].u_seq.seq_status_q;
    assign running[index]     = u_job_ctrl.g_context[index].u_seq.job_running;
    assign failed[index]      = u_job_ctrl.g_context[index].u_seq.job_failed;
    assign abort_names[index] = abort_valid && (abort_ptr == u_job_ctrl.job_ptr[index]);
  end

  // Scoreboard of each context's fetched descriptor. It opens at the
  // descriptor request and ends at the completion's answer or at a halt.
  logic [CONTEXTS-1:0]      owed_q;
  ring_ptr_t [CONTEXTS-1:0] owed_ptr_q;
  logic [CONTEXTS-1:0]      named_q;
  logic [CONTEXTS-1:0]      failed_q;
  logic [CONTEXTS-1:0]      fetch_new;
  logic [CONTEXTS-1:0]      job_open;
  ring_ptr_t [CONTEXTS-1:0] job_ptr;
  logic [CONTEXTS-1:0]      ends;
  logic                     desc_open_q;

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_score
    assign fetch_new[index] = desc_req_valid && !desc_open_q && (desc_req_ctx == ctx_t'(index));
    assign job_open[index]  = owed_q[index] || fetch_new[index];
    assign job_ptr[index]   = owed_q[index] ? owed_ptr_q[index] : host_status.ring_head;
    assign ends[index]      = u_job_ctrl.job_done[index]
                           || (u_job_ctrl.holds_job[index] && u_job_ctrl.halted_next[index]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owed_q[index]     <= 1'b0;
        owed_ptr_q[index] <= '0;
        named_q[index]    <= 1'b0;
        failed_q[index]   <= 1'b0;
      end else begin
        if (fetch_new[index]) begin
          owed_q[index]     <= 1'b1;
          owed_ptr_q[index] <= host_status.ring_head;
          named_q[index]    <= 1'b0;
          failed_q[index]   <= 1'b0;
        end else if (ends[index]) begin
          owed_q[index] <= 1'b0;
        end
        if (job_open[index] && abort_valid && (abort_ptr == job_ptr[index])) begin
          named_q[index] <= 1'b1;
        end
        if (job_open[index] && (dma_error[index] || fill_error[index])) begin
          failed_q[index] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_open_q <= 1'b0;
    end else if (desc_req_valid) begin
      desc_open_q <= 1'b1;
    end else if (u_job_ctrl.owns_fetch == '0) begin
      desc_open_q <= 1'b0;
    end
  end

  // Rules of fetch and completion
`ifdef CTX_FETCH
  ring_ptr_t           fetch_next_q;
  logic [CONTEXTS-1:0] ready_q;

  function automatic logic same_set(job_params_t first, job_params_t second);
    return (first.sig_tag == second.sig_tag) && (first.sig_base == second.sig_base)
        && (first.num_users == second.num_users) && (first.sig_len == second.sig_len);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= u_job_ctrl.cpl_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_next_q <= '0;
    end else if (fetch_new != '0) begin
      fetch_next_q <= ring_next(host_status.ring_head, RING_IDX_W'(RING_SIZE));
    end
  end

  always_comb begin
    if (rst_n) begin
      one_fetch_owner : assert (u_job_ctrl.owns_fetch != 2'b11);
      no_fetch_in_set_wait : assert ((u_job_ctrl.fetch_grant == '0)
                                     || (u_job_ctrl.set_waiting == '0));
      no_request_in_set_wait : assert ((fetch_new == '0) || (u_job_ctrl.set_waiting == '0));
      if (fetch_new != '0) begin
        fetch_in_ring_order : assert (host_status.ring_head == fetch_next_q);
      end
      one_fill : assert (u_job_ctrl.fill_active != 2'b11);
      if ((seq_state[0] inside {SEQ_LOAD, SEQ_SWEEP}) && (seq_state[1] inside {SEQ_LOAD, SEQ_SWEEP}))
      begin
        shared_set : assert (same_set(ctx_params[0], ctx_params[1]));
      end
      if ((u_job_ctrl.cpl_ready == '1) && (ready_q == '0) && (u_job_ctrl.cpl_grant != '0)) begin
        tie_to_older : assert (u_job_ctrl.cpl_grant[u_job_ctrl.older_ctx]);
      end
    end
  end

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_fetch
    always_comb begin
      if (rst_n) begin
        if (fetch_new[index]) begin
          fetch_while_owed : assert (!owed_q[index]);
        end
        if (u_job_ctrl.cpl_issue[index]) begin
          completion_owed : assert (owed_q[index]);
          completion_pointer : assert (u_job_ctrl.cpl_entry[index].desc_index
                                       == owed_ptr_q[index].index);
          completion_wrap : assert (u_job_ctrl.cpl_entry[index].desc_wrap
                                    == 8'(owed_ptr_q[index].wrap));
        end
        if (u_job_ctrl.job_done[index]) begin
          done_owed : assert (owed_q[index]);
        end
      end
    end
  end
`endif

  // Banks: none held by both contexts, each context's held from its load
  // to its job's end, and B frames pushed by a job that passes its check
`ifdef CTX_BANKS
  logic [CONTEXTS-1:0] banks_held_q;
  logic                halting_q;

  always_ff @(posedge clk) begin
    banks_held_q <= rst_n ? banks_held : '0;
    halting_q    <= rst_n && (u_job_ctrl.halt_start != '0);
  end

  always_comb begin
    if (rst_n) begin
      banks_apart : assert ((u_job_ctrl.held_banks[0] & u_job_ctrl.held_banks[1]) == '0);
      if (frame_push && !frame_push_drop) begin
        frames_of_job : assert ((32'(frame_push_count) == ((desc_aps_q == '0) ? 1 : 32'(desc_aps_q)))
                                && (desc_aps_q <= 3'(NBANKS)));
      end
    end
  end

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_banks
    bank_mask_t expected_banks;

    always_comb begin
      expected_banks = '0;
      for (int unsigned ap = 0; ap < NBANKS; ap++) begin
        if ((ap == 0) || (ap < 32'(ctx_params[index].num_aps))) begin
          expected_banks[job_bank(ctx_t'(index), AP_BANK_W'(ap))] = 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        banks_of_job : assert (u_job_ctrl.held_banks[index]
                               == (banks_held[index] ? expected_banks : '0));
        if (banks_held_q[index] && !banks_held[index]) begin
          released_at_end : assert (job_end[index] || halting_q);
        end
        if (job_end[index]) begin
          free_after_end : assert (!banks_held[index]);
        end
        if (fill_start[index] || engine_start[index]
            || (sig_load_start && (sig_load_ctx == ctx_t'(index)))) begin
          banks_before_load : assert (banks_held[index]);
        end
      end
    end
  end
`endif

  // An abort acts on the job it names, in whichever context holds it, and
  // only on that job
`ifdef CTX_ABORT
  logic [CONTEXTS-1:0] abort_acts_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_acts_q <= '0;
    end else begin
      abort_acts_q <= abort_names & running & ~failed & ~u_job_ctrl.halt_request;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover_abort_set_wait : cover ((abort_names & running & ~failed & u_job_ctrl.set_waiting)
                                    != '0);
    end
  end

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_abort
    always_comb begin
      if (rst_n) begin
        if (ctx_flush[index] && (seq_state[index] != SEQ_HALT_FLUSH)) begin
          flush_named_or_failed : assert (named_q[index] || failed_q[index]);
        end
        if (u_job_ctrl.cpl_issue[index]
            && (u_job_ctrl.cpl_entry[index].status == STATUS_ABORTED)) begin
          aborted_named : assert (named_q[index]);
        end
        if (abort_acts_q[index]) begin
          abort_flushes : assert (ctx_flush[index] && (seq_status[index] == STATUS_ABORTED));
        end
        if (owed_q[index]) begin
          job_pointer : assert (owed_ptr_q[index] == u_job_ctrl.job_ptr[index]);
        end
      end
    end
  end
`endif

`ifdef CTX_COVER
  // Two jobs at once, a set wait, and a job that completes with OK
  always_comb begin
    if (rst_n) begin
      cover_two_jobs : cover (u_job_ctrl.holds_job == '1);
      cover_set_wait : cover (u_job_ctrl.set_waiting != '0);
      cover_ok_done : cover ((u_job_ctrl.job_done != '0)
                             && (completion_t'(cpl_data).status == STATUS_OK));
    end
  end
`endif

  // Fair surroundings: every wait of the DMA, the units and the host ends
  // by its WAIT_MAX-th cycle
`ifdef CTX_BOUND
  localparam int unsigned N = WAIT_MAX;
  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 1);
  localparam int unsigned WAITS = 13;

  // Waits by index: 0 descriptor request, 1 descriptor beat, 2 signature
  // load, 3 to 5 completion request, data and response, 6 queue room, 7 and
  // 8 each context's fill, 9 and 10 its engine and result phase, 11 and 12
  // its busy spell of other transfers
  logic [WAITS-1:0]             wait_owed;
  logic [WAITS-1:0]             wait_answer;
  logic [WAITS-1:0][WAIT_W-1:0] wait_run_q;

  always_comb begin
    wait_owed   = '0;
    wait_answer = '0;
    wait_owed[0]   = desc_req_valid;
    wait_answer[0] = desc_req_ready;
    wait_owed[1]   = desc_beats_q != '0;
    wait_answer[1] = desc_data_valid || ctx_flush[desc_ctx_q];
    wait_owed[2]   = sig_busy_q;
    wait_answer[2] = sig_end || sig_restart;
    wait_owed[3]   = cpl_req_valid;
    wait_answer[3] = cpl_req_ready;
    wait_owed[4]   = cpl_data_valid;
    wait_answer[4] = cpl_data_ready;
    wait_owed[5]   = cpl_data_taken_q;
    wait_answer[5] = cpl_response;
    wait_owed[6]   = (u_job_ctrl.cpl_ready != '0) && !u_job_ctrl.cq_has_room;
    wait_answer[6] = host_pop;
    for (int unsigned index = 0; index < CONTEXTS; index++) begin
      wait_owed[7 + index]    = fill_running_q[index];
      wait_answer[7 + index]  = fill_done[index];
      wait_owed[9 + index]    = engine_start[index] || engine_running_q[index]
                                || results_start[index] || results_running_q[index];
      wait_answer[9 + index]  = engine_done[index] || results_done[index];
      wait_owed[11 + index]   = !ctx_wr_idle[index] || !ctx_rd_idle[index];
    end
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
    end
  end

  // The ranking. For each context we count the most cycles that can still
  // pass before its descriptor ends, phase by phase from the end backwards.
  // Every term falls by at least one a cycle, and a job's age plus its count
  // never passes JOB_BOUND. A job can wait for the other context in four
  // places: for the other job to end (set wait), for the load it joined,
  // for the other fill, and for one completion write of the other context.
  localparam int CW = 4 * N + 2;
  localparam int READY_FAILED_MAX = 10 * N + 4;
  localparam int READY_MAX = READY_FAILED_MAX + 7 * N + 4;
  localparam int DRAIN_MAX = N + 1 + READY_MAX;
  localparam int RESULTS_MAX = N + DRAIN_MAX;
  localparam int SWEEP_MAX = N + RESULTS_MAX;
  localparam int LOAD_MAX = 2 * N + 6 + SWEEP_MAX;
  localparam int unsigned JOB_BOUND = 5 * N + 4 + 2 * LOAD_MAX;
  localparam int unsigned AGE_W = $clog2(JOB_BOUND + 2);

  logic [CONTEXTS-1:0][AGE_W-1:0] job_age_q;

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_age
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        job_age_q[index] <= '0;
      end else if (fetch_new[index]) begin
        job_age_q[index] <= AGE_W'(1);
      end else if (job_age_q[index] != '1) begin
        job_age_q[index] <= job_age_q[index] + 1'b1;
      end
    end
  end

  function automatic int larger(int first, int second);
    return (first > second) ? first : second;
  endfunction

  int cpl_left [CONTEXTS];
  int drain_left [CONTEXTS];
  int ahead [CONTEXTS];
  int own_left [CONTEXTS];
  int left [CONTEXTS];
  logic room;

  assign room = u_job_ctrl.cq_has_room;

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_rank
    localparam int OTHER = 1 - index;

    int beats_left;
    int write_left;
    int spell_left;
    int room_left;
    int sig_left;
    int fill_left;
    int other_fill;
    int set_left;
    logic own_beats;

    assign own_beats = (desc_beats_q != '0) && (desc_ctx_q == ctx_t'(index));

    always_comb begin
      beats_left = own_beats ? int'(desc_beats_q) * N - int'(wait_run_q[1]) : 0;
      if (!(cpl_req_taken_q && (cpl_ctx_q == ctx_t'(index)))) begin
        write_left = 0;
      end else if (cpl_data_taken_q) begin
        write_left = N - int'(wait_run_q[5]);
      end else begin
        write_left = 1;
      end
      spell_left = (ctx_wr_idle[index] && ctx_rd_idle[index]) ? 0
                 : N - 1 - int'(wait_run_q[11 + index]);
      if (larger(beats_left, write_left) != 0) begin
        drain_left[index] = larger(beats_left, write_left) + N - 1;
      end else begin
        drain_left[index] = spell_left;
      end

      unique case (seq_state[index])
        SEQ_CPL_REQ: cpl_left[index] = 4 * N - int'(wait_run_q[3]);
        SEQ_CPL_DATA: cpl_left[index] = 3 * N - int'(wait_run_q[4]);
        SEQ_CPL_WAIT: cpl_left[index] = (cpl_req_taken_q ? 2 * N - int'(wait_run_q[5]) : 2);
        SEQ_CPL_SETTLE: cpl_left[index] = 1;
        default: cpl_left[index] = 0;
      endcase

      room_left = room ? 0 : N - int'(wait_run_q[6]);

      // Signature load: answered at once, with its own load, or with the
      // load it joined, which starts again for it if the loader is flushed
      if (u_job_ctrl.g_context[index].u_seq.seq_sig_seen_q || sig_done_q[index]) begin
        sig_left = 0;
      end else if (sig_busy_q && sig_on_load_q[index] && (sig_loader_q == ctx_t'(index))) begin
        sig_left = N + 1 - int'(wait_run_q[2]);
      end else if (sig_busy_q && sig_on_load_q[index]) begin
        sig_left = 2 * N + 2 - int'(wait_run_q[2]);
      end else begin
        sig_left = 2 * N + 3;
      end

      // Σ_y fill: its own, or first the other context's
      if (u_job_ctrl.fill_active[OTHER]) begin
        other_fill = N + 1 - int'(wait_run_q[7 + OTHER]) + (fill_running_q[OTHER] ? 0 : 1);
      end else if ((index == 1) && u_job_ctrl.fill_request[0]) begin
        other_fill = N + 3;
      end else begin
        other_fill = 0;
      end
      if (u_job_ctrl.g_context[index].u_seq.seq_fill_seen_q || fill_done[index]) begin
        fill_left = 0;
      end else if (fill_running_q[index]) begin
        fill_left = N - int'(wait_run_q[7 + index]);
      end else if (fill_start[index]) begin
        fill_left = N + 1;
      end else begin
        fill_left = other_fill + N + 2;
      end
    end

    // One completion write of the other context may go first
    always_comb begin
      if (cpl_open[OTHER]) begin
        ahead[index] = cpl_left[OTHER] + 1;
      end else if ((seq_state[OTHER] == SEQ_CPL_READY) && (seq_state[index] == SEQ_CPL_READY)
                   && (u_job_ctrl.u_cpl.g_two_contexts.cpl_first_q == ctx_t'(OTHER))) begin
        ahead[index] = CW + room_left;
      end else begin
        ahead[index] = 0;
      end
    end

    always_comb begin
      unique case (seq_state[index])
        SEQ_CPL_REQ, SEQ_CPL_DATA, SEQ_CPL_WAIT, SEQ_CPL_SETTLE: own_left[index] = cpl_left[index];
        SEQ_HALT_FLUSH: own_left[index] = drain_left[index] + 1;
        SEQ_CPL_READY: begin
          own_left[index] = ahead[index] + ((ahead[index] != 0) ? N + 1 : room_left) + 4 * N + 1
                          + (failed[index] ? 0 : 7 * N + 4);
        end
        SEQ_FLUSH: own_left[index] = drain_left[index] + 1 + READY_FAILED_MAX;
        SEQ_DRAIN: own_left[index] = (ctx_wr_idle[index] ? 0 : spell_left) + 1 + READY_MAX;
        SEQ_RESULTS: own_left[index] = N - int'(wait_run_q[9 + index]) + DRAIN_MAX;
        SEQ_SWEEP: own_left[index] = N - int'(wait_run_q[9 + index]) + RESULTS_MAX;
        SEQ_LOAD: own_left[index] = larger(sig_left, fill_left) + 1 + SWEEP_MAX;
        SEQ_SET_WAIT: own_left[index] = 1 + LOAD_MAX;
        SEQ_DECIDE: own_left[index] = 2 + LOAD_MAX;
        SEQ_CHECK: own_left[index] = 3 + LOAD_MAX;
        SEQ_FETCH_DATA: own_left[index] = beats_left + 3 + LOAD_MAX;
        SEQ_FETCH_REQ: own_left[index] = N - int'(wait_run_q[0]) + 4 * N + 3 + LOAD_MAX;
        default: own_left[index] = 0;
      endcase
    end

    // Until its check, a job may still have to wait for the whole of the
    // other job
    always_comb begin
      if ((seq_state[index] inside {SEQ_FETCH_REQ, SEQ_FETCH_DATA, SEQ_CHECK, SEQ_DECIDE,
                                    SEQ_SET_WAIT}) && u_job_ctrl.holds_job[OTHER]) begin
        set_left = own_left[OTHER] + 1;
      end else begin
        set_left = 0;
      end
      left[index] = own_left[index] + set_left;
    end
  end

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_bound
    always_comb begin
      if (rst_n) begin
        if (owed_q[index]) begin
          job_ends_in_bound : assert (job_age_q[index] <= AGE_W'(JOB_BOUND));
        end
        if (ends[index]) begin
          end_owed : assert (owed_q[index] || (seq_state[index] == SEQ_START));
        end
`ifdef CTX_RANKING
        if (owed_q[index]) begin
          ranking : assert (int'(job_age_q[index]) + left[index] <= int'(JOB_BOUND));
        end
`endif
      end
    end
  end
`endif

`ifdef CTX_INVARIANTS
  // Invariants that tie the harness's account of the DMA and the units to
  // the sequencer states, so that the ranking is inductive
  logic [CONTEXTS-1:0] fetching;

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_invariant
    localparam int OTHER = 1 - index;

    logic sig_seen_q;
    logic fill_seen_q;
    logic fill_wait_q;
    logic load_pulse;

    assign sig_seen_q  = u_job_ctrl.g_context[index].u_seq.seq_sig_seen_q;
    assign fill_seen_q = u_job_ctrl.g_context[index].u_seq.seq_fill_seen_q;
    assign fill_wait_q = u_job_ctrl.g_context[index].u_seq.seq_fill_wait_q;
    assign load_pulse  = u_job_ctrl.g_context[index].u_seq.seq_load_start_q;
    assign fetching[index] = seq_state[index] inside {SEQ_START, SEQ_FETCH_REQ, SEQ_FETCH_DATA,
                                                      SEQ_CHECK, SEQ_DECIDE};

    always_comb begin
      if (rst_n) begin
        assert (u_job_ctrl.g_context[index].u_seq.seq_state_q <= 5'(SEQ_HALTED));

        // Ordinary jobs only: one bank each, and a wait is a set wait
        assert (ctx_params[index].num_aps == '0);
        assert (!u_job_ctrl.u_fetch.table_mode_q && !table_q && (desc_aps_q == '0));
        if ((seq_state[index] inside {SEQ_CHECK, SEQ_DECIDE})
            || ((seq_state[index] == SEQ_FETCH_DATA)
                && (u_job_ctrl.u_fetch.fetch_beat_q > 2'(DESC_BEATS - 2)))) begin
          assert (u_job_ctrl.u_fetch.desc.ap_word == '0);
        end
        if (seq_state[index] == SEQ_SET_WAIT) begin
          assert (u_job_ctrl.g_context[index].u_seq.seq_set_wait_q);
        end

        // The descriptor owed
        if (seq_state[index] inside {SEQ_IDLE, SEQ_START, SEQ_HALTED}) begin
          assert (!owed_q[index]);
        end else if (seq_state[index] == SEQ_FETCH_REQ) begin
          assert (owed_q[index] == desc_open_q);
          assert ((desc_beats_q == '0) && (u_job_ctrl.u_fetch.fetch_beat_q == '0));
          assert (desc_req_valid && (desc_req_ctx == ctx_t'(index)));
`ifdef CTX_BOUND
          if (owed_q[index]) begin
            assert (job_age_q[index] == AGE_W'(wait_run_q[0]));
          end
`endif
        end else begin
          assert (owed_q[index]);
        end
        if (seq_state[index] inside {SEQ_FETCH_DATA, SEQ_CHECK, SEQ_DECIDE}) begin
          assert (desc_open_q);
        end
        if (seq_state[index] == SEQ_START) begin
          assert (!desc_open_q);
        end
        if (seq_state[index] == SEQ_FETCH_DATA) begin
          assert ((desc_ctx_q == ctx_t'(index)) && (desc_beats_q != '0));
          assert (int'(desc_beats_q) + int'(u_job_ctrl.u_fetch.fetch_beat_q) == DESC_BEATS);
        end
        if (owed_q[index]) begin
          assert (owed_ptr_q[index] == u_job_ctrl.job_ptr[index]);
        end
        if (seq_state[index] == SEQ_FLUSH) begin
          assert (failed[index]);
        end

        // A halt takes both contexts, and a clear releases both
        if (seq_state[index] inside {SEQ_HALT_FLUSH, SEQ_HALTED}) begin
          assert (seq_state[OTHER] inside {SEQ_HALT_FLUSH, SEQ_HALTED});
        end

        // One context fetches, and none while the other waits for its set
        if (fetching[index] || (seq_state[index] == SEQ_SET_WAIT)) begin
          assert (!fetching[OTHER] && (seq_state[OTHER] != SEQ_SET_WAIT));
        end

        // The completion write
        if (seq_state[index] == SEQ_CPL_REQ) begin
          assert (!cpl_req_taken_q && !cpl_data_taken_q && cpl_req_valid);
        end
        if (seq_state[index] == SEQ_CPL_DATA) begin
          assert (cpl_req_taken_q && !cpl_data_taken_q && (cpl_ctx_q == ctx_t'(index)));
          assert (cpl_data_valid);
        end
        if (seq_state[index] == SEQ_CPL_WAIT) begin
          assert (cpl_req_taken_q == cpl_data_taken_q);
          assert (!cpl_req_taken_q || (cpl_ctx_q == ctx_t'(index)));
        end
        if (seq_state[index] == SEQ_CPL_SETTLE) begin
          assert (!cpl_req_taken_q && !cpl_data_taken_q);
        end
        if (cpl_open[index]) begin
          assert (!cpl_open[OTHER] && (u_job_ctrl.cpl_req_ctx == ctx_t'(index)));
        end
        if (cpl_req_taken_q && (cpl_ctx_q == ctx_t'(index))) begin
          assert (seq_state[index] inside {SEQ_CPL_DATA, SEQ_CPL_WAIT, SEQ_HALT_FLUSH});
          if (!cpl_data_taken_q) begin
            assert ((seq_state[index] == SEQ_CPL_DATA) || ctx_flush[index]);
          end
        end

        // Descriptor beats outlive the fetch only until the flush drops them
        if ((desc_beats_q != '0) && (desc_ctx_q == ctx_t'(index))) begin
          assert ((seq_state[index] == SEQ_FETCH_DATA) || ctx_flush[index]);
        end

        // Signature load
        if (sig_on_load_q[index]) begin
          assert (sig_busy_q && !sig_seen_q && !sig_done_q[index]);
          assert ((seq_state[index] == SEQ_LOAD) || ctx_flush[index]);
        end
        if (sig_done_q[index]) begin
          assert (!sig_seen_q);
          assert ((seq_state[index] == SEQ_LOAD) || ctx_flush[index]
                  || (seq_state[index] inside {SEQ_FLUSH, SEQ_HALT_FLUSH}));
        end
        if (load_pulse) begin
          assert ((seq_state[index] == SEQ_LOAD) && !sig_on_load_q[index] && !sig_done_q[index]
                  && !sig_seen_q);
        end
        if ((seq_state[index] == SEQ_LOAD) && !sig_seen_q && !sig_done_q[index]) begin
          assert (sig_on_load_q[index] || load_pulse);
        end
        if (seq_state[index] inside {SEQ_DECIDE, SEQ_SET_WAIT}) begin
          assert (!sig_on_load_q[index] && !sig_done_q[index]);
        end
        if (seq_state[index] == SEQ_SET_WAIT) begin
          assert (!sig_seen_q && !fill_seen_q && !u_job_ctrl.fill_active[index]
                  && !fill_wait_q && !fill_running_q[index]);
        end

        // Σ_y fill
        if (fill_running_q[index]) begin
          assert (u_job_ctrl.fill_active[index] && !fill_start[index]);
        end
        if (u_job_ctrl.fill_active[index]) begin
          assert (fill_running_q[index] || fill_start[index]);
          assert (!fill_seen_q && !fill_wait_q);
          assert ((seq_state[index] == SEQ_LOAD) || ctx_flush[index]);
        end
        if (fill_start[index]) begin
          assert (u_job_ctrl.fill_active[index]);
        end
        if (fill_wait_q) begin
          assert ((seq_state[index] == SEQ_LOAD) && !fill_seen_q);
        end
        if (seq_state[index] == SEQ_LOAD) begin
          assert (fill_seen_q || u_job_ctrl.fill_active[index] || fill_wait_q);
        end

        // Engine and result phase
        if (engine_start[index]) begin
          assert ((seq_state[index] == SEQ_SWEEP) && !engine_running_q[index]);
        end
        if (engine_running_q[index]) begin
          assert ((seq_state[index] == SEQ_SWEEP) || ctx_flush[index]);
        end
        if (seq_state[index] == SEQ_SWEEP) begin
          assert (engine_start[index] || engine_running_q[index]);
          assert (!results_start[index] && !results_running_q[index]);
        end
        if (results_start[index]) begin
          assert ((seq_state[index] == SEQ_RESULTS) && !results_running_q[index]);
        end
        if (results_running_q[index]) begin
          assert ((seq_state[index] == SEQ_RESULTS) || ctx_flush[index]);
        end
        if (seq_state[index] == SEQ_RESULTS) begin
          assert (results_start[index] || results_running_q[index]);
          assert (!engine_start[index] && !engine_running_q[index]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
`ifdef CTX_BOUND
      for (int unsigned index = 0; index < WAITS; index++) begin
        assert (wait_run_q[index] <= WAIT_W'(N - 1));
      end
`endif
      assert (desc_req_valid == ((seq_state[0] == SEQ_FETCH_REQ)
                                 || (seq_state[1] == SEQ_FETCH_REQ)));
      assert (cpl_req_valid == ((seq_state[0] == SEQ_CPL_REQ) || (seq_state[1] == SEQ_CPL_REQ)));
      assert (cpl_data_valid == ((seq_state[0] == SEQ_CPL_DATA)
                                 || (seq_state[1] == SEQ_CPL_DATA)));
      if (cpl_data_taken_q) begin
        assert (cpl_req_taken_q);
      end
      if (sig_busy_q) begin
        assert (sig_on_load_q[sig_loader_q]);
      end
      assert (host_tail_q.index < RING_IDX_W'(RING_SIZE));
      assert (host_cq_head_q.index < RING_IDX_W'(CQ_SIZE));
      assert (u_job_ctrl.fill_active != 2'b11);
    end
  end
`endif

`ifdef CTX_FETCH
  // Ring pointers: the head stays on the descriptor being fetched until its
  // last beat, and on the next one to fetch otherwise
  logic [CONTEXTS-1:0] head_held;

  for (genvar index = 0; index < CONTEXTS; index++) begin : g_ring_invariant
    assign head_held[index] = ((seq_state[index] == SEQ_FETCH_REQ) && owed_q[index])
                           || (seq_state[index] == SEQ_FETCH_DATA);

    always_comb begin
      if (rst_n) begin
        if (head_held[index]) begin
          assert (host_status.ring_head == owed_ptr_q[index]);
          assert (fetch_next_q == ring_next(owed_ptr_q[index], RING_IDX_W'(RING_SIZE)));
        end
        if ((seq_state[index] == SEQ_START)
            || ((seq_state[index] == SEQ_FETCH_REQ) && !owed_q[index])) begin
          assert (host_status.ring_head == u_job_ctrl.job_ptr[index]);
        end
        assert (owed_ptr_q[index].index < RING_IDX_W'(RING_SIZE));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (head_held == '0) begin
        assert (host_status.ring_head == fetch_next_q);
      end
      assert (host_status.ring_head.index < RING_IDX_W'(RING_SIZE));
      assert (fetch_next_q.index < RING_IDX_W'(RING_SIZE));
    end
  end
`endif

`ifdef CTX_ABORT
  // The first cause of failure is the one the harness saw
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_abort_invariant
    always_comb begin
      if (rst_n) begin
        if (owed_q[index] && (seq_status[index] == STATUS_ABORTED)) begin
          assert (named_q[index]);
        end
        if (owed_q[index]
            && (seq_status[index] inside {STATUS_BUS_ERROR, STATUS_STREAM_ERROR})) begin
          assert (failed_q[index]);
        end
      end
    end
  end
`endif

  // Ring of the design review's three-job case: A on set S1, then B and C
  // on S2, all legal, queued from reset with the engine enabled and nothing
  // failing. B waits in its set wait for A's context to drain, and C must
  // neither overtake B nor block it. Every job ends within JOB_BOUND of its
  // fetch by the ranking above. Here we also count the descriptors not yet
  // fetched, each of which is fetched at the latest when a job ends, so the
  // whole ring ends within RING_BOUND cycles of reset.
`ifdef CTX_RING
  localparam int unsigned RING_JOBS = 3;
  localparam int unsigned RING_STEP = JOB_BOUND + 4;
  localparam int unsigned RING_BOUND = RING_JOBS * RING_STEP + 8;
  localparam int unsigned CLOCK_W = $clog2(RING_BOUND + 2);

  logic [CLOCK_W-1:0] ring_clock_q;
  logic [1:0]         ring_done_q;
  logic [1:0]         ring_fetched_q;
  logic               ring_set_wait_q;
  int                 ring_pending [CONTEXTS];
  int                 ring_left;

  always_comb begin
    assume (host_enable && !halt_clear && !abort_valid && (bus_error == '0)
            && (fill_error == '0));
    assume (host_push == ((host_tail_q.index < RING_IDX_W'(RING_JOBS)) && !host_tail_q.wrap));
    if (desc_req_valid && desc_req_ready) begin
      assume (desc_legal_pick && (desc_set_pick == (host_status.ring_head.index != '0)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_clock_q    <= '0;
      ring_done_q     <= '0;
      ring_fetched_q  <= '0;
      ring_set_wait_q <= 1'b0;
    end else begin
      if (ring_clock_q != '1) begin
        ring_clock_q <= ring_clock_q + 1'b1;
      end
      ring_done_q    <= ring_done_q + 2'(u_job_ctrl.job_done[0]) + 2'(u_job_ctrl.job_done[1]);
      ring_fetched_q <= ring_fetched_q + 2'(fetch_new != '0);
      if (u_job_ctrl.set_waiting != '0) begin
        ring_set_wait_q <= 1'b1;
      end
    end
  end

  // A context on its way to its next request, and the count of the ring
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_ring
    always_comb begin
      if (owed_q[index]) begin
        ring_pending[index] = left[index];
      end else if (seq_state[index] == SEQ_FETCH_REQ) begin
        ring_pending[index] = 1;
      end else if (seq_state[index] == SEQ_START) begin
        ring_pending[index] = 2;
      end else begin
        ring_pending[index] = (ring_fetched_q < 2'(RING_JOBS)) ? 3 : 0;
      end
    end
  end

  assign ring_left = (RING_JOBS - int'(ring_fetched_q)) * RING_STEP
                   + larger(ring_pending[0], ring_pending[1]);

  always_comb begin
    if (rst_n) begin
      ring_all_done : assert ((ring_clock_q < CLOCK_W'(RING_BOUND))
                              || (ring_done_q == 2'(RING_JOBS)));
      if (ring_done_q != 2'(RING_JOBS)) begin
        ring_ranking : assert (int'(ring_clock_q) + ring_left <= int'(RING_BOUND));
      end
      ring_count : assert (int'(ring_done_q) + int'(owed_q[0]) + int'(owed_q[1])
                           == int'(ring_fetched_q));
      if (ring_left == 0) begin
        ring_finished : assert (ring_done_q == 2'(RING_JOBS));
      end
      ring_fetches : assert (ring_fetched_q <= 2'(RING_JOBS));
`ifdef CTX_INVARIANTS
      assert (!host_tail_q.wrap && (host_tail_q.index <= RING_IDX_W'(RING_JOBS)));
      assert (!host_status.ring_head.wrap);
      if (((seq_state[0] == SEQ_FETCH_REQ) && owed_q[0]) || (seq_state[0] == SEQ_FETCH_DATA)
          || ((seq_state[1] == SEQ_FETCH_REQ) && owed_q[1]) || (seq_state[1] == SEQ_FETCH_DATA))
      begin
        assert (int'(host_status.ring_head.index) + 1 == int'(ring_fetched_q));
      end else begin
        assert (int'(host_status.ring_head.index) == int'(ring_fetched_q));
      end
      assert (dma_error_q == '0);
      for (int unsigned index = 0; index < CONTEXTS; index++) begin
        assert (!(seq_state[index] inside {SEQ_FLUSH, SEQ_HALT_FLUSH, SEQ_HALTED}));
        assert (!named_q[index] && !failed_q[index]);
      end
`endif
    end
  end

  always_comb begin
    if (rst_n) begin
      cover_ring_set_wait : cover (ring_set_wait_q && (ring_fetched_q == 2'd2));
    end
  end
`endif

endmodule
