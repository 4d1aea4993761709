// Two-context tests of the sample top (included inside tb_top)

  // Descriptor fetches, completions and frames since the last reset
  longint sample_fetch_cycles[$];
  longint sample_completion_issues[$];
  longint sample_completion_cycles[$];
  longint sample_frame_first[$];
  longint sample_frame_end[$];
  int     sample_tlasts_taken = 0;
  int     sample_early_beats = 0;
  int     sample_watch_frame = -1;
  bit     sample_frame_open = 1'b0;
  bit     sample_issue_open = 1'b0;
  longint sample_first_error = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_first_error = -1;
      sample_fetch_cycles.delete();
      sample_completion_issues.delete();
      sample_completion_cycles.delete();
      sample_issue_open = 1'b0;
    end else begin
      // AP tables come on the descriptor's ID too, so only reads of the ring count
      if (axi_arvalid && axi_arready && axi_arid == 2'(RD_DESC) && axi_araddr >= RING_BASE_ADDR &&
          axi_araddr < RING_BASE_ADDR + 32'(64 * ring_size)) begin
        sample_fetch_cycles.push_back(cycle);
      end
      if (axi_awvalid && axi_awid == 2'(WR_COMPLETION) && !sample_issue_open) begin
        sample_completion_issues.push_back(cycle);
        sample_issue_open = 1'b1;
      end
      if (axi_awvalid && axi_awready && axi_awid == 2'(WR_COMPLETION)) begin
        sample_issue_open = 1'b0;
      end
      if (axi_bvalid && axi_bready && axi_bid == 2'(WR_COMPLETION)) begin
        sample_completion_cycles.push_back(cycle);
      end
      if (sample_first_error < 0 &&
          (axi_bvalid && axi_bready && axi_bresp != AXI_RESP_OKAY ||
           axi_rvalid && axi_rready && axi_rresp != AXI_RESP_OKAY)) begin
        sample_first_error = cycle;
      end
    end
  end

  // Σ_y writes, judged by frame. The scale pass of a frame runs two cycles
  // after its last beat and ends long before the next frame can end, so a
  // write belongs to the job whose frame ended last. The context of a job is
  // the one whose Σ_y set it writes, and a γ̂ write of that context marks the
  // job as sweeping, after which none of its Σ_y may be written.
  typedef int sample_counts_t[HALF];

  bit             sample_sy_on = 1'b0;
  int             sample_sy_current = -1;
  int             sample_holder[CONTEXTS_MAX];
  sample_counts_t sample_sy_counts[int];
  int             sample_sy_values[int];
  string          sample_sy_reports[int];
  longint         sample_sy_first[int];
  longint         sample_sy_last[int];
  int             sample_sy_context[int];
  int             sample_sy_late[int];
  bit             sample_sweeping[int];
  longint         sample_sweep_start[int];
  longint         sample_abort_cycle[int];

  // Σ_y write port and γ̂ write of each context
  logic [CONTEXTS_MAX-1:0]                           sample_probe_sy_write;
  logic [CONTEXTS_MAX-1:0][WL_W-1:0]                 sample_probe_sy_wordline;
  logic [CONTEXTS_MAX-1:0][LANES-1:0][1:0][SY_W-1:0] sample_probe_sy_line;
  logic [CONTEXTS_MAX-1:0]                           sample_probe_gamma_write;

`ifndef DMN_TB_NO_PROBES
  assign sample_probe_sy_write = CONTEXTS_MAX'(probe_sy_ctx_write);
  assign sample_probe_sy_wordline = (CONTEXTS_MAX * WL_W)'(probe_sy_ctx_wordline);
  assign sample_probe_sy_line = (CONTEXTS_MAX * LANES * 2 * SY_W)'(probe_sy_ctx_line);
  assign sample_probe_gamma_write = CONTEXTS_MAX'(dut.u_core.u_engine.gamma_wr_valid);
`else
  assign sample_probe_sy_write = '0;
  assign sample_probe_sy_wordline = '0;
  assign sample_probe_sy_line = '0;
  assign sample_probe_gamma_write = '0;
`endif

  // Only the first bank of each context is watched. A later AP of a
  // cell-free job in context 0 can fill the first bank of context 1, and
  // such a write is only checked for its bank.
  function automatic void sample_sy_write(int context_index);
    int owner;
    int ap;
    owner = frame_job(longint'(sample_tlasts_taken), ap);
    if (owner < 0) begin
      fail($sformatf("Σ_y written by context %0d before any job's frame ended", context_index));
      return;
    end
    if (ap != 0) begin
      check_later_ap_bank(owner, ap, context_index,
                          sample_sy_context.exists(owner) ? sample_sy_context[owner] : -1);
      return;
    end
    if (owner != sample_sy_current) begin
      if (sample_sy_counts.exists(owner)) begin
        fail($sformatf("Σ_y writes of job %0d resumed after those of job %0d", owner,
                       sample_sy_current));
        return;
      end
      sy_open(owner);
      sample_sy_current = owner;
      sample_sy_first[owner] = cycle;
      sample_sy_context[owner] = context_index;
      sample_sy_late[owner] = 0;
    end
    if (sample_sy_context[owner] != context_index) begin
      fail($sformatf("job %0d: Σ_y written by context %0d and by context %0d", owner,
                     sample_sy_context[owner], context_index));
    end
    sample_holder[context_index] = owner;
    if (sample_sweeping.exists(owner)) begin
      sample_sy_late[owner]++;
    end
    sy_write(int'(sample_probe_sy_wordline[context_index]),
             sample_probe_sy_line[context_index]);
    for (int w = 0; w < int'(HALF); w++) begin
      sample_sy_counts[owner][w] = sy_writes[w];
    end
    sample_sy_values[owner] = sy_job_value_errors;
    sample_sy_reports[owner] = sy_value_report;
    sample_sy_last[owner] = cycle;
    if (int'(sample_probe_sy_wordline[context_index]) == sample_wordlines(owner) - 1) begin
      $display("tb_top: job %0d wrote its Σ_y in context %0d, cycles %0d to %0d", owner,
               context_index, sample_sy_first[owner], cycle);
    end
  endfunction

  // A completion counts as issued from the first cycle of its AWVALID. We
  // look at the bus as well as the queue, because the block that fills the
  // queue can run after a block that reads it in the same clock edge.
  function automatic bit sample_completion_seen();
    return sample_completion_issues.size() != 0 ||
           axi_awvalid && axi_awid == 2'(WR_COMPLETION);
  endfunction

  always @(posedge clk) begin
    if (rst_n && sample_sy_on) begin
      for (int c = 0; c < int'(CONTEXTS_MAX); c++) begin
        if (sample_probe_gamma_write[c] && sample_holder[c] >= 0 &&
            !sample_sweeping.exists(sample_holder[c])) begin
          sample_sweeping[sample_holder[c]] = 1'b1;
          sample_sweep_start[sample_holder[c]] = cycle;
          $display("tb_top: job %0d sweeps in context %0d from cycle %0d", sample_holder[c], c,
                   cycle);
        end
      end
      for (int c = 0; c < int'(CONTEXTS_MAX); c++) begin
        if (sample_probe_sy_write[c]) begin
          sample_sy_write(c);
        end
      end
    end
    if (smp_tvalid && smp_tready) begin
      // Counted here, ahead of the tlast count below, so that the tlast of
      // the frame before is never taken for a beat of the watched frame
      if (rst_n && sample_watch_frame >= 0 && sample_tlasts_taken == sample_watch_frame &&
          !sample_completion_seen()) begin
        sample_early_beats++;
      end
      if (!sample_frame_open) begin
        sample_frame_first.push_back(cycle);
      end
      sample_frame_open = !smp_tlast;
      if (smp_tlast) begin
        sample_frame_end.push_back(cycle);
        sample_tlasts_taken++;
      end
    end
  end

  // Completions matched by ring pointer
  int     sample_status[int];
  longint sample_done[int];
  int     sample_order[$];
  longint sample_seen_at[$];
  int     sample_hold[int];
  bit     sample_flexible[int];
  int     sample_read = 0;
  int     sample_popped = 0;
  int     sample_visible_at_clear = 0;

  task automatic sample_begin();
    sy_check = 1'b0;
    sample_sy_on = 1'b1;
    foreach (sample_holder[c]) begin
      sample_holder[c] = -1;
    end
  endtask

  task automatic sample_submit(int index);
    load_job(index);
    submit(1);
  endtask

  function automatic int sample_job_of(logic [16:0] pointer);
    for (int j = 0; j < submitted; j++) begin
      if (!sample_status.exists(j) && ring_pointer(j % (2 * ring_size), ring_size) == pointer) begin
        return j;
      end
    end
    return -1;
  endfunction

  function automatic int sample_wordlines(int index);
    return jobs[index].sig_len < int'(HALF) ? jobs[index].sig_len : int'(HALF);
  endfunction

  // An entry whose status depends on when an abort or error landed: a
  // failed job carries no flags or counts, and its tag is zero only when it
  // failed before its descriptor arrived
  task automatic sample_check_flexible(int index, int slot, logic [127:0] seen, bit abort_sent,
                                       bit error_planted);
    int status;
    status = int'(seen[63:56]);
    if (status == jobs[index].model_status) begin
      check_completion(index, slot);
      return;
    end
    if (!(status == int'(STATUS_ABORTED) && abort_sent ||
          status == int'(STATUS_BUS_ERROR) && error_planted)) begin
      fail($sformatf("job %0d ended with status %0d, model %0d, abort %0d, error %0d", index,
                     status, jobs[index].model_status, abort_sent, error_planted));
      return;
    end
    if (seen[127:64] !== '0 || seen[55:49] !== '0) begin
      fail($sformatf("job %0d status %0d with flags or counts: %h", index, status, seen));
    end
    if (seen[31:0] !== jobs[index].tag && !(seen[31:0] === '0 && abort_sent)) begin
      fail($sformatf("job %0d status %0d with tag %h", index, status, seen[31:0]));
    end
    jobs[index].forced_status = 8'(status);
    $display("tb_top: job %0d completion %h (status %0d) accepted", index, seen, status);
  endtask

  bit sample_abort_sent[int];
  bit sample_error_planted[int];

  // Reads the new entries, checks each against the job that holds its ring
  // pointer, and frees the entries whose hold has run out
  task automatic sample_poll();
    logic [31:0] tail;
    logic [31:0] int_status;
    int visible;
    reg_read(REG_CQ_TAIL, tail);
    visible = (int'(tail[16]) * int'(cq_size) + int'(tail[15:0]) + 2 * int'(cq_size) -
               sample_read % (2 * int'(cq_size))) % (2 * int'(cq_size));
    if (tail[15:0] >= cq_size || visible > int'(cq_size) - (sample_read - sample_popped)) begin
      fail($sformatf("CQ_TAIL %h with %0d entries read and %0d freed", tail, sample_read,
                     sample_popped));
      return;
    end
    if (visible > 0 && sample_read + visible > sample_visible_at_clear) begin
      reg_read(REG_INT_STATUS, int_status);
      if (!int_status[0] || irq !== 1'b1) begin
        fail($sformatf("INT_STATUS %h, irq %0d with a new completion", int_status, irq));
      end
    end
    for (int k = sample_read; k < sample_read + visible; k++) begin
      logic [127:0] seen;
      int index;
      seen = mem.read_beat(CQ_BASE_ADDR + 32'(16 * (k % cq_size)));
      index = sample_job_of(seen[48:32]);
      if (index < 0) begin
        fail($sformatf("completion %0d names ring pointer %h, which no job in flight holds", k,
                       seen[48:32]));
        continue;
      end
      if (sample_flexible.exists(index)) begin
        sample_check_flexible(index, k % cq_size, seen, sample_abort_sent.exists(index),
                              sample_error_planted.exists(index));
      end else begin
        check_completion(index, k % cq_size);
      end
      sample_status[index] = int'(seen[63:56]);
      jobs[index].pending = 1'b0;
      sample_done[index] = k < sample_completion_cycles.size() ? sample_completion_cycles[k] :
                                                                 cycle;
      sample_order.push_back(index);
      sample_seen_at.push_back(cycle);
    end
    sample_read += visible;
    completed = sample_read;
    if (visible > 0) begin
      reg_write(REG_INT_STATUS, 32'h1);
      reg_read(REG_CQ_TAIL, tail);
      sample_visible_at_clear = sample_read +
                                (int'(tail[16]) * int'(cq_size) + int'(tail[15:0]) +
                                 2 * int'(cq_size) - sample_read % (2 * int'(cq_size))) %
                                (2 * int'(cq_size));
    end
    while (sample_popped < sample_read &&
           cycle >= sample_seen_at[sample_popped] +
                    longint'(sample_hold.exists(sample_order[sample_popped]) ?
                             sample_hold[sample_order[sample_popped]] : 0)) begin
      sample_popped++;
    end
    reg_write(REG_CQ_HEAD, 32'(ring_pointer(sample_popped % (2 * cq_size), cq_size)));
  endtask

  // Waits for one job, at most limit cycles when limit is positive
  task automatic sample_wait_job(int index, longint limit, output bit done);
    longint start;
    start = cycle;
    while (!sample_status.exists(index) && !(limit > 0 && cycle > start + limit)) begin
      sample_poll();
      repeat (16) @(posedge clk);
    end
    done = sample_status.exists(index);
  endtask

  task automatic sample_wait_all();
    while (sample_read < submitted || sample_popped < sample_read) begin
      sample_poll();
      repeat (16) @(posedge clk);
    end
  endtask

  // Waits until the job's context writes its first γ̂
  task automatic sample_wait_sweeping(int index);
    while (!sample_sweeping.exists(index)) begin
      @(posedge clk);
    end
  endtask

  // Waits for the n-th descriptor fetch since reset
  task automatic sample_wait_fetch(int count, longint limit, string what, output bit done);
    longint start;
    start = cycle;
    while (sample_fetch_cycles.size() < count && cycle < start + limit) begin
      @(posedge clk);
    end
    done = sample_fetch_cycles.size() >= count;
    if (!done) begin
      fail($sformatf("descriptor %0d not fetched within %0d cycles: %s", count - 1, limit, what));
    end
  endtask

  function automatic longint sample_beats_before(int index);
    longint beats;
    beats = 0;
    for (int i = 0; i < index; i++) begin
      beats += jobs[i].frame_beats;
    end
    return beats;
  endfunction

  // Register bank of a context that holds a job in a known phase
  task automatic sample_expect_held(int context_index, int index, job_phase_e phase);
    reg_expect(ctx_reg(context_index, BANK_STATUS), {24'd0, 4'(phase), 4'd1}, 32'hf1,
               $sformatf("CTX_STATUS of context %0d holding job %0d", context_index, index));
    reg_expect(ctx_reg(context_index, BANK_JOB_INDEX),
               32'(ring_pointer(index % (2 * ring_size), ring_size)), 32'h1_ffff,
               $sformatf("CTX_JOB_INDEX of context %0d holding job %0d", context_index, index));
  endtask

  task automatic sample_abort(int index);
    reg_write(REG_ABORT, abort_request(index));
    sample_abort_cycle[index] = apb.last_done_cycle;
    sample_abort_sent[index] = 1'b1;
    $display("tb_top: abort of job %0d accepted at cycle %0d", index, apb.last_done_cycle);
  endtask

  // Record write of one sweep of a job fails with SLVERR
  function automatic void sample_plan_record_error(int index, int record);
    logic [31:0] address;
    address = jobs[index].conv_base + 32'(16 * record);
    mem.add_write_error_range(address, address + 32'd15, AXI_RESP_SLVERR);
    sample_error_planted[index] = 1'b1;
  endfunction

  // Σ_y of every job by its status: none for a job that was not run, every
  // present wordline exactly once for one that ended well, at most once for
  // a failed one, all before the job's first γ̂ write and none later than
  // the cycle after an abort acted
  task automatic sample_finish();
    int jobs_checked;
    sample_sy_on = 1'b0;
    jobs_checked = 0;
    foreach (jobs[j]) begin
      int status;
      int written;
      int wordlines;
      string name;
      if (!sample_status.exists(j)) begin
        continue;
      end
      status = sample_status[j];
      name = $sformatf("job %0d (status %0d)", j, status);
      wordlines = sample_wordlines(j);
      written = 0;
      if (sample_sy_counts.exists(j)) begin
        for (int w = 0; w < int'(HALF); w++) begin
          written += sample_sy_counts[j][w];
        end
      end
      $display("MEASURE sample_sigma_y job=%0d status=%0d context=%0d writes=%0d wordlines=%0d first=%0d last=%0d sweep_start=%0d late=%0d",
               j, status, sample_sy_context.exists(j) ? sample_sy_context[j] : -1, written,
               wordlines,
               sample_sy_first.exists(j) ? sample_sy_first[j] : -1,
               sample_sy_last.exists(j) ? sample_sy_last[j] : -1,
               sample_sweep_start.exists(j) ? sample_sweep_start[j] : -1,
               sample_sy_late.exists(j) ? sample_sy_late[j] : 0);
      if (status == int'(STATUS_STREAM_ERROR)) begin
        continue;
      end
      jobs_checked++;
      if (status == int'(STATUS_PARAM_ERROR)) begin
        if (written != 0) begin
          fail($sformatf("%s was not run but wrote Σ_y %0d times", name, written));
        end
        continue;
      end
      if (sample_sy_values.exists(j) && sample_sy_values[j] != 0) begin
        errors += sample_sy_values[j];
        $error("tb_top: %s has %0d Σ_y values unlike the model's triangle:%s", name,
               sample_sy_values[j], sample_sy_reports[j]);
      end
      for (int w = 0; w < int'(HALF); w++) begin
        int count;
        int limit;
        count = sample_sy_counts.exists(j) ? sample_sy_counts[j][w] : 0;
        limit = w < wordlines ? 1 : 0;
        if (count > limit || status == int'(STATUS_OK) && count != limit) begin
          fail($sformatf("%s: Σ_y wordline %0d written %0d times, expected %0s%0d", name, w,
                         count, status == int'(STATUS_OK) ? "" : "at most ", limit));
        end
      end
      if (sample_sy_late.exists(j) && sample_sy_late[j] != 0) begin
        fail($sformatf("%s: %0d Σ_y writes after its first γ̂ write", name, sample_sy_late[j]));
      end
      if (status == int'(STATUS_ABORTED) && sample_abort_cycle.exists(j) &&
          sample_sy_last.exists(j) &&
          sample_sy_last[j] > sample_abort_cycle[j] + 1 + SY_ABORT_SLACK) begin
        fail($sformatf("%s: Σ_y written in cycle %0d, after the abort acted in cycle %0d", name,
                       sample_sy_last[j], sample_abort_cycle[j] + 1));
      end
    end
    $display("MEASURE sample_sigma_y_check jobs=%0d", jobs_checked);
    if (jobs_checked == 0 && jobs.size() > 0) begin
      fail("the Σ_y check judged no job");
    end
  endtask

  // Frame of a job as taken: first beat, tlast and cycles between them
  function automatic string sample_frame_text(int index);
    int frame;
    frame = int'(jobs[index].frame_last) - 1;
    if (frame < 0 || frame >= sample_frame_end.size()) begin
      return "frame not taken";
    end
    return $sformatf("frame_start=%0d frame_end=%0d frame_cycles=%0d beats=%0d",
                     sample_frame_first[frame], sample_frame_end[frame],
                     sample_frame_end[frame] - sample_frame_first[frame] + 1,
                     jobs[index].frame_beats);
  endfunction

  // Beats offered and refused while a test watches the stream, before a
  // frame's first beat and inside the frame
  bit     sample_ready_watch = 1'b0;
  longint sample_refused = 0;
  longint sample_refused_first = 0;

  always @(posedge clk) begin
    if (rst_n && sample_ready_watch && smp_tvalid && !smp_tready) begin
      if (stream_in_frame) begin
        sample_refused++;
      end else begin
        sample_refused_first++;
      end
    end
  end

  // The second job's frame arrives during the first job's sweeps. The
  // source holds after the first frame and is released FRAME_DELAY cycles
  // after the first job's first γ̂ write. The second job has had its
  // context and its fill since then, so every beat of the frame after its
  // first must be taken in its cycle. The first beat may wait up to
  // FIRST_WAIT cycles, for a pass the released window let the first job
  // start while the source was silent.
  task automatic test_sample_second_frame();
    longint base;
    int frame;
    sample_begin();
    set_budget(1);
    base = src.beats_sent;
    src.hold_at_beat = base + jobs[0].frame_beats;
    for (int i = 0; i < jobs.size(); i++) begin
      sample_submit(i);
    end
    sample_wait_sweeping(0);
    repeat (arg_int("FRAME_DELAY", 200)) @(posedge clk);
    sample_ready_watch = 1'b1;
    src.hold = 1'b0;
    while (sample_tlasts_taken < jobs[1].frame_last) begin
      @(posedge clk);
    end
    sample_ready_watch = 1'b0;
    sample_wait_all();

    frame = int'(jobs[1].frame_last) - 1;
    $display("MEASURE sample_second_frame L=%0d K=%0d first_sweep_start=%0d first_done=%0d second_done=%0d %s",
             jobs[0].sig_len, jobs[0].num_users, sample_sweep_start[0], sample_done[0],
             sample_done[1],
             sample_frame_text(1));
    $display("MEASURE sample_second_frame_refused cycles=%0d first_beat_wait=%0d",
             sample_refused, sample_refused_first);
    if (sample_refused != 0) begin
      fail($sformatf("smp_tready low in %0d cycles with a beat of the second frame offered",
                     sample_refused));
    end
    if (sample_refused_first > arg_int("FIRST_WAIT", 0)) begin
      fail($sformatf("the second frame's first beat waited %0d cycles, more than %0d",
                     sample_refused_first, arg_int("FIRST_WAIT", 0)));
    end
    if (frame >= sample_frame_end.size() || sample_frame_end[frame] >= sample_done[0]) begin
      fail($sformatf("the second frame did not arrive during the first job's sweeps (%s, first job done at %0d)",
                     sample_frame_text(1), sample_done[0]));
    end
    sample_finish();
  endtask

  // Longest run of cycles in which a beat of a begun frame waits for tready
  longint sample_wait_run = 0;
  longint sample_wait_longest = 0;

  always @(posedge clk) begin
    if (rst_n && sample_ready_watch && stream_in_frame && smp_tvalid && !smp_tready) begin
      sample_wait_run++;
      if (sample_wait_run > sample_wait_longest) begin
        sample_wait_longest = sample_wait_run;
      end
    end else begin
      sample_wait_run = 0;
    end
  end

  // The source holds job 1's frame until job 0 completes, HOLD_BEATS beats
  // into it (0 before its first beat). Job 0 must sweep to its end while the
  // frame is held, and then job 1 must take the rest of its frame. Without a
  // hold (HOLD_BEATS=-1) the source just streams with its gaps, and every
  // wait inside a frame must stay within READY_WAIT cycles.
  task automatic test_sample_hold();
    longint base;
    int hold_beats;
    sample_begin();
    set_budget(1);
    hold_beats = arg_int("HOLD_BEATS", -1);
    base = src.beats_sent;
    if (hold_beats >= 0) begin
      src.hold_at_beat = base + jobs[0].frame_beats + longint'(hold_beats);
    end
    sample_ready_watch = 1'b1;
    for (int i = 0; i < jobs.size(); i++) begin
      sample_submit(i);
    end
    if (hold_beats >= 0) begin
      bit done;
      sample_wait_job(0, 0, done);
      if (src.beats_sent != base + jobs[0].frame_beats + longint'(hold_beats)) begin
        fail($sformatf("job 0 completed with %0d beats of job 1's frame sent, the hold is at %0d",
                       src.beats_sent - base - jobs[0].frame_beats, hold_beats));
      end
      $display("MEASURE sample_hold job0_done=%0d beats_held=%0d", sample_done[0], hold_beats);
      src.hold = 1'b0;
    end
    sample_wait_all();
    sample_ready_watch = 1'b0;

    $display("MEASURE sample_hold L=%0d K=%0d gap=%0d first_done=%0d second_done=%0d %s",
             jobs[0].sig_len, jobs[0].num_users, src.gap_pct, sample_done[0], sample_done[1],
             sample_frame_text(1));
    $display("MEASURE sample_hold_wait refused=%0d longest=%0d first_beat_wait=%0d",
             sample_refused, sample_wait_longest, sample_refused_first);
    if (sample_wait_longest > arg_int("READY_WAIT", 0)) begin
      fail($sformatf("a beat inside a frame waited %0d cycles for smp_tready, more than %0d",
                     sample_wait_longest, arg_int("READY_WAIT", 0)));
    end
    if (arg_int("MIN_REFUSED", 0) > 0 && sample_refused < arg_int("MIN_REFUSED", 0)) begin
      fail($sformatf("only %0d refused beats inside frames; the test wants the window released",
                     sample_refused));
    end
    sample_finish();
  endtask

  // Job 1 fails while job 0 runs (CTX_WHEN=running), waits for its frame
  // (waiting) or is in the middle of it (in_frame); CTX_FAIL names a
  // parameter error, which the generator plants, or an abort. Job 0 must
  // complete on its own frame, job 1's frame is dropped and job 2 takes its
  // own frame. With CTX_ABORT_FIRST=1 job 0 is then aborted as well, before
  // the source is released, so that its frame and job 1's are dropped as one
  // run and job 2 still takes the third frame. With HOLD_DROPPED=1 and
  // CTX_WHEN=running the source holds job 1's frame, which is dropped, until
  // job 0 completes, so job 0 must sweep while job 2 waits behind the drop.
  task automatic test_sample_drop();
    string kind;
    string moment;
    bit first_aborted;
    bit hold_dropped;
    longint base;
    longint limit;
    bit done;
    kind = arg_str("CTX_FAIL", "param");
    moment = arg_str("CTX_WHEN", "waiting");
    first_aborted = arg_int("CTX_ABORT_FIRST", 0) != 0;
    hold_dropped = arg_int("HOLD_DROPPED", 0) != 0;
    limit = arg_int("CTX_LIMIT", 20000);
    sample_begin();
    set_budget(2);
    if (jobs.size() != 3) begin
      fail("the drop test needs three jobs");
      return;
    end
    if (kind == "abort") begin
      jobs[1].forced_status = 8'(STATUS_ABORTED);
    end else if (jobs[1].model_status != int'(STATUS_PARAM_ERROR)) begin
      fail("job 1 of the drop test must fail its checks");
    end
    base = src.beats_sent;

    case (moment)
      "running": begin
        if (kind == "abort" || hold_dropped) begin
          src.hold_at_beat = base + jobs[0].frame_beats;
        end
        sample_submit(0);
        sample_wait_sweeping(0);
        sample_submit(1);
        sample_submit(2);
      end
      "waiting": begin
        src.hold = 1'b1;
        for (int i = 0; i < 3; i++) begin
          sample_submit(i);
        end
      end
      "in_frame": begin
        src.hold_at_beat = base + jobs[0].frame_beats / 2;
        for (int i = 0; i < 3; i++) begin
          sample_submit(i);
        end
        while (!src.held()) begin
          @(posedge clk);
        end
      end
      default: fail({"unknown CTX_WHEN ", moment});
    endcase

    if (kind == "abort") begin
      sample_wait_fetch(2, limit, "job 1 while job 0 holds the other context", done);
      if (done) begin
        repeat (arg_int("ABORT_DELAY", 300)) @(posedge clk);
        if (moment != "running") begin
          sample_expect_held(1, 1, arg_str("CTX_HELD", "load") == "set_wait" ? PHASE_SET_WAIT :
                                                                               PHASE_LOAD);
        end
        sample_abort(1);
      end
    end
    sample_wait_job(1, limit, done);
    if (!done) begin
      fail($sformatf("job 1 not complete within %0d cycles while job 0 held its frame", limit));
    end
    if (hold_dropped) begin
      sample_wait_job(0, limit, done);
      if (!done) begin
        fail($sformatf("job 0 not complete within %0d cycles while the source held job 1's frame",
                       limit));
      end else if (src.beats_sent != base + jobs[0].frame_beats) begin
        fail($sformatf("%0d beats of job 1's frame were sent during the hold",
                       src.beats_sent - base - jobs[0].frame_beats));
      end
    end
    if (first_aborted) begin
      jobs[0].forced_status = 8'(STATUS_ABORTED);
      sample_abort(0);
      sample_wait_job(0, limit, done);
    end
    $display("MEASURE sample_drop kind=%s when=%s beats_before_release=%0d job1_done=%0d", kind,
             moment, src.beats_sent - base, done ? sample_done[1] : -1);
    src.hold = 1'b0;
    src.hold_at_beat = -1;
    sample_wait_all();
    $display("MEASURE sample_drop_frames job0 %s ; job2 %s", sample_frame_text(0),
             sample_frame_text(2));
    if (sample_fetch_cycles.size() < 2 || sample_fetch_cycles[1] >= sample_done[0]) begin
      fail("job 1 was fetched only after job 0 had ended");
    end
    sample_finish();
  endtask

  // Jobs 0 and 1 hold both contexts, so job 2 must take no beat of its
  // frame before a completion is issued. With nothing queued, the stream
  // is not taken at all. With BANK_WAIT=1 job 0 holds the bank that job 1
  // needs, so job 1 is the one that must take no beat before that.
  task automatic test_sample_no_context();
    int frame;
    int watched;
    bit bank_wait;
    bank_wait = arg_int("BANK_WAIT", 0) != 0;
    watched = bank_wait ? 1 : 2;
    sample_begin();
    set_budget(1);
    if (jobs.size() != 3) begin
      fail("the no-context test needs three jobs");
      return;
    end
    // smp_tready is registered, so it still shows the disabled stream in the
    // first cycle with STREAM_ENABLE set
    @(posedge clk);
    expect_ready(1'b0, 64, "STREAM_ENABLE set with no job queued");
    for (int i = 0; i < 3; i++) begin
      sample_submit(i);
    end
    sample_watch_frame = int'(jobs[watched].frame_last) - 1;
    sample_wait_all();
    sample_watch_frame = -1;
    frame = int'(jobs[1].frame_last) - 1;
    $display("MEASURE sample_no_context early_beats=%0d first_issue=%0d job1 %s ; job2 %s",
             sample_early_beats,
             sample_completion_issues.size() > 0 ? sample_completion_issues[0] : -1,
             sample_frame_text(1), sample_frame_text(2));
    if (sample_early_beats != 0) begin
      fail($sformatf("%0d beats of job %0d's frame taken while both contexts held a job",
                     sample_early_beats, watched));
    end
    if (bank_wait) begin
      cf_check_frame_offered(watched);
    end
    if (!bank_wait && (frame >= sample_frame_end.size() || sample_completion_issues.size() == 0 ||
        sample_frame_end[frame] >= sample_completion_issues[0])) begin
      fail("job 1 did not take its frame while job 0 held the other context");
    end
    expect_ready(1'b0, 64, "all jobs complete and nothing owed");
    sample_finish();
  endtask

  // One of two running jobs fails while the other fills or sweeps.
  // CTX_LEAD=1 puts a short job ahead, so that job A lands in context 1
  // and job B in context 0. CTX_TARGET names the failing job (a or b),
  // CTX_KIND the failure (abort; bus for an SLVERR on record CTX_RECORD of
  // the target; stream for job B's frame of the wrong length, from the
  // generator), CTX_B_STATE where job B is then (fill: in the middle of its
  // frame, held there by the source unless FLOWING=1; sweep). Job C follows
  // on its own frame.
  task automatic test_sample_fail_other();
    int lead;
    int a;
    int b;
    int c;
    int target;
    int other;
    string kind;
    string b_state;
    bit flowing;
    bit done;
    int frame;
    longint base;
    longint frame_b;
    longint failed_at;
    lead = arg_int("CTX_LEAD", 0) != 0 ? 1 : 0;
    a = lead;
    b = lead + 1;
    c = lead + 2;
    kind = arg_str("CTX_KIND", "abort");
    b_state = arg_str("CTX_B_STATE", "fill");
    flowing = arg_int("FLOWING", 0) != 0;
    target = arg_str("CTX_TARGET", "a") == "a" ? a : b;
    other = target == a ? b : a;
    sample_begin();
    set_budget(2);
    if (jobs.size() != lead + 3) begin
      fail("the failure test needs jobs A, B and C, after the lead job if any");
      return;
    end
    base = src.beats_sent;
    frame_b = base + sample_beats_before(b);
    src.hold_at_beat = frame_b;
    for (int i = 0; i <= b; i++) begin
      sample_submit(i);
    end
    if (kind == "bus") begin
      sample_plan_record_error(target, arg_int("CTX_RECORD", 0));
      jobs[target].forced_status = 8'(STATUS_BUS_ERROR);
    end else if (kind == "stream") begin
      if (target != b || jobs[b].model_status != int'(STATUS_STREAM_ERROR)) begin
        fail("a stream error needs job B with a frame of the wrong length");
      end
    end else begin
      jobs[target].forced_status = 8'(STATUS_ABORTED);
    end
    sample_wait_sweeping(a);

    if (kind == "stream") begin
      src.hold_at_beat = -1;
      src.hold = 1'b0;
    end else if (b_state == "fill") begin
      src.hold_at_beat = frame_b + jobs[b].frame_beats / 2;
      src.hold = 1'b0;
      if (flowing) begin
        while (src.beats_sent < frame_b + jobs[b].frame_beats / 3) begin
          @(posedge clk);
        end
      end else begin
        while (!src.held()) begin
          @(posedge clk);
        end
      end
    end else begin
      src.hold_at_beat = -1;
      src.hold = 1'b0;
      sample_wait_sweeping(b);
      repeat (arg_int("ABORT_DELAY", 100)) @(posedge clk);
    end
    $display("MEASURE sample_fail target=%0d kind=%s b_state=%s beats_of_b=%0d at cycle %0d",
             target, kind, b_state, src.beats_sent - frame_b, cycle);
    if (kind == "abort") begin
      sample_abort(target);
      failed_at = sample_abort_cycle[target];
    end
    sample_wait_job(target, 0, done);
    if (kind == "bus") begin
      failed_at = sample_first_error;
    end
    src.hold = 1'b0;
    src.hold_at_beat = -1;

    // The stream error clears STREAM_ENABLE: the rest of B's frame is
    // dropped, and software sets the stream going again for job C
    if (kind == "stream") begin
      frame = int'(jobs[b].frame_last) - 1;
      failed_at = frame < sample_frame_end.size() ? sample_frame_end[frame] : -1;
      reg_expect(REG_CTRL, 0, 32'h2, "CTRL.STREAM_ENABLE after the stream error");
      ctrl_run = 32'h1;
      drop_all_expected = 1'b1;
      while (!src.idle()) begin
        @(posedge clk);
      end
      enable_stream();
    end
    sample_submit(c);
    sample_wait_all();

    // Both jobs were where the test meant them when the failure landed
    frame = int'(jobs[b].frame_last) - 1;
    $display("MEASURE sample_fail_landed cycle=%0d other_done=%0d a_sweeps_from=%0d b_sweeps_from=%0d b_%s",
             failed_at, sample_done[other],
             sample_sweep_start.exists(a) ? sample_sweep_start[a] : -1,
             sample_sweep_start.exists(b) ? sample_sweep_start[b] : -1, sample_frame_text(b));
    if (failed_at < 0 || sample_done[other] <= failed_at) begin
      fail($sformatf("job %0d had ended before the failure of job %0d landed", other, target));
    end else if (!sample_sweep_start.exists(a) || sample_sweep_start[a] > failed_at) begin
      fail("job A was not sweeping when the failure landed");
    end else if (b_state == "sweep" &&
                 (!sample_sweep_start.exists(b) || sample_sweep_start[b] > failed_at)) begin
      fail("job B was not sweeping when the failure landed");
    end else if (b_state == "fill" &&
                 (frame >= sample_frame_first.size() || sample_frame_first[frame] > failed_at ||
                  frame < sample_frame_end.size() && sample_frame_end[frame] < failed_at &&
                  target != b)) begin
      fail("job B was not in its frame when the failure landed");
    end
    if (kind == "bus" && mem.wr_errors == 0) begin
      fail("the planned record error was never given");
    end

    // Context 0 takes a descriptor when both are free, a free one otherwise
    if (sample_sy_context.exists(a) && sample_sy_context[a] != lead ||
        sample_sy_context.exists(b) && sample_sy_context[b] != 1 - lead) begin
      fail($sformatf("jobs A and B wrote Σ_y in contexts %0d and %0d, expected %0d and %0d",
                     sample_sy_context.exists(a) ? sample_sy_context[a] : -1,
                     sample_sy_context.exists(b) ? sample_sy_context[b] : -1, lead, 1 - lead));
    end
    sample_finish();
  endtask

  // Jobs queued together with the source running. SIG_TOTAL checks the
  // signature beats of the whole run, SET_WAIT=1 that job 2 is fetched only
  // after job 0's completion is issued (job 1 waits for a set change),
  // SAME_SET_OVERLAP=1 that a job on the set of the job ahead is fetched
  // while that job runs, and PAIR_LIMIT bounds the cycles from the first
  // descriptor fetch to the last completion's write response.
  task automatic test_sample_queue();
    int sig_total;
    longint span;
    sample_begin();
    set_budget(1);
    for (int i = 0; i < jobs.size(); i++) begin
      sample_submit(i);
    end
    sample_wait_all();
    sig_total = arg_int("SIG_TOTAL", -1);
    $display("MEASURE sample_queue jobs=%0d signature_beats=%0d expected=%0d", jobs.size(),
             mem.rd_beats[RD_SIG], sig_total);
    if (sig_total >= 0 && mem.rd_beats[RD_SIG] != longint'(sig_total)) begin
      fail($sformatf("%0d signature beats read, expected %0d", mem.rd_beats[RD_SIG], sig_total));
    end
    if (arg_int("SET_WAIT", 0) != 0) begin
      if (sample_fetch_cycles.size() < 3 || sample_completion_issues.size() == 0 ||
          sample_fetch_cycles[2] < sample_completion_issues[0]) begin
        fail("descriptor 2 fetched while job 1 waited for its signature set");
      end
    end
    foreach (jobs[i]) begin
      $display("MEASURE sample_job job=%0d done=%0d %s", i,
               sample_done.exists(i) ? sample_done[i] : -1, sample_frame_text(i));
    end

    // A job on the set of the job ahead starts while that job still runs
    if (arg_int("SAME_SET_OVERLAP", 0) != 0) begin
      for (int j = 1; j < jobs.size(); j++) begin
        if (jobs[j].sig_tag == jobs[j - 1].sig_tag && jobs[j].sig_base == jobs[j - 1].sig_base &&
            jobs[j].num_users == jobs[j - 1].num_users && jobs[j].sig_len == jobs[j - 1].sig_len &&
            (j >= sample_fetch_cycles.size() || !sample_done.exists(j - 1) ||
             sample_fetch_cycles[j] >= sample_done[j - 1])) begin
          fail($sformatf("job %0d, on the set of job %0d, was fetched only after that job ended",
                         j, j - 1));
        end
      end
    end
    if (sample_fetch_cycles.size() > 0 && sample_completion_cycles.size() > 0) begin
      span = sample_completion_cycles[sample_completion_cycles.size() - 1] - sample_fetch_cycles[0];
      $display("MEASURE sample_pair_cycles cycles=%0d target=%0d", span, arg_int("PAIR_LIMIT", 0));
      if (arg_int("PAIR_LIMIT", 0) > 0 && span > longint'(arg_int("PAIR_LIMIT", 0))) begin
        fail($sformatf("%0d cycles from the first fetch to the last completion, target %0d",
                       span, arg_int("PAIR_LIMIT", 0)));
      end
    end
    sample_finish();
  endtask

  // Random job stream with several jobs in flight. Bus errors are planted
  // on one record write of a job, so that they fail that job alone. A job
  // with a frame of the wrong length runs alone, and software then waits
  // for the frame boundary and sets STREAM_ENABLE again.
  bit sample_stream_enabled[int];

  task automatic sample_stream_submit(int index);
    stream_job_t plan;
    plan = stream_plan[index];
    mem.set_stalls(plan.stall, plan.stall, plan.stall, plan.stall, plan.stall);
    mem.set_latency(1, plan.latency, 1, plan.latency);
    load_job(index);
    if (plan.error == "write") begin
      sample_plan_record_error(index, plan.error_skip);
      sample_flexible[index] = 1'b1;
    end
    sample_hold[index] = plan.hold;
    submit(1);
  endtask

  task automatic sample_stream_aborts(int last);
    for (int j = 0; j < last; j++) begin
      if (stream_plan[j].abort_delay < 0 || stream_plan[j].abort_sent || sample_status.exists(j) ||
          sample_fetch_cycles.size() <= j ||
          cycle < sample_fetch_cycles[j] + stream_plan[j].abort_delay) begin
        continue;
      end
      stream_plan[j].abort_sent = 1'b1;
      if (stream_plan[j].stale) begin
        // A stale pointer must name no job that is queued or running
        if (sample_job_of(abort_request(j, 1'b1)) < 0) begin
          reg_write(REG_ABORT, abort_request(j, 1'b1));
        end
      end else begin
        sample_flexible[j] = 1'b1;
        sample_abort(j);
      end
    end
  endtask

  task automatic test_sample_stream();
    int next;
    int in_flight;
    int overlapped;
    longint total;
    read_stream_plan();
    if (errors > 0) begin
      return;
    end
    configure_rings();
    sample_begin();
    total = 100000;
    foreach (jobs[i]) begin
      total += job_budget(jobs[i]) * (1 + stream_plan[i].stall / 10) + stream_plan[i].hold;
    end
    budget = cycle + total;
    $display("tb_top: two-context stream of %0d jobs, ring %0d, queue %0d, window %0d",
             jobs.size(), ring_size, cq_size, stream_window);

    next = 0;
    while (sample_status.num() < jobs.size()) begin
      in_flight = submitted - sample_status.num();
      while (next < jobs.size() && in_flight < stream_window &&
             !(stream_plan[next].barrier && in_flight > 0) &&
             !(next > 0 && stream_plan[next - 1].barrier && !sample_status.exists(next - 1))) begin
        sample_stream_submit(next);
        next++;
        in_flight++;
      end
      sample_stream_aborts(next);
      sample_poll();

      // A stream error clears STREAM_ENABLE: the rest of the frame is
      // dropped, then the stream is set going again for the next job
      if (next > 0 && sample_status.exists(next - 1) &&
          sample_status[next - 1] == int'(STATUS_STREAM_ERROR) &&
          !sample_stream_enabled.exists(next - 1)) begin
        sample_stream_enabled[next - 1] = 1'b1;
        ctrl_run = 32'h1;
        drop_all_expected = 1'b1;
        while (!src.idle()) begin
          @(posedge clk);
        end
        enable_stream();
      end
      repeat (8) @(posedge clk);
    end
    sample_wait_all();

    repeat (50) @(posedge clk);
    reg_expect(REG_STATUS, 32'h0001_0000, 32'h0001_0001, "STATUS at the end of the stream");
    foreach (sample_status[j]) begin
      stream_status_count[sample_status[j]]++;
    end

    // Jobs fetched while the job ahead still held its context
    overlapped = 0;
    for (int j = 1; j < jobs.size() && j < sample_fetch_cycles.size(); j++) begin
      if (sample_fetch_cycles[j] < sample_done[j - 1]) begin
        overlapped++;
      end
    end
    $display("MEASURE sample_stream jobs=%0d ok=%0d param=%0d bus=%0d aborted=%0d stream=%0d overlapped=%0d cycles=%0d",
             jobs.size(), stream_status_count[STATUS_OK], stream_status_count[STATUS_PARAM_ERROR],
             stream_status_count[STATUS_BUS_ERROR], stream_status_count[STATUS_ABORTED],
             stream_status_count[STATUS_STREAM_ERROR], overlapped, cycle);
    if (overlapped < arg_int("MIN_OVERLAP", 0)) begin
      fail($sformatf("%0d jobs fetched while the job ahead held its context, expected at least %0d",
                     overlapped, arg_int("MIN_OVERLAP", 0)));
    end
    sample_finish();
  endtask

  // Port beats counted at each completion's write response
  longint sample_port_beats = 0;
  longint sample_completion_beats[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_completion_beats.delete();
    end else begin
      if (axi_bvalid && axi_bready && axi_bid == 2'(WR_COMPLETION)) begin
        sample_completion_beats.push_back(sample_port_beats);
      end
      if (smp_tvalid && smp_tready) begin
        sample_port_beats++;
      end
    end
  end

  // Registers once the stream is off and no job is left: ENABLE kept,
  // STREAM_ENABLE clear, ERROR.STREAM set and both contexts free
  task automatic sample_expect_stream_off(string what);
    repeat (8) @(posedge clk);
    reg_expect(REG_CTRL, 32'h1, 32'h3, {"CTRL ", what});
    reg_expect(REG_ERROR, 32'h10, 32'h10, {"ERROR.STREAM ", what});
    reg_expect(REG_STATUS, 32'h0, 32'h1, {"STATUS.BUSY ", what});
    for (int c = 0; c < int'(CONTEXTS); c++) begin
      reg_expect(ctx_reg(c, BANK_STATUS), 32'h0, 32'hf1,
                 $sformatf("CTX_STATUS of context %0d %s", c, what));
    end
    reg_write(REG_ERROR, 32'h10);
  endtask

  // Software stops the source at the frame boundary and sets the stream
  // going again, with no sample job queued
  task automatic sample_realign(longint limit, output bit done);
    longint start;
    src.hold = 1'b0;
    src.hold_at_beat = -1;
    start = cycle;
    while (!src.idle() && cycle < start + limit) begin
      @(posedge clk);
    end
    done = src.idle();
    if (!done) begin
      fail($sformatf("%0d beats still in the source %0d cycles after its release",
                     src.pending(), limit));
      return;
    end
    enable_stream();
  endtask

  // Job A's frame has the wrong length, and job B, on the same set, takes
  // the frame behind it in the other context. A's completion clears
  // STREAM_ENABLE while B is in its frame, so B must end with a stream error,
  // free its context and owe nothing. NEXT_HOLD=n holds the source after n
  // beats of B's frame, and NEXT_BEATS=min,max bounds the beats of B's frame
  // taken at the port by A's completion write response. Job C is queued once
  // the stream is enabled again and must run on its own frame.
  task automatic test_sample_error_next();
    int next_hold;
    int beats_min;
    int beats_max;
    longint limit;
    longint base;
    longint frame_b;
    longint beats_of_b;
    bit done;
    sample_begin();
    set_budget(2);
    if (jobs.size() != 3) begin
      fail("the test needs jobs A, B and C");
      return;
    end
    if (jobs[0].model_status != int'(STATUS_STREAM_ERROR) ||
        jobs[1].model_status != int'(STATUS_OK) || jobs[2].model_status != int'(STATUS_OK)) begin
      fail("job A needs a frame of the wrong length, and jobs B and C good frames");
      return;
    end
    next_hold = arg_int("NEXT_HOLD", -1);
    beats_min = list_item(arg_str("NEXT_BEATS", ""), 0);
    beats_max = list_item(arg_str("NEXT_BEATS", ""), 1);
    beats_min = beats_min < 0 ? 1 : beats_min;
    beats_max = beats_max < 0 ? jobs[1].frame_beats - 16 : beats_max;
    limit = arg_int("CTX_LIMIT", 20000);
    base = sample_port_beats;
    frame_b = src.beats_sent + jobs[0].frame_beats;
    if (next_hold >= 0) begin
      src.hold_at_beat = frame_b + next_hold;
    end
    jobs[1].forced_status = 8'(STATUS_STREAM_ERROR);
    sample_submit(0);
    sample_submit(1);

    sample_wait_job(0, limit, done);
    if (!done) begin
      fail($sformatf("job A not complete within %0d cycles", limit));
      return;
    end
    reg_expect(REG_CTRL, 32'h1, 32'h3, "CTRL after job A's stream error");
    ctrl_run = 32'h1;
    drop_all_expected = 1'b1;

    // B was in its frame when A's completion was written
    if (sample_order[0] != 0 || sample_completion_beats.size() == 0) begin
      fail("job A's completion was not the first one written");
      return;
    end
    beats_of_b = sample_completion_beats[0] - base - jobs[0].frame_beats;
    $display("MEASURE sample_error_next beats_of_b=%0d of %0d at cycle %0d, hold=%0d gap=%0d",
             beats_of_b, jobs[1].frame_beats, sample_done[0], next_hold, src.gap_pct);
    if (beats_of_b < beats_min || beats_of_b > beats_max) begin
      fail($sformatf("job B had taken %0d beats of its frame at job A's completion, expected %0d to %0d",
                     beats_of_b, beats_min, beats_max));
    end

    sample_wait_job(1, limit, done);
    if (!done) begin
      fail($sformatf("job B not complete within %0d cycles of job A's stream error", limit));
      report_waiting();
      return;
    end
    if (next_hold >= 0 && (!src.held() || src.beats_sent != frame_b + next_hold)) begin
      fail($sformatf("the source sent %0d beats of job B's frame before B ended, the hold is at %0d",
                     src.beats_sent - frame_b, next_hold));
    end
    if (sample_sweeping.exists(1)) begin
      fail("job B swept on a stream that was off");
    end
    sample_expect_stream_off("after jobs A and B");

    sample_realign(limit, done);
    if (!done) begin
      return;
    end
    sample_submit(2);
    sample_wait_all();
    $display("MEASURE sample_error_next_frames job1 %s ; job2 %s", sample_frame_text(1),
             sample_frame_text(2));
    sample_finish();
  endtask

  // Software clears STREAM_ENABLE, keeping ENABLE, while job A takes its
  // frame and job B waits in the other context for the next one. Both must
  // end with a stream error and free their contexts, and job C, queued once
  // the stream is enabled again, must run on its own frame. OFF_BEATS lists
  // the beats of A's frame taken at the port when the CTRL write lands, one
  // round of three jobs each, and a negative entry counts from the frame's
  // end (-1 leaves the tlast beat). The source is held there, or with
  // OFF_FLOWING=1 is released once both jobs are in their contexts and the
  // write is started at that beat.
  task automatic test_sample_stream_off();
    string points;
    bit flowing;
    int rounds;
    longint limit;
    points = arg_str("OFF_BEATS", "1");
    flowing = arg_int("OFF_FLOWING", 0) != 0;
    limit = arg_int("CTX_LIMIT", 20000);
    rounds = 1;
    foreach (points[i]) begin
      rounds += int'(points[i] == ",");
    end
    sample_begin();
    set_budget(2);
    if (jobs.size() != 3 * rounds) begin
      fail($sformatf("OFF_BEATS names %0d rounds, which need %0d jobs, not %0d", rounds,
                     3 * rounds, jobs.size()));
      return;
    end

    for (int round = 0; round < rounds; round++) begin
      int a;
      int b;
      int c;
      int beats;
      int holder_a;
      int holder_b;
      longint base;
      longint start;
      longint taken;
      bit done;
      a = 3 * round;
      b = a + 1;
      c = a + 2;
      beats = list_item(points, round);
      beats = beats < 0 ? jobs[a].frame_beats + beats : beats;
      if (jobs[a].model_status != int'(STATUS_OK) || jobs[b].model_status != int'(STATUS_OK) ||
          beats < 1 || beats >= jobs[a].frame_beats) begin
        fail($sformatf("round %0d: jobs A and B need good frames and the point a beat inside A's",
                       round));
        return;
      end
      jobs[a].forced_status = 8'(STATUS_STREAM_ERROR);
      jobs[b].forced_status = 8'(STATUS_STREAM_ERROR);
      base = src.beats_sent;
      if (flowing) begin
        src.hold = 1'b1;
      end else begin
        src.hold_at_beat = base + beats;
      end
      sample_submit(a);
      sample_submit(b);

      // A fills and B waits for its fill in the other context
      wait_context_phase(b, PHASE_LOAD, holder_b, limit);
      find_context(jobs[a].completion[48:32], holder_a);
      if (holder_a < 0 || holder_b < 0 || holder_a == holder_b) begin
        fail($sformatf("round %0d: jobs A and B in contexts %0d and %0d", round, holder_a,
                       holder_b));
        return;
      end
      if (flowing) begin
        src.hold = 1'b0;
      end
      start = cycle;
      while ((src.beats_sent < base + beats || !flowing && !src.held()) &&
             cycle < start + limit) begin
        @(posedge clk);
      end
      if (!flowing) begin
        repeat (4) @(posedge clk);
        sample_expect_held(holder_a, a, PHASE_LOAD);
        sample_expect_held(holder_b, b, PHASE_LOAD);
      end
      reg_write(REG_CTRL, 32'h1);
      taken = src.beats_sent - base;
      ctrl_run = 32'h1;
      repeat (2) @(posedge clk);
      drop_all_expected = 1'b1;
      $display("MEASURE sample_stream_off round=%0d beats_of_a=%0d of %0d at cycle %0d flowing=%0d",
               round, taken, jobs[a].frame_beats, apb.last_done_cycle, flowing);
      if (flowing ? (taken < beats || taken > jobs[a].frame_beats - 2) : (taken != beats)) begin
        fail($sformatf("round %0d: job A had taken %0d beats of its frame at the CTRL write, expected %0d",
                       round, taken, beats));
      end

      sample_wait_job(a, limit, done);
      if (!done) begin
        fail($sformatf("round %0d: job A not complete within %0d cycles of the CTRL write",
                       round, limit));
        report_waiting();
        return;
      end
      sample_wait_job(b, limit, done);
      if (!done) begin
        fail($sformatf("round %0d: job B not complete within %0d cycles of the CTRL write",
                       round, limit));
        report_waiting();
        return;
      end
      if (!flowing && (!src.held() || src.beats_sent != base + beats)) begin
        fail($sformatf("round %0d: the source sent %0d beats before jobs A and B ended, the hold is at %0d",
                       round, src.beats_sent - base, beats));
      end
      if (sample_sweeping.exists(a) || sample_sweeping.exists(b)) begin
        fail($sformatf("round %0d: job A or B swept on a stream that was off", round));
      end
      sample_expect_stream_off($sformatf("after round %0d's CTRL write", round));

      sample_realign(limit, done);
      if (!done) begin
        return;
      end
      sample_submit(c);
      sample_wait_job(c, 0, done);
      $display("MEASURE sample_stream_off_frames round=%0d job%0d %s", round, c,
               sample_frame_text(c));
    end
    sample_wait_all();
    sample_finish();
  endtask

  task automatic run_sample_ctx_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "sample_second_frame": test_sample_second_frame();
      "sample_hold": test_sample_hold();
      "sample_drop":         test_sample_drop();
      "sample_no_context":   test_sample_no_context();
      "sample_fail_other":   test_sample_fail_other();
      "sample_queue":        test_sample_queue();
      "sample_stream":       test_sample_stream();
      "sample_error_next":   test_sample_error_next();
      "sample_stream_off":   test_sample_stream_off();
      default:            known = 1'b0;
    endcase
  endtask
