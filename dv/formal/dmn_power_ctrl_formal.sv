// Power controller proof harness: events open their gates, an idle block closes them, quiet RAMs
module dmn_power_ctrl_formal
  import dmn_pkg::*;
#(
  parameter int unsigned ENGINE_DRAIN = 32
) (
  input logic         clk,
  input logic         test_mode,
  input logic         host_write,
  input logic         ring_reset,
  input logic         cq_reset,
  input logic         abort_valid,
  input logic         halt_clear,
  input host_cfg_t    host_cfg,
  input host_status_t host_status,
  input logic         ctrl_pulse,
  input logic         load_start,
  input logic         engine_start,
  input logic         results_start,
  input logic         job_flush,
  input logic         dma_error_clear,
  input logic         dma_idle,
  input logic         dma_request,
  input logic         dma_read_pending,
  input logic         axi_response,
  input logic         sig_busy,
  input logic         sig_engine_read,
  input logic         source_busy,
  input logic         source_event,
  input logic         engine_busy,
  input logic         engine_done,
  input logic         engine_event,
  input logic         writer_busy,
  input logic         writer_engine_access
);

  // Last activity to the engine's gate closed, and to every other gate
  localparam int unsigned ENGINE_CLOSE = ENGINE_DRAIN + 1;
  localparam int unsigned CLOSE_W = $clog2(ENGINE_CLOSE + 1);

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // With the proof's clock gate, each gated clock is its unit's enable
  logic ctrl_enable;
  logic dma_enable;
  logic sig_enable;
  logic source_enable;
  logic engine_enable;
  logic writer_enable;
  logic sig_ram_quiet;
  logic writer_ram_quiet;
  logic si_ram_quiet;
  logic sy_ram_quiet;

  dmn_power_ctrl #(
    .ENGINE_DRAIN(ENGINE_DRAIN)
  ) u_power_ctrl (
    .clk                 (clk),
    .rst_n               (rst_n),
    .test_mode           (test_mode),
    .host_write          (host_write),
    .ring_reset          (ring_reset),
    .cq_reset            (cq_reset),
    .abort_valid         (abort_valid),
    .halt_clear          (halt_clear),
    .host_cfg            (host_cfg),
    .host_status         (host_status),
    .ctrl_pulse          (ctrl_pulse),
    .load_start          (load_start),
    .engine_start        (engine_start),
    .results_start       (results_start),
    .job_flush           (job_flush),
    .dma_error_clear     (dma_error_clear),
    .dma_idle            (dma_idle),
    .dma_request         (dma_request),
    .dma_read_pending    (dma_read_pending),
    .axi_response        (axi_response),
    .sig_busy            (sig_busy),
    .sig_engine_read     (sig_engine_read),
    .source_busy         (source_busy),
    .source_event        (source_event),
    .engine_busy         (engine_busy),
    .engine_done         (engine_done),
    .engine_event        (engine_event),
    .writer_busy         (writer_busy),
    .writer_engine_access(writer_engine_access),
    .ctrl_clk            (ctrl_enable),
    .dma_clk             (dma_enable),
    .sig_clk             (sig_enable),
    .source_clk          (source_enable),
    .engine_clk          (engine_enable),
    .writer_clk          (writer_enable),
    .sig_ram_quiet       (sig_ram_quiet),
    .writer_ram_quiet    (writer_ram_quiet),
    .si_ram_quiet        (si_ram_quiet),
    .sy_ram_quiet        (sy_ram_quiet)
  );

  // Events and activity of each unit. A register write is presented to the
  // job controller in the cycle after its access phase.
  logic host_write_q;

  always_ff @(posedge clk) begin
    host_write_q <= rst_n && host_write;
  end

  logic work_queued;
  logic ctrl_event;
  logic dma_event;
  logic sig_event;
  logic source_unit_event;
  logic engine_unit_event;
  logic writer_event;
  logic ctrl_active;
  logic dma_active;
  logic sig_active;
  logic source_active;
  logic engine_active;
  logic writer_active;

  assign work_queued = host_cfg.enable && !host_status.halted && (host_cfg.ring_size != '0)
                    && (host_status.ring_head != host_cfg.ring_tail);

  assign ctrl_event = host_write_q || ring_reset || cq_reset || abort_valid || halt_clear
                   || ctrl_pulse;
  assign dma_event = dma_request || axi_response || job_flush || dma_error_clear;
  assign sig_event = load_start || job_flush || sig_engine_read;
  assign source_unit_event = load_start || job_flush || source_event;
  assign engine_unit_event = engine_start || job_flush || engine_event || engine_done;
  assign writer_event = results_start || job_flush || writer_engine_access;

  assign ctrl_active = ctrl_event || host_status.busy || work_queued;
  assign dma_active = dma_event || !dma_idle || dma_read_pending;
  assign sig_active = sig_event || sig_busy;
  assign source_active = source_unit_event || source_busy;
  assign engine_active = engine_unit_event || engine_busy;
  assign writer_active = writer_event || writer_busy;

  // Cycles since the last activity of any unit
  logic               block_idle;
  logic [CLOSE_W-1:0] idle_cycles_q;
  logic [CLOSE_W-1:0] idle_cycles;

  assign block_idle = !(ctrl_active || dma_active || sig_active || source_active || engine_active
                     || writer_active || test_mode);
  assign idle_cycles = !block_idle ? '0 :
                       (idle_cycles_q == CLOSE_W'(ENGINE_CLOSE)) ? idle_cycles_q :
                       idle_cycles_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_cycles_q <= '0;
    end else begin
      idle_cycles_q <= idle_cycles;
    end
  end

  always_comb begin
    if (rst_n) begin
      // An event or a busy unit has its enable high in the same cycle
      if (ctrl_active) begin
        assert (ctrl_enable);
      end
      if (dma_active) begin
        assert (dma_enable);
      end
      if (sig_active) begin
        assert (sig_enable);
      end
      if (source_active) begin
        assert (source_enable);
      end
      if (engine_active) begin
        assert (engine_enable);
      end
      if (writer_active) begin
        assert (writer_enable);
      end

      // An idle block closes every gate but the engine's at once, and the
      // engine's after its drain
      if (block_idle && idle_cycles_q != '0) begin
        assert (!ctrl_enable && !dma_enable && !sig_enable && !source_enable && !writer_enable);
      end
      if (idle_cycles == CLOSE_W'(ENGINE_CLOSE)) begin
        assert (!engine_enable);
      end

      // A RAM is quiet only while every unit driving its pins is stopped
      if (sig_ram_quiet) begin
        assert (!sig_enable && !sig_engine_read);
      end
      if (writer_ram_quiet) begin
        assert (!writer_enable && !writer_engine_access);
      end
      if (si_ram_quiet) begin
        assert (!engine_enable);
      end
      if (sy_ram_quiet) begin
        assert (!engine_enable && !source_enable);
      end
      if (test_mode) begin
        assert (!sig_ram_quiet && !writer_ram_quiet && !si_ram_quiet && !sy_ram_quiet);
      end
    end
  end

endmodule
