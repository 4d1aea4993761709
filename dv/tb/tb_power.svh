// Power tests of tb_top: idle windows, gate wake and close, operand isolation

`ifndef DMN_TB_NO_PROBES
  // The sample top adds the builder's gate
  localparam int NUM_GATES = SAMPLE_TOP ? 7 : 6;

  function automatic string gate_name(int gate);
    case (gate)
      0: return "ctrl";
      1: return "dma";
      2: return "sig";
      3: return "source";
      4: return "engine";
      5: return "writer";
      default: return "builder";
    endcase
  endfunction

  // Gate enables, gated clocks and the events that wake each unit
  wire [NUM_GATES-1:0] gate_enable = {
`ifdef DMN_SAMPLE_TOP
    dut.u_core.u_power.builder_enable,
`endif
    dut.u_core.u_power.writer_enable,
    dut.u_core.u_power.engine_enable,
    dut.u_core.u_power.source_enable,
    dut.u_core.u_power.sig_enable,
    dut.u_core.u_power.dma_enable,
    dut.u_core.u_power.ctrl_enable
  };
  wire [NUM_GATES-1:0] gate_clock = {
`ifdef DMN_SAMPLE_TOP
    dut.u_core.u_power.builder_clk,
`endif
    dut.u_core.u_power.writer_clk,
    dut.u_core.u_power.engine_clk,
    dut.u_core.u_power.source_clk,
    dut.u_core.u_power.sig_clk,
    dut.u_core.u_power.dma_clk,
    dut.u_core.u_power.ctrl_clk
  };
  wire [NUM_GATES-1:0] gate_event = {
`ifdef DMN_SAMPLE_TOP
    dut.u_core.ctrl_all_load_start || dut.u_core.source_write_last
        || dut.u_core.source_saturated,
`endif
    dut.u_core.ctrl_writer_results_start || dut.u_core.engine_gamma_rd_valid
        || dut.u_core.engine_gamma_wr_valid || dut.u_core.engine_writer_rec_valid,
    dut.u_core.ctrl_engine_start || dut.u_core.source_sy_wr_valid
        || dut.u_core.source_token.valid || dut.u_core.source_flags_clear,
    dut.u_core.ctrl_all_load_start || dut.u_core.source_data_valid,
    dut.u_core.ctrl_all_load_start || dut.u_core.engine_sig_rd_valid,
    (dut.u_core.rd_req_valid != '0) || (dut.u_core.wr_req_valid != '0),
    dut.u_core.u_power.host_event || dut.u_core.u_power.work_queued
  };

  bit      gate_watch = 1'b0;
  longint  gate_clock_faults = 0;
  longint  gate_wakes[NUM_GATES];
  longint  gate_event_wakes[NUM_GATES];
  bit [NUM_GATES-1:0] gate_enable_last = '1;

  // A gate enabled in a cycle clocks the edge that ends it, and only then
  always @(posedge clk) begin
    logic [NUM_GATES-1:0] enabled;
    logic [NUM_GATES-1:0] events;
    enabled = gate_enable;
    events = gate_event;
    if (rst_n && gate_watch) begin
      for (int gate = 0; gate < NUM_GATES; gate++) begin
        if (enabled[gate] && !gate_enable_last[gate]) begin
          gate_wakes[gate]++;
          if (events[gate]) begin
            gate_event_wakes[gate]++;
          end
        end
      end
      #1;
      if (gate_clock !== (enabled | {NUM_GATES{test_mode}})) begin
        if (gate_clock_faults < 10) begin
          $error("tb_top: gated clocks %b after enables %b", gate_clock, enabled);
        end
        gate_clock_faults++;
      end
    end
    gate_enable_last = enabled;
  end

  // Edges of the sample source's two gated clocks, counted from a falling
  // edge of clk while source_edge_watch is set
  bit     source_edge_watch = 1'b0;
  longint front_edges = 0;
  longint builder_edges = 0;

`ifdef DMN_SAMPLE_TOP
  always @(posedge dut.front_clk) begin
    if (source_edge_watch) begin
      front_edges++;
    end
  end

  always @(posedge dut.builder_clk) begin
    if (source_edge_watch) begin
      builder_edges++;
    end
  end
