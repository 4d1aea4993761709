// Cell-free tests of tb_top (included inside the module)

  localparam logic [11:0] BANK_JOB_APS = 12'h2c;
  localparam logic [3:0] PHASE_WAITING_FOR_BANKS = 4'd11;

  // What the polls saw of each job
  bit cf_seen_sweep[int];
  bit cf_seen_bank_wait[int];
  bit cf_seen_set_wait[int];
  int cf_aps_faults = 0;
  int cf_head_faults = 0;

  function automatic int cf_first_bank(int context_index);
    return context_index == 0 ? 0 : int'(NBANKS) - 1;
  endfunction

  function automatic int cf_job_of(logic [16:0] pointer);
    foreach (jobs[i]) begin
      if (jobs[i].pending && jobs[i].completion[48:32] == pointer) begin
        return i;
      end
    end
    return -1;
  endfunction

  // One look at both contexts: phases, CTX_JOB_APS of a sweeping job, and
  // RING_HEAD while a job waits for banks
  task automatic cf_poll();
    logic [31:0] status;
    logic [31:0] index;
    logic [31:0] aps;
    logic [31:0] head;
    logic [31:0] expected;
    int owner;
    if (!ctx_regs_present) begin
      return;
    end
    for (int c = 0; c < int'(CONTEXTS); c++) begin
      reg_read(ctx_reg(c, BANK_STATUS), status);
      reg_read(ctx_reg(c, BANK_JOB_INDEX), index);
      if (!status[0]) begin
        continue;
      end
      owner = cf_job_of(index[16:0]);
      if (owner < 0) begin
        continue;
      end
      case (status[7:4])
        PHASE_SWEEP: begin
          reg_read(ctx_reg(c, BANK_JOB_APS), aps);
          expected = {22'd0, 2'(cf_first_bank(c)), 5'd0, 3'(jobs[owner].num_aps)};
          if (aps !== expected) begin
            if (cf_aps_faults < 5) begin
              fail($sformatf("job %0d in context %0d: CTX_JOB_APS %h, expected %h", owner, c,
                             aps, expected));
            end
            cf_aps_faults++;
          end
          cf_seen_sweep[owner] = 1'b1;
        end
        PHASE_WAITING_FOR_BANKS: begin
          cf_seen_bank_wait[owner] = 1'b1;
          // No descriptor past the waiting job's own is fetched meanwhile
          reg_read(REG_RING_HEAD, head);
          expected = 32'(ring_pointer((owner + 1) % (2 * ring_size), ring_size));
          if (head[16:0] !== expected[16:0] &&
              head[16:0] !== 17'(ring_pointer(owner % (2 * ring_size), ring_size))) begin
            if (cf_head_faults < 5) begin
              fail($sformatf("RING_HEAD %h while job %0d waits for banks, expected %h or its own",
                             head, owner, expected));
            end
            cf_head_faults++;
          end
        end
        PHASE_WAITING_FOR_SET: cf_seen_set_wait[owner] = 1'b1;
        default: ;
      endcase
    end
  endtask

  // Polls until the next completion is in, then collects it
  task automatic cf_collect(output int owner);
    logic [31:0] tail;
    int distance;
    longint start;
    start = cycle;
    forever begin
      cf_poll();
      reg_read(REG_CQ_TAIL, tail);
      distance = (int'(tail[16]) * int'(cq_size) + int'(tail[15:0]) + 2 * int'(cq_size) -
                  completed % (2 * int'(cq_size))) % (2 * int'(cq_size));
      if (distance > 0 || cycle - start > 4000000) begin
        break;
      end
      repeat (arg_int("POLL_CYCLES", 40)) @(posedge clk);
    end
    collect_next(-1, owner);
  endtask

  // Each job's list, records and completion fields other than tag and ring
  // pointer equal those of its twin (TWIN=a,b)
  task automatic cf_check_twins();
    string pairs;
    pairs = arg_str("TWIN", "");
    for (int i = 0; list_item(pairs, i) >= 0; i += 2) begin
      int first;
      int second;
      logic [127:0] one;
      logic [127:0] other;
      int beats;
      first = list_item(pairs, i);
      second = list_item(pairs, i + 1);
      if (jobs[first].list.size() != jobs[second].list.size() ||
          jobs[first].records.size() != jobs[second].records.size() ||
          jobs[first].completion[127:56] !== jobs[second].completion[127:56]) begin
        fail($sformatf("the model's results of jobs %0d and %0d differ", first, second));
      end
      beats = 0;
      for (int entry = 0; entry < jobs[first].list.size(); entry++) begin
        one = mem.read_beat(jobs[first].list_base + 32'(16 * entry));
        other = mem.read_beat(jobs[second].list_base + 32'(16 * entry));
        if (one !== other) begin
          fail($sformatf("list entry %0d: job %0d wrote %h, its twin %0d %h", entry, first, one,
                         second, other));
        end
        beats++;
      end
      for (int entry = 0; entry < jobs[first].records.size(); entry++) begin
        one = mem.read_beat(jobs[first].conv_base + 32'(16 * entry));
        other = mem.read_beat(jobs[second].conv_base + 32'(16 * entry));
        if (one !== other) begin
          fail($sformatf("record %0d: job %0d wrote %h, its twin %0d %h", entry, first, one,
                         second, other));
        end
        beats++;
      end
      $display("MEASURE twins jobs=%0d,%0d beats_compared=%0d", first, second, beats);
    end
  endtask

  // Jobs QUEUE at a time; BANK_WAIT lists per job 1 (must be seen waiting for
  // banks), 2 (for banks or its signature set), 0 (never seen waiting for
  // banks) or empty (unchecked)
  task automatic test_cellfree_jobs();
    int window;
    int next;
    string waits;
    string pairs;
    window = arg_int("QUEUE", 1);
    waits = arg_str("BANK_WAIT", "");
    pairs = arg_str("OVERLAP", "");
    set_budget(1);
    ctx_begin();
    cf_seen_sweep.delete();
    cf_seen_bank_wait.delete();
    cf_seen_set_wait.delete();
    next = 0;
    while (completed < jobs.size()) begin
      int owner;
      while (next < jobs.size() && next - completed < window) begin
        submit_jobs(next, 1);
        next++;
      end
      cf_collect(owner);
      if (owner < 0) begin
        return;
      end
      order_seen.push_back(owner);
      if (window == 1) begin
        check_job_registers(owner);
      end
    end
    check_order();
    for (int i = 0; list_item(pairs, i) >= 0; i += 2) begin
      check_overlap(list_item(pairs, i), list_item(pairs, i + 1));
    end
    foreach (jobs[i]) begin
      int expected;
      expected = list_item(waits, i);
      $display("MEASURE cellfree_job job=%0d aps=%0d sweep_seen=%0d bank_wait_seen=%0d set_wait_seen=%0d",
               i, jobs[i].num_aps, cf_seen_sweep.exists(i), cf_seen_bank_wait.exists(i),
               cf_seen_set_wait.exists(i));
      if (jobs[i].model_status == 0 && jobs[i].forced_status == 8'hff && ctx_regs_present &&
          !cf_seen_sweep.exists(i)) begin
        fail($sformatf("job %0d never seen sweeping, so CTX_JOB_APS went unchecked", i));
      end
      if (expected == 1 && !cf_seen_bank_wait.exists(i) ||
          expected == 2 && !cf_seen_bank_wait.exists(i) && !cf_seen_set_wait.exists(i)) begin
        fail($sformatf("job %0d never seen waiting (phase 11%s)", i,
                       expected == 2 ? " or 10" : ""));
      end
      if (expected == 0 && cf_seen_bank_wait.exists(i)) begin
        fail($sformatf("job %0d waited for banks that no other job holds", i));
      end
    end
    cf_check_twins();
    check_contexts_empty();
  endtask

  // Bus error on the AP table, a β column or an AP's Σ_y triangle of job
  // ERR_JOB (ERR_KIND ap_table, beta or ap_sy, ERR_AP the AP); the other
  // jobs run one at a time before and after it
  task automatic test_cellfree_bus_error();
    string kind;
    int target;
    int ap;
    logic [31:0] low;
    logic [31:0] high;
    kind = arg_str("ERR_KIND", "ap_table");
    target = arg_int("ERR_JOB", 0);
    ap = arg_int("ERR_AP", 0);
    set_budget(1);
    for (int i = 0; i < jobs.size(); i++) begin
      load_job(i);
      if (i == target) begin
        if (jobs[i].num_aps == 0 || ap >= jobs[i].num_aps) begin
          fail($sformatf("job %0d has no AP %0d to fail", i, ap));
          return;
        end
        case (kind)
          "ap_table": begin
            low = jobs[i].ap_table;
            high = low + 32'(32 + 32 * jobs[i].num_aps - 1);
          end
          "beta": begin
            low = jobs[i].beta_base + 32'(2 * jobs[i].users * ap);
            high = low + 32'(2 * jobs[i].users - 1);
          end
          "ap_sy": begin
            low = jobs[i].ap_sy_base[ap];
            high = low + 32'(jobs[i].sy_pitch * jobs[i].sig_len - 1);
          end
          default: begin
            fail({"unknown ERR_KIND ", kind});
            return;
          end
        endcase
        $display("tb_top: job %0d reads %h to %h with SLVERR (%s)", i, low, high, kind);
        mem.add_read_error_range(low, high, AXI_RESP_SLVERR);
        jobs[i].forced_status = 8'(STATUS_BUS_ERROR);
        // The AP records belong to the job's check, so a job whose table
        // never arrived has not passed it and JOB_* keep the previous job
        jobs[i].params_kept = kind == "ap_table";
      end
      submit(1);
      collect(i);
      check_job_registers(i);
      if (i == target) begin
        if (mem.rd_errors == 0) begin
          fail("the planned error response was never given");
        end
        mem.clear_errors();
      end
    end
  endtask

`ifndef DMN_TB_NO_PROBES
  // Σ⁻¹ accesses of each fused pass, with the bank of its token. A write is
  // charged to the pass that last read its wordline, because reads and writes
  // of one wordline never meet while the read-to-write latency is below L.
  wire [AP_BANK_W-1:0] probe_si_read_bank = dut.u_core.u_engine.u_si_mem.rd_token.ap_bank;

  int  cf_pass_bank[$];
  int  cf_pass_reads[$][W_MAX];
  int  cf_pass_writes[$][W_MAX];
  int  cf_last_reader[W_MAX];
  int  cf_other_reads = 0;
  bit  cf_measure = 1'b0;

  always @(posedge clk) begin
    if (rst_n && cf_measure) begin
      if (probe_si_read) begin
        if (probe_si_read_mode != 3'(PASS_FUSED)) begin
          cf_other_reads++;
        end else begin
          if (probe_si_read_wordline == 0 || cf_pass_bank.size() == 0) begin
            int empty[W_MAX];
            foreach (empty[w]) begin
              empty[w] = 0;
            end
            cf_pass_bank.push_back(int'(probe_si_read_bank));
            cf_pass_reads.push_back(empty);
            cf_pass_writes.push_back(empty);
          end
          cf_pass_reads[cf_pass_reads.size() - 1][probe_si_read_wordline]++;
          cf_last_reader[probe_si_read_wordline] = cf_pass_bank.size() - 1;
        end
      end
      if (probe_si_write) begin
        if (cf_last_reader[probe_si_write_wordline] < 0) begin
          cf_other_reads++;
        end else begin
          cf_pass_writes[cf_last_reader[probe_si_write_wordline]][probe_si_write_wordline]++;
        end
      end
    end
  end

  // Update interval at C cluster APs (every user of the job has the same C)
  // and the Σ⁻¹ access rule per bank, with each bank's passes and passes that
  // write against the model's count
  task automatic test_cellfree_perf();
    longint sorted[$];
    int skip;
    int limit;
    int wordlines;
    int faults;
    int banks_passes[NBANKS_MAX];
    int banks_writes[NBANKS_MAX];
    job_t job;
    set_budget(1);
    load_job(0);
    job = jobs[0];
    wordlines = job.sig_len < HALF ? job.sig_len : HALF;
    foreach (cf_last_reader[w]) begin
      cf_last_reader[w] = -1;
    end
    whole_update_accesses = 1'b0;
    measure = 1;
    cf_measure = 1;
    submit(1);
    collect(0);
    measure = 0;
    cf_measure = 0;

    skip = 4;
    for (int i = skip; i < intervals.size(); i++) begin
      sorted.push_back(intervals[i]);
    end
    sorted.sort();
    if (sorted.size() == 0) begin
      fail("no steady-state update intervals measured");
      return;
    end
    limit = arg_int("CYCLE_TARGET", 0);
    $display("MEASURE cellfree_update_cycles L=%0d K=%0d B=%0d updates=%0d min=%0d median=%0d max=%0d target=%0d",
             job.sig_len, job.num_users, job.num_aps, gamma_writes, sorted[0],
             sorted[sorted.size() / 2], sorted[sorted.size() - 1], limit);
    if (limit > 0 && sorted[sorted.size() - 1] > limit) begin
      fail($sformatf("steady-state cell-free update takes up to %0d cycles, target %0d",
                     sorted[sorted.size() - 1], limit));
    end
    if (gamma_writes != longint'(job.num_users) * job.sweeps) begin
      fail($sformatf("%0d γ̂ writes for %0d updates", gamma_writes, job.num_users * job.sweeps));
    end

    // Access rule of every pass, then the counts per bank
    faults = 0;
    foreach (banks_passes[b]) begin
      banks_passes[b] = 0;
      banks_writes[b] = 0;
    end
    foreach (cf_pass_bank[p]) begin
      int writes;
      writes = 0;
      for (int w = 0; w < W_MAX; w++) begin
        if ((w < wordlines) != (cf_pass_reads[p][w] == 1) || cf_pass_writes[p][w] > 1) begin
          if (faults < 10) begin
            $error("tb_top: pass %0d (bank %0d) read wordline %0d %0d times, wrote it %0d times",
                   p, cf_pass_bank[p], w, cf_pass_reads[p][w], cf_pass_writes[p][w]);
          end
          faults++;
        end
        writes += cf_pass_writes[p][w];
      end
      if (writes != 0 && writes != wordlines) begin
        if (faults < 10) begin
          $error("tb_top: pass %0d (bank %0d) wrote %0d of %0d wordlines", p, cf_pass_bank[p],
                 writes, wordlines);
        end
        faults++;
      end
      banks_passes[cf_pass_bank[p]]++;
      if (writes != 0) begin
        banks_writes[cf_pass_bank[p]]++;
      end
    end
    for (int b = 0; b < int'(NBANKS_MAX); b++) begin
      int ap;
      int expected_passes;
      int expected_writes;
      // The job runs alone, in context 0, so AP i uses bank i
      ap = b;
      expected_passes = ap < job.num_aps ? list_item(job.bank_updates, ap) : 0;
      expected_writes = ap < job.num_aps ? list_item(job.bank_writes, ap) : 0;
      $display("MEASURE cellfree_sigma_inv bank=%0d W=%0d passes=%0d expected_passes=%0d with_writes=%0d expected_writes=%0d",
               b, wordlines, banks_passes[b], expected_passes, banks_writes[b], expected_writes);
      if (banks_passes[b] != expected_passes || banks_writes[b] != expected_writes) begin
        fail($sformatf("bank %0d: %0d fused passes (%0d writing), the model has %0d (%0d)", b,
                       banks_passes[b], banks_writes[b], expected_passes, expected_writes));
      end
    end
    $display("MEASURE cellfree_sigma_inv faults=%0d other_accesses=%0d", faults, cf_other_reads);
    if (faults != 0 || cf_other_reads != 0) begin
      fail($sformatf("%0d Σ⁻¹ access faults, %0d accesses outside fused passes", faults,
                     cf_other_reads));
    end
  endtask
`else
  task automatic test_cellfree_perf();
    fail("the cell-free performance test needs the engine probes");
  endtask
`endif

`ifndef DMN_TB_NO_PROBES
  // Abort at a γ̂ write after which every bank of the job holds a pending
  // update (pending_all from the generator, counted from the submit)
  longint cf_context_writes[CONTEXTS];
  longint cf_pending_mark = -1;
  int     cf_pending_context = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < int'(CONTEXTS); c++) begin
        if (probe_gamma_writes[c]) begin
          cf_context_writes[c]++;
        end
      end
    end
  end

  // Called right after the submit of the job, which must land in context_index
  task automatic cf_wait_pending(int index, int context_index);
    int mark;
    longint base;
    base = cf_context_writes[context_index];
    mark = list_item(jobs[index].pending_all, 0);
    if (mark <= 0) begin
      fail($sformatf("job %0d has no point with a pending update in every bank", index));
      return;
    end
    cf_pending_context = context_index;
    cf_pending_mark = base + mark;
    wait (cf_context_writes[context_index] >= cf_pending_mark);
    $display("tb_top: job %0d aborted after γ̂ write %0d, every bank pending", index, mark);
  endtask

  // The abort must have acted before the next γ̂ write of the job
  task automatic cf_pending_landed();
    logic [31:0] status;
    @(posedge clk);
    if (cf_context_writes[cf_pending_context] != cf_pending_mark) begin
      fail($sformatf("the abort acted after %0d more γ̂ writes, past the pending point",
                     cf_context_writes[cf_pending_context] - cf_pending_mark));
    end
    if (arg_int("BESIDE_SWEEPING", 0) != 0) begin
      reg_read(ctx_reg(1 - cf_pending_context, BANK_STATUS), status);
      if (status[7:4] != 4'(PHASE_SWEEP)) begin
        fail($sformatf("the other context was in phase %0d, not sweeping, at the abort",
                       status[7:4]));
      end
    end
  endtask
`else
  task automatic cf_wait_pending(int index, int context_index);
    fail("the pending-update abort needs the engine probes");
  endtask

  task automatic cf_pending_landed();
  endtask
`endif

  // Cycles in which the source offers a beat of the watched frame and the
  // port refuses it, before any completion is issued. No beat is taken in
  // such a cycle, so the tlast count is stable here.
  int cf_refused_beats = 0;

  always @(posedge clk) begin
    if (rst_n && sample_watch_frame >= 0 && smp_tvalid && !smp_tready &&
        sample_tlasts_taken == sample_watch_frame && !sample_completion_seen()) begin
      cf_refused_beats++;
    end
  end

  // The waiting job's frame must really be offered during the wait, for
  // longer than the two cycles that follow every tlast
  task automatic cf_check_frame_offered(int index);
    $display("MEASURE sample_bank_wait refused_cycles=%0d", cf_refused_beats);
    if (cf_refused_beats <= 2) begin
      fail($sformatf("job %0d's frame was refused in only %0d cycles while it waited", index,
                     cf_refused_beats));
    end
  endtask

  // STREAM_ENABLE cleared while a job takes its frames

  // Port beats, and their count up to the edge at which a CTRL write landed
  longint sc_port_beats = 0;
  longint sc_ctrl_beats = -1;

  always @(posedge clk) begin
    if (smp_tvalid && smp_tready) begin
      sc_port_beats <= sc_port_beats + 1;
    end
    if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_CTRL) begin
      sc_ctrl_beats <= sc_port_beats + longint'(smp_tvalid && smp_tready);
    end
  end

  // Beats of a job's frames ahead of frame number frame, -1 if unknown
  function automatic int sc_frame_start(int index, int frame);
    int start;
    int length;
    start = 0;
    for (int f = 0; f < frame; f++) begin
      length = list_item(jobs[index].frame_lengths, f);
      if (length <= 0) begin
        return -1;
      end
      start += length;
    end
    return start;
  endfunction

  // The CTRL write that clears STREAM_ENABLE lands once the port has taken
  // beats beats of the job's frames, counted from base. With hold the source
  // is paused there and stays paused until the job has ended, so the job
  // must end without another beat. Otherwise the source sends one beat a
  // clock, and the write is issued three beats ahead of the target, which is
  // the APB master's lead from a falling edge.
  task automatic sc_clear(int index, longint base, int beats, bit hold);
    logic [31:0] status;
    longint landed;
    int holder;
    if (hold) begin
      while (!(src.held() && src.beats_sent == base + beats)) begin
        @(negedge clk);
      end
      // Before the first beat the fill has started once smp_tready is high
      while (beats == 0 && smp_tready !== 1'b1) begin
        @(negedge clk);
      end
      repeat (16) @(negedge clk);
      find_context(jobs[index].completion[48:32], holder);
      if (holder < 0) begin
        fail($sformatf("job %0d is in no context before the clear", index));
      end else begin
        reg_read(ctx_reg(holder, BANK_STATUS), status);
        if (status[7:4] != 4'(PHASE_LOAD)) begin
          fail($sformatf("job %0d in phase %0d before the clear, not filling", index,
                         status[7:4]));
        end
      end
    end else begin
      while (src.beats_sent < base + beats - 3) begin
        @(negedge clk);
      end
    end

    reg_write(REG_CTRL, 32'h1);
    ctrl_run = 32'h1;
    @(negedge clk);
    landed = sc_ctrl_beats - base;
    $display("MEASURE stream_clear job=%0d beats_taken=%0d planned=%0d frame_beats=%0d hold=%0d",
             index, landed, beats, jobs[index].frame_beats, hold);
    if (hold ? landed != beats : landed < beats - 2 || landed > beats + 2) begin
      fail($sformatf("the clear of job %0d landed after %0d beats, planned at %0d", index,
                     landed, beats));
    end
    if (landed >= jobs[index].frame_beats) begin
      fail($sformatf("the clear of job %0d landed after its last beat", index));
    end
    repeat (3) @(negedge clk);
    drop_all_expected = 1'b1;
  endtask

  // Waits for count more completion entries, for at most limit cycles
  task automatic sc_wait_entries(int count, longint limit, string what);
    logic [31:0] tail;
    int distance;
    longint start;
    start = cycle;
    forever begin
      reg_read(REG_CQ_TAIL, tail);
      distance = (int'(tail[16]) * int'(cq_size) + int'(tail[15:0]) + 2 * int'(cq_size) -
                  completed % (2 * int'(cq_size))) % (2 * int'(cq_size));
      if (distance >= count) begin
        return;
      end
      if (cycle - start > limit) begin
        report_waiting();
        fail($sformatf("%0d of %0d completion entries within %0d cycles %s, at cycle %0d",
                       distance, count, limit, what, cycle));
        $display("TEST FAILED %s (%0d errors)", test_name, errors);
        $finish;
      end
      repeat (32) @(posedge clk);
    end
  endtask

  // Jobs run one at a time, QUEUE_FIRST of them at once at the start.
  // CLEAR_BEATS names, per job, the beat of frame CLEAR_FRAME (0 if empty)
  // after which a CTRL write clears STREAM_ENABLE, with the source paused
  // there when CLEAR_HOLD is 1. STREAM_ERRORS lists 1 for each job that must
  // end with a stream error. After such a group the source finishes its
  // frames, which are dropped, and STREAM_ENABLE is set again, so the next
  // job takes its own frame.
  task automatic test_stream_clear();
    string beats_text;
    string frames_text;
    string hold_text;
    string errors_text;
    int first_group;
    longint limit;
    int next;
    beats_text = arg_str("CLEAR_BEATS", "");
    frames_text = arg_str("CLEAR_FRAME", "");
    hold_text = arg_str("CLEAR_HOLD", "");
    errors_text = arg_str("STREAM_ERRORS", "");
    first_group = arg_int("QUEUE_FIRST", 1);
    limit = arg_int("CLEAR_LIMIT", 20000);
    set_budget(2);
    next = 0;
    while (next < jobs.size()) begin
      int group;
      int last;
      int beats;
      int frame;
      bit hold;
      bit stream_error;
      longint base;
      group = next == 0 ? first_group : 1;
      last = next + group - 1;
      beats = list_item(beats_text, next);
      frame = list_item(frames_text, next);
      hold = list_item(hold_text, next) == 1;
      stream_error = 1'b0;

      // Expected ends
      for (int i = next; i <= last; i++) begin
        if (list_item(errors_text, i) == 1) begin
          stream_error = 1'b1;
          if (jobs[i].model_status == int'(STATUS_OK)) begin
            jobs[i].forced_status = 8'(STATUS_STREAM_ERROR);
          end else if (jobs[i].model_status != int'(STATUS_STREAM_ERROR)) begin
            fail($sformatf("job %0d: the model gives status %0d", i, jobs[i].model_status));
          end
        end else if (jobs[i].model_status != int'(STATUS_OK)) begin
          fail($sformatf("job %0d should run clean, the model gives status %0d", i,
                         jobs[i].model_status));
        end
        load_job(i);
      end

      // Clear point in beats from the job's first frame
      base = src.beats_sent;
      if (beats >= 0 && frame > 0) begin
        if (sc_frame_start(next, frame) < 0) begin
          fail($sformatf("job %0d has no frame %0d", next, frame));
          return;
        end
        beats += sc_frame_start(next, frame);
      end
      if (beats >= 0 && hold) begin
        if (beats == 0) begin
          src.hold = 1'b1;
        end else begin
          src.hold_at_beat = base + beats;
        end
      end
      submit(group);
      if (beats >= 0) begin
        sc_clear(next, base, beats, hold);
      end

      if (stream_error) begin
        sc_wait_entries(group, limit, $sformatf("of jobs %0d to %0d", next, last));
      end
      for (int i = next; i <= last; i++) begin
        collect(i);
        check_context_released(i);
      end
      reg_expect(REG_STATUS, 0, 32'h1, $sformatf("STATUS.BUSY after job %0d", last));
      if (stream_error) begin
        reg_expect(REG_CTRL, 32'h1, 32'h3, $sformatf("CTRL after job %0d", last));
        ctrl_run = 32'h1;
        drop_all_expected = SAMPLE_TOP;
        check_failed_job(last);
      end
      check_job_registers(last);

      // Realign: the rest of the frames is dropped, then the stream is enabled
      if (stream_error) begin
        src.hold_at_beat = -1;
        src.hold = 1'b0;
        while (!src.idle()) begin
          @(posedge clk);
        end
        enable_stream();
      end
      next += group;
    end
  endtask

  task automatic run_cellfree_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "cellfree_jobs":      test_cellfree_jobs();
      "cellfree_bus_error": test_cellfree_bus_error();
      "cellfree_perf":      test_cellfree_perf();
      "stream_clear":       test_stream_clear();
      default: known = 1'b0;
    endcase
  endtask
