// Two-context job controller corner cases of tb_top (included inside the module)

  // Context phases of both banks, for the log
  task automatic context_phases(output string text);
    logic [31:0] status;
    text = "";
    for (int c = 0; c < int'(CONTEXTS); c++) begin
      reg_read(ctx_reg(c, BANK_STATUS), status);
      text = {text, $sformatf(" context%0d=%0d", c, status[0] ? int'(status[7:4]) : -1)};
    end
  endtask

  task automatic wait_until_cycle(longint target);
    while (cycle < target) begin
      @(negedge clk);
    end
  endtask

  // Signature reads after a failure: the reload of the waiting job, which
  // must read its whole set exactly once
  function automatic void check_reload_after(longint cut, int index, string label);
    int users;
    int beats;
    bit covered[$];
    bit twice;
    users = jobs[index].num_users;
    for (int i = 0; i < 2 * users; i++) begin
      covered.push_back(1'b0);
    end
    beats = 0;
    twice = 1'b0;
    foreach (sig_ar_cycles[i]) begin
      if (sig_ar_cycles[i] <= cut) begin
        continue;
      end
      beats += sig_ar_beats[i];
      for (int beat = 0; beat < sig_ar_beats[i]; beat++) begin
        longint offset;
        offset = (longint'(sig_ar_addrs[i]) - longint'(jobs[index].sig_base)) / 16 + beat;
        if (offset < 0 || offset >= 2 * users) begin
          fail($sformatf("%s: signature read at %h outside the set of job %0d", label,
                         sig_ar_addrs[i], index));
        end else begin
          twice |= covered[offset];
          covered[offset] = 1'b1;
        end
      end
    end
    if (beats != 2 * users || twice) begin
      fail($sformatf("%s: %0d signature beats read after cycle %0d, expected the %0d of one load",
                     label, beats, cut, 2 * users));
    end
  endfunction

  // Job 0 loads the set with its signature data held, and job 1, on the same
  // set, has its descriptor held. The descriptor is let go, and job 0 is
  // aborted (FAULT_KIND=abort) or takes an error response on its first
  // signature burst (FAULT_KIND=error) OFFSET_LOW to OFFSET_HIGH cycles after
  // that, one run per offset with a reset between runs. Some offset lands
  // the failure in the cycle of job 1's check. Job 1 must then load the set
  // itself and match the model.
  task automatic test_ctx_set_race();
    string kind;
    int low;
    int high;
    longint nearest;
    longint farthest;
    bit is_abort;
    kind = arg_str("FAULT_KIND", "abort");
    low = arg_int("OFFSET_LOW", 2);
    high = arg_int("OFFSET_HIGH", 20);
    is_abort = kind == "abort";
    nearest = 1 << 30;
    farthest = -(1 << 30);
    if (CONTEXTS == 1 || jobs.size() != 2) begin
      fail("the set race needs two contexts and two jobs");
      return;
    end
    if (kind != "abort" && kind != "error") begin
      fail({"unknown FAULT_KIND ", kind});
      return;
    end
    set_budget(high - low + 2);

    // Fixed timing, so that each offset is one cycle from the next
    mem.set_stalls(0, 0, 0, 0, 0);
    mem.set_latency(4, 4, 4, 4);
    mem.reorder = 1;
    mem.interleave = 1;

    for (int offset = low; offset <= high; offset++) begin
      longint release_cycle;
      longint failure_cycle;
      longint limit;
      logic [31:0] shape;
      logic [31:0] resident_tag;
      string phases;
      if (offset > low) begin
        apply_reset();
        rings_after_reset();
        mem.clear_counters();
        mem.clear_errors();
        completed = 0;
        submitted = 0;
        visible_at_clear = 0;
      end
      foreach (jobs[i]) begin
        jobs[i].forced_status = 8'hff;
      end
      ctx_begin();
      sig_ar_cycles.delete();
      sig_ar_addrs.delete();
      sig_ar_beats.delete();
      sig_error_cycle = -1;

      // Job 0 in its load, nothing delivered
      mem.rd_hold[RD_SIG] = 1'b1;
      mem.rd_hold[RD_SY] = 1'b1;
      if (SAMPLE_TOP) begin
        src.hold = 1'b1;
      end
      if (!is_abort) begin
        mem.fail_read_burst(RD_SIG, 0, AXI_RESP_SLVERR);
      end
      submit_jobs(0, 1);
      limit = cycle + 20000;
      while (sig_ar_cycles.size() == 0 && cycle < limit) begin
        @(posedge clk);
      end
      if (sig_ar_cycles.size() == 0) begin
        fail("job 0 never issued a signature read");
        return;
      end

      // Job 1 fetched, its descriptor held
      mem.rd_hold[RD_DESC] = 1'b1;
      submit_jobs(1, 1);
      wait_activity(1, "fetch", 20000);
      repeat (20) @(posedge clk);

      release_cycle = cycle + 4;
      wait_until_cycle(release_cycle);
      mem.rd_hold[RD_DESC] = 1'b0;
      if (is_abort) begin
        // The access phase ends on the edge at release + offset, and the
        // abort acts in the cycle after it
        wait_until_cycle(release_cycle + offset - 2);
        reg_write(REG_ABORT, abort_request(0));
        failure_cycle = apb.last_done_cycle + 1;
        jobs[0].forced_status = 8'(STATUS_ABORTED);
      end else begin
        wait_until_cycle(release_cycle + offset);
        mem.rd_hold[RD_SIG] = 1'b0;
        limit = cycle + 200;
        while (sig_error_cycle < 0 && cycle < limit) begin
          @(posedge clk);
        end
        if (sig_error_cycle < 0) begin
          fail($sformatf("offset %0d: no error response on job 0's signature read", offset));
          return;
        end
        failure_cycle = sig_error_cycle;
        jobs[0].forced_status = 8'(STATUS_BUS_ERROR);
      end
      repeat (30) @(posedge clk);
      if (failure_cycle - activity[1].descriptor_done < nearest) begin
        nearest = failure_cycle - activity[1].descriptor_done;
      end
      if (failure_cycle - activity[1].descriptor_done > farthest) begin
        farthest = failure_cycle - activity[1].descriptor_done;
      end
      context_phases(phases);
      $display("MEASURE set_race kind=%s offset=%0d descriptor_done=%0d failure=%0d failure_from_descriptor=%0d phases%s",
               kind, offset, activity[1].descriptor_done - release_cycle,
               failure_cycle - release_cycle, failure_cycle - activity[1].descriptor_done,
               phases);
      release_holds();
      if (SAMPLE_TOP) begin
        src.hold = 1'b0;
      end

      // Job 1 must end on its own; a hang is reported here, not by the watchdog
      limit = cycle + 4 * job_budget(jobs[1]);
      while (activity[1].completion_response < 0 && cycle < limit) begin
        @(posedge clk);
      end
      if (activity[1].completion_response < 0) begin
        context_phases(phases);
        fail($sformatf("offset %0d (failure %0d cycles after job 1's descriptor): job 1 not complete after %0d cycles,%s",
                       offset, failure_cycle - activity[1].descriptor_done,
                       4 * job_budget(jobs[1]), phases));
        return;
      end
      collect_all(2);
      check_reload_after(failure_cycle + 1, 1,
                         $sformatf("offset %0d", offset));
      reg_read(REG_SIG_SHAPE, shape);
      reg_read(REG_SIG_TAG, resident_tag);
      if (!shape[31] || resident_tag != jobs[1].sig_tag) begin
        fail($sformatf("offset %0d: SIG_SHAPE %h and SIG_TAG %h, expected job 1's set valid",
                       offset, shape, resident_tag));
      end
      check_contexts_empty();
      if (errors > 0) begin
        $display("tb_top: set race run at offset %0d failed", offset);
        return;
      end
    end
    $display("MEASURE set_race_offsets kind=%s first=%0d last=%0d from_descriptor=%0d..%0d",
             kind, low, high, nearest, farthest);

    // The check ends two cycles after the descriptor's last beat, so the
    // failures must reach from that beat to well past the check
    if (nearest > 0 || farthest < 6) begin
      fail($sformatf("failures from %0d to %0d cycles after job 1's descriptor miss its check",
                     nearest, farthest));
    end
  endtask

  // The Σ_y check closes a job at its completion data. A job stopped by a
  // halt writes no entry, so it is closed here without a verdict.
  function automatic void sy_close_stopped(int index);
    if (sy_check && !sy_closed.exists(index)) begin
      sy_closed[index] = 1'b1;
      sy_jobs_closed++;
    end
  endfunction

  // Completion write of job FAIL_JOB fails while the other job still has a
  // record write outstanding (its response held), and job 2 is queued.
  // Software writes ERROR.HALT before STATUS.HALTED is 1. That early clear
  // must not release the context that has already halted: no descriptor is
  // fetched, and the engine halts once the record write has its response.
  // After a clear and CTRL.ENABLE job 2 runs bit-exact in queue slot 0.
  task automatic test_ctx_early_clear();
    int failing;
    int other;
    int records_before;
    longint limit;
    longint desc_before;
    logic [31:0] status;
    logic [31:0] error_value;
    string phases;
    failing = arg_int("FAIL_JOB", 0);
    other = 1 - failing;
    set_budget(2);
    ctx_begin();
    if (CONTEXTS == 1 || jobs.size() != 3) begin
      fail("the early halt clear needs two contexts and three jobs");
      return;
    end
    mem.fail_write_burst(WR_COMPLETION, 0, AXI_RESP_SLVERR);
    mem.b_hold[WR_COMPLETION] = 1'b1;
    submit_jobs(0, 3);

    // First completion issued, its response held
    limit = cycle + 4 * job_budget(jobs[failing]);
    while (mem.wr_bursts[WR_COMPLETION] == 0 && cycle < limit) begin
      @(posedge clk);
    end
    if (mem.wr_bursts[WR_COMPLETION] == 0) begin
      fail("no completion write issued");
      return;
    end
    if (activity[other].completion_issue >= 0 || activity[other].record_first < 0 &&
        activity[other].sy_first < 0) begin
      fail($sformatf("job %0d is not running beside the failing job %0d", other, failing));
    end

    // A record write of the other job left without its response
    mem.b_hold[WR_RESULT] = 1'b1;
    records_before = activity[other].records;
    limit = cycle + 4 * job_budget(jobs[other]);
    while (activity[other].records == records_before && cycle < limit) begin
      @(posedge clk);
    end
    if (activity[other].records == records_before) begin
      fail($sformatf("job %0d wrote no record while the completion was held", other));
      release_holds();
      return;
    end
    repeat (20) @(posedge clk);

    mem.b_hold[WR_COMPLETION] = 1'b0;
    limit = cycle + 2000;
    while (mem.wr_errors == 0 && cycle < limit) begin
      @(posedge clk);
    end
    if (mem.wr_errors == 0) begin
      fail("the completion write never took its error response");
      release_holds();
      return;
    end
    repeat (10) @(posedge clk);
    reg_read(REG_STATUS, status);
    reg_read(REG_ERROR, error_value);
    context_phases(phases);
    $display("MEASURE early_clear before_clear status=%h error=%h phases%s", status,
             error_value, phases);
    if (status[1]) begin
      fail("STATUS.HALTED already 1 with the other job's record write outstanding");
    end

    // Early clear, then no fetch while the other context drains
    desc_before = mem.rd_bursts[RD_DESC];
    reg_write(REG_ERROR, 32'h1);
    repeat (500) @(posedge clk);
    reg_read(REG_STATUS, status);
    context_phases(phases);
    $display("MEASURE early_clear after_clear status=%h descriptor_reads=%0d phases%s", status,
             mem.rd_bursts[RD_DESC] - desc_before, phases);
    if (mem.rd_bursts[RD_DESC] != desc_before) begin
      fail($sformatf("%0d descriptor reads after the early clear of ERROR.HALT",
                     mem.rd_bursts[RD_DESC] - desc_before));
    end
    if (status[1]) begin
      fail("STATUS.HALTED 1 with the other job's record write still outstanding");
    end
    reg_expect(REG_RING_HEAD, 2, 32'h1_ffff, "RING_HEAD during the drain");

    // Drain, then the halt
    release_holds();
    limit = cycle + 20000;
    do begin
      repeat (16) @(posedge clk);
      reg_read(REG_STATUS, status);
    end while (!status[1] && cycle < limit);
    if (!status[1]) begin
      context_phases(phases);
      fail($sformatf("the engine did not halt within 20000 cycles of the drain: STATUS %h,%s",
                     status, phases));
      return;
    end
    reg_expect(REG_STATUS, 32'h0000_0092, 32'h0000_00f3, "STATUS after the halt");
    reg_expect(REG_ERROR, 32'h1, 32'h1, "ERROR.HALT after the halt");
    reg_expect(REG_INT_STATUS, 32'h2, 32'h2, "INT_STATUS.ERROR after the halt");
    reg_expect(REG_CTRL, 0, 32'h1, "CTRL.ENABLE after the halt");
    reg_expect(REG_RING_HEAD, 2, 32'h1_ffff, "RING_HEAD at the halt");
    reg_expect(REG_CQ_TAIL, 0, '1, "CQ_TAIL after the failed completion write");
    for (int c = 0; c < int'(CONTEXTS); c++) begin
      reg_expect(ctx_reg(c, BANK_STATUS), 32'h90, 32'hf0,
                 $sformatf("CTX_STATUS.PHASE of context %0d after the halt", c));
    end
    if (irq !== 1'b1) begin
      fail("irq low after the halt");
    end
    if (mem.rd_bursts[RD_DESC] != desc_before) begin
      fail("descriptor read before the host resumed");
    end
    if (mem.wr_bursts[WR_COMPLETION] != 1) begin
      fail($sformatf("%0d completion writes before the halt, expected the one that failed",
                     mem.wr_bursts[WR_COMPLETION]));
    end

    // Resume from RING_HEAD
    jobs[0].pending = 1'b0;
    jobs[1].pending = 1'b0;
    sy_close_stopped(other);
    lost = 2;
    reg_write(REG_ERROR, 32'h1);
    reg_write(REG_INT_STATUS, 32'h3);
    reg_expect(REG_STATUS, 0, 32'h2, "STATUS.HALTED after the clear");
    reg_write(REG_CTRL, ctrl_run);
    collect_all(1);
    if (order_seen.size() != 1 || order_seen[0] != 2) begin
      fail("job 2 did not take the first queue slot after the halt");
    end
    check_contexts_empty();
  endtask

  // The failed completion response and the ERROR write of a halt clear run
  bit     clear_watch = 1'b0;
  longint clear_response_cycle = -1;
  longint clear_access_cycle = -1;

  always @(posedge clk) begin
    if (clear_watch && rst_n) begin
      if (clear_response_cycle < 0 && axi_bvalid && axi_bready &&
          axi_bid == 2'(WR_COMPLETION) && axi_bresp != AXI_RESP_OKAY) begin
        clear_response_cycle = cycle;
      end
      if (clear_access_cycle < 0 && apb_psel && apb_penable && apb_pready && apb_pwrite &&
          apb_paddr == REG_ERROR) begin
        clear_access_cycle = cycle;
      end
    end
  end

  typedef enum {
    CLEAR_HALTED,
    CLEAR_RELEASED,
    CLEAR_DRAINING
  } clear_state_e;

  // ERROR, STATUS, CTRL, INT_STATUS and irq, read until ERROR and STATUS hold
  // still across the reads. The state must be the halt, the halt released
  // by the clear, or (DRAINING_ALLOWED) the drain before the halt.
  task automatic clear_snapshot(string when, bit draining_allowed, output clear_state_e state,
                                output bit broken);
    logic [31:0] error_value;
    logic [31:0] status;
    logic [31:0] ctrl;
    logic [31:0] interrupts;
    logic [31:0] error_again;
    logic [31:0] status_again;
    logic        irq_seen;
    bit          stable;
    string       values;
    stable = 1'b0;
    for (int attempt = 0; attempt < 4 && !stable; attempt++) begin
      reg_read(REG_ERROR, error_value);
      reg_read(REG_STATUS, status);
      reg_read(REG_CTRL, ctrl);
      reg_read(REG_INT_STATUS, interrupts);
      irq_seen = irq;
      reg_read(REG_ERROR, error_again);
      reg_read(REG_STATUS, status_again);
      stable = error_again == error_value && status_again == status;
    end
    values = $sformatf("ERROR %h, STATUS %h, CTRL %h, INT_STATUS %h, irq %b", error_value,
                       status, ctrl, interrupts, irq_seen);
    $display("tb_top: %s, cycle %0d: %s", when, cycle, values);
    broken = 1'b1;
    state = CLEAR_DRAINING;
    if (!stable) begin
      fail({when, ": ERROR and STATUS still changing after four reads, last ", values});
      return;
    end
    if (irq_seen !== (interrupts[1:0] != 0)) begin
      fail({when, ": irq disagrees with INT_STATUS and INT_ENABLE: ", values});
      return;
    end
    if (error_value[0] && status[1] && status[7:4] == 4'd9 && !ctrl[0] && interrupts[1]) begin
      state = CLEAR_HALTED;
    end else if (!error_value[0] && !status[1] && status[7:4] == 4'd0 && !status[0] &&
                 !ctrl[0] && interrupts[1]) begin
      state = CLEAR_RELEASED;
    end else if (draining_allowed && !error_value[0] && !status[1] && status[7:4] != 4'd9 &&
                 ctrl[0] && !interrupts[1]) begin
      state = CLEAR_DRAINING;
    end else begin
      fail($sformatf("%s, cycle %0d: neither the halt nor its release: %s", when, cycle,
                     values));
      return;
    end
    broken = 1'b0;
  endtask

  // The failing job (job 0, or job 1 with OTHER_JOB=1), which fails its
  // check or runs a sweep, takes SLVERR on its completion write, whose
  // response is held and then let go.
  // A full write of ERROR = 0x1 has its access phase OFFSET_LOW to
  // OFFSET_HIGH cycles after that response's handshake, one run per offset
  // with a reset between runs, after a first run that clears long after the
  // halt to measure both lags. With OTHER_JOB=1 job 0 sweeps in the other
  // context when the write fails and is stopped by the halt. The clear must
  // either leave the halt as it was or end it together with ERROR.HALT, and
  // it cannot act before the response. After the recovery of the interface
  // chapter the next job must complete bit-exact in queue slot 0.
  task automatic test_halt_clear_sweep();
    int low;
    int high;
    bit other_running;
    int failing;
    int next_job;
    longint response_lag;
    longint write_lag;
    int outcomes[2];
    string failed_offsets;
    low = arg_int("OFFSET_LOW", -4);
    high = arg_int("OFFSET_HIGH", 12);
    other_running = arg_int("OTHER_JOB", 0) != 0;
    failing = other_running ? 1 : 0;
    next_job = failing + 1;
    outcomes = '{0, 0};
    failed_offsets = "";
    if (jobs.size() != next_job + 1) begin
      fail($sformatf("the halt clear sweep needs %0d jobs", next_job + 1));
      return;
    end
    if (other_running && CONTEXTS == 1) begin
      fail("a job in the other context needs two contexts");
      return;
    end
    set_budget(high - low + 3);

    // Fixed timing, so that each offset is one cycle from the next
    mem.set_stalls(0, 0, 0, 0, 0);
    mem.set_latency(4, 4, 4, 4);
    mem.reorder = 1;
    mem.interleave = 1;

    response_lag = -1;
    write_lag = -1;
    for (int run = 0; run <= high - low + 1; run++) begin
      bit calibrating;
      int offset;
      longint base;
      longint release_cycle;
      longint write_cycle;
      longint call_cycle;
      longint desc_before;
      longint limit;
      clear_state_e first_state;
      clear_state_e settled_state;
      bit broken;
      int errors_before;
      string label;
      calibrating = run == 0;
      offset = calibrating ? 0 : low + run - 1;
      label = calibrating ? "calibration run" : $sformatf("offset %0d", offset);
      errors_before = errors;
      if (run > 0) begin
        apply_reset();
        rings_after_reset();
      end
      mem.clear_counters();
      mem.clear_errors();
      mem.b_hold = '0;
      completed = 0;
      submitted = 0;
      visible_at_clear = 0;
      lost = 0;
      foreach (jobs[i]) begin
        jobs[i].forced_status = 8'hff;
      end
      ctx_begin();
      clear_watch = 1'b0;
      clear_response_cycle = -1;
      clear_access_cycle = -1;

      // The failing completion write issued, its response held
      mem.fail_write_burst(WR_COMPLETION, 0, AXI_RESP_SLVERR);
      mem.b_hold[WR_COMPLETION] = 1'b1;
      if (other_running) begin
        submit_jobs(0, 1);
        wait_activity(0, "record", 4 * job_budget(jobs[0]));
      end
      submit_jobs(failing, 1);
      if (CONTEXTS == 1 || other_running) begin
        submit_jobs(next_job, 1);
      end
      limit = cycle + 4 * job_budget(jobs[failing]);
      while (mem.wr_bursts[WR_COMPLETION] == 0 && cycle < limit) begin
        @(posedge clk);
      end
      if (mem.wr_bursts[WR_COMPLETION] == 0) begin
        fail({label, ": no completion write issued"});
        release_holds();
        return;
      end
      repeat (20) @(posedge clk);
      if (other_running && (activity[0].completion_issue >= 0 || activity[0].record_first < 0)) begin
        fail({label, ": job 0 is not sweeping beside the failing job"});
      end
      desc_before = mem.rd_bursts[RD_DESC];

      // Let the response go at release_cycle and write the clear so that its
      // access phase lands OFFSET cycles after the handshake. Result
      // responses are held around the release, so that the completion's
      // response is the only one the memory can give.
      @(negedge clk);
      clear_watch = 1'b1;
      base = cycle;
      release_cycle = base + 16;
      write_cycle = release_cycle + response_lag - write_lag + offset;
      if (!calibrating && write_cycle <= base) begin
        fail($sformatf("%s: the clear would start before the run, lags %0d and %0d", label,
                       response_lag, write_lag));
        return;
      end
      fork
        begin
          longint response_limit;
          wait_until_cycle(release_cycle - 4);
          mem.b_hold[WR_RESULT] = 1'b1;
          wait_until_cycle(release_cycle);
          mem.b_hold[WR_COMPLETION] = 1'b0;
          response_limit = cycle + 200;
          while (clear_response_cycle < 0 && cycle < response_limit) begin
            @(negedge clk);
          end
          repeat (2) @(negedge clk);
          mem.b_hold[WR_RESULT] = 1'b0;
        end
        begin
          longint write_limit;
          if (calibrating) begin
            write_limit = cycle + 400;
            while (clear_response_cycle < 0 && cycle < write_limit) begin
              @(negedge clk);
            end
            repeat (60) @(negedge clk);
          end else begin
            wait_until_cycle(write_cycle);
          end
          call_cycle = cycle;
          reg_write(REG_ERROR, 32'h1);
        end
      join
      if (clear_response_cycle < 0 || clear_access_cycle < 0) begin
        fail({label, ": no error response on the completion write, or no clear seen"});
        release_holds();
        return;
      end
      if (calibrating) begin
        response_lag = clear_response_cycle - release_cycle;
        write_lag = clear_access_cycle - call_cycle;
        $display("MEASURE halt_clear lags response=%0d write=%0d", response_lag, write_lag);
      end else if (clear_access_cycle - clear_response_cycle != offset) begin
        fail($sformatf("%s: the clear landed %0d cycles after the response", label,
                       clear_access_cycle - clear_response_cycle));
        return;
      end
      clear_watch = 1'b0;

      // Right after the clear, and 200 cycles later
      // A run whose registers disagree is not recovered, the next run's
      // reset clears it
      clear_snapshot({label, ", after the clear"}, 1'b1, first_state, broken);
      if (!broken) begin
        wait_until_cycle(clear_access_cycle + 200);
        clear_snapshot({label, ", 200 cycles after the clear"}, 1'b0, settled_state, broken);
      end
      if (broken) begin
        failed_offsets = {failed_offsets, failed_offsets.len() > 0 ? "," : "", label};
        release_holds();
        continue;
      end
      $display("MEASURE halt_clear offset=%0d first=%s settled=%s", clear_access_cycle -
               clear_response_cycle, first_state.name(), settled_state.name());
      if (first_state != CLEAR_RELEASED && settled_state != CLEAR_HALTED) begin
        fail({label, ": the halt ended after a clear that was written before it"});
      end
      if (first_state == CLEAR_RELEASED && settled_state != CLEAR_RELEASED) begin
        fail({label, ": the engine halted again after the clear had ended the halt"});
      end
      if (!calibrating && offset <= 0 && settled_state != CLEAR_HALTED) begin
        fail({label, ": a clear written before the failed response ended the halt"});
      end
      outcomes[settled_state == CLEAR_HALTED ? 0 : 1]++;

      // Nothing written or fetched during the halt
      reg_expect(REG_RING_HEAD, 32'(next_job), 32'h1_ffff, {label, ": RING_HEAD at the halt"});
      reg_expect(REG_CQ_TAIL, 0, '1, {label, ": CQ_TAIL after the failed completion write"});
      reg_expect(REG_INT_STATUS, 32'h2, 32'h3, {label, ": INT_STATUS after the halt"});
      if (settled_state == CLEAR_HALTED) begin
        for (int c = 0; c < int'(CONTEXTS); c++) begin
          reg_expect(ctx_reg(c, BANK_STATUS), 32'h90, 32'hf0,
                     $sformatf("%s: CTX_STATUS.PHASE of context %0d in the halt", label, c));
        end
      end else begin
        check_contexts_empty();
      end
      if (mem.wr_bursts[WR_COMPLETION] != 1) begin
        fail($sformatf("%s: %0d completion writes, expected the one that failed", label,
                       mem.wr_bursts[WR_COMPLETION]));
      end

      // The next job queued with both contexts free, and not fetched yet
      if (CONTEXTS > 1 && !other_running) begin
        load_job(next_job);
        ring_tail += 1;
        submitted += 1;
        reg_write(REG_RING_TAIL, 32'(ring_pointer(ring_tail % (2 * ring_size), ring_size)));
      end
      repeat (50) @(posedge clk);
      if (mem.rd_bursts[RD_DESC] != desc_before) begin
        fail({label, ": descriptor read before the host set CTRL.ENABLE"});
      end

      // Recovery: clear ERROR.HALT once STATUS.HALTED is 1, then CTRL.ENABLE
      if (settled_state == CLEAR_HALTED) begin
        reg_write(REG_ERROR, 32'h1);
      end
      reg_expect(REG_ERROR, 0, 32'h1, {label, ": ERROR.HALT after the recovery clear"});
      reg_expect(REG_STATUS, 0, 32'h0000_00f3, {label, ": STATUS after the recovery clear"});
      reg_write(REG_INT_STATUS, 32'h3);
      reg_expect(REG_INT_STATUS, 0, 32'h3, {label, ": INT_STATUS after its clear"});
      repeat (2) @(posedge clk);
      if (irq !== 1'b0) begin
        fail({label, ": irq high with INT_STATUS clear"});
      end
      for (int i = 0; i < next_job; i++) begin
        jobs[i].pending = 1'b0;
      end
      if (other_running) begin
        sy_close_stopped(0);
      end
      lost = next_job;
      reg_write(REG_CTRL, ctrl_run);
      collect_all(1);
      if (order_seen.size() != 1 || order_seen[0] != next_job) begin
        fail($sformatf("%s: job %0d did not take the first queue slot after the halt", label,
                       next_job));
      end
      reg_expect(REG_CQ_TAIL, 1, '1, {label, ": CQ_TAIL after the next job"});
      reg_expect(REG_ERROR, 0, 32'h1, {label, ": ERROR.HALT after the next job"});
      check_context_released(next_job);
      check_contexts_empty();
      if (errors > errors_before) begin
        $display("tb_top: halt clear run at %s failed", label);
        return;
      end
    end
    $display("MEASURE halt_clear_offsets first=%0d last=%0d halted=%0d released=%0d failed=%s",
             low, high, outcomes[0], outcomes[1],
             failed_offsets.len() > 0 ? failed_offsets : "none");

    // The window must reach from before the response to a clear that acts
    if (low > 0 || outcomes[1] == 0) begin
      fail("the offsets never put the clear both before the response and after the halt");
    end
  endtask

  task automatic run_ctx_fault_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "ctx_set_race":    test_ctx_set_race();
      "ctx_early_clear": test_ctx_early_clear();
      "halt_clear_sweep": test_halt_clear_sweep();
      default:           known = 1'b0;
    endcase
  endtask
