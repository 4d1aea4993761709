// Unit testbench of the stream front end, behind its port register, and the covariance builder
module tb_stream;
  import dmn_pkg::*;

  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned RESULT_TIMEOUT = 200_000;
  localparam int unsigned WRITE_LATENCY_MIN = 2;
  localparam int unsigned WRITE_LATENCY_MAX = 7;
  localparam int unsigned RESET_CYCLES = 5;

  localparam int KIND_NORMAL = 0;
  localparam int KIND_NO_FILL = 1;
  localparam int KIND_ABORT = 2;
  localparam int KIND_DISABLED = 3;
  localparam int KIND_FLUSH_SCALE = 4;
  localparam int KIND_RESET = 5;
  localparam int KIND_DISABLE_FRAME = 6;
  localparam int RESULT_DONE = 0;
  localparam int RESULT_STREAM_ERROR = 1;
  localparam int RESULT_NONE = 2;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Design under test
  logic                stream_enable = 1'b0;
  job_params_t [CONTEXTS-1:0] job_params = '0;
  logic [CONTEXTS-1:0] fill_start = '0;
  logic [CONTEXTS-1:0] job_flush = '0;
  logic [CONTEXTS-1:0] job_end = '0;
  logic                frame_push = 1'b0;
  logic                frame_push_drop = 1'b0;
  ctx_t                frame_push_ctx = '0;
  logic [AP_WORD_B_W-1:0] frame_push_count = AP_WORD_B_W'(1);
  logic [CONTEXTS-1:0] banks_held = '1;
  logic                frame_open;
  ctx_t                frame_ctx;
  ap_bank_t            frame_ap;
  logic [   ROW_W-1:0] frame_row;
  logic                frame_room;
  logic                port_valid = 1'b0;
  logic                port_ready;
  logic [STREAM_W-1:0] port_data = '0;
  logic                port_last = 1'b0;
  logic                port_wanted;
  logic                port_take;
  logic                frame_room_next;
  logic                sample_valid;
  ctx_t                sample_ctx;
  logic [   ROW_W-1:0] sample_row;
  logic                sample_antenna_end;
  y_word_t             sample_word;
  logic                sample_saturated;
  logic [CONTEXTS-1:0] fill_error;
  logic                rx_busy;
  logic                rx_fill_busy;
  token_t              src_token;
  y_line_t [1:0]       src_y_bank;
  logic                src_flags_clear;
  ctx_t                src_flags_ctx;
  ap_bank_t            src_flags_bank;
  logic                src_write_last = 1'b0;
  logic                src_saturated = 1'b0;
  logic                src_window_valid;
  logic [FRAME_WINDOW_W-1:0] src_window;
  logic [CONTEXTS-1:0] fill_done;
  logic [CONTEXTS-1:0] fill_saturated;
  logic                builder_busy;

  dmn_stream_rx u_rx (
    .clk                (clk),
    .fill_clk           (clk),
    .rst_n              (rst_n),
    .stream_enable      (stream_enable),
    .job_params         (job_params),
    .fill_start         (fill_start),
    .job_flush          (job_flush),
    .job_end            (job_end),
    .frame_push         (frame_push),
    .frame_push_drop    (frame_push_drop),
    .frame_push_ctx     (frame_push_ctx),
    .frame_push_count   (frame_push_count),
    .banks_held         (banks_held),
    .frame_room         (frame_room),
    .frame_room_next    (frame_room_next),
    .frame_open         (frame_open),
    .frame_ctx          (frame_ctx),
    .frame_ap           (frame_ap),
    .frame_row          (frame_row),
    .port_valid         (port_valid),
    .port_data          (port_data),
    .port_last          (port_last),
    .port_ready         (port_ready),
    .port_wanted        (port_wanted),
    .sample_valid       (sample_valid),
    .sample_ctx         (sample_ctx),
    .sample_row         (sample_row),
    .sample_antenna_end (sample_antenna_end),
    .sample_word        (sample_word),
    .sample_saturated   (sample_saturated),
    .fill_error         (fill_error),
    .busy               (rx_busy),
    .fill_busy          (rx_fill_busy)
  );

  dmn_cov_builder u_builder (
    .clk                (clk),
    .rst_n              (rst_n),
    .job_params         (job_params),
    .fill_start         (fill_start),
    .job_flush          (job_flush),
    .frame_open         (frame_open),
    .frame_ctx          (frame_ctx),
    .frame_ap           (frame_ap),
    .frame_row          (frame_row),
    .frame_room         (frame_room),
    .frame_room_next    (frame_room_next),
    .source_valid       (port_valid),
    .sample_valid       (sample_valid),
    .sample_ctx         (sample_ctx),
    .sample_row         (sample_row),
    .sample_antenna_end (sample_antenna_end),
    .sample_word        (sample_word),
    .sample_saturated   (sample_saturated),
    .src_token          (src_token),
    .src_y_bank         (src_y_bank),
    .src_flags_clear    (src_flags_clear),
    .src_flags_ctx      (src_flags_ctx),
    .src_flags_bank     (src_flags_bank),
    .src_write_last     (src_write_last),
    .src_saturated      (src_saturated),
    .src_window_valid   (src_window_valid),
    .src_window         (src_window),
    .src_blocked        (1'b0),
    .src_room           (1'b1),
    .fill_done          (fill_done),
    .fill_saturated     (fill_saturated),
    .busy               (builder_busy)
  );

  assign port_take = port_valid && port_ready && rst_n;

  // Results
  int unsigned tb_errors = 0;
  int unsigned jobs_passed = 0;
  int unsigned jobs_failed = 0;
  int unsigned checks = 0;
  int          current_job = -1;

  function automatic void tb_fail(string message);
    tb_errors++;
    $display("ERROR job %0d cycle %0d: %s", current_job, cycle, message);
  endfunction

  function automatic int unsigned checker_failures();
    return u_rx.u_stream_rx_checker.failures + u_builder.u_cov_builder_checker.failures;
  endfunction

  // Input files
  string vectors;
  int    gaps_percent = 0;

  logic [STREAM_W-1:0] beat_data[$];
  logic                beat_last[$];
  bit                  hold_before[int];
  bit                  hold_passed[int];
  y_word_t             expected_sample[longint];

  function automatic longint sample_key(int job, int antenna, int row);
    return (longint'(job) << 24) | (longint'(antenna) << 12) | longint'(row);
  endfunction

  task automatic load_vectors();
    int    file;
    string line;
    int    job;
    int    antenna;
    int    row;
    int    re;
    int    im;
    int    last;
    logic [STREAM_W-1:0] data;
    y_word_t word;

    file = $fopen({vectors, "/beats.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "tb_stream: no beats.txt in %s", vectors);
    end
    while ($fgets(line, file)) begin
      if (line.substr(0, 3) == "hold") begin
        hold_before[beat_data.size()] = 1'b1;
      end else if ($sscanf(line, "%h %d", data, last) == 2) begin
        beat_data.push_back(data);
        beat_last.push_back(last[0]);
      end else if (line.len() > 1) begin
        $fatal(1, "tb_stream: unparsed beat line '%s'", line);
      end
    end
    $fclose(file);

    file = $fopen({vectors, "/samples.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "tb_stream: no samples.txt in %s", vectors);
    end
    while ($fgets(line, file)) begin
      if ($sscanf(line, "%d %d %d %d %d", job, antenna, row, re, im) == 5) begin
        word.re = y_part_t'(re);
        word.im = y_part_t'(im);
        expected_sample[sample_key(job, antenna, row)] = word;
      end else if (line.len() > 1) begin
        $fatal(1, "tb_stream: unparsed sample line '%s'", line);
      end
    end
    $fclose(file);
    if (beat_data.size() == 0 || expected_sample.num() == 0) begin
      $fatal(1, "tb_stream: empty vectors in %s", vectors);
    end
  endtask

  // Stream source in place of the port register. It is not reset, so it
  // keeps presenting beats while the block is in reset, and it only stops at
  // a hold line. Like the port register, it hands over no beat in reset.
  int source_index = 0;
  int source_releases = 0;
  bit source_at_hold = 1'b0;

  always @(posedge clk) begin
    int next_index;
    bit released;
    next_index = source_index;
    released = 1'b0;
    if (port_take) begin
      next_index = source_index + 1;
      source_index <= next_index;
    end
    source_at_hold <= 1'b0;
    if (port_valid && !port_take) begin
      // hold the beat until it is taken
    end else if (next_index >= beat_data.size() && !hold_before.exists(next_index)) begin
      port_valid <= 1'b0;
    end else if (hold_before.exists(next_index) && !hold_passed.exists(next_index)
                 && (source_releases == 0)) begin
      port_valid     <= 1'b0;
      source_at_hold <= 1'b1;
    end else begin
      if (hold_before.exists(next_index) && !hold_passed.exists(next_index)) begin
        hold_passed[next_index] = 1'b1;
        source_releases--;
        released = 1'b1;
      end
      // No gap right after a hold, so that a step can time the held beat
      if (next_index >= beat_data.size()) begin
        port_valid <= 1'b0;
      end else if (!released && (gaps_percent != 0) && ($urandom_range(99, 0) < gaps_percent)) begin
        port_valid <= 1'b0;
      end else begin
        port_valid <= 1'b1;
        port_data  <= beat_data[next_index];
        port_last  <= beat_last[next_index];
      end
    end
  end

  // Job state, as the job controller and the engine would see it
  bit                   job_filling = 1'b0;
  int                   job_rows = 0;
  int                   job_antennas = 0;
  int                   job_wordlines = 0;
  bit                   job_sysat = 1'b0;
  int                   job_samples = 0;
  longint               job_first_sample = -1;
  longint               job_last_sample = -1;
  int                   builds_issued = 0;
  int                   write_lasts = 0;
  int                   scales_issued = 0;
  bit                   fill_done_seen = 1'b0;
  bit                   fill_error_seen = 1'b0;
  bit                   fill_saturated_seen = 1'b0;
  bit                   ready_low[longint];

  // Engine model
  bit                   pass_open = 1'b0;
  pass_mode_e           pass_mode = PASS_NONE;
  int                   pass_wordline = 0;
  bit                   pass_bank = 1'b0;
  longint               write_due[$];
  int                   write_ctx[$];
  bit                   pair_mode = 1'b0;
  longint               bank_start[2] = '{-1, -1};
  int                   bank_antenna[2] = '{0, 0};

  function automatic void check_token(token_t token);
    int rows_native;
    int rows_reflected;
    if (!job_filling) begin
      tb_fail("token outside a fill");
      return;
    end
    if (token.first) begin
      if (pass_open) begin
        tb_fail("pass starts while the previous one is still issuing");
      end
      pass_open = 1'b1;
      pass_wordline = 0;
      pass_mode = token.mode;
      pass_bank = token.bank;
      if (token.mode == PASS_BUILD) begin
        if (builds_issued >= job_antennas) begin
          tb_fail("build pass beyond the job's antennas");
        end
        if (token.bank != 1'(builds_issued % 2)) begin
          tb_fail($sformatf("build pass %0d on bank %0d", builds_issued, token.bank));
        end
        bank_start[token.bank] = cycle;
        bank_antenna[token.bank] = builds_issued;
        builds_issued++;
      end else if (token.mode == PASS_SCALE) begin
        if (write_lasts != job_antennas) begin
          tb_fail($sformatf("scale pass after %0d of %0d build writes", write_lasts,
                            job_antennas));
        end
        scales_issued++;
      end else begin
        tb_fail($sformatf("token mode %0d", token.mode));
      end
    end else if (!pass_open) begin
      tb_fail("token without a pass");
      return;
    end
    if ((token.mode != pass_mode) || ((token.mode == PASS_BUILD) && (token.bank != pass_bank))) begin
      tb_fail("token mode or bank changed within a pass");
    end
    rows_native = pass_wordline;
    rows_reflected = LANES - 1 - pass_wordline;
    checks++;
    if (int'(token.wordline) != pass_wordline || int'(token.row_native) != rows_native
        || int'(token.row_reflected) != rows_reflected
        || token.native_present != (rows_native < job_rows)
        || token.reflected_present != (rows_reflected < job_rows)
        || token.first != (pass_wordline == 0)
        || token.last != (pass_wordline == job_wordlines - 1)) begin
      tb_fail($sformatf("token %p, expected wordline %0d of %0d", token, pass_wordline,
                        job_wordlines));
    end
    if (token.last) begin
      pass_open = 1'b0;
    end
    pass_wordline++;
  endfunction

  always @(posedge clk) begin
    src_write_last <= 1'b0;
    src_saturated  <= 1'b0;
    if (!rst_n) begin
      write_due.delete();
      write_ctx.delete();
      pass_open = 1'b0;
      bank_start = '{-1, -1};
    end else if (job_flush != '0) begin
      // The engine drops the flushed context's passes
      for (int index = write_due.size() - 1; index >= 0; index--) begin
        if (job_flush[write_ctx[index]]) begin
          write_due.delete(index);
          write_ctx.delete(index);
        end
      end
      if (job_flush[0]) begin
        pass_open = 1'b0;
        bank_start = '{-1, -1};
      end
    end else begin
      if (src_token.valid) begin
        if (!pair_mode) begin
          check_token(src_token);
        end
        if (src_token.mode == PASS_SCALE && job_sysat && src_token.wordline == '0) begin
          src_saturated <= 1'b1;
        end
        if (src_token.last) begin
          write_due.push_back(cycle + longint'($urandom_range(WRITE_LATENCY_MAX,
                                                              WRITE_LATENCY_MIN)));
          write_ctx.push_back(int'(src_token.ctx));
        end
      end
      if (write_due.size() != 0 && write_due[0] == cycle + 1) begin
        void'(write_due.pop_front());
        void'(write_ctx.pop_front());
        src_write_last <= 1'b1;
      end
      if (src_write_last && pass_mode == PASS_BUILD) begin
        write_lasts++;
      end
    end
  end

  // Each build pass may read sample r of its bank up to L + r cycles after
  // its first token
  always @(posedge clk) begin
    if (rst_n && job_filling) begin
      for (int bank = 0; bank < 2; bank++) begin
        if (bank_start[bank] >= 0 && cycle <= bank_start[bank] + 2 * job_rows) begin
          for (int row = 0; row < job_rows; row++) begin
            longint key;
            key = sample_key(current_job, bank_antenna[bank], row);
            if (cycle <= bank_start[bank] + job_rows + row && expected_sample.exists(key)) begin
              checks++;
              if (src_y_bank[bank][row] != expected_sample[key]) begin
                tb_fail($sformatf("bank %0d row %0d antenna %0d: (%0d, %0d), expected (%0d, %0d)",
                                  bank, row, bank_antenna[bank], src_y_bank[bank][row].re,
                                  src_y_bank[bank][row].im, expected_sample[key].re,
                                  expected_sample[key].im));
              end
            end
          end
        end
      end
    end
  end

  // Port and hand-off monitors. A sample follows its beat by a cycle, so it
  // is checked against the enable of the cycle its beat was taken in.
  logic take_enabled_q = 1'b0;

  always @(posedge clk) begin
    take_enabled_q <= stream_enable;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (port_wanted) begin
        tb_fail("beats wanted in reset");
      end
    end else begin
      if (!stream_enable && !port_ready) begin
        tb_fail("port_ready low while the stream is disabled");
      end
      // No window release here, so the wish for beats is the ready itself
      if (stream_enable && port_ready != port_wanted) begin
        tb_fail($sformatf("port_wanted %0d unlike port_ready %0d", port_wanted, port_ready));
      end
      if (job_filling && !port_ready) begin
        ready_low[cycle] = 1'b1;
      end
      if (sample_valid && !pair_mode) begin
        if (!job_filling || !take_enabled_q) begin
          tb_fail("sample taken outside an enabled fill");
        end
        // No bubble between two takes of the job, which came a cycle earlier
        if (job_last_sample >= 0) begin
          for (longint gap = job_last_sample; gap <= cycle - 2; gap++) begin
            if (ready_low.exists(gap)) begin
              tb_fail($sformatf("port_ready low in cycle %0d within the frame", gap));
            end
          end
        end
        if (job_first_sample < 0) begin
          job_first_sample = cycle;
        end
        job_last_sample = cycle;
        job_samples++;
      end
      if (fill_done[0]) begin
        fill_done_seen = 1'b1;
        fill_saturated_seen = fill_saturated[0];
      end
      if (fill_error[0]) begin
        fill_error_seen = 1'b1;
      end
    end
  end

  // Jobs that end in the cycle an owed tlast is dropped
  int unsigned owed_crossings = 0;

  always @(posedge clk) begin
    if (rst_n && job_end[0] && !job_filling && port_take && port_last) begin
      owed_crossings++;
    end
  end

  // Steps
  // Single jobs run in context 0, as the job controller of one context
  // drives the queue: a job that starts its fill owns the next frame, and a
  // job that ends without a fill drops one
  bit job_filled = 1'b0;

  task automatic pulse_fill_start();
    fill_start[0]  <= 1'b1;
    frame_push     <= 1'b1;
    frame_push_drop <= 1'b0;
    frame_push_ctx <= '0;
    job_filled = 1'b1;
    @(posedge clk);
    fill_start <= '0;
    frame_push <= 1'b0;
  endtask

  task automatic pulse_job_flush();
    job_flush[0] <= 1'b1;
    @(posedge clk);
    job_flush <= '0;
  endtask

  task automatic pulse_job_end();
    job_end[0]      <= 1'b1;
    frame_push      <= !job_filled;
    frame_push_drop <= 1'b1;
    job_filled = 1'b0;
    @(posedge clk);
    job_end    <= '0;
    frame_push <= 1'b0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_samples(int count, string what);
    int waited = 0;
    while (job_samples < count && waited < RESULT_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (job_samples < count) begin
      tb_fail($sformatf("%s: %0d samples after %0d cycles", what, job_samples, waited));
    end
  endtask

  task automatic start_fill(int rows, int antennas, int shift);
    job_params[0].sig_len      <= L_W'(rows);
    job_params[0].num_antennas <= M_W'(antennas);
    job_params[0].sample_shift <= 4'(shift);
    job_params[0].num_aps      <= '0;
    job_params[0].aps          <= '0;
    @(posedge clk);
    job_rows = rows;
    job_antennas = antennas;
    job_wordlines = (rows < int'(HALF)) ? rows : int'(HALF);
    job_filling = 1'b1;
    pulse_fill_start();
  endtask

  task automatic finish_job(int passes);
    pulse_job_end();
    job_filling = 1'b0;
    bank_start = '{-1, -1};
    if (passes >= 0 && builds_issued != passes) begin
      tb_fail($sformatf("%0d build passes, expected %0d", builds_issued, passes));
    end
  endtask

  task automatic block_reset();
    rst_n <= 1'b0;
    stream_enable <= 1'b0;
    @(posedge clk);
    job_filling = 1'b0;
    job_filled = 1'b0;
    wait_cycles(RESET_CYCLES - 1);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_job(int job, int kind, int rows, int antennas, int shift, int arg, int sysat,
                         int result, int saturated, int passes);
    int waited = 0;
    current_job = job;
    job_sysat = sysat[0];
    job_samples = 0;
    job_first_sample = -1;
    job_last_sample = -1;
    builds_issued = 0;
    write_lasts = 0;
    scales_issued = 0;
    fill_done_seen = 1'b0;
    fill_error_seen = 1'b0;
    ready_low.delete();
    if (kind == KIND_NO_FILL) begin
      wait_cycles(arg);
      finish_job(passes);
      return;
    end

    start_fill(rows, antennas, shift);
    unique case (kind)
      KIND_NORMAL: begin
        while (!fill_done_seen && !fill_error_seen && waited < RESULT_TIMEOUT) begin
          @(posedge clk);
          waited++;
        end
        checks++;
        if (result == RESULT_DONE) begin
          if (!fill_done_seen || fill_error_seen) begin
            tb_fail($sformatf("fill done %0d, error %0d, expected done", fill_done_seen,
                              fill_error_seen));
          end else if (fill_saturated_seen != saturated[0]) begin
            tb_fail($sformatf("fill saturated %0d, expected %0d", fill_saturated_seen,
                              saturated));
          end
          if (scales_issued != 1) begin
            tb_fail($sformatf("%0d scale passes", scales_issued));
          end
          if (gaps_percent == 0 && (job_samples != rows * antennas
                                    || job_last_sample - job_first_sample + 1 != job_samples)) begin
            tb_fail($sformatf("%0d samples in %0d cycles, expected %0d back to back",
                              job_samples, job_last_sample - job_first_sample + 1,
                              rows * antennas));
          end
        end else begin
          if (!fill_error_seen || fill_done_seen) begin
            tb_fail($sformatf("fill done %0d, error %0d, expected a stream error",
                              fill_done_seen, fill_error_seen));
          end
          pulse_job_flush();
        end
        wait_cycles(arg);
      end
      KIND_ABORT: begin
        wait_samples(arg, "abort");
        pulse_job_flush();
        wait_cycles(4);
      end
      KIND_DISABLED: begin
        wait_cycles(arg);
        if (job_samples != 0) begin
          tb_fail($sformatf("%0d samples taken while disabled", job_samples));
        end
        if (!fill_error_seen) begin
          tb_fail("a fill started with the stream disabled gave no stream error");
        end
        pulse_job_flush();
      end
      KIND_FLUSH_SCALE: begin
        while (scales_issued == 0 && waited < RESULT_TIMEOUT) begin
          @(posedge clk);
          waited++;
        end
        if (scales_issued == 0) begin
          tb_fail("no scale pass to flush");
        end
        pulse_job_flush();
        wait_cycles(12);
        if (fill_done_seen || fill_error_seen) begin
          tb_fail("fill ended after its flush");
        end
      end
      KIND_RESET: begin
        wait_samples(arg, "reset");
        block_reset();
        return;
      end
      KIND_DISABLE_FRAME: begin
        int samples;
        wait_samples(arg, "disable");
        if (fill_error_seen) begin
          tb_fail("stream error before the stream was disabled");
        end
        stream_enable <= 1'b0;
        wait_cycles(3);
        checks++;
        samples = job_samples;
        if (!fill_error_seen || fill_done_seen) begin
          tb_fail($sformatf("stream disabled in mid-frame: fill done %0d, error %0d, expected a stream error",
                            fill_done_seen, fill_error_seen));
        end
        pulse_job_flush();
        wait_cycles(20);
        if (job_samples != samples || samples > arg + 2 || fill_done_seen) begin
          tb_fail($sformatf("%0d samples, %0d three cycles after the stream was disabled, fill done %0d",
                            job_samples, samples, fill_done_seen));
        end
      end
      default: tb_fail($sformatf("job kind %0d", kind));
    endcase
    finish_job(passes);
  endtask

  // Two jobs queued together, one in each context, with dropped frames
  // between them, or the first ending early while the second waits
  localparam int PAIR_BOTH = 0;
  localparam int PAIR_END_BEFORE = 1;
  localparam int PAIR_END_MIDFRAME = 2;
  localparam int PAIR_DISABLE = 3;

  int     pair_job[2];
  int     pair_samples[2];
  int     pair_antenna[2];
  bit     pair_done[2];
  bit     pair_error[2];
  longint pair_last_sample[2];
  longint pair_done_cycle[2];

  // Cell-free jobs: one frame per AP, each checked against its own
  // samples, which the vectors list under job ID + AP
  bit     cf_mode = 1'b0;
  int     cf_frame[2];
  int     cf_frames[2];
  int     cf_scales[2];
  int     cf_antennas[2][NBANKS_MAX];
  int     cf_frame_samples[2];

  always @(posedge clk) begin
    if (rst_n && pair_mode) begin
      if (sample_valid) begin
        longint key;
        int     c;
        c = int'(sample_ctx);
        key = sample_key(pair_job[c], pair_antenna[c], int'(sample_row));
        checks++;
        if (!expected_sample.exists(key)) begin
          tb_fail($sformatf("context %0d took a sample of no frame it owns (antenna %0d row %0d)",
                            c, pair_antenna[c], sample_row));
        end else if (sample_word != expected_sample[key]) begin
          tb_fail($sformatf("context %0d antenna %0d row %0d: (%0d, %0d), expected (%0d, %0d)", c,
                            pair_antenna[c], sample_row, sample_word.re, sample_word.im,
                            expected_sample[key].re, expected_sample[key].im));
        end
        pair_samples[c]++;
        pair_last_sample[c] = cycle;
        cf_frame_samples[c]++;
        if (sample_antenna_end) begin
          pair_antenna[c]++;
          if (cf_mode && (pair_antenna[c] == cf_antennas[c][cf_frame[c] % NBANKS_MAX])) begin
            cf_frame[c]++;
            cf_frame_samples[c] = 0;
            pair_job[c]++;
            pair_antenna[c] = 0;
          end
        end
      end
      // Each frame's scale pass goes to the bank of its AP, in AP order
      if (cf_mode && src_token.valid && src_token.first && (src_token.mode == PASS_SCALE)) begin
        int c;
        c = int'(src_token.ctx);
        checks++;
        if ((cf_scales[c] >= cf_frames[c])
            || (src_token.ap_bank != job_bank(src_token.ctx, ap_bank_t'(cf_scales[c])))) begin
          tb_fail($sformatf("context %0d scale pass %0d in bank %0d of a %0d-frame job", c,
                            cf_scales[c], src_token.ap_bank, cf_frames[c]));
        end
        cf_scales[c]++;
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if (fill_done[c]) begin
          pair_done[c] = 1'b1;
          pair_done_cycle[c] = cycle;
        end
        if (fill_error[c]) begin
          pair_error[c] = 1'b1;
        end
      end
    end
  end

  // Pushes on consecutive cycles are one held pulse, so that no simulator
  // can merge the release of one push with the start of the next
  task automatic push_frames(bit drop, int c, int count);
    if (count == 0) begin
      return;
    end
    frame_push      <= 1'b1;
    frame_push_drop <= drop;
    frame_push_ctx  <= ctx_t'(c);
    repeat (count) @(posedge clk);
    frame_push <= 1'b0;
  endtask

  task automatic pulse_context(int c, bit start, bit flush, bit finish);
    fill_start[c] <= start;
    job_flush[c]  <= flush;
    job_end[c]    <= finish;
    @(posedge clk);
    fill_start <= '0;
    job_flush  <= '0;
    job_end    <= '0;
  endtask

  // The stream is disabled after ARG samples of both frames. Every fill
  // still running ends with a stream error, which the job controller turns
  // into a flush and the job's end; a first job whose frame was complete
  // finishes its fill.
  task automatic run_pair_disable(int rows, int antennas0, int arg);
    int waited;
    bit expect_error[2];
    int samples[2];
    expect_error[0] = arg < rows * antennas0;
    expect_error[1] = 1'b1;
    waited = 0;
    while (pair_samples[0] + pair_samples[1] < arg && waited < RESULT_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (pair_error[0] || pair_error[1]) begin
      tb_fail("stream error before the stream was disabled");
    end
    stream_enable <= 1'b0;
    wait_cycles(3);
    checks++;
    for (int c = 0; c < 2; c++) begin
      samples[c] = pair_samples[c];
      if (pair_error[c] != expect_error[c]) begin
        tb_fail($sformatf("stream disabled after %0d samples: context %0d error %0d, expected %0d",
                          arg, c, pair_error[c], expect_error[c]));
      end
    end

    // Written out per context: under Verilator a loop around a task that
    // waits for the clock ran only its first pass here
    if (expect_error[0]) begin
      pulse_context(0, 1'b0, 1'b1, 1'b0);
    end
    pulse_context(1, 1'b0, 1'b1, 1'b0);
    wait_cycles(4);
    if (expect_error[0]) begin
      pulse_context(0, 1'b0, 1'b0, 1'b1);
    end
    pulse_context(1, 1'b0, 1'b0, 1'b1);
    if (!expect_error[0]) begin
      waited = 0;
      while (!pair_done[0] && waited < RESULT_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      checks++;
      if (!pair_done[0] || pair_samples[0] != rows * antennas0) begin
        tb_fail($sformatf("context 0: fill done %0d after %0d samples, expected %0d",
                          pair_done[0], pair_samples[0], rows * antennas0));
      end
      pulse_context(0, 1'b0, 1'b0, 1'b1);
    end

    wait_cycles(20);
    checks++;
    for (int c = 0; c < 2; c++) begin
      if (expect_error[c] && (pair_done[c] || pair_samples[c] != samples[c])) begin
        tb_fail($sformatf("context %0d: fill done %0d, %0d samples after its stream error", c,
                          pair_done[c], pair_samples[c] - samples[c]));
      end
    end
    pair_mode = 1'b0;
    job_filled = 1'b0;
  endtask

  task automatic run_pair(int job, int kind, int rows, int antennas0, int shift0, int antennas1,
                          int shift1, int drops, int arg);
    int waited;
    int antennas[2];
    job_params_t [CONTEXTS-1:0] params;
    if (CONTEXTS < 2) begin
      $fatal(1, "tb_stream: a two-context step in a build of one context");
    end
    current_job = job;
    antennas = '{antennas0, antennas1};
    for (int c = 0; c < 2; c++) begin
      pair_job[c] = job + c;
      pair_samples[c] = 0;
      pair_antenna[c] = 0;
      pair_done[c] = 1'b0;
      pair_error[c] = 1'b0;
      pair_last_sample[c] = -1;
      pair_done_cycle[c] = -1;
    end
    pair_mode = 1'b1;
    // One nonblocking write of the whole array, because a loop index in a
    // nonblocking write is not kept by every simulator
    params = job_params;
    for (int c = 0; c < CONTEXTS; c++) begin
      params[c].sig_len      = L_W'(rows);
      params[c].num_antennas = M_W'(antennas[c]);
      params[c].sample_shift = 4'((c == 0) ? shift0 : shift1);
      params[c].num_aps      = '0;
      params[c].aps          = '0;
    end
    job_params <= params;
    @(posedge clk);

    // Job order: context 0, the failed jobs, context 1
    push_frames(1'b0, 0, 1);
    pulse_context(0, 1'b1, 1'b0, 1'b0);
    push_frames(1'b1, 0, drops);
    push_frames(1'b0, 1, 1);
    pulse_context(1, 1'b1, 1'b0, 1'b0);

    if (kind == PAIR_END_BEFORE) begin
      wait_cycles(arg);
      pulse_context(0, 1'b0, 1'b1, 1'b0);
      wait_cycles(3);
      pulse_context(0, 1'b0, 1'b0, 1'b1);
      source_releases++;
    end else if (kind == PAIR_END_MIDFRAME) begin
      waited = 0;
      while (pair_samples[0] < arg && waited < RESULT_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      pulse_context(0, 1'b0, 1'b1, 1'b0);
      wait_cycles(4);
      pulse_context(0, 1'b0, 1'b0, 1'b1);
    end else if (kind == PAIR_DISABLE) begin
      run_pair_disable(rows, antennas0, arg);
      return;
    end

    waited = 0;
    while (!(pair_done[1] && (pair_done[0] || kind != PAIR_BOTH)) && waited < RESULT_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);

    checks++;
    if (pair_error[0] || pair_error[1]) begin
      tb_fail($sformatf("stream error in context 0 %0d, context 1 %0d", pair_error[0],
                        pair_error[1]));
    end
    if (!pair_done[1] || pair_samples[1] != rows * antennas1) begin
      tb_fail($sformatf("context 1: fill done %0d after %0d samples, expected %0d", pair_done[1],
                        pair_samples[1], rows * antennas1));
    end
    if (kind == PAIR_BOTH) begin
      if (!pair_done[0] || pair_samples[0] != rows * antennas0) begin
        tb_fail($sformatf("context 0: fill done %0d after %0d samples, expected %0d",
                          pair_done[0], pair_samples[0], rows * antennas0));
      end else if (pair_done_cycle[0] > pair_done_cycle[1]) begin
        tb_fail("context 1 filled before context 0");
      end
    end else begin
      if (pair_done[0]) begin
        tb_fail("context 0 filled after its job ended");
      end
      if (kind == PAIR_END_BEFORE && pair_samples[0] != 0) begin
        tb_fail($sformatf("context 0 took %0d samples after its job ended", pair_samples[0]));
      end
    end

    if (kind == PAIR_BOTH) begin
      pulse_context(0, 1'b0, 1'b0, 1'b1);
    end
    pulse_context(1, 1'b0, 1'b0, 1'b1);
    pair_mode = 1'b0;
    job_filled = 1'b0;
  endtask

  localparam int CF_NORMAL = 0;
  localparam int CF_DROPPED = 1;
  localparam int CF_FAIL_THIRD = 2;
  localparam int CF_BANK_WAIT = 3;
  localparam int CF_TWO = 4;
  localparam int CF_DISABLE_BETWEEN = 5;

  // Job parameters of a cell-free job of frames AP 0 to frames - 1; the
  // descriptor's own antenna count and shift must not be used
  function automatic job_params_t cf_params(job_params_t params, int job, int rows, int frames,
                                            int antennas[NBANKS_MAX]);
    params.sig_len      = L_W'(rows);
    params.num_aps      = APS_W'(frames);
    params.num_antennas = M_W'(M_MIN + 1);
    params.sample_shift = 4'(7);
    params.aps          = '0;
    for (int ap = 0; ap < frames; ap++) begin
      params.aps[ap].num_antennas = M_W'(antennas[ap]);
      params.aps[ap].sample_shift = 4'((job + ap) % 8);
      params.aps[ap].weight       = WEIGHT_ONE;
    end
    return params;
  endfunction

  task automatic push_counted(bit drop, int c, int count);
    frame_push       <= 1'b1;
    frame_push_drop  <= drop;
    frame_push_ctx   <= ctx_t'(c);
    frame_push_count <= AP_WORD_B_W'(count);
    @(posedge clk);
    frame_push       <= 1'b0;
    frame_push_count <= AP_WORD_B_W'(1);
  endtask

  task automatic run_cell_free(int job, int kind, int rows, int frames, int antennas0,
                               int antennas1, int antennas2, int antennas3, int arg);
    int waited;
    int users;
    int antennas[NBANKS_MAX];
    job_params_t [CONTEXTS-1:0] params;
    users = (kind == CF_TWO) ? 2 : 1;
    if ((users > CONTEXTS) || (frames > int'(NBANKS)) || (frames < 1)) begin
      $fatal(1, "tb_stream: a cell-free step of %0d frames beyond the build", frames);
    end
    current_job = job;
    antennas = '{antennas0, antennas1, antennas2, antennas3};
    for (int c = 0; c < 2; c++) begin
      pair_job[c] = job + c * frames;
      pair_samples[c] = 0;
      pair_antenna[c] = 0;
      pair_done[c] = 1'b0;
      pair_error[c] = 1'b0;
      pair_done_cycle[c] = -1;
      cf_frame[c] = 0;
      cf_frames[c] = (c < users) ? frames : 0;
      cf_scales[c] = 0;
      cf_frame_samples[c] = 0;
      cf_antennas[c] = antennas;
    end
    pair_mode = 1'b1;
    cf_mode = 1'b1;

    // A failed descriptor owes every frame its AP word names
    if (kind == CF_DROPPED) begin
      push_counted(1'b1, 0, frames);
      pair_mode = 1'b0;
      cf_mode = 1'b0;
      return;
    end

    params = job_params;
    for (int c = 0; c < users; c++) begin
      params[c] = cf_params(params[c], job + c * frames, rows, frames, antennas);
    end
    job_params <= params;
    if (kind == CF_BANK_WAIT) begin
      banks_held[0] <= 1'b0;
    end
    @(posedge clk);
    for (int c = 0; c < users; c++) begin
      push_counted(1'b0, c, frames);
      pulse_context(c, 1'b1, 1'b0, 1'b0);
    end

    // The job waits for its banks with its frame offered: tready stays low
    if (kind == CF_BANK_WAIT) begin
      int offered;
      offered = 0;
      for (int step = 0; step < arg; step++) begin
        @(posedge clk);
        checks++;
        offered += int'(port_valid);
        if (port_ready || port_wanted || sample_valid) begin
          tb_fail("beat taken or wanted for a job that does not hold its banks");
        end
      end
      if (offered == 0) begin
        tb_fail("no beat offered while the job waited for its banks");
      end
      banks_held[0] <= 1'b1;
    end

    // The stream is disabled while the source waits after frame ARG - 1.
    // The job still fills, so it ends with a stream error, and its later
    // frames are dropped once the source goes on.
    if (kind == CF_DISABLE_BETWEEN) begin
      int samples;
      waited = 0;
      while (!(source_at_hold && (cf_frame[0] == arg)) && waited < RESULT_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      checks++;
      if (!source_at_hold || (cf_frame[0] != arg) || !frame_open || pair_error[0]
          || pair_done[0]) begin
        tb_fail($sformatf("between frames: at hold %0d, frame %0d, open %0d, error %0d, done %0d",
                          source_at_hold, cf_frame[0], frame_open, pair_error[0],
                          pair_done[0]));
      end
      stream_enable <= 1'b0;
      wait_cycles(3);
      checks++;
      if (!pair_error[0] || pair_done[0]) begin
        tb_fail($sformatf("stream disabled between frames: done %0d, error %0d, expected a stream error",
                          pair_done[0], pair_error[0]));
      end
      pulse_context(0, 1'b0, 1'b1, 1'b0);
      wait_cycles(4);
      pulse_context(0, 1'b0, 1'b0, 1'b1);
      samples = pair_samples[0];
      source_releases++;
      wait_cycles(20);
      checks++;
      if (pair_done[0] || (pair_samples[0] != samples)) begin
        tb_fail($sformatf("failed job: done %0d, %0d samples after its stream error",
                          pair_done[0], pair_samples[0] - samples));
      end
      pair_mode = 1'b0;
      cf_mode = 1'b0;
      job_filled = 1'b0;
      return;
    end

    // A failure in the third frame: the rest of it and every later frame
    // are dropped
    if (kind == CF_FAIL_THIRD) begin
      waited = 0;
      while (!((cf_frame[0] == 2) && (cf_frame_samples[0] >= arg)) && waited < RESULT_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      if (cf_frame[0] != 2) begin
        tb_fail($sformatf("failure meant for the third frame came in frame %0d", cf_frame[0]));
      end
      pulse_context(0, 1'b0, 1'b1, 1'b0);
      wait_cycles(4);
      pulse_context(0, 1'b0, 1'b0, 1'b1);
      wait_cycles(8);
      checks++;
      if (pair_done[0] || pair_error[0] || (cf_scales[0] != 2)) begin
        tb_fail($sformatf("failed job: done %0d, error %0d, %0d scale passes", pair_done[0],
                          pair_error[0], cf_scales[0]));
      end
      pair_mode = 1'b0;
      cf_mode = 1'b0;
      return;
    end

    waited = 0;
    while (!(pair_done[0] && (pair_done[1] || users < 2)) && waited < RESULT_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    for (int c = 0; c < users; c++) begin
      int beats;
      beats = 0;
      for (int ap = 0; ap < frames; ap++) begin
        beats += rows * antennas[ap];
      end
      checks++;
      if (!pair_done[c] || pair_error[c] || (pair_samples[c] != beats)
          || (cf_scales[c] != frames) || (cf_frame[c] != frames)) begin
        tb_fail($sformatf("context %0d: done %0d, error %0d, %0d of %0d samples, %0d frames, %0d scale passes",
                          c, pair_done[c], pair_error[c], pair_samples[c], beats, cf_frame[c],
                          cf_scales[c]));
      end
    end
    if ((users == 2) && (pair_done_cycle[0] > pair_done_cycle[1])) begin
      tb_fail("context 1 filled before context 0");
    end
    for (int c = 0; c < users; c++) begin
      pulse_context(c, 1'b0, 1'b0, 1'b1);
    end
    pair_mode = 1'b0;
    cf_mode = 1'b0;
    job_filled = 1'b0;
  endtask

  function automatic void split_words(string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int index = 0; index < line.len(); index++) begin
      if (line[index] == " " || line[index] == "\n" || line[index] == "\t") begin
        if (word.len() != 0) begin
          words.push_back(word);
        end
        word = "";
      end else begin
        word = {word, line.substr(index, index)};
      end
    end
    if (word.len() != 0) begin
      words.push_back(word);
    end
  endfunction

  task automatic run_script();
    int    file;
    string line;
    string command;
    string words[$];
    int    fields[10];
    int    count;
    int    waited;
    int    errors_before;
    int    crossings_before;

    file = $fopen({vectors, "/script.txt"}, "r");
    if (file == 0) begin
      $fatal(1, "tb_stream: no script.txt in %s", vectors);
    end
    while ($fgets(line, file)) begin
      // Words are split here, because the count that $sscanf returns for a
      // short line differs between simulators
      split_words(line, words);
      count = words.size();
      command = (count > 0) ? words[0] : "";
      for (int index = 1; index < count && index <= 10; index++) begin
        if ($sscanf(words[index], "%d", fields[index-1]) != 1) begin
          $fatal(1, "tb_stream: unparsed number in '%s'", line);
        end
      end
      errors_before = tb_errors + checker_failures();
      if (count <= 0) begin
        continue;
      end else if (command == "end") begin
        break;
      end else if (command == "enable" && count == 2) begin
        stream_enable <= fields[0][0];
        @(posedge clk);
      end else if (command == "go" && count == 1) begin
        source_releases++;
      end else if (command == "wait_held" && count == 1) begin
        waited = 0;
        while (!source_at_hold && waited < RESULT_TIMEOUT) begin
          @(posedge clk);
          waited++;
        end
        if (!source_at_hold) begin
          tb_fail("the source never reached its hold");
        end
      end else if (command == "cross" && count == 1) begin
        // The source is released between edges, so that its held beat and
        // the job's end reach the block at the same edge
        crossings_before = owed_crossings;
        @(negedge clk);
        source_releases++;
        @(posedge clk);
        pulse_job_end();
        @(posedge clk);
        checks++;
        if (owed_crossings != crossings_before + 1) begin
          tb_fail("the job's end missed the cycle of the owed tlast");
        end
      end else if (command == "wait" && count == 2) begin
        wait_cycles(fields[0]);
      end else if (command == "idle" && count == 2) begin
        // One cycle for the completion to reach the owed count
        wait_cycles(2);
        for (int step = 0; step < fields[0]; step++) begin
          checks++;
          if (port_ready || port_wanted) begin
            tb_fail("port_ready or port_wanted high between jobs with nothing owed");
          end
          @(posedge clk);
        end
      end else if (command == "pair" && count == 10) begin
        run_pair(fields[0], fields[1], fields[2], fields[3], fields[4], fields[5], fields[6],
                 fields[7], fields[8]);
        if (tb_errors + checker_failures() == errors_before) begin
          jobs_passed += 2;
        end else begin
          jobs_failed += 2;
        end
        continue;
      end else if (command == "frames" && count == 10) begin
        run_cell_free(fields[0], fields[1], fields[2], fields[3], fields[4], fields[5], fields[6],
                      fields[7], fields[8]);
        if (tb_errors + checker_failures() == errors_before) begin
          jobs_passed++;
        end else begin
          jobs_failed++;
        end
        continue;
      end else if (command == "job" && count == 11) begin
        run_job(fields[0], fields[1], fields[2], fields[3], fields[4], fields[5], fields[6],
                fields[7], fields[8], fields[9]);
        if (tb_errors + checker_failures() == errors_before) begin
          jobs_passed++;
        end else begin
          jobs_failed++;
        end
        continue;
      end else begin
        $fatal(1, "tb_stream: unparsed step '%s'", line);
      end
      if (tb_errors + checker_failures() != errors_before) begin
        jobs_failed++;
      end
    end
    $fclose(file);
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", jobs_passed, jobs_failed + 1);
      $fatal(1, "tb_stream: watchdog after %0d cycles", cycle);
    end
  end

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $fatal(1, "tb_stream: +vectors=DIR missing");
    end
    void'($value$plusargs("gaps=%d", gaps_percent));
    load_vectors();

    wait_cycles(3);
    rst_n <= 1'b1;
    @(posedge clk);
    run_script();
    wait_cycles(10);

    $display("%0d checks, %0d testbench errors, %0d checker failures", checks, tb_errors,
             checker_failures());
    // Errors outside any step still fail the run
    if (jobs_failed == 0 && (tb_errors != 0 || checker_failures() != 0)) begin
      jobs_failed = 1;
    end
    // Summary ahead of the error, which stops some simulators at once
    $display("%0d passed, %0d failed", jobs_passed, jobs_failed);
    if (jobs_failed != 0 || tb_errors != 0 || checker_failures() != 0) begin
      $error("tb_stream: failures");
    end
    $finish;
  end

endmodule
