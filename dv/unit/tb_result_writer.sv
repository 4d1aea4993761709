// Unit testbench of the result writer and its list scan with two job contexts
module tb_result_writer;
  import dmn_pkg::*;

  localparam int unsigned HALF_PERIOD = 1;
  localparam int unsigned WATCHDOG = 200000;
  localparam logic [ADDR_W-1:0] LIST_REGION = 32'h0010_0000;
  localparam logic [ADDR_W-1:0] CONV_REGION = 32'h0020_0000;
  localparam logic [ADDR_W-1:0] CTX_STRIDE = 32'h0001_0000;

  typedef logic [ADDR_W-1:0] addr_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  // Design under test
  job_params_t  [CONTEXTS-1:0]              job_params;
  logic         [CONTEXTS-1:0]              job_flush;
  logic                                     writer_busy;
  logic         [CONTEXTS-1:0]              gamma_ram_quiet;
  logic         [CONTEXTS-1:0]              gamma_rd_valid;
  logic         [CONTEXTS-1:0][USER_W-1:0]  gamma_rd_user;
  gamma_t       [CONTEXTS-1:0]              gamma_rd_data;
  logic         [CONTEXTS-1:0]              gamma_wr_valid;
  logic         [CONTEXTS-1:0][USER_W-1:0]  gamma_wr_user;
  gamma_t       [CONTEXTS-1:0]              gamma_wr_data;
  logic         [CONTEXTS-1:0]              rec_valid;
  logic         [CONTEXTS-1:0]              rec_ready;
  conv_record_t [CONTEXTS-1:0]              rec;
  logic         [CONTEXTS-1:0]              results_start;
  logic         [CONTEXTS-1:0]              results_done;
  logic         [CONTEXTS-1:0][COUNT_W-1:0] results_active_count;
  logic         [CONTEXTS-1:0][COUNT_W-1:0] results_list_count;
  logic         [CONTEXTS-1:0]              results_overflow;
  logic                                     res_req_valid;
  logic                                     res_req_ready;
  logic                      [ ADDR_W-1:0]  res_req_addr;
  logic                      [BEATS_W-1:0]  res_req_beats;
  ctx_t                                     res_req_ctx;
  logic                                     res_data_valid;
  logic                                     res_data_ready;
  logic                      [ DATA_W-1:0]  res_data;
  logic                      [ STRB_W-1:0]  res_strb;

  dmn_result_writer dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .job_params           (job_params),
    .job_flush            (job_flush),
    .writer_busy          (writer_busy),
    .gamma_ram_quiet      (gamma_ram_quiet),
    .engine_gamma_rd_valid(gamma_rd_valid),
    .engine_gamma_rd_user (gamma_rd_user),
    .engine_gamma_rd_data (gamma_rd_data),
    .engine_gamma_wr_valid(gamma_wr_valid),
    .engine_gamma_wr_user (gamma_wr_user),
    .engine_gamma_wr_data (gamma_wr_data),
    .rec_valid            (rec_valid),
    .rec_ready            (rec_ready),
    .rec                  (rec),
    .results_start        (results_start),
    .results_done         (results_done),
    .results_active_count (results_active_count),
    .results_list_count   (results_list_count),
    .results_overflow     (results_overflow),
    .res_req_valid        (res_req_valid),
    .res_req_ready        (res_req_ready),
    .res_req_addr         (res_req_addr),
    .res_req_beats        (res_req_beats),
    .res_req_ctx          (res_req_ctx),
    .res_data_valid       (res_data_valid),
    .res_data_ready       (res_data_ready),
    .res_data             (res_data),
    .res_strb             (res_strb)
  );

  // Memory behind the write port, beat by beat, with the context of the
  // request that wrote each beat
  logic [DATA_W-1:0] memory[addr_t];
  ctx_t              writer_of[addr_t];
  addr_t             beat_addr_q;
  ctx_t              beat_ctx_q;
  int unsigned       ready_pct = 100;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_req_ready  <= 1'b0;
      res_data_ready <= 1'b0;
    end else begin
      if (res_req_valid && res_req_ready) begin
        beat_addr_q = res_req_addr;
        beat_ctx_q  = res_req_ctx;
      end
      if (res_data_valid && res_data_ready) begin
        memory[beat_addr_q]    = res_data;
        writer_of[beat_addr_q] = beat_ctx_q;
        beat_addr_q += addr_t'(BEAT_BYTES);
      end
      res_req_ready  <= ($urandom_range(99, 0) < ready_pct);
      res_data_ready <= ($urandom_range(99, 0) < ready_pct);
    end
  end

  // Results of each context as the job controller sees them, the cycles
  // from results_start to results_done, and to the end of the scan itself
  int unsigned done_count[CONTEXTS];
  int unsigned active_seen[CONTEXTS];
  int unsigned listed_seen[CONTEXTS];
  bit          overflow_seen[CONTEXTS];
  longint      cycle_now = 0;
  longint      start_cycle[CONTEXTS];
  longint      list_cycles[CONTEXTS];
  longint      scan_cycles[CONTEXTS];
  bit          scan_busy_q = 1'b0;

  always @(posedge clk) begin
    cycle_now++;
    if (scan_busy_q && !dut.u_list_scan.scan_busy) begin
      scan_cycles[dut.scan_ctx_q] = cycle_now - start_cycle[dut.scan_ctx_q];
    end
    scan_busy_q = dut.u_list_scan.scan_busy;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (rst_n && results_start[ctx]) begin
        start_cycle[ctx] = cycle_now;
      end
      if (rst_n && results_done[ctx]) begin
        done_count[ctx]++;
        active_seen[ctx]   = results_active_count[ctx];
        listed_seen[ctx]   = results_list_count[ctx];
        overflow_seen[ctx] = results_overflow[ctx];
        list_cycles[ctx]   = cycle_now - start_cycle[ctx];
      end
    end
  end

  // Stores of each context as the engine leaves them
  gamma_t      model_gamma[CONTEXTS][K_MAX];
  int unsigned tb_errors;
  int unsigned tests_passed;
  int unsigned tests_failed;
  string       test_name;

  function automatic void tb_fail(string message);
    tb_errors++;
    $display("ERROR [%s] %s", test_name, message);
  endfunction

  task automatic clock(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // K signatures, capacity in users of S = 2^log2_sigs signatures
  function automatic void set_job(int ctx, int users, gamma_t threshold, int capacity,
                                  int log2_sigs = 0);
    job_params[ctx]                    = '0;
    job_params[ctx].num_users          = K_W'(users);
    job_params[ctx].log2_users         = LOGK_W'($clog2(users));
    job_params[ctx].log2_sigs          = LOG2_SIGS_W'(log2_sigs);
    job_params[ctx].list_base          = LIST_REGION + addr_t'(ctx) * CTX_STRIDE;
    job_params[ctx].list_capacity      = (USER_W + 1)'(capacity);
    job_params[ctx].conv_base          = CONV_REGION + addr_t'(ctx) * CTX_STRIDE;
    job_params[ctx].decision_threshold = threshold;
  endfunction

  // Engine side of one context: every user's γ̂ written, then one record per
  // sweep, then the list. The writes of the two contexts run side by side.
  task automatic engine_sweeps(int ctx, int sweeps, int gap);
    for (int sweep = 1; sweep <= sweeps; sweep++) begin
      for (int user = 0; user < int'(job_params[ctx].num_users); user++) begin
        gamma_t value;
        value = ($urandom_range(3, 0) == 0) ? gamma_t'({$urandom(), $urandom()})
                                             : gamma_t'($urandom_range(1000, 0));
        @(negedge clk);
        gamma_wr_valid[ctx] = 1'b1;
        gamma_wr_user[ctx]  = USER_W'(user);
        gamma_wr_data[ctx]  = value;
        model_gamma[ctx][user] = value;
        @(negedge clk);
        gamma_wr_valid[ctx] = 1'b0;
        repeat ($urandom_range(gap, 0)) @(negedge clk);
      end
      @(negedge clk);
      rec_valid[ctx]              = 1'b1;
      rec[ctx]                    = '0;
      rec[ctx].sweep              = 8'(sweep);
      rec[ctx].active_count       = 16'($urandom());
      rec[ctx].max_abs_d          = gamma_t'($urandom());
      rec[ctx].rejected_count     = 16'(ctx);
      do begin
        @(posedge clk);
      end while (!rec_ready[ctx]);
      @(negedge clk);
      rec_valid[ctx] = 1'b0;
    end
  endtask

  // Store of a context written through the engine port, one word a cycle
  task automatic load_store(int ctx);
    for (int sig = 0; sig < int'(job_params[ctx].num_users); sig++) begin
      @(negedge clk);
      gamma_wr_valid[ctx] = 1'b1;
      gamma_wr_user[ctx]  = USER_W'(sig);
      gamma_wr_data[ctx]  = model_gamma[ctx][sig];
    end
    @(negedge clk);
    gamma_wr_valid[ctx] = 1'b0;
  endtask

  // γ̂ values drawn from a few levels at and around the threshold, so that
  // users hold ties, several signatures above the threshold, or none
  function automatic gamma_t level(gamma_t threshold, bit may_be_above);
    int unsigned pick;
    pick = may_be_above ? $urandom_range(9, 0) : $urandom_range(3, 0);
    case (pick)
      0: return '0;
      1: return threshold - gamma_t'(1);
      2: return threshold;
      3: return gamma_t'($urandom_range(int'(threshold), 0));
      4, 5: return threshold + gamma_t'(1);
      6: return threshold + gamma_t'(2);
      7: return threshold + gamma_t'($urandom_range(3000, 3));
      8: return gamma_t'({$urandom(), $urandom()}) | (gamma_t'(1) << (GAMMA_W - 1));
      default: return '1;
    endcase
  endfunction

  // Every user of S signatures may be active with the given chance
  function automatic void fill_grouped(int ctx, int log2_sigs, int active_pct);
    int unsigned sigs;
    sigs = 1 << log2_sigs;
    for (int user = 0; user < int'(job_params[ctx].num_users) / sigs; user++) begin
      bit active;
      active = ($urandom_range(99, 0) < active_pct);
      for (int sig = 0; sig < sigs; sig++) begin
        model_gamma[ctx][user * sigs + sig] = level(job_params[ctx].decision_threshold, active);
      end
    end
  endfunction

  // Drop whatever a context's list region holds, so that a list writing
  // more entries than expected is seen
  function automatic void clear_list(int ctx);
    addr_t first;
    addr_t last;
    first = job_params[ctx].list_base;
    last  = first + addr_t'(K_MAX * BEAT_BYTES);
    foreach (memory[addr]) begin
      if (addr >= first && addr < last) begin
        memory.delete(addr);
      end
    end
  endfunction

  task automatic run_list(int ctx);
    int waited;
    int start_count;
    clear_list(ctx);
    start_count = done_count[ctx];
    @(negedge clk);
    results_start[ctx] = 1'b1;
    @(negedge clk);
    results_start[ctx] = 1'b0;
    waited = 0;
    while (done_count[ctx] == start_count) begin
      if (waited == WATCHDOG) begin
        tb_fail($sformatf("watchdog: no results_done of context %0d", ctx));
        return;
      end
      @(negedge clk);
      waited++;
    end
  endtask

  task automatic job(int ctx, int sweeps, int gap, int start_delay);
    clock(start_delay);
    engine_sweeps(ctx, sweeps, gap);
    run_list(ctx);
  endtask

  // Reference list: the store taken S signatures at a time, each user
  // listed when its largest γ̂ is above the threshold. The value, its first
  // place and the largest of the other values are found with the queue
  // methods. Returns the number of users above the threshold; the entries
  // are those that fit the capacity.
  function automatic int unsigned reference_list(int ctx, ref list_entry_t expected[$]);
    int unsigned sigs;
    int unsigned users;
    int unsigned active;
    gamma_t      threshold;

    sigs      = 1 << job_params[ctx].log2_sigs;
    users     = int'(job_params[ctx].num_users) / sigs;
    threshold = job_params[ctx].decision_threshold;
    active    = 0;
    expected.delete();
    for (int user = 0; user < users; user++) begin
      gamma_t      values[$];
      gamma_t      others[$];
      gamma_t      top[$];
      gamma_t      above[$];
      int          first_top[$];
      list_entry_t entry;

      for (int sig = 0; sig < sigs; sig++) begin
        values.push_back(model_gamma[ctx][user * sigs + sig]);
      end
      top = values.max();
      if (top[0] <= threshold) begin
        continue;
      end
      active++;
      first_top = values.find_first_index(value) with (value == top[0]);
      above     = values.find(value) with (value > threshold);
      others    = values;
      others.delete(first_top[0]);
      entry       = '0;
      entry.user  = 16'(user);
      entry.gamma = top[0];
      if (sigs > 1) begin
        top                = others.max();
        entry.data         = 8'(first_top[0]);
        entry.sig_count    = 8'(above.size());
        entry.second_gamma = top[0];
      end
      if (expected.size() < int'(job_params[ctx].list_capacity)) begin
        expected.push_back(entry);
      end
    end
    return active;
  endfunction

  // Memory holds the context's list, entry for entry and nothing after it,
  // written by its own context, and the counts are the reference's
  function automatic void check_list(int ctx);
    list_entry_t expected[$];
    int unsigned active;
    addr_t       addr;

    active = reference_list(ctx, expected);
    foreach (expected[index]) begin
      addr = job_params[ctx].list_base + addr_t'(index * BEAT_BYTES);
      if (!memory.exists(addr) || writer_of[addr] != ctx_t'(ctx)) begin
        tb_fail($sformatf("context %0d: list entry %0d missing or written by the other context",
                          ctx, index));
      end else if (memory[addr] != DATA_W'(expected[index])) begin
        tb_fail($sformatf("context %0d: list entry %0d is %h, expected %h", ctx, index,
                          memory[addr], expected[index]));
      end
    end
    addr = job_params[ctx].list_base + addr_t'(expected.size() * BEAT_BYTES);
    if (memory.exists(addr)) begin
      tb_fail($sformatf("context %0d: entry written after the %0d expected", ctx,
                        expected.size()));
    end
    if (active_seen[ctx] != active || listed_seen[ctx] != expected.size()
        || overflow_seen[ctx] != (active > expected.size())) begin
      tb_fail($sformatf("context %0d: counts %0d/%0d/%0d, expected %0d/%0d/%0d", ctx,
                        active_seen[ctx], listed_seen[ctx], overflow_seen[ctx], active,
                        expected.size(), active > expected.size()));
    end
  endfunction

  // List and records of a context
  function automatic void check_context(int ctx, int sweeps);
    check_list(ctx);
    for (int sweep = 1; sweep <= sweeps; sweep++) begin
      addr_t        addr;
      conv_record_t record;
      addr = job_params[ctx].conv_base + addr_t'((sweep - 1) * BEAT_BYTES);
      if (!memory.exists(addr) || writer_of[addr] != ctx_t'(ctx)) begin
        tb_fail($sformatf("context %0d: record of sweep %0d missing", ctx, sweep));
      end else begin
        record = conv_record_t'(memory[addr]);
        if (record.sweep != 8'(sweep) || record.rejected_count != 16'(ctx)) begin
          tb_fail($sformatf("context %0d: record at sweep %0d holds sweep %0d of context %0d",
                            ctx, sweep, record.sweep, record.rejected_count));
        end
      end
    end
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    tb_errors = 0;
    @(negedge clk);
    rst_n = 1'b0;
    job_flush = '0;
    results_start = '0;
    rec_valid = '0;
    rec = '0;
    gamma_wr_valid = '0;
    gamma_rd_valid = '0;
    gamma_rd_user = '0;
    gamma_wr_user = '0;
    gamma_wr_data = '0;
    gamma_ram_quiet = '0;
    memory.delete();
    writer_of.delete();
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      done_count[ctx] = 0;
    end
    clock(3);
    @(negedge clk);
    rst_n = 1'b1;
    clock(2);
  endtask

  task automatic end_test();
    clock(20);
    if (writer_busy) begin
      tb_fail("writer still busy at the end");
    end
    if (tb_errors == 0) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s: %0d errors", test_name, tb_errors);
    end
  endtask

  // One context alone
  task automatic test_one_context(int ctx);
    begin_test($sformatf("one_context_%0d", ctx));
    set_job(ctx, 64, gamma_t'(500), 40);
    job(ctx, 3, 1, 0);
    check_context(ctx, 3);
    end_test();
  endtask

  // Both contexts sweep and write at once: records of one context queue
  // behind the other's list, and each list reads its own store
  task automatic test_two_contexts(int users, int capacity, int pct);
    begin_test($sformatf("two_contexts_%0d_users_ready_%0d", users, pct));
    ready_pct = pct;
    set_job(0, users, gamma_t'(400), capacity);
    set_job(1, users / 2, gamma_t'(600), capacity);
    fork
      job(0, 4, 2, 0);
      job(1, 6, 1, 37);
    join
    check_context(0, 4);
    check_context(1, 6);
    ready_pct = 100;
    end_test();
  endtask

  // A flush of one context in the middle of its list leaves the other's
  // records and list whole; the flushed context then runs a new job
  task automatic test_flush_one(int flush_at);
    begin_test($sformatf("flush_context_1_at_%0d", flush_at));
    ready_pct = 60;
    set_job(0, 128, gamma_t'(300), 100);
    set_job(1, 128, gamma_t'(300), 100);
    fork
      job(0, 5, 3, 0);
      begin
        engine_sweeps(1, 1, 0);
        @(negedge clk);
        results_start[1] = 1'b1;
        @(negedge clk);
        results_start[1] = 1'b0;
        clock(flush_at);
        @(negedge clk);
        job_flush[1] = 1'b1;
        @(negedge clk);
        job_flush[1] = 1'b0;
      end
    join
    clock(50);
    check_context(0, 5);
    job(1, 2, 0, 0);
    check_context(1, 2);
    ready_pct = 100;
    end_test();
  endtask

  // One context's list at S = 2^log2_sigs on levels around the threshold
  task automatic test_grouping(int log2_sigs, int pct);
    int ctx;
    int users;
    ctx = log2_sigs % 2;
    begin_test($sformatf("grouping_s%0d_context_%0d_ready_%0d", 1 << log2_sigs, ctx, pct));
    ready_pct = pct;
    users = K_MAX >> log2_sigs;
    set_job(ctx, K_MAX, gamma_t'(5000), users, log2_sigs);
    fill_grouped(ctx, log2_sigs, 50);
    load_store(ctx);
    run_list(ctx);
    check_list(ctx);
    ready_pct = 100;
    end_test();
  endtask

  // Values worked out by hand: ties at the top, two or more signatures above
  // the threshold, a user at the threshold exactly and the largest γ̂ there
  // is. The bench's reference must agree with them before the list is run.
  task automatic test_directed_groups();
    localparam gamma_t T = gamma_t'(1000);
    gamma_t      groups[16][4];
    list_entry_t hand[$];
    list_entry_t expected[$];
    int unsigned active;

    begin_test("directed_groups_s4");
    groups = '{
        '{T + 5, T + 5, 0, 0},
        '{0, T + 9, T + 3, T + 9},
        '{T, T, T, T},
        '{T + 1, 0, 0, 0},
        '{0, 0, 0, T + 1},
        '{T - 1, T + 2, T + 500, T + 200},
        '{T * 2, T, T * 3, 5},
        '{'1, '1, '1, '1},
        '{0, 0, 0, 0},
        '{T - 1, T - 1, T, 0},
        '{0, 0, 0, 0},
        '{0, 0, 0, 0},
        '{0, 0, 0, 0},
        '{0, 0, 0, 0},
        '{0, 0, 0, 0},
        '{0, T + 1, 0, T + 1}
    };
    foreach (groups[user, sig]) begin
      model_gamma[0][user * 4 + sig] = groups[user][sig];
    end
    set_job(0, 64, T, 16, 2);

    // user, data value, count, largest, second largest
    hand = '{
        '{reserved_hi: '0, second_gamma: T + 5, reserved_08: '0, gamma: T + 5, sig_count: 2,
          data: 0, user: 0},
        '{reserved_hi: '0, second_gamma: T + 9, reserved_08: '0, gamma: T + 9, sig_count: 3,
          data: 1, user: 1},
        '{reserved_hi: '0, second_gamma: 0, reserved_08: '0, gamma: T + 1, sig_count: 1,
          data: 0, user: 3},
        '{reserved_hi: '0, second_gamma: 0, reserved_08: '0, gamma: T + 1, sig_count: 1,
          data: 3, user: 4},
        '{reserved_hi: '0, second_gamma: T + 200, reserved_08: '0, gamma: T + 500, sig_count: 3,
          data: 2, user: 5},
        '{reserved_hi: '0, second_gamma: T * 2, reserved_08: '0, gamma: T * 3, sig_count: 2,
          data: 2, user: 6},
        '{reserved_hi: '0, second_gamma: '1, reserved_08: '0, gamma: '1, sig_count: 4,
          data: 0, user: 7},
        '{reserved_hi: '0, second_gamma: T + 1, reserved_08: '0, gamma: T + 1, sig_count: 2,
          data: 1, user: 15}
    };
    active = reference_list(0, expected);
    if (active != hand.size() || expected.size() != hand.size()) begin
      tb_fail($sformatf("reference gives %0d active users, worked out %0d", active, hand.size()));
    end else begin
      foreach (hand[index]) begin
        if (expected[index] != hand[index]) begin
          tb_fail($sformatf("reference entry %0d is %h, worked out %h", index, expected[index],
                            hand[index]));
        end
      end
    end

    load_store(0);
    for (int log2_sigs = 2; log2_sigs >= 0; log2_sigs--) begin
      set_job(0, 64, T, 64 >> log2_sigs, log2_sigs);
      run_list(0);
      check_list(0);
    end
    set_job(0, 64, T, 8, 3);
    run_list(0);
    check_list(0);
    end_test();
  endtask

  // More users above the threshold than the capacity: the list is cut, the
  // count of users above stays exact
  task automatic test_truncation(int log2_sigs, int capacity);
    list_entry_t expected[$];
    int unsigned active;

    begin_test($sformatf("truncation_s%0d_capacity_%0d", 1 << log2_sigs, capacity));
    ready_pct = 60;
    set_job(1, K_MAX, gamma_t'(7000), capacity, log2_sigs);
    fill_grouped(1, log2_sigs, 70);
    active = reference_list(1, expected);
    if (active <= capacity) begin
      tb_fail($sformatf("only %0d users above the threshold, no truncation", active));
    end
    load_store(1);
    run_list(1);
    check_list(1);
    if (active_seen[1] != active || listed_seen[1] != capacity || !overflow_seen[1]) begin
      tb_fail($sformatf("%0d active, %0d listed, overflow %0d", active_seen[1], listed_seen[1],
                        overflow_seen[1]));
    end
    ready_pct = 100;
    end_test();
  endtask

  // A flush in the middle of an S = 8 scan, then S = 2 lists of the other
  // context and of the same one. The flushed scan's users are all far above
  // the threshold and the first user of each later list is at zero, so any
  // group state left behind would show in its first entries.
  task automatic test_flush_grouped(int flush_at, bit other_waits);
    begin_test($sformatf("flush_s8_at_%0d_then_s2%s", flush_at,
                         other_waits ? "_queued" : ""));
    ready_pct = 70;
    set_job(0, K_MAX, gamma_t'(4000), K_MAX / 8, 3);
    for (int sig = 0; sig < K_MAX; sig++) begin
      model_gamma[0][sig] = gamma_t'(4000 + $urandom_range(900000, 1000));
    end
    load_store(0);
    set_job(1, K_MAX / 2, gamma_t'(4000), K_MAX / 4, 1);
    fill_grouped(1, 1, 60);
    model_gamma[1][0] = '0;
    model_gamma[1][1] = '0;
    load_store(1);
    fork
      begin
        @(negedge clk);
        results_start[0] = 1'b1;
        @(negedge clk);
        results_start[0] = 1'b0;
        clock(flush_at);
        @(negedge clk);
        job_flush[0] = 1'b1;
        @(negedge clk);
        job_flush[0] = 1'b0;
      end
      begin
        if (other_waits) begin
          clock(2);
          run_list(1);
        end
      end
    join
    if (!other_waits) begin
      run_list(1);
    end
    check_list(1);

    set_job(0, K_MAX, gamma_t'(4000), K_MAX / 2, 1);
    fill_grouped(0, 1, 60);
    model_gamma[0][0] = '0;
    model_gamma[0][1] = '0;
    load_store(0);
    run_list(0);
    check_list(0);
    ready_pct = 100;
    end_test();
  endtask

  // Lists of the two contexts at different S raised together or a cycle
  // apart, so that the second scan follows the first at once
  task automatic test_back_to_back(int log2_first, int log2_second, int gap, int pct);
    begin_test($sformatf("back_to_back_s%0d_s%0d_gap_%0d", 1 << log2_first, 1 << log2_second,
                         gap));
    ready_pct = pct;
    set_job(0, K_MAX, gamma_t'(3000), K_MAX >> log2_first, log2_first);
    set_job(1, K_MAX / 2, gamma_t'(2000), (K_MAX / 2) >> log2_second, log2_second);
    fill_grouped(0, log2_first, 50);
    fill_grouped(1, log2_second, 50);
    load_store(0);
    load_store(1);
    fork
      run_list(0);
      begin
        clock(gap);
        run_list(1);
      end
    join
    check_list(0);
    check_list(1);
    ready_pct = 100;
    end_test();
  endtask

  // Capacity 0: nothing written, users above the threshold still counted
  task automatic test_capacity_zero(int log2_sigs);
    list_entry_t expected[$];

    begin_test($sformatf("capacity_0_s%0d", 1 << log2_sigs));
    set_job(0, K_MAX / 2, gamma_t'(2500), 0, log2_sigs);
    fill_grouped(0, log2_sigs, 30);
    if (reference_list(0, expected) == 0) begin
      tb_fail("no user above the threshold");
    end
    load_store(0);
    run_list(0);
    check_list(0);
    end_test();
  endtask

  // The same store listed at S = 1, 2, 4 and 8: the scan, from
  // results_start to its last compare, must take the same cycles at every S.
  // With at most one signature above the threshold in each group of eight,
  // every S lists the same users' entries, so the whole list, up to
  // results_done, must take the same cycles too. With several above in a
  // group the entry counts differ and so may the last burst.
  task automatic test_scan_cycles(bit one_per_group);
    localparam gamma_t T = gamma_t'(6000);
    longint cycles[4];
    longint scan_only[4];
    int     entries[4];

    begin_test(one_per_group ? "scan_cycles_one_per_group" : "scan_cycles_levels");
    set_job(0, K_MAX, T, K_MAX, 0);
    if (one_per_group) begin
      // Above the threshold only in the first three quarters, so that no
      // full burst is still being written when the scan ends
      for (int group = 0; group < K_MAX / 8; group++) begin
        int chosen;
        chosen = (group < 3 * K_MAX / 32 && $urandom_range(3, 0) != 0) ? $urandom_range(7, 0)
                                                                        : -1;
        for (int sig = 0; sig < 8; sig++) begin
          model_gamma[0][group * 8 + sig] = (sig == chosen) ? T + gamma_t'($urandom_range(5000, 1))
                                                            : level(T, 1'b0);
        end
      end
    end else begin
      fill_grouped(0, 3, 60);
    end
    load_store(0);
    for (int log2_sigs = 0; log2_sigs <= LOG2_SIGS_MAX; log2_sigs++) begin
      list_entry_t expected[$];
      set_job(0, K_MAX, T, K_MAX >> log2_sigs, log2_sigs);
      void'(reference_list(0, expected));
      entries[log2_sigs] = expected.size();
      run_list(0);
      check_list(0);
      cycles[log2_sigs]    = list_cycles[0];
      scan_only[log2_sigs] = scan_cycles[0];
      $display("%s: S = %0d, %0d entries, scan %0d cycles, list %0d cycles", test_name,
               1 << log2_sigs, entries[log2_sigs], scan_only[log2_sigs], cycles[log2_sigs]);
    end
    for (int log2_sigs = 1; log2_sigs <= LOG2_SIGS_MAX; log2_sigs++) begin
      if (scan_only[log2_sigs] != scan_only[0]) begin
        tb_fail($sformatf("the scan at S = %0d takes %0d cycles, at S = 1 %0d", 1 << log2_sigs,
                          scan_only[log2_sigs], scan_only[0]));
      end
      if (one_per_group && entries[log2_sigs] != entries[0]) begin
        tb_fail($sformatf("S = %0d lists %0d users, S = 1 lists %0d", 1 << log2_sigs,
                          entries[log2_sigs], entries[0]));
      end
      if (one_per_group && cycles[log2_sigs] != cycles[0]) begin
        tb_fail($sformatf("the list at S = %0d takes %0d cycles, at S = 1 %0d", 1 << log2_sigs,
                          cycles[log2_sigs], cycles[0]));
      end
    end
    if (scan_only[0] < K_MAX || (one_per_group && entries[0] == 0)) begin
      tb_fail($sformatf("scan of %0d cycles with %0d entries", scan_only[0], entries[0]));
    end
    end_test();
  endtask

  initial begin
    tests_passed = 0;
    tests_failed = 0;
    if (CONTEXTS < 2) begin
      $display("tb_result_writer: one context in this build, the bench needs two");
      $display("0 passed, 1 failed");
      $error("tb_result_writer needs two contexts");
      $finish;
    end
    test_one_context(0);
    test_one_context(1);
    test_two_contexts(64, 40, 100);
    test_two_contexts(256, 20, 50);
    test_two_contexts(128, 200, 30);
    test_flush_one(5);
    test_flush_one(40);
    test_flush_one(300);
    for (int log2_sigs = 0; log2_sigs <= LOG2_SIGS_MAX; log2_sigs++) begin
      test_grouping(log2_sigs, 100);
      test_grouping(log2_sigs, 40);
    end
    test_directed_groups();
    test_truncation(2, 10);
    test_truncation(2, 1);
    test_capacity_zero(1);
    test_capacity_zero(0);
    test_flush_grouped(13, 1'b0);
    test_flush_grouped(77, 1'b1);
    test_flush_grouped(141, 1'b0);
    test_back_to_back(2, 3, 0, 100);
    test_back_to_back(3, 0, 1, 100);
    test_back_to_back(1, 3, 0, 50);
    test_scan_cycles(1'b1);
    test_scan_cycles(1'b0);

    // Summary ahead of the error, which stops some simulators at once
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $error("%0d result writer tests failed", tests_failed);
    end
    $finish;
  end

endmodule
