// Random job stream of tb_top with two contexts, both tops (included inside the module)

  // What the bus showed of each job
  typedef struct {
    longint       fetch;
    longint       descriptor_done;
    longint       error;
    string        error_kind;
    longint       last_read;
    longint       last_write;
    longint       completion_issue;
    longint       completion_response;
    logic [1:0]   completion_resp;
    logic [127:0] completion_data;
    longint       abort_act;
    longint       released;
    bit           finished;
    bit           stopped;
  } random_job_t;

  // One signature load, from the burst at the set base to the last beat
  typedef struct {
    int     loader;
    longint start;
    int     beats;
    int     expected;
    bit     failed;
    longint last_beat;
  } random_load_t;

  random_job_t  random_seen[$];
  random_load_t random_loads[$];
  bit           random_on = 1'b0;
  int           random_fetches = 0;
  int           random_ar_job[4][$];
  int           random_aw_job[4][$];
  bit           random_aw_record[4][$];
  int           random_sig_load[$];
  logic [1:0]   random_aw_ids[$];
  logic [127:0] random_w_first[$];
  bit           random_w_inside = 1'b0;
  longint       random_issue_since = -1;
  longint       random_issues[$];
  int           random_completion_jobs[$];
  int           random_entry_order[$];

  // How often each rule met a case where it could fail
  int random_fetch_beside = 0;
  int random_set_waits = 0;
  int random_reload_after_failure = 0;
  int random_order_pairs = 0;

  // Resident set as the host can tell it from the bus: a job whose set it
  // is, -1 for none valid, -2 when a race leaves it unknown
  int random_resident = -1;

  function automatic random_job_t random_new_job();
    random_job_t entry;
    entry.fetch = -1;
    entry.descriptor_done = -1;
    entry.error = -1;
    entry.error_kind = "";
    entry.last_read = -1;
    entry.last_write = -1;
    entry.completion_issue = -1;
    entry.completion_response = -1;
    entry.completion_resp = 2'b00;
    entry.completion_data = '0;
    entry.abort_act = -1;
    entry.released = -1;
    entry.finished = 1'b0;
    entry.stopped = 1'b0;
    return entry;
  endfunction

  function automatic bit random_same_set(int first, int second);
    return jobs[first].sig_tag == jobs[second].sig_tag &&
           jobs[first].sig_base == jobs[second].sig_base &&
           jobs[first].num_users == jobs[second].num_users &&
           jobs[first].sig_len == jobs[second].sig_len;
  endfunction

  // A job holds a context from its descriptor fetch until its completion
  // response, or until a halt stops it
  function automatic bit random_holds(int index, longint at);
    return random_seen[index].fetch >= 0 && random_seen[index].fetch < at &&
           (random_seen[index].released < 0 || random_seen[index].released >= at);
  endfunction

  function automatic bit random_passed_check(int index, longint at);
    return random_seen[index].descriptor_done >= 0 && random_seen[index].descriptor_done < at &&
           random_seen[index].error_kind != "descriptor" &&
           jobs[index].model_status != int'(STATUS_PARAM_ERROR);
  endfunction

  function automatic bit random_failed_by(int index, longint at);
    return random_seen[index].error >= 0 && random_seen[index].error < at ||
           random_seen[index].abort_act >= 0 && random_seen[index].abort_act < at;
  endfunction

  function automatic void random_charge_error(int index, string kind);
    if (index >= 0 && random_seen[index].error < 0) begin
      random_seen[index].error = cycle;
      random_seen[index].error_kind = kind;
    end
  endfunction

  function automatic int random_region_owner(logic [31:0] addr, bit write);
    foreach (random_seen[i]) begin
      if (random_seen[i].fetch < 0) begin
        continue;
      end
      if (write ? in_list(i, addr) || in_records(i, addr) : in_sigma_y(i, addr)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Fetch rule: descriptors in ring order, one at a time, and only into a
  // free context
  function automatic void random_on_fetch(logic [31:0] addr);
    int index;
    int holders;
    index = random_fetches;
    random_fetches++;
    if (index >= random_seen.size()) begin
      fail($sformatf("descriptor fetch at %h with only %0d jobs in the ring", addr,
                     random_seen.size()));
      return;
    end
    random_seen[index].fetch = cycle;
    if (addr != jobs[index].desc_addr) begin
      fail($sformatf("fetch %0d reads %h, job %0d's descriptor is at %h", index, addr, index,
                     jobs[index].desc_addr));
    end
    if (index > 0 && (random_seen[index - 1].descriptor_done < 0 ||
                      random_seen[index - 1].descriptor_done >= cycle)) begin
      fail($sformatf("job %0d fetched while job %0d's descriptor was still being read", index,
                     index - 1));
    end
    holders = 0;
    for (int i = 0; i < index; i++) begin
      if (random_holds(i, cycle)) begin
        holders++;
      end
    end
    random_fetch_beside += int'(holders > 0);
    if (holders >= int'(CONTEXTS)) begin
      fail($sformatf("job %0d fetched while %0d jobs hold contexts", index, holders));
    end
  endfunction

  // Signature-set rules at the first burst of a load. The loader is the
  // oldest job in a context on that set that has passed its check and has
  // not failed. A job older than the loader in the other context must share
  // the set and have failed, or the loader should have waited for its
  // completion, or taken the set as resident.
  function automatic void random_on_load(logic [31:0] addr);
    random_load_t load;
    int loader;
    loader = -1;
    foreach (random_seen[i]) begin
      if (loader < 0 && random_holds(i, cycle) && random_passed_check(i, cycle) &&
          jobs[i].sig_base == addr && !random_failed_by(i, cycle)) begin
        loader = i;
      end
    end
    if (loader < 0) begin
      fail($sformatf("signature load at %h in cycle %0d, which no job in a context needs", addr,
                     cycle));
    end else begin
      for (int i = 0; i < loader; i++) begin
        if (!random_holds(i, cycle)) begin
          continue;
        end
        if (!random_passed_check(i, cycle) || !random_same_set(i, loader)) begin
          fail($sformatf("job %0d loads its set while job %0d, %s, holds the other context",
                         loader, i, random_passed_check(i, cycle) ? "on another set" :
                                                                    "which failed its check"));
        end else if (!random_failed_by(i, cycle)) begin
          fail($sformatf("job %0d loads the set that job %0d holds or loads", loader, i));
        end else begin
          random_reload_after_failure++;
        end
      end
      // The loader waited for an older job on another set to complete
      for (int i = 0; i < loader; i++) begin
        if (random_holds(i, random_seen[loader].descriptor_done + 1) && !random_holds(i, cycle) &&
            !(random_passed_check(i, cycle) && random_same_set(i, loader))) begin
          random_set_waits++;
        end
      end
      if (random_resident >= 0 && random_same_set(random_resident, loader)) begin
        fail($sformatf("job %0d reloads its set, which is resident and valid", loader));
      end
    end
    random_close_load();
    load.loader = loader;
    load.start = cycle;
    load.beats = 0;
    load.expected = loader >= 0 ? 2 * jobs[loader].num_users : -1;
    load.failed = 1'b0;
    load.last_beat = -1;
    random_loads.push_back(load);
    random_resident = -1;
  endfunction

  // A load that its loader did not give up on reads all K users
  function automatic void random_close_load();
    random_load_t load;
    bit gave_up;
    if (random_loads.size() == 0) begin
      return;
    end
    load = random_loads[random_loads.size() - 1];
    if (load.loader < 0 || load.expected < 0) begin
      return;
    end
    gave_up = load.failed || random_seen[load.loader].abort_act >= 0 ||
              random_seen[load.loader].error >= 0 || random_seen[load.loader].stopped;
    if (load.beats > load.expected || !gave_up && load.beats != load.expected) begin
      fail($sformatf("job %0d's signature load read %0d beats, expected %0s%0d", load.loader,
                     load.beats, gave_up ? "at most " : "", load.expected));
    end
    load.expected = -1;
    random_loads[random_loads.size() - 1] = load;
  endfunction

  function automatic void random_on_signature_beat(logic [1:0] resp);
    int number;
    random_load_t load;
    if (random_sig_load.size() == 0) begin
      return;
    end
    number = random_sig_load[0];
    if (number < 0) begin
      return;
    end
    load = random_loads[number];
    load.beats++;
    load.last_beat = cycle;
    if (resp != AXI_RESP_OKAY) begin
      load.failed = 1'b1;
      random_charge_error(load.loader, "signatures");
      // One error a plan, so the job that loads the set next can succeed
      if (load.loader >= 0) begin
        random_disarm_set(load.loader);
      end
    end
    random_loads[number] = load;
    // The set is valid when the last beat lands well, unless the loader was
    // aborted first; an abort within the margin leaves it unknown
    if (number == random_loads.size() - 1 && load.loader >= 0 && !load.failed &&
        load.beats == load.expected) begin
      if (random_seen[load.loader].abort_act < 0 ||
          random_seen[load.loader].abort_act > cycle + MARGIN) begin
        random_resident = load.loader;
      end else if (random_seen[load.loader].abort_act >= cycle - MARGIN) begin
        random_resident = -2;
      end
    end
  endfunction

  function automatic int random_pointer_owner(logic [16:0] pointer);
    foreach (random_seen[i]) begin
      if (random_seen[i].fetch >= 0 && random_seen[i].completion_issue < 0 &&
          !random_seen[i].stopped && jobs[i].completion[48:32] == pointer) begin
        return i;
      end
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (random_ar_job[i]) begin
        random_ar_job[i].delete();
        random_aw_job[i].delete();
        random_aw_record[i].delete();
      end
      random_sig_load.delete();
      random_aw_ids.delete();
      random_w_first.delete();
      random_issues.delete();
      random_completion_jobs.delete();
      random_w_inside = 1'b0;
      random_issue_since = -1;
    end else if (random_on) begin
      int owner;
      if (axi_arvalid && axi_arready) begin
        owner = -1;
        case (int'(axi_arid))
          RD_DESC: begin
            random_on_fetch(axi_araddr);
            owner = random_fetches - 1;
          end
          RD_SIG: begin
            foreach (jobs[i]) begin
              if (owner < 0 && random_seen[i].fetch >= 0 && jobs[i].sig_base == axi_araddr) begin
                owner = i;
              end
            end
            if (owner >= 0) begin
              random_on_load(axi_araddr);
            end else if (random_loads.size() == 0) begin
              fail($sformatf("signature read at %h before any load began", axi_araddr));
            end
            random_sig_load.push_back(random_loads.size() - 1);
            owner = -1;
          end
          default: owner = random_region_owner(axi_araddr, 1'b0);
        endcase
        random_ar_job[axi_arid].push_back(owner);
      end
      if (axi_rvalid && axi_rready) begin
        if (axi_rid == 2'(RD_SIG)) begin
          random_on_signature_beat(axi_rresp);
          if (axi_rlast && random_sig_load.size() > 0) begin
            void'(random_sig_load.pop_front());
          end
        end
        if (random_ar_job[axi_rid].size() > 0) begin
          owner = random_ar_job[axi_rid][0];
          if (owner >= 0) begin
            random_seen[owner].last_read = cycle;
            if (axi_rresp != AXI_RESP_OKAY) begin
              random_charge_error(owner, axi_rid == 2'(RD_DESC) ? "descriptor" : "sigma_y");
            end
            if (axi_rid == 2'(RD_DESC) && axi_rlast) begin
              random_seen[owner].descriptor_done = cycle;
            end
          end
          if (axi_rlast) begin
            void'(random_ar_job[axi_rid].pop_front());
          end
        end
      end

      // Completion entries: issue, data, response
      if (axi_awvalid && axi_awid == 2'(WR_COMPLETION) && random_issue_since < 0) begin
        random_issue_since = cycle;
      end
      if (axi_awvalid && axi_awready) begin
        if (axi_awid == 2'(WR_COMPLETION)) begin
          random_issues.push_back(random_issue_since);
          random_issue_since = -1;
          owner = -1;
        end else begin
          owner = random_region_owner(axi_awaddr, 1'b1);
        end
        random_aw_ids.push_back(axi_awid);
        random_aw_job[axi_awid].push_back(owner);
        random_aw_record[axi_awid].push_back(owner >= 0 && in_records(owner, axi_awaddr));
      end
      if (axi_wvalid && axi_wready) begin
        if (!random_w_inside) begin
          random_w_first.push_back(axi_wdata);
        end
        random_w_inside = !axi_wlast;
      end
      while (random_aw_ids.size() > 0 && random_w_first.size() > 0) begin
        logic [1:0] id;
        logic [127:0] data;
        id = random_aw_ids.pop_front();
        data = random_w_first.pop_front();
        if (id == 2'(WR_COMPLETION)) begin
          owner = random_pointer_owner(data[48:32]);
          if (owner < 0) begin
            fail($sformatf("completion %h names ring pointer %h, which no job in a context holds",
                           data, data[48:32]));
          end else begin
            random_seen[owner].completion_issue = random_issues.size() > 0 ? random_issues[0] :
                                                                             cycle;
            random_seen[owner].completion_data = data;
            random_entry_order.push_back(owner);
          end
          random_completion_jobs.push_back(owner);
          if (random_issues.size() > 0) begin
            void'(random_issues.pop_front());
          end
        end
      end
      if (axi_bvalid && axi_bready) begin
        if (axi_bid == 2'(WR_COMPLETION)) begin
          if (random_completion_jobs.size() > 0) begin
            owner = random_completion_jobs.pop_front();
            if (owner >= 0) begin
              random_seen[owner].completion_response = cycle;
              random_seen[owner].completion_resp = axi_bresp;
              random_seen[owner].released = cycle;
            end
          end
        end else if (random_aw_job[axi_bid].size() > 0) begin
          bit record;
          owner = random_aw_job[axi_bid].pop_front();
          record = random_aw_record[axi_bid].pop_front();
          if (owner >= 0) begin
            random_seen[owner].last_write = cycle;
            if (axi_bresp != AXI_RESP_OKAY) begin
              random_charge_error(owner, record ? "record" : "list");
            end
          end
        end
      end
    end
  end

  // Error plans on the job's own addresses; a signature plan lasts until
  // its first error response
  int random_planted[string];
  int random_hit[string];

  // Plans of the release streams name a channel and an ID, and go to the
  // job's own transfers of that kind
  function automatic string random_kind(int index);
    stream_job_t plan;
    plan = stream_plan[index];
    case (plan.error)
      "read": begin
        if (plan.error_id == int'(RD_DESC)) begin
          return "descriptor";
        end
        return plan.error_id == int'(RD_SIG) ? "signatures" : "sigma_y";
      end
      "write": return jobs[index].sweeps > 0 ? "record" : "list";
      default: return plan.error;
    endcase
  endfunction

  // A job planned to halt the engine runs alone in the sample top, because
  // the specification leaves open what becomes of the frame of a job that
  // the halt stops
  function automatic bit random_alone(int index);
    return stream_plan[index].barrier ||
           SAMPLE_TOP && stream_plan[index].error == "completion";
  endfunction

  function automatic void random_arm(int index);
    stream_job_t plan;
    logic [31:0] address;
    string kind;
    int skip;
    plan = stream_plan[index];
    kind = random_kind(index);
    skip = plan.error == "write" && jobs[index].sweeps > 0 ? plan.error_skip % jobs[index].sweeps :
           plan.error == "write" ? 0 : plan.error_skip;
    mem.set_stalls(plan.stall, plan.stall, plan.stall, plan.stall, plan.stall);
    mem.set_latency(1, plan.latency, 1, plan.latency);
    case (kind)
      "descriptor": mem.add_read_error_range(jobs[index].desc_addr, jobs[index].desc_addr + 32'd63,
                                             AXI_RESP_SLVERR);
      "signatures": mem.add_read_error_range(jobs[index].sig_base, jobs[index].sig_base +
                                             32'(32 * jobs[index].num_users - 1),
                                             AXI_RESP_SLVERR);
      "sigma_y": mem.add_read_error_range(sy_read_base(index), sy_read_base(index) +
                                          32'(jobs[index].sy_pitch * jobs[index].sig_len - 1),
                                          AXI_RESP_SLVERR);
      "record": begin
        address = jobs[index].conv_base + 32'(16 * skip);
        mem.add_write_error_range(address, address + 32'd15, AXI_RESP_SLVERR);
      end
      "list": begin
        address = jobs[index].list_base + 32'(16 * skip);
        mem.add_write_error_range(address, address + 32'd15, AXI_RESP_SLVERR);
      end
      "completion": mem.fail_write_burst(WR_COMPLETION, 0, AXI_RESP_SLVERR);
      "none": ;
      default: fail({"the two-context stream has no plan for error ", plan.error});
    endcase
    if (kind != "none") begin
      random_planted[kind] = random_planted.exists(kind) ? random_planted[kind] + 1 : 1;
    end
  endfunction

  function automatic void random_disarm_set(int index);
    for (int i = mem.rd_ranges.size() - 1; i >= 0; i--) begin
      if (mem.rd_ranges[i].lo == jobs[index].sig_base) begin
        mem.rd_ranges.delete(i);
      end
    end
  endfunction

  // A descriptor slot is used again one ring later, so a job's ranges go
  // once it has finished
  function automatic void random_disarm(int index);
    random_disarm_set(index);
    for (int i = mem.rd_ranges.size() - 1; i >= 0; i--) begin
      if (mem.rd_ranges[i].lo == jobs[index].desc_addr ||
          mem.rd_ranges[i].lo == sy_read_base(index)) begin
        mem.rd_ranges.delete(i);
      end
    end
    for (int i = mem.wr_ranges.size() - 1; i >= 0; i--) begin
      if (mem.wr_ranges[i].lo >= jobs[index].conv_base &&
          mem.wr_ranges[i].lo < jobs[index].conv_base + 32'(16 * jobs[index].sweep_limit) ||
          mem.wr_ranges[i].lo >= jobs[index].list_base &&
          mem.wr_ranges[i].lo < jobs[index].list_base + 32'(16 * jobs[index].list_capacity)) begin
        mem.wr_ranges.delete(i);
      end
    end
  endfunction

  int random_aborts_live = 0;
  int random_aborts_stale = 0;

  task automatic random_aborts(int last);
    for (int j = 0; j < last; j++) begin
      logic [31:0] request;
      bit clash;
      if (stream_plan[j].abort_delay < 0 || stream_plan[j].abort_sent ||
          random_seen[j].finished || random_seen[j].fetch < 0 ||
          cycle < random_seen[j].fetch + stream_plan[j].abort_delay) begin
        continue;
      end
      stream_plan[j].abort_sent = 1'b1;
      request = abort_request(j, stream_plan[j].stale);
      // A stale pointer must not name another job in the ring
      clash = 1'b0;
      for (int i = 0; i < last; i++) begin
        if (i != j && !random_seen[i].finished && jobs[i].completion[48:32] == request[16:0]) begin
          clash = 1'b1;
        end
      end
      if (clash) begin
        continue;
      end
      reg_write(REG_ABORT, request);
      stream_plan[j].abort_accepted = apb.last_done_cycle;
      if (stream_plan[j].stale) begin
        random_aborts_stale++;
      end else begin
        random_aborts_live++;
        random_seen[j].abort_act = apb.last_done_cycle + 1;
      end
    end
  endtask

  // Statuses from the order of the job's own causes. A cause within MARGIN
  // cycles of the first may win as well, since each is seen some cycles
  // after the block acts on it. An abort counts until the completion is
  // issued.
  int random_status_count[8];
  int random_kind_count[string];

  task automatic random_check_entry(int index, logic [127:0] seen, bit check_memory);
    random_job_t events;
    logic [127:0] expected;
    int status;
    longint times[3];
    longint first;
    bit allowed[8];
    bit abort_live;
    bit zero_tag;
    bit own_tag;
    events = random_seen[index];
    expected = jobs[index].completion;
    status = int'(seen[63:56]);
    abort_live = events.abort_act >= 0 &&
                 (events.completion_issue < 0 || events.abort_act <= events.completion_issue);
    times = '{-1, -1, -1};
    if (jobs[index].model_status == int'(STATUS_PARAM_ERROR) && events.error_kind != "descriptor") begin
      times[0] = events.descriptor_done;
    end
    times[1] = events.error;
    times[2] = abort_live ? events.abort_act : -1;
    first = -1;
    foreach (times[i]) begin
      if (times[i] >= 0 && (first < 0 || times[i] < first)) begin
        first = times[i];
      end
    end
    foreach (allowed[i]) begin
      allowed[i] = 1'b0;
    end
    if (first < 0) begin
      allowed[jobs[index].model_status] = 1'b1;
    end else begin
      allowed[STATUS_PARAM_ERROR] = times[0] >= 0 && times[0] <= first + MARGIN;
      allowed[STATUS_BUS_ERROR] = times[1] >= 0 && times[1] <= first + MARGIN;
      allowed[STATUS_ABORTED] = times[2] >= 0 && times[2] <= first + MARGIN;
    end
    // An abort that arrives just before the completion is issued may miss
    if (abort_live && events.completion_issue >= 0 &&
        events.abort_act >= events.completion_issue - MARGIN) begin
      if (times[0] < 0 && times[1] < 0) begin
        allowed[jobs[index].model_status] = 1'b1;
      end
    end
    zero_tag = events.error_kind == "descriptor" ||
               abort_live && (events.descriptor_done < 0 ||
                              events.abort_act <= events.descriptor_done + MARGIN);
    own_tag = events.error_kind != "descriptor" &&
              !(abort_live && events.descriptor_done < 0);

    if (seen[48:32] !== expected[48:32]) begin
      fail($sformatf("stream job %0d entry names ring pointer %h, expected %h", index,
                     seen[48:32], expected[48:32]));
    end
    if (status > 7 || !allowed[status]) begin
      fail($sformatf("stream job %0d ended with status %0d (model %0d, %s error at %0d, abort acts at %0d, descriptor at %0d, completion issued at %0d)",
                     index, status, jobs[index].model_status, events.error_kind, events.error,
                     events.abort_act, events.descriptor_done, events.completion_issue));
      return;
    end
    random_status_count[status]++;
    if (status == int'(STATUS_BUS_ERROR)) begin
      random_kind_count[events.error_kind] = random_kind_count.exists(events.error_kind) ?
                                             random_kind_count[events.error_kind] + 1 : 1;
    end
    if (status == int'(STATUS_OK) || status == int'(STATUS_PARAM_ERROR)) begin
      if (seen !== expected) begin
        fail($sformatf("stream job %0d completion %h, expected %h", index, seen, expected));
      end else if (status == int'(STATUS_OK) && check_memory) begin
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
    // Every transfer of the job has its response before its entry is issued
    if (events.completion_issue >= 0 &&
        (events.last_write >= events.completion_issue ||
         events.last_read >= events.completion_issue)) begin
      fail($sformatf("stream job %0d completion issued in cycle %0d, its last read at %0d, its last write response at %0d",
                     index, events.completion_issue, events.last_read, events.last_write));
    end
  endtask

  function automatic void random_finish_job(int index);
    random_seen[index].finished = 1'b1;
    jobs[index].pending = 1'b0;
    random_disarm(index);
  endfunction

  // A failed completion write halts both contexts: the job in the other
  // context writes no entry, and both descriptors count as consumed
  int random_halts = 0;
  int random_stopped = 0;

  task automatic random_halt(int index);
    logic [31:0] value;
    longint start;
    int entries;
    start = cycle;
    entries = 0;
    foreach (random_seen[j]) begin
      entries += int'(random_seen[j].completion_response >= 0 &&
                      random_seen[j].completion_resp == AXI_RESP_OKAY);
    end
    do begin
      repeat (16) @(posedge clk);
      reg_read(REG_STATUS, value);
    end while (!value[1] && cycle < start + 100000);
    reg_expect(REG_STATUS, 32'h0000_0092, 32'h0000_00f3, "STATUS after a halt");
    reg_expect(REG_CTRL, 0, 32'h1, "CTRL.ENABLE after a halt");
    reg_expect(REG_ERROR, 32'h1, 32'h1, "ERROR.HALT after a halt");
    reg_expect(REG_INT_STATUS, 32'h2, 32'h2, "INT_STATUS.ERROR after a halt");
    reg_expect(REG_CQ_TAIL, 32'(ring_pointer(entries % (2 * cq_size), cq_size)), '1,
               "CQ_TAIL after a failed completion write");
    reg_expect(REG_RING_HEAD, 32'(ring_pointer(random_fetches % (2 * ring_size), ring_size)),
               32'h1_ffff, "RING_HEAD after a halt, past every fetched descriptor");
    for (int c = 0; c < int'(CONTEXTS); c++) begin
      reg_expect(ctx_reg(c, BANK_STATUS), 32'h90, 32'hf0,
                 $sformatf("CTX_STATUS.PHASE of context %0d after a halt", c));
    end

    random_halts++;
    random_check_entry(index, random_seen[index].completion_data, 1'b0);
    random_finish_job(index);
    lost++;
    foreach (random_seen[j]) begin
      if (j != index && random_seen[j].fetch >= 0 && !random_seen[j].finished &&
          random_seen[j].completion_issue < 0) begin
        logic [127:0] entry;
        $display("tb_top: stream job %0d stopped by the halt of job %0d", j, index);
        random_seen[j].stopped = 1'b1;
        random_seen[j].released = cycle;
        random_finish_job(j);
        random_stopped++;
        lost++;
        // Its Σ_y is judged like that of a job that failed on the bus
        if (sy_check) begin
          entry = '0;
          entry[48:32] = jobs[j].completion[48:32];
          entry[63:56] = 8'(STATUS_BUS_ERROR);
          sy_select(sy_job_of(entry));
          sy_close(entry);
          sy_closed[sy_job] = 1'b1;
        end
      end
    end
    reg_write(REG_ERROR, 32'h1);
    reg_write(REG_INT_STATUS, 32'h2);
    reg_write(REG_CTRL, ctrl_run);
    $display("tb_top: stream job %0d completion write failed, engine halted and enabled again",
             index);
  endtask

  // Entries in the order the jobs ended. An OK job ends with its last result
  // write response and a job that fails its check when the check is done;
  // the other ends are not seen exactly and are not compared.
  function automatic longint random_end(int index);
    int status;
    status = int'(random_seen[index].completion_data[63:56]);
    if (status == int'(STATUS_OK)) begin
      return random_seen[index].last_write;
    end
    if (status == int'(STATUS_PARAM_ERROR)) begin
      return random_seen[index].descriptor_done;
    end
    return -1;
  endfunction

  function automatic void random_check_order();
    string text;
    text = "";
    foreach (random_entry_order[i]) begin
      int later;
      longint later_end;
      later = random_entry_order[i];
      later_end = random_end(later);
      text = {text, i == 0 ? "" : ",", $sformatf("%0d", later)};
      if (later_end < 0) begin
        continue;
      end
      for (int k = 0; k < i; k++) begin
        int earlier;
        earlier = random_entry_order[k];
        random_order_pairs += int'(random_end(earlier) >= 0);
        if (random_end(earlier) > later_end + MARGIN) begin
          fail($sformatf("job %0d's entry written before job %0d's, which ended %0d cycles earlier",
                         earlier, later, random_end(earlier) - later_end));
        end
      end
    end
    $display("MEASURE completion_order %s", text);
  endfunction

  task automatic test_random_stream();
    int next;
    int entries;
    int popped;
    int done;
    int cleared_mark;
    int queue_full_seen;
    bit queue_was_full;
    int overlaps;
    longint seen_at[$];
    int entry_job[$];
    longint total;
    logic [31:0] tail;
    string kinds;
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
    random_seen.delete();
    foreach (jobs[i]) begin
      random_seen.push_back(random_new_job());
    end
    random_on = 1'b1;
    $display("tb_top: two-context stream of %0d jobs, ring %0d, queue %0d, window %0d",
             jobs.size(), ring_size, cq_size, stream_window);
    reg_write(REG_CTRL, ctrl_run);
    next = 0;
    entries = 0;
    popped = 0;
    done = 0;
    cleared_mark = 0;
    queue_full_seen = 0;
    queue_was_full = 1'b0;
    while (done < jobs.size()) begin
      int visible;

      // Submit up to the window. A barrier job runs alone.
      while (next < jobs.size() && next - done < stream_window &&
             !(random_alone(next) && next > done) &&
             !(next > 0 && random_alone(next - 1) && !random_seen[next - 1].finished)) begin
        load_job(next);
        random_arm(next);
        ring_tail++;
        reg_write(REG_RING_TAIL, 32'(ring_pointer(ring_tail % (2 * ring_size), ring_size)));
        next++;
      end
      random_aborts(next);

      // A failed completion write
      foreach (random_seen[j]) begin
        if (!random_seen[j].finished && random_seen[j].completion_response >= 0 &&
            random_seen[j].completion_resp != AXI_RESP_OKAY) begin
          if (!random_planted.exists("completion")) begin
            fail($sformatf("stream job %0d completion write failed unplanned", j));
          end
          random_halt(j);
          done = 0;
          foreach (random_seen[i]) begin
            done += int'(random_seen[i].finished);
          end
        end
      end

      // New entries, each checked at once against the job with its pointer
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
        for (int k = entries; k < entries + visible; k++) begin
          logic [127:0] seen;
          int owner;
          seen = mem.read_beat(CQ_BASE_ADDR + 32'(16 * (k % cq_size)));
          owner = -1;
          foreach (random_seen[j]) begin
            if (owner < 0 && !random_seen[j].finished && random_seen[j].completion_issue >= 0 &&
                jobs[j].completion[48:32] == seen[48:32]) begin
              owner = j;
            end
          end
          if (owner < 0) begin
            fail($sformatf("stream entry %h names no job whose completion was issued", seen));
            break;
          end
          if (seen !== random_seen[owner].completion_data) begin
            fail($sformatf("stream job %0d entry %h in the queue, %h on the bus", owner, seen,
                           random_seen[owner].completion_data));
          end
          random_check_entry(owner, seen, 1'b1);
          random_finish_job(owner);
          seen_at.push_back(cycle);
          entry_job.push_back(owner);
          done++;
        end
        if (errors > 0) begin
          break;
        end

        // Sticky bits of the entries written since the last clear
        reg_read(REG_INT_STATUS, int_status);
        reg_read(REG_ERROR, error_bits);
        reg_read(REG_FLAGS, flags);
        expected_errors = '0;
        expected_flags = '0;
        for (int k = cleared_mark; k < entries + visible; k++) begin
          logic [127:0] entry;
          entry = mem.read_beat(CQ_BASE_ADDR + 32'(16 * (k % cq_size)));
          case (entry[63:56])
            8'(STATUS_BUS_ERROR):    expected_errors[1] = 1'b1;
            8'(STATUS_PARAM_ERROR):  expected_errors[2] = 1'b1;
            8'(STATUS_ABORTED):      expected_errors[3] = 1'b1;
            8'(STATUS_STREAM_ERROR): expected_errors[4] = 1'b1;
            default: ;
          endcase
          expected_flags |= entry[67:64];
        end
        if (cleared_mark < entries + visible) begin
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
        if (after == visible && cleared_mark < entries + visible) begin
          // Nothing new arrived around the reads, so no bit may be set that
          // the checked entries do not explain
          if (error_bits[4:1] != expected_errors[4:1] || flags[3:0] != expected_flags) begin
            fail($sformatf("ERROR %h FLAGS %h, the entries explain %b and %b", error_bits,
                           flags, expected_errors, expected_flags));
          end
        end
        entries += visible;
        cleared_mark = entries + (after - visible);
      end

      // A stream error clears STREAM_ENABLE. The rest of the frame is
      // dropped, then the stream is set going again for the next job.
      if (SAMPLE_TOP && visible > 0 && entry_job.size() > 0 &&
          random_seen[entry_job[entry_job.size() - 1]].completion_data[63:56] ==
          8'(STATUS_STREAM_ERROR)) begin
        reg_expect(REG_CTRL, 0, 32'h2, "CTRL.STREAM_ENABLE after a stream error");
        ctrl_run = 32'h1;
        drop_all_expected = 1'b1;
        while (!src.idle()) begin
          @(posedge clk);
        end
        enable_stream();
        reg_write(REG_CTRL, ctrl_run);
      end

      // Pop the entries whose hold has expired
      if (entries - popped == int'(cq_size) && !queue_was_full) begin
        queue_full_seen++;
      end
      queue_was_full = entries - popped == int'(cq_size);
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

    // The frame of a job that failed early is dropped at the source's pace,
    // which can take longer than the job
    if (SAMPLE_TOP) begin
      longint limit;
      limit = cycle + 4 * longint'(src.pending()) + 10000;
      while (!src.idle() && !src.held() && cycle < limit) begin
        @(posedge clk);
      end
    end
    random_close_load();
    random_on = 1'b0;
    reg_expect(REG_STATUS, 32'h0001_0000, 32'h0001_0001, "STATUS at the end of the stream");
    reg_expect(REG_RING_HEAD, 32'(ring_pointer(ring_tail % (2 * ring_size), ring_size)),
               32'h1_ffff, "RING_HEAD at the end of the stream");
    check_contexts_empty();
    if (random_fetches != jobs.size()) begin
      fail($sformatf("%0d descriptor fetches for %0d jobs", random_fetches, jobs.size()));
    end
    random_check_order();

    overlaps = 0;
    for (int i = 1; i < jobs.size(); i++) begin
      if (random_seen[i].fetch >= 0 && random_seen[i - 1].released >= 0 &&
          random_seen[i].fetch < random_seen[i - 1].released) begin
        overlaps++;
      end
    end
    kinds = "";
    foreach (random_planted[kind]) begin
      kinds = {kinds, $sformatf(" planted_%s=%0d hit_%s=%0d", kind, random_planted[kind], kind,
                                kind == "completion" ? random_halts :
                                random_kind_count.exists(kind) ? random_kind_count[kind] : 0)};
    end
    $display("MEASURE random_stream %s %s%s",
             $sformatf("jobs=%0d ok=%0d param=%0d bus=%0d aborted=%0d stream=%0d halted=%0d stopped=%0d",
                       jobs.size(), random_status_count[STATUS_OK],
                       random_status_count[STATUS_PARAM_ERROR],
                       random_status_count[STATUS_BUS_ERROR],
                       random_status_count[STATUS_ABORTED],
                       random_status_count[STATUS_STREAM_ERROR], random_halts, random_stopped),
             $sformatf("aborts_live=%0d aborts_stale=%0d loads=%0d reloads_after_failure=%0d set_waits=%0d fetches_beside=%0d order_pairs=%0d queue_full_seen=%0d fetched_before_previous_done=%0d cycles=%0d",
                       random_aborts_live, random_aborts_stale, random_loads.size(),
                       random_reload_after_failure, random_set_waits, random_fetch_beside,
                       random_order_pairs, queue_full_seen, overlaps, cycle),
             kinds);
    if (stream_window > 1 && overlaps == 0) begin
      fail("no job of the stream was fetched while the one before it ran");
    end
  endtask
