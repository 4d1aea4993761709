// Unit testbench of the covariance loader with two job contexts. A fill of
// context 0 alone gives the reference wordlines; every later fill, of either
// context, after a flush of the other or started in the cycle the previous
// one ends, must write the same lines with its own context.
module tb_cov_loader;
  import dmn_pkg::*;

  localparam int unsigned HALF_PERIOD = 1;
  localparam int unsigned WATCHDOG = 100000;
  localparam logic [ADDR_W-1:0] SY_BASE = 32'h0004_0000;
  localparam int unsigned PITCH = LANES * 4;

  typedef logic [ADDR_W-1:0] addr_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  // Design under test
  job_params_t [CONTEXTS-1:0]              job_params;
  logic        [CONTEXTS-1:0]              fill_start;
  logic        [CONTEXTS-1:0]              job_flush;
  logic        [CONTEXTS-1:0]              fill_done;
  logic        [CONTEXTS-1:0]              fill_saturated;
  logic                                    fill_busy;
  logic                                    sy_req_valid;
  logic                                    sy_req_ready;
  logic                     [ ADDR_W-1:0]  sy_req_addr;
  logic                     [BEATS_W-1:0]  sy_req_beats;
  ctx_t                                    sy_req_ctx;
  logic                                    sy_data_valid;
  logic                                    sy_data_ready;
  logic                     [ DATA_W-1:0]  sy_data;
  logic                                    sy_data_last;
  logic                                    sy_wr_valid;
  ctx_t                                    sy_wr_ctx;
  logic                     [   WL_W-1:0]  sy_wr_wordline;
  sy_line_t                                sy_wr_line;

  dmn_cov_loader dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_params    (job_params),
    .fill_start    (fill_start),
    .job_flush     (job_flush),
    .fill_done     (fill_done),
    .fill_saturated(fill_saturated),
    .fill_busy     (fill_busy),
    .sy_req_valid  (sy_req_valid),
    .sy_req_ready  (sy_req_ready),
    .sy_req_addr   (sy_req_addr),
    .sy_req_beats  (sy_req_beats),
    .sy_req_ctx    (sy_req_ctx),
    .sy_data_valid (sy_data_valid),
    .sy_data_ready (sy_data_ready),
    .sy_data       (sy_data),
    .sy_data_last  (sy_data_last),
    .sy_wr_valid   (sy_wr_valid),
    .sy_wr_ctx     (sy_wr_ctx),
    .sy_wr_wordline(sy_wr_wordline),
    .sy_wr_line    (sy_wr_line)
  );

  // Read client of the DMA: requests in order, beats from a memory filled
  // with random words, some of them out of the S15 range
  typedef struct {
    addr_t       addr;
    int unsigned beats;
    ctx_t        ctx;
  } request_t;

  logic [DATA_W-1:0] memory[addr_t];
  request_t          requests[$];
  int unsigned       beat_q;
  int unsigned       ready_pct = 100;
  logic [CONTEXTS-1:0] drop_ctx;

  function automatic logic [DATA_W-1:0] read_beat(addr_t addr);
    if (!memory.exists(addr)) begin
      for (int word = 0; word < DATA_W / 32; word++) begin
        memory[addr][word*32+:32] = ($urandom_range(9, 0) == 0) ? $urandom()
            : {16'($urandom_range(4000, 0) - 2000), 16'($urandom_range(4000, 0) - 2000)};
      end
    end
    return memory[addr];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sy_req_ready  <= 1'b0;
      sy_data_valid <= 1'b0;
      sy_data       <= '0;
      sy_data_last  <= 1'b0;
      requests.delete();
      beat_q = 0;
    end else begin
      if (sy_req_valid && sy_req_ready) begin
        requests.push_back('{addr: sy_req_addr, beats: int'(sy_req_beats), ctx: sy_req_ctx});
      end
      if (sy_data_valid && sy_data_ready) begin
        beat_q++;
        if (beat_q == requests[0].beats) begin
          void'(requests.pop_front());
          beat_q = 0;
        end
      end

      // Data of a flushed context is never shown to the client, as the DMA
      // drops it
      while (requests.size() != 0 && drop_ctx[requests[0].ctx]) begin
        void'(requests.pop_front());
        beat_q = 0;
      end
      drop_ctx = '0;
      if (requests.size() != 0 && $urandom_range(99, 0) < ready_pct) begin
        sy_data_valid <= 1'b1;
        sy_data       <= read_beat(requests[0].addr + addr_t'(beat_q * BEAT_BYTES));
        sy_data_last  <= (beat_q + 1 == requests[0].beats);
      end else begin
        sy_data_valid <= 1'b0;
      end
      sy_req_ready <= ($urandom_range(99, 0) < ready_pct);
    end
  end

  // Wordlines written per context, and the reference fill
  sy_line_t    written[CONTEXTS][int];
  sy_line_t    reference[int];
  int unsigned done_count[CONTEXTS];
  int unsigned tb_errors;
  int unsigned tests_passed;
  int unsigned tests_failed;
  string       test_name;

  always @(posedge clk) begin
    if (rst_n && sy_wr_valid) begin
      written[sy_wr_ctx][int'(sy_wr_wordline)] = sy_wr_line;
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (rst_n && fill_done[ctx]) begin
        done_count[ctx]++;
      end
    end
  end

  function automatic void tb_fail(string message);
    tb_errors++;
    $display("ERROR [%s] %s", test_name, message);
  endfunction

  task automatic clock(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic pulse_start(int ctx);
    @(negedge clk);
    fill_start[ctx] = 1'b1;
    @(negedge clk);
    fill_start[ctx] = 1'b0;
  endtask

  task automatic wait_done(int ctx, int count);
    int waited;
    waited = 0;
    while (done_count[ctx] < count) begin
      if (waited == WATCHDOG) begin
        tb_fail($sformatf("watchdog: fill of context %0d not done", ctx));
        return;
      end
      @(negedge clk);
      waited++;
    end
  endtask

  function automatic void check_fill(int ctx);
    if (written[ctx].size() != reference.size()) begin
      tb_fail($sformatf("context %0d: %0d wordlines written, %0d expected", ctx,
                        written[ctx].size(), reference.size()));
    end
    foreach (reference[wordline]) begin
      if (!written[ctx].exists(wordline) || written[ctx][wordline] !== reference[wordline]) begin
        tb_fail($sformatf("context %0d: wordline %0d differs from the reference", ctx, wordline));
      end
    end
  endfunction

  task automatic begin_test(string name, int sig_len);
    test_name = name;
    tb_errors = 0;
    @(negedge clk);
    rst_n = 1'b0;
    fill_start = '0;
    job_flush = '0;
    drop_ctx = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      job_params[ctx]          = '0;
      job_params[ctx].sig_len  = L_W'(sig_len);
      job_params[ctx].sy_base  = SY_BASE;
      job_params[ctx].sy_pitch = addr_t'(PITCH);
      written[ctx].delete();
      done_count[ctx] = 0;
    end
    clock(3);
    @(negedge clk);
    rst_n = 1'b1;
    clock(2);
  endtask

  task automatic end_test();
    clock(10);
    if (fill_busy) begin
      tb_fail("loader still busy at the end");
    end
    if (tb_errors == 0) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s: %0d errors", test_name, tb_errors);
    end
  endtask

  // Reference: context 0 alone, at full speed
  task automatic make_reference(int sig_len);
    begin_test($sformatf("reference_l%0d", sig_len), sig_len);
    pulse_start(0);
    wait_done(0, 1);
    reference = written[0];
    if (reference.size() == 0) begin
      tb_fail("no wordline written");
    end
    end_test();
  endtask

  // Context 1 alone, then context 0 started in the cycle context 1 ends
  task automatic test_back_to_back(int sig_len);
    begin_test($sformatf("back_to_back_l%0d", sig_len), sig_len);
    ready_pct = 70;
    pulse_start(1);
    while (!fill_done[1]) begin
      @(negedge clk);
    end
    fill_start[0] = 1'b1;
    @(negedge clk);
    fill_start[0] = 1'b0;
    wait_done(0, 1);
    check_fill(1);
    check_fill(0);
    if (done_count[1] != 1) begin
      tb_fail($sformatf("context 1 gave %0d done pulses", done_count[1]));
    end
    ready_pct = 100;
    end_test();
  endtask

  // A flush of context 1 mid-fill, then a fill of context 0: nothing of
  // context 1's fill reaches context 0, and context 1 gives no done pulse
  task automatic test_flush_then_other(int sig_len, int flush_at);
    begin_test($sformatf("flush_1_at_%0d_then_0_l%0d", flush_at, sig_len), sig_len);
    ready_pct = 60;
    pulse_start(1);
    clock(flush_at);
    @(negedge clk);
    job_flush[1] = 1'b1;
    drop_ctx[1] = 1'b1;
    fill_start[0] = 1'b1;
    @(negedge clk);
    job_flush[1] = 1'b0;
    fill_start[0] = 1'b0;
    wait_done(0, 1);
    check_fill(0);
    clock(20);
    if (done_count[1] != 0) begin
      tb_fail("flushed fill of context 1 gave a done pulse");
    end
    ready_pct = 100;
    end_test();
  endtask

  // A flush of the idle context leaves the running fill alone
  task automatic test_flush_idle_context(int sig_len);
    begin_test($sformatf("flush_idle_1_during_0_l%0d", sig_len), sig_len);
    ready_pct = 80;
    pulse_start(0);
    clock(15);
    @(negedge clk);
    job_flush[1] = 1'b1;
    @(negedge clk);
    job_flush[1] = 1'b0;
    wait_done(0, 1);
    check_fill(0);
    ready_pct = 100;
    end_test();
  endtask

  initial begin
    tests_passed = 0;
    tests_failed = 0;
    if (CONTEXTS < 2) begin
      $display("tb_cov_loader: one context in this build, the bench needs two");
      $display("0 passed, 1 failed");
      $error("tb_cov_loader needs two contexts");
      $finish;
    end
    for (int index = 0; index < 2; index++) begin
      int sig_len;
      sig_len = (index == 0) ? LANES : LANES - 3;
      make_reference(sig_len);
      test_back_to_back(sig_len);
      test_flush_then_other(sig_len, 3);
      test_flush_then_other(sig_len, 25);
      test_flush_idle_context(sig_len);
    end

    // Summary ahead of the error, which stops some simulators at once
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $error("%0d covariance loader tests failed", tests_failed);
    end
    $finish;
  end

endmodule
