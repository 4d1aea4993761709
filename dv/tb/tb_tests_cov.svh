// Early exit, abort, reset and random-stream tests of tb_top
// (included inside the module)

  // Reset window
  // The block leaves reset on the second edge after rst_n rises, so the
  // outputs sampled on the first two edges still belong to the reset state
  int unsigned release_edges = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= 0;
    end else if (release_edges < 16) begin
      release_edges <= release_edges + 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && cycle > 0) begin
      if (release_edges < 2 && (axi_arvalid || axi_awvalid || axi_wvalid || axi_rready ||
                                axi_bready || apb_pready)) begin
        fail($sformatf("a VALID, READY or PREADY output high on edge %0d after rst_n rose",
                       release_edges + 1));
      end
      if (release_edges >= 3 && (!axi_rready || !axi_bready)) begin
        fail($sformatf("RREADY %0d BREADY %0d after the block left reset", axi_rready,
                       axi_bready));
      end
    end
  end

  // Random stream: the generator's plan of each job, and what was done
  typedef struct {
    int     stall;
    int     latency;
    int     hold;
    int     abort_delay;
    bit     stale;
    string  error;
    int     error_id;
    int     error_skip;
    bit     barrier;
    bit     abort_sent;
    longint abort_accepted;
  } stream_job_t;

  stream_job_t stream_plan[$];
  bit          stream_active = 1'b0;

  // Stalls and planned errors of the next job, set when the previous
  // completion's response arrives so that no other job's bursts count
  function automatic void arm_stream_job(int index);
    stream_job_t job;
    mem.clear_errors();
    if (index >= stream_plan.size()) begin
      return;
    end
    job = stream_plan[index];
    mem.set_stalls(job.stall, job.stall, job.stall, job.stall, job.stall);
    mem.set_latency(1, job.latency, 1, job.latency);
    case (job.error)
      "read":       mem.fail_read_burst(job.error_id, job.error_skip, AXI_RESP_SLVERR);
      "write":      mem.fail_write_burst(job.error_id, job.error_skip, AXI_RESP_SLVERR);
      "completion": mem.fail_write_burst(WR_COMPLETION, 0, AXI_RESP_SLVERR);
      default: ;
    endcase
  endfunction

  // Bus events, numbered by descriptor fetch since the last reset
  typedef struct {
    longint fetch;
    longint descriptor_done;
    longint completion_valid;
    longint completion_response;
    logic [1:0] completion_resp;
    longint first_error;
    int     error_id;
    bit     error_write;
    longint sig_beats;
    longint sig_last;
  } job_events_t;

  job_events_t bus_events[$];
  int          early_fetches = 0;
  int          completion_seen = 0;
  logic [31:0] list_watch_base = '0;
  logic [31:0] list_watch_end = '0;
  int          list_writes_seen = 0;
  bit          completion_pending = 1'b0;

  function automatic job_events_t new_events(longint at);
    job_events_t entry;
    entry.fetch = at;
    entry.descriptor_done = -1;
    entry.completion_valid = -1;
    entry.completion_response = -1;
    entry.completion_resp = 2'b00;
    entry.first_error = -1;
    entry.error_id = -1;
    entry.error_write = 1'b0;
    entry.sig_beats = 0;
    entry.sig_last = -1;
    return entry;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_events.delete();
      completion_seen = 0;
      completion_pending = 1'b0;
    end else begin
      int last;
      last = bus_events.size() - 1;
      if (axi_arvalid && axi_arready && axi_arid == 2'(RD_DESC)) begin
        if (bus_events.size() > completion_seen) begin
          early_fetches++;
        end
        bus_events.push_back(new_events(cycle));
        last++;
      end
      if (last >= 0) begin
        if (axi_rvalid && axi_rready) begin
          if (axi_rid == 2'(RD_DESC) && axi_rlast && bus_events[last].descriptor_done < 0) begin
            bus_events[last].descriptor_done = cycle;
          end
          if (axi_rid == 2'(RD_SIG)) begin
            bus_events[last].sig_beats++;
            bus_events[last].sig_last = cycle;
          end
          if (axi_rresp != AXI_RESP_OKAY && bus_events[last].first_error < 0) begin
            bus_events[last].first_error = cycle;
            bus_events[last].error_id = int'(axi_rid);
          end
        end
        if (axi_bvalid && axi_bready && axi_bid == 2'(WR_RESULT) &&
            axi_bresp != AXI_RESP_OKAY && bus_events[last].first_error < 0) begin
          bus_events[last].first_error = cycle;
          bus_events[last].error_id = int'(axi_bid);
          bus_events[last].error_write = 1'b1;
        end
      end
      if (axi_awvalid && axi_awready && axi_awid == 2'(WR_RESULT) &&
          axi_awaddr >= list_watch_base && axi_awaddr < list_watch_end) begin
        list_writes_seen++;
      end
      if (axi_awvalid && axi_awid == 2'(WR_COMPLETION) && !completion_pending) begin
        completion_pending = 1'b1;
        if (completion_seen < bus_events.size()) begin
          bus_events[completion_seen].completion_valid = cycle;
        end
      end
      if (axi_bvalid && axi_bready && axi_bid == 2'(WR_COMPLETION)) begin
        if (completion_seen < bus_events.size()) begin
          bus_events[completion_seen].completion_response = cycle;
          bus_events[completion_seen].completion_resp = axi_bresp;
        end
        completion_seen++;
        completion_pending = 1'b0;
        if (stream_active) begin
          arm_stream_job(completion_seen);
        end
      end
    end
  end

  // Shadow registers of the last job that passed its checks
  int           shadow_job = -1;
  logic [511:0] shadow_descriptor;
  logic [16:0]  shadow_pointer;

  always @(negedge rst_n) begin
    shadow_job = -1;
  end

  task automatic check_job_shadow(int index);
    logic [127:0] entry;
    logic [511:0] desc;
    entry = expected_completion(jobs[index]);
    if ((jobs[index].model_status == 0 ||
         jobs[index].model_status == int'(STATUS_STREAM_ERROR)) &&
        !jobs[index].forced_zero_tag && !jobs[index].params_kept) begin
      for (int beat = 0; beat < 4; beat++) begin
        desc[beat*128 +: 128] = mem.read_beat(jobs[index].desc_addr + 32'(16 * beat));
      end
      shadow_job = index;
      shadow_descriptor = desc;
      shadow_pointer = entry[48:32];
    end
    if (shadow_job < 0) begin
      desc = '0;
      entry = '0;
    end else begin
      desc = shadow_descriptor;
      entry[48:32] = shadow_pointer;
    end
    reg_expect(REG_JOB_TAG, desc[31:0], '1, "JOB_TAG");
    reg_expect(REG_JOB_INDEX, 32'(entry[48:32]), 32'h1_ffff, "JOB_INDEX");
    reg_expect(REG_JOB_SHAPE, desc[63:32], '1, "JOB_SHAPE");
    reg_expect(REG_JOB_ANTENNAS, desc[95:64], '1, "JOB_ANTENNAS");
    reg_expect(REG_JOB_INV_SIGMA2, desc[127:96], '1, "JOB_INV_SIGMA2");
    reg_expect(REG_JOB_EXIT_LO, desc[415:384], '1, "JOB_EXIT_LO");
    reg_expect(REG_JOB_EXIT_HI, 32'(desc[422:416]), '1, "JOB_EXIT_HI");
    reg_expect(REG_JOB_DECIDE_LO, desc[479:448], '1, "JOB_DECIDE_LO");
    reg_expect(REG_JOB_DECIDE_HI, 32'(desc[486:480]), '1, "JOB_DECIDE_HI");
  endtask

  // Helpers
  function automatic logic [31:0] abort_request(int index, bit stale = 1'b0);
    logic [16:0] pointer;
    pointer = ring_pointer(index % (2 * ring_size), ring_size);
    pointer[16] = pointer[16] ^ stale;
    return {1'b1, 14'd0, pointer};
  endfunction

  task automatic wait_phase(job_phase_e phase);
    logic [31:0] status;
    do begin
      reg_read(REG_STATUS, status);
    end while (status[7:4] != 4'(phase));
  endtask

  function automatic int completion_writes_logged();
    int count;
    count = 0;
    foreach (mem.wr_log[i]) begin
      if (mem.wr_log[i].id == 2'(WR_COMPLETION)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Registers after a job whose entry is not OK
  task automatic check_failed_job(int index);
    reg_expect(REG_LAST_SWEEPS, 0, 32'hff, "LAST_SWEEPS after a failed job");
    reg_expect(REG_LAST_UPDATES, 0, '1, "LAST_UPDATES after a failed job");
    reg_expect(REG_FLAGS, 0, 32'hf, "FLAGS after a failed job");
    reg_expect(REG_RING_HEAD, 32'(ring_pointer(ring_tail % (2 * ring_size), ring_size)),
               32'h1_ffff, "RING_HEAD past the failed job");
  endtask

  // Every register at its reset value
  task automatic check_all_reset_values();
    logic [11:0] zero_regs[$] = '{REG_CTRL, REG_ERROR, REG_FLAGS, REG_INT_STATUS,
                                  REG_INT_ENABLE, REG_RING_BASE, REG_RING_SIZE, REG_RING_HEAD,
                                  REG_RING_TAIL, REG_CQ_BASE, REG_CQ_SIZE, REG_CQ_HEAD,
                                  REG_CQ_TAIL, REG_SIG_TAG, REG_SIG_BASE, REG_SIG_SHAPE,
                                  REG_JOB_TAG, REG_JOB_INDEX, REG_JOB_SHAPE, REG_JOB_ANTENNAS,
                                  REG_JOB_INV_SIGMA2, REG_JOB_EXIT_LO, REG_JOB_EXIT_HI,
                                  REG_JOB_DECIDE_LO, REG_JOB_DECIDE_HI, REG_LAST_CYCLES,
                                  REG_LAST_UPDATES, REG_LAST_SWEEPS};
    check_reset_values();
    foreach (zero_regs[i]) begin
      reg_expect(zero_regs[i], 0, '1, $sformatf("register %03h after reset", zero_regs[i]));
    end
  endtask

  // Holds that keep a job in one phase, set before it is submitted
  longint phase_desc_bursts;
  longint phase_sy_bursts;
  longint phase_completion_bursts;
  longint phase_sig_beats;
  int     phase_completions_logged;

  task automatic arm_phase(string phase, int index);
    phase_desc_bursts = mem.rd_bursts[RD_DESC];
    phase_sy_bursts = mem.rd_bursts[RD_SY];
    phase_completion_bursts = mem.wr_bursts[WR_COMPLETION];
    phase_sig_beats = mem.rd_beats[RD_SIG];
    phase_completions_logged = completion_writes_logged();
    list_watch_base = jobs[index].list_base;
    list_watch_end = jobs[index].list_base + 32'(16 * jobs[index].list_capacity);
    list_writes_seen = 0;
    case (phase)
      "fetch", "check": mem.rd_hold[RD_DESC] = 1'b1;
      "sigma_y":    mem.rd_hold[RD_SY] = 1'b1;
      "completion": mem.b_hold[WR_COMPLETION] = 1'b1;
      default: ;
    endcase
  endtask

  function automatic bit holding();
    return mem.rd_hold != '0 || mem.b_hold != '0;
  endfunction

  function automatic void release_holds();
    mem.rd_hold = '0;
    mem.b_hold = '0;
  endfunction

  // Waits until the submitted job is in the named phase; returns STATUS.PHASE
  task automatic reach_phase(string phase, int delay, output logic [3:0] seen);
    logic [31:0] status;
    case (phase)
      "fetch":      wait (mem.rd_bursts[RD_DESC] > phase_desc_bursts);
      "check": begin
        wait (mem.rd_bursts[RD_DESC] > phase_desc_bursts);
        release_holds();
        repeat (delay) @(posedge clk);
      end
      "signatures": wait (mem.rd_beats[RD_SIG] - phase_sig_beats >= longint'(delay));
      "sigma_y": begin
        wait (mem.rd_bursts[RD_SY] > phase_sy_bursts);
        repeat (delay) @(posedge clk);
      end
      "sweep": begin
        wait_phase(PHASE_SWEEP);
        repeat (delay) @(posedge clk);
      end
      "scan":       wait_phase(PHASE_RESULTS);
      "list": begin
        wait_phase(PHASE_RESULTS);
        mem.b_hold[WR_RESULT] = 1'b1;
        wait (list_writes_seen > 0);
      end
      // Polled on the clock, because Verilator never wakes a wait on a
      // function of the write log
      "completion": begin
        while (completion_writes_logged() <= phase_completions_logged) begin
          @(posedge clk);
        end
      end
      "cq_wait":    wait_phase(PHASE_CQ_WAIT);
      default:      fail({"unknown phase ", phase});
    endcase
    reg_read(REG_STATUS, status);
    seen = status[7:4];
    case (phase)
      "fetch":                 phase_check(phase, seen, PHASE_FETCH, PHASE_FETCH);
      "check":                 phase_check(phase, seen, PHASE_FETCH, PHASE_LOAD);
      "signatures", "sigma_y": phase_check(phase, seen, PHASE_LOAD, PHASE_LOAD);
      "sweep":                 phase_check(phase, seen, PHASE_SWEEP, PHASE_SWEEP);
      "scan":                  phase_check(phase, seen, PHASE_RESULTS, PHASE_RESULTS);
      "list":                  phase_check(phase, seen, PHASE_RESULTS, PHASE_DRAIN);
      "completion":            phase_check(phase, seen, PHASE_COMPLETE, PHASE_COMPLETE);
      "cq_wait":               phase_check(phase, seen, PHASE_CQ_WAIT, PHASE_CQ_WAIT);
      default: ;
    endcase
  endtask

  function automatic void phase_check(string phase, logic [3:0] seen, job_phase_e low,
                                      job_phase_e high);
    if (seen < 4'(low) || seen > 4'(high)) begin
      fail($sformatf("job meant to be in phase %s shows PHASE %0d", phase, seen));
    end else begin
      $display("tb_top: %s reached, PHASE %0d at cycle %0d", phase, seen, cycle);
    end
  endfunction

  // A failed job must not write its entry while a transfer it started is
  // still held in the memory model
  task automatic check_no_completion_while_held();
    if (!holding()) begin
      return;
    end
    repeat (300) @(posedge clk);
    if (mem.wr_bursts[WR_COMPLETION] != phase_completion_bursts) begin
      fail("completion written while a transfer of the job was outstanding");
    end
    release_holds();
  endtask

  // Phase in which the last abort reached the job controller
  job_phase_e abort_seen_phase;

`ifndef DMN_TB_NO_PROBES
  always @(posedge clk) begin
    if (dut.u_core.regs_ctrl_abort_valid) begin
      abort_seen_phase <= dut.u_core.ctrl_regs_status.phase;
    end
  end
`endif

  // A job aborted before its descriptor is complete has a zero tag, and one
  // aborted before it passed its checks leaves the JOB_* registers alone. The
  // check phase lasts two cycles, so that test sweeps the abort over the
  // fetch, the check and the load and takes the rules from where it landed.
  function automatic bit abort_zero_tag(string phase);
    return phase == "fetch" || phase == "check" && abort_seen_phase == PHASE_FETCH;
  endfunction

  // Rings after a reset inside a repeated run. In the sample top the source
  // first drops the rest of its frame, and the Σ_y check starts again at job 0.
  task automatic rings_after_reset();
    if (SAMPLE_TOP) begin
      while (!src.idle()) begin
        @(posedge clk);
      end
    end
    configure_rings();
    if (SAMPLE_TOP) begin
      sy_start(0);
    end
  endtask

  // Waits until the job's completion entry is in the queue, and leaves it there
  task automatic wait_completion_written(int index);
    logic [31:0] tail;
    do begin
      repeat (32) @(posedge clk);
      reg_read(REG_CQ_TAIL, tail);
    end while (tail == 32'(ring_pointer(completed % (2 * cq_size), cq_size)));
    check_completion(index, completed % cq_size);
  endtask

  // Abort in one phase of one job; the other jobs run clean. With
  // ABORT_REPEAT, job 0 is first aborted that many times, one cycle later
  // each time, with a reset in between.
  task automatic test_abort_phase();
    string phase;
    int target;
    int delay;
    int repeats;
    longint baseline;
    logic [3:0] seen;
    phase = arg_str("ABORT_AT", "sweep");
    target = arg_int("ABORT_JOB", 0);
    delay = arg_int("ABORT_DELAY", 0);
    repeats = arg_int("ABORT_REPEAT", 0);
    set_budget(2);
    budget += longint'(repeats) * (4000 + delay + repeats);
    for (int k = 0; k < repeats; k++) begin
      load_job(0);
      arm_phase(phase, 0);
      submit(1);
      reach_phase(phase, delay + k, seen);
      reg_write(REG_ABORT, abort_request(0));
      check_no_completion_while_held();
      jobs[0].forced_status = 8'(STATUS_ABORTED);
      repeat (2) @(posedge clk);
      jobs[0].forced_zero_tag = abort_zero_tag(phase);
      jobs[0].params_kept = abort_seen_phase <= PHASE_CHECK;
      $display("tb_top: abort at offset %0d landed in phase %0d", delay + k, abort_seen_phase);
      collect(0);
      check_failed_job(0);
      check_job_registers(0);
      apply_reset();
      rings_after_reset();
      mem.clear_counters();
      completed = 0;
      submitted = 0;
      visible_at_clear = 0;
      jobs[0].forced_status = 8'hff;
      jobs[0].forced_zero_tag = 1'b0;
      jobs[0].params_kept = 1'b0;
    end
    if (repeats > 0) begin
      $display("tb_top: job 0 aborted at %0d cycle offsets in phase %s", repeats, phase);
    end
    for (int i = 0; i < jobs.size(); i++) begin
      load_job(i);
      baseline = mem.rd_beats[RD_SIG];
      if (i == target) begin
        arm_phase(phase, i);
      end
      submit(1);
      // Under cq_wait the entry of the job ahead stays in the queue until
      // the target has been aborted
      if (phase == "cq_wait" && i == target - 1) begin
        wait_completion_written(i);
        continue;
      end
      if (i == target) begin
        reach_phase(phase, delay, seen);
        reg_write(REG_ABORT, abort_request(i));
        $display("tb_top: abort of job %0d accepted at cycle %0d", i, apb.last_done_cycle);
        if (phase == "cq_wait") begin
          jobs[i].forced_status = 8'(STATUS_ABORTED);
          repeat (100) @(posedge clk);
          reg_expect(REG_STATUS, 32'h0002_0000, 32'h0002_0000, "STATUS.CQ_FULL after the abort");
          collect(i - 1);
        end else if (phase == "completion") begin
          // The completion is issued, so the abort has no effect
          repeat (100) @(posedge clk);
          reg_expect(REG_CQ_TAIL, 0, '1, "CQ_TAIL while the completion response is held");
          release_holds();
        end else begin
          jobs[i].forced_status = 8'(STATUS_ABORTED);
          repeat (2) @(posedge clk);
          jobs[i].forced_zero_tag = abort_zero_tag(phase);
          jobs[i].params_kept = abort_seen_phase <= PHASE_CHECK;
          check_no_completion_while_held();
        end
        release_holds();
      end
      collect(i);
      check_sig_beats(i, baseline);
      if (i == target) begin
        if (phase == "completion") begin
          reg_expect(REG_ERROR, 0, 32'h8, "ERROR.ABORT after an abort past the completion issue");
        end else begin
          check_failed_job(i);
        end
      end
      check_job_registers(i);
    end
  endtask

  // Completion write error with the next job already queued
  task automatic test_completion_error_queued();
    logic [31:0] value;
    if (jobs.size() < 2) begin
      fail("the queued completion error test needs two jobs");
      return;
    end
    set_budget(2);
    mem.fail_write_burst(WR_COMPLETION, 0, AXI_RESP_SLVERR);
    load_job(0);
    load_job(1);
    submit(2);
    do begin
      repeat (32) @(posedge clk);
      reg_read(REG_ERROR, value);
    end while (!value[0]);

    // With two contexts the queued job was fetched into the other context,
    // is stopped by the halt and counts as consumed
    if (design_contexts > 1) begin
      repeat (500) @(posedge clk);
      reg_expect(REG_STATUS, 32'h0000_0092, 32'h0000_00f2, "STATUS after halt");
      reg_expect(REG_RING_HEAD, 2, 32'h1_ffff, "RING_HEAD with both jobs consumed");
      reg_expect(REG_CQ_TAIL, 0, '1, "CQ_TAIL after a failed completion write");
      reg_write(REG_ERROR, 32'h1);
      reg_write(REG_INT_STATUS, 32'h3);
      reg_write(REG_CTRL, ctrl_run);
      lost = 2;
      jobs[0].pending = 1'b0;
      jobs[1].pending = 1'b0;
      for (int i = 2; i < jobs.size(); i++) begin
        load_job(i);
        submit(1);
        collect(i);
        check_job_registers(i);
      end
      return;
    end

    // Halted with the queued job untouched
    repeat (500) @(posedge clk);
    reg_expect(REG_CTRL, 0, 32'h1, "CTRL.ENABLE after halt");
    reg_expect(REG_STATUS, 32'h0000_0092, 32'h0000_00f3, "STATUS after halt");
    reg_expect(REG_INT_STATUS, 32'h2, 32'h2, "INT_STATUS.ERROR after halt");
    reg_expect(REG_RING_HEAD, 1, 32'h1_ffff, "RING_HEAD with a job queued behind the halt");
    reg_expect(REG_CQ_TAIL, 0, '1, "CQ_TAIL after a failed completion write");
    reg_expect(REG_LAST_SWEEPS, 0, 32'hff, "LAST_SWEEPS after a failed completion write");
    reg_expect(REG_LAST_UPDATES, 0, '1, "LAST_UPDATES after a failed completion write");
    if (mem.rd_bursts[RD_DESC] != 1) begin
      fail($sformatf("%0d descriptor reads while halted, expected 1", mem.rd_bursts[RD_DESC]));
    end
    if (irq !== 1'b1) begin
      fail("irq low after a halt");
    end

    // Clear, re-enable: the queued job runs and takes the slot that failed
    reg_write(REG_ERROR, 32'h1);
    reg_write(REG_INT_STATUS, 32'h3);
    reg_expect(REG_STATUS, 0, 32'h2, "STATUS.HALTED after clear");
    reg_write(REG_CTRL, ctrl_run);
    lost = 1;
    collect(1);
    check_job_registers(1);
    for (int i = 2; i < jobs.size(); i++) begin
      load_job(i);
      submit(1);
      collect(i);
      check_job_registers(i);
    end
  endtask

  // Reset of the block in one phase of one job. The memory model offers
  // every handshake while rst_n is low, and an APB access starts in the first
  // cycle after the block leaves reset. Later jobs start again at ring index 0.
  task automatic test_reset_phase();
    string phase;
    int target;
    int delay;
    int length;
    longint baseline;
    logic [3:0] seen;
    logic [31:0] value;
    logic slverr;
    phase = arg_str("RESET_AT", "sweep");
    target = arg_int("RESET_JOB", 0);
    delay = arg_int("RESET_DELAY", 0);
    length = arg_int("RESET_CYCLES", 3);
    set_budget(2);
    mem.offer_in_reset = 1'b1;

    // Jobs ahead of the target; under cq_wait the last of them stays in the queue
    for (int i = 0; i < target; i++) begin
      load_job(i);
      submit(1);
      if (phase == "cq_wait" && i == target - 1) begin
        wait_completion_written(i);
        reg_expect(REG_STATUS, 32'h0002_0000, 32'h0002_0000, "STATUS.CQ_FULL");
      end else begin
        collect(i);
        check_job_registers(i);
      end
    end

    load_job(target);
    arm_phase(phase, target);
    submit(1);
    reach_phase(phase, delay, seen);

    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    release_holds();
    rst_n = 1'b1;
    stream_after_reset();
    @(negedge clk);
    apb.transfer(1'b0, REG_ID, '0, '0, value, slverr);
    if (value !== ID_EXPECTED || slverr !== 1'b0 || apb.last_waits != 0) begin
      fail($sformatf("APB read in the first cycle after reset: %h, PSLVERR %0d, %0d waits",
                     value, slverr, apb.last_waits));
    end
    mem.offer_in_reset = 1'b0;
    check_all_reset_values();

    // The rest start from an empty ring and must reload their signatures. In
    // the sample top the source first finishes the frame it was sending.
    while (!src.idle()) begin
      @(posedge clk);
    end
    configure_rings();
    mem.clear_counters();
    submitted = 0;
    completed = 0;
    visible_at_clear = 0;
    for (int i = 0; i <= target; i++) begin
      jobs.delete(0);
    end
    sy_start(0);
    for (int i = 0; i < jobs.size(); i++) begin
      load_job(i);
      baseline = mem.rd_beats[RD_SIG];
      submit(1);
      collect(i);
      if (i == 0 && mem.rd_beats[RD_SIG] - baseline != 2 * jobs[i].num_users) begin
        fail($sformatf("first job after reset read %0d signature beats, expected %0d",
                       mem.rd_beats[RD_SIG] - baseline, 2 * jobs[i].num_users));
      end
      check_job_registers(i);
    end
  endtask

  // Random job stream
  localparam int MARGIN = 16;

  int stream_window = 1;

  task automatic read_stream_plan();
    int fd;
    string line;
    int count;
    int index;
    fd = $fopen({case_dir, "/stream.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", case_dir, "/stream.txt"});
      return;
    end
    void'($fgets(line, fd));
    if ($sscanf(line, "stream jobs %d ring %d cq %d window %d", count, ring_size, cq_size,
                stream_window) != 4) begin
      fail({"bad first line in stream.txt: ", line});
    end
    while ($fgets(line, fd) > 0) begin
      stream_job_t entry;
      string error;
      int stale;
      int barrier;
      if (line.len() == 0 || line[0] == "#") begin
        continue;
      end
      if ($sscanf(line, "job %d stall %d latency %d hold %d abort %d stale %d error %s %d %d barrier %d",
                  index, entry.stall, entry.latency, entry.hold, entry.abort_delay, stale, error,
                  entry.error_id, entry.error_skip, barrier) != 10 ||
          index != stream_plan.size()) begin
        fail({"bad line in stream.txt: ", line});
        break;
      end
      entry.stale = stale != 0;
      entry.error = error;
      entry.barrier = barrier != 0;
      entry.abort_sent = 1'b0;
      entry.abort_accepted = -1;
      stream_plan.push_back(entry);
    end
    $fclose(fd);
    if (stream_plan.size() != count || count != jobs.size()) begin
      fail($sformatf("stream.txt plans %0d of %0d jobs, %0d generated", stream_plan.size(), count,
                     jobs.size()));
    end
  endtask

  // Statuses the job may end with, from the order of its causes. A cause
  // within MARGIN cycles of the first may win as well, since each is seen
  // some cycles after its bus event. An abort counts until the completion is
  // issued, which is a few cycles before its AWVALID.
  bit allowed_status[8];
  bit zero_tag_allowed;
  bit tag_allowed;

  function automatic void stream_outcome(int index);
    job_events_t event_seen;
    longint abort_at;
    bit abort_possible;
    bit abort_sure;
    event_seen = bus_events[index];
    abort_at = stream_plan[index].abort_accepted + 1;
    abort_possible = stream_plan[index].abort_sent && !stream_plan[index].stale &&
                     abort_at <= event_seen.completion_valid;
    abort_sure = abort_possible && abort_at < event_seen.completion_valid - MARGIN;
    foreach (allowed_status[i]) begin
      allowed_status[i] = 1'b0;
    end
    zero_tag_allowed = 1'b0;
    tag_allowed = 1'b0;
    for (int with_abort = 0; with_abort < 2; with_abort++) begin
      longint times[3];
      int statuses[3];
      longint first;
      if (with_abort == 1 && !abort_possible || with_abort == 0 && abort_sure) begin
        continue;
      end
      times = '{-1, -1, -1};
      statuses = '{int'(STATUS_PARAM_ERROR), int'(STATUS_BUS_ERROR), int'(STATUS_ABORTED)};
      if (jobs[index].model_status == int'(STATUS_PARAM_ERROR) &&
          !(event_seen.first_error >= 0 && event_seen.error_id == RD_DESC)) begin
        times[0] = event_seen.descriptor_done;
      end
      times[1] = event_seen.first_error;
      if (with_abort == 1) begin
        times[2] = abort_at;
      end
      first = -1;
      foreach (times[i]) begin
        if (times[i] >= 0 && (first < 0 || times[i] < first)) begin
          first = times[i];
        end
      end
      if (first < 0) begin
        allowed_status[jobs[index].model_status] = 1'b1;
        tag_allowed = 1'b1;
        continue;
      end
      foreach (times[i]) begin
        if (times[i] >= 0 && times[i] <= first + MARGIN) begin
          allowed_status[statuses[i]] = 1'b1;
          if (i == 1 && event_seen.error_id == RD_DESC && !event_seen.error_write) begin
            zero_tag_allowed = 1'b1;
          end else if (i == 2 && times[i] <= event_seen.descriptor_done + MARGIN) begin
            zero_tag_allowed = 1'b1;
            if (times[i] >= event_seen.descriptor_done - MARGIN) begin
              tag_allowed = 1'b1;
            end
          end else begin
            tag_allowed = 1'b1;
          end
        end
      end
    end
  endfunction

  // Resident signature set as the host can tell it from the bus
  bit          resident_known = 1'b1;
  bit          resident_valid = 1'b0;
  logic [31:0] resident_tag;
  logic [31:0] resident_base;
  int          resident_users;
  int          resident_length;

  function automatic bit same_set(int index);
    return resident_valid && resident_tag == jobs[index].sig_tag &&
           resident_base == jobs[index].sig_base && resident_users == jobs[index].num_users &&
           resident_length == jobs[index].sig_len;
  endfunction

  function automatic void make_resident(int index);
    resident_known = 1'b1;
    resident_valid = 1'b1;
    resident_tag = jobs[index].sig_tag;
    resident_base = jobs[index].sig_base;
    resident_users = jobs[index].num_users;
    resident_length = jobs[index].sig_len;
  endfunction

  function automatic void track_signatures(int index, int status);
    job_events_t event_seen;
    longint expected;
    longint full;
    longint cause;
    event_seen = bus_events[index];
    full = 2 * jobs[index].num_users;
    expected = -1;
    if (status == int'(STATUS_PARAM_ERROR)) begin
      expected = 0;
    end else if (resident_known) begin
      expected = same_set(index) ? 0 : full;
    end

    if (status == int'(STATUS_OK)) begin
      make_resident(index);
    end else if (status != int'(STATUS_PARAM_ERROR)) begin
      // Aborted or bus error: the set is valid only after a load that
      // finished well before the cause
      cause = event_seen.first_error;
      if (stream_plan[index].abort_sent && !stream_plan[index].stale &&
          (cause < 0 || stream_plan[index].abort_accepted < cause)) begin
        cause = stream_plan[index].abort_accepted + 1;
      end
      if (expected == 0) begin
        // no load needed, so the resident set stays as it was
      end else if (event_seen.sig_beats == full && cause > event_seen.sig_last + MARGIN) begin
        make_resident(index);
      end else if (event_seen.sig_beats > 0 && event_seen.sig_beats < full) begin
        resident_known = 1'b1;
        resident_valid = 1'b0;
      end else begin
        resident_known = 1'b0;
      end
      if (expected == full) begin
        expected = -1;
      end
    end

    if (expected >= 0) begin
      stream_beats_checked++;
    end
    if (expected >= 0 && event_seen.sig_beats != expected) begin
      fail($sformatf("stream job %0d read %0d signature beats, expected %0d", index,
                     event_seen.sig_beats, expected));
    end
  endfunction

  // What the stream reached
  int stream_status_count[8];
  int stream_aborts_ignored = 0;
  int stream_errors_unfired = 0;
  int stream_early_exits = 0;
  int stream_beats_checked = 0;
  int stream_queue_full = 0;

  // Checks one stream entry against its job
  task automatic check_stream_entry(int index, logic [127:0] seen);
    logic [127:0] expected;
    int status;
    expected = jobs[index].completion;
    status = int'(seen[63:56]);
    stream_outcome(index);
    if (seen[48:32] !== expected[48:32]) begin
      fail($sformatf("stream job %0d entry names ring pointer %h, expected %h", index,
                     seen[48:32], expected[48:32]));
    end
    if (status > 7 || !allowed_status[status]) begin
      fail($sformatf("stream job %0d ended with status %0d (%s)", index, status,
                     $sformatf("abort %0d, error %0d, fetch %0d, completion %0d",
                               stream_plan[index].abort_accepted, bus_events[index].first_error,
                               bus_events[index].fetch, bus_events[index].completion_valid)));
      return;
    end
    if (status == int'(STATUS_OK) || status == int'(STATUS_PARAM_ERROR)) begin
      if (seen !== expected) begin
        fail($sformatf("stream job %0d completion %h, expected %h", index, seen, expected));
      end else if (status == int'(STATUS_OK)) begin
        check_results(index);
      end
    end else begin
      if (seen[127:64] !== '0 || seen[55:49] !== '0) begin
        fail($sformatf("stream job %0d status %0d with flags or counts: %h", index, status, seen));
      end
      if (!(seen[31:0] === '0 && zero_tag_allowed || seen[31:0] === expected[31:0] &&
            tag_allowed)) begin
        fail($sformatf("stream job %0d status %0d with tag %h", index, status, seen[31:0]));
      end
    end
    track_signatures(index, status);
    stream_status_count[status]++;
    if (status == int'(STATUS_OK) && seen[67]) begin
      stream_early_exits++;
    end
    if (stream_plan[index].abort_sent && status != int'(STATUS_ABORTED)) begin
      stream_aborts_ignored++;
    end
    if ((stream_plan[index].error == "read" || stream_plan[index].error == "write") &&
        bus_events[index].first_error < 0) begin
      stream_errors_unfired++;
    end
    $display("tb_top: stream job %0d status %0d%s", index, status,
             stream_plan[index].abort_sent ? $sformatf(" (%sabort at %0d, completion at %0d)",
                                                stream_plan[index].stale ? "stale " : "",
                                                stream_plan[index].abort_accepted,
                                                bus_events[index].completion_valid) : "");
  endtask

  task automatic stream_submit(int index);
    load_job(index);
    ring_tail++;
    reg_write(REG_RING_TAIL, 32'(ring_pointer(ring_tail % (2 * ring_size), ring_size)));
  endtask

  task automatic send_stream_aborts(int first, int last);
    for (int j = first; j < last; j++) begin
      if (stream_plan[j].abort_delay < 0 || stream_plan[j].abort_sent || bus_events.size() <= j ||
          cycle < bus_events[j].fetch + stream_plan[j].abort_delay) begin
        continue;
      end
      stream_plan[j].abort_sent = 1'b1;
      // A later job with the same ring pointer must not be running
      if (bus_events.size() - 1 - j >= 2 * int'(ring_size) - 2) begin
        continue;
      end
      reg_write(REG_ABORT, abort_request(j, stream_plan[j].stale));
      stream_plan[j].abort_accepted = apb.last_done_cycle;
    end
  endtask

  // Halt after a failed completion write: checked, cleared and re-enabled
  task automatic stream_halt(int index, int entries);
    logic [31:0] value;
    do begin
      repeat (16) @(posedge clk);
      reg_read(REG_STATUS, value);
    end while (!value[1]);
    reg_expect(REG_STATUS, 32'h0000_0092, 32'h0000_00f3, "STATUS after halt");
    reg_expect(REG_CTRL, 0, 32'h1, "CTRL.ENABLE after halt");
    reg_expect(REG_ERROR, 32'h1, 32'h1, "ERROR.HALT after halt");
    reg_expect(REG_INT_STATUS, 32'h2, 32'h2, "INT_STATUS.ERROR after halt");
    reg_expect(REG_CQ_TAIL, 32'(ring_pointer(entries % (2 * cq_size), cq_size)), '1,
               "CQ_TAIL after a failed completion write");
    reg_write(REG_ERROR, 32'h1);
    reg_write(REG_INT_STATUS, 32'h2);
    reg_write(REG_CTRL, ctrl_run);
    $display("tb_top: stream job %0d completion write failed, engine halted and re-enabled",
             index);
  endtask

  task automatic test_stream();
    int finished;
    int next_submit;
    int entries;
    int popped;
    int checked_mark;
    int cleared_mark;
    longint seen_at[$];
    int entry_job[$];
    bit queue_was_full;
    longint total;
    logic [31:0] tail;
    // Two contexts fetch the next job before a completion, which the error
    // plans below, armed between jobs, cannot follow
    if (design_contexts > 1) begin
      test_random_stream();
      return;
    end
    read_stream_plan();
    if (errors > 0) begin
      return;
    end
    configure_rings();
    total = 100000;
    foreach (jobs[i]) begin
      total += job_budget(jobs[i]) * (1 + stream_plan[i].stall / 10) + stream_plan[i].hold;
    end
    budget = cycle + total;
    $display("tb_top: stream of %0d jobs, ring %0d, queue %0d, window %0d", jobs.size(),
             ring_size, cq_size, stream_window);

    stream_active = 1'b1;
    arm_stream_job(0);
    reg_write(REG_CTRL, ctrl_run);
    finished = 0;
    next_submit = 0;
    entries = 0;
    popped = 0;
    cleared_mark = 0;
    queue_was_full = 1'b0;
    while (finished < jobs.size()) begin
      int visible;

      // Submit up to the window; a barrier job waits for an empty queue
      while (next_submit < jobs.size() && next_submit - finished < stream_window &&
             !(stream_plan[next_submit].barrier && next_submit > finished)) begin
        stream_submit(next_submit);
        next_submit++;
      end

      send_stream_aborts(finished, next_submit);

      // A failed completion write: no entry, and the engine halts
      if (finished < bus_events.size() && bus_events[finished].completion_response >= 0 &&
          bus_events[finished].completion_resp != AXI_RESP_OKAY) begin
        if (stream_plan[finished].error != "completion") begin
          fail($sformatf("stream job %0d completion write failed unplanned", finished));
        end
        stream_halt(finished, entries);
        track_signatures(finished, jobs[finished].model_status);
        lost++;
        finished++;
        continue;
      end

      // New entries: each checked at once, popped when its hold expires
      reg_read(REG_CQ_TAIL, tail);
      visible = (int'(tail[16]) * int'(cq_size) + int'(tail[15:0]) + 2 * int'(cq_size) -
                 entries % (2 * int'(cq_size))) % (2 * int'(cq_size));
      if (visible > int'(cq_size) - (entries - popped) || tail[15:0] >= cq_size) begin
        fail($sformatf("CQ_TAIL %h with %0d entries written and %0d popped", tail, entries,
                       popped));
        break;
      end
      if (visible > 0) begin
        logic [31:0] int_status;
        logic [31:0] error_bits;
        logic [31:0] flags;
        logic [4:0]  expected_errors;
        logic [3:0]  expected_flags;
        int          after;
        checked_mark = entries + visible;
        for (int k = entries; k < checked_mark; k++) begin
          if (finished >= jobs.size()) begin
            fail("more completion entries than jobs");
            break;
          end
          check_stream_entry(finished, mem.read_beat(CQ_BASE_ADDR + 32'(16 * (k % cq_size))));
          seen_at.push_back(cycle);
          entry_job.push_back(finished);
          finished++;
        end

        // Sticky bits of the entries written since the last clear
        reg_read(REG_INT_STATUS, int_status);
        reg_read(REG_ERROR, error_bits);
        reg_read(REG_FLAGS, flags);
        expected_errors = '0;
        expected_flags = '0;
        for (int k = cleared_mark; k < checked_mark; k++) begin
          logic [127:0] entry;
          entry = mem.read_beat(CQ_BASE_ADDR + 32'(16 * (k % cq_size)));
          case (entry[63:56])
            8'(STATUS_BUS_ERROR):   expected_errors[1] = 1'b1;
            8'(STATUS_PARAM_ERROR): expected_errors[2] = 1'b1;
            8'(STATUS_ABORTED):     expected_errors[3] = 1'b1;
            8'(STATUS_STREAM_ERROR): expected_errors[4] = 1'b1;
            default: ;
          endcase
          expected_flags |= entry[67:64];
        end
        if (cleared_mark < checked_mark) begin
          if (!int_status[0] || irq !== 1'b1) begin
            fail($sformatf("INT_STATUS %h, irq %0d with new entries", int_status, irq));
          end
          if ((error_bits[4:1] & expected_errors[4:1]) != expected_errors[4:1]) begin
            fail($sformatf("ERROR %h lacks the bits of the new entries", error_bits));
          end
          if ((flags[3:0] & expected_flags) != expected_flags) begin
            fail($sformatf("FLAGS %h lacks the flags %h of the new entries", flags,
                           expected_flags));
          end
        end
        reg_write(REG_INT_STATUS, 32'h1);
        reg_write(REG_ERROR, 32'h1e);
        reg_write(REG_FLAGS, 32'hf);
        reg_read(REG_CQ_TAIL, tail);
        after = (int'(tail[16]) * int'(cq_size) + int'(tail[15:0]) + 2 * int'(cq_size) -
                 entries % (2 * int'(cq_size))) % (2 * int'(cq_size));
        if (after == visible && cleared_mark < checked_mark) begin
          // Nothing new arrived around the reads, so no bit may be set that
          // the checked entries do not explain
          if (error_bits[4:1] != expected_errors[4:1] || flags[3:0] != expected_flags) begin
            fail($sformatf("ERROR %h FLAGS %h, the entries explain %b and %b", error_bits,
                           flags, expected_errors, expected_flags));
          end
        end
        entries = checked_mark;
        cleared_mark = entries + (after - visible);
      end

      // Pop the entries whose hold has expired
      if (entries - popped == int'(cq_size) && !queue_was_full) begin
        stream_queue_full++;
      end
      queue_was_full = entries - popped == int'(cq_size);
      while (popped < entries &&
             cycle >= seen_at[popped] + longint'(stream_plan[entry_job[popped]].hold)) begin
        popped++;
      end
      reg_write(REG_CQ_HEAD, 32'(ring_pointer(popped % (2 * cq_size), cq_size)));
      repeat (8) @(posedge clk);
    end

    // Drained and idle
    while (popped < entries) begin
      popped++;
    end
    reg_write(REG_CQ_HEAD, 32'(ring_pointer(popped % (2 * cq_size), cq_size)));
    stream_active = 1'b0;
    completed = entries;
    repeat (50) @(posedge clk);
    reg_expect(REG_STATUS, 32'h0001_0000, 32'h0001_0001, "STATUS at the end of the stream");
    reg_expect(REG_RING_HEAD, 32'(ring_pointer(ring_tail % (2 * ring_size), ring_size)),
               32'h1_ffff, "RING_HEAD at the end of the stream");
    if (bus_events.size() != jobs.size()) begin
      fail($sformatf("%0d descriptor reads for %0d jobs", bus_events.size(), jobs.size()));
    end
    if (early_fetches != 0) begin
      // The error plans are armed between jobs, so they need one job at a time
      fail($sformatf("%0d descriptors fetched before the previous completion's response",
                     early_fetches));
    end
    $display("MEASURE stream %s %s",
             $sformatf("jobs=%0d ok=%0d param=%0d bus=%0d aborted=%0d halted=%0d early_exit=%0d",
                       jobs.size(), stream_status_count[STATUS_OK],
                       stream_status_count[STATUS_PARAM_ERROR],
                       stream_status_count[STATUS_BUS_ERROR], stream_status_count[STATUS_ABORTED],
                       lost, stream_early_exits),
             $sformatf("aborts_without_effect=%0d errors_not_reached=%0d queue_full_seen=%0d reloads_checked=%0d cycles=%0d",
                       stream_aborts_ignored, stream_errors_unfired, stream_queue_full,
                       stream_beats_checked, cycle));
  endtask
