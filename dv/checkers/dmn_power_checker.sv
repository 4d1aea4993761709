// Clock gates and RAM quiet mode, checked on the free clock of the core
module dmn_power_checker
  import dmn_pkg::*;
#(
  parameter  int unsigned IDLE_SETTLE  = 64,
  parameter  bit          BUILDER_GATE = 1'b0,
  parameter  int unsigned CONTEXTS     = dmn_pkg::CONTEXTS,
  localparam int unsigned SIG_PINS_W   = USER_W + 2 * LANES + 1,
  localparam int unsigned GAMMA_PINS_W = USER_W + GAMMA_W + 1,
  localparam int unsigned SI_ADDR_W    = $clog2(HALF * CONTEXTS),
  localparam int unsigned SI_PINS_W    = 2 * SI_ADDR_W + 2 * LANES * SI_W,
  localparam int unsigned SY_PINS_W    = WL_W + 1 + 2 * LANES * SY_W
) (
  input logic         clk,
  input logic         rst_n,
  input logic         test_mode,

  // Gate enables and the latched enables of the gates
  input logic         ctrl_enable,
  input logic         dma_enable,
  input logic         sig_enable,
  input logic         source_enable,
  input logic         builder_enable,
  input logic         engine_enable,
  input logic         writer_enable,
  input logic [5:0]   gate_open,
  input logic         builder_gate_open,

  // Register file to job controller
  input logic         apb_write,
  input host_cfg_t    host_cfg,
  input logic         ring_reset,
  input logic         cq_reset,
  input logic         abort_valid,
  input logic         halt_clear,
  input host_status_t host_status,
  input host_events_t host_events,
  input logic         enable_clear,

  // Job controller to the units
  input logic                sig_load_start,
  input logic [CONTEXTS-1:0] fill_start,
  input logic [CONTEXTS-1:0] engine_start,
  input logic [CONTEXTS-1:0] results_start,
  input logic [CONTEXTS-1:0] job_flush,
  input logic [CONTEXTS-1:0] dma_error_clear,
  input logic         source_job_end,

  // Unit events and busy flags
  input logic         sig_load_done,
  input logic [CONTEXTS-1:0] fill_done,
  input logic [CONTEXTS-1:0] engine_done,
  input logic [CONTEXTS-1:0] results_done,
  input logic [CONTEXTS-1:0] dma_idle,
  input logic         dma_request,
  input logic         dma_read_pending,
  input logic         axi_response,
  input logic         sig_busy,
  input logic         sig_engine_read,
  input logic         source_busy,
  input logic         source_data_valid,
  input logic         builder_busy,
  input logic         builder_event,
  input logic         engine_busy,
  input logic         engine_sy_write,
  input logic         writer_busy,
  input logic [CONTEXTS-1:0] writer_engine_access,

  // RAMs: quiet, request and pins
  input logic                   sig_quiet,
  input logic                   sig_request,
  input logic [SIG_PINS_W-1:0]  sig_pins,
  input logic [CONTEXTS-1:0]    writer_quiet,
  input logic [CONTEXTS-1:0]    writer_request,
  input logic [CONTEXTS-1:0][GAMMA_PINS_W-1:0] writer_pins,
  input logic                   si_quiet,
  input logic                   si_request,
  input logic [SI_PINS_W-1:0]   si_pins,
  input logic [CONTEXTS-1:0]    sy_quiet,
  input logic [CONTEXTS-1:0]    sy_request,
  input logic [CONTEXTS-1:0][SY_PINS_W-1:0] sy_pins,
  // Σ_y RAM quiet pin and held state of every bank
  input logic [dmn_pkg::NBANKS-1:0] sy_bank_quiet,
  input logic [dmn_pkg::NBANKS-1:0] sy_bank_held
);

  // Events reach their units in the cycle they are presented. A register
  // write is presented in the cycle after its APB access phase.
  logic apb_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_write_q <= 1'b0;
    end else begin
      apb_write_q <= apb_write;
    end
  end

  host_events_reach_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n)
    (apb_write_q || ring_reset || cq_reset || abort_valid || halt_clear) |-> ctrl_enable)
  else $error("dmn_power_checker: register event presented with the job controller gated");

  logic work_queued;

  assign work_queued = host_cfg.enable && !host_status.halted && (host_cfg.ring_size != '0)
                    && (host_status.ring_head != host_cfg.ring_tail);

  queued_work_wakes_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n)
    (work_queued || host_status.busy) |-> ctrl_enable)
  else $error("dmn_power_checker: job controller gated with a descriptor queued or a job running");

  // The builder's gate exists in the sample top only
  logic builder_open;

  assign builder_open = builder_enable || !BUILDER_GATE;

  logic load_start;

  assign load_start = sig_load_start || (fill_start != '0);

  start_reaches_units :
  assert property (@(posedge clk) disable iff (!rst_n)
    (load_start |-> sig_enable && source_enable && builder_open)
    and ((engine_start != '0) |-> engine_enable) and ((results_start != '0) |-> writer_enable))
  else $error("dmn_power_checker: start pulse presented to a gated unit");

  flush_reaches_units :
  assert property (@(posedge clk) disable iff (!rst_n)
    (job_flush != '0) |-> dma_enable && sig_enable && source_enable && builder_open
                          && engine_enable && writer_enable)
  else $error("dmn_power_checker: flush presented to a gated unit");

  dma_events_open_dma :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((dma_idle != '1) || dma_request || dma_read_pending || axi_response
     || (dma_error_clear != '0))
    |-> dma_enable)
  else $error("dmn_power_checker: DMA gated with a request, a transfer or read data pending");

  unit_work_opens_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((sig_busy || sig_engine_read) |-> sig_enable)
    and ((source_busy || source_data_valid || source_job_end) |-> source_enable)
    and ((builder_busy || builder_event) && BUILDER_GATE |-> builder_enable)
    and ((engine_busy || engine_sy_write) |-> engine_enable)
    and ((writer_busy || (writer_engine_access != '0)) |-> writer_enable))
  else $error("dmn_power_checker: unit gated while busy or while an access is presented");

  // A pulse that outlives its cycle was frozen by a gate that closed early
  logic [8*CONTEXTS+5:0] pulses;

  assign pulses = {sig_load_start, fill_start, engine_start, results_start, job_flush,
                   dma_error_clear, enable_clear, host_events.completion, host_events.halt,
                   sig_load_done, fill_done, engine_done, results_done, source_job_end};

  one_cycle_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) (pulses & $past(pulses)) == '0)
  else $error("dmn_power_checker: one-cycle pulses %b held for two cycles", pulses);

  // Every gate closes once the block has been idle for IDLE_SETTLE cycles
  logic                             block_idle;
  logic [$clog2(IDLE_SETTLE+1)-1:0] idle_run_q;

  assign block_idle = !apb_write_q && !host_status.busy && !work_queued && (dma_idle == '1)
                   && !sig_busy && !source_busy && !builder_busy && !builder_event
                   && !engine_busy && !writer_busy && !ring_reset && !cq_reset && !abort_valid
                   && !halt_clear && !load_start && (engine_start == '0)
                   && (results_start == '0) && (job_flush == '0) && (dma_error_clear == '0)
                   && !dma_request && !dma_read_pending && !axi_response
                   && !sig_engine_read && !engine_sy_write && (writer_engine_access == '0)
                   && (host_events == '0) && !enable_clear && !source_job_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run_q <= '0;
    end else if (!block_idle) begin
      idle_run_q <= '0;
    end else if (idle_run_q != '1) begin
      idle_run_q <= idle_run_q + 1'b1;
    end
  end

  gates_close_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_idle && (idle_run_q == '1) && !test_mode
    |-> !ctrl_enable && !dma_enable && !sig_enable && !source_enable && !builder_enable
        && !engine_enable && !writer_enable && (gate_open == '0))
  else
    $error(
        "dmn_power_checker: clock gates open in an idle block (enables %b, latched %b)",
        {builder_enable, writer_enable, engine_enable, source_enable, sig_enable, dma_enable,
         ctrl_enable},
        gate_open
    );

  test_mode_opens_gates :
  assert property (@(posedge clk) disable iff (!rst_n) test_mode |-> (gate_open == '1))
  else $error("dmn_power_checker: test_mode high with a clock gate closed");

  // RAM quiet mode: no access is requested and no pin moves
  quiet_rams_not_accessed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(sig_quiet && sig_request) && ((writer_quiet & writer_request) == '0)
    && !(si_quiet && si_request) && ((sy_quiet & sy_request) == '0))
  else $error("dmn_power_checker: RAM access requested while quiet");

  sig_pins_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sig_quiet && $past(sig_quiet) |-> $stable(sig_pins))
  else $error("dmn_power_checker: signature RAM pins move while quiet");

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_gamma
    writer_pins_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      writer_quiet[ctx] && $past(writer_quiet[ctx]) |-> $stable(writer_pins[ctx]))
    else $error("dmn_power_checker: γ̂ RAM pins of context %0d move while quiet", ctx);
  end : g_gamma

  si_pins_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    si_quiet && $past(si_quiet) |-> $stable(si_pins))
  else $error("dmn_power_checker: Σ⁻¹ RAM pins move while quiet");

  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_sy
    sy_pins_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      sy_quiet[ctx] && $past(sy_quiet[ctx]) |-> $stable(sy_pins[ctx]))
    else $error("dmn_power_checker: Σ_y RAM pins of context %0d move while quiet", ctx);
  end : g_sy

  // A bank that no job holds keeps its Σ_y RAM quiet, whatever its
  // context's state
  sy_unheld_bank_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    (~sy_bank_held & ~sy_bank_quiet) == '0)
  else $error("dmn_power_checker: Σ_y RAM of a bank no job holds is out of quiet mode (%b)",
              ~sy_bank_held & ~sy_bank_quiet);

  // Cover points, a pair for each gate. The simulator merges the points of a
  // generate loop into one, so every gate has its own labels.
  logic [6:0] gate_all_open;

  assign gate_all_open = {builder_gate_open, gate_open};

`define DMN_GATE_COVERS(gate, index) \
  cover_gate_``gate``_open : cover property (@(posedge clk) disable iff (!rst_n) \
    gate_all_open[index] && !$past(gate_all_open[index])); \
  cover_gate_``gate``_close : cover property (@(posedge clk) disable iff (!rst_n) \
    !gate_all_open[index] && $past(gate_all_open[index]));

  `DMN_GATE_COVERS(ctrl, 5)
  `DMN_GATE_COVERS(dma, 4)
  `DMN_GATE_COVERS(sig, 3)
  `DMN_GATE_COVERS(source, 2)
  `DMN_GATE_COVERS(engine, 1)
  `DMN_GATE_COVERS(writer, 0)
`ifdef DMN_SAMPLE_TOP
  `DMN_GATE_COVERS(builder, 6)
`endif

`undef DMN_GATE_COVERS

endmodule

bind dmn_core dmn_power_checker #(
  .BUILDER_GATE (SAMPLE_VARIANT),
  .CONTEXTS     (CONTEXTS)
) u_power_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .test_mode           (test_mode),
  .ctrl_enable         (u_power.ctrl_enable),
  .dma_enable          (u_power.dma_enable),
  .sig_enable          (u_power.sig_enable),
  .source_enable       (u_power.source_enable),
  .builder_enable      (u_power.builder_enable),
  .engine_enable       (u_power.engine_enable),
  .writer_enable       (u_power.writer_enable),
  .gate_open           ({u_power.u_ctrl_gate.enable_latched, u_power.u_dma_gate.enable_latched,
                         u_power.u_sig_gate.enable_latched, u_power.u_source_gate.enable_latched,
                         u_power.u_engine_gate.enable_latched,
                         u_power.u_writer_gate.enable_latched}),
`ifdef DMN_SAMPLE_TOP
  .builder_gate_open   (u_power.g_builder.u_builder_gate.enable_latched),
`else
  .builder_gate_open   (1'b0),
`endif
  .apb_write           (apb_psel && apb_penable && apb_pwrite && apb_pready),
  .host_cfg            (regs_ctrl_cfg),
  .ring_reset          (regs_ctrl_ring_reset),
  .cq_reset            (regs_ctrl_cq_reset),
  .abort_valid         (regs_ctrl_abort_valid),
  .halt_clear          (regs_ctrl_halt_clear),
  .host_status         (ctrl_regs_status),
  .host_events         (ctrl_regs_events),
  .enable_clear        (ctrl_regs_enable_clear),
  .sig_load_start      (sig_load_start),
  .fill_start          (source_fill_start),
  .engine_start        (engine_start),
  .results_start       (results_start),
  .job_flush           (ctx_flush),
  .dma_error_clear     (dma_error_clear),
  .source_job_end      (source_job_end != '0),
  .sig_load_done       (sig_load_done != '0),
  .fill_done           (source_fill_done),
  .engine_done         (engine_done),
  .results_done        (results_done),
  .dma_idle            (dma_idle),
  .dma_request         ((rd_req_valid != '0) || (wr_req_valid != '0)),
  .dma_read_pending    (rd_data_valid != '0),
  .axi_response        (axi_rvalid || axi_bvalid),
  .sig_busy            (sig_busy),
  .sig_engine_read     (engine_sig_rd_valid),
  .source_busy         (source_busy[0]),
  .source_data_valid   (source_data_valid),
  .builder_busy        (builder_busy),
  .builder_event       (builder_event),
  .engine_busy         (engine_busy != '0),
  .engine_sy_write     (source_sy_wr_valid),
  .writer_busy         (writer_busy),
  .writer_engine_access(writer_engine_access),
  .sig_quiet           (u_power.sig_ram_quiet),
  .sig_request         (u_sig_store.ram_en),
  .sig_pins            ({u_sig_store.ram_addr, u_sig_store.store_word_q, u_sig_store.ram_we}),
  .writer_quiet        (u_power.gamma_ram_quiet),
`ifdef DMN_ONE_CONTEXT
  .writer_request      (u_result_writer.g_store[0].ram_en),
  .writer_pins         ({u_result_writer.g_store[0].ram_addr, u_result_writer.g_store[0].ram_wdata,
                         u_result_writer.g_store[0].ram_we}),
`else
  .writer_request      ({u_result_writer.g_store[1].ram_en, u_result_writer.g_store[0].ram_en}),
  .writer_pins         ({u_result_writer.g_store[1].ram_addr, u_result_writer.g_store[1].ram_wdata,
                         u_result_writer.g_store[1].ram_we,
                         u_result_writer.g_store[0].ram_addr, u_result_writer.g_store[0].ram_wdata,
                         u_result_writer.g_store[0].ram_we}),
`endif
  .si_quiet            (u_power.si_ram_quiet),
  .si_request          (u_engine.u_si_mem.g_ram_1r1w.u_ram.rd_en
                        || u_engine.u_si_mem.g_ram_1r1w.u_ram.wr_en),
  .si_pins             ({u_engine.u_si_mem.g_ram_1r1w.u_ram.rd_addr,
                         u_engine.u_si_mem.g_ram_1r1w.u_ram.wr_addr,
                         u_engine.u_si_mem.g_ram_1r1w.u_ram.wr_data}),
  .sy_bank_quiet       (u_engine.sy_mem_quiet),
  .sy_bank_held        (u_engine.bank_held),
`ifdef DMN_ONE_CONTEXT
  .sy_quiet            (u_power.sy_ram_quiet[0]),
  .sy_request          (u_engine.g_sy_mem[0].u_sy_mem.g_ram_1rw.u_ram.ram_en),
  .sy_pins             ({u_engine.g_sy_mem[0].u_sy_mem.g_ram_1rw.u_ram.ram_addr,
                         u_engine.g_sy_mem[0].u_sy_mem.g_ram_1rw.u_ram.ram_we,
                         u_engine.g_sy_mem[0].u_sy_mem.g_ram_1rw.u_ram.ram_wdata})
`else
  .sy_quiet            ({u_power.sy_ram_quiet[NBANKS-1], u_power.sy_ram_quiet[0]}),
  .sy_request          ({u_engine.g_sy_mem[NBANKS-1].u_sy_mem.g_ram_1rw.u_ram.ram_en,
                         u_engine.g_sy_mem[0].u_sy_mem.g_ram_1rw.u_ram.ram_en}),
  .sy_pins             ({u_engine.g_sy_mem[NBANKS-1].u_sy_mem.g_ram_1rw.u_ram.ram_addr,
                         u_engine.g_sy_mem[NBANKS-1].u_sy_mem.g_ram_1rw.u_ram.ram_we,
                         u_engine.g_sy_mem[NBANKS-1].u_sy_mem.g_ram_1rw.u_ram.ram_wdata,
                         u_engine.g_sy_mem[0].u_sy_mem.g_ram_1rw.u_ram.ram_addr,
                         u_engine.g_sy_mem[0].u_sy_mem.g_ram_1rw.u_ram.ram_we,
                         u_engine.g_sy_mem[0].u_sy_mem.g_ram_1rw.u_ram.ram_wdata})
`endif
);
