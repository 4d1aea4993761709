// Several signatures per user: lists, registers and scan faults (included inside tb_top)

  // Register offsets of the signatures per user, named apart from the
  // package's so that the testbench builds with and without them
  localparam logic [11:0] SIGS_JOB_REG = 12'h074;
  localparam logic [11:0] SIGS_BANK_REG = 12'h028;

  // Result bursts checked as they are issued. Every burst must lie in the
  // list (capacity × 16 bytes, the capacity in users) or the records of a
  // loaded job. The end of every test checks the write log by the same rule,
  // but a reset inside a test clears the log, so the bursts before it are
  // checked here.
  int sigs_region_faults = 0;

  always @(posedge clk) begin
    if (rst_n && axi_awvalid && axi_awready && axi_awid == 2'(WR_RESULT)) begin
      logic [31:0] first;
      logic [31:0] last;
      bit allowed;
      first = axi_awaddr;
      last = axi_awaddr + 32'(16 * (int'(axi_awlen) + 1) - 1);
      allowed = 1'b0;
      foreach (jobs[j]) begin
        if ((first >= jobs[j].list_base &&
             last < jobs[j].list_base + 32'(16 * jobs[j].list_capacity)) ||
            (first >= jobs[j].conv_base &&
             last < jobs[j].conv_base + 32'(16 * jobs[j].sweep_limit))) begin
          allowed = 1'b1;
        end
      end
      if (!allowed) begin
        sigs_region_faults++;
        fail($sformatf("result burst at %h, %0d beats, outside every job's list and records",
                       first, int'(axi_awlen) + 1));
      end
    end
  end

  // Descriptor fields that the job record does not keep
  function automatic logic [511:0] sigs_descriptor(int index);
    logic [511:0] desc;
    for (int beat = 0; beat < 4; beat++) begin
      desc[beat*128 +: 128] = mem.read_beat(jobs[index].desc_addr + 32'(16 * beat));
    end
    return desc;
  endfunction

  function automatic int sigs_field(int index);
    logic [511:0] desc;
    desc = sigs_descriptor(index);
    return int'(desc[312 +: 8]);
  endfunction

  // One user's entry by the grouping rule: the largest γ̂ and its index,
  // replaced only by a strictly greater one, the largest of the others and
  // the count above the threshold. Count and second are zero at S = 1.
  function automatic logic [127:0] sigs_entry(int user, gamma_t values[$], gamma_t threshold,
                                              output bit listed);
    gamma_t largest;
    gamma_t second;
    int data;
    int count;
    logic [127:0] entry;
    largest = values[0];
    second = '0;
    data = 0;
    count = 0;
    foreach (values[s]) begin
      if (s > 0) begin
        if (values[s] > largest) begin
          second = largest;
          largest = values[s];
          data = s;
        end else if (values[s] > second) begin
          second = values[s];
        end
      end
      if (values[s] > threshold) begin
        count++;
      end
    end
    if (values.size() == 1) begin
      count = 0;
    end
    listed = largest > threshold;
    entry = '0;
    entry[15:0] = 16'(user);
    entry[23:16] = 8'(data);
    entry[31:24] = 8'(count);
    entry[32 +: GAMMA_W] = largest;
    entry[72 +: GAMMA_W] = second;
    return entry;
  endfunction

  // The worked example of the interface chapter (section Memory formats):
  // user 37 at S = 4 with a threshold of 0.25, and again with signature 151
  // at 0.75
  function automatic void sigs_self_check();
    gamma_t values[$];
    logic [127:0] entry;
    bit listed;
    values = '{39'h02_0000, 39'hac_0000, 39'h00_0000, 39'h0c_0000};
    entry = sigs_entry(37, values, 39'h10_0000, listed);
    if (!listed || entry !== 128'h0000_0000_0c00_0000_00ac_0000_0101_0025) begin
      fail($sformatf("grouping rule gives %h for the interface example", entry));
    end
    values[3] = 39'h30_0000;
    entry = sigs_entry(37, values, 39'h10_0000, listed);
    if (!listed || entry !== 128'h0000_0000_3000_0000_00ac_0000_0201_0025) begin
      fail($sformatf("grouping rule gives %h for the example with two above", entry));
    end
  endfunction

  // The model's final γ̂ of every signature
  function automatic void sigs_read_gamma(int index, output gamma_t values[$]);
    int fd;
    int got;
    int position;
    string kind;
    logic [127:0] value;
    values.delete();
    fd = $fopen({jobs[index].dir, "/expect.hex"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", jobs[index].dir, "/expect.hex"});
      return;
    end
    while (!$feof(fd)) begin
      got = $fscanf(fd, "%s %d %h\n", kind, position, value);
      if (got != 3) begin
        break;
      end
      if (kind == "gamma") begin
        if (position != values.size()) begin
          fail($sformatf("γ̂ %0d out of order in %s", position, jobs[index].dir));
        end
        values.push_back(gamma_t'(value));
      end
    end
    $fclose(fd);
  endfunction

  // Lists checked against the grouping rule applied to the model's γ̂
  int sigs_multi_seen = 0;
  int sigs_ties_seen = 0;
  int sigs_groups_checked = 0;

  function automatic void sigs_check_grouping(int index);
    logic [511:0] desc;
    gamma_t gamma[$];
    gamma_t threshold;
    logic [127:0] expected[$];
    logic [127:0] seen;
    logic [127:0] completion;
    int sigs;
    int capacity;
    int above;
    int multi;
    int ties;
    string name;
    if (jobs[index].model_status != int'(STATUS_OK) || jobs[index].forced_status != 8'hff) begin
      return;
    end
    desc = sigs_descriptor(index);
    sigs = 1 << int'(desc[312 +: 2]);
    threshold = desc[448 +: GAMMA_W];
    capacity = int'(desc[288 +: 16]);
    name = $sformatf("job %0d (S = %0d)", index, sigs);
    sigs_read_gamma(index, gamma);
    if (gamma.size() != jobs[index].num_users) begin
      fail($sformatf("%s: %0d γ̂ in the model's output for K = %0d", name, gamma.size(),
                     jobs[index].num_users));
      return;
    end
    above = 0;
    multi = 0;
    ties = 0;
    for (int user = 0; user < jobs[index].num_users / sigs; user++) begin
      gamma_t values[$];
      logic [127:0] entry;
      bit listed;
      for (int s = 0; s < sigs; s++) begin
        values.push_back(gamma[user * sigs + s]);
      end
      entry = sigs_entry(user, values, threshold, listed);
      if (listed) begin
        above++;
        if (expected.size() < capacity) begin
          expected.push_back(entry);
          multi += int'(entry[31:24] >= 2);
          ties += int'(sigs > 1 && entry[72 +: GAMMA_W] == entry[32 +: GAMMA_W]);
        end
      end
    end

    // Model and design against the rule
    completion = jobs[index].completion;
    if (int'(completion[95:80]) != above || int'(completion[111:96]) != expected.size() ||
        completion[66] != (above > capacity)) begin
      fail($sformatf("%s: the model's completion %h, the rule gives %0d above, %0d listed", name,
                     completion, above, expected.size()));
    end
    if (jobs[index].list.size() != expected.size()) begin
      fail($sformatf("%s: the model lists %0d entries, the rule %0d", name,
                     jobs[index].list.size(), expected.size()));
    end
    foreach (expected[i]) begin
      if (i < jobs[index].list.size() && jobs[index].list[i] !== expected[i]) begin
        fail($sformatf("%s: the model's entry %0d is %h, the rule gives %h", name, i,
                       jobs[index].list[i], expected[i]));
      end
      seen = mem.read_beat(jobs[index].list_base + 32'(16 * i));
      if (seen !== expected[i]) begin
        fail($sformatf("%s: entry %0d written as %h, the rule gives %h", name, i, seen,
                       expected[i]));
      end
    end
    sigs_multi_seen += multi;
    sigs_ties_seen += ties;
    sigs_groups_checked++;
    $display("MEASURE sigs_list job=%0d S=%0d users=%0d above=%0d listed=%0d capacity=%0d multi=%0d ties=%0d",
             index, sigs, jobs[index].num_users / sigs, above, expected.size(), capacity, multi,
             ties);
  endfunction

  // The design's list of a job against a stored list (lines "list i value",
  // comments with #), bit for bit
  task automatic sigs_compare_list_file(int index, int slot, string path);
    int fd;
    int position;
    int count;
    string line;
    logic [127:0] value;
    logic [127:0] seen;
    logic [127:0] completion;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open the expected list ", path});
      return;
    end
    count = 0;
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      if ($sscanf(line, "list %d %h", position, value) != 2 || position != count) begin
        fail({"bad line in ", path, ": ", line});
        break;
      end
      seen = mem.read_beat(jobs[index].list_base + 32'(16 * position));
      if (seen !== value) begin
        fail($sformatf("job %0d entry %0d: %h, %s gives %h", index, position, seen, path, value));
      end
      count++;
    end
    $fclose(fd);
    if (count == 0) begin
      fail({"no list entries in ", path});
    end
    if (mem.has_beat(jobs[index].list_base + 32'(16 * count))) begin
      fail($sformatf("job %0d wrote more entries than the %0d of %s", index, count, path));
    end
    completion = mem.read_beat(CQ_BASE_ADDR + 32'(16 * slot));
    if (int'(completion[111:96]) != count) begin
      fail($sformatf("job %0d completion %h counts %0d entries, %s has %0d", index, completion,
                     completion[111:96], path, count));
    end
    $display("MEASURE sigs_release_list job=%0d entries=%0d file=%s", index, count, path);
  endtask

  // JOB_SIGS and the CTX_JOB_SIGS of both banks, -1 where not checked; a
  // build with one context reads zero in the second bank
  task automatic sigs_expect_registers(int job_sigs, int bank0, int bank1, string when);
    int banks[2];
    reg_expect(SIGS_JOB_REG, 32'(job_sigs), '1, {"JOB_SIGS ", when});
    if (!ctx_regs_present) begin
      return;
    end
    banks[0] = bank0;
    banks[1] = CONTEXTS > 1 ? bank1 : 0;
    for (int c = 0; c < 2; c++) begin
      if (banks[c] >= 0) begin
        reg_expect(ctx_reg(c, SIGS_BANK_REG), 32'(banks[c]), '1,
                   $sformatf("CTX_JOB_SIGS of context %0d %s", c, when));
      end
    end
  endtask

  task automatic sigs_begin();
    sigs_self_check();
    sigs_multi_seen = 0;
    sigs_ties_seen = 0;
    sigs_groups_checked = 0;
  endtask

  // EXPECT_MULTI and EXPECT_TIE ask for that many written entries with a
  // count of two or more, and with the second largest γ̂ equal to the largest
  function automatic void sigs_finish();
    $display("MEASURE sigs_check jobs=%0d multi=%0d ties=%0d region_faults=%0d",
             sigs_groups_checked, sigs_multi_seen, sigs_ties_seen, sigs_region_faults);
    if (sigs_groups_checked == 0) begin
      fail("no list was checked against the grouping rule");
    end
    if (sigs_multi_seen < arg_int("EXPECT_MULTI", 0)) begin
      fail($sformatf("%0d entries with two or more signatures above the threshold, expected %0d",
                     sigs_multi_seen, arg_int("EXPECT_MULTI", 0)));
    end
    if (sigs_ties_seen < arg_int("EXPECT_TIE", 0)) begin
      fail($sformatf("%0d entries with a tie, expected %0d", sigs_ties_seen,
                     arg_int("EXPECT_TIE", 0)));
    end
  endfunction

  // Jobs one at a time. A job alone runs in context 0, and the registers
  // keep the S of the last job that passed its check. EXPECT_LIST names a
  // stored list that job LIST_JOB must write bit for bit.
  task automatic test_sigs_jobs();
    int last_sigs;
    longint baseline;
    string path;
    set_budget(1);
    sigs_begin();
    last_sigs = 0;
    sigs_expect_registers(0, 0, 0, "after reset");
    for (int i = 0; i < jobs.size(); i++) begin
      load_job(i);
      baseline = mem.rd_beats[RD_SIG];
      submit(1);
      collect(i);
      check_sig_beats(i, baseline);
      check_job_registers(i);
      if (jobs[i].model_status == int'(STATUS_OK)) begin
        last_sigs = sigs_field(i);
      end
      sigs_expect_registers(last_sigs, last_sigs, 0, $sformatf("after job %0d", i));
      sigs_check_grouping(i);
      path = arg_str("EXPECT_LIST", "");
      if (path.len() > 0 && i == arg_int("LIST_JOB", 0)) begin
        sigs_compare_list_file(i, (completed - 1) % cq_size, path);
      end
    end
    sigs_finish();
  endtask

  // Waits until a context's bank shows the job's parameters, which it takes
  // when the job passes its check
  task automatic sigs_wait_checked(int index, int context_index);
    logic [31:0] tag;
    longint start;
    start = cycle;
    do begin
      reg_read(ctx_reg(context_index, BANK_JOB_TAG), tag);
      if (cycle > start + 200000) begin
        fail($sformatf("context %0d never took job %0d's parameters", context_index, index));
        return;
      end
    end while (tag !== jobs[index].tag);
  endtask

  // Two jobs on one set with different S, queued together. While both
  // contexts hold their jobs, each bank shows its own job's S and JOB_SIGS
  // the S of job 1, checked last; the banks keep them after the jobs end.
  task automatic test_sigs_pair();
    int sigs[2];
    int reads;
    logic [31:0] status[2];
    set_budget(1);
    ctx_begin();
    sigs_begin();
    if (jobs.size() != 2) begin
      fail("the pair test needs exactly two jobs");
      return;
    end
    submit_jobs(0, 2);
    sigs[0] = sigs_field(0);
    sigs[1] = sigs_field(1);
    if (CONTEXTS > 1) begin
      sigs_wait_checked(1, 1);
      check_contexts_running(0, 1);
    end

    reads = 0;
    while (activity[0].completion_response < 0 && activity[1].completion_response < 0) begin
      for (int c = 0; c < 2; c++) begin
        reg_read(ctx_reg(c, BANK_STATUS), status[c]);
      end
      if (status[0][0] && status[1][0]) begin
        sigs_expect_registers(sigs[1], sigs[0], sigs[1], "while both jobs run");
        reads++;
      end
      repeat (arg_int("REG_POLL", 300)) @(posedge clk);
    end
    $display("MEASURE sigs_registers reads_with_both_running=%0d S=%0d,%0d", reads,
             1 << sigs[0], 1 << sigs[1]);
    if (CONTEXTS > 1 && reads == 0) begin
      fail("the SIGS registers were never read while both jobs ran");
    end

    collect_all(2);
    check_order();
    check_overlap(0, 1);
    check_signature_loads();
    check_contexts_empty();
    // With one context job 1 follows job 0 in context 0
    sigs_expect_registers(sigs[1], CONTEXTS > 1 ? sigs[0] : sigs[1], sigs[1], "after both jobs");
    sigs_check_grouping(0);
    sigs_check_grouping(1);
    sigs_finish();
  endtask

  // Parameter errors in either context while the other runs a job. Every
  // job is queued at once. A failed job's context is the one that the jobs
  // running at its fetch left free, and the context of each job that ran is
  // read from the banks. PARAM_VALUES lists the field values that must fail
  // in each context with a job running in the other.
  task automatic test_sigs_param();
    int holder[int];
    int other[int];
    int field_value;
    int good_sigs;
    string values;
    bit covered;
    set_budget(2);
    ctx_begin();
    sigs_begin();
    submit_jobs(0, jobs.size());

    // Contexts of the jobs that run, while they run
    foreach (jobs[i]) begin
      if (jobs[i].model_status == int'(STATUS_OK)) begin
        int found;
        wait_activity(i, "fetch");
        find_context(jobs[i].completion[48:32], found);
        if (found < 0 && activity[i].completion_response < 0) begin
          repeat (20) @(posedge clk);
          find_context(jobs[i].completion[48:32], found);
        end
        holder[i] = found;
        $display("tb_top: job %0d (S = %0d) in context %0d", i, 1 << sigs_field(i), found);
      end
    end

    // The running jobs share one S, which no failed job's field has in its
    // low bits, so that a field taken from a failed job shows
    good_sigs = -1;
    foreach (jobs[i]) begin
      if (jobs[i].model_status == int'(STATUS_OK)) begin
        if (good_sigs >= 0 && sigs_field(i) != good_sigs) begin
          fail("the jobs that run must share one S");
        end
        good_sigs = sigs_field(i);
      end
    end
    while (completed < jobs.size()) begin
      int owner;
      collect_next(-1, owner);
      if (owner < 0) begin
        return;
      end
      order_seen.push_back(owner);
      sigs_expect_registers(good_sigs, -1, -1, $sformatf("after job %0d", owner));
      for (int c = 0; c < 2; c++) begin
        logic [31:0] bank;
        if (!ctx_regs_present) begin
          break;
        end
        reg_read(ctx_reg(c, SIGS_BANK_REG), bank);
        if (bank != 0 && bank != 32'(good_sigs)) begin
          fail($sformatf("CTX_JOB_SIGS of context %0d reads %h after job %0d", c, bank, owner));
        end
      end
    end
    check_order();

    // Each failed job against the jobs running when it was fetched
    foreach (jobs[i]) begin
      int running;
      int count;
      if (jobs[i].model_status != int'(STATUS_PARAM_ERROR)) begin
        continue;
      end
      running = -1;
      count = 0;
      foreach (jobs[g]) begin
        if (holder.exists(g) && activity[g].fetch < activity[i].fetch &&
            activity[g].completion_response > activity[i].completion_response) begin
          running = g;
          count++;
        end
      end
      field_value = sigs_field(i);
      if (count == 1 && holder[running] >= 0) begin
        other[i] = 1 - holder[running];
      end
      $display("MEASURE sigs_param job=%0d field=%0d capacity=%0d context=%0d running_job=%0d",
               i, field_value, jobs[i].list_capacity, other.exists(i) ? other[i] : -1, running);
    end
    values = arg_str("PARAM_VALUES", "");
    for (int k = 0; list_item(values, k) >= 0; k++) begin
      for (int c = 0; c < int'(CONTEXTS); c++) begin
        covered = 1'b0;
        foreach (other[i]) begin
          if (other[i] == c && sigs_field(i) == list_item(values, k)) begin
            covered = 1'b1;
          end
        end
        if (!covered) begin
          fail($sformatf("no job with field %0d failed in context %0d beside a running job",
                         list_item(values, k), c));
        end
      end
    end
    foreach (jobs[i]) begin
      if (jobs[i].model_status == int'(STATUS_OK)) begin
        sigs_check_grouping(i);
      end
    end
    check_contexts_empty();
    sigs_finish();
  endtask

  // A fault in job 0's list scan (S = 8), FAULT_DELAY cycles after its
  // context shows phase 5: an abort, a bus error or a reset. Job 1, on the
  // same set, sweeps longer in context 1 and scans after the fault; job 2
  // follows in context 0. For a bus error, ERR_ON=record answers job 0's
  // last record write with SLVERR and ERR_ON=list its first list burst, each
  // response held from before the scan until the fault cycle. After a reset
  // the jobs from RESET_KEEP on run again from an empty ring.
  localparam int SIGS_POLL_MARGIN = 32;

  longint sigs_phase5_cycle;
  longint sigs_fault_cycle;
  longint sigs_error_response = -1;

  always @(posedge clk) begin
    if (rst_n && sigs_error_response < 0 && axi_bvalid && axi_bready &&
        axi_bid == 2'(WR_RESULT) && axi_bresp != AXI_RESP_OKAY) begin
      sigs_error_response <= cycle;
    end
  end

  task automatic sigs_reset_now();
    logic [31:0] value;
    logic slverr;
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
    sigs_expect_registers(0, 0, 0, "after reset");
  endtask

  task automatic test_sigs_scan_fault();
    string fault;
    string error_on;
    int delay;
    int holder;
    int keep;
    int owner;
    logic [31:0] addr;
    logic [31:0] last_record;
    fault = arg_str("FAULT", "abort");
    error_on = arg_str("ERR_ON", "record");
    delay = arg_int("FAULT_DELAY", 100);
    keep = arg_int("RESET_KEEP", 2);
    set_budget(2);
    ctx_begin();
    sigs_begin();
    load_job(0);
    load_job(1);
    if (fault == "error") begin
      last_record = jobs[0].conv_base + 32'(16 * (jobs[0].sweeps - 1));
      addr = error_on == "list" ? jobs[0].list_base : last_record;
      mem.add_write_error_range(addr, addr + 32'd15, AXI_RESP_SLVERR);
      if (error_on == "record") begin
        mem.b_hold[WR_RESULT] = 1'b1;
      end
      jobs[0].forced_status = 8'(STATUS_BUS_ERROR);
    end
    if (fault == "reset") begin
      mem.offer_in_reset = 1'b1;
    end
    list_watch_base = jobs[0].list_base;
    list_watch_end = jobs[0].list_base + 32'(16 * jobs[0].list_capacity);
    list_writes_seen = 0;
    sigs_error_response = -1;
    submit(2);

    wait_context_phase(0, PHASE_RESULTS, holder);
    sigs_phase5_cycle = cycle;
    if (fault == "error" && error_on == "list") begin
      mem.b_hold[WR_RESULT] = 1'b1;
    end
    repeat (delay) @(posedge clk);
    sigs_fault_cycle = cycle;
    case (fault)
      "abort": begin
        reg_write(REG_ABORT, abort_request(0));
        sigs_fault_cycle = apb.last_done_cycle;
        jobs[0].forced_status = 8'(STATUS_ABORTED);
      end
      "error": begin
        release_holds();
        while (sigs_error_response < 0 && cycle < sigs_fault_cycle + 2000) begin
          @(posedge clk);
        end
      end
      "reset": ;
      default: fail({"unknown FAULT ", fault});
    endcase
    if (fault == "error") begin
      sigs_fault_cycle = sigs_error_response;
    end
    $display("MEASURE sigs_scan_fault kind=%s context=%0d S=%0d K=%0d phase5=%0d fault=%0d after_phase5=%0d list_bursts_before=%0d entries=%0d",
             fault, holder, 1 << sigs_field(0), jobs[0].num_users, sigs_phase5_cycle,
             sigs_fault_cycle, sigs_fault_cycle - sigs_phase5_cycle, list_writes_seen,
             jobs[0].list.size());
    if (activity[0].completion_response >= 0 || activity[1].completion_response >= 0) begin
      fail("a job completed before the fault in job 0's scan");
    end

    // The scan starts as the sweeps end and takes one γ̂ a cycle, so a fault
    // less than K cycles after phase 5 shows, less the time the polling
    // takes, lands inside it. A list burst before the fault shows that the
    // scan had begun.
    if (sigs_fault_cycle < 0 || sigs_fault_cycle - sigs_phase5_cycle >=
                                longint'(jobs[0].num_users - SIGS_POLL_MARGIN)) begin
      fail($sformatf("the fault came %0d cycles after phase 5, too late for a scan of %0d",
                     sigs_fault_cycle - sigs_phase5_cycle, jobs[0].num_users));
    end
    if (list_writes_seen < arg_int("MIN_LIST_BEFORE", 0)) begin
      fail($sformatf("%0d list bursts of job 0 before the fault, expected at least %0d",
                     list_writes_seen, arg_int("MIN_LIST_BEFORE", 0)));
    end

    if (fault == "reset") begin
      sigs_reset_now();
      while (!src.idle()) begin
        @(posedge clk);
      end
      configure_rings();
      mem.clear_counters();
      submitted = 0;
      completed = 0;
      visible_at_clear = 0;
      for (int i = 0; i < keep; i++) begin
        jobs.delete(0);
      end
      sy_start(0);
      ctx_begin();
      submit_jobs(0, jobs.size());
      collect_all(jobs.size());
      check_signature_loads();
    end else begin
      do begin
        collect_next(-1, owner);
        if (owner < 0) begin
          return;
        end
        order_seen.push_back(owner);
      end while (owner != 0);
      if (activity[1].completion_response >= 0) begin
        fail("job 1 ended before job 0's failed scan, so its scan did not follow it");
      end
      for (int i = 2; i < jobs.size(); i++) begin
        submit_jobs(i, 1);
      end
      collect_all(jobs.size() - 1);
      check_order();
    end
    foreach (jobs[i]) begin
      sigs_check_grouping(i);
    end
    check_contexts_empty();
    sigs_finish();
  endtask

  // The same job at two S, in pairs of jobs: the second's descriptor differs
  // from the first's only in byte 0x27, at the same addresses. Every job
  // runs after a reset and with an empty memory, the bus model with no
  // stalls and a fixed latency, and the whole-job cycle counts of a pair,
  // from the descriptor read's ARVALID to the completion's write response,
  // must be equal.
  longint sigs_fetch_cycle = -1;
  longint sigs_done_cycle = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_arvalid && axi_arid == 2'(RD_DESC) && sigs_fetch_cycle < 0) begin
        sigs_fetch_cycle <= cycle;
      end
      if (axi_bvalid && axi_bready && axi_bid == 2'(WR_COMPLETION) && sigs_done_cycle < 0) begin
        sigs_done_cycle <= cycle;
      end
    end
  end

  task automatic test_sigs_same_cycles();
    int runs;
    longint counted[$];
    logic [31:0] reported[$];
    logic [511:0] desc[$];
    logic [511:0] difference;
    logic [31:0] value;
    set_budget(2);
    sigs_begin();
    runs = jobs.size();
    if (runs == 0 || runs % 2 != 0) begin
      fail("the cycle test needs pairs of jobs");
      return;
    end

    // Each run leaves job 0 to the next, so that it starts from an empty ring
    for (int run = 0; run < runs; run++) begin
      if (run > 0) begin
        apply_reset();
        mem.clear_memory();
        jobs.delete(0);
        rings_after_reset();
        mem.clear_counters();
        completed = 0;
        submitted = 0;
        visible_at_clear = 0;
      end
      load_job(0);
      desc.push_back(sigs_descriptor(0));
      sigs_fetch_cycle = -1;
      sigs_done_cycle = -1;
      submit(1);
      collect(0);
      check_job_registers(0);
      sigs_check_grouping(0);
      counted.push_back(sigs_done_cycle - sigs_fetch_cycle);
      reg_read(REG_LAST_CYCLES, value);
      reported.push_back(value);
      $display("MEASURE sigs_job_cycles run=%0d S=%0d listed=%0d counted=%0d last_cycles=%0d",
               run, 1 << int'(desc[run][312 +: 2]), jobs[0].list.size(), counted[run], value);
    end

    for (int run = 0; run < runs; run += 2) begin
      difference = desc[run] ^ desc[run + 1];
      difference[312 +: 8] = '0;
      if (difference != '0) begin
        fail($sformatf("runs %0d and %0d: the descriptors differ outside byte 0x27", run,
                       run + 1));
      end
      if (desc[run][312 +: 8] == desc[run + 1][312 +: 8]) begin
        fail($sformatf("runs %0d and %0d have the same S", run, run + 1));
      end
      if (counted[run] <= 0 || counted[run] != counted[run + 1]) begin
        fail($sformatf("job cycles %0d at S = %0d and %0d at S = %0d", counted[run],
                       1 << int'(desc[run][312 +: 2]), counted[run + 1],
                       1 << int'(desc[run + 1][312 +: 2])));
      end
      if (reported[run] != reported[run + 1]) begin
        fail($sformatf("LAST_CYCLES %0d and %0d", reported[run], reported[run + 1]));
      end
    end
    sigs_finish();
  endtask

  task automatic run_sigs_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "sigs_jobs":        test_sigs_jobs();
      "sigs_pair":        test_sigs_pair();
      "sigs_param":       test_sigs_param();
      "sigs_scan_fault":  test_sigs_scan_fault();
      "sigs_same_cycles": test_sigs_same_cycles();
      default:            known = 1'b0;
    endcase
  endtask
