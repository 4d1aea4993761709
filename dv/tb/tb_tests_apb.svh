// APB port tests of tb_top (included inside the module)

  dmn_apb_port_checker #(
    .DATA_W (APB_DATA_W)
  ) apb_port_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .psel    (apb_psel),
    .penable (apb_penable),
    .pwrite  (apb_pwrite),
    .prdata  (apb_prdata),
    .pready  (apb_pready),
    .pslverr (apb_pslverr)
  );

  // Register model
  typedef enum {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_CONFIG,
    ACCESS_W1C,
    ACCESS_ABORT
  } reg_access_e;

  localparam logic [APB_ADDR_W-1:0] MAPPED_REGS[33] = '{
    REG_ID, REG_BUILD, REG_CTRL, REG_ABORT, REG_STATUS, REG_ERROR, REG_FLAGS, REG_INT_STATUS,
    REG_INT_ENABLE, REG_RING_BASE, REG_RING_SIZE, REG_RING_HEAD, REG_RING_TAIL, REG_CQ_BASE,
    REG_CQ_SIZE, REG_CQ_HEAD, REG_CQ_TAIL, REG_SIG_TAG, REG_SIG_BASE, REG_SIG_SHAPE,
    REG_JOB_TAG, REG_JOB_INDEX, REG_JOB_SHAPE, REG_JOB_ANTENNAS, REG_JOB_INV_SIGMA2,
    REG_JOB_EXIT_LO, REG_JOB_EXIT_HI, REG_JOB_DECIDE_LO, REG_JOB_DECIDE_HI, REG_JOB_SIGS,
    REG_LAST_CYCLES, REG_LAST_UPDATES, REG_LAST_SWEEPS
  };

  logic [31:0] model_value[logic [APB_ADDR_W-1:0]];
  bit          model_known[logic [APB_ADDR_W-1:0]];
  // Jobs run beside the traffic: only the host's own registers are known
  bit          model_jobs = 1'b0;
  // CTRL.ENABLE stays set whatever the traffic writes
  bit          model_keep_enabled = 1'b0;
  int unsigned apb_checked = 0;
  int unsigned apb_read_checked = 0;

  // The context banks, two of 16 words each, every word read-only. Words
  // past a bank's registers, and the second bank of a build with one
  // context, read zero.
  localparam int BANK_REGS = 32;

  function automatic logic [APB_ADDR_W-1:0] bank_reg(int index);
    return BANK_BASE + APB_ADDR_W'(4 * index);
  endfunction

  function automatic bit is_bank_reg(logic [APB_ADDR_W-1:0] offset);
    return offset >= BANK_BASE && offset < bank_reg(BANK_REGS) && offset[1:0] == 2'b00;
  endfunction

  // Bank words that change while jobs run
  function automatic bit bank_reg_moves(int index);
    return index / 16 < CONTEXTS && index % 16 < BANK_WORDS;
  endfunction

  function automatic reg_access_e reg_access(logic [APB_ADDR_W-1:0] offset);
    if (is_bank_reg(offset)) begin
      return ACCESS_RO;
    end
    case (offset)
      REG_CTRL, REG_INT_ENABLE, REG_RING_TAIL, REG_CQ_HEAD:        return ACCESS_RW;
      REG_RING_BASE, REG_RING_SIZE, REG_CQ_BASE, REG_CQ_SIZE:      return ACCESS_CONFIG;
      REG_ERROR, REG_FLAGS, REG_INT_STATUS:                        return ACCESS_W1C;
      REG_ABORT:                                                   return ACCESS_ABORT;
      default: begin
        foreach (MAPPED_REGS[i]) begin
          if (MAPPED_REGS[i] == offset) begin
            return ACCESS_RO;
          end
        end
        return ACCESS_NONE;
      end
    endcase
  endfunction

  // Bits that the Registers section defines; the others are not compared
  function automatic logic [31:0] reg_fields(logic [APB_ADDR_W-1:0] offset);
    if (is_bank_reg(offset)) begin
      case (offset[5:0])
        BANK_STATUS:                            return 32'h0000_00f1;
        BANK_JOB_INDEX:                         return 32'h0001_ffff;
        BANK_JOB_EXIT_HI, BANK_JOB_DECIDE_HI:   return 32'h0000_007f;
        BANK_JOB_SIGS:                          return 32'h0000_0003;
        default:                                return 32'hffff_ffff;
      endcase
    end
    case (offset)
      REG_CTRL, REG_INT_STATUS, REG_INT_ENABLE:               return 32'h0000_0003;
      REG_STATUS:                                             return 32'h0003_00f3;
      REG_ERROR:                                              return 32'h0000_001f;
      REG_FLAGS:                                              return 32'h0000_000f;
      REG_RING_BASE:                                          return 32'hffff_ffc0;
      REG_CQ_BASE:                                            return 32'hffff_fff0;
      REG_RING_SIZE, REG_CQ_SIZE:                             return 32'h0000_ffff;
      REG_RING_HEAD, REG_RING_TAIL, REG_CQ_HEAD, REG_CQ_TAIL,
      REG_JOB_INDEX:                                          return 32'h0001_ffff;
      REG_SIG_SHAPE:                                          return 32'h80ff_ffff;
      REG_JOB_EXIT_HI, REG_JOB_DECIDE_HI:                     return 32'h0000_007f;
      REG_JOB_SIGS:                                           return 32'h0000_0003;
      REG_LAST_SWEEPS:                                        return 32'h0000_00ff;
      default:                                                return 32'hffff_ffff;
    endcase
  endfunction

  function automatic void model_reset();
    foreach (MAPPED_REGS[i]) begin
      model_value[MAPPED_REGS[i]] = '0;
      model_known[MAPPED_REGS[i]] = 1'b1;
    end
    for (int i = 0; i < BANK_REGS; i++) begin
      model_value[bank_reg(i)] = '0;
      model_known[bank_reg(i)] = 1'b1;
    end
    model_value[REG_ID] = ID_EXPECTED;
    model_value[REG_BUILD] = {16'(K_MAX), 2'd0, 3'(NBANKS), 2'(CONTEXTS), SAMPLE_TOP, 8'(LANES)};
    model_jobs = 1'b0;
  endfunction

  // Registers that the block changes while jobs run, and the ring pointers
  // that the job thread writes
  function automatic void model_start_jobs();
    logic [APB_ADDR_W-1:0] moving[$] = '{
      REG_STATUS, REG_ERROR, REG_FLAGS, REG_INT_STATUS, REG_RING_HEAD, REG_RING_TAIL,
      REG_CQ_HEAD, REG_CQ_TAIL, REG_SIG_TAG, REG_SIG_BASE, REG_SIG_SHAPE, REG_JOB_TAG,
      REG_JOB_INDEX, REG_JOB_SHAPE, REG_JOB_ANTENNAS, REG_JOB_INV_SIGMA2, REG_JOB_EXIT_LO,
      REG_JOB_EXIT_HI, REG_JOB_DECIDE_LO, REG_JOB_DECIDE_HI, REG_JOB_SIGS, REG_LAST_CYCLES,
      REG_LAST_UPDATES, REG_LAST_SWEEPS
    };
    foreach (moving[i]) begin
      model_known[moving[i]] = 1'b0;
    end
    for (int i = 0; i < BANK_REGS; i++) begin
      if (bank_reg_moves(i)) begin
        model_known[bank_reg(i)] = 1'b0;
      end
    end
    model_value[REG_CTRL] = ctrl_run;
    model_jobs = 1'b1;
  endfunction

  // The values that configure_rings writes
  function automatic void model_configured();
    model_value[REG_RING_BASE] = RING_BASE_ADDR;
    model_value[REG_RING_SIZE] = ring_size;
    model_value[REG_RING_HEAD] = '0;
    model_value[REG_RING_TAIL] = '0;
    model_value[REG_CQ_BASE] = CQ_BASE_ADDR;
    model_value[REG_CQ_SIZE] = cq_size;
    model_value[REG_CQ_HEAD] = '0;
    model_value[REG_CQ_TAIL] = '0;
    model_value[REG_INT_ENABLE] = 32'h3;
    model_value[REG_CTRL] = ctrl_run & 32'h2;
  endfunction

  function automatic bit model_enabled();
    return model_jobs || model_value[REG_CTRL][0];
  endfunction

  function automatic void model_expect(logic [APB_ADDR_W-1:0] offset, output logic [31:0] value,
                                       output logic [31:0] mask);
    logic [16:0] ring_tail;
    logic [16:0] cq_head;
    logic [16:0] cq_tail;
    value = '0;
    mask = '1;
    case (reg_access(offset))
      ACCESS_NONE, ACCESS_ABORT: return;
      default: ;
    endcase
    mask = model_known[offset] ? reg_fields(offset) : '0;
    if (offset == REG_STATUS) begin
      ring_tail = model_value[REG_RING_TAIL][16:0];
      cq_head = model_value[REG_CQ_HEAD][16:0];
      cq_tail = model_value[REG_CQ_TAIL][16:0];
      value[16] = ring_tail == model_value[REG_RING_HEAD][16:0];
      value[17] = cq_head[15:0] == cq_tail[15:0] && cq_head[16] != cq_tail[16];
    end else begin
      value = model_value[offset];
    end
    if (offset == REG_CTRL && !SAMPLE_TOP) begin
      value[1] = 1'b0;
    end
  endfunction

  // Applies a write to the model; returns the PSLVERR it must give
  function automatic logic model_write(logic [APB_ADDR_W-1:0] offset, logic [31:0] data,
                                       logic [3:0] strb);
    logic [31:0] bytes;
    bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    case (reg_access(offset))
      ACCESS_NONE, ACCESS_RO: return 1'b1;
      ACCESS_ABORT:           return strb != 4'hf;
      ACCESS_W1C: begin
        model_value[offset] &= ~(data & bytes);
        return 1'b0;
      end
      ACCESS_CONFIG: begin
        if (model_enabled()) begin
          return 1'b1;
        end
        model_value[offset] = (model_value[offset] & ~bytes) | (data & bytes);
        if (offset == REG_RING_SIZE) begin
          model_value[REG_RING_HEAD] = '0;
          model_value[REG_RING_TAIL] = '0;
        end else if (offset == REG_CQ_SIZE) begin
          model_value[REG_CQ_HEAD] = '0;
          model_value[REG_CQ_TAIL] = '0;
        end
        return 1'b0;
      end
      default: begin
        model_value[offset] = (model_value[offset] & ~bytes) | (data & bytes);
        return 1'b0;
      end
    endcase
  endfunction

  // Writes that would start a job, stop one or clear what the job thread
  // checks are bent into ones with the same access and no such effect. The
  // engine may be enabled only with an empty ring, and the stream is
  // enabled or disabled only where the stream checks expect it.
  function automatic void make_safe(logic [APB_ADDR_W-1:0] offset, ref logic [31:0] data,
                                    ref logic [3:0] strb);
    case (offset)
      REG_CTRL: begin
        if (model_jobs) begin
          data = ctrl_run;
        end else begin
          if (model_value[REG_RING_TAIL][16:0] != model_value[REG_RING_HEAD][16:0]) begin
            data[0] = 1'b0;
          end else if (model_keep_enabled) begin
            data[0] = 1'b1;
          end
          if (SAMPLE_TOP) begin
            data[1] = model_value[REG_CTRL][1];
          end
        end
      end
      REG_RING_TAIL: begin
        if (model_jobs) begin
          strb = '0;
        end else if (model_value[REG_CTRL][0]) begin
          data = model_value[REG_RING_TAIL];
        end
      end
      REG_CQ_HEAD: begin
        if (model_jobs) begin
          strb = '0;
        end
      end
      REG_INT_ENABLE: begin
        if (model_jobs) begin
          data = model_value[REG_INT_ENABLE];
        end
      end
      REG_ERROR, REG_FLAGS, REG_INT_STATUS: begin
        if (model_jobs) begin
          data = '0;
        end
      end
      REG_ABORT: begin
        if (model_jobs && strb == 4'hf) begin
          data[31] = 1'b0;
        end
      end
      default: ;
    endcase
  endfunction

  // One transfer, checked against the model: PREADY with no wait state
  // (unless the transfer was set up in reset), PSLVERR, and PRDATA in the
  // defined bits of a known register
  task automatic apb_check(logic write, logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                           logic [3:0] strb = 4'hf, logic [2:0] prot = 3'b000,
                           bit waits_allowed = 1'b0);
    logic [APB_ADDR_W-1:0] offset;
    logic [31:0] rdata;
    logic [31:0] expected;
    logic [31:0] mask;
    logic slverr;
    logic expected_err;
    string kind;
    offset = {addr[APB_ADDR_W-1:2], 2'b00};
    kind = write ? "write" : "read";
    if (write) begin
      make_safe(offset, data, strb);
    end else begin
      model_expect(offset, expected, mask);
    end
    apb.read_pwdata = $urandom();
    apb.transfer(write, addr, data, strb, rdata, slverr, prot);
    expected_err = write ? model_write(offset, data, strb) : reg_access(offset) == ACCESS_NONE;
    if (apb.last_waits != 0 && !waits_allowed) begin
      fail($sformatf("%s %h: %0d wait states", kind, addr, apb.last_waits));
    end
    if (slverr !== expected_err) begin
      fail($sformatf("%s %h data %h strobes %b: PSLVERR %b, expected %b", kind, addr, data, strb,
                     slverr, expected_err));
    end
    if (!write && (rdata & mask) !== (expected & mask)) begin
      fail($sformatf("read %h: %h, expected %h (mask %h)", addr, rdata, expected & mask, mask));
    end
    if (!write && mask != 0) begin
      apb_read_checked++;
    end
    apb_checked++;
  endtask

  task automatic apb_read_all();
    foreach (MAPPED_REGS[i]) begin
      apb_check(1'b0, MAPPED_REGS[i], '0);
    end
    for (int i = 0; i < BANK_REGS; i++) begin
      apb_check(1'b0, bank_reg(i), '0);
    end
  endtask

  task automatic apb_begin(longint cycles);
    budget = cycle + cycles;
    apply_reset();
    model_reset();
    apb.back_to_back = 1'b1;
  endtask

  // Clean state, then the test's jobs as usual
  task automatic apb_end(int minimum_back_to_back);
    apb.back_to_back = 1'b0;
    $display("MEASURE apb transfers=%0d checked=%0d reads=%0d back_to_back=%0d refused=%0d",
             apb_port_checker.transfers, apb_checked, apb_read_checked,
             apb_port_checker.back_to_back, apb_port_checker.refused);
    if (apb_port_checker.back_to_back < minimum_back_to_back) begin
      fail($sformatf("%0d back-to-back transfers, expected at least %0d",
                     apb_port_checker.back_to_back, minimum_back_to_back));
    end
    errors += apb_port_checker.failures;
    apply_reset();
    configure_rings();
    if (completed + lost < jobs.size()) begin
      set_budget(1);
      run_jobs(completed, 1);
    end
  endtask

  // Pairs of transfers with no idle cycle between them, over every order of
  // read and write and every pair of registers in the list, with the engine
  // disabled and then enabled on an empty ring
  task automatic test_apb_back_to_back();
    logic [APB_ADDR_W-1:0] regs[$] = '{
      REG_ID, REG_CTRL, REG_ABORT, REG_STATUS, REG_ERROR, REG_INT_ENABLE, REG_RING_BASE,
      REG_RING_SIZE, REG_RING_TAIL, REG_CQ_BASE, REG_CQ_HEAD, REG_JOB_TAG, REG_LAST_SWEEPS,
      12'h074, 12'h0fc
    };
    apb_begin(100000);
    for (int enabled = 0; enabled < 2; enabled++) begin
      if (enabled == 1) begin
        apb_check(1'b1, REG_RING_SIZE, 32'h10);
        apb_check(1'b1, REG_CTRL, 32'h1);
        model_keep_enabled = 1'b1;
      end
      foreach (regs[first]) begin
        foreach (regs[second]) begin
          for (int order = 0; order < 4; order++) begin
            logic [3:0] strb;
            strb = regs[first] == REG_ABORT && order[1] ? 4'h7 : 4'hf;
            apb_check(order[1], regs[first] | 12'($urandom_range(3)), $urandom(), strb,
                      3'($urandom()));
            strb = regs[second] == REG_ABORT && order[0] ? 4'hb : 4'hf;
            apb_check(order[0], regs[second] | 12'($urandom_range(3)), $urandom(), strb,
                      3'($urandom()));
            apb_check(1'b0, regs[first], '0);
            apb_check(1'b0, regs[second], '0);
          end
        end
      end
    end
    model_keep_enabled = 1'b0;
    apb_check(1'b1, REG_CTRL, 32'h0);
    apb_read_all();
    apb_end(7000);
  endtask

  // Every strobe on every read-write register; then write-one-to-clear bits
  // left by a parameter error, an OK job with flags and a completion-write
  // halt; then ABORT with partial strobes naming a running job
  task automatic test_apb_strobes();
    logic [APB_ADDR_W-1:0] regs[$] = '{
      REG_CTRL, REG_INT_ENABLE, REG_RING_BASE, REG_RING_SIZE, REG_RING_TAIL, REG_CQ_BASE,
      REG_CQ_SIZE, REG_CQ_HEAD
    };
    logic [APB_ADDR_W-1:0] clear_regs[$] = '{REG_ERROR, REG_FLAGS, REG_INT_STATUS};
    logic [31:0] value;
    logic [127:0] entry;
    if (jobs.size() != 4) begin
      fail("the strobe test needs four jobs");
      return;
    end
    apb_begin(20000);
    foreach (regs[i]) begin
      for (int strb = 0; strb < 16; strb++) begin
        if (regs[i] == REG_RING_SIZE) begin
          apb_check(1'b1, REG_RING_TAIL, 32'h1_0005);
        end else if (regs[i] == REG_CQ_SIZE) begin
          apb_check(1'b1, REG_CQ_HEAD, 32'h1_0003);
        end
        apb_check(1'b1, regs[i], $urandom(), 4'(strb), 3'($urandom()));
        apb_check(1'b0, regs[i], '0);
        apb_check(1'b0, REG_STATUS, '0);
        apb_check(1'b1, REG_CTRL, 32'h0);
      end
    end
    if (SAMPLE_TOP) begin
      // STREAM_ENABLE must stay clear, which the stream checks also see
      apb_check(1'b1, REG_CTRL, 32'h2, 4'he);
      apb_check(1'b0, REG_CTRL, '0);
    end
    apb.back_to_back = 1'b0;

    // Jobs that leave bits in each write-one-to-clear register
    configure_rings();
    set_budget(1);
    load_job(0);
    submit(1);
    collect(0);
    load_job(1);
    submit(1);
    do begin
      repeat (32) @(posedge clk);
      reg_read(REG_CQ_TAIL, value);
    end while (value[15:0] != 16'd2);
    check_completion(1, 1);
    completed++;
    cq_head = completed;
    reg_write(REG_CQ_HEAD, 32'(cq_head));
    mem.fail_write_burst(WR_COMPLETION, 0, AXI_RESP_SLVERR);
    load_job(2);
    submit(1);
    do begin
      repeat (32) @(posedge clk);
      reg_read(REG_ERROR, value);
    end while (!value[0]);
    lost = 1;

    // The model takes the bits the jobs must have left
    entry = expected_completion(jobs[1]);
    model_configured();
    model_value[REG_ERROR] = 32'h5;
    model_value[REG_FLAGS] = 32'(entry[67:64]);
    model_value[REG_INT_STATUS] = 32'h3;
    if (entry[63:56] != 8'(STATUS_OK) || entry[67:64] == 0) begin
      fail($sformatf("job 1 should end OK with a flag set, its entry is %h", entry));
    end
    foreach (MAPPED_REGS[i]) begin
      if (reg_access(MAPPED_REGS[i]) == ACCESS_RO) begin
        model_known[MAPPED_REGS[i]] = MAPPED_REGS[i] == REG_ID || MAPPED_REGS[i] == REG_BUILD;
      end
    end
    for (int i = 0; i < BANK_REGS; i++) begin
      if (bank_reg_moves(i)) begin
        model_known[bank_reg(i)] = 1'b0;
      end
    end
    model_known[REG_RING_TAIL] = 1'b0;
    model_known[REG_CQ_HEAD] = 1'b0;
    apb.back_to_back = 1'b1;
    apb_read_all();
    foreach (clear_regs[i]) begin
      for (int strb = 0; strb < 16; strb++) begin
        if (!strb[0]) begin
          apb_check(1'b1, clear_regs[i], '1, 4'(strb), 3'($urandom()));
        end
        apb_check(1'b0, clear_regs[i], '0);
      end
      for (int strb = 1; strb < 16; strb += 2) begin
        logic [31:0] lowest;
        lowest = model_value[clear_regs[i]] & -model_value[clear_regs[i]];
        apb_check(1'b1, clear_regs[i], lowest | 32'hffff_ff00, 4'(strb), 3'($urandom()));
        apb_check(1'b0, clear_regs[i], '0);
      end
    end
    apb_read_all();
    apb.back_to_back = 1'b0;
    if (irq !== 1'b0) begin
      fail("irq high with INT_STATUS cleared");
    end

    // Partial writes to ABORT naming the running job are refused and leave it
    // running. The same write with every strobe then aborts it.
    reg_expect(REG_STATUS, 0, 32'h2, "STATUS.HALTED after ERROR.HALT was cleared");
    load_job(3);
    submit(1);
    wait_phase(PHASE_SWEEP);
    apb.back_to_back = 1'b1;
    for (int strb = 0; strb < 15; strb++) begin
      apb_check(1'b1, REG_ABORT, abort_request(3), 4'(strb), 3'($urandom()));
    end
    apb.back_to_back = 1'b0;
    reg_expect(REG_STATUS, 32'(PHASE_SWEEP) << 4, 32'hf0, "STATUS.PHASE after partial aborts");
    jobs[3].forced_status = 8'(STATUS_ABORTED);
    apb_check(1'b1, REG_ABORT, abort_request(3));
    collect(3);
    check_job_registers(3);
    apb_end(100);
  endtask

  // A transfer of each kind set up on each edge from the assertion of reset
  // to four cycles after the block leaves it, then read back at once. Setup
  // number APB_RESET_CYCLES + 2 falls in the first cycle after the block
  // leaves reset. The interface chapter gives no completion time for a
  // transfer set up in reset. We accept completion up to the second edge
  // after the block leaves reset, where the release RTL completes it.
  localparam int APB_RESET_CYCLES = 4;

  task automatic test_apb_reset_edge();
    logic [APB_ADDR_W-1:0] addr[8] = '{
      REG_STATUS, REG_BUILD, REG_RING_BASE, REG_ID, 12'h0a0, REG_INT_ENABLE, REG_ABORT,
      REG_RING_TAIL
    };
    logic write[8] = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1};
    logic [3:0] strb[8] = '{4'h0, 4'h0, 4'hf, 4'hf, 4'h0, 4'h1, 4'h7, 4'hf};
    budget = cycle + 20000;
    apb.back_to_back = 1'b1;
    for (int setup = 1; setup <= APB_RESET_CYCLES + 6; setup++) begin
      int waits_allowed;
      waits_allowed = setup < APB_RESET_CYCLES + 2 ? APB_RESET_CYCLES + 2 - setup : 0;
      foreach (addr[kind]) begin
        model_reset();
        fork
          begin
            @(negedge clk);
            rst_n = 1'b0;
            repeat (APB_RESET_CYCLES) @(negedge clk);
            rst_n = 1'b1;
            stream_after_reset();
          end
          begin
            repeat (setup) @(negedge clk);
            apb_check(write[kind], addr[kind], $urandom() | 32'h8000_0040, strb[kind],
                      3'($urandom()), 1'b1);
            if (kind == 0) begin
              $display("MEASURE apb_reset_waits setup=%0d waits=%0d", setup, apb.last_waits);
            end
            if (apb.last_waits > waits_allowed) begin
              fail($sformatf("transfer %0d set up %0d cycles after reset asserted: %0d wait states",
                             kind, setup, apb.last_waits));
            end
          end
        join
        apb_check(1'b0, addr[kind], '0);
        apb_check(1'b0, REG_STATUS, '0);
        repeat (2) @(posedge clk);
      end
    end
    $display("MEASURE apb_reset setup_in_reset=%0d setup_after_reset=%0d",
             apb_port_checker.setup_in_reset, apb_port_checker.setup_after_reset);
    if (apb_port_checker.setup_in_reset == 0 || apb_port_checker.setup_after_reset == 0) begin
      fail("no setup phase in reset or in the first cycle after it");
    end
    apb.back_to_back = 1'b0;
    apb_end(100);
  endtask

  // Address, data and strobes walking ones and zeros, so that every bit
  // changes between consecutive transfers
  task automatic test_apb_walking();
    logic [APB_ADDR_W-1:0] data_regs[6] = '{
      REG_RING_BASE, REG_CQ_BASE, REG_RING_TAIL, REG_CQ_HEAD, REG_RING_SIZE, REG_CQ_SIZE
    };
    apb_begin(20000);
    apb_check(1'b1, REG_INT_ENABLE, 32'h3);
    for (int bit_index = 0; bit_index < APB_ADDR_W; bit_index++) begin
      logic [APB_ADDR_W-1:0] ones;
      ones = 1 << bit_index;
      for (int order = 0; order < 4; order++) begin
        apb_check(order[1], ones, $urandom(), 4'hf, 3'($urandom()));
        apb_check(order[0], ~ones, $urandom(), 4'hf, 3'($urandom()));
        apb_check(1'b0, ones, '0);
        apb_check(1'b0, ~ones, '0);
      end
    end
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      logic [31:0] ones;
      ones = 1 << bit_index;
      for (int pair = 0; pair < 3; pair++) begin
        apb_check(1'b1, data_regs[2 * pair], ones);
        apb_check(1'b1, data_regs[2 * pair + 1], ~ones);
        apb_check(1'b0, data_regs[2 * pair], '0);
        apb_check(1'b0, data_regs[2 * pair + 1], '0);
        apb_check(1'b1, data_regs[2 * pair], ~ones);
        apb_check(1'b1, data_regs[2 * pair + 1], ones);
        apb_check(1'b0, data_regs[2 * pair], '0);
        apb_check(1'b0, data_regs[2 * pair + 1], '0);
      end
    end
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      logic [3:0] ones;
      ones = 1 << bit_index;
      foreach (data_regs[i]) begin
        apb_check(1'b1, data_regs[i], $urandom(), ones);
        apb_check(1'b1, data_regs[i], $urandom(), ~ones);
        apb_check(1'b0, data_regs[i], '0);
      end
    end
    apb_read_all();
    apb_end(500);
  endtask

  // Random transfers with random gaps, addresses, data, strobes and PPROT.
  // With APB_WITH_JOBS the traffic runs beside the test's jobs.
  task automatic apb_random_transfer();
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    int gap;
    if ($urandom_range(4) == 0) begin
      addr = 12'($urandom());
    end else if ($urandom_range(5) == 0) begin
      addr = bank_reg($urandom_range(BANK_REGS - 1)) | 12'($urandom_range(3));
    end else begin
      addr = MAPPED_REGS[$urandom_range(31)] | 12'($urandom_range(3));
    end
    data = $urandom_range(3) == 0 ? ~apb.pwdata : $urandom();
    strb = $urandom_range(1) == 0 ? 4'hf : 4'($urandom());
    if (model_jobs && {addr[APB_ADDR_W-1:2], 2'b00} == REG_ABORT && $urandom_range(1) == 0) begin
      data = abort_request(completed);
    end
    apb_check(1'($urandom()), addr, data, strb, 3'($urandom()));
    gap = $urandom_range(9);
    if (gap >= 5) begin
      gap = gap == 9 ? $urandom_range(30) : gap - 4;
      repeat (gap) @(posedge clk);
    end
  endtask

  task automatic test_apb_random();
    int transfers;
    transfers = arg_int("APB_TRANSFERS", 20000);
    apb_begin(40 * longint'(transfers) + 20000);
    if (arg_int("APB_WITH_JOBS", 0) == 0) begin
      repeat (transfers) begin
        apb_random_transfer();
      end
      apb_read_all();
      apb_end(transfers / 4);
      return;
    end

    // Beside the jobs, from the first submission to the last completion
    apb.back_to_back = 1'b0;
    configure_rings();
    set_budget(2);
    fork
      run_jobs(0, 1);
      begin
        wait (submitted > 0);
        model_configured();
        model_start_jobs();
        apb.back_to_back = 1'b1;
        while (completed < jobs.size()) begin
          apb_random_transfer();
        end
      end
    join
    apb_read_all();
    model_reset();
    apb_end(transfers / 10);
  endtask
