// More two-context tests of tb_top (included inside the module)

  // Signature reads on the bus
  longint      sig_ar_cycles[$];
  logic [31:0] sig_ar_addrs[$];
  int          sig_ar_beats[$];
  longint      sig_error_cycle = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (axi_arvalid && axi_arready && axi_arid == 2'(RD_SIG)) begin
        sig_ar_cycles.push_back(cycle);
        sig_ar_addrs.push_back(axi_araddr);
        sig_ar_beats.push_back(int'(axi_arlen) + 1);
      end
      if (axi_rvalid && axi_rready && axi_rid == 2'(RD_SIG) && axi_rresp != AXI_RESP_OKAY &&
          sig_error_cycle < 0) begin
        sig_error_cycle = cycle;
      end
    end
  end

  // Both contexts show their sweeps at one time, polled through the banks
  task automatic wait_both_sweeping(int older, output bit seen);
    logic [31:0] status[2];
    seen = 1'b0;
    if (!ctx_regs_present) begin
      return;
    end
    while (activity[older].completion_response < 0) begin
      for (int c = 0; c < 2; c++) begin
        reg_read(ctx_reg(c, BANK_STATUS), status[c]);
      end
      if (status[0][0] && status[1][0] && status[0][7:4] == 4'(PHASE_SWEEP) &&
          status[1][7:4] == 4'(PHASE_SWEEP)) begin
        seen = 1'b1;
        return;
      end
      repeat (16) @(posedge clk);
    end
  endtask

  // Two jobs on one set queued together, checked from the ports and
  // registers alone, so that a netlist can run it
  task automatic test_ctx_port_pair();
    bit both;
    set_budget(1);
    ctx_begin();
    if (jobs.size() != 2) begin
      fail("the port-level pair needs exactly two jobs");
      return;
    end
    submit_jobs(0, 2);
    wait_both_sweeping(0, both);
    $display("MEASURE port_pair both_sweeping=%0d cycle=%0d", both, cycle);
    if (CONTEXTS > 1) begin
      if (!both) begin
        fail("the two contexts never showed their sweeps at one time");
      end else begin
        check_contexts_running(0, 1);
      end
    end
    collect_all(2);
    check_order();
    check_overlap(0, 1);
    check_signature_loads();
    check_contexts_empty();
  endtask

  // Job 0 loads the set and job 1, on the same set, waits on that load. Job
  // 0's load then fails on a signature read, and nothing else is queued, so
  // job 1 can only complete by loading the set itself. The signature data
  // are held until job 1 shows its load phase, so that the error cannot come
  // before job 1 relies on the load. In the sample top the source stops in
  // job 0's frame (HOLD_BEAT) and goes on in the cycle after the error
  // response, so the rest of that frame is offered while job 0 drains. With
  // DROP_BEFORE_END the rest must be dropped before job 0's completion write.
  task automatic test_ctx_sig_retry();
    int loader;
    int waiter;
    int skip;
    int hold_beat;
    int first_retry;
    int beats_before;
    int beats_after;
    int users;
    longint frame_beats_at_error;
    longint frame_tlast;
    longint start;
    bit covered[$];
    bit double_read;
    logic [31:0] shape;
    logic [31:0] resident_tag;
    skip = arg_int("ERR_SKIP", 2);
    hold_beat = arg_int("HOLD_BEAT", -1);
    set_budget(2);
    ctx_begin();
    if (jobs.size() != 2 || CONTEXTS == 1) begin
      fail("the signature retry needs two jobs and two contexts");
      return;
    end
    sig_ar_cycles.delete();
    sig_ar_addrs.delete();
    sig_ar_beats.delete();
    sig_error_cycle = -1;
    mem.rd_hold[RD_SIG] = 1'b1;
    if (SAMPLE_TOP) begin
      src.hold_at_beat = src.beats_sent + (hold_beat >= 0 ? hold_beat : jobs[0].frame_beats / 2);
    end
    start = cycle;
    submit_jobs(0, 2);

    wait_context_phase(1, PHASE_LOAD, waiter, 200000);
    find_context(jobs[0].completion[48:32], loader);
    $display("tb_top: job 0 in context %0d, job 1 waits in context %0d, cycle %0d", loader,
             waiter, cycle);
    if (loader != 0 || waiter != 1) begin
      fail($sformatf("jobs 0 and 1 in contexts %0d and %0d, expected 0 and 1", loader, waiter));
    end
    reg_read(REG_SIG_SHAPE, shape);
    if (shape[31]) begin
      fail("SIG_SHAPE.VALID set before the load has ended");
    end

    if (SAMPLE_TOP) begin
      while (!src.held() && cycle < start + 200000) begin
        @(posedge clk);
      end
      if (!src.held()) begin
        fail("the source never reached its hold in job 0's frame");
      end
    end

    mem.fail_read_burst(RD_SIG, skip, AXI_RESP_SLVERR);
    jobs[0].forced_status = 8'(STATUS_BUS_ERROR);
    mem.rd_hold[RD_SIG] = 1'b0;
    while (sig_error_cycle < 0 && activity[0].completion_response < 0) begin
      @(posedge clk);
    end
    frame_beats_at_error = src.beats_sent;
    if (sig_error_cycle < 0) begin
      fail("job 0 completed without the planned signature error");
    end
    if (SAMPLE_TOP) begin
      src.hold_at_beat = -1;
      src.hold = 1'b0;
    end
    collect_all(2);
    check_order();

    // The rest of job 0's frame is dropped while job 0 drains
    if (SAMPLE_TOP) begin
      frame_tlast = (jobs[0].frame_last > 0 && tlast_cycles.size() >= jobs[0].frame_last) ?
          tlast_cycles[jobs[0].frame_last - 1] : -1;
      $display("MEASURE sig_retry_drop resume=%0d frame_tlast=%0d completion_issue=%0d",
               sig_error_cycle + 1, frame_tlast, activity[0].completion_issue);
      if (frame_tlast < 0) begin
        fail("the tlast of job 0's frame was never taken");
      end else if (arg_int("DROP_BEFORE_END", 0) != 0 &&
                   (activity[0].completion_issue < 0 ||
                    frame_tlast >= activity[0].completion_issue)) begin
        fail($sformatf("job 0's frame ended in cycle %0d, not before its completion write in %0d",
                       frame_tlast, activity[0].completion_issue));
      end
    end

    // Job 0's reads up to the cycle after the error, job 1's reload after it
    users = jobs[1].num_users;
    covered.delete();
    for (int i = 0; i < 2 * users; i++) begin
      covered.push_back(1'b0);
    end
    double_read = 1'b0;
    beats_before = 0;
    beats_after = 0;
    first_retry = -1;
    foreach (sig_ar_cycles[i]) begin
      if (sig_error_cycle < 0 || sig_ar_cycles[i] <= sig_error_cycle + 1) begin
        beats_before += sig_ar_beats[i];
        continue;
      end
      if (first_retry < 0) begin
        first_retry = i;
      end
      beats_after += sig_ar_beats[i];
      for (int beat = 0; beat < sig_ar_beats[i]; beat++) begin
        longint offset;
        offset = (longint'(sig_ar_addrs[i]) - longint'(jobs[1].sig_base)) / 16 + beat;
        if (offset < 0 || offset >= 2 * users) begin
          fail($sformatf("signature read at %h outside the set of job 1", sig_ar_addrs[i]));
        end else begin
          double_read |= covered[offset];
          covered[offset] = 1'b1;
        end
      end
    end
    $display("MEASURE sig_retry error_cycle=%0d beats_before=%0d beats_after=%0d expected_after=%0d first_retry=%0d frame_beats_taken=%0d",
             sig_error_cycle, beats_before, beats_after, 2 * users,
             first_retry < 0 ? -1 : sig_ar_cycles[first_retry], SAMPLE_TOP ? frame_beats_at_error : -1);
    if (beats_before >= 2 * users) begin
      fail("job 0 read the whole set before its error, so job 1 never waited on a failed load");
    end
    if (beats_after != 2 * users || double_read) begin
      fail($sformatf("%0d signature beats read after the error, expected the %0d of one load",
                     beats_after, 2 * users));
    end
    foreach (covered[i]) begin
      if (!covered[i]) begin
        fail($sformatf("signature beat %0d of the set not read again after the error", i));
        break;
      end
    end
    if (SAMPLE_TOP && frame_beats_at_error >= longint'(jobs[0].frame_beats)) begin
      fail("job 0 took its whole frame before its error, so no rest of it was dropped");
    end
    reg_read(REG_SIG_SHAPE, shape);
    reg_read(REG_SIG_TAG, resident_tag);
    if (!shape[31] || shape[15:0] != 16'(users) || shape[23:16] != 8'(jobs[1].sig_len) ||
        resident_tag != jobs[1].sig_tag) begin
      fail($sformatf("SIG_SHAPE %h and SIG_TAG %h after the reload, expected job 1's set",
                     shape, resident_tag));
    end
    check_contexts_empty();
  endtask

`ifndef DMN_TB_NO_PROBES
  // Σ⁻¹ accesses of each context, update by update. An update of a context
  // runs from the first read of wordline 0 by its fused pass to the next
  // one, and every read and write of that context in between is its own.
  wire [CTX_W-1:0] probe_si_write_ctx = dut.u_core.u_engine.tok[dut.u_core.u_engine.ST_TERM].ctx;

  bit ctx_access_on = 1'b0;
  int ctx_access_wordlines = W_MAX;
  int ctx_access_update[2];
  int ctx_access_reads[2][W_MAX];
  int ctx_access_writes[2][W_MAX];
  int ctx_access_mode_reads[2][8];
  int ctx_access_stray[2];
  int ctx_access_faults[2];
  int ctx_access_mismatches[2];
  int ctx_access_with_writes[2];
  int ctx_access_expected_writes[2];
  int ctx_access_write_total[2];
  int ctx_access_read_total[2];
  int ctx_access_reads_min[2];
  int ctx_access_reads_max[2];
  bit ctx_access_expected[2][$];
  longint ctx_access_starts[2][$];

  // Updates whose fused pass must write, from the model's trace of a job:
  // update u + 1 applies the term that update u leaves, which is non-zero
  // when u was not rejected and its g is non-zero
  function automatic void read_pending_terms(int index);
    int fd;
    string line;
    string words[$];
    string g_value;
    bit pending;
    ctx_access_expected[index].delete();
    fd = $fopen({jobs[index].dir, "/trace.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", jobs[index].dir, "/trace.txt"});
      return;
    end
    pending = 1'b0;
    while ($fgets(line, fd) > 0) begin
      string word;
      bit g_zero;
      if (line.len() == 0 || line[0] == "#") begin
        continue;
      end
      words.delete();
      word = "";
      for (int i = 0; i < line.len(); i++) begin
        if (line[i] == " " || line[i] == "\n" || line[i] == 8'd13 || line[i] == "\t") begin
          if (word.len() > 0) begin
            words.push_back(word);
          end
          word = "";
        end else begin
          word = {word, line.substr(i, i)};
        end
      end
      if (word.len() > 0) begin
        words.push_back(word);
      end
      if (words.size() == 0) begin
        continue;
      end
      if (words.size() < 11) begin
        fail($sformatf("trace line of job %0d with %0d fields: %s", index, words.size(), line));
        break;
      end
      ctx_access_expected[index].push_back(pending);
      g_value = words[7];
      g_zero = 1'b1;
      for (int i = 0; i < g_value.len(); i++) begin
        if (g_value[i] != "0" && g_value[i] != "-") begin
          g_zero = 1'b0;
        end
      end
      pending = !g_zero && words[10] == "-";
    end
    $fclose(fd);
  endfunction

  function automatic void ctx_access_close(int c);
    int writes;
    int reads;
    bit expected;
    int update;
    update = ctx_access_update[c];
    writes = 0;
    reads = 0;
    for (int w = 0; w < W_MAX; w++) begin
      if (w < ctx_access_wordlines && ctx_access_reads[c][w] != 1 ||
          w >= ctx_access_wordlines && ctx_access_reads[c][w] != 0) begin
        if (ctx_access_faults[c] < 5) begin
          $error("tb_top: context %0d update %0d read wordline %0d %0d times", c, update, w,
                 ctx_access_reads[c][w]);
        end
        ctx_access_faults[c]++;
      end
      if (ctx_access_writes[c][w] > 1 || w >= ctx_access_wordlines && ctx_access_writes[c][w] != 0) begin
        if (ctx_access_faults[c] < 5) begin
          $error("tb_top: context %0d update %0d wrote wordline %0d %0d times", c, update, w,
                 ctx_access_writes[c][w]);
        end
        ctx_access_faults[c]++;
      end
      reads += ctx_access_reads[c][w];
      writes += ctx_access_writes[c][w];
      ctx_access_reads[c][w] = 0;
      ctx_access_writes[c][w] = 0;
    end
    ctx_access_read_total[c] += reads;
    ctx_access_write_total[c] += writes;
    ctx_access_reads_min[c] = reads < ctx_access_reads_min[c] ? reads : ctx_access_reads_min[c];
    ctx_access_reads_max[c] = reads > ctx_access_reads_max[c] ? reads : ctx_access_reads_max[c];
    if (writes != 0 && writes != ctx_access_wordlines) begin
      if (ctx_access_faults[c] < 5) begin
        $error("tb_top: context %0d update %0d wrote %0d of %0d wordlines", c, update, writes,
               ctx_access_wordlines);
      end
      ctx_access_faults[c]++;
    end
    if (writes != 0) begin
      ctx_access_with_writes[c]++;
    end
    expected = update < ctx_access_expected[c].size() ? ctx_access_expected[c][update] : 1'b0;
    if (expected) begin
      ctx_access_expected_writes[c]++;
    end
    if ((writes != 0) != expected) begin
      if (ctx_access_mismatches[c] < 5) begin
        $error("tb_top: context %0d update %0d %s Σ⁻¹, the model %s a rank-1 term for it", c,
               update, writes != 0 ? "wrote" : "did not write", expected ? "has" : "has no");
      end
      ctx_access_mismatches[c]++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && ctx_access_on && CONTEXTS > 1) begin
      if (probe_si_read) begin
        int c;
        c = int'(probe_si_read_ctx);
        ctx_access_mode_reads[c][probe_si_read_mode]++;
        if (probe_si_read_mode == 3'(PASS_FUSED) && probe_si_read_wordline == 0) begin
          if (ctx_access_update[c] >= 0) begin
            ctx_access_close(c);
          end
          ctx_access_update[c]++;
          ctx_access_starts[c].push_back(cycle);
        end
        if (ctx_access_update[c] < 0) begin
          ctx_access_stray[c]++;
        end else begin
          ctx_access_reads[c][probe_si_read_wordline]++;
        end
      end
      if (probe_si_write) begin
        int c;
        c = int'(probe_si_write_ctx);
        if (ctx_access_update[c] < 0) begin
          ctx_access_stray[c]++;
        end else begin
          ctx_access_writes[c][probe_si_write_wordline]++;
        end
      end
    end
  end

  // Σ⁻¹ storage from the memory's own widths: every bank's triangle in one
  // RAM with the bank in the top address bits
  task automatic check_sigma_inv_storage();
    longint word_bits;
    longint words;
    longint context_bits;
    longint full_bits;
    real share;
    word_bits = $bits(dut.u_core.u_engine.u_si_mem.g_ram_1r1w.u_ram.wr_data);
    words = longint'(1) << $bits(dut.u_core.u_engine.u_si_mem.g_ram_1r1w.u_ram.wr_addr);
    context_bits = words / NBANKS * word_bits;
    full_bits = longint'(L_MAX) * L_MAX * 2 * SI_W;
    share = 100.0 * context_bits / full_bits;
    $display("MEASURE sigma_inv_storage words=%0d word_bits=%0d context_bits=%0d full_matrix_bits=%0d percent=%0.1f",
             words, word_bits, context_bits, full_bits, share);
    if (words != longint'(NBANKS) * HALF) begin
      fail($sformatf("Σ⁻¹ RAM of %0d words for %0d banks of %0d wordlines", words, NBANKS,
                     HALF));
    end
    if (share > 55.0) begin
      fail($sformatf("each context's Σ⁻¹ takes %0.1f%% of the full matrix, target 55%%", share));
    end
  endtask

  // Two jobs at one L, queued together: every update of each context reads
  // each present wordline once, and writes them all exactly when the model
  // has a pending rank-1 term for that update of the job, never otherwise
  task automatic test_ctx_perf_access();
    set_budget(1);
    ctx_begin();
    if (CONTEXTS == 1 || jobs.size() != 2) begin
      fail("the per-context access count needs two contexts and two jobs");
      return;
    end
    if (jobs[0].sig_len != jobs[1].sig_len) begin
      fail("the two jobs must share L");
      return;
    end
    ctx_access_wordlines = jobs[0].sig_len < HALF ? jobs[0].sig_len : HALF;
    for (int c = 0; c < 2; c++) begin
      read_pending_terms(c);
      ctx_access_update[c] = -1;
      ctx_access_stray[c] = 0;
      ctx_access_faults[c] = 0;
      ctx_access_mismatches[c] = 0;
      ctx_access_with_writes[c] = 0;
      ctx_access_expected_writes[c] = 0;
      ctx_access_write_total[c] = 0;
      ctx_access_read_total[c] = 0;
      ctx_access_reads_min[c] = W_MAX + 1;
      ctx_access_reads_max[c] = 0;
      ctx_access_starts[c].delete();
      for (int mode = 0; mode < 8; mode++) begin
        ctx_access_mode_reads[c][mode] = 0;
      end
      for (int w = 0; w < W_MAX; w++) begin
        ctx_access_reads[c][w] = 0;
        ctx_access_writes[c][w] = 0;
      end
    end
    ctx_access_on = 1'b1;
    submit_jobs(0, 2);
    wait_activity(1, "sigma_y");
    check_contexts_running(0, 1);
    collect_all(2);
    ctx_access_on = 1'b0;
    check_overlap(0, 1);

    // Job c runs in context c
    for (int c = 0; c < 2; c++) begin
      if (ctx_access_update[c] >= 0) begin
        ctx_access_close(c);
      end
    end
    for (int c = 0; c < 2; c++) begin
      int updates;
      int beside;
      updates = ctx_access_update[c] + 1;
      beside = 0;
      for (int i = 0; i < ctx_access_starts[c].size(); i++) begin
        if (ctx_access_starts[1 - c].size() > 0 &&
            ctx_access_starts[c][i] > ctx_access_starts[1 - c][0] &&
            ctx_access_starts[c][i] < ctx_access_starts[1 - c][ctx_access_starts[1 - c].size() - 1]) begin
          beside++;
        end
      end
      $display("MEASURE sigma_inv_context_overlap context=%0d updates_while_other_sweeps=%0d", c,
               beside);
      if (beside == 0) begin
        fail($sformatf("no update of context %0d ran while the other context swept", c));
      end
      $display("MEASURE sigma_inv_context context=%0d job=%0d W=%0d updates=%0d model_updates=%0d reads_per_update=%0d..%0d with_writes=%0d expected_writes=%0d writes=%0d faults=%0d mismatches=%0d stray=%0d other_mode_reads=%0d",
               c, c, ctx_access_wordlines, updates, ctx_access_expected[c].size(), ctx_access_reads_min[c],
               ctx_access_reads_max[c], ctx_access_with_writes[c], ctx_access_expected_writes[c],
               ctx_access_write_total[c], ctx_access_faults[c], ctx_access_mismatches[c], ctx_access_stray[c],
               ctx_access_read_total[c] - ctx_access_mode_reads[c][PASS_FUSED]);
      if (updates != jobs[c].num_users * jobs[c].sweeps || updates != ctx_access_expected[c].size()) begin
        fail($sformatf("context %0d ran %0d updates, the model %0d (K %0d, %0d sweeps)", c,
                       updates, ctx_access_expected[c].size(), jobs[c].num_users, jobs[c].sweeps));
      end
      if (ctx_access_faults[c] != 0 || ctx_access_stray[c] != 0) begin
        fail($sformatf("context %0d: %0d Σ⁻¹ access faults, %0d accesses outside its updates", c,
                       ctx_access_faults[c], ctx_access_stray[c]));
      end
      if (ctx_access_mismatches[c] != 0) begin
        fail($sformatf("context %0d: %0d updates whose Σ⁻¹ writes differ from the model's terms",
                       c, ctx_access_mismatches[c]));
      end
    end
    check_sigma_inv_storage();
    check_contexts_empty();
  endtask
`else
  task automatic test_ctx_perf_access();
    fail("the per-context access count needs the engine probes");
  endtask
`endif

  task automatic run_ctx_extra_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "ctx_port_pair":   test_ctx_port_pair();
      "ctx_sig_retry":   test_ctx_sig_retry();
      "ctx_perf_access": test_ctx_perf_access();
      default:           known = 1'b0;
    endcase
  endtask
