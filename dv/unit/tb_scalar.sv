// Vector testbench of dmn_scalar

module tb_scalar;
  import dmn_pkg::*;

  localparam int unsigned LATENCY_MAX = 34;
  localparam int unsigned PASS_MIN = 20;
  localparam int unsigned WATCHDOG = 500;
  localparam int unsigned FLUSH_QUIET = 60;
  // weighted N and dβ after the last q, and one cycle for each further position
  localparam int unsigned CLUSTER_EXTRA = 7;

  typedef struct {
    int      gap;
    logic    native_present;
    b_word_t b_native;
    t_word_t t_native;
    logic    reflected_present;
    b_word_t b_reflected;
    t_word_t t_reflected;
  } row_cycle_t;

  logic     clk;
  // the checker's disable iff reads the reset as a sampled signal
  // verilator lint_off SYNCASYNCNET
  logic     rst_n;
  // verilator lint_on SYNCASYNCNET
  logic     flush;
  logic     c_valid;
  logic     c_first;
  c_value_t c_value;
  logic     [APS_W-1:0] cluster_count;
  beta_t    [NBANKS_MAX-1:0] cluster_beta;
  weight_t  [NBANKS_MAX-1:0] cluster_weight;
  gamma_t   gamma_old;
  logic     q_valid;
  logic     q_last;
  logic     q_native_present;
  b_word_t  q_b_native;
  t_word_t  q_t_native;
  logic     q_reflected_present;
  b_word_t  q_b_reflected;
  t_word_t  q_t_reflected;
  logic     result_valid;
  e_value_t result_d;
  g_value_t result_g;
  g_value_t [NBANKS_MAX-1:0] result_g_all;
  gamma_t   result_gamma;
  logic     result_rejected;
  logic     result_saturated;

  dmn_scalar u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .c_valid(c_valid),
      .c_first(c_first),
      .c_value(c_value),
      .gamma_old(gamma_old),
      .cluster_count(cluster_count),
      .cluster_beta(cluster_beta),
      .cluster_weight(cluster_weight),
      .q_valid(q_valid),
      .q_last(q_last),
      .q_native_present(q_native_present),
      .q_b_native(q_b_native),
      .q_t_native(q_t_native),
      .q_reflected_present(q_reflected_present),
      .q_b_reflected(q_b_reflected),
      .q_t_reflected(q_t_reflected),
      .result_valid(result_valid),
      .result_d(result_d),
      .result_g(result_g),
      .result_g_all(result_g_all),
      .result_gamma(result_gamma),
      .result_rejected(result_rejected),
      .result_saturated(result_saturated)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Cycle count and result monitor; stimulus changes on the falling edge
  int cycle;
  int results_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      results_seen <= 0;
    end else begin
      cycle <= cycle + 1;
      if (result_valid) begin
        results_seen <= results_seen + 1;
      end
    end
  end

  // Idle inputs carry noise that the scalar must ignore
  task automatic drive_idle();
    q_valid             = 1'b0;
    q_last              = 1'b0;
    q_native_present    = 1'($urandom);
    q_reflected_present = 1'($urandom);
    q_b_native          = $bits(b_word_t)'({$urandom, $urandom});
    q_t_native          = $bits(t_word_t)'({$urandom, $urandom, $urandom, $urandom});
    q_b_reflected       = $bits(b_word_t)'({$urandom, $urandom});
    q_t_reflected       = $bits(t_word_t)'({$urandom, $urandom, $urandom, $urandom});
    c_value             = C_W'({$urandom, $urandom});
    gamma_old           = GAMMA_W'({$urandom, $urandom});
    c_first             = 1'($urandom);
    cluster_count       = APS_W'($urandom);
    cluster_beta        = $bits(cluster_beta)'({$urandom, $urandom});
    cluster_weight      = $bits(cluster_weight)'({$urandom, $urandom});
  endtask

  int passed;
  int failed;
  int latency_min;
  int latency_max;
  int latency_short_max;
  int flush_cases;
  int cluster_cases;
  int cluster_latency_max;
  // clusters of one that move γ̂, after a full pass: unit, ω below one, β below one
  int alone_latency_min[3];
  int alone_latency_max[3];
  int single_latency[string];

  task automatic fail(input string name, input string what);
    failed++;
    $display("FAIL %s: %s", name, what);
  endtask

  // One update: c, the Σ_y pass, an optional flush, the result
  task automatic run_update(input string name, input int idle, input c_value_t c,
                            input gamma_t gamma, input int first_gap, input int flush_at,
                            input row_cycle_t rows[$], input e_value_t exp_d, input g_value_t exp_g,
                            input gamma_t exp_gamma, input logic exp_rej, input logic exp_sat,
                            input q_value_t exp_q);
    int schedule[$];
    int time_from_c;
    int row;
    int c_cycle;
    int last_cycle;
    int seen_before;
    int limit;
    int latency;
    int waited;
    bit flushed;

    // offsets of the q cycles after c_valid
    time_from_c = first_gap;
    foreach (rows[i]) begin
      if (i > 0) time_from_c += rows[i].gap + 1;
      schedule.push_back(time_from_c);
    end

    repeat (idle) @(negedge clk);
    c_valid        = 1'b1;
    c_first        = 1'b1;
    c_value        = c;
    gamma_old      = gamma;
    cluster_count  = APS_W'(1);
    cluster_beta   = {NBANKS_MAX{BETA_ONE}};
    cluster_weight = {NBANKS_MAX{WEIGHT_ONE}};
    @(negedge clk);
    c_cycle = cycle;
    c_valid = 1'b0;
    drive_idle();

    row = 0;
    flushed = 1'b0;
    time_from_c = 1;
    while (row < rows.size() && !flushed) begin
      if (time_from_c == flush_at) begin
        flush   = 1'b1;
        flushed = 1'b1;
      end else if (time_from_c == schedule[row]) begin
        q_valid             = 1'b1;
        q_last              = row == rows.size() - 1;
        q_native_present    = rows[row].native_present;
        q_b_native          = rows[row].b_native;
        q_t_native          = rows[row].t_native;
        q_reflected_present = rows[row].reflected_present;
        q_b_reflected       = rows[row].b_reflected;
        q_t_reflected       = rows[row].t_reflected;
        row++;
      end
      @(negedge clk);
      last_cycle = cycle;
      flush = 1'b0;
      drive_idle();
      time_from_c++;
    end

    // wait for the result, or flush while waiting
    waited = 0;
    while (!flushed && !result_valid) begin
      if (time_from_c == flush_at) begin
        flush   = 1'b1;
        flushed = 1'b1;
      end
      @(negedge clk);
      flush = 1'b0;
      time_from_c++;
      waited++;
      if (waited > WATCHDOG) begin
        fail(name, "no result within the watchdog");
        return;
      end
    end

    if (flushed) begin
      flush_cases++;
      @(negedge clk);
      seen_before = results_seen;
      repeat (FLUSH_QUIET) @(negedge clk);
      if (results_seen != seen_before) begin
        fail(name, "result after flush");
      end else begin
        passed++;
      end
      return;
    end

    latency = cycle - last_cycle + 1;
    single_latency[name] = latency;
    if (result_g_all !== {{(NBANKS_MAX - 1) {G_W'(0)}}, exp_g}) begin
      fail(name, $sformatf("g of positions 1 and up %h, want zero", result_g_all));
    end
    if (result_d !== exp_d || result_g !== exp_g || result_gamma !== exp_gamma
        || result_rejected !== exp_rej || result_saturated !== exp_sat) begin
      fail(name, $sformatf(
           "got d %h g %h gamma %h rej %b sat %b, want d %h g %h gamma %h rej %b sat %b (q %h)",
           result_d,
           result_g,
           result_gamma,
           result_rejected,
           result_saturated,
           exp_d,
           exp_g,
           exp_gamma,
           exp_rej,
           exp_sat,
           exp_q
           ));
    end else begin
      limit = LATENCY_MAX;
      if (last_cycle - c_cycle < PASS_MIN) begin
        limit += PASS_MIN - (last_cycle - c_cycle);
      end
      if (latency > limit) begin
        fail(name, $sformatf("latency %0d cycles after q_last, limit %0d", latency, limit));
      end else begin
        passed++;
      end
    end
    if (last_cycle - c_cycle >= PASS_MIN) begin
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end else if (latency > latency_short_max) begin
      latency_short_max = latency;
    end

    // c_valid comes only after the result pulse
    @(negedge clk);
    time_from_c++;

    // a flush scheduled after the result hits an idle scalar
    while (time_from_c <= flush_at) begin
      if (time_from_c == flush_at) flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      time_from_c++;
    end
  endtask

  typedef struct {
    c_value_t c;
    beta_t    beta;
    weight_t  weight;
    int       first_gap;
    int       lead_gap;
    g_value_t exp_g;
    row_cycle_t rows[$];
  } position_t;

  // One cluster update: c_1, Y_1, c_2, Y_2, ... as the positions' gaps say,
  // an optional flush, and the result of the whole update
  task automatic run_cluster(input string name, input int idle, input int count,
                             input gamma_t gamma, input int flush_at, input position_t pos[],
                             input e_value_t exp_d, input gamma_t exp_gamma,
                             input logic exp_rej, input logic exp_sat);
    int c_at[$];
    int q_at[$];
    int q_pos[$];
    int q_row[$];
    int offset;
    int last_q;
    int now;
    int c_next;
    int q_next;
    int first_cycle;
    int last_cycle;
    int latency;
    int limit;
    int waited;
    int seen_before;
    bit flushed;
    string single;
    g_value_t [NBANKS_MAX-1:0] exp_g;

    // schedule, in cycles after c_1
    offset = 0;
    last_q = 0;
    for (int k = 0; k < count; k++) begin
      if (k > 0) offset = last_q + pos[k].lead_gap;
      c_at.push_back(offset);
      offset += pos[k].first_gap;
      foreach (pos[k].rows[i]) begin
        if (i > 0) offset += pos[k].rows[i].gap + 1;
        q_at.push_back(offset);
        q_pos.push_back(k);
        q_row.push_back(i);
      end
      last_q = offset;
    end
    for (int k = 0; k < NBANKS_MAX; k++) begin
      exp_g[k] = k < count ? pos[k].exp_g : '0;
    end

    repeat (idle) @(negedge clk);
    first_cycle = cycle;
    now = 0;
    c_next = 0;
    q_next = 0;
    flushed = 1'b0;
    last_cycle = 0;
    while ((c_next < count || q_next < q_at.size()) && !flushed) begin
      if (now == flush_at && now > 0) begin
        flush   = 1'b1;
        flushed = 1'b1;
      end else if (c_next < count && c_at[c_next] == now) begin
        c_valid = 1'b1;
        c_first = c_next == 0;
        c_value = pos[c_next].c;
        if (c_next == 0) begin
          gamma_old = gamma;
          cluster_count = APS_W'(count);
          for (int k = 0; k < NBANKS_MAX; k++) begin
            cluster_beta[k]   = pos[k].beta;
            cluster_weight[k] = pos[k].weight;
          end
        end
        c_next++;
      end else if (q_next < q_at.size() && q_at[q_next] == now) begin
        q_valid             = 1'b1;
        q_last              = q_row[q_next] == pos[q_pos[q_next]].rows.size() - 1;
        q_native_present    = pos[q_pos[q_next]].rows[q_row[q_next]].native_present;
        q_b_native          = pos[q_pos[q_next]].rows[q_row[q_next]].b_native;
        q_t_native          = pos[q_pos[q_next]].rows[q_row[q_next]].t_native;
        q_reflected_present = pos[q_pos[q_next]].rows[q_row[q_next]].reflected_present;
        q_b_reflected       = pos[q_pos[q_next]].rows[q_row[q_next]].b_reflected;
        q_t_reflected       = pos[q_pos[q_next]].rows[q_row[q_next]].t_reflected;
        q_next++;
      end
      @(negedge clk);
      last_cycle = cycle;
      c_valid = 1'b0;
      flush = 1'b0;
      drive_idle();
      now++;
    end

    waited = 0;
    while (!flushed && !result_valid) begin
      if (now == flush_at) begin
        flush   = 1'b1;
        flushed = 1'b1;
      end
      @(negedge clk);
      flush = 1'b0;
      now++;
      waited++;
      if (waited > WATCHDOG) begin
        fail(name, "no result within the watchdog");
        return;
      end
    end

    if (flushed) begin
      flush_cases++;
      @(negedge clk);
      seen_before = results_seen;
      repeat (FLUSH_QUIET) @(negedge clk);
      if (results_seen != seen_before) begin
        fail(name, "result after flush");
      end else begin
        passed++;
      end
      return;
    end

    // a cluster of one with weight and β one takes the single update's cycles
    cluster_cases++;
    latency = cycle - last_cycle + 1;
    limit = LATENCY_MAX + CLUSTER_EXTRA + count - 1;
    if (last_cycle - first_cycle - c_at[count-1] < PASS_MIN) begin
      limit += PASS_MIN + CLUSTER_EXTRA;
    end
    single = "";
    if (name.len() > 11 && name.substr(name.len() - 11, name.len() - 1) == "_as_cluster") begin
      single = name.substr(0, name.len() - 12);
    end
    if (result_d !== exp_d || result_g_all !== exp_g || result_g !== exp_g[0]
        || result_gamma !== exp_gamma || result_rejected !== exp_rej
        || result_saturated !== exp_sat) begin
      fail(name, $sformatf(
           "got d %h g %h gamma %h rej %b sat %b, want d %h g %h gamma %h rej %b sat %b",
           result_d, result_g_all, result_gamma, result_rejected, result_saturated,
           exp_d, exp_g, exp_gamma, exp_rej, exp_sat));
    end else if (latency > limit) begin
      fail(name, $sformatf("latency %0d cycles after the last q, limit %0d", latency, limit));
    end else if (single != "" && !single_latency.exists(single)) begin
      fail(name, $sformatf("no single update %s ran before it", single));
    end else if (single != "" && single_latency[single] != latency) begin
      fail(name, $sformatf("latency %0d cycles, %0d as a single update", latency,
                           single_latency[single]));
    end else begin
      passed++;
    end
    if (last_cycle - first_cycle - c_at[count-1] >= PASS_MIN && latency > cluster_latency_max) begin
      cluster_latency_max = latency;
    end
    if (count == 1 && last_cycle - first_cycle - c_at[0] >= PASS_MIN && !exp_rej
        && exp_d != 0) begin
      int kind;
      kind = pos[0].beta != BETA_ONE ? 2 : pos[0].weight != WEIGHT_ONE ? 1 : 0;
      if (latency < alone_latency_min[kind]) begin
        alone_latency_min[kind] = latency;
      end
      if (latency > alone_latency_max[kind]) begin
        alone_latency_max[kind] = latency;
      end
    end
    @(negedge clk);
    now++;
    while (now <= flush_at) begin
      if (now == flush_at) flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
      now++;
    end
  endtask

  initial begin
    string path;
    string line;
    string name;
    int fd;
    int fields;
    int idle;
    int first_gap;
    int count;
    int flush_at;
    logic native_present;
    logic reflected_present;
    logic exp_rej;
    logic exp_sat;
    c_value_t c;
    gamma_t gamma;
    e_value_t exp_d;
    g_value_t exp_g;
    gamma_t exp_gamma;
    q_value_t exp_q;
    row_cycle_t rows[$];
    row_cycle_t one;
    position_t positions[];
    int count_field;
    logic [63:0] c_field;
    logic [15:0] beta_field;
    logic [15:0] weight_field;
    int lead_gap;
    logic [63:0] g_field;
    int gap;
    logic [63:0] parts[8];

    passed = 0;
    failed = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    latency_short_max = 0;
    flush_cases = 0;
    cluster_cases = 0;
    cluster_latency_max = 0;
    alone_latency_min = '{1 << 30, 1 << 30, 1 << 30};
    alone_latency_max = '{0, 0, 0};
    rst_n = 1'b0;
    flush = 1'b0;
    c_valid = 1'b0;
    drive_idle();

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors=FILE given");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end

    repeat (5) @(negedge clk);
    if (result_valid !== 1'b0) fail("reset", "result_valid not low in reset");
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() > 0 && line[0] == "X") begin
        fields = $sscanf(line, "X %d %d %h %d %h %h %d %d %s", idle, count_field, gamma,
                         flush_at, exp_d, exp_gamma, exp_rej, exp_sat, name);
        if (fields != 9) $fatal(1, "unparsed cluster line: %s", line);
        positions = new[NBANKS_MAX];
        for (int k = 0; k < NBANKS_MAX; k++) begin
          if ($fgets(line, fd) == 0) $fatal(1, "vector file ends inside %s", name);
          fields = $sscanf(line, "P %h %h %h %d %d %d %h", c_field, beta_field, weight_field,
                           first_gap, lead_gap, count, g_field);
          if (fields != 7) $fatal(1, "unparsed position line in %s: %s", name, line);
          positions[k].c = C_W'(c_field);
          positions[k].beta = beta_field;
          positions[k].weight = weight_field;
          positions[k].first_gap = first_gap;
          positions[k].lead_gap = lead_gap;
          positions[k].exp_g = G_W'(g_field);
          for (int i = 0; i < count; i++) begin
            if ($fgets(line, fd) == 0) $fatal(1, "vector file ends inside %s", name);
            fields = $sscanf(line, "Q %d %d %h %h %h %h %d %h %h %h %h", gap, native_present,
                             parts[0], parts[1], parts[2], parts[3], reflected_present,
                             parts[4], parts[5], parts[6], parts[7]);
            if (fields != 11) $fatal(1, "unparsed row line in %s: %s", name, line);
            one.gap = gap;
            one.native_present = native_present;
            one.b_native.re = B_W'(parts[0]);
            one.b_native.im = B_W'(parts[1]);
            one.t_native.re = T_W'(parts[2]);
            one.t_native.im = T_W'(parts[3]);
            one.reflected_present = reflected_present;
            one.b_reflected.re = B_W'(parts[4]);
            one.b_reflected.im = B_W'(parts[5]);
            one.t_reflected.re = T_W'(parts[6]);
            one.t_reflected.im = T_W'(parts[7]);
            positions[k].rows.push_back(one);
          end
        end
        run_cluster(name, idle, count_field, gamma, flush_at, positions, exp_d, exp_gamma,
                    exp_rej, exp_sat);
        continue;
      end
      if (line.len() == 0 || line[0] != "U") continue;
      fields = $sscanf(
          line,
          "U %d %h %h %d %d %d %h %h %h %d %d %h %s",
          idle,
          c,
          gamma,
          first_gap,
          count,
          flush_at,
          exp_d,
          exp_g,
          exp_gamma,
          exp_rej,
          exp_sat,
          exp_q,
          name
      );
      if (fields != 13) begin
        $fatal(1, "unparsed vector line: %s", line);
      end
      rows.delete();
      for (int i = 0; i < count; i++) begin
        if ($fgets(line, fd) == 0) $fatal(1, "vector file ends inside %s", name);
        fields = $sscanf(
            line,
            "Q %d %d %h %h %h %h %d %h %h %h %h",
            gap,
            native_present,
            parts[0],
            parts[1],
            parts[2],
            parts[3],
            reflected_present,
            parts[4],
            parts[5],
            parts[6],
            parts[7]
        );
        if (fields != 11) $fatal(1, "unparsed row line in %s: %s", name, line);
        one.gap = gap;
        one.native_present = native_present;
        one.b_native.re = B_W'(parts[0]);
        one.b_native.im = B_W'(parts[1]);
        one.t_native.re = T_W'(parts[2]);
        one.t_native.im = T_W'(parts[3]);
        one.reflected_present = reflected_present;
        one.b_reflected.re = B_W'(parts[4]);
        one.b_reflected.im = B_W'(parts[5]);
        one.t_reflected.re = T_W'(parts[6]);
        one.t_reflected.im = T_W'(parts[7]);
        rows.push_back(one);
      end
      run_update(name, idle, c, gamma, first_gap, flush_at, rows, exp_d, exp_g, exp_gamma, exp_rej,
                 exp_sat, exp_q);
    end
    $fclose(fd);

    repeat (10) @(negedge clk);
    if (passed + failed == 0) fail("vectors", "no update was run");
    $display(
        "latency after q_last: %0d..%0d cycles for passes of %0d cycles or more, %0d at most for shorter ones",
        latency_min, latency_max, PASS_MIN, latency_short_max);
    $display("flush cases: %0d", flush_cases);
    $display("cluster updates checked: %0d, latency after the last q at most %0d cycles",
             cluster_cases, cluster_latency_max);
    $display("clusters of one that move γ̂, latency after the last q: %0d..%0d unit, %0d..%0d with ω below one, %0d..%0d with β below one",
             alone_latency_min[0], alone_latency_max[0], alone_latency_min[1],
             alone_latency_max[1], alone_latency_min[2], alone_latency_max[2]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("scalar testbench failed");
    end
    $finish;
  end

  bind dmn_scalar dmn_scalar_checker u_checker (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .c_valid(c_valid),
      .c_first(c_first),
      .cluster_count(cluster_count),
      .cluster_beta(cluster_beta),
      .cluster_weight(cluster_weight),
      .gamma_old(gamma_old),
      .q_valid(q_valid),
      .q_last(q_last),
      .result_valid(result_valid),
      .result_d(result_d),
      .result_g(result_g),
      .result_g_all(result_g_all),
      .result_gamma(result_gamma),
      .result_rejected(result_rejected),
      .result_saturated(result_saturated),
      .launch_square(launch_square),
      .launch_cm(launch_cm),
      .launch_e(launch_e),
      .launch_dc(launch_dc),
      .launch_g(launch_g)
  );

endmodule
