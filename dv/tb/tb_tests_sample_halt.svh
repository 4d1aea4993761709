// Halts beside a running job of the sample top (included inside tb_top)

  // Completion writes on the bus, paired with their first data beat
  logic [1:0]   halt_aw_ids[$];
  logic [127:0] halt_w_first[$];
  bit           halt_w_inside = 1'b0;
  logic [16:0]  halt_issued_pointers[$];
  logic [16:0]  halt_failed_pointer = '0;
  longint       halt_error_cycle = -1;
  int           halt_error_count = 0;

  // Beats taken and refused, frame by frame in stream order
  int     halt_frame_beats[$];
  longint halt_frame_first_cycle[$];
  bit     halt_frame_open = 1'b0;
  int     halt_stopped_frame = -1;
  int     halt_beats_at_error = -1;
  int     halt_tlasts_at_error = -1;
  longint halt_last_beat_cycle = -1;
  longint halt_last_beat_at_error = -1;
  bit     halt_watch = 1'b0;
  int     halt_beats_watched = 0;
  int     halt_refused_watched = 0;
  int     halt_beats_before_halt = 0;
  int     halt_refused_before_halt = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      halt_aw_ids.delete();
      halt_w_first.delete();
      halt_w_inside = 1'b0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        halt_aw_ids.push_back(axi_awid);
      end
      if (axi_wvalid && axi_wready) begin
        if (!halt_w_inside) begin
          halt_w_first.push_back(axi_wdata);
        end
        halt_w_inside = !axi_wlast;
      end
      while (halt_aw_ids.size() > 0 && halt_w_first.size() > 0) begin
        logic [1:0]   id;
        logic [127:0] data;
        id = halt_aw_ids.pop_front();
        data = halt_w_first.pop_front();
        if (id == 2'(WR_COMPLETION)) begin
          halt_issued_pointers.push_back(data[48:32]);
        end
      end

      // Completion responses of one ID return in the order of their addresses
      if (axi_bvalid && axi_bready && axi_bid == 2'(WR_COMPLETION) &&
          axi_bresp != AXI_RESP_OKAY) begin
        halt_error_count++;
        if (halt_error_cycle < 0) begin
          halt_error_cycle = cycle;
          halt_failed_pointer = halt_issued_pointers.size() > 0 ? halt_issued_pointers[0] : '1;
          halt_tlasts_at_error = halt_frame_beats.size() - int'(halt_frame_open);
          halt_beats_at_error = halt_stopped_frame >= 0 &&
                                halt_stopped_frame < halt_frame_beats.size() ?
                                halt_frame_beats[halt_stopped_frame] : 0;
          halt_last_beat_at_error = halt_last_beat_cycle;
        end
      end
      if (axi_bvalid && axi_bready && axi_bid == 2'(WR_COMPLETION) &&
          halt_issued_pointers.size() > 0) begin
        void'(halt_issued_pointers.pop_front());
      end

      // Beats of the stopped job's frame and cycles in which one waits
      if (smp_tvalid && !smp_tready && halt_stopped_frame >= 0 &&
          halt_frame_beats.size() - int'(halt_frame_open) == halt_stopped_frame) begin
        if (halt_watch) begin
          halt_refused_watched++;
        end else if (halt_error_cycle >= 0) begin
          halt_refused_before_halt++;
        end
      end
    end
    if (smp_tvalid && smp_tready) begin
      if (!halt_frame_open) begin
        halt_frame_beats.push_back(0);
        halt_frame_first_cycle.push_back(cycle);
      end
      halt_frame_beats[halt_frame_beats.size() - 1]++;
      if (halt_frame_beats.size() - 1 == halt_stopped_frame) begin
        halt_last_beat_cycle = cycle;
        if (halt_watch) begin
          halt_beats_watched++;
        end else if (halt_error_cycle >= 0) begin
          halt_beats_before_halt++;
        end
      end
      halt_frame_open = !smp_tlast;
    end
  end

  task automatic halt_expect_status(logic [31:0] expected, string what);
    reg_expect(REG_STATUS, expected, 32'h0003_00f3, what);
  endtask

  // Every present Σ_y wordline of a job written exactly once, with the
  // model's values
  function automatic void halt_check_sigma_y(int index, string name);
    int count;
    for (int w = 0; w < int'(HALF); w++) begin
      count = sample_sy_counts.exists(index) ? sample_sy_counts[index][w] : 0;
      if (count != (w < sample_wordlines(index) ? 1 : 0)) begin
        fail($sformatf("%s: Σ_y wordline %0d written %0d times", name, w, count));
      end
    end
    if (sample_sy_values.exists(index) && sample_sy_values[index] != 0) begin
      errors += sample_sy_values[index];
      $error("tb_top: %s has %0d Σ_y values unlike the model's triangle:%s", name,
             sample_sy_values[index], sample_sy_reports[index]);
    end
  endfunction

  // Job A runs in context 0 and job B in context 1, with job C and any
  // further jobs queued behind them. One of A and B takes an error response
  // on its completion write while the other is at HALT_OTHER: before_frame
  // (its frame held by the source before the first beat), in_frame (held
  // HOLD_BEATS beats into it), flowing (the source streams with its gaps) or
  // sweep. HALT_FAIL=a fails job A's completion, b job B's, which needs A
  // sweeping.
  // HALT_LEAD=1 puts a short job ahead, so that A lands in context 1 and B
  // in context 0. Both contexts must halt, the stopped job's frame must be
  // dropped through its tlast while the block is halted, and after the
  // clear the queued jobs must run bit-exact on the frames that follow, one
  // of them in the stopped job's context.
  task automatic test_sample_halt_other();
    int lead;
    int a;
    int b;
    int c;
    int failing;
    int stopped;
    int context_a;
    int context_stopped;
    int after;
    bit reused;
    int hold_beats;
    int frame_beats;
    int fetches;
    string failing_name;
    string state;
    longint base;
    longint frame_start;
    longint limit;
    longint halted_at;
    longint resumed_at;
    logic [31:0] last_before[3];
    logic [31:0] value;
    bit done;
    bit held;

    lead = arg_int("HALT_LEAD", 0) != 0 ? 1 : 0;
    failing_name = arg_str("HALT_FAIL", "a");
    state = arg_str("HALT_OTHER", "in_frame");
    a = lead;
    b = lead + 1;
    c = lead + 2;
    failing = failing_name == "a" ? a : b;
    stopped = failing == a ? b : a;
    context_a = lead;
    context_stopped = stopped == a ? lead : 1 - lead;
    sample_begin();
    set_budget(2);
    if (CONTEXTS == 1 || jobs.size() < lead + 3) begin
      fail("the halt test needs two contexts and jobs A, B and C, after the lead job if any");
      return;
    end
    if (failing == b && (lead != 0 || state != "sweep")) begin
      fail("job B's completion can fail only while job A sweeps, with no lead job");
      return;
    end
    if (state != "before_frame" && state != "in_frame" && state != "flowing" &&
        state != "sweep") begin
      fail({"unknown HALT_OTHER ", state});
      return;
    end

    // Source and error plan
    base = src.beats_sent;
    frame_start = base + sample_beats_before(stopped);
    frame_beats = jobs[stopped].frame_beats;
    hold_beats = arg_int("HOLD_BEATS", frame_beats / 2);
    halt_stopped_frame = stopped;
    held = state == "before_frame" || state == "in_frame";
    if (state == "before_frame") begin
      src.hold_at_beat = frame_start;
    end else if (state == "in_frame") begin
      src.hold_at_beat = frame_start + longint'(hold_beats);
    end
    mem.fail_write_burst(WR_COMPLETION, lead, AXI_RESP_SLVERR);
    for (int i = 0; i < jobs.size(); i++) begin
      sample_submit(i);
      if (jobs[i].frame_last != longint'(i + 1)) begin
        fail($sformatf("job %0d has frame %0d of the stream, expected %0d", i,
                       jobs[i].frame_last, i + 1));
      end
    end
    if (lead != 0) begin
      sample_wait_job(0, 0, done);
    end
    reg_read(REG_LAST_CYCLES, last_before[0]);
    reg_read(REG_LAST_UPDATES, last_before[1]);
    reg_read(REG_LAST_SWEEPS, last_before[2]);

    // The failing completion
    limit = cycle + 4 * (job_budget(jobs[a]) + job_budget(jobs[b]));
    while (halt_error_cycle < 0 && cycle < limit) begin
      sample_poll();
      repeat (16) @(posedge clk);
    end
    if (halt_error_cycle < 0) begin
      fail("no completion write took its error response");
      return;
    end
    $display("MEASURE halt_landed state=%s failing=%0d stopped=%0d error_cycle=%0d beats_of_stopped_frame=%0d of %0d tlasts=%0d last_beat=%0d stopped_sweeps_from=%0d",
             state, failing, stopped, halt_error_cycle, halt_beats_at_error, frame_beats,
             halt_tlasts_at_error, halt_last_beat_at_error,
             sample_sweep_start.exists(stopped) ? sample_sweep_start[stopped] : -1);
    if (halt_failed_pointer != ring_pointer(failing % (2 * ring_size), ring_size)) begin
      fail($sformatf("the failed completion names ring pointer %h, expected job %0d's",
                     halt_failed_pointer, failing));
    end

    // The stopped job was where the test meant it
    case (state)
      "before_frame": begin
        if (halt_beats_at_error != 0) begin
          fail($sformatf("%0d beats of the stopped job's frame taken before the halt, expected none",
                         halt_beats_at_error));
        end
      end
      "in_frame", "flowing": begin
        if (halt_beats_at_error <= 0 || halt_beats_at_error >= frame_beats) begin
          fail($sformatf("the stopped job had %0d of its %0d beats when the halt came, expected a frame in progress",
                         halt_beats_at_error, frame_beats));
        end
        if (state == "flowing" && halt_error_cycle - halt_last_beat_at_error > 64) begin
          fail($sformatf("no beat of the stopped job's frame in the %0d cycles before the halt",
                         halt_error_cycle - halt_last_beat_at_error));
        end
      end
      default: begin
        if (halt_beats_at_error != frame_beats || !sample_sweep_start.exists(stopped) ||
            sample_sweep_start[stopped] >= halt_error_cycle) begin
          fail("the stopped job was not sweeping when the halt came");
        end
      end
    endcase

    // Both contexts halt once the transfers have drained
    limit = cycle + 20000;
    do begin
      repeat (4) @(posedge clk);
      reg_read(REG_STATUS, value);
    end while (!value[1] && cycle < limit);
    halted_at = cycle;
    halt_watch = 1'b1;
    if (!value[1]) begin
      fail($sformatf("STATUS.HALTED not set within 20000 cycles of the error response: %h", value));
      return;
    end
    begin
      logic [31:0] error_value;
      logic [31:0] int_status;
      reg_read(REG_ERROR, error_value);
      reg_read(REG_INT_STATUS, int_status);
      $display("MEASURE halt_drain error=%0d halted_seen=%0d ERROR=%h INT_STATUS=%h",
               halt_error_cycle, halted_at, error_value, int_status);
    end
    fetches = sample_fetch_cycles.size();
    if (fetches != lead + 2) begin
      fail($sformatf("%0d descriptors fetched at the halt, expected %0d", fetches, lead + 2));
    end
    if (fetches > 0 && sample_fetch_cycles[fetches - 1] > halt_error_cycle) begin
      fail("descriptor read after the completion's error response");
    end

    // Registers of the halt
    halt_expect_status(32'h0000_0092, "STATUS halted, job C queued");
    reg_expect(REG_ERROR, 32'h01, 32'h1f, "ERROR after the halt");
    reg_expect(REG_INT_STATUS, 32'h2, 32'h2, "INT_STATUS.ERROR after the halt");
    reg_expect(REG_CTRL, 32'h2, 32'h3, "CTRL after the halt, STREAM_ENABLE kept");
    reg_expect(REG_RING_HEAD, 32'(ring_pointer(lead + 2, ring_size)), 32'h1_ffff,
               "RING_HEAD with jobs A and B consumed");
    reg_expect(REG_RING_TAIL, 32'(ring_pointer(jobs.size(), ring_size)), 32'h1_ffff,
               "RING_TAIL");
    reg_expect(REG_CQ_TAIL, 32'(ring_pointer(lead, cq_size)), 32'h1_ffff,
               "CQ_TAIL after the failed completion write");
    reg_expect(REG_JOB_TAG, jobs[b].tag, '1, "JOB_TAG of job B, checked last");
    reg_expect(REG_LAST_CYCLES, last_before[0], '1, "LAST_CYCLES across the halt");
    reg_expect(REG_LAST_UPDATES, last_before[1], '1, "LAST_UPDATES across the halt");
    reg_expect(REG_LAST_SWEEPS, last_before[2], '1, "LAST_SWEEPS across the halt");
    for (int k = 0; k < int'(CONTEXTS); k++) begin
      int held_job;
      held_job = k == context_a ? a : b;
      reg_expect(ctx_reg(k, BANK_STATUS), 32'h90, 32'hf0,
                 $sformatf("CTX_STATUS.PHASE of context %0d after the halt", k));
      reg_expect(ctx_reg(k, BANK_JOB_INDEX),
                 32'(ring_pointer(held_job % (2 * ring_size), ring_size)), 32'h1_ffff,
                 $sformatf("CTX_JOB_INDEX of context %0d, job %0d", k, held_job));
      reg_read(ctx_reg(k, BANK_STATUS), value);
      $display("MEASURE halt_context context=%0d status=%h", k, value);
    end
    if (irq !== 1'b1) begin
      fail("irq low after the halt");
    end
    if (mem.wr_bursts[WR_COMPLETION] != longint'(lead + 1) || halt_error_count != 1) begin
      fail($sformatf("%0d completion writes and %0d error responses at the halt, expected %0d and 1",
                     mem.wr_bursts[WR_COMPLETION], halt_error_count, lead + 1));
    end
    if (mem.pending_reads() != 0 || mem.pending_writes() != 0) begin
      fail("transfers outstanding while halted");
    end

    // The stopped job's entry is a drop at the head of the queue, so
    // smp_tready is high with the source held. No job fills, so the source's
    // two clocks stay stopped, and the dropped tlast ticks the front end's
    // once. A job that had its tlast owes nothing, and job C has no entry.
    if (held) begin
      repeat (32) @(posedge clk);
      source_edges_start();
      expect_ready(1'b1, 64, "halted with the stopped job's frame owed");
      source_edges_check("halted with a frame owed", 0, 0);
      source_edges_start();
      src.hold = 1'b0;
      src.hold_at_beat = -1;
    end
    if (state != "sweep") begin
      limit = cycle + 4 * longint'(frame_beats) + 2000;
      while (halt_frame_beats.size() - int'(halt_frame_open) <= halt_stopped_frame &&
             cycle < limit) begin
        @(posedge clk);
      end
    end
    if (held) begin
      repeat (4) @(posedge clk);
      source_edges_check("frame dropped while halted", 1, 0);
    end
    $display("MEASURE halt_drop frame_beats=%0d before_error=%0d error_to_halt=%0d after_halt=%0d refused_error_to_halt=%0d refused_after_halt=%0d taken=%0d",
             frame_beats, halt_beats_at_error, halt_beats_before_halt, halt_beats_watched,
             halt_refused_before_halt, halt_refused_watched,
             halt_stopped_frame < halt_frame_beats.size() ?
                 halt_frame_beats[halt_stopped_frame] : 0);
    if (halt_frame_beats.size() - int'(halt_frame_open) <= halt_stopped_frame) begin
      fail($sformatf("the stopped job's frame was not taken while halted: %0d of %0d beats",
                     halt_stopped_frame < halt_frame_beats.size() ?
                         halt_frame_beats[halt_stopped_frame] : 0, frame_beats));
    end else if (halt_frame_beats[halt_stopped_frame] != frame_beats) begin
      fail($sformatf("the stopped job's frame ended after %0d beats, it has %0d",
                     halt_frame_beats[halt_stopped_frame], frame_beats));
    end
    if (halt_refused_watched != 0) begin
      fail($sformatf("smp_tready low in %0d cycles with a beat of the dropped frame offered while halted",
                     halt_refused_watched));
    end
    halt_watch = 1'b0;
    limit = cycle + 200;
    while (!src.tvalid && cycle < limit) begin
      @(posedge clk);
    end
    if (!src.tvalid) begin
      fail("job C's first beat not offered while halted");
    end
    repeat (32) @(posedge clk);
    source_edges_start();
    expect_ready(1'b0, 200, "halted, nothing owed and job C not fetched");
    source_edges_check("halted with nothing owed", 0, 0);
    if (halt_frame_beats.size() != c || halt_frame_open) begin
      fail("a beat of job C's frame taken while halted");
    end

    // The clear acts once STATUS.HALTED is 1; no fetch until CTRL.ENABLE
    reg_write(REG_ERROR, 32'h1);
    reg_expect(REG_ERROR, 0, 32'h1f, "ERROR after the clear");
    halt_expect_status(32'h0000_0000, "STATUS after the clear, before CTRL.ENABLE");
    reg_write(REG_INT_STATUS, 32'h3);
    reg_expect(REG_INT_STATUS, 0, 32'h3, "INT_STATUS after its clear");
    if (irq !== 1'b0) begin
      fail("irq high with INT_STATUS clear");
    end
    expect_ready(1'b0, 200, "halt cleared, CTRL.ENABLE still 0");
    if (sample_fetch_cycles.size() != fetches) begin
      fail("descriptor fetched before CTRL.ENABLE was set again");
    end
    resumed_at = cycle;
    reg_write(REG_CTRL, ctrl_run);

    // The queued jobs from RING_HEAD, each on its own frame after the
    // dropped one, their entries from the queue slot that failed
    after = jobs.size() - c;
    for (int j = c; j < jobs.size(); j++) begin
      sample_wait_job(j, 4 * job_budget(jobs[j]), done);
      if (!done) begin
        fail($sformatf("job %0d not complete within %0d cycles", j, 4 * job_budget(jobs[j])));
        return;
      end
    end
    repeat (200) @(posedge clk);
    sample_poll();
    if (sample_fetch_cycles.size() != fetches + after) begin
      fail($sformatf("%0d descriptors fetched after the resume, expected %0d",
                     sample_fetch_cycles.size() - fetches, after));
      return;
    end
    if (halt_frame_beats.size() != jobs.size() || halt_frame_open) begin
      fail($sformatf("%0d frames taken by the end, expected %0d", halt_frame_beats.size(),
                     jobs.size()));
      return;
    end
    reused = 1'b0;
    for (int j = c; j < jobs.size(); j++) begin
      int context_index;
      context_index = sample_sy_context.exists(j) ? sample_sy_context[j] : -1;
      reused |= context_index == context_stopped;
      $display("MEASURE halt_resume job=%0d context=%0d resumed=%0d fetch=%0d first_beat=%0d beats=%0d",
               j, context_index, resumed_at, sample_fetch_cycles[fetches + j - c],
               halt_frame_first_cycle[j], halt_frame_beats[j]);
      if (halt_frame_first_cycle[j] <= sample_fetch_cycles[fetches + j - c]) begin
        fail($sformatf("job %0d's frame began before job %0d was fetched", j, j));
      end
      if (halt_frame_beats[j] != jobs[j].frame_beats) begin
        fail($sformatf("frame %0d has %0d beats, job %0d's has %0d", j + 1, halt_frame_beats[j],
                       j, jobs[j].frame_beats));
      end
    end
    if (!reused) begin
      fail($sformatf("no job after the halt ran in context %0d, where the stopped job was",
                     context_stopped));
    end
    if (sample_status.exists(a) || sample_status.exists(b)) begin
      fail("a completion entry for job A or job B");
    end
    reg_expect(REG_CQ_TAIL, 32'(ring_pointer(lead + after, cq_size)), 32'h1_ffff,
               "CQ_TAIL at the end");
    reg_expect(REG_RING_HEAD, 32'(ring_pointer(jobs.size(), ring_size)), 32'h1_ffff,
               "RING_HEAD at the end");
    if (mem.wr_bursts[WR_COMPLETION] != longint'(lead + 1 + after)) begin
      fail($sformatf("%0d completion writes, expected %0d", mem.wr_bursts[WR_COMPLETION],
                     lead + 1 + after));
    end
    if (after == 1) begin
      check_job_registers(c);
    end

    // Σ_y of the two halted jobs: complete for one that reached its sweeps,
    // none for a job stopped before its tlast
    if (sample_sy_context.exists(a) && sample_sy_context[a] != context_a) begin
      fail($sformatf("job A wrote Σ_y in context %0d, expected %0d", sample_sy_context[a],
                     context_a));
    end
    halt_check_sigma_y(failing, $sformatf("job %0d, whose completion failed", failing));
    if (state == "sweep") begin
      halt_check_sigma_y(stopped, $sformatf("job %0d, stopped in its sweeps", stopped));
    end else if (sample_sy_counts.exists(stopped)) begin
      fail($sformatf("job %0d wrote Σ_y, although it was stopped before its tlast", stopped));
    end
    jobs[a].pending = 1'b0;
    jobs[b].pending = 1'b0;
    lost = 2;
    check_contexts_empty();
    sample_finish();
  endtask

  task automatic run_sample_halt_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "sample_halt_other": test_sample_halt_other();
      default:             known = 1'b0;
    endcase
  endtask
