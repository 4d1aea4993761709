// Two-context tests of tb_top (included inside the module)

  // Bus activity of each job, told apart by address
  typedef struct {
    longint fetch;
    longint sy_first;
    longint sy_last;
    longint record_first;
    longint record_last;
    int     records;
    longint list_first;
    longint error;
    bit     descriptor_error;
    longint descriptor_done;
    longint completion_issue;
    longint completion_response;
    longint result_response;
  } activity_t;

  activity_t activity[$];
  bit        activity_on = 1'b0;

  function automatic activity_t new_activity();
    activity_t entry;
    entry.fetch = -1;
    entry.sy_first = -1;
    entry.sy_last = -1;
    entry.record_first = -1;
    entry.record_last = -1;
    entry.records = 0;
    entry.list_first = -1;
    entry.error = -1;
    entry.descriptor_error = 1'b0;
    entry.descriptor_done = -1;
    entry.completion_issue = -1;
    entry.completion_response = -1;
    entry.result_response = -1;
    return entry;
  endfunction

  function automatic void activity_reset();
    activity.delete();
    foreach (jobs[i]) begin
      activity.push_back(new_activity());
    end
    activity_on = 1'b1;
  endfunction

  // Regions of a job's own transfers
  // A cell-free job reads the Σ_y of each AP and its β columns instead of the
  // descriptor's Σ_y, and its AP table with the descriptor's read ID
  function automatic bit in_sigma_y(int index, logic [31:0] addr);
    if (jobs[index].num_aps > 0) begin
      return in_ap_sigma_y(index, addr) || in_beta(index, addr);
    end
    return addr >= jobs[index].sy_base &&
           addr < jobs[index].sy_base + 32'(jobs[index].sy_pitch * jobs[index].sig_len);
  endfunction

  // First Σ_y read of a job: the descriptor's, or AP 0's for a cell-free job
  function automatic logic [31:0] sy_read_base(int index);
    return jobs[index].num_aps > 0 ? jobs[index].ap_sy_base[0] : jobs[index].sy_base;
  endfunction

  function automatic bit in_ap_sigma_y(int index, logic [31:0] addr);
    for (int ap = 0; ap < jobs[index].num_aps && ap < int'(NBANKS_MAX); ap++) begin
      if (addr >= jobs[index].ap_sy_base[ap] && addr < jobs[index].ap_sy_base[ap] +
          32'(jobs[index].sy_pitch * jobs[index].sig_len)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit in_beta(int index, logic [31:0] addr);
    return jobs[index].num_aps > 0 && addr >= jobs[index].beta_base &&
           addr < jobs[index].beta_base + 32'(2 * jobs[index].users * jobs[index].num_aps);
  endfunction

  function automatic bit in_ap_table(int index, logic [31:0] addr);
    return jobs[index].num_aps > 0 && addr >= jobs[index].ap_table &&
           addr < jobs[index].ap_table + 32'(32 + 32 * jobs[index].num_aps);
  endfunction

  function automatic bit in_list(int index, logic [31:0] addr);
    return addr >= jobs[index].list_base &&
           addr < jobs[index].list_base + 32'(16 * jobs[index].list_capacity);
  endfunction

  function automatic bit in_records(int index, logic [31:0] addr);
    return addr >= jobs[index].conv_base &&
           addr < jobs[index].conv_base + 32'(16 * jobs[index].sweep_limit);
  endfunction

  // Owner of an address: descriptors by ring slot (the oldest loaded job
  // there whose completion has not come back), the rest by the job's regions.
  // Signatures may be shared and have no owner.
  function automatic int addr_owner(logic [31:0] addr, int id, bit write);
    if (!write && id == int'(RD_DESC)) begin
      foreach (jobs[i]) begin
        if (i < activity.size() && jobs[i].pending && activity[i].completion_response < 0 &&
            (addr >= jobs[i].desc_addr && addr < jobs[i].desc_addr + 32'd64 ||
             in_ap_table(i, addr))) begin
          return i;
        end
      end
      return -1;
    end
    if (!write && id == int'(RD_SIG)) begin
      return -1;
    end
    foreach (jobs[i]) begin
      if (i < activity.size() && (write ? in_list(i, addr) || in_records(i, addr) :
                                          in_sigma_y(i, addr))) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int pointer_owner(logic [16:0] pointer);
    foreach (jobs[i]) begin
      if (i < activity.size() && activity[i].fetch >= 0 && activity[i].completion_response < 0 &&
          jobs[i].completion[48:32] == pointer) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Address of the burst in flight on each ID; AXI keeps one ID's bursts in order
  logic [31:0] ar_addr_fifo[4][$];
  int          aw_owner_fifo[4][$];
  logic [1:0]  aw_id_order[$];
  bit          w_in_burst = 1'b0;
  logic [127:0] w_first_data[$];
  logic [16:0] completion_pointers[$];
  longint      completion_issues[$];
  longint      completion_valid_since = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (ar_addr_fifo[i]) begin
        ar_addr_fifo[i].delete();
        aw_owner_fifo[i].delete();
      end
      aw_id_order.delete();
      w_first_data.delete();
      completion_pointers.delete();
      completion_issues.delete();
      completion_valid_since = -1;
      w_in_burst = 1'b0;
    end else if (activity_on) begin
      int owner;
      if (axi_arvalid && axi_arready) begin
        owner = addr_owner(axi_araddr, int'(axi_arid), 1'b0);
        ar_addr_fifo[axi_arid].push_back(axi_araddr);
        if (owner >= 0 && owner < activity.size()) begin
          if (axi_arid == 2'(RD_DESC) && activity[owner].fetch < 0) begin
            activity[owner].fetch = cycle;
          end
          if (axi_arid == 2'(RD_SY)) begin
            if (activity[owner].sy_first < 0) begin
              activity[owner].sy_first = cycle;
            end
            activity[owner].sy_last = cycle;
          end
        end
      end
      if (axi_rvalid && axi_rready && ar_addr_fifo[axi_rid].size() > 0) begin
        owner = addr_owner(ar_addr_fifo[axi_rid][0], int'(axi_rid), 1'b0);
        if (owner >= 0 && owner < activity.size()) begin
          if (axi_rresp != AXI_RESP_OKAY && activity[owner].error < 0) begin
            activity[owner].error = cycle;
            activity[owner].descriptor_error = axi_rid == 2'(RD_DESC);
          end
          if (axi_rid == 2'(RD_DESC) && axi_rlast && activity[owner].descriptor_done < 0) begin
            activity[owner].descriptor_done = cycle;
          end
        end
        if (axi_rlast) begin
          void'(ar_addr_fifo[axi_rid].pop_front());
        end
      end
      if (axi_awvalid && axi_awid == 2'(WR_COMPLETION) && completion_valid_since < 0) begin
        completion_valid_since = cycle;
      end
      if (axi_awvalid && axi_awready) begin
        if (axi_awid == 2'(WR_COMPLETION)) begin
          completion_issues.push_back(completion_valid_since);
          completion_valid_since = -1;
        end
        owner = addr_owner(axi_awaddr, int'(axi_awid), 1'b1);
        aw_id_order.push_back(axi_awid);
        aw_owner_fifo[axi_awid].push_back(owner);
        if (owner >= 0 && owner < activity.size() && axi_awid == 2'(WR_RESULT)) begin
          if (in_records(owner, axi_awaddr)) begin
            if (activity[owner].record_first < 0) begin
              activity[owner].record_first = cycle;
            end
            activity[owner].record_last = cycle;
            activity[owner].records++;
          end else if (activity[owner].list_first < 0) begin
            activity[owner].list_first = cycle;
          end
        end
      end
      // Write data may lead its address, so the first beats and the IDs
      // are paired in order once both are in
      if (axi_wvalid && axi_wready) begin
        if (!w_in_burst) begin
          w_first_data.push_back(axi_wdata);
        end
        w_in_burst = !axi_wlast;
      end
      while (aw_id_order.size() > 0 && w_first_data.size() > 0) begin
        logic [1:0] id;
        logic [127:0] data;
        id = aw_id_order.pop_front();
        data = w_first_data.pop_front();
        if (id == 2'(WR_COMPLETION)) begin
          completion_pointers.push_back(data[48:32]);
          owner = pointer_owner(data[48:32]);
          if (owner >= 0 && completion_issues.size() > 0) begin
            activity[owner].completion_issue = completion_issues[0];
          end
          if (completion_issues.size() > 0) begin
            void'(completion_issues.pop_front());
          end
        end
      end
      if (axi_bvalid && axi_bready) begin
        if (axi_bid == 2'(WR_COMPLETION) && completion_pointers.size() > 0) begin
          owner = pointer_owner(completion_pointers.pop_front());
          if (owner >= 0) begin
            activity[owner].completion_response = cycle;
          end
        end
        if (aw_owner_fifo[axi_bid].size() > 0) begin
          owner = aw_owner_fifo[axi_bid].pop_front();
          if (axi_bid == 2'(WR_RESULT) && owner >= 0 && owner < activity.size()) begin
            activity[owner].result_response = cycle;
          end
          if (axi_bresp != AXI_RESP_OKAY && axi_bid == 2'(WR_RESULT) && owner >= 0 &&
              owner < activity.size() && activity[owner].error < 0) begin
            activity[owner].error = cycle;
          end
        end
      end
    end
  end

  // Job flow shared by the tests
  int order_seen[$];

  task automatic ctx_begin();
    activity_reset();
    order_seen.delete();
    if (CONTEXTS > 1 && !ctx_regs_present) begin
      fail("the two-context tests need the per-context registers, which BUILD does not announce");
    end
  endtask

  task automatic submit_jobs(int first, int count);
    for (int i = first; i < first + count; i++) begin
      load_job(i);
    end
    submit(count);
  endtask

  // Collects until every listed job has its entry, in any order
  task automatic collect_all(int count, int hold_cycles = 0);
    int owner;
    for (int i = 0; i < count; i++) begin
      collect_next(-1, owner, hold_cycles);
      if (owner < 0) begin
        return;
      end
      order_seen.push_back(owner);
    end
  endtask

  // Ring order at one context, else the order the test names (EXPECT_ORDER)
  function automatic void check_order();
    string expected;
    string text;
    bit in_order;
    text = "";
    in_order = 1'b1;
    foreach (order_seen[i]) begin
      text = {text, i == 0 ? "" : ",", $sformatf("%0d", order_seen[i])};
      if (i > 0 && order_seen[i] < order_seen[i - 1]) begin
        in_order = 1'b0;
      end
    end
    $display("MEASURE completion_order %s", text);
    expected = arg_str("EXPECT_ORDER", "");
    if (CONTEXTS == 1) begin
      if (!in_order) begin
        fail({"completions out of ring order with one context: ", text});
      end
    end else if (expected.len() > 0 && expected != text) begin
      fail({"completion order ", text, ", expected ", expected});
    end
  endfunction

  // The later job fills and sweeps while the earlier one sweeps. With one
  // context the later job is fetched only after the earlier completion.
  function automatic void check_overlap(int older, int newer);
    bit sweeps_interleaved;
    bit fetched_early;
    sweeps_interleaved = activity[newer].record_first >= 0 &&
                         activity[newer].record_first < activity[older].record_last;
    fetched_early = activity[newer].fetch >= 0 &&
                    activity[newer].fetch < activity[older].completion_response;
    $display("MEASURE overlap jobs=%0d,%0d fetched_early=%0d sweeps_interleaved=%0d",
             older, newer, fetched_early, sweeps_interleaved);
    if (CONTEXTS == 1 && fetched_early) begin
      fail($sformatf("job %0d fetched before job %0d completed, with one context", newer, older));
    end
    if (CONTEXTS > 1 && !sweeps_interleaved) begin
      fail($sformatf("jobs %0d and %0d never swept at the same time", older, newer));
    end
  endfunction

  task automatic wait_activity(int index, string what, longint limit = 2000000);
    longint start;
    start = cycle;
    forever begin
      case (what)
        "fetch":    if (activity[index].fetch >= 0) return;
        "sigma_y":  if (activity[index].sy_first >= 0) return;
        "record":   if (activity[index].record_first >= 0) return;
        "list":     if (activity[index].list_first >= 0) return;
        "complete": if (activity[index].completion_response >= 0) return;
        default: begin
          fail({"unknown activity ", what});
          return;
        end
      endcase
      if (cycle > start + limit) begin
        fail($sformatf("job %0d never reached %s", index, what));
        return;
      end
      @(posedge clk);
    end
  endtask

  // Context that holds a job, polled until it shows the phase
  task automatic wait_context_phase(int index, logic [3:0] phase, output int holder,
                                    input longint limit = 2000000);
    logic [31:0] status;
    longint start;
    start = cycle;
    holder = -1;
    if (!ctx_regs_present) begin
      fail("waiting on a context phase needs the per-context registers");
      return;
    end
    forever begin
      find_context(jobs[index].completion[48:32], holder);
      if (holder >= 0) begin
        reg_read(ctx_reg(holder, BANK_STATUS), status);
        if (status[7:4] == phase) begin
          return;
        end
      end
      if (cycle > start + limit) begin
        fail($sformatf("job %0d never showed phase %0d in a context", index, phase));
        holder = -1;
        return;
      end
    end
  endtask

  // Both jobs in contexts, the older in context 0, each bank with its own
  // shadow parameters, JOB_* of the newer and STATUS.PHASE of the older
  task automatic check_contexts_running(int older, int newer);
    int first;
    int second;
    logic [31:0] status;
    logic [31:0] context_status;
    if (!ctx_regs_present) begin
      return;
    end
    find_context(jobs[older].completion[48:32], first);
    find_context(jobs[newer].completion[48:32], second);
    $display("tb_top: job %0d in context %0d, job %0d in context %0d", older, first, newer,
             second);
    if (first != 0 || second != 1) begin
      fail($sformatf("jobs %0d and %0d in contexts %0d and %0d, expected 0 and 1", older,
                     newer, first, second));
      return;
    end
    check_context_shadow(0, older);
    check_context_shadow(1, newer);
    reg_expect(REG_JOB_TAG, jobs[newer].tag, '1, "JOB_TAG of the job checked last");
    reg_expect(REG_STATUS, 32'h1, 32'h1, "STATUS.BUSY with two jobs");
    for (int attempt = 0; attempt < 3; attempt++) begin
      reg_read(REG_STATUS, status);
      reg_read(ctx_reg(0, BANK_STATUS), context_status);
      if (status[7:4] == context_status[7:4]) begin
        return;
      end
    end
    fail($sformatf("STATUS.PHASE %0d, the older job's context shows %0d", status[7:4],
                   context_status[7:4]));
  endtask

  task automatic check_contexts_empty();
    if (!ctx_regs_present) begin
      return;
    end
    for (int c = 0; c < 2; c++) begin
      reg_expect(ctx_reg(c, BANK_STATUS), 0, 32'h1, $sformatf("CTX_STATUS.BUSY of context %0d, idle", c));
    end
  endtask

  function automatic int signature_beats_expected();
    return arg_int("SIG_LOADS", -1) < 0 ? -1 : arg_int("SIG_LOADS", -1) * 2 * jobs[0].num_users;
  endfunction

  function automatic void check_signature_loads();
    int expected;
    expected = signature_beats_expected();
    $display("MEASURE signature_beats %0d expected %0d", mem.rd_beats[RD_SIG], expected);
    if (expected >= 0 && mem.rd_beats[RD_SIG] != longint'(expected)) begin
      fail($sformatf("%0d signature beats read, expected %0d", mem.rd_beats[RD_SIG], expected));
    end
  endfunction

  // Jobs submitted together (QUEUE at a time), each checked alone. Pairs of
  // jobs listed in OVERLAP must sweep at the same time with two contexts, and
  // FETCH_AFTER=a,b asks that job a be fetched only after job b completed.
  task automatic test_ctx_jobs();
    int window;
    int next;
    string pairs;
    window = arg_int("QUEUE", jobs.size());
    pairs = arg_str("OVERLAP", "0,1");
    set_budget(1);
    ctx_begin();
    next = 0;
    while (next < jobs.size() && next < window) begin
      submit_jobs(next, 1);
      next++;
    end
    if (CONTEXTS > 1 && jobs.size() > 1 && arg_int("CHECK_RUNNING", 1) != 0) begin
      wait_activity(1, "sigma_y");
      if (activity[0].completion_response < 0) begin
        check_contexts_running(0, 1);
      end else begin
        fail("job 0 completed before job 1 began its fill");
      end
    end
    while (completed < jobs.size()) begin
      int owner;
      collect_next(-1, owner);
      if (owner < 0) begin
        return;
      end
      order_seen.push_back(owner);
      if (next < jobs.size()) begin
        submit_jobs(next, 1);
        next++;
      end
    end
    check_order();
    for (int i = 0; list_item(pairs, i) >= 0; i += 2) begin
      check_overlap(list_item(pairs, i), list_item(pairs, i + 1));
    end
    if (arg_str("FILL_BEFORE", "").len() > 0) begin
      int early;
      int late;
      early = list_item(arg_str("FILL_BEFORE", ""), 0);
      late = list_item(arg_str("FILL_BEFORE", ""), 1);
      $display("MEASURE fill_before job=%0d fill=%0d job=%0d first_record=%0d", early,
               activity[early].sy_first, late, activity[late].record_first);
      if (CONTEXTS > 1 && !(activity[early].sy_first >= 0 &&
                            activity[early].sy_first < activity[late].record_first)) begin
        fail($sformatf("job %0d began its fill only after job %0d finished a sweep", early,
                       late));
      end
    end
    if (arg_str("FETCH_AFTER", "").len() > 0) begin
      int later;
      int earlier;
      later = list_item(arg_str("FETCH_AFTER", ""), 0);
      earlier = list_item(arg_str("FETCH_AFTER", ""), 1);
      if (activity[later].fetch < activity[earlier].completion_response) begin
        fail($sformatf("job %0d fetched at cycle %0d, before job %0d completed at %0d", later,
                       activity[later].fetch, earlier, activity[earlier].completion_response));
      end
    end
    check_signature_loads();
    check_contexts_empty();
  endtask

  // Abort of job ABORT_JOB in phase ABORT_AT while the other job runs
  task automatic test_ctx_abort();
    string phase;
    int target;
    int delay;
    int holder;
    longint sig_start;
    phase = arg_str("ABORT_AT", "sweep");
    target = arg_int("ABORT_JOB", 0);
    delay = arg_int("ABORT_DELAY", 0);
    set_budget(2);
    ctx_begin();

    // Job 0 first where the target's descriptor must be held
    if (phase == "fetch" || phase == "check") begin
      if (target > 0) begin
        submit_jobs(0, target);
        wait_activity(target - 1, "sigma_y");
      end
      mem.rd_hold[RD_DESC] = 1'b1;
      submit_jobs(target, jobs.size() - target);
    end else begin
      sig_start = mem.rd_beats[RD_SIG];
      submit_jobs(0, jobs.size());
    end

    case (phase)
      "fetch": wait_activity(target, "fetch");
      "check": begin
        wait_activity(target, "fetch");
        mem.rd_hold[RD_DESC] = 1'b0;
        repeat (delay) @(posedge clk);
      end
      "set_wait": wait_context_phase(target, PHASE_WAITING_FOR_SET, holder);
      "signatures": wait (mem.rd_beats[RD_SIG] - sig_start >= longint'(delay));
      "sigma_y": begin
        wait_activity(target, "sigma_y");
        repeat (delay) @(posedge clk);
      end
      "sweep": begin
        wait_context_phase(target, PHASE_SWEEP, holder);
        repeat (delay) @(posedge clk);
      end
      "results": wait_context_phase(target, PHASE_RESULTS, holder);
      "pending": cf_wait_pending(target, 0);
      "drain": begin
        wait_activity(target, "list");
        mem.b_hold[WR_RESULT] = 1'b1;
        wait_context_phase(target, PHASE_DRAIN, holder);
      end
      "cq_wait": begin
        // Entry of job 0 left in a queue of one, so that the target waits
        wait_completion_written(0);
        wait_context_phase(target, PHASE_CQ_WAIT, holder);
      end
      default: fail({"unknown phase ", phase});
    endcase
    phase_completion_bursts = mem.wr_bursts[WR_COMPLETION];
    reg_write(REG_ABORT, abort_request(target));
    if (phase == "pending") begin
      cf_pending_landed();
    end
    $display("tb_top: abort of job %0d in phase %s accepted at cycle %0d", target, phase,
             apb.last_done_cycle);
    jobs[target].forced_status = 8'(STATUS_ABORTED);
    jobs[target].forced_zero_tag = phase == "fetch";
    jobs[target].tag_either = phase == "check";
    if (phase == "fetch" || phase == "drain") begin
      check_no_completion_while_held();
    end
    release_holds();
    if (phase == "cq_wait") begin
      order_seen.push_back(0);
      completed_entry_free(0);
      collect_all(jobs.size() - 1);
    end else begin
      collect_all(jobs.size());
    end
    check_order();
    check_contexts_empty();
  endtask

  // Frees a queue entry that was checked and left in place
  task automatic completed_entry_free(int index);
    jobs[index].pending = 1'b0;
    completed++;
    cq_head = completed % (2 * cq_size);
    reg_write(REG_INT_STATUS, 32'h1);
    reg_write(REG_CQ_HEAD, 32'(ring_pointer(cq_head, cq_size)));
  endtask

  // Abort of ABORT_JOB at ABORT_REPEAT offsets, ABORT_STEP cycles apart,
  // from ABORT_DELAY cycles after both contexts show their sweeps; a reset
  // between runs, and the other job bit-exact in every run
  task automatic test_ctx_abort_sweep();
    int target;
    int delay;
    int repeats;
    int step;
    int holder;
    target = arg_int("ABORT_JOB", 0);
    delay = arg_int("ABORT_DELAY", 0);
    repeats = arg_int("ABORT_REPEAT", 1);
    step = arg_int("ABORT_STEP", 1);
    set_budget(repeats + 1);
    for (int k = 0; k < repeats; k++) begin
      if (k > 0) begin
        apply_reset();
        rings_after_reset();
        mem.clear_counters();
        completed = 0;
        submitted = 0;
        visible_at_clear = 0;
      end
      foreach (jobs[i]) begin
        jobs[i].forced_status = 8'hff;
      end
      ctx_begin();
      submit_jobs(0, 2);
      wait_context_phase(0, PHASE_SWEEP, holder);
      wait_context_phase(1, PHASE_SWEEP, holder);
      repeat (delay + k * step) @(posedge clk);
      if (activity[target].completion_response >= 0) begin
        fail($sformatf("job %0d completed before its abort at offset %0d", target,
                       delay + k * step));
        return;
      end
      reg_write(REG_ABORT, abort_request(target));
      jobs[target].forced_status = 8'(STATUS_ABORTED);
      collect_all(2);
      if (errors > 0) begin
        $display("tb_top: run %0d, abort at offset %0d, failed", k, delay + k * step);
        return;
      end
    end
    $display("MEASURE abort_offsets job=%0d first=%0d last=%0d step=%0d", target, delay,
             delay + (repeats - 1) * step, step);
  endtask

  // Bus error on one kind of transfer of ERR_JOB while the other job runs
  task automatic test_ctx_bus_error();
    string kind;
    int target;
    int ap;
    kind = arg_str("ERR_KIND", "sigma_y");
    target = arg_int("ERR_JOB", 0);
    ap = arg_int("ERR_AP", 0);
    set_budget(2);
    ctx_begin();
    foreach (jobs[i]) begin
      load_job(i);
    end
    case (kind)
      "descriptor": mem.add_read_error_range(jobs[target].desc_addr,
                                             jobs[target].desc_addr + 32'd63, AXI_RESP_SLVERR);
      "signatures": mem.fail_read_burst(RD_SIG, arg_int("ERR_SKIP", 0), AXI_RESP_SLVERR);
      "sigma_y": mem.add_read_error_range(jobs[target].sy_base,
                                          jobs[target].sy_base +
                                          32'(jobs[target].sy_pitch * jobs[target].sig_len - 1),
                                          AXI_RESP_SLVERR);
      "list": mem.add_write_error_range(jobs[target].list_base,
                                        jobs[target].list_base +
                                        32'(16 * jobs[target].list_capacity - 1),
                                        AXI_RESP_SLVERR);
      "record": mem.add_write_error_range(jobs[target].conv_base,
                                          jobs[target].conv_base + 32'd15, AXI_RESP_SLVERR);
      "ap_table": begin
        mem.add_read_error_range(jobs[target].ap_table,
                                 jobs[target].ap_table + 32'(32 + 32 * jobs[target].num_aps - 1),
                                 AXI_RESP_SLVERR);
        jobs[target].params_kept = 1'b1;
      end
      "beta": mem.add_read_error_range(jobs[target].beta_base + 32'(2 * jobs[target].users * ap),
                                       jobs[target].beta_base +
                                       32'(2 * jobs[target].users * (ap + 1) - 1),
                                       AXI_RESP_SLVERR);
      "ap_sy": mem.add_read_error_range(jobs[target].ap_sy_base[ap], jobs[target].ap_sy_base[ap] +
                                        32'(jobs[target].sy_pitch * jobs[target].sig_len - 1),
                                        AXI_RESP_SLVERR);
      default: fail({"unknown ERR_KIND ", kind});
    endcase
    jobs[target].forced_status = 8'(STATUS_BUS_ERROR);
    jobs[target].forced_zero_tag = kind == "descriptor";
    submit(jobs.size());
    collect_all(jobs.size());
    check_order();
    if (mem.rd_errors + mem.wr_errors == 0) begin
      fail("the planned error response was never given");
    end
    foreach (activity[i]) begin
      if (i != target && activity[i].error >= 0) begin
        fail($sformatf("job %0d took an error response meant for job %0d", i, target));
      end
    end

    // BESIDE names a job that must hold the other context when the error lands
    if (arg_int("BESIDE", -1) >= 0) begin
      int beside;
      beside = arg_int("BESIDE", -1);
      $display("MEASURE ctx_bus_error_beside job=%0d fetch=%0d error=%0d completion=%0d",
               beside, activity[beside].fetch, activity[target].error,
               activity[beside].completion_response);
      if (activity[target].error < 0 || activity[beside].fetch < 0 ||
          activity[beside].fetch > activity[target].error ||
          activity[beside].completion_response < activity[target].error) begin
        fail($sformatf("job %0d did not hold the other context when job %0d took its error",
                       beside, target));
      end
    end
    check_contexts_empty();
  endtask

  // Completion queue of CQ_SIZE held by the host. Job 0's entry stays in the
  // queue while the next jobs end. With BOTH=1 the host waits until two jobs
  // wait on the queue; otherwise it checks that the job still sweeping
  // writes a record while the other waits, then frees the queue.
  task automatic test_ctx_cq();
    logic [31:0] waiting;
    int holder;
    int records_before;
    set_budget(2);
    ctx_begin();
    submit_jobs(0, jobs.size());
    wait_completion_written(0);
    order_seen.push_back(0);
    wait_context_phase(2, PHASE_CQ_WAIT, holder);
    reg_expect(REG_STATUS, 32'h0002_0000, 32'h0002_0000, "STATUS.CQ_FULL");
    if (arg_int("BOTH", 0) != 0) begin
      wait_context_phase(1, PHASE_CQ_WAIT, holder);
      repeat (200) @(posedge clk);
    end else begin
      records_before = activity[1].records;
      while (activity[1].records == records_before && activity[1].completion_response < 0) begin
        @(posedge clk);
      end
      find_context(jobs[2].completion[48:32], holder);
      if (holder < 0) begin
        fail("job 2 left its context while the queue was full");
      end
      reg_read(ctx_reg(holder < 0 ? 0 : holder, BANK_STATUS), waiting);
      if (waiting[7:4] != 4'(PHASE_CQ_WAIT)) begin
        fail($sformatf("job 2 shows phase %0d while the queue is full", waiting[7:4]));
      end
      $display("tb_top: job 1 wrote record %0d while job 2 waited on the full queue",
               activity[1].records);
    end
    completed_entry_free(0);
    collect_all(jobs.size() - 1);
    check_order();
    check_contexts_empty();
  endtask

  // Completion write error of the first job to end while the second runs.
  // Both contexts halt, the second job is stopped and writes no entry, and
  // both descriptors count as consumed. After the host clears the error the
  // third job runs bit-exact in the slot that failed.
  task automatic test_ctx_completion_error();
    logic [31:0] value;
    logic [31:0] tail;
    set_budget(2);
    ctx_begin();
    if (jobs.size() < 3) begin
      fail("the completion error test needs a third job");
      return;
    end
    mem.fail_write_burst(WR_COMPLETION, 0, AXI_RESP_SLVERR);
    submit_jobs(0, 2);
    do begin
      repeat (32) @(posedge clk);
      reg_read(REG_ERROR, value);
    end while (!value[0]);
    repeat (500) @(posedge clk);
    reg_expect(REG_CTRL, 0, 32'h1, "CTRL.ENABLE after halt");
    reg_expect(REG_STATUS, 32'h0000_0092, 32'h0000_00f2, "STATUS after halt");
    reg_expect(REG_INT_STATUS, 32'h2, 32'h2, "INT_STATUS.ERROR after halt");
    reg_expect(REG_RING_HEAD, 2, 32'h1_ffff, "RING_HEAD with both jobs consumed");
    if (ctx_regs_present) begin
      for (int c = 0; c < int'(CONTEXTS); c++) begin
        reg_expect(ctx_reg(c, BANK_STATUS), 32'h90, 32'hf0,
                   $sformatf("CTX_STATUS.PHASE of context %0d after halt", c));
      end
    end
    reg_read(REG_CQ_TAIL, tail);
    if (tail != 0) begin
      fail($sformatf("CQ_TAIL %h advanced after a failed completion write", tail));
    end
    if (mem.wr_bursts[WR_COMPLETION] != 1) begin
      fail($sformatf("%0d completion writes before the halt, expected the one that failed",
                     mem.wr_bursts[WR_COMPLETION]));
    end
    repeat (2000) @(posedge clk);
    if (mem.pending_reads() != 0 || mem.pending_writes() != 0) begin
      fail("transfers outstanding while halted");
    end
    jobs[0].pending = 1'b0;
    jobs[1].pending = 1'b0;
    lost = 2;
    reg_write(REG_ERROR, 32'h1);
    reg_write(REG_INT_STATUS, 32'h3);
    reg_write(REG_CTRL, ctrl_run);
    for (int i = 2; i < jobs.size(); i++) begin
      submit_jobs(i, 1);
      collect_all(1);
    end
    check_contexts_empty();
  endtask

  // Reset while both contexts sweep, an APB read in the first cycle after
  // it, then two jobs from an empty ring that must reload their set
  task automatic test_ctx_reset();
    logic [31:0] value;
    logic slverr;
    int holder;
    int first_after;
    set_budget(2);
    ctx_begin();
    first_after = arg_int("AFTER_RESET", 2);
    mem.offer_in_reset = 1'b1;
    submit_jobs(0, first_after);
    if (CONTEXTS > 1) begin
      wait_context_phase(1, PHASE_SWEEP, holder);
    end else begin
      wait_context_phase(0, PHASE_SWEEP, holder);
    end
    repeat (arg_int("RESET_DELAY", 100)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (arg_int("RESET_CYCLES", 3)) @(negedge clk);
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
    if (ctx_regs_present) begin
      for (int c = 0; c < 2; c++) begin
        for (int word = 0; word < BANK_WORDS; word++) begin
          reg_expect(ctx_reg(c, 12'(4 * word)), 0, '1,
                     $sformatf("context %0d bank word %0d after reset", c, word));
        end
      end
    end
    while (!src.idle()) begin
      @(posedge clk);
    end
    configure_rings();
    mem.clear_counters();
    submitted = 0;
    completed = 0;
    visible_at_clear = 0;
    for (int i = 0; i < first_after; i++) begin
      jobs.delete(0);
    end
    ctx_begin();
    submit_jobs(0, jobs.size());
    collect_all(jobs.size());
    check_order();
    if (jobs.size() > 1) begin
      check_overlap(0, 1);
    end
    check_signature_loads();
    check_contexts_empty();
  endtask

  // Two jobs queued together ahead of the idle window of the power tests
  task automatic ctx_before_idle();
    ctx_begin();
    submit_jobs(0, 2);
    collect_all(2);
    check_overlap(0, 1);
    check_contexts_empty();
  endtask

`ifndef DMN_TB_NO_PROBES
  // Steady-state pair of updates. Each context's interval while the other
  // sweeps must hold exactly one update of the other context. The pair is
  // timed from the first Σ⁻¹ read of each fused pass, because the γ̂ write
  // follows the scalar tail, whose length depends on the second division.
  longint pair_writes[2][$];
  longint pair_starts[2][$];
  int     pair_reads[2][8];
  bit     pair_measure = 1'b0;

  always @(posedge clk) begin
    if (rst_n && pair_measure && CONTEXTS > 1) begin
      for (int c = 0; c < 2; c++) begin
        if (probe_gamma_writes[c]) begin
          pair_writes[c].push_back(cycle);
        end
      end
      if (probe_si_read && probe_si_read_wordline == 0) begin
        pair_reads[probe_si_read_ctx][probe_si_read_mode]++;
        if (probe_si_read_mode == 3'(PASS_FUSED)) begin
          pair_starts[probe_si_read_ctx].push_back(cycle);
        end
      end
    end
  end

  // Intervals of each context's marks that lie where both contexts sweep,
  // past the first marks of each job and up to the last mark of the job
  // that ends first
  function automatic int pair_spans(input longint first[$], input longint second[$],
                                    input int skip, input string what, output longint spans[$]);
    longint from_cycle;
    longint to_cycle;
    int faults;
    spans.delete();
    if (first.size() <= skip || second.size() <= skip) begin
      return -1;
    end
    from_cycle = first[skip] > second[skip] ? first[skip] : second[skip];
    to_cycle = first[first.size() - 1] < second[second.size() - 1] ?
               first[first.size() - 1] : second[second.size() - 1];
    faults = 0;
    for (int c = 0; c < 2; c++) begin
      longint own[$];
      longint other[$];
      if (c == 0) begin
        own = first;
        other = second;
      end else begin
        own = second;
        other = first;
      end
      for (int i = 1; i < own.size(); i++) begin
        int between;
        if (own[i - 1] < from_cycle || own[i] > to_cycle) begin
          continue;
        end
        between = 0;
        foreach (other[j]) begin
          if (other[j] > own[i - 1] && other[j] <= own[i]) begin
            between++;
          end
        end
        if (between != 1) begin
          if (faults < 10) begin
            $display("tb_top: context %0d %s at cycles %0d and %0d, %0d of the other between",
                     c, what, own[i - 1], own[i], between);
          end
          faults++;
        end
        spans.push_back(own[i] - own[i - 1]);
      end
    end
    spans.sort();
    return faults;
  endfunction

  task automatic test_ctx_perf();
    longint spans[$];
    longint writes[$];
    int limit;
    int faults;
    int write_faults;
    int run_start;
    string histogram;
    set_budget(1);
    ctx_begin();
    pair_measure = 1'b1;
    submit_jobs(0, 2);
    collect_all(2);
    pair_measure = 1'b0;
    check_overlap(0, 1);
    if (CONTEXTS == 1) begin
      fail("the pair of updates needs two contexts");
      return;
    end
    for (int c = 0; c < 2; c++) begin
      $display("MEASURE pair_reads context=%0d fused=%0d final=%0d other=%0d gamma_writes=%0d",
               c, pair_reads[c][PASS_FUSED], pair_reads[c][PASS_FINAL],
               pair_reads[c][PASS_SY] + pair_reads[c][PASS_BUILD] + pair_reads[c][PASS_SCALE] +
               pair_reads[c][PASS_NONE], pair_writes[c].size());
    end

    // γ̂ writes, shown but not held to the target
    write_faults = pair_spans(pair_writes[0], pair_writes[1], 4, "γ̂ writes", writes);
    if (writes.size() > 0) begin
      $display("MEASURE gamma_write_cycles pairs=%0d min=%0d median=%0d max=%0d faults=%0d",
               writes.size(), writes[0], writes[writes.size() / 2], writes[writes.size() - 1],
               write_faults);
    end

    // Fused-pass starts
    faults = pair_spans(pair_starts[0], pair_starts[1], 4, "fused passes", spans);
    limit = arg_int("CYCLE_TARGET", 270);
    if (faults < 0 || spans.size() == 0) begin
      fail("no pair of updates measured");
      return;
    end
    $display("MEASURE pair_cycles L=%0d K=%0d pairs=%0d min=%0d median=%0d max=%0d target=%0d faults=%0d",
             jobs[0].sig_len, jobs[0].num_users, spans.size(), spans[0],
             spans[spans.size() / 2], spans[spans.size() - 1], limit, faults);
    histogram = "";
    run_start = 0;
    for (int i = 0; i < spans.size(); i++) begin
      if (i == spans.size() - 1 || spans[i + 1] != spans[i]) begin
        histogram = {histogram, histogram.len() == 0 ? "" : " ",
                     $sformatf("%0d:%0d", spans[i], i + 1 - run_start)};
        run_start = i + 1;
      end
    end
    $display("MEASURE pair_cycles_histogram %s", histogram);
    if (spans[spans.size() - 1] > limit) begin
      fail($sformatf("a pair of updates takes up to %0d cycles, target %0d",
                     spans[spans.size() - 1], limit));
    end
    if (faults != 0) begin
      fail($sformatf("%0d pair intervals without exactly one fused pass of the other context",
                     faults));
    end
  endtask
`else
  task automatic test_ctx_perf();
    fail("the pair-of-updates test needs the engine probes");
  endtask
`endif

  // Random job stream with two contexts, from the plan of the stream
  // generator. A planned error goes to the job's own addresses, so that it
  // can fail only that job: a descriptor error to its descriptor, a
  // signature or Σ_y read error to its Σ_y rows, a result-write error to its
  // first record or to its list. Completion-write errors are left out, since
  // the halt they cause stops both contexts at once.
  int ctx_stream_unplanned = 0;

  function automatic void ctx_stream_arm(int index);
    stream_job_t job;
    job = stream_plan[index];
    mem.set_stalls(job.stall, job.stall, job.stall, job.stall, job.stall);
    mem.set_latency(1, job.latency, 1, job.latency);
    case (job.error)
      "read": begin
        if (job.error_id == int'(RD_DESC)) begin
          mem.add_read_error_range(jobs[index].desc_addr, jobs[index].desc_addr + 32'd63,
                                   AXI_RESP_SLVERR);
        end else begin
          mem.add_read_error_range(sy_read_base(index), sy_read_base(index) +
                                   32'(jobs[index].sy_pitch * jobs[index].sig_len - 1),
                                   AXI_RESP_SLVERR);
        end
      end
      "write": begin
        if (job.error_skip % 2 == 0) begin
          mem.add_write_error_range(jobs[index].conv_base, jobs[index].conv_base + 32'd15,
                                    AXI_RESP_SLVERR);
        end else begin
          mem.add_write_error_range(jobs[index].list_base, jobs[index].list_base +
                                    32'(16 * jobs[index].list_capacity - 1), AXI_RESP_SLVERR);
        end
      end
      "completion": ctx_stream_unplanned++;
      default: ;
    endcase
  endfunction

  // A descriptor slot is used again one ring later, so a job's ranges go
  // once its entry is in
  function automatic void ctx_stream_disarm(int index);
    for (int i = mem.rd_ranges.size() - 1; i >= 0; i--) begin
      if (mem.rd_ranges[i].lo == jobs[index].desc_addr ||
          mem.rd_ranges[i].lo == sy_read_base(index)) begin
        mem.rd_ranges.delete(i);
      end
    end
    for (int i = mem.wr_ranges.size() - 1; i >= 0; i--) begin
      if (mem.wr_ranges[i].lo == jobs[index].conv_base ||
          mem.wr_ranges[i].lo == jobs[index].list_base) begin
        mem.wr_ranges.delete(i);
      end
    end
  endfunction

  task automatic ctx_stream_aborts(int last);
    for (int j = 0; j < last; j++) begin
      logic [31:0] request;
      bit clash;
      if (!jobs[j].pending || stream_plan[j].abort_delay < 0 || stream_plan[j].abort_sent ||
          activity[j].fetch < 0 || cycle < activity[j].fetch + stream_plan[j].abort_delay) begin
        continue;
      end
      stream_plan[j].abort_sent = 1'b1;
      request = abort_request(j, stream_plan[j].stale);
      // A stale pointer must not name another job in flight
      clash = 1'b0;
      foreach (jobs[i]) begin
        if (i != j && jobs[i].pending && jobs[i].completion[48:32] == request[16:0]) begin
          clash = 1'b1;
        end
      end
      if (clash) begin
        continue;
      end
      reg_write(REG_ABORT, request);
      stream_plan[j].abort_accepted = apb.last_done_cycle;
    end
  endtask

  int ctx_stream_status[8];
  int ctx_stream_aborts_lost = 0;
  int ctx_stream_errors_unfired = 0;

  // The entry of one job. With no abort and no error of its own it must be
  // the model's; otherwise its status must be one of its causes.
  task automatic ctx_stream_check(int index, logic [127:0] seen);
    logic [127:0] expected;
    int status;
    bit error_fired;
    bit abort_live;
    bit abort_sure;
    longint abort_at;
    bit allowed[8];
    bit zero_tag;
    bit own_tag;
    expected = jobs[index].completion;
    status = int'(seen[63:56]);
    error_fired = activity[index].error >= 0;
    abort_at = stream_plan[index].abort_accepted + 1;
    abort_live = stream_plan[index].abort_sent && !stream_plan[index].stale &&
                 stream_plan[index].abort_accepted >= 0 &&
                 (activity[index].completion_issue < 0 ||
                  abort_at <= activity[index].completion_issue);
    abort_sure = abort_live && (activity[index].completion_issue < 0 ||
                                abort_at < activity[index].completion_issue - MARGIN);
    foreach (allowed[i]) begin
      allowed[i] = 1'b0;
    end
    allowed[jobs[index].model_status] = !error_fired && !abort_sure;
    if (jobs[index].model_status == int'(STATUS_PARAM_ERROR) && !error_fired) begin
      allowed[STATUS_PARAM_ERROR] = !abort_live || abort_at + MARGIN >= activity[index].descriptor_done;
    end
    allowed[STATUS_BUS_ERROR] = error_fired;
    allowed[STATUS_ABORTED] = abort_live;
    zero_tag = activity[index].descriptor_error ||
               abort_live && (activity[index].descriptor_done < 0 ||
                              abort_at <= activity[index].descriptor_done + MARGIN);
    own_tag = !activity[index].descriptor_error;

    if (seen[48:32] !== expected[48:32]) begin
      fail($sformatf("stream job %0d entry names ring pointer %h, expected %h", index,
                     seen[48:32], expected[48:32]));
    end
    if (status > 7 || !allowed[status]) begin
      fail($sformatf("stream job %0d ended with status %0d (model %0d, error at %0d, abort at %0d, completion issued at %0d)",
                     index, status, jobs[index].model_status, activity[index].error,
                     stream_plan[index].abort_sent ? abort_at : -1,
                     activity[index].completion_issue));
      return;
    end
    ctx_stream_status[status]++;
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
      if (!(seen[31:0] === '0 && zero_tag || seen[31:0] === expected[31:0] && own_tag)) begin
        fail($sformatf("stream job %0d status %0d with tag %h", index, status, seen[31:0]));
      end
    end
    if (stream_plan[index].abort_sent && !stream_plan[index].stale &&
        status != int'(STATUS_ABORTED)) begin
      ctx_stream_aborts_lost++;
    end
    if ((stream_plan[index].error == "read" || stream_plan[index].error == "write") &&
        !error_fired) begin
      ctx_stream_errors_unfired++;
    end
  endtask

  task automatic test_ctx_stream();
    int next_submit;
    int entries;
    int popped;
    int checked;
    int overlaps;
    longint seen_at[$];
    int entry_job[$];
    longint total;
    logic [31:0] tail;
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
    ctx_begin();
    $display("tb_top: two-context stream of %0d jobs, ring %0d, queue %0d, window %0d",
             jobs.size(), ring_size, cq_size, stream_window);
    reg_write(REG_CTRL, ctrl_run);
    next_submit = 0;
    entries = 0;
    popped = 0;
    checked = 0;
    while (checked < jobs.size()) begin
      int visible;
      while (next_submit < jobs.size() && next_submit - checked < stream_window &&
             !(stream_plan[next_submit].barrier && next_submit > checked)) begin
        load_job(next_submit);
        ctx_stream_arm(next_submit);
        ring_tail++;
        reg_write(REG_RING_TAIL, 32'(ring_pointer(ring_tail % (2 * ring_size), ring_size)));
        next_submit++;
      end
      ctx_stream_aborts(next_submit);

      reg_read(REG_CQ_TAIL, tail);
      visible = (int'(tail[16]) * int'(cq_size) + int'(tail[15:0]) + 2 * int'(cq_size) -
                 entries % (2 * int'(cq_size))) % (2 * int'(cq_size));
      if (visible > int'(cq_size) - (entries - popped) || tail[15:0] >= cq_size) begin
        fail($sformatf("CQ_TAIL %h with %0d entries written and %0d popped", tail, entries,
                       popped));
        break;
      end
      for (int k = entries; k < entries + visible; k++) begin
        logic [127:0] seen;
        int owner;
        seen = mem.read_beat(CQ_BASE_ADDR + 32'(16 * (k % cq_size)));
        owner = entry_owner(-1, seen);
        if (owner < 0) begin
          fail($sformatf("stream entry %h names no job in flight", seen));
          break;
        end
        ctx_stream_check(owner, seen);
        jobs[owner].pending = 1'b0;
        ctx_stream_disarm(owner);
        order_seen.push_back(owner);
        seen_at.push_back(cycle);
        entry_job.push_back(owner);
        checked++;
      end
      if (errors > 0) begin
        break;
      end
      entries += visible;
      if (visible > 0) begin
        reg_write(REG_INT_STATUS, 32'h1);
        reg_write(REG_ERROR, 32'h1e);
        reg_write(REG_FLAGS, 32'hf);
      end
      while (popped < entries &&
             cycle >= seen_at[popped] + longint'(stream_plan[entry_job[popped]].hold)) begin
        popped++;
      end
      reg_write(REG_CQ_HEAD, 32'(ring_pointer(popped % (2 * cq_size), cq_size)));
      repeat (8) @(posedge clk);
    end

    popped = entries;
    reg_write(REG_CQ_HEAD, 32'(ring_pointer(popped % (2 * cq_size), cq_size)));
    completed = entries;
    repeat (50) @(posedge clk);
    reg_expect(REG_STATUS, 32'h0001_0000, 32'h0001_0001, "STATUS at the end of the stream");
    check_contexts_empty();
    overlaps = 0;
    for (int i = 1; i < jobs.size(); i++) begin
      if (activity[i].fetch >= 0 && activity[i].fetch < activity[i - 1].completion_response) begin
        overlaps++;
        $display("tb_top: stream job %0d fetched at cycle %0d, job %0d completed at %0d", i,
                 activity[i].fetch, i - 1, activity[i - 1].completion_response);
      end
    end
    $display("MEASURE ctx_stream %s %s",
             $sformatf("jobs=%0d ok=%0d param=%0d bus=%0d aborted=%0d fetched_before_previous_done=%0d",
                       jobs.size(), ctx_stream_status[STATUS_OK],
                       ctx_stream_status[STATUS_PARAM_ERROR], ctx_stream_status[STATUS_BUS_ERROR],
                       ctx_stream_status[STATUS_ABORTED], overlaps),
             $sformatf("aborts_without_effect=%0d errors_not_reached=%0d completion_errors_left_out=%0d cycles=%0d",
                       ctx_stream_aborts_lost, ctx_stream_errors_unfired, ctx_stream_unplanned,
                       cycle));
    check_order();
    if (CONTEXTS == 1 && overlaps != 0) begin
      fail($sformatf("%0d descriptors fetched before the previous completion with one context",
                     overlaps));
    end
    if (CONTEXTS > 1 && stream_window > 1 && overlaps == 0) begin
      fail("no job of the stream was fetched while the one before it ran");
    end
  endtask

  // End order of a running job and a job that fails its check. Job 1 (a
  // parameter error) ends when its two-cycle check is done, and is submitted
  // on successive cycles around job 0's end, its last result-write response,
  // with a reset between runs. The entries must follow the end order, the
  // older job first when both end in one cycle. TIE_SLACK widens the runs
  // that may take either order.
  task automatic test_ctx_end_order();
    int low;
    int high;
    int slack;
    longint start;
    longint end_offset;
    int first_counts[2];
    low = arg_int("OFFSET_LOW", -20);
    high = arg_int("OFFSET_HIGH", 20);
    slack = arg_int("TIE_SLACK", 0);
    mem.set_stalls(0, 0, 0, 0, 0);
    mem.set_latency(4, 4, 4, 4);
    mem.reorder = 0;
    mem.interleave = 0;
    set_budget(2 * (high - low + 2));
    first_counts = '{0, 0};

    // Calibration: job 0 alone
    ctx_begin();
    start = cycle;
    submit_jobs(0, 1);
    collect_all(1);
    end_offset = activity[0].result_response - start;
    $display("tb_top: job 0 ends %0d cycles after its tail write", end_offset);

    for (int offset = low; offset <= high; offset++) begin
      longint job1_end;
      longint job0_end;
      apply_reset();
      rings_after_reset();
      mem.clear_counters();
      completed = 0;
      submitted = 0;
      visible_at_clear = 0;
      ctx_begin();
      start = cycle;
      submit_jobs(0, 1);
      while (cycle < start + end_offset + offset - 15) begin
        @(negedge clk);
      end
      submit_jobs(1, 1);
      collect_all(2);
      job0_end = activity[0].result_response;
      job1_end = activity[1].descriptor_done + arg_int("CHECK_CYCLES", 2);
      if (order_seen.size() == 2) begin
        first_counts[order_seen[0]]++;
        $display("tb_top: job 0 ends at %0d, job 1 at %0d, job %0d first", job0_end, job1_end,
                 order_seen[0]);
        if (job1_end < job0_end - slack && order_seen[0] != 1 ||
            job1_end >= job0_end + slack && order_seen[0] != 0) begin
          fail($sformatf("job %0d written first, ends at %0d and %0d", order_seen[0], job0_end,
                         job1_end));
        end
      end
      if (errors > 0) begin
        return;
      end
    end
    $display("MEASURE end_order runs=%0d job0_first=%0d job1_first=%0d", high - low + 1,
             first_counts[0], first_counts[1]);
    if (CONTEXTS > 1 && (first_counts[0] == 0 || first_counts[1] == 0)) begin
      fail("the offsets never put the ends in both orders");
    end
  endtask

  task automatic run_ctx_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "ctx_jobs":             test_ctx_jobs();
      "ctx_abort":            test_ctx_abort();
      "ctx_abort_sweep":      test_ctx_abort_sweep();
      "ctx_bus_error":        test_ctx_bus_error();
      "ctx_cq":               test_ctx_cq();
      "ctx_completion_error": test_ctx_completion_error();
      "ctx_reset":            test_ctx_reset();
      "ctx_perf":             test_ctx_perf();
      "ctx_stream":           test_ctx_stream();
      "ctx_end_order":        test_ctx_end_order();
      default:                known = 1'b0;
    endcase
  endtask
