// Datapath unit testbench: one short job through dmn_engine against the full-matrix vectors,
// optionally after building Σ_y from antenna samples, or two jobs interleaved on the datapath units
module tb_datapath;
  import dmn_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  job_params_t                job_params;
  logic                       engine_start;
  logic                       job_flush;
  logic                       engine_done;
  engine_stats_t              engine_stats;
  logic                       engine_busy;
  logic                       sy_wr_valid;
  logic          [  WL_W-1:0] sy_wr_wordline;
  sy_line_t                   sy_wr_line;
  token_t                     src_token;
  y_line_t       [       1:0] src_y_bank;
  logic                       src_flags_clear;
  logic                       src_write_last;
  logic                       src_saturated;
  logic                       sig_rd_valid;
  logic          [USER_W-1:0] sig_rd_user;
  sig_word_t                  sig_rd_data;
  logic                       gamma_rd_valid;
  logic          [USER_W-1:0] gamma_rd_user;
  gamma_t                     gamma_rd_data;
  logic                       gamma_wr_valid;
  logic          [USER_W-1:0] gamma_wr_user;
  gamma_t                     gamma_wr_data;
  logic                       rec_valid;
  logic                       rec_ready;
  conv_record_t               rec;

  dmn_engine u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_params     (job_params),
      .engine_start   (engine_start),
      .job_flush      (job_flush),
      .banks_held     (1'b1),
      .engine_done    (engine_done),
      .engine_stats   (engine_stats),
      .engine_busy    (engine_busy),
      .sy_wr_valid    (sy_wr_valid),
      .sy_wr_bank     ('0),
      .sy_wr_wordline (sy_wr_wordline),
      .sy_wr_line     (sy_wr_line),
      .src_token      (src_token),
      .src_y_bank     (src_y_bank),
      .src_flags_clear(src_flags_clear),
      .src_flags_bank ('0),
      .src_write_last (src_write_last),
      .src_saturated  (src_saturated),
      .src_window_valid(1'b0),
      .src_window     ('0),
      .src_blocked    (),
      .src_room       (),
      .sig_rd_valid   (sig_rd_valid),
      .sig_rd_user    (sig_rd_user),
      .sig_rd_data    (sig_rd_data),
      .gamma_rd_valid (gamma_rd_valid),
      .gamma_rd_user  (gamma_rd_user),
      .gamma_rd_data  (gamma_rd_data),
      .gamma_wr_valid (gamma_wr_valid),
      .gamma_wr_user  (gamma_wr_user),
      .gamma_wr_data  (gamma_wr_data),
      .rec_valid      (rec_valid),
      .rec_ready      (rec_ready),
      .rec            (rec)
  );

  // Signature and γ̂ stores
  sig_word_t sig_mem   [K_MAX];
  gamma_t    gamma_mem [K_MAX];

  always @(posedge clk) begin
    if (sig_rd_valid) begin
      sig_rd_data <= sig_mem[sig_rd_user];
    end
    if (gamma_rd_valid) begin
      gamma_rd_data <= gamma_mem[gamma_rd_user];
    end
    if (gamma_wr_valid) begin
      gamma_mem[gamma_wr_user] <= gamma_wr_data;
    end
  end

  always @(posedge clk) begin
    rec_ready <= ($urandom_range(3) != 0);
  end

  // Checks
  int passed = 0;
  int failed = 0;

  task automatic check(string what, longint got, longint expected);
    if (got == expected) begin
      passed++;
    end else begin
      failed++;
      $error("%s: got %0d, expected %0d", what, got, expected);
    end
  endtask

  // Expected values, in event order
  longint b_queue[$];
  longint c_queue[$];
  longint s_queue[$];
  longint t_queue[$];
  longint r_queue[$];
  longint e_queue[$];
  longint d_queue[$];
  longint gamma_queue[$];
  longint u_queue[$];
  longint user_queue[$];
  longint k_queue[$];
  longint z_queue[$];
  longint f_queue[$];

  int num_rows;
  int num_users;
  int sweeps;
  longint inv_sigma2;
  longint exit_threshold;
  longint decision_threshold;
  int wordlines;

  // Σ_y upper triangle from the input file
  longint sy_re[LANES][LANES];
  longint sy_im[LANES][LANES];

  task automatic read_vectors(string folder);
    int        fd;
    int        count;
    string     tag;
    int        r;
    int        j;
    longint    value [6];
    sig_word_t word;

    fd = $fopen({folder, "/input.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/input.txt", folder);
    end
    forever begin
      count = $fscanf(fd, "%s", tag);
      if (count != 1 || tag == "X") begin
        break;
      end
      if (tag == "P") begin
        count = $fscanf(
            fd,
            "%d %d %d %d %d %d",
            num_rows,
            num_users,
            sweeps,
            inv_sigma2,
            exit_threshold,
            decision_threshold
        );
      end else if (tag == "A") begin
        count = $fscanf(fd, "%d %h", r, word);
        sig_mem[r] = word;
      end else if (tag == "Y") begin
        count = $fscanf(fd, "%d %d %d %d", r, j, value[0], value[1]);
        sy_re[r][j] = value[0];
        sy_im[r][j] = value[1];
      end else begin
        $fatal(1, "unknown input tag %s", tag);
      end
    end
    $fclose(fd);
  endtask

  task automatic read_expected(string folder);
    int     fd;
    int     count;
    string  tag;
    int     r;
    int     j;
    longint value [6];

    b_queue.delete();
    c_queue.delete();
    s_queue.delete();
    t_queue.delete();
    r_queue.delete();
    e_queue.delete();
    d_queue.delete();
    gamma_queue.delete();
    u_queue.delete();
    user_queue.delete();
    k_queue.delete();
    z_queue.delete();
    f_queue.delete();
    fd = $fopen({folder, "/expect.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/expect.txt", folder);
    end
    forever begin
      count = $fscanf(fd, "%s", tag);
      if (count != 1) begin
        break;
      end
      if (tag == "U") begin
        count = $fscanf(fd, "%d %d", value[0], value[1]);
        user_queue.push_back(value[0]);
        u_queue.push_back(value[1]);
      end else if (tag == "K") begin
        count = $fscanf(fd, "%d", value[0]);
        k_queue.push_back(value[0]);
      end else if (tag == "Z") begin
        count = $fscanf(fd, "%d %d", r, j);
        z_queue.push_back(longint'(r));
        z_queue.push_back(longint'(j));
      end else if (tag == "F") begin
        count = $fscanf(fd, "%d", value[0]);
        f_queue.push_back(value[0]);
      end else if (tag == "B") begin
        count = $fscanf(fd, "%d %d %d", r, value[0], value[1]);
        b_queue.push_back(value[0]);
        b_queue.push_back(value[1]);
      end else if (tag == "C") begin
        count = $fscanf(fd, "%d", value[0]);
        c_queue.push_back(value[0]);
      end else if (tag == "S") begin
        count = $fscanf(fd, "%d %d %d %d", r, j, value[0], value[1]);
        s_queue.push_back(value[0]);
        s_queue.push_back(value[1]);
      end else if (tag == "T") begin
        count =
            $fscanf(fd, "%d %d %d %d %d %d", r, value[0], value[1], value[2], value[3], value[4]);
        for (int i = 0; i < 5; i++) begin
          t_queue.push_back(value[i]);
        end
      end else if (tag == "R") begin
        count = $fscanf(fd, "%d %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4],
                        value[5]);
        for (int i = 0; i < 6; i++) begin
          r_queue.push_back(value[i]);
        end
      end else if (tag == "E") begin
        count = $fscanf(fd, "%d %d %d %d", value[0], value[1], value[2], value[3]);
        for (int i = 0; i < 4; i++) begin
          e_queue.push_back(value[i]);
        end
      end else if (tag == "D") begin
        count = $fscanf(fd, "%d %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4],
                        value[5]);
        for (int i = 0; i < 6; i++) begin
          d_queue.push_back(value[i]);
        end
      end else begin
        $fatal(1, "unknown expect tag %s", tag);
      end
    end
    $fclose(fd);
  endtask

  // Folded Σ_y wordline as the covariance source writes it
  function automatic sy_line_t fold_sigma_y(int w);
    sy_line_t line;
    int       reflected;
    line = '0;
    reflected = LANES - 1 - w;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane == w) begin
        line[lane].re = SY_W'(sy_re[w][w]);
        line[lane].im = (reflected < num_rows) ? SY_W'(sy_re[reflected][reflected]) : '0;
      end else if (lane > w) begin
        if (lane < num_rows) begin
          line[lane].re = SY_W'(sy_re[w][lane]);
          line[lane].im = SY_W'(sy_im[w][lane]);
        end
      end else if (LANES - 1 - lane < num_rows) begin
        line[lane].re = SY_W'(sy_re[reflected][LANES-1-lane]);
        line[lane].im = SY_W'(sy_im[reflected][LANES-1-lane]);
      end
    end
    return line;
  endfunction

  // Σ⁻¹ as written back, seen at the write port
  logic [LANES-1:0][1:0][SI_W-1:0] si_shadow[HALF];

  always @(posedge clk) begin
    if (u_dut.u_si_mem.wr_valid) begin
      si_shadow[u_dut.u_si_mem.wr_wordline] <= u_dut.u_si_mem.wr_line;
    end
  end

  // Element (r, j), r <= j, of the stored triangle
  function automatic void stored_element(int r, int j, output longint re, output longint im);
    int w;
    int lane;
    int part;
    logic [HALF-1:0] written;
    logic signed [SI_W-1:0] part_re;
    logic signed [SI_W-1:0] part_im;
    written = u_dut.u_si_mem.written[0];
    w = (r < HALF) ? r : LANES - 1 - r;
    lane = (r < HALF) ? j : LANES - 1 - j;
    if (!written[w]) begin
      re = (r == j) ? (inv_sigma2 << 4) : 0;
      im = 0;
    end else if (r == j) begin
      part = (r < HALF) ? 0 : 1;
      part_re = si_shadow[w][lane][part];
      re = longint'(part_re);
      im = 0;
    end else begin
      part_re = si_shadow[w][lane][0];
      part_im = si_shadow[w][lane][1];
      re = longint'(part_re);
      im = longint'(part_im);
    end
  endfunction

  // Monitors
  int     cycle = 0;
  int     last_progress = 0;
  int     update_count = 0;
  int     wordline_seen = 0;
  int     last_result_cycle = -1;
  int     min_update_cycles = 0;
  int     max_update_cycles = 0;
  int     steady_updates = 0;
  longint steady_total = 0;
  logic   done_seen = 1'b0;
  logic   checking = 1'b0;
  int     si_reads = 0;
  int     si_writes = 0;
  int     clamp_checks = 0;
  logic   flag_due = 1'b0;
  longint flag_expected = 0;

  always @(posedge clk) begin
    cycle = cycle + 1;
  end

  // Σ⁻¹ accesses of one update, a read served from a flag included
  always @(posedge clk) begin
    if (rst_n && u_dut.si_rd_token.valid) begin
      si_reads++;
    end
    if (rst_n && u_dut.si_wr_valid) begin
      si_writes++;
    end
  end

  // Lanes that flagged a clamp of the word they wrote back, by wordline
  logic [HALF-1:0][LANES-1:0] clamp_seen;

  always @(posedge clk) begin
    if (!rst_n || !checking) begin
      clamp_seen <= '0;
    end else if (u_dut.c_valid[0]) begin
      clamp_seen <= '0;
    end else if (u_dut.u_si_mem.wr_valid) begin
      clamp_seen[u_dut.u_si_mem.wr_wordline] <= u_dut.u_array.term_saturated;
    end
  end

  // Elements (r, j) that the update clamps, in the folded layout
  function automatic logic [HALF-1:0][LANES-1:0] expected_clamps();
    logic   [HALF-1:0][LANES-1:0] clamps;
    longint                       count;
    int                           r;
    int                           j;
    clamps = '0;
    count  = k_queue.pop_front();
    for (longint element = 0; element < count; element++) begin
      r = int'(z_queue.pop_front());
      j = int'(z_queue.pop_front());
      if (r < HALF) begin
        clamps[r][j] = 1'b1;
      end else begin
        clamps[LANES-1-r][LANES-1-j] = 1'b1;
      end
    end
    return clamps;
  endfunction

  // b, c and the written-back Σ⁻¹ when c reaches the scalar
  always @(posedge clk) begin
    if (rst_n && checking && u_dut.c_valid[0]) begin
      longint                        re;
      longint                        im;
      longint                        pending;
      b_word_t                       b;
      logic    [HALF-1:0][LANES-1:0] clamps;
      string                         what;
      last_progress = cycle;
      pending = u_queue.pop_front();
      check($sformatf("update %0d Σ⁻¹ reads", update_count), longint'(si_reads),
            longint'(wordlines));
      check($sformatf("update %0d Σ⁻¹ writes", update_count), longint'(si_writes),
            (pending != 0) ? longint'(wordlines) : 0);
      si_reads = 0;
      si_writes = 0;
      clamps = expected_clamps();
      for (int w = 0; w < HALF; w++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (clamps[w][lane] || clamp_seen[w][lane]) begin
            what = $sformatf("update %0d clamp of wordline %0d lane %0d", update_count, w, lane);
            check(what, longint'(clamp_seen[w][lane]), longint'(clamps[w][lane]));
            clamp_checks++;
          end
        end
      end
      for (int r = 0; r < num_rows; r++) begin
        b = u_dut.col_b[0][r];
        check($sformatf("update %0d b[%0d].re", update_count, r), longint'(b.re),
              b_queue.pop_front());
        check($sformatf("update %0d b[%0d].im", update_count, r), longint'(b.im),
              b_queue.pop_front());
      end
      check($sformatf("update %0d c", update_count), longint'(u_dut.c_value), c_queue.pop_front());
      for (int r = 0; r < num_rows; r++) begin
        for (int j = r; j < num_rows; j++) begin
          stored_element(r, j, re, im);
          check($sformatf("update %0d S(%0d,%0d).re", update_count, r, j), re, s_queue.pop_front());
          check($sformatf("update %0d S(%0d,%0d).im", update_count, r, j), im, s_queue.pop_front());
        end
      end
    end
  end

  // Row sums of the Σ_y pass and the row broadcast of b
  always @(posedge clk) begin
    if (rst_n && checking && u_dut.q_valid[0]) begin
      longint  reflected_present;
      b_word_t b_native;
      b_word_t b_reflected;
      t_part_t native_re;
      t_part_t native_im;
      t_part_t reflected_re;
      t_part_t reflected_im;
      native_re = u_dut.native_sum.re;
      native_im = u_dut.native_sum.im;
      reflected_re = u_dut.reflected_sum.re;
      reflected_im = u_dut.reflected_sum.im;
      reflected_present = t_queue.pop_front();
      check($sformatf("update %0d t[%0d].re", update_count, wordline_seen), longint'(native_re),
            t_queue.pop_front());
      check($sformatf("update %0d t[%0d].im", update_count, wordline_seen), longint'(native_im),
            t_queue.pop_front());
      check($sformatf("update %0d t[%0d].re", update_count, LANES - 1 - wordline_seen),
            longint'(reflected_re), t_queue.pop_front());
      check($sformatf("update %0d t[%0d].im", update_count, LANES - 1 - wordline_seen),
            longint'(reflected_im), t_queue.pop_front());
      check("reflected row present", longint'(u_dut.sum_token.reflected_present),
            reflected_present);
      b_native = u_dut.row_b_native;
      b_reflected = u_dut.row_b_reflected;
      check("row broadcast b native", longint'(b_native), longint'(u_dut.col_b[0][wordline_seen]));
      if (reflected_present != 0) begin
        check("row broadcast b reflected", longint'(b_reflected),
              longint'(u_dut.col_b[0][LANES-1-wordline_seen]));
      end
      check("q_last on the last wordline", longint'(u_dut.sum_token.last),
            longint'(wordline_seen == wordlines - 1));
      wordline_seen = u_dut.sum_token.last ? 0 : wordline_seen + 1;
    end
  end

  // Scalar results, γ̂ writes and the cycles between updates
  always @(posedge clk) begin
    if (rst_n && checking && u_dut.result_valid[0]) begin
      longint user;
      last_progress = cycle;
      user = r_queue.pop_front();
      check($sformatf("update %0d d", update_count), longint'(u_dut.result_d[0]), r_queue.pop_front());
      check($sformatf("update %0d g", update_count), longint'(u_dut.result_g[0]), r_queue.pop_front());
      gamma_queue.push_back(user);
      gamma_queue.push_back(r_queue[0]);
      check($sformatf("update %0d gamma", update_count), longint'(u_dut.result_gamma[0]),
            r_queue.pop_front());
      check($sformatf("update %0d rejected", update_count), longint'(u_dut.result_rejected[0]),
            r_queue.pop_front());
      flag_expected = r_queue.pop_front();
      flag_due = 1'b1;
      if (last_result_cycle >= 0 && (update_count % num_users) != 0) begin
        int span;
        span = cycle - last_result_cycle;
        if (steady_updates == 0 || span < min_update_cycles) begin
          min_update_cycles = span;
        end
        if (span > max_update_cycles) begin
          max_update_cycles = span;
        end
        steady_updates++;
        steady_total += longint'(span);
      end
      last_result_cycle = cycle;
      update_count++;
    end
    if (flag_due && !u_dut.result_valid[0]) begin
      check($sformatf("update %0d SATURATED so far", update_count - 1),
            longint'(engine_stats.saturated), flag_expected);
      flag_due = 1'b0;
    end
    if (rst_n && checking && gamma_wr_valid) begin
      check("gamma write user", longint'(gamma_wr_user), gamma_queue.pop_front());
      check("gamma write value", longint'(gamma_wr_data), gamma_queue.pop_front());
    end
  end

  // Convergence records and the end of the job
  always @(posedge clk) begin
    if (rst_n && checking && rec_valid && rec_ready) begin
      check("record sweep", longint'(rec.sweep), e_queue.pop_front());
      check("record active count", longint'(rec.active_count), e_queue.pop_front());
      check("record max |d|", longint'(rec.max_abs_d), e_queue.pop_front());
      check("record rejected count", longint'(rec.rejected_count), e_queue.pop_front());
    end
    if (rst_n && checking && engine_done) begin
      check("stats updates", longint'(engine_stats.updates), d_queue.pop_front());
      check("stats sweeps", longint'(engine_stats.sweeps), d_queue.pop_front());
      check("stats active count", longint'(engine_stats.active_count), d_queue.pop_front());
      check("stats rejected", longint'(engine_stats.rejected), d_queue.pop_front());
      check("stats early exit", longint'(engine_stats.early_exit), d_queue.pop_front());
      check("stats saturated", longint'(engine_stats.saturated), d_queue.pop_front());
      done_seen = 1'b1;
    end
  end

  // Σ_y build from antenna samples: the samples, the accumulator after the
  // last antenna and the wordlines whose scaling clamps a part
  localparam int unsigned BUILD_WAIT_CYCLES = 200;

  int          num_antennas = 0;
  int          inv_m = 0;
  int          stall_percent = 0;
  y_word_t     y_sample     [M_MAX][LANES];
  longint      acc_re       [LANES][LANES];
  longint      acc_im       [LANES][LANES];
  logic        scale_flag   [HALF];
  int          scale_writes = 0;
  int          write_last_count = 0;
  int          bank_first_cycle[2];

  task automatic read_build(string folder);
    int fd;
    int count;
    string tag;
    int m;
    int r;
    int j;
    longint value[2];

    fd = $fopen({folder, "/build.txt"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s/build.txt", folder);
    end
    forever begin
      count = $fscanf(fd, "%s", tag);
      if (count != 1 || tag == "X") begin
        break;
      end
      if (tag == "M") begin
        count = $fscanf(fd, "%d %d %d", num_antennas, inv_m, stall_percent);
      end else if (tag == "V") begin
        count = $fscanf(fd, "%d %d %d %d", m, r, value[0], value[1]);
        y_sample[m][r].re = SAMPLE_W'(value[0]);
        y_sample[m][r].im = SAMPLE_W'(value[1]);
      end else if (tag == "G") begin
        count = $fscanf(fd, "%d %d %d %d", r, j, value[0], value[1]);
        acc_re[r][j] = value[0];
        acc_im[r][j] = value[1];
      end else if (tag == "N") begin
        count = $fscanf(fd, "%d %d", r, value[0]);
        scale_flag[r] = value[0] != 0;
      end else begin
        $fatal(1, "unknown build tag %s", tag);
      end
    end
    $fclose(fd);
    if (num_antennas < 1 || num_antennas > M_MAX) begin
      $fatal(1, "build.txt gives %0d antennas", num_antennas);
    end
  endtask

  // Token of a source pass, built from the rule for a wordline
  function automatic token_t source_token(pass_mode_e mode, int w, int bank);
    token_t token;
    token = '0;
    token.valid = 1'b1;
    token.mode = mode;
    token.wordline = WL_W'(w);
    token.row_native = ROW_W'(w);
    token.row_reflected = ROW_W'(LANES - 1 - w);
    token.native_present = w < num_rows;
    token.reflected_present = (LANES - 1 - w) < num_rows;
    token.first = w == 0;
    token.last = w == wordlines - 1;
    token.bank = bank[0];
    return token;
  endfunction

  // Whether part of lane in wordline w holds an element of the L x L matrix
  function automatic logic element_present(int w, int lane, int part);
    int reflected;
    reflected = LANES - 1 - w;
    if (lane == w) begin
      return (part == 0) ? (w < num_rows) : (reflected < num_rows);
    end else if (lane > w) begin
      return lane < num_rows && w < num_rows;
    end
    return (LANES - 1 - lane) < num_rows;
  endfunction

  // Σ_y wordlines of the scale pass against the triangle of the model
  always @(posedge clk) begin
    if (rst_n && u_dut.scale_wr_valid) begin
      sy_line_t expected_line;
      sy_line_t line;
      int       w;
      w = int'(u_dut.sy_mem_wr_wordline);
      line = u_dut.sy_mem_wr_line;
      check("scale write order", longint'(w), longint'(scale_writes));
      expected_line = fold_sigma_y(w);
      for (int lane = 0; lane < LANES; lane++) begin
        if (element_present(w, lane, 0)) begin
          check($sformatf("Σ_y wordline %0d lane %0d re", w, lane), longint'(line[lane].re),
                longint'(expected_line[lane].re));
        end
        if (element_present(w, lane, 1)) begin
          check($sformatf("Σ_y wordline %0d lane %0d im", w, lane), longint'(line[lane].im),
                longint'(expected_line[lane].im));
        end
      end
      check($sformatf("Σ_y wordline %0d clamp", w), longint'(src_saturated),
            longint'(scale_flag[w]));
      scale_writes++;
    end
    if (rst_n && src_saturated && !u_dut.scale_wr_valid) begin
      failed++;
      $error("src_saturated outside a scale write");
    end
    if (rst_n && src_write_last) begin
      write_last_count++;
    end
  end

  // Accumulator in the Σ⁻¹ memory after the last build pass
  task automatic check_accumulator();
    longint re;
    longint im;
    for (int r = 0; r < num_rows; r++) begin
      for (int j = r; j < num_rows; j++) begin
        stored_element(r, j, re, im);
        check($sformatf("A(%0d,%0d).re", r, j), re, acc_re[r][j]);
        check($sformatf("A(%0d,%0d).im", r, j), im, acc_im[r][j]);
      end
    end
  endtask

  task automatic wait_write_last(int count, string what);
    int waited;
    waited = 0;
    while (write_last_count < count && waited < BUILD_WAIT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (write_last_count < count) begin
      failed++;
      $error("watchdog: no last write of the %s pass within %0d cycles", what, BUILD_WAIT_CYCLES);
    end
  endtask

  // One build pass of random samples without a flags clear, so that the
  // Σ⁻¹ memory holds written wordlines when the real build starts
  task automatic run_stale_pass();
    write_last_count = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      src_y_bank[0][lane] <= (2 * SAMPLE_W)'($urandom());
    end
    @(posedge clk);
    for (int w = 0; w < wordlines; w++) begin
      src_token <= source_token(PASS_BUILD, w, 0);
      @(posedge clk);
    end
    src_token <= '0;
    wait_write_last(1, "stale build");
    check("stale pass wrote every wordline", longint'(u_dut.u_si_mem.written[0]),
          longint'((longint'(1) << wordlines) - 1));
  endtask

  // The stream lands one sample a cycle, antenna by antenna, in alternate
  // banks, with an optional share of idle cycles. Each build pass starts the
  // cycle after its antenna's last sample has landed, so that sample r of a
  // bank is rewritten exactly L + r cycles after the first token of the pass
  // on it at full rate. The sample lands in the cycle it is written here.
  task automatic run_build();
    int beat;
    int landed;
    int landed_cycle[$];
    int pass_antenna;
    int pass_wordline;
    int passes;
    int bank;
    int antenna;
    int row;
    int tick;

    tick = 0;
    beat = 0;
    landed = 0;
    passes = 0;
    pass_antenna = -1;
    pass_wordline = 0;
    scale_writes = 0;
    write_last_count = 0;
    bank_first_cycle[0] = -1000000;
    bank_first_cycle[1] = -1000000;

    src_flags_clear <= 1'b1;
    @(posedge clk);
    src_flags_clear <= 1'b0;

    while (passes < num_antennas) begin
      src_token <= '0;
      if (pass_antenna < 0 && landed > passes && tick > landed_cycle[passes]) begin
        pass_antenna = passes;
        pass_wordline = 0;
        bank_first_cycle[pass_antenna%2] = tick;
      end
      if (pass_antenna >= 0) begin
        src_token <= source_token(PASS_BUILD, pass_wordline, pass_antenna % 2);
        pass_wordline++;
        if (pass_wordline == wordlines) begin
          pass_antenna = -1;
          passes++;
        end
      end

      if (beat < num_antennas * num_rows && $urandom_range(99) >= stall_percent) begin
        antenna = beat / num_rows;
        row = beat % num_rows;
        bank = antenna % 2;
        if (tick < bank_first_cycle[bank] + num_rows + row) begin
          failed++;
          $error("testbench: sample %0d of bank %0d rewritten too early", row, bank);
        end
        src_y_bank[bank][row] <= y_sample[antenna][row];
        if (row == num_rows - 1) begin
          landed_cycle.push_back(tick);
          landed++;
        end
        beat++;
      end
      @(posedge clk);
      tick++;
    end
    src_token <= '0;

    wait_write_last(num_antennas, "last build");
    check("build passes reported", longint'(write_last_count), longint'(num_antennas));
    @(posedge clk);
    check_accumulator();

    for (int w = 0; w < wordlines; w++) begin
      src_token <= source_token(PASS_SCALE, w, 0);
      @(posedge clk);
    end
    src_token <= '0;
    wait_write_last(num_antennas + 1, "scale");
    check("scale writes", longint'(scale_writes), longint'(wordlines));
    repeat (4) @(posedge clk);
  endtask

  // Two-context mode: the datapath units alone, with both contexts' passes
  // interleaved back to back. The testbench issues the tokens as the
  // sequencers would and takes each update's g from the vectors, so the
  // row sums, b, c and Σ⁻¹ of each context are checked against its own job.
  localparam int unsigned PAIR = 2;
  localparam int unsigned PAIR_WATCHDOG_CYCLES = 200000;

  logic     [PAIR-1:0]                   pair_flush;
  logic     [PAIR-1:0]                   pair_flags_clear;
  logic     [PAIR-1:0][         L_W-1:0] pair_rows;
  logic     [PAIR-1:0][INV_SIGMA2_W-1:0] pair_inv_sigma2;
  logic     [PAIR-1:0]                   pair_rank1_active;
  g_value_t [PAIR-1:0]                   pair_rank1_g;
  token_t                                pair_token;
  logic                                  pair_sy_wr_valid;
  ctx_t                                  pair_sy_wr_ctx;
  logic     [WL_W-1:0]                   pair_sy_wr_wordline;
  sy_line_t                              pair_sy_wr_line;
  sig_word_t                             pair_chips;
  token_t                                pair_chips_token;
  b_word_t  [PAIR-1:0][LANES-1:0]        pair_col_b;
  token_t                                pair_sum_token;
  t_word_t                               pair_native_sum;
  t_word_t                               pair_reflected_sum;
  b_word_t                               pair_row_b_native;
  b_word_t                               pair_row_b_reflected;
  token_t                                pair_si_rd_token;
  logic                                  pair_si_wr_valid;
  ctx_t                                  pair_si_wr_ctx;
  logic     [WL_W-1:0]                   pair_si_wr_wordline;
  logic     [LANES-1:0][1:0][SI_W-1:0]   pair_si_wr_line;
  logic     [PAIR-1:0][HALF-1:0]         pair_written;
  logic     [PAIR-1:0]                   pair_saturated;

  datapath_contexts #(
      .CONTEXTS(PAIR)
  ) u_pair (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (pair_flush),
      .flags_clear    (pair_flags_clear),
      .num_rows       (pair_rows),
      .inv_sigma2     (pair_inv_sigma2),
      .rank1_active   (pair_rank1_active),
      .rank1_g        (pair_rank1_g),
      .in_token       (pair_token),
      .sy_wr_valid    (pair_sy_wr_valid),
      .sy_wr_ctx      (pair_sy_wr_ctx),
      .sy_wr_wordline (pair_sy_wr_wordline),
      .sy_wr_line     (pair_sy_wr_line),
      .a_chips        (pair_chips),
      .chips_token    (pair_chips_token),
      .col_b          (pair_col_b),
      .sum_token      (pair_sum_token),
      .native_sum     (pair_native_sum),
      .reflected_sum  (pair_reflected_sum),
      .row_b_native   (pair_row_b_native),
      .row_b_reflected(pair_row_b_reflected),
      .si_rd_token    (pair_si_rd_token),
      .si_wr_valid    (pair_si_wr_valid),
      .si_wr_ctx      (pair_si_wr_ctx),
      .si_wr_wordline (pair_si_wr_wordline),
      .si_wr_line     (pair_si_wr_line),
      .written        (pair_written),
      .saturated      (pair_saturated)
  );

  // Each context's job, kept whole so that a flushed context can start again
  sig_word_t pair_sig              [PAIR][K_MAX];
  longint    pair_inv_sigma2_value [PAIR];
  longint    pair_user_all         [PAIR][$];
  longint    pair_pending_all      [PAIR][$];
  longint    pair_b_all            [PAIR][$];
  longint    pair_c_all            [PAIR][$];
  longint    pair_s_all            [PAIR][$];
  longint    pair_t_all            [PAIR][$];
  longint    pair_r_all            [PAIR][$];
  longint    pair_k_all            [PAIR][$];
  longint    pair_z_all            [PAIR][$];
  longint    pair_f_all            [PAIR][$];

  // Expected values still to come, per context
  longint    pair_b_queue          [PAIR][$];
  longint    pair_c_queue          [PAIR][$];
  longint    pair_s_queue          [PAIR][$];
  longint    pair_t_queue          [PAIR][$];
  longint    pair_k_queue          [PAIR][$];
  longint    pair_z_queue          [PAIR][$];

  // Monitors of each context
  logic      [PAIR-1:0]             pair_checking = '0;
  int        pair_reads            [PAIR];
  int        pair_writes           [PAIR];
  int        pair_updates_seen     [PAIR];
  int        pair_wordline_seen    [PAIR];
  int        pair_chips_user       [PAIR];
  logic      [PAIR-1:0]             pair_flag_seen = '0;
  logic [LANES-1:0][1:0][SI_W-1:0] pair_shadow[PAIR][HALF];
  logic [HALF-1:0][LANES-1:0]      pair_clamp_seen[PAIR];

  task automatic pair_load_job(int ctx, string folder);
    read_vectors(folder);
    read_expected(folder);
    for (int user = 0; user < K_MAX; user++) begin
      pair_sig[ctx][user] = sig_mem[user];
    end
    pair_inv_sigma2_value[ctx] = inv_sigma2;
    pair_user_all[ctx] = user_queue;
    pair_pending_all[ctx] = u_queue;
    pair_b_all[ctx] = b_queue;
    pair_c_all[ctx] = c_queue;
    pair_s_all[ctx] = s_queue;
    pair_t_all[ctx] = t_queue;
    pair_r_all[ctx] = r_queue;
    pair_k_all[ctx] = k_queue;
    pair_z_all[ctx] = z_queue;
    pair_f_all[ctx] = f_queue;
  endtask

  task automatic pair_restart_checks(int ctx);
    pair_b_queue[ctx] = pair_b_all[ctx];
    pair_c_queue[ctx] = pair_c_all[ctx];
    pair_s_queue[ctx] = pair_s_all[ctx];
    pair_t_queue[ctx] = pair_t_all[ctx];
    pair_k_queue[ctx] = pair_k_all[ctx];
    pair_z_queue[ctx] = pair_z_all[ctx];
    pair_reads[ctx] = 0;
    pair_writes[ctx] = 0;
    pair_updates_seen[ctx] = 0;
    pair_wordline_seen[ctx] = 0;
    pair_flag_seen[ctx] = 1'b0;
  endtask

  // Chips of the next user, read by the chip-load stage of a c or load token
  always_comb begin
    pair_chips = pair_sig[pair_chips_token.ctx][pair_chips_user[pair_chips_token.ctx]];
  end

  // Σ⁻¹ accesses and written-back words of each context
  always @(posedge clk) begin
    if (rst_n && pair_si_rd_token.valid) begin
      pair_reads[pair_si_rd_token.ctx]++;
    end
    if (rst_n && pair_si_wr_valid) begin
      pair_writes[pair_si_wr_ctx]++;
      pair_shadow[pair_si_wr_ctx][pair_si_wr_wordline] <= pair_si_wr_line;
      pair_clamp_seen[pair_si_wr_ctx][pair_si_wr_wordline] <= u_pair.u_array.term_saturated;
    end
  end

  function automatic void pair_element(int ctx, int r, int j, output longint re,
                                       output longint im);
    int w;
    int lane;
    logic signed [SI_W-1:0] part_re;
    logic signed [SI_W-1:0] part_im;
    w = (r < HALF) ? r : LANES - 1 - r;
    lane = (r < HALF) ? j : LANES - 1 - j;
    im = 0;
    if (!pair_written[ctx][w]) begin
      re = (r == j) ? (pair_inv_sigma2_value[ctx] << 4) : 0;
    end else if (r == j) begin
      part_re = pair_shadow[ctx][w][lane][(r < HALF) ? 0 : 1];
      re = longint'(part_re);
    end else begin
      part_re = pair_shadow[ctx][w][lane][0];
      part_im = pair_shadow[ctx][w][lane][1];
      re = longint'(part_re);
      im = longint'(part_im);
    end
  endfunction

  // c token of a context: its b, c, Σ⁻¹ accesses, clamps and Σ⁻¹
  always @(posedge clk) begin
    if (rst_n && pair_sum_token.valid && pair_checking[pair_sum_token.ctx] &&
        pair_sum_token.mode == PASS_FINAL && pair_sum_token.last && !pair_sum_token.first) begin
      int                           ctx;
      int                           update;
      longint                       re;
      longint                       im;
      longint                       count;
      b_word_t                      b;
      logic [HALF-1:0][LANES-1:0]   clamps;
      ctx = int'(pair_sum_token.ctx);
      update = pair_updates_seen[ctx];
      last_progress = cycle;
      check($sformatf("context %0d update %0d Σ⁻¹ reads", ctx, update), pair_reads[ctx],
            wordlines);
      check($sformatf("context %0d update %0d Σ⁻¹ writes", ctx, update), pair_writes[ctx],
            (pair_pending_all[ctx][update] != 0) ? wordlines : 0);
      pair_reads[ctx] = 0;
      pair_writes[ctx] = 0;
      clamps = '0;
      count = pair_k_queue[ctx].pop_front();
      for (longint element = 0; element < count; element++) begin
        int r;
        int j;
        r = int'(pair_z_queue[ctx].pop_front());
        j = int'(pair_z_queue[ctx].pop_front());
        if (r < HALF) begin
          clamps[r][j] = 1'b1;
        end else begin
          clamps[LANES-1-r][LANES-1-j] = 1'b1;
        end
      end
      for (int w = 0; w < wordlines; w++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (pair_pending_all[ctx][update] != 0 &&
              (clamps[w][lane] || pair_clamp_seen[ctx][w][lane])) begin
            check($sformatf("context %0d update %0d clamp of wordline %0d lane %0d", ctx, update,
                            w, lane), pair_clamp_seen[ctx][w][lane], clamps[w][lane]);
            clamp_checks++;
          end
        end
      end
      for (int r = 0; r < num_rows; r++) begin
        b = pair_col_b[ctx][r];
        check($sformatf("context %0d update %0d b[%0d].re", ctx, update, r), longint'(b.re),
              pair_b_queue[ctx].pop_front());
        check($sformatf("context %0d update %0d b[%0d].im", ctx, update, r), longint'(b.im),
              pair_b_queue[ctx].pop_front());
      end
      check($sformatf("context %0d update %0d c", ctx, update),
            longint'(C_W'(pair_native_sum.re)), pair_c_queue[ctx].pop_front());
      for (int r = 0; r < num_rows; r++) begin
        for (int j = r; j < num_rows; j++) begin
          pair_element(ctx, r, j, re, im);
          check($sformatf("context %0d update %0d S(%0d,%0d).re", ctx, update, r, j), re,
                pair_s_queue[ctx].pop_front());
          check($sformatf("context %0d update %0d S(%0d,%0d).im", ctx, update, r, j), im,
                pair_s_queue[ctx].pop_front());
        end
      end
      pair_updates_seen[ctx]++;
    end
  end

  // Σ_y tokens of a context: row sums and the q select of b
  always @(posedge clk) begin
    if (rst_n && pair_sum_token.valid && pair_checking[pair_sum_token.ctx] &&
        pair_sum_token.mode == PASS_SY) begin
      int      ctx;
      int      w;
      longint  reflected_present;
      t_part_t part;
      ctx = int'(pair_sum_token.ctx);
      w = pair_wordline_seen[ctx];
      last_progress = cycle;
      reflected_present = pair_t_queue[ctx].pop_front();
      part = pair_native_sum.re;
      check($sformatf("context %0d t[%0d].re", ctx, w), longint'(part),
            pair_t_queue[ctx].pop_front());
      part = pair_native_sum.im;
      check($sformatf("context %0d t[%0d].im", ctx, w), longint'(part),
            pair_t_queue[ctx].pop_front());
      part = pair_reflected_sum.re;
      check($sformatf("context %0d t[%0d].re", ctx, LANES - 1 - w), longint'(part),
            pair_t_queue[ctx].pop_front());
      part = pair_reflected_sum.im;
      check($sformatf("context %0d t[%0d].im", ctx, LANES - 1 - w), longint'(part),
            pair_t_queue[ctx].pop_front());
      check($sformatf("context %0d wordline of the row sums", ctx),
            longint'(pair_sum_token.wordline), w);
      check($sformatf("context %0d row broadcast b native", ctx), longint'(pair_row_b_native),
            longint'(pair_col_b[ctx][w]));
      if (reflected_present != 0) begin
        check($sformatf("context %0d row broadcast b reflected", ctx),
              longint'(pair_row_b_reflected), longint'(pair_col_b[ctx][LANES-1-w]));
      end
      pair_wordline_seen[ctx] = pair_sum_token.last ? 0 : w + 1;
    end
  end

  // Saturation flags of each context. Every flag of an update (h, the Σ⁻¹
  // terms, b) is raised by the end of its Σ_y pass, and the next update's
  // fused pass starts only after it.
  always @(posedge clk) begin
    for (int ctx = 0; ctx < PAIR; ctx++) begin
      if (rst_n && pair_checking[ctx] && pair_saturated[ctx]) begin
        pair_flag_seen[ctx] = 1'b1;
      end
    end
    if (rst_n && pair_sum_token.valid && pair_checking[pair_sum_token.ctx] &&
        pair_sum_token.mode == PASS_SY && pair_sum_token.last) begin
      int ctx;
      int update;
      ctx = int'(pair_sum_token.ctx);
      update = pair_updates_seen[ctx] - 1;
      if (update < 0 || update >= pair_f_all[ctx].size()) begin
        failed++;
        $error("context %0d update %0d: no expected saturation flag", ctx, update);
      end else begin
        check($sformatf("context %0d update %0d datapath saturated", ctx, update),
              longint'(pair_flag_seen[ctx]), pair_f_all[ctx][update]);
      end
      pair_flag_seen[ctx] = 1'b0;
    end
  end

  // Tokens of a pass
  function automatic token_t pair_wordline_token(pass_mode_e mode, int ctx, int w);
    token_t token;
    token = wordline_token(mode, WL_W'(w), WL_W'(wordlines - 1), L_W'(num_rows), 1'b0);
    token.ctx = ctx_t'(ctx);
    return token;
  endfunction

  function automatic token_t pair_final_token(int ctx, logic first, logic last);
    token_t token;
    token = '0;
    token.valid = 1'b1;
    token.ctx = ctx_t'(ctx);
    token.mode = PASS_FINAL;
    token.first = first;
    token.last = last;
    return token;
  endfunction

  // Passes of each context, in the order of one context's sequencer
  typedef enum int {
    PAIR_LOAD,
    PAIR_FUSED,
    PAIR_C_SY,
    PAIR_DONE
  } pair_pass_e;

  // Passes of different contexts issued back to back, by the kind of the
  // first and of the second (fused, or c and Σ_y)
  int pair_back_to_back[2][2];

  task automatic run_pair(int flush_at);
    pair_pass_e pass          [PAIR];
    int         ready         [PAIR];
    int         update        [PAIR];
    longint     g_next        [PAIR];
    int         load_gap;
    int         c_gap;
    int         sy_gap;
    int         tick;
    int         last_ctx;
    int         last_end;
    pair_pass_e last_kind;
    pair_pass_e kind;
    token_t     next;
    int         ctx;
    int         restart_at;
    logic       flushed;
    token_t     tokens      [$];
    pair_pass_e issued;

    load_gap = u_pair.ST_CHIPS + 1;
    c_gap = u_pair.ST_SUM + 1 - u_pair.ST_COMBINE;
    sy_gap = u_pair.ST_SUM + 1 - u_pair.ST_OPERAND;
    for (int index = 0; index < PAIR; index++) begin
      pass[index] = PAIR_LOAD;
      ready[index] = 0;
      update[index] = 0;
      g_next[index] = 0;
      pair_restart_checks(index);
    end
    pair_back_to_back = '{default: 0};
    pair_rank1_active <= '0;
    pair_checking = '1;
    tick = 0;
    last_ctx = -1;
    last_end = -2;
    last_kind = PAIR_LOAD;
    kind = PAIR_LOAD;
    flushed = 1'b0;
    restart_at = -1;

    while ((pass[0] != PAIR_DONE || pass[1] != PAIR_DONE || tokens.size() > 0) &&
           tick < PAIR_WATCHDOG_CYCLES) begin
      // Flush context 1 in mid-job; its job starts again from the top, with
      // its written flags cleared as at a job start
      if (flush_at > 0 && tick == flush_at && !flushed) begin
        flushed = 1'b1;
        pair_checking[1] = 1'b0;
        pair_flush[1] <= 1'b1;
        pair_flags_clear[1] <= 1'b1;
        pass[1] = PAIR_DONE;
        restart_at = tick + 3;
        if (tokens.size() > 0 && tokens[0].ctx == ctx_t'(1)) begin
          tokens.delete();
        end
      end else begin
        pair_flush <= '0;
        pair_flags_clear <= '0;
      end
      if (tick == restart_at) begin
        pair_restart_checks(1);
        pair_checking[1] = 1'b1;
        pass[1] = PAIR_LOAD;
        ready[1] = tick;
        update[1] = 0;
        pair_rank1_active[1] <= 1'b0;
      end

      // Next pass: a ready context, either one at random when both are
      // ready, the moment the previous pass has issued its last token
      if (tokens.size() == 0) begin
        ctx = -1;
        for (int index = 0; index < PAIR; index++) begin
          if (pass[index] != PAIR_DONE && tick >= ready[index] &&
              (ctx < 0 || $urandom_range(1) == 1)) begin
            ctx = index;
          end
        end
        if (ctx >= 0) begin
          issued = pass[ctx];
          if (last_end == tick - 1 && last_ctx != ctx && last_kind != PAIR_LOAD &&
              issued != PAIR_LOAD) begin
            pair_back_to_back[int'(last_kind == PAIR_C_SY)][int'(issued == PAIR_C_SY)]++;
          end
          kind = issued;
          unique case (pass[ctx])
            PAIR_LOAD: begin
              tokens.push_back(pair_final_token(ctx, 1'b1, 1'b1));
              pair_chips_user[ctx] = int'(pair_user_all[ctx][0]);
              pass[ctx] = PAIR_FUSED;
              ready[ctx] = tick + load_gap;
            end
            PAIR_FUSED: begin
              pair_rank1_active[ctx] <= pair_pending_all[ctx][update[ctx]] != 0;
              pair_rank1_g[ctx] <= G_W'(g_next[ctx]);
              for (int w = 0; w < wordlines; w++) begin
                tokens.push_back(pair_wordline_token(PASS_FUSED, ctx, w));
              end
              tokens.push_back(pair_final_token(ctx, 1'b1, 1'b0));
              pass[ctx] = PAIR_C_SY;
              ready[ctx] = tick + wordlines + ((c_gap > sy_gap - 1) ? c_gap : sy_gap - 1);
            end
            default: begin
              tokens.push_back(pair_final_token(ctx, 1'b0, 1'b1));
              for (int w = 0; w < wordlines; w++) begin
                tokens.push_back(pair_wordline_token(PASS_SY, ctx, w));
              end
              g_next[ctx] = pair_r_all[ctx][6*update[ctx]+2];
              update[ctx]++;
              if (update[ctx] < pair_user_all[ctx].size()) begin
                pair_chips_user[ctx] = int'(pair_user_all[ctx][update[ctx]]);
                pass[ctx] = PAIR_FUSED;
                ready[ctx] = tick + load_gap;
              end else begin
                pass[ctx] = PAIR_DONE;
              end
            end
          endcase
        end
      end

      if (tokens.size() > 0) begin
        next = tokens.pop_front();
        pair_token <= next;
        if (tokens.size() == 0) begin
          last_ctx = int'(next.ctx);
          last_kind = kind;
          last_end = tick;
        end
      end else begin
        pair_token <= '0;
      end
      @(posedge clk);
      tick++;
    end
    pair_token <= '0;
    pair_flush <= '0;
    pair_flags_clear <= '0;
    repeat (u_pair.ST_SUM + 4) @(posedge clk);
    if (tick >= PAIR_WATCHDOG_CYCLES) begin
      failed++;
      $error("watchdog: two-context run not done in %0d cycles", PAIR_WATCHDOG_CYCLES);
    end
    pair_checking = '0;
  endtask

  // Both jobs from their Σ_y fill to the last update, then the closing checks
  task automatic run_pair_mode(string folder, int flush_at);
    string names[2] = '{"fused", "c and Σ_y"};

    for (int ctx = 0; ctx < PAIR; ctx++) begin
      read_vectors($sformatf("%s/context%0d", folder, ctx));
      pair_inv_sigma2[ctx] <= INV_SIGMA2_W'(inv_sigma2);
      for (int w = 0; w < wordlines; w++) begin
        pair_sy_wr_valid <= 1'b1;
        pair_sy_wr_ctx <= ctx_t'(ctx);
        pair_sy_wr_wordline <= WL_W'(w);
        pair_sy_wr_line <= fold_sigma_y(w);
        @(posedge clk);
      end
    end
    pair_sy_wr_valid <= 1'b0;
    for (int ctx = 0; ctx < PAIR; ctx++) begin
      pair_load_job(ctx, $sformatf("%s/context%0d", folder, ctx));
    end
    pair_flags_clear <= '1;
    @(posedge clk);
    pair_flags_clear <= '0;
    @(posedge clk);

    run_pair(flush_at);

    for (int ctx = 0; ctx < PAIR; ctx++) begin
      check($sformatf("context %0d updates checked", ctx), pair_updates_seen[ctx],
            pair_user_all[ctx].size());
      check($sformatf("context %0d no expected b left", ctx), pair_b_queue[ctx].size(), 0);
      check($sformatf("context %0d no expected row sums left", ctx), pair_t_queue[ctx].size(), 0);
      check($sformatf("context %0d no expected Σ⁻¹ left", ctx), pair_s_queue[ctx].size(), 0);
      check($sformatf("context %0d no expected clamps left", ctx),
            pair_k_queue[ctx].size() + pair_z_queue[ctx].size(), 0);
    end
    for (int first = 0; first < 2; first++) begin
      for (int second = 0; second < 2; second++) begin
        $display("%s pass, then the other context's %s pass, back to back: %0d times",
                 names[first], names[second], pair_back_to_back[first][second]);
        check($sformatf("%s then %s back to back seen", names[first], names[second]),
              longint'(pair_back_to_back[first][second] > 0), 1);
      end
    end
    $display("%0d clamped Σ⁻¹ words checked", clamp_checks);
    check("engine checker failures", longint'(u_dut.u_engine_checker.failures), 0);
  endtask

  // Stimulus
  initial begin
    string folder;
    int    flush_cycle;
    int    runs;
    int    pair_flush_cycle;
    logic  pair_mode;

    if (!$value$plusargs("flush_cycle=%d", flush_cycle)) begin
      flush_cycle = 0;
    end
    if (!$value$plusargs("runs=%d", runs)) begin
      runs = 1;
    end
    if (!$value$plusargs("pair_flush=%d", pair_flush_cycle)) begin
      pair_flush_cycle = 0;
    end
    pair_mode = $test$plusargs("contexts");
    if (!$value$plusargs("vectors=%s", folder)) begin
      $fatal(1, "no +vectors=FOLDER given");
    end
    for (int user = 0; user < K_MAX; user++) begin
      gamma_mem[user] = GAMMA_W'({$urandom(), $urandom()});
    end
    read_vectors(pair_mode ? {folder, "/context0"} : folder);
    wordlines = (num_rows < HALF) ? num_rows : HALF;
    if ($test$plusargs("build")) begin
      read_build(folder);
    end

    job_params = '0;
    job_params.num_users = K_W'(num_users);
    job_params.log2_users = LOGK_W'($clog2(num_users));
    job_params.sig_len = L_W'(num_rows);
    job_params.sweep_limit = SWEEP_W'(sweeps);
    job_params.inv_sigma2 = INV_SIGMA2_W'(inv_sigma2);
    job_params.exit_threshold = GAMMA_W'(exit_threshold);
    job_params.decision_threshold = GAMMA_W'(decision_threshold);
    job_params.num_antennas = M_W'(num_antennas);
    job_params.inv_m = INV_M_W'(inv_m);
    job_params.first_bank = job_bank('0, '0);
    job_params.aps[0].num_antennas = M_W'(num_antennas);
    job_params.aps[0].inv_m = INV_M_W'(inv_m);
    job_params.aps[0].inv_sigma2 = INV_SIGMA2_W'(inv_sigma2);
    job_params.aps[0].weight = WEIGHT_ONE;
    engine_start = 1'b0;
    job_flush = 1'b0;
    sy_wr_valid = 1'b0;
    sy_wr_wordline = '0;
    sy_wr_line = '0;
    src_token = '0;
    src_flags_clear = 1'b0;
    pair_flush = '0;
    pair_flags_clear = '0;
    pair_rows = {PAIR{L_W'(num_rows)}};
    pair_inv_sigma2 = '0;
    pair_rank1_active = '0;
    pair_rank1_g = '0;
    pair_token = '0;
    pair_sy_wr_valid = 1'b0;
    pair_sy_wr_ctx = '0;
    pair_sy_wr_wordline = '0;
    pair_sy_wr_line = '0;
    pair_chips_user = '{default: 0};
    // Rows beyond L keep whatever the banks held, here random
    for (int bank = 0; bank < 2; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        src_y_bank[bank][lane] = (2 * SAMPLE_W)'($urandom());
      end
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (pair_mode) begin
      run_pair_mode(folder, pair_flush_cycle);
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    // Σ_y from the samples, or a fill of one wordline a cycle
    if (num_antennas > 0) begin
      run_stale_pass();
      run_build();
    end else begin
      for (int w = 0; w < wordlines; w++) begin
        sy_wr_valid <= 1'b1;
        sy_wr_wordline <= WL_W'(w);
        sy_wr_line <= fold_sigma_y(w);
        @(posedge clk);
      end
      sy_wr_valid <= 1'b0;
      @(posedge clk);
    end

    // Optional aborted run: flush in mid-job, then the pipeline must be empty
    if (flush_cycle > 0) begin
      engine_start <= 1'b1;
      @(posedge clk);
      engine_start <= 1'b0;
      repeat (flush_cycle) @(posedge clk);
      job_flush <= 1'b1;
      @(posedge clk);
      job_flush <= 1'b0;
      repeat (2) @(posedge clk);
      for (int wait_cycle = 0; wait_cycle < 64; wait_cycle++) begin
        check(
            "idle after flush",
            longint'(engine_busy || gamma_wr_valid || rec_valid || sig_rd_valid || gamma_rd_valid),
            0);
        @(posedge clk);
      end
    end

    // Clean runs of the job, each checked in full
    for (int run = 0; run < runs; run++) begin
      read_expected(folder);
      update_count = 0;
      last_result_cycle = -1;
      si_reads = 0;
      si_writes = 0;
      done_seen = 1'b0;
      checking = 1'b1;
      engine_start <= 1'b1;
      last_progress = cycle;
      @(posedge clk);
      engine_start <= 1'b0;

      while (!done_seen && cycle - last_progress < WATCHDOG_CYCLES) begin
        @(posedge clk);
      end
      if (!done_seen) begin
        failed++;
        $error("watchdog: no engine progress for %0d cycles", WATCHDOG_CYCLES);
      end
      repeat (4) @(posedge clk);
      checking = 1'b0;
    end

    check("no expected b left", longint'(b_queue.size()), 0);
    check("no expected row sums left", longint'(t_queue.size()), 0);
    check("no expected results left", longint'(r_queue.size()), 0);
    check("no expected records left", longint'(e_queue.size()), 0);
    check("no expected clamps left", longint'(k_queue.size() + z_queue.size()), 0);
    if (steady_updates > 0) begin
      $display("L = %0d: cycles per update min %0d max %0d mean %0.1f over %0d updates", num_rows,
               min_update_cycles, max_update_cycles, real'(steady_total) / steady_updates,
               steady_updates);
    end
    $display("%0d clamped Σ⁻¹ words checked", clamp_checks);
    check("engine checker failures", longint'(u_dut.u_engine_checker.failures), 0);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
