// Unit testbench of the Σ_y loader, the β loader and the β store, two contexts
//
// A bench model of the DMA answers both read clients in request order from
// random memory. Every wordline written is compared with the fold of its two
// Σ_y rows computed here, every β write with the clamped column entry, and
// after each fill the β store is read back through its read port. A bus
// error is modelled as the DMA shows it to a client: the context's data
// stops at the failing request, and the job controller flushes the context.
module tb_cov_loader;
  import dmn_pkg::*;

  localparam int unsigned HALF_PERIOD = 1;
  localparam int unsigned WATCHDOG = 200000;
  localparam logic [ADDR_W-1:0] SY_REGION = 32'h0004_0000;
  localparam logic [ADDR_W-1:0] SY_AP_STRIDE = 32'h0001_0000;
  localparam logic [ADDR_W-1:0] BETA_REGION = 32'h0010_0000;
  localparam int unsigned CLIENTS = 2;
  localparam int unsigned CLIENT_SY = 0;
  localparam int unsigned CLIENT_BETA = 1;
  localparam int unsigned NUM_USERS = K_MIN;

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
  logic                                    sy_wr_valid;
  ap_bank_t                                sy_wr_bank;
  logic                     [   WL_W-1:0]  sy_wr_wordline;
  sy_line_t                                sy_wr_line;
  logic        [CONTEXTS-1:0]              beta_done;
  logic                                    beta_busy;
  logic                                    beta_wr_valid;
  ap_bank_t                                beta_wr_bank;
  logic                     [ USER_W-1:0]  beta_wr_user;
  beta_t                                   beta_wr_data;
  bank_mask_t  [CONTEXTS-1:0]              banks_held;
  logic        [CONTEXTS-1:0]              beta_rd_valid;
  logic        [CONTEXTS-1:0][USER_W-1:0]  beta_rd_user;
  beta_t       [  NBANKS-1:0]              beta_rd_data;

  // DMA client ports, Σ_y loader first
  logic        [CLIENTS-1:0]               req_valid;
  logic        [CLIENTS-1:0]               req_ready;
  logic        [CLIENTS-1:0][ ADDR_W-1:0]  req_addr;
  logic        [CLIENTS-1:0][BEATS_W-1:0]  req_beats;
  ctx_t        [CLIENTS-1:0]               req_ctx;
  logic        [CLIENTS-1:0]               data_valid;
  logic        [CLIENTS-1:0]               data_ready;
  logic        [CLIENTS-1:0][ DATA_W-1:0]  data;
  logic        [CLIENTS-1:0]               data_last;

  dmn_cov_loader dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_params    (job_params),
    .fill_start    (fill_start),
    .job_flush     (job_flush),
    .fill_done     (fill_done),
    .fill_saturated(fill_saturated),
    .fill_busy     (fill_busy),
    .sy_req_valid  (req_valid[CLIENT_SY]),
    .sy_req_ready  (req_ready[CLIENT_SY]),
    .sy_req_addr   (req_addr[CLIENT_SY]),
    .sy_req_beats  (req_beats[CLIENT_SY]),
    .sy_req_ctx    (req_ctx[CLIENT_SY]),
    .sy_data_valid (data_valid[CLIENT_SY]),
    .sy_data_ready (data_ready[CLIENT_SY]),
    .sy_data       (data[CLIENT_SY]),
    .sy_data_last  (data_last[CLIENT_SY]),
    .sy_wr_valid   (sy_wr_valid),
    .sy_wr_bank    (sy_wr_bank),
    .sy_wr_wordline(sy_wr_wordline),
    .sy_wr_line    (sy_wr_line)
  );

  dmn_beta_loader u_beta_loader (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_params     (job_params),
    .fill_start     (fill_start),
    .job_flush      (job_flush),
    .beta_done      (beta_done),
    .beta_busy      (beta_busy),
    .beta_req_valid (req_valid[CLIENT_BETA]),
    .beta_req_ready (req_ready[CLIENT_BETA]),
    .beta_req_addr  (req_addr[CLIENT_BETA]),
    .beta_req_beats (req_beats[CLIENT_BETA]),
    .beta_req_ctx   (req_ctx[CLIENT_BETA]),
    .beta_data_valid(data_valid[CLIENT_BETA]),
    .beta_data_ready(data_ready[CLIENT_BETA]),
    .beta_data      (data[CLIENT_BETA]),
    .beta_data_last (data_last[CLIENT_BETA]),
    .beta_wr_valid  (beta_wr_valid),
    .beta_wr_bank   (beta_wr_bank),
    .beta_wr_user   (beta_wr_user),
    .beta_wr_data   (beta_wr_data)
  );

  dmn_beta_store u_beta_store (
    .clk           (clk),
    .beta_ram_quiet('0),
    .banks_held    (banks_held),
    .beta_wr_valid (beta_wr_valid),
    .beta_wr_bank  (beta_wr_bank),
    .beta_wr_user  (beta_wr_user),
    .beta_wr_data  (beta_wr_data),
    .beta_rd_valid (beta_rd_valid),
    .beta_rd_user  (beta_rd_user),
    .beta_rd_data  (beta_rd_data)
  );

  // DMA model: requests in order per client, beats from a memory filled with
  // random words on first read. Σ_y words are mostly inside S15, β entries
  // spread over the whole 16-bit range so that many need the clamp.
  typedef struct {
    addr_t       addr;
    int unsigned beats;
    ctx_t        ctx;
  } request_t;

  logic [DATA_W-1:0] memory[addr_t];
  request_t          requests[CLIENTS][$];
  int unsigned       beat_q[CLIENTS];
  int unsigned       ready_pct = 100;
  logic [CONTEXTS-1:0] drop_ctx;
  addr_t             error_addr[CLIENTS];
  logic              error_armed[CLIENTS];
  logic [CONTEXTS-1:0] error_hit;

  function automatic logic [DATA_W-1:0] read_beat(addr_t addr, int unsigned client);
    if (!memory.exists(addr)) begin
      for (int word = 0; word < DATA_W / 32; word++) begin
        if (client == CLIENT_BETA) begin
          memory[addr][word*32+:32] = $urandom();
          if ($urandom_range(3, 0) == 0) begin
            memory[addr][word*32+:16] = BETA_ONE;
          end
          if ($urandom_range(5, 0) == 0) begin
            memory[addr][word*32+16+:16] = '0;
          end
        end else begin
          memory[addr][word*32+:32] = ($urandom_range(9, 0) == 0) ? $urandom()
              : {16'($urandom_range(4000, 0) - 2000), 16'($urandom_range(4000, 0) - 2000)};
        end
      end
    end
    return memory[addr];
  endfunction

  function automatic logic [31:0] read_word(addr_t addr, int unsigned client);
    logic [DATA_W-1:0] beat;
    beat = read_beat({addr[ADDR_W-1:4], 4'h0}, client);
    return beat[addr[3:2]*32+:32];
  endfunction

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_ready[client]  <= 1'b0;
        data_valid[client] <= 1'b0;
        data[client]       <= '0;
        data_last[client]  <= 1'b0;
        requests[client].delete();
        beat_q[client] = 0;
      end else begin
        if (req_valid[client] && req_ready[client]) begin
          requests[client].push_back('{addr: req_addr[client], beats: int'(req_beats[client]),
                                       ctx: req_ctx[client]});
        end
        if (data_valid[client] && data_ready[client]) begin
          beat_q[client]++;
          if (beat_q[client] == requests[client][0].beats) begin
            void'(requests[client].pop_front());
            beat_q[client] = 0;
          end
        end

        // Data of a flushed context is never shown to the client
        while (requests[client].size() != 0 && drop_ctx[requests[client][0].ctx]) begin
          void'(requests[client].pop_front());
          beat_q[client] = 0;
        end

        // An error response: the DMA holds back the rest of the context's data
        if (requests[client].size() != 0 && error_armed[client]
            && requests[client][0].addr == error_addr[client] && beat_q[client] != 0) begin
          error_hit[requests[client][0].ctx] = 1'b1;
        end

        if (requests[client].size() != 0 && !error_hit[requests[client][0].ctx]
                     && $urandom_range(99, 0) < ready_pct) begin
          data_valid[client] <= 1'b1;
          data[client] <= read_beat(requests[client][0].addr + addr_t'(beat_q[client] * BEAT_BYTES),
                                    client);
          data_last[client] <= (beat_q[client] + 1 == requests[client][0].beats);
        end else begin
          data_valid[client] <= 1'b0;
        end
        req_ready[client] <= ($urandom_range(99, 0) < ready_pct);
      end
    end
  end : g_client

  // Fill done as the job controller sees it: the Σ_y loader's pulse and the
  // β loader's level, whichever is last
  logic [CONTEXTS-1:0] sy_seen_q;
  logic [CONTEXTS-1:0] done;

  assign done = (sy_seen_q | fill_done) & beta_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sy_seen_q <= '0;
    end else begin
      sy_seen_q <= (sy_seen_q | fill_done) & ~done & ~fill_start & ~job_flush;
    end
  end

  // Writes seen per bank
  sy_line_t    sy_written[NBANKS][int];
  int unsigned sy_writes[NBANKS];
  beta_t       beta_written[NBANKS][int];
  int unsigned beta_writes[NBANKS];
  int unsigned done_count[CONTEXTS];
  int unsigned tb_errors;
  int unsigned tests_passed;
  int unsigned tests_failed;
  string       test_name;
  logic        writes_closed[NBANKS];

  function automatic void tb_fail(string message);
    tb_errors++;
    $display("ERROR [%s] %s", test_name, message);
  endfunction

  always @(posedge clk) begin
    if (rst_n && sy_wr_valid) begin
      if (writes_closed[sy_wr_bank]) begin
        tb_fail($sformatf("Σ_y write to bank %0d after its fill was flushed", sy_wr_bank));
      end
      if (sy_written[sy_wr_bank].exists(int'(sy_wr_wordline))) begin
        tb_fail($sformatf("wordline %0d of bank %0d written twice", sy_wr_wordline, sy_wr_bank));
      end
      sy_written[sy_wr_bank][int'(sy_wr_wordline)] = sy_wr_line;
      sy_writes[sy_wr_bank]++;
    end
    if (rst_n && beta_wr_valid) begin
      if (writes_closed[beta_wr_bank]) begin
        tb_fail($sformatf("β write to bank %0d after its fill was flushed", beta_wr_bank));
      end
      if (beta_written[beta_wr_bank].exists(int'(beta_wr_user))) begin
        tb_fail($sformatf("β entry %0d of bank %0d written twice", beta_wr_user, beta_wr_bank));
      end
      beta_written[beta_wr_bank][int'(beta_wr_user)] = beta_wr_data;
      beta_writes[beta_wr_bank]++;
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (rst_n && done[ctx]) begin
        done_count[ctx]++;
      end
    end
  end

  task automatic clock(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Expected contents
  function automatic sy_part_t saturate(logic [15:0] part);
    if (part[15] != part[14]) begin
      return {part[15], {(SY_W - 1) {~part[15]}}};
    end
    return part[SY_W-1:0];
  endfunction

  function automatic sy_line_t expected_line(addr_t base, addr_t pitch, int sig_len, int w);
    sy_line_t line;
    int       reflected_row;
    line = '0;
    for (int column = w; column < sig_len; column++) begin
      logic [31:0] element;
      element = read_word(base + addr_t'(w) * pitch + addr_t'(4 * column), CLIENT_SY);
      line[column].re = saturate(element[15:0]);
      line[column].im = (column == w) ? '0 : saturate(element[31:16]);
    end
    reflected_row = LANES - 1 - w;
    if (reflected_row < sig_len) begin
      for (int column = reflected_row; column < sig_len; column++) begin
        logic [31:0] element;
        element = read_word(base + addr_t'(reflected_row) * pitch + addr_t'(4 * column), CLIENT_SY);
        if (column == reflected_row) begin
          line[w].im = saturate(element[15:0]);
        end else begin
          line[LANES-1-column].re = saturate(element[15:0]);
          line[LANES-1-column].im = saturate(element[31:16]);
        end
      end
    end
    return line;
  endfunction

  function automatic beta_t expected_beta(addr_t beta_base, int unsigned entries, int ap, int user);
    logic [31:0] word;
    addr_t       addr;
    beta_t       entry;
    addr  = beta_base + addr_t'(ap * 2 * entries + 2 * user);
    word  = read_word({addr[ADDR_W-1:2], 2'b00}, CLIENT_BETA);
    entry = addr[1] ? word[31:16] : word[15:0];
    return (entry > BETA_ONE) ? BETA_ONE : entry;
  endfunction

  function automatic int fill_aps(int ctx);
    return (job_params[ctx].num_aps == '0) ? 1 : int'(job_params[ctx].num_aps);
  endfunction

  // Compare every bank of a context's fill with the model
  function automatic void check_fill(int ctx);
    int          sig_len;
    int          wordlines;
    int unsigned entries;
    int unsigned clamped;
    sig_len   = int'(job_params[ctx].sig_len);
    wordlines = (sig_len < HALF) ? sig_len : HALF;
    entries   = NUM_USERS >> job_params[ctx].log2_sigs;
    clamped   = 0;
    for (int ap = 0; ap < fill_aps(ctx); ap++) begin
      int    bank;
      addr_t base;
      addr_t pitch;
      bank  = int'(job_bank(ctx_t'(ctx), AP_BANK_W'(ap)));
      base  = (job_params[ctx].num_aps == '0) ? job_params[ctx].sy_base
                                              : job_params[ctx].aps[ap].sy_base;
      pitch = (job_params[ctx].num_aps == '0) ? job_params[ctx].sy_pitch
                                              : job_params[ctx].aps[ap].sy_pitch;
      if (sy_written[bank].size() != wordlines) begin
        tb_fail($sformatf("context %0d AP %0d: %0d wordlines in bank %0d, %0d expected", ctx, ap,
                          sy_written[bank].size(), bank, wordlines));
      end
      for (int w = 0; w < wordlines; w++) begin
        if (!sy_written[bank].exists(w) || sy_written[bank][w] !== expected_line(base, pitch,
                                                                                 sig_len, w)) begin
          tb_fail($sformatf("context %0d AP %0d: wordline %0d of bank %0d differs", ctx, ap, w,
                            bank));
        end
      end
      if (job_params[ctx].num_aps == '0) begin
        if (beta_written[bank].size() != 0) begin
          tb_fail($sformatf("ordinary job of context %0d wrote β into bank %0d", ctx, bank));
        end
      end else begin
        if (beta_written[bank].size() != entries) begin
          tb_fail($sformatf("context %0d AP %0d: %0d β entries in bank %0d, %0d expected", ctx,
                            ap, beta_written[bank].size(), bank, entries));
        end
        for (int user = 0; user < int'(entries); user++) begin
          logic [31:0] word;
          addr_t       addr;
          addr = job_params[ctx].beta_base + addr_t'(ap * 2 * entries + 2 * user);
          word = read_word({addr[ADDR_W-1:2], 2'b00}, CLIENT_BETA);
          if ((addr[1] ? word[31:16] : word[15:0]) > BETA_ONE) begin
            clamped++;
          end
          if (!beta_written[bank].exists(user)
              || beta_written[bank][user] !== expected_beta(job_params[ctx].beta_base, entries,
                                                            ap, user)) begin
            tb_fail($sformatf("context %0d AP %0d: β entry %0d of bank %0d differs", ctx, ap,
                              user, bank));
          end
        end
      end
    end
    if (job_params[ctx].num_aps != '0 && clamped == 0) begin
      tb_fail($sformatf("context %0d: no β entry above 1.0, the clamp went untested", ctx));
    end
  endfunction

  // The β store read back through its port by the context holding the banks
  task automatic check_store(int ctx);
    int unsigned entries;
    entries = NUM_USERS >> job_params[ctx].log2_sigs;
    for (int user = 0; user < int'(entries); user++) begin
      @(negedge clk);
      beta_rd_valid[ctx] = 1'b1;
      beta_rd_user[ctx]  = USER_W'(user);
      @(negedge clk);
      beta_rd_valid[ctx] = 1'b0;
      for (int bank = 0; bank < NBANKS; bank++) begin
        beta_t expected;
        expected = '0;
        for (int ap = 0; ap < int'(job_params[ctx].num_aps); ap++) begin
          if (int'(job_bank(ctx_t'(ctx), AP_BANK_W'(ap))) == bank) begin
            expected = expected_beta(job_params[ctx].beta_base, entries, ap, user);
          end
        end
        if (banks_held[ctx][bank] && beta_rd_data[bank] !== expected) begin
          tb_fail($sformatf("β store bank %0d user %0d reads %h, %h expected", bank, user,
                            beta_rd_data[bank], expected));
        end
        if (!(|(banks_held[0][bank] | banks_held[CONTEXTS-1][bank])) && beta_rd_data[bank] !== '0)
        begin
          tb_fail($sformatf("β store bank %0d, held by nobody, reads %h", bank, beta_rd_data[bank]));
        end
      end
    end
  endtask

  // Job parameters: B access points, each with its own Σ_y region and pitch
  function automatic void set_job(int ctx, int aps, int sig_len, int log2_sigs);
    job_params_t params;
    params = '0;
    params.sig_len = L_W'(sig_len);
    params.num_users = K_W'(NUM_USERS);
    params.log2_sigs = LOG2_SIGS_W'(log2_sigs);
    params.num_aps = APS_W'(aps);
    params.first_bank = job_bank(ctx_t'(ctx), '0);
    params.sy_base = SY_REGION + addr_t'(ctx) * 8 * SY_AP_STRIDE;
    params.sy_pitch = addr_t'(LANES * 4);
    params.beta_base = BETA_REGION + addr_t'(ctx) * SY_AP_STRIDE + addr_t'(16 * $urandom_range(7, 0));
    for (int ap = 0; ap < aps; ap++) begin
      params.aps[ap].sy_base = SY_REGION + addr_t'(ctx * 8 + ap + 1) * SY_AP_STRIDE
                             + addr_t'(16 * $urandom_range(15, 0));
      params.aps[ap].sy_pitch = addr_t'(LANES * 4 + 16 * $urandom_range(3, 0));
      params.aps[ap].weight = WEIGHT_ONE;
    end
    job_params[ctx] = params;
  endfunction

  function automatic bank_mask_t job_banks(int ctx);
    bank_mask_t mask;
    mask = '0;
    for (int ap = 0; ap < fill_aps(ctx); ap++) begin
      mask[job_bank(ctx_t'(ctx), AP_BANK_W'(ap))] = 1'b1;
    end
    return mask;
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    tb_errors = 0;
    @(negedge clk);
    rst_n = 1'b0;
    fill_start = '0;
    job_flush = '0;
    drop_ctx = '0;
    error_hit = '0;
    banks_held = '0;
    beta_rd_valid = '0;
    beta_rd_user = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      error_armed[client] = 1'b0;
      error_addr[client]  = '0;
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      set_job(ctx, 0, LANES, 0);
      done_count[ctx] = 0;
    end
    clear_banks();
    clock(3);
    @(negedge clk);
    rst_n = 1'b1;
    clock(2);
  endtask

  function automatic void clear_banks();
    for (int bank = 0; bank < NBANKS; bank++) begin
      sy_written[bank].delete();
      beta_written[bank].delete();
      sy_writes[bank] = 0;
      beta_writes[bank] = 0;
      writes_closed[bank] = 1'b0;
    end
  endfunction

  task automatic end_test();
    clock(20);
    if (fill_busy || beta_busy) begin
      tb_fail($sformatf("still busy at the end (Σ_y %0d, β %0d)", fill_busy, beta_busy));
    end
    if (tb_errors == 0) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s: %0d errors", test_name, tb_errors);
    end
  endtask

  // A context takes its job's banks, whose earlier writes are forgotten
  function automatic void hold_banks(int ctx);
    banks_held[ctx] = job_banks(ctx);
    for (int bank = 0; bank < NBANKS; bank++) begin
      if (banks_held[ctx][bank]) begin
        writes_closed[bank] = 1'b0;
        sy_written[bank].delete();
        beta_written[bank].delete();
        sy_writes[bank] = 0;
        beta_writes[bank] = 0;
      end
    end
  endfunction

  function automatic void release_banks(int ctx);
    for (int bank = 0; bank < NBANKS; bank++) begin
      if (banks_held[ctx][bank]) begin
        writes_closed[bank] = 1'b1;
      end
    end
    banks_held[ctx] = '0;
  endfunction

  task automatic start_fill(int ctx);
    @(negedge clk);
    fill_start[ctx] = 1'b1;
    hold_banks(ctx);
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

  // Flush a context as the job controller does, and close its banks
  task automatic flush(int ctx);
    @(negedge clk);
    job_flush[ctx] = 1'b1;
    drop_ctx[ctx] = 1'b1;
    @(negedge clk);
    job_flush[ctx] = 1'b0;
    drop_ctx[ctx] = 1'b0;
    error_hit[ctx] = 1'b0;
    release_banks(ctx);
  endtask

  // One fill of B access points in one context
  task automatic test_fill(int ctx, int aps, int sig_len, int log2_sigs, int pct);
    begin_test($sformatf("fill_ctx%0d_b%0d_l%0d_s%0d_ready%0d", ctx, aps, sig_len,
                         1 << log2_sigs, pct));
    ready_pct = pct;
    set_job(ctx, aps, sig_len, log2_sigs);
    start_fill(ctx);
    wait_done(ctx, 1);
    check_fill(ctx);
    if (aps != 0) begin
      check_store(ctx);
    end
    for (int bank = 0; bank < NBANKS; bank++) begin
      if (!banks_held[ctx][bank] && (sy_writes[bank] != 0 || beta_writes[bank] != 0)) begin
        tb_fail($sformatf("bank %0d written by a job that does not hold it", bank));
      end
    end
    ready_pct = 100;
    end_test();
  endtask

  // Both contexts one after the other, each started in the cycle the other
  // ends, with four banks between them
  task automatic test_interleaved(int aps_first, int aps_second);
    begin_test($sformatf("interleaved_ctx1_b%0d_then_ctx0_b%0d", aps_first, aps_second));
    ready_pct = 70;
    set_job(1, aps_first, LANES - 3, 0);
    set_job(0, aps_second, LANES, 1);
    start_fill(1);
    while (!done[1]) begin
      @(negedge clk);
    end
    fill_start[0] = 1'b1;
    hold_banks(0);
    @(negedge clk);
    fill_start[0] = 1'b0;
    wait_done(0, 1);
    check_fill(1);
    check_fill(0);
    check_store(0);
    check_store(1);
    if (done_count[1] != 1) begin
      tb_fail($sformatf("context 1 gave %0d done pulses", done_count[1]));
    end
    ready_pct = 100;
    end_test();
  endtask

  // A bus error on one read of a cell-free fill: no done, no write after the
  // flush, and the other context's next fill is whole
  task automatic test_error(int client, int aps, int failing_ap);
    addr_t address;
    int    waited;
    begin_test($sformatf("error_%s_ap%0d_of_b%0d", (client == CLIENT_SY) ? "sigma_y" : "beta",
                         failing_ap, aps));
    ready_pct = 80;
    set_job(0, aps, LANES, 0);
    set_job(1, 2, LANES - 5, 0);
    if (client == CLIENT_SY) begin
      address = job_params[0].aps[failing_ap].sy_base + addr_t'(3) * job_params[0].aps[failing_ap].sy_pitch;
    end else begin
      address = job_params[0].beta_base + addr_t'(failing_ap * 2 * NUM_USERS);
    end
    error_addr[client]  = address;
    error_armed[client] = 1'b1;
    start_fill(0);
    waited = 0;
    while (!error_hit[0] && waited < WATCHDOG) begin
      @(negedge clk);
      waited++;
    end
    if (!error_hit[0]) begin
      tb_fail("the failing read was never issued");
    end
    clock(5);
    flush(0);
    error_armed[client] = 1'b0;
    clock(30);
    if (done_count[0] != 0) begin
      tb_fail("failed fill gave a done pulse");
    end
    if (fill_busy || beta_busy) begin
      tb_fail("loaders still busy after the flush");
    end
    start_fill(1);
    wait_done(1, 1);
    check_fill(1);
    check_store(1);
    ready_pct = 100;
    end_test();
  endtask

  // A flush of context 1 mid-fill, with context 0 started in the same cycle
  task automatic test_abort_then_other(int aps, int flush_at);
    begin_test($sformatf("abort_ctx1_b%0d_at_%0d_then_ctx0", aps, flush_at));
    ready_pct = 60;
    set_job(1, aps, LANES, 0);
    // Context 0's short rows leave most lanes of its first wordline absent,
    // where a stale beat of context 1 would show
    set_job(0, 1, LANES / 2 + 1, 0);
    start_fill(1);
    clock(flush_at);
    @(negedge clk);
    if (done_count[1] != 0 || !(fill_busy || beta_busy)) begin
      tb_fail("context 1's fill was over before its flush");
    end
    job_flush[1] = 1'b1;
    drop_ctx[1] = 1'b1;
    fill_start[0] = 1'b1;
    @(negedge clk);
    // A wordline already on its way may still be written in the flush cycle
    release_banks(1);
    job_flush[1] = 1'b0;
    drop_ctx[1] = 1'b0;
    fill_start[0] = 1'b0;
    // Context 0 takes bank 0 once the flushed job has let it go
    hold_banks(0);
    wait_done(0, 1);
    check_fill(0);
    check_store(0);
    clock(20);
    if (done_count[1] != 0) begin
      tb_fail("flushed fill of context 1 gave a done pulse");
    end
    ready_pct = 100;
    end_test();
  endtask

  // A flush of the idle context leaves the running fill alone
  task automatic test_flush_idle_context(int aps);
    begin_test($sformatf("flush_idle_ctx1_during_ctx0_b%0d", aps));
    ready_pct = 80;
    set_job(0, aps, LANES, 0);
    start_fill(0);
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
    if (CONTEXTS < 2 || NBANKS < 4) begin
      $display("tb_cov_loader: this build has %0d contexts and %0d banks, the bench needs 2 and 4",
               CONTEXTS, NBANKS);
      $display("0 passed, 1 failed");
      $error("tb_cov_loader needs two contexts and four banks");
      $finish;
    end

    // Ordinary jobs, as before banks
    for (int ctx = 0; ctx < 2; ctx++) begin
      test_fill(ctx, 0, LANES, 0, 100);
      test_fill(ctx, 0, LANES - 3, 0, 60);
    end

    // Cell-free jobs of one to four access points, in both contexts
    for (int aps = 1; aps <= NBANKS; aps++) begin
      test_fill(0, aps, LANES, 0, 100);
      test_fill(1, aps, LANES - 3, 1, 70);
    end
    test_fill(0, 3, LANES / 2 + 1, 2, 50);

    test_interleaved(2, 2);
    test_interleaved(1, 3);
    test_error(CLIENT_BETA, 3, 1);
    test_error(CLIENT_SY, 4, 3);
    test_abort_then_other(2, 3);
    test_abort_then_other(4, 40);
    test_abort_then_other(3, 180);

    // A flush whose cycle meets a beat in the beat stage is a matter of
    // timing, so we sweep the flush over the fill
    for (int flush_at = 5; flush_at < 140; flush_at += 7) begin
      test_abort_then_other(2, flush_at);
    end
    test_flush_idle_context(0);
    test_flush_idle_context(3);

    // Summary ahead of the error, which stops some simulators at once
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $error("%0d covariance loader tests failed", tests_failed);
    end
    $finish;
  end

endmodule