`endif

  task automatic source_edges_start();
    @(negedge clk);
    front_edges = 0;
    builder_edges = 0;
    source_edge_watch = 1'b1;
  endtask

  // Stops the count and fails unless each clock had the given number of edges
  task automatic source_edges_check(string what, longint front_expected,
                                    longint builder_expected);
    @(negedge clk);
    source_edge_watch = 1'b0;
    $display("MEASURE source_edges window=%s front=%0d builder=%0d", what, front_edges,
             builder_edges);
    if (!SAMPLE_TOP) begin
      return;
    end
    if (front_edges != front_expected || builder_edges != builder_expected) begin
      fail($sformatf("%s: %0d front-end and %0d builder clock edges, expected %0d and %0d", what,
                     front_edges, builder_edges, front_expected, builder_expected));
    end
  endtask
  // Engine clock during the fill of the sample top (+GATE_SHARE=1): cycles
  // from a job's load start to its fill done in which the engine's gate is
  // enabled, each enabled cycle clocking one edge. Also the most cycles from
  // a source token to the first cycle with the gate closed.
  bit     share_on;
  bit     share_open = 1'b0;
  longint share_cycles = 0;
  longint share_enabled = 0;
  int     share_fills = 0;
  int     share_since_token = -1;
  int     share_close_max = 0;

  initial share_on = arg_int("GATE_SHARE", 0) != 0;

  always @(posedge clk) begin
    if (rst_n && share_on) begin
      if (dut.u_core.ctrl_all_load_start) begin
        share_open = 1'b1;
        share_cycles = 0;
        share_enabled = 0;
      end
      if (share_open) begin
        share_cycles++;
        share_enabled += longint'(gate_enable[4]);
        if (dut.u_core.source_token.valid) begin
          share_since_token = 0;
        end else if (share_since_token >= 0 && !gate_enable[4]) begin
          share_close_max = share_since_token + 1 > share_close_max ? share_since_token + 1
                                                                    : share_close_max;
          share_since_token = -1;
        end else if (share_since_token >= 0) begin
          share_since_token++;
        end
      end
      if (share_open && dut.u_core.source_fill_done) begin
        share_open = 1'b0;
        $display("MEASURE engine_gate_fill fill=%0d cycles=%0d engine_enabled=%0d share=%.3f close_after_token=%0d",
                 share_fills, share_cycles, share_enabled,
                 real'(share_enabled) / real'(share_cycles), share_close_max);
        share_fills++;
      end
    end
  end

  function automatic void gate_share_finish();
    if (share_on && (!SAMPLE_TOP || share_fills == 0)) begin
      fail("+GATE_SHARE=1 measured no fill of the sample top");
    end
  endfunction

  // Idle window: the design is dumped from a falling edge for IDLE_CYCLES
  // rising edges, and the runner counts the changes in the dump
  task automatic idle_window(int cycles);
    string path;
    path = {case_dir, "/idle.vcd"};
    @(negedge clk);
    $dumpfile(path);
    $dumpvars(0, dut);
    repeat (cycles) @(negedge clk);
    $dumpoff;
    $dumpflush;
    $display("MEASURE idle_window cycles=%0d file=%s", cycles, path);
  endtask

  // Idle after reset, a completed job, a bus-error job or an aborted job,
  // then a clean job to show that the block wakes up
  task automatic test_idle();
    string after;
    int cycles;
    logic [31:0] status;
    after = arg_str("IDLE_AFTER", "job");
    cycles = arg_int("IDLE_CYCLES", 10000);
    set_budget(2);
    budget += longint'(cycles);
    gate_watch = 1'b1;
    if (after == "two_jobs") begin
      if (jobs.size() < 3) begin
        fail("the idle test after two jobs needs a third job after the window");
        return;
      end
      ctx_before_idle();
    end else if (after != "reset") begin
      if (jobs.size() < 2) begin
        fail("the idle test needs a job before and one after the window");
        return;
      end
      if (after == "bus_error") begin
        jobs[0].forced_status = 8'(STATUS_BUS_ERROR);
        mem.fail_read_burst(RD_SIG, 1, AXI_RESP_SLVERR);
      end
      load_job(0);
      submit(1);
      if (after == "abort") begin
        do begin
          reg_read(REG_STATUS, status);
        end while (status[7:4] != 4'(PHASE_SWEEP));
        repeat (arg_int("ABORT_DELAY", 300)) @(posedge clk);
        jobs[0].forced_status = 8'(STATUS_ABORTED);
        reg_write(REG_ABORT, {1'b1, 14'd0, ring_pointer(0, ring_size)});
      end else if (after != "job" && after != "bus_error") begin
        fail({"unknown IDLE_AFTER ", after});
        return;
      end
      collect(0);
      check_job_registers(0);
    end
    reg_expect(REG_STATUS, 32'h0001_0000, 32'h0001_00f3, "STATUS before the idle window");

    // A frame owed by a failed sample job is dropped as its beats arrive,
    // which is work, so the window starts once the source has sent it
    wait (src.idle());
    repeat (8) @(posedge clk);
    idle_window(cycles);
    for (int i = (after == "reset") ? 0 : (after == "two_jobs") ? 2 : 1; i < jobs.size(); i++) begin
      load_job(i);
      submit(1);
      collect(i);
      check_job_registers(i);
    end
    check_gate_watch(0);
  endtask

  function automatic void check_gate_watch(bit need_event_wakes);
    if (gate_clock_faults != 0) begin
      fail($sformatf("%0d cycles with a gated clock that does not follow its enable",
                     gate_clock_faults));
    end
    for (int gate = 0; gate < NUM_GATES; gate++) begin
      $display("MEASURE gate_wakes gate=%s wakes=%0d with_event=%0d", gate_name(gate),
               gate_wakes[gate], gate_event_wakes[gate]);
      if (need_event_wakes && gate_event_wakes[gate] == 0) begin
        fail($sformatf("the %s gate never opened in the cycle of an event", gate_name(gate)));
      end
    end
  endfunction

  // Every unit takes its first event in the cycle its gate opens: jobs from
  // idle, with the gated clocks checked against their enables
  task automatic test_gate_wake();
    set_budget(1);
    gate_watch = 1'b1;
    for (int i = 0; i < jobs.size(); i++) begin
      load_job(i);
      repeat (200) @(posedge clk);
      submit(1);
      collect(i);
      check_job_registers(i);
    end
    check_gate_watch(1);
  endtask

  // A register write presented in the cycle the job controller's gate closes
  // after a job. The closing cycle is measured once from the completion's
  // address handshake, then RING_TAIL, CQ_HEAD and ABORT writes are placed
  // from two cycles before to two cycles after it.
  longint cpl_aw_cycle = -1;
  longint ctrl_close_cycle = -1;
  bit     close_armed = 1'b0;

  always @(posedge clk) begin
    if (rst_n && close_armed) begin
      if (cpl_aw_cycle < 0 && axi_awvalid && axi_awready && axi_awid == 2'(WR_COMPLETION)) begin
        cpl_aw_cycle <= cycle;
      end
      if (cpl_aw_cycle >= 0 && ctrl_close_cycle < 0 && !dut.u_core.u_power.ctrl_enable) begin
        ctrl_close_cycle <= cycle;
      end
    end
  end

  task automatic close_run_start();
    apply_reset();
    configure_rings();
    mem.clear_counters();
    completed = 0;
    submitted = 0;
    visible_at_clear = 0;
    cpl_aw_cycle = -1;
    ctrl_close_cycle = -1;
    close_armed = 1'b1;
    load_job(0);
    load_job(1);
    submit(1);
  endtask

  // Waits for job 0's entry without freeing its slot
  task automatic close_wait_entry();
    logic [31:0] tail;
    do begin
      repeat (8) @(posedge clk);
      reg_read(REG_CQ_TAIL, tail);
    end while (tail == 0);
    check_completion(0, 0);
    completed = 1;
    cq_head = completed % (2 * cq_size);
    reg_write(REG_INT_STATUS, 32'h1);
  endtask

  task automatic test_gate_close();
    longint offset;
    logic [31:0] value;
    string kinds[3] = '{"ring_tail", "cq_head", "abort"};
    if (jobs.size() != 2 || cq_size != 1) begin
      fail("the gate-close test needs two jobs and a completion queue of one entry");
      return;
    end
    mem.set_stalls(0, 0, 0, 0, 0);
    mem.set_latency(4, 4, 4, 4);
    mem.reorder = 0;
    mem.interleave = 0;
    set_budget(2 * 16);
    gate_watch = 1'b1;

    // Calibration: cycles from the completion's AW handshake to the first
    // cycle with the job controller's gate closed
    close_run_start();
    wait (ctrl_close_cycle >= 0);
    offset = ctrl_close_cycle - cpl_aw_cycle;
    close_armed = 1'b0;
    $display("MEASURE gate_close_calibration close_after_aw=%0d", offset);
    if (offset < 6) begin
      fail($sformatf("the gate closes %0d cycles after the completion's AW, too soon to aim at",
                     offset));
      return;
    end
    close_wait_entry();
    reg_write(REG_CQ_HEAD, 32'(ring_pointer(cq_head, cq_size)));
    submit(1);
    collect(1);

    foreach (kinds[kind]) begin
      for (int shift = -2; shift <= 2; shift++) begin
        longint target;
        bit held_by_event;
        // Two cycles before the close the entry is not written yet, so a
        // host may not free it
        if (kinds[kind] == "cq_head" && shift < -1) begin
          continue;
        end
        close_run_start();
        wait (cpl_aw_cycle >= 0);
        target = cpl_aw_cycle + offset + shift;

        // From a falling edge in cycle n, the write is presented in cycle n + 3
        while (cycle < target - 3) begin
          @(negedge clk);
        end
        case (kinds[kind])
          "ring_tail": begin
            ring_tail += 1;
            submitted += 1;
            reg_write(REG_RING_TAIL, 32'(ring_pointer(ring_tail % (2 * ring_size), ring_size)));
          end
          "cq_head": reg_write(REG_CQ_HEAD, 32'(ring_pointer(1, cq_size)));
          default: reg_write(REG_ABORT, {1'b1, 14'd0, ring_pointer(0, ring_size)});
        endcase
        held_by_event = dut.u_core.u_power.host_event && !dut.u_core.ctrl_regs_status.busy;
        $display("MEASURE gate_close kind=%s shift=%0d presented=%0d target=%0d held_by_write=%0d",
                 kinds[kind], shift, cycle, target, held_by_event);
        if (cycle != target) begin
          fail($sformatf("%s write presented in cycle %0d, aimed at %0d", kinds[kind], cycle,
                         target));
        end
        close_armed = 1'b0;

        // Job 0 completed with its own status, and job 1 runs cleanly after
        close_wait_entry();
        if (kinds[kind] == "cq_head") begin
          reg_expect(REG_STATUS, 0, 32'h0002_0000, "STATUS.CQ_FULL after the CQ_HEAD write");
        end else begin
          reg_write(REG_CQ_HEAD, 32'(ring_pointer(cq_head, cq_size)));
        end
        reg_read(REG_ERROR, value);
        if (value[3]) begin
          fail("ERROR.ABORT set by an abort of a completed job");
        end
        if (kinds[kind] != "ring_tail") begin
          submit(1);
        end
        collect(1);
      end
    end
    check_gate_watch(0);
  endtask

  // Lanes whose rows and columns are all absent (lanes L and up) keep their
  // operand registers through a whole job; present lanes must load theirs
  localparam int OPERAND_W = 512;

  logic [LANES-1:0][OPERAND_W-1:0] lane_op_x;
  logic [LANES-1:0][OPERAND_W-1:0] lane_op_y;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_iso
    assign lane_op_x[lane] = OPERAND_W'(dut.u_core.u_engine.u_array.g_lane[lane].u_lane.op_x_q);
    assign lane_op_y[lane] = OPERAND_W'(dut.u_core.u_engine.u_array.g_lane[lane].u_lane.op_y_q);
  end

  bit          iso_watch = 1'b0;
  int          iso_rows = LANES;
  longint      iso_absent_changes = 0;
  longint      iso_present_changes = 0;
  logic [LANES-1:0][OPERAND_W-1:0] lane_op_x_last;
  logic [LANES-1:0][OPERAND_W-1:0] lane_op_y_last;

  always @(posedge clk) begin
    if (rst_n && iso_watch) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_op_x[lane] !== lane_op_x_last[lane] || lane_op_y[lane] !== lane_op_y_last[lane])
        begin
          if (lane >= iso_rows) begin
            if (iso_absent_changes < 10) begin
              $error("tb_top: operands of absent lane %0d changed", lane);
            end
            iso_absent_changes++;
          end else begin
            iso_present_changes++;
          end
        end
      end
    end
    lane_op_x_last <= lane_op_x;
    lane_op_y_last <= lane_op_y;
  end

  task automatic test_isolation();
    set_budget(1);
    load_job(0);
    iso_rows = jobs[0].sig_len;
    @(posedge clk);
    iso_watch = 1'b1;
    submit(1);
    collect(0);
    iso_watch = 1'b0;
    $display("MEASURE operand_isolation L=%0d absent_lanes=%0d absent_changes=%0d present_changes=%0d",
             iso_rows, LANES - iso_rows, iso_absent_changes, iso_present_changes);
    if (iso_absent_changes != 0) begin
      fail($sformatf("%0d operand changes in absent lanes", iso_absent_changes));
    end
    if (iso_present_changes == 0) begin
      fail("no operand change in any present lane; the probes see nothing");
    end
  endtask
`else
  task automatic source_edges_start();
  endtask

  task automatic source_edges_check(string what, longint front_expected,
                                    longint builder_expected);
    fail("the source's clock edges need the power probes");
  endtask
  function automatic void gate_share_finish();
    if (arg_int("GATE_SHARE", 0) != 0) begin
      fail("the fill measurement needs the power probes");
    end
  endfunction

  task automatic test_idle();
    fail("the idle test needs the power probes");
  endtask

  task automatic test_gate_wake();
    fail("the gate-wake test needs the power probes");
  endtask

  task automatic test_gate_close();
    fail("the gate-close test needs the power probes");
  endtask

  task automatic test_isolation();
    fail("the isolation test needs the lane probes");
  endtask
`endif
