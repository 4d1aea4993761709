// Job controller with two contexts against abstract units and a random DMA
//
// The real job controller and signature store run against units that answer
// after random delays: the Σ_y fill, the engine, the result writer, the
// descriptor, signature and completion clients of the DMA, and a host that
// queues descriptors, consumes completions and aborts and breaks jobs at
// random. A scoreboard matches every fetched descriptor with exactly one
// completion or a halt, and the bound checkers assert the job rules.
module tb_job_ctrl;
  import dmn_pkg::*;

  localparam int unsigned CONTEXTS = 2;
  localparam int unsigned RING_SIZE = 6;
  localparam int unsigned CQ_SIZE = 4;
  localparam logic [ADDR_W-1:0] RING_BASE = 32'h0000_1000;
  localparam logic [ADDR_W-1:0] CQ_BASE = 32'h0000_2000;
  localparam int unsigned SETS = 3;
  localparam int unsigned ERROR_LIMIT = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  int unsigned jobs_wanted = 200;
  int unsigned seed = 1;
  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void tb_fail(string message);
    tests_failed++;
    $error("tb_job_ctrl: %s", message);
    if (tests_failed > ERROR_LIMIT) begin
      $fatal(1, "tb_job_ctrl: over %0d errors, run stopped", ERROR_LIMIT);
    end
  endfunction

  // Random knobs of one run
  int unsigned abort_per_10000;
  int unsigned error_per_10000;
  int unsigned illegal_percent;
  int unsigned cpl_error_per_mille;
  int unsigned same_set_percent;

  // Design under test
  host_cfg_t                     host_cfg;
  logic                          ring_reset = 1'b0;
  logic                          cq_reset = 1'b0;
  logic                          abort_valid;
  ring_ptr_t                     abort_ptr;
  logic                          halt_clear;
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
  logic [CONTEXTS-1:0]           fill_done;
  logic [CONTEXTS-1:0]           fill_saturated;
  logic [CONTEXTS-1:0]           fill_error;
  logic [CONTEXTS-1:0]           job_end;
  logic                          frame_push;
  logic                          frame_push_drop;
  ctx_t                          frame_push_ctx;
  logic [CONTEXTS-1:0]           engine_start;
  logic [CONTEXTS-1:0]           engine_done;
  engine_stats_t [CONTEXTS-1:0]  engine_stats;
  logic [CONTEXTS-1:0]           results_start;
  logic [CONTEXTS-1:0]           results_done;
  logic [CONTEXTS-1:0][COUNT_W-1:0] results_active_count;
  logic [CONTEXTS-1:0][COUNT_W-1:0] results_list_count;
  logic [CONTEXTS-1:0]           results_overflow;
  logic [CONTEXTS-1:0]           ctx_flush;
  logic                          desc_req_valid;
  ctx_t                          desc_req_ctx;
  logic                          desc_req_ready;
  logic [ADDR_W-1:0]             desc_req_addr;
  logic [BEATS_W-1:0]            desc_req_beats;
  logic                          desc_data_valid;
  logic                          desc_data_ready;
  logic [DATA_W-1:0]             desc_data;
  logic                          desc_data_last;
  logic                          cpl_req_valid;
  ctx_t                          cpl_req_ctx;
  logic                          cpl_req_ready;
  logic [ADDR_W-1:0]             cpl_req_addr;
  logic [BEATS_W-1:0]            cpl_req_beats;
  logic                          cpl_data_valid;
  logic                          cpl_data_ready;
  logic [DATA_W-1:0]             cpl_data;
  logic [STRB_W-1:0]             cpl_strb;
  logic                          cpl_wr_idle;
  logic [CONTEXTS-1:0]           ctx_wr_idle;
  logic [CONTEXTS-1:0]           dma_error;
  logic [CONTEXTS-1:0]           dma_idle;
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

  // Signature store with its read client
  logic                sig_busy;
  sig_set_t            sig_set;
  logic                sig_req_valid;
  ctx_t                sig_req_ctx;
  logic                sig_req_ready;
  logic [ADDR_W-1:0]   sig_req_addr;
  logic [BEATS_W-1:0]  sig_req_beats;
  logic                sig_data_valid;
  logic                sig_data_ready;
  logic [DATA_W-1:0]   sig_data;
  logic                sig_data_last;
  sig_word_t           sig_rd_data;

  dmn_sig_store #(
      .CONTEXTS(CONTEXTS)
  ) u_sig_store (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctx_params          (ctx_params),
    .load_start          (sig_load_start),
    .load_ctx            (sig_load_ctx),
    .job_flush           (ctx_flush),
    .sig_load_done       (sig_load_done),
    .sig_busy            (sig_busy),
    .sig_ram_quiet       (1'b0),
    .sig_set             (sig_set),
    .sig_req_valid       (sig_req_valid),
    .sig_req_ctx         (sig_req_ctx),
    .sig_req_ready       (sig_req_ready),
    .sig_req_addr        (sig_req_addr),
    .sig_req_beats       (sig_req_beats),
    .sig_data_valid      (sig_data_valid),
    .sig_data_ready      (sig_data_ready),
    .sig_data            (sig_data),
    .sig_data_last       (sig_data_last),
    .engine_sig_rd_valid (1'b0),
    .engine_sig_rd_user  ('0),
    .engine_sig_rd_data  (sig_rd_data)
  );

  // Descriptors of the ring, made by the host
  typedef struct {
    desc_t     desc;
    bit        legal;
  } host_desc_t;

  host_desc_t ring[RING_SIZE];

  function automatic desc_t make_desc(int unsigned serial, bit legal, int unsigned set);
    desc_t desc;
    desc = '0;
    desc.job_tag = 32'h7000_0000 + serial;
    desc.num_users = legal ? 16'(K_MIN) : 16'(K_MIN + 1);
    desc.sig_len = 8'(L_MIN + 2 * set);
    desc.sweep_limit = 8'd1;
    desc.num_antennas = 16'(M_MIN);
    desc.inv_m = 16'h1000;
    desc.inv_sigma2 = 32'h2000_0000;
    desc.sig_tag = 32'h5100 + set;
    desc.sig_base = 32'h0010_0000 + 32'(set) * 32'h1000;
    desc.sy_base = 32'h0020_0000;
    desc.sy_pitch = 32'h100;
    desc.list_base = 32'h0030_0000;
    desc.list_capacity = 16'd8;
    desc.conv_base = 32'h0040_0000;
    desc.exit_threshold = 64'h10;
    desc.decision_threshold = 64'h100;
    return desc;
  endfunction

  // Host: ring tail, completion-queue head, enable, aborts
  ring_ptr_t   tail_q;
  ring_ptr_t   cq_head_q;
  logic        enable_q;
  int unsigned submitted = 0;
  int unsigned last_set = 0;
  bit          submitting = 1'b1;
  bit          breaking = 1'b1;

  function automatic ring_ptr_t next_ptr(ring_ptr_t ptr, int unsigned size);
    return ring_next(ptr, RING_IDX_W'(size));
  endfunction

  function automatic int unsigned ring_used(ring_ptr_t head, ring_ptr_t tail);
    if (tail.wrap == head.wrap) begin
      return tail.index - head.index;
    end
    return RING_SIZE - head.index + tail.index;
  endfunction

  always_comb begin
    host_cfg            = '0;
    host_cfg.enable     = enable_q;
    host_cfg.ring_base  = RING_BASE;
    host_cfg.ring_size  = RING_IDX_W'(RING_SIZE);
    host_cfg.ring_tail  = tail_q;
    host_cfg.cq_base    = CQ_BASE;
    host_cfg.cq_size    = RING_IDX_W'(CQ_SIZE);
    host_cfg.cq_head    = cq_head_q;
  end

  // Jobs fetched and not yet answered, by context
  typedef struct {
    bit        open;
    ring_ptr_t ptr;
    bit        legal;
    bit        named;
    bit        failed;
    bit        issued;
    logic [31:0] tag;
  } job_track_t;

  job_track_t track[CONTEXTS];
  int unsigned completions = 0;
  int unsigned halts = 0;
  int unsigned halted_jobs = 0;
  int unsigned overlaps = 0;
  int unsigned set_waits = 0;
  int unsigned status_count[5];

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_q      <= '0;
      cq_head_q   <= '0;
      enable_q    <= 1'b0;
      abort_valid <= 1'b0;
      abort_ptr   <= '0;
      halt_clear  <= 1'b0;
    end else begin
      abort_valid <= 1'b0;
      halt_clear  <= 1'b0;

      if (enable_clear) begin
        enable_q <= 1'b0;
      end else if (!host_status.halted) begin
        enable_q <= 1'b1;
      end

      // A halt is cleared some time after it was raised
      if (host_status.halted && ($urandom_range(99) < 5)) begin
        halt_clear <= 1'b1;
      end

      if (submitting && (submitted < jobs_wanted)
          && (ring_used(host_status.ring_head, tail_q) < RING_SIZE)
          && ($urandom_range(99) < 30)) begin
        bit legal;
        int unsigned set;
        legal = $urandom_range(99) >= illegal_percent;
        set = ($urandom_range(99) < same_set_percent) ? last_set : $urandom_range(SETS - 1);
        last_set = set;
        ring[tail_q.index].desc  <= make_desc(submitted, legal, set);
        ring[tail_q.index].legal <= legal;
        tail_q <= next_ptr(tail_q, RING_SIZE);
        submitted++;
      end

      if ((host_status.cq_tail != cq_head_q) && ($urandom_range(99) < 20)) begin
        cq_head_q <= next_ptr(cq_head_q, CQ_SIZE);
      end

      // Aborts name a job that a context holds, or one that has just gone
      if (breaking && ($urandom_range(9999) < abort_per_10000)) begin
        int unsigned pick;
        pick = $urandom_range(CONTEXTS - 1);
        abort_valid <= 1'b1;
        abort_ptr   <= ctx_status[pick].job_ptr;
      end
    end
  end

  // Descriptor read client
  int unsigned desc_beats_left = 0;
  ring_ptr_t   desc_ptr;
  int unsigned desc_beat = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_req_ready  <= 1'b0;
      desc_data_valid <= 1'b0;
      desc_data_last  <= 1'b0;
      desc_beats_left = 0;
    end else begin
      desc_req_ready <= $urandom_range(99) < 50;
      if (desc_req_valid && desc_req_ready) begin
        desc_beats_left = DESC_BEATS;
        desc_beat = 0;
        desc_ptr.index = RING_IDX_W'((desc_req_addr - RING_BASE) >> 6);
      end
      desc_data_valid <= 1'b0;
      desc_data_last  <= 1'b0;
      if ((desc_beats_left > 0) && ($urandom_range(99) < 60)) begin
        logic [DESC_BYTES*8-1:0] bits;
        bits = ring[desc_ptr.index].desc;
        desc_data_valid <= 1'b1;
        desc_data       <= bits[DATA_W*desc_beat+:DATA_W];
        desc_data_last  <= desc_beats_left == 1;
        desc_beat++;
        desc_beats_left--;
      end
      if (ctx_flush != '0) begin
        desc_beats_left = 0;
      end
    end
  end

  // Signature read client
  int unsigned sig_beats_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      sig_req_ready  <= 1'b0;
      sig_data_valid <= 1'b0;
      sig_data_last  <= 1'b0;
      sig_beats_left = 0;
    end else begin
      sig_req_ready <= $urandom_range(99) < 50;
      if (sig_req_valid && sig_req_ready) begin
        sig_beats_left = sig_req_beats;
      end
      sig_data_valid <= 1'b0;
      sig_data_last  <= 1'b0;
      if ((sig_beats_left > 0) && ($urandom_range(99) < 70)) begin
        sig_data_valid <= 1'b1;
        sig_data       <= {4{$urandom()}};
        sig_data_last  <= sig_beats_left == 1;
        sig_beats_left--;
      end
      if (ctx_flush[sig_req_ctx]) begin
        sig_beats_left = 0;
      end
    end
  end

  // Units: fill, engine, result writer, each answering after a random delay
  int fill_left[CONTEXTS];
  int engine_left[CONTEXTS];
  int results_left[CONTEXTS];
  int drain_left[CONTEXTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_done        <= '0;
      engine_done      <= '0;
      results_done     <= '0;
      fill_error       <= '0;
      dma_error        <= '0;
      ctx_wr_idle      <= '1;
      fill_saturated   <= '0;
      results_overflow <= '0;
      for (int index = 0; index < CONTEXTS; index++) begin
        fill_left[index] = -1;
        engine_left[index] = -1;
        results_left[index] = -1;
        drain_left[index] = 0;
        engine_stats[index] = '0;
        results_active_count[index] = '0;
        results_list_count[index] = '0;
      end
    end else begin
      for (int index = 0; index < CONTEXTS; index++) begin
        fill_done[index]    <= 1'b0;
        engine_done[index]  <= 1'b0;
        results_done[index] <= 1'b0;
        fill_error[index]   <= 1'b0;

        if (fill_start[index]) fill_left[index] = $urandom_range(60, 5);
        if (engine_start[index]) engine_left[index] = $urandom_range(150, 20);
        if (results_start[index]) begin
          results_left[index] = $urandom_range(40, 3);
          ctx_wr_idle[index] <= 1'b0;
        end

        if (fill_left[index] == 0) fill_done[index] <= 1'b1;
        if (engine_left[index] == 0) begin
          engine_done[index] <= 1'b1;
          engine_stats[index].updates <= 32'($urandom_range(1000));
          engine_stats[index].sweeps <= 8'd1;
        end
        if (results_left[index] == 0) begin
          results_done[index] <= 1'b1;
          results_active_count[index] <= 16'(index + 1);
          results_list_count[index] <= 16'(index + 1);
        end
        if ((results_left[index] < 0) && !ctx_wr_idle[index] && ($urandom_range(99) < 20)) begin
          ctx_wr_idle[index] <= 1'b1;
        end
        if (fill_left[index] >= 0) fill_left[index]--;
        if (engine_left[index] >= 0) engine_left[index]--;
        if (results_left[index] >= 0) results_left[index]--;

        // Bus errors of a context's job while it has transfers, also on the
        // signature load it runs
        if (breaking && (ctx_status[index].phase inside {PHASE_FETCH, PHASE_LOAD, PHASE_SWEEP,
                                                          PHASE_RESULTS})
            && ($urandom_range(9999) < error_per_10000)) begin
          dma_error[index] <= 1'b1;
        end
        if (dma_error_clear[index]) begin
          dma_error[index] <= 1'b0;
        end

        if (ctx_flush[index]) begin
          fill_left[index] = -1;
          engine_left[index] = -1;
          results_left[index] = -1;
          ctx_wr_idle[index] <= 1'b1;
          drain_left[index] = $urandom_range(12);
        end else if (drain_left[index] > 0) begin
          drain_left[index]--;
        end
      end
    end
  end

  // Completion write client, with its response after a random delay
  int  cpl_response_left = -1;
  bit  cpl_beat_taken = 0;
  bit  cpl_addr_taken = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_req_ready  <= 1'b0;
      cpl_data_ready <= 1'b0;
      cpl_wr_idle    <= 1'b1;
      cpl_response_left = -1;
    end else begin
      cpl_req_ready  <= $urandom_range(99) < 60;
      cpl_data_ready <= $urandom_range(99) < 60;
      if (cpl_req_valid && cpl_req_ready) begin
        cpl_wr_idle <= 1'b0;
        cpl_addr_taken = 1;
      end
      if (cpl_data_valid && cpl_data_ready) begin
        cpl_beat_taken = 1;
        cpl_response_left = $urandom_range(20, 1);
      end
      if (cpl_response_left == 0) begin
        cpl_wr_idle <= 1'b1;
        cpl_addr_taken = 0;
        cpl_beat_taken = 0;
        if (breaking && ($urandom_range(999) < cpl_error_per_mille)) begin
          dma_error[cpl_req_ctx] <= 1'b1;
        end
      end
      if (cpl_response_left >= 0) cpl_response_left--;
    end
  end

  always_comb begin
    for (int index = 0; index < CONTEXTS; index++) begin
      dma_idle[index] = (drain_left[index] == 0)
                     && !((cpl_req_ctx == ctx_t'(index)) && !cpl_wr_idle)
                     && !(sig_req_ctx == ctx_t'(index) && (sig_beats_left > 0))
                     && !(desc_req_ctx == ctx_t'(index) && (desc_beats_left > 0));
    end
  end

  // Scoreboard
  logic desc_req_seen_q = 1'b0;

  function automatic logic same_set(job_params_t first, sig_set_t second);
    return second.valid && (first.sig_tag == second.tag) && (first.sig_base == second.base)
        && (first.num_users == second.num_users) && (first.sig_len == second.sig_len);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (cpl_req_valid) begin
        track[cpl_req_ctx].issued = 1;
      end
      if (holds_both()) overlaps++;
      for (int index = 0; index < CONTEXTS; index++) begin
        if (ctx_status[index].phase == PHASE_SET_WAIT) set_waits++;

        // A job runs from its descriptor request
        if (desc_req_valid && !desc_req_seen_q && (desc_req_ctx == ctx_t'(index))) begin
          if (track[index].open && !track[index].issued) begin
            tb_fail($sformatf("context %0d fetches while its job %0d is open", index,
                              track[index].ptr.index));
          end
          track[index].open   = 1;
          track[index].ptr    = host_status.ring_head;
          track[index].legal  = ring[host_status.ring_head.index].legal;
          track[index].tag    = ring[host_status.ring_head.index].desc.job_tag;
          track[index].named  = 0;
          track[index].failed = 0;
          track[index].issued = 0;
        end
        if (abort_valid && track[index].open && (abort_ptr == track[index].ptr)
            && !track[index].issued) begin
          track[index].named = 1;
        end
        if (dma_error[index] || fill_error[index]) begin
          track[index].failed = 1;
        end

        // Sweeps need the job's set, resident and valid
        if (engine_start[index] && !same_set(ctx_params[index], sig_set)) begin
          tb_fail($sformatf("context %0d starts its sweeps without its signature set", index));
        end
      end

      desc_req_seen_q <= desc_req_valid;

      if (cpl_data_valid && cpl_data_ready) begin
        check_completion(completion_t'(cpl_data), cpl_req_ctx);
      end

      if (host_events.halt) begin
        halts++;
        for (int index = 0; index < CONTEXTS; index++) begin
          if (track[index].open) halted_jobs++;
          track[index].open = 0;
        end
      end
    end
  end

  // Watchdog: a job that holds a context must end within a bound
  localparam int unsigned STALL_LIMIT = 20000;

  int unsigned stall_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n || host_events.completion || host_events.halt || !host_status.busy) begin
      stall_cycles <= 0;
    end else begin
      stall_cycles <= stall_cycles + 1;
      if (stall_cycles == STALL_LIMIT) begin
        $fatal(1, "tb_job_ctrl: no completion for %0d cycles, phases %0d and %0d, head %0d/%0d",
               STALL_LIMIT, ctx_status[0].phase, ctx_status[1].phase,
               host_status.ring_head.index, host_status.ring_head.wrap);
      end
    end
  end

  // A load, also one restarted after the other context's load failed, ends
  // well within this bound at these delays
  localparam int unsigned LOAD_LIMIT = 1500;

  int unsigned load_cycles[CONTEXTS];

  always @(posedge clk) begin
    for (int index = 0; index < CONTEXTS; index++) begin
      if (!rst_n || (ctx_status[index].phase != PHASE_LOAD)) begin
        load_cycles[index] <= 0;
      end else begin
        load_cycles[index] <= load_cycles[index] + 1;
        if (load_cycles[index] == LOAD_LIMIT) begin
          tb_fail($sformatf("context %0d loads for %0d cycles", index, LOAD_LIMIT));
        end
      end
    end
  end

  function automatic bit holds_both();
    return ctx_status[0].busy && ctx_status[1].busy;
  endfunction

  task automatic check_completion(completion_t entry, ctx_t index);
    job_track_t job;
    job = track[index];
    if (!job.open) begin
      tb_fail($sformatf("completion %0d/%0d from context %0d, which holds no job",
                        entry.desc_index, entry.desc_wrap, index));
      return;
    end
    if ((entry.desc_index != job.ptr.index) || (entry.desc_wrap != 8'(job.ptr.wrap))) begin
      tb_fail($sformatf("completion names %0d/%0d, context %0d holds %0d/%0d",
                        entry.desc_index, entry.desc_wrap, index, job.ptr.index, job.ptr.wrap));
    end
    unique case (entry.status)
      STATUS_OK: begin
        if (!job.legal || job.named || job.failed) begin
          tb_fail($sformatf("job %0d OK, legal %0d named %0d failed %0d", job.ptr.index,
                            job.legal, job.named, job.failed));
        end
        if (entry.job_tag != job.tag) begin
          tb_fail($sformatf("job %0d tag %h, descriptor has %h", job.ptr.index, entry.job_tag,
                            job.tag));
        end
      end
      STATUS_PARAM_ERROR: begin
        if (job.legal) tb_fail($sformatf("legal job %0d with a parameter error", job.ptr.index));
      end
      STATUS_ABORTED: begin
        if (!job.named) tb_fail($sformatf("job %0d aborted without an abort naming it",
                                          job.ptr.index));
      end
      STATUS_BUS_ERROR: begin
        if (!job.failed) tb_fail($sformatf("job %0d bus error without an error", job.ptr.index));
      end
      default: tb_fail($sformatf("job %0d with status %0d", job.ptr.index, entry.status));
    endcase
    status_count[entry.status]++;
    completions++;
    tests_passed++;
    track[index].open = 0;
  endtask

  // Run
  initial begin
    void'($value$plusargs("jobs=%d", jobs_wanted));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    abort_per_10000 = 20;
    error_per_10000 = 3;
    illegal_percent = 10;
    cpl_error_per_mille = 15;
    same_set_percent = 70;
    void'($value$plusargs("abort_per_10000=%d", abort_per_10000));
    void'($value$plusargs("error_per_10000=%d", error_per_10000));
    void'($value$plusargs("same_set_percent=%d", same_set_percent));

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Traffic, then a clean end in which every queued job completes
    wait (submitted == jobs_wanted);
    breaking = 0;
    repeat (2000) @(posedge clk);
    fork
      begin
        wait ((host_status.ring_head == tail_q) && !host_status.busy && !host_status.halted
              && (host_status.cq_tail == cq_head_q));
      end
      begin
        repeat (200000) @(posedge clk);
        tb_fail("jobs left open at the end of the run");
      end
    join_any
    disable fork;
    repeat (20) @(posedge clk);

    for (int index = 0; index < CONTEXTS; index++) begin
      if (track[index].open) begin
        tb_fail($sformatf("context %0d job %0d never completed", index, track[index].ptr.index));
      end
    end
    if (completions + halted_jobs != submitted) begin
      tb_fail($sformatf("%0d descriptors, %0d completions and %0d jobs stopped by halts",
                        submitted, completions, halted_jobs));
    end
    if (overlaps == 0) tb_fail("no two jobs ran at once");
    if (set_waits == 0) tb_fail("no job waited for the other context's set");

    $display("tb_job_ctrl: %0d jobs, %0d completions (ok %0d, param %0d, bus %0d, aborted %0d)",
             submitted, completions, status_count[STATUS_OK], status_count[STATUS_PARAM_ERROR],
             status_count[STATUS_BUS_ERROR], status_count[STATUS_ABORTED]);
    $display("tb_job_ctrl: %0d halts stopping %0d jobs, %0d of %0d cycles with two jobs, %0d with a set wait",
             halts, halted_jobs, overlaps, cycle, set_waits);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

endmodule
