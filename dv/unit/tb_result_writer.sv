// Unit testbench of the result writer with two job contexts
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

  // Results of each context as the job controller sees them
  int unsigned done_count[CONTEXTS];
  int unsigned active_seen[CONTEXTS];
  int unsigned listed_seen[CONTEXTS];
  bit          overflow_seen[CONTEXTS];

  always @(posedge clk) begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (rst_n && results_done[ctx]) begin
        done_count[ctx]++;
        active_seen[ctx]   = results_active_count[ctx];
        listed_seen[ctx]   = results_list_count[ctx];
        overflow_seen[ctx] = results_overflow[ctx];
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

  function automatic void set_job(int ctx, int users, gamma_t threshold, int capacity);
    job_params[ctx]                    = '0;
    job_params[ctx].num_users          = K_W'(users);
    job_params[ctx].log2_users         = LOGK_W'($clog2(users));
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

  task automatic run_list(int ctx);
    int waited;
    int start_count;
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

  // Memory holds the context's list and records, each written by its own
  // context, and the counts match the store
  function automatic void check_context(int ctx, int sweeps);
    int unsigned active;
    int unsigned listed;
    int unsigned capacity;
    capacity = int'(job_params[ctx].list_capacity);
    active = 0;
    listed = 0;
    for (int user = 0; user < int'(job_params[ctx].num_users); user++) begin
      if (model_gamma[ctx][user] > job_params[ctx].decision_threshold) begin
        active++;
        if (listed < capacity) begin
          addr_t       addr;
          list_entry_t entry;
          addr = job_params[ctx].list_base + addr_t'(listed * BEAT_BYTES);
          if (!memory.exists(addr) || writer_of[addr] != ctx_t'(ctx)) begin
            tb_fail($sformatf("context %0d: list entry %0d missing or written by the other context",
                              ctx, listed));
          end else begin
            entry = list_entry_t'(memory[addr]);
            if (entry.user != 16'(user) || entry.gamma != model_gamma[ctx][user]) begin
              tb_fail($sformatf("context %0d: list entry %0d is user %0d, expected %0d", ctx,
                                listed, entry.user, user));
            end
          end
          listed++;
        end
      end
    end
    if (active_seen[ctx] != active || listed_seen[ctx] != listed
        || overflow_seen[ctx] != (active > listed)) begin
      tb_fail($sformatf("context %0d: counts %0d/%0d/%0d, expected %0d/%0d/%0d", ctx,
                        active_seen[ctx], listed_seen[ctx], overflow_seen[ctx], active, listed,
                        active > listed));
    end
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

    // Summary ahead of the error, which stops some simulators at once
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $error("%0d result writer tests failed", tests_failed);
    end
    $finish;
  end

endmodule
