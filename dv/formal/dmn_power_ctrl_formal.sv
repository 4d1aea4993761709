// Power controller proof harness: events open their gates, an idle block closes them, quiet RAMs
module dmn_power_ctrl_formal
  import dmn_pkg::*;
#(
  parameter bit          BUILDER_GATE = 1'b0,
  parameter int unsigned CONTEXTS     = 2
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
  input logic [CONTEXTS-1:0] ctx_busy,
  input logic         ctrl_pulse,
  input logic         sig_load_start,
  input logic [CONTEXTS-1:0] fill_start,
  input logic [CONTEXTS-1:0] engine_start,
  input logic [CONTEXTS-1:0] results_start,
  input logic [CONTEXTS-1:0] job_flush,
  input logic [CONTEXTS-1:0] dma_error_clear,
  input logic [CONTEXTS-1:0] dma_idle,
  input logic         dma_request,
  input logic         dma_read_pending,
  input logic         axi_response,
  input logic         sig_busy,
  input logic         sig_engine_read,
  input logic         source_busy,
  input logic         source_event,
  input logic         builder_busy,
  input logic         builder_event,
  input logic [CONTEXTS-1:0] engine_busy,
  input logic [CONTEXTS-1:0] engine_done,
  input logic         engine_event,
  input logic         engine_inflight,
  input logic         writer_busy,
  input logic [CONTEXTS-1:0] writer_engine_access,
  input bank_mask_t [CONTEXTS-1:0] banks_held,
  input logic [CONTEXTS-1:0] ctx_cell_free,
  input logic         beta_busy,
  input logic         beta_event
);

  // Reset in the first cycle only
  logic rst_n = 1'b0;
  logic started_q = 1'b0;
  logic first_cycle;

  always_ff @(posedge clk) begin
    rst_n     <= 1'b1;
    started_q <= rst_n;
  end

  assign first_cycle = rst_n && !started_q;

  // With the proof's clock gate, each gated clock is its unit's enable
  logic ctrl_enable;
  logic dma_enable;
  logic sig_enable;
  logic beta_enable;
  logic source_enable;
  logic builder_enable;
  logic engine_enable;
  logic writer_enable;
  logic sig_ram_quiet;
  logic [CONTEXTS-1:0] gamma_ram_quiet;
  logic si_ram_quiet;
  logic [NBANKS-1:0] sy_ram_quiet;
  logic [NBANKS-1:0] beta_ram_quiet;

  dmn_power_ctrl #(
    .BUILDER_GATE(BUILDER_GATE),
    .CONTEXTS    (CONTEXTS)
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
    .ctx_busy            (ctx_busy),
    .ctrl_pulse          (ctrl_pulse),
    .sig_load_start      (sig_load_start),
    .fill_start          (fill_start),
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
    .banks_held          (banks_held),
    .ctx_cell_free       (ctx_cell_free),
    .beta_busy           (beta_busy),
    .beta_event          (beta_event),
    .source_busy         (source_busy),
    .source_event        (source_event),
    .builder_busy        (builder_busy),
    .builder_event       (builder_event),
    .engine_busy         (engine_busy),
    .engine_done         (engine_done),
    .engine_event        (engine_event),
    .engine_inflight     (engine_inflight),
    .writer_busy         (writer_busy),
    .writer_engine_access(writer_engine_access),
    .ctrl_clk            (ctrl_enable),
    .dma_clk             (dma_enable),
    .sig_clk             (sig_enable),
    .beta_clk            (beta_enable),
    .source_clk          (source_enable),
    .builder_clk         (builder_enable),
    .engine_clk          (engine_enable),
    .writer_clk          (writer_enable),
    .sig_ram_quiet       (sig_ram_quiet),
    .gamma_ram_quiet     (gamma_ram_quiet),
    .si_ram_quiet        (si_ram_quiet),
    .sy_ram_quiet        (sy_ram_quiet),
    .beta_ram_quiet      (beta_ram_quiet)
  );

  // Events and work of each unit. A register write is presented to the job
  // controller in the cycle after its access phase. The engine's in-flight
  // flag counts as work, and the first cycle after reset as work for every
  // unit, because every gate must be open then.
  logic host_write_q;

  always_ff @(posedge clk) begin
    host_write_q <= rst_n && host_write;
  end

  logic work_queued;
  logic load_start;
  logic flush_any;
  logic ctrl_active;
  logic dma_active;
  logic sig_active;
  logic beta_active;
  logic source_active;
  logic builder_active;
  logic engine_active;
  logic writer_active;

  assign work_queued = host_cfg.enable && !host_status.halted && (host_cfg.ring_size != '0)
                    && (host_status.ring_head != host_cfg.ring_tail);

  assign load_start = sig_load_start || (fill_start != '0);
  assign flush_any  = (job_flush != '0);

  assign ctrl_active = first_cycle || host_write_q || ring_reset || cq_reset || abort_valid
                    || halt_clear || ctrl_pulse || host_status.busy || work_queued;
  assign dma_active = first_cycle || dma_request || axi_response || flush_any
                   || (dma_error_clear != '0) || (dma_idle != '1) || dma_read_pending;
  assign sig_active = first_cycle || load_start || flush_any || sig_engine_read || sig_busy;
  assign beta_active = first_cycle || (fill_start != '0) || flush_any || beta_event || beta_busy;
  assign source_active = first_cycle || load_start || flush_any || source_event || source_busy;
  assign builder_active = BUILDER_GATE && (first_cycle || load_start || flush_any || builder_event
                       || builder_busy);
  assign engine_active = first_cycle || (engine_start != '0) || flush_any || engine_event
                      || (engine_done != '0) || (engine_busy != '0) || engine_inflight;
  assign writer_active = first_cycle || (results_start != '0) || flush_any
                      || (writer_engine_access != '0) || writer_busy;

  // Work of each context: its job, its pulses, its sweeps and its γ̂ accesses
  logic [CONTEXTS-1:0] ctx_active;

  assign ctx_active = ctx_busy | fill_start | engine_start | results_start | job_flush
                    | engine_busy | engine_done | writer_engine_access;

  // Banks with work
  logic [NBANKS-1:0] sy_bank_work;
  logic [NBANKS-1:0] beta_bank_work;

  always_comb begin
    sy_bank_work   = '0;
    beta_bank_work = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      for (int bank = 0; bank < NBANKS; bank++) begin
        if ((ctx_active[ctx] || (CONTEXTS == 1)) && (banks_held[ctx][bank] || (bank == ((ctx == 0) ? 0 : NBANKS - 1))))
        begin
          sy_bank_work[bank] = 1'b1;
        end
        if ((ctx_active[ctx] || (CONTEXTS == 1)) && banks_held[ctx][bank] && ctx_cell_free[ctx]) begin
          beta_bank_work[bank] = 1'b1;
        end
      end
    end
  end

  // Nothing queued, every unit idle and the engine empty
  logic block_idle;

  assign block_idle = !(ctrl_active || dma_active || sig_active || beta_active || source_active
                     || builder_active || engine_active || writer_active || test_mode);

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
      if (beta_active) begin
        assert (beta_enable);
      end
      if (source_active) begin
        assert (source_enable);
      end
      if (builder_active) begin
        assert (builder_enable);
      end
      if (engine_active) begin
        assert (engine_enable);
      end
      if (writer_active) begin
        assert (writer_enable);
      end

      // No builder, no builder clock, test mode included
      if (!BUILDER_GATE) begin
        assert (!builder_enable);
      end

      // Every enable is low in the first idle cycle, so each gate closes in
      // the cycle after the last activity
      if (block_idle) begin
        assert (!ctrl_enable && !dma_enable && !sig_enable && !beta_enable && !source_enable
                && !builder_enable
                && !engine_enable && !writer_enable);
      end

      // The engine closes on its own terms, with no drain count and without
      // waiting for the other units
      if (!engine_active && !test_mode) begin
        assert (!engine_enable);
      end

      // A RAM is quiet only while every unit driving its pins is stopped
      if (sig_ram_quiet) begin
        assert (!sig_enable && !sig_engine_read);
      end
      if (si_ram_quiet) begin
        assert (!engine_enable);
      end
      if (test_mode) begin
        assert (!sig_ram_quiet && (gamma_ram_quiet == '0) && !si_ram_quiet
                && (sy_ram_quiet == '0) && (beta_ram_quiet == '0));
      end

      // A context's γ̂ store is quiet only while its units are stopped, or
      // with two contexts while the context has no work; and with two
      // contexts a context with no work keeps it quiet
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (gamma_ram_quiet[ctx]) begin
          assert ((!writer_enable && !writer_engine_access[ctx])
                  || ((CONTEXTS > 1) && !ctx_active[ctx]));
        end
        if ((CONTEXTS > 1) && !ctx_active[ctx] && !test_mode) begin
          assert (gamma_ram_quiet[ctx]);
        end
      end

      // A bank's Σ_y RAM is quiet only while its units are stopped or, with
      // no context with work holds it (a context's first bank counts as
      // held, and with one context every held bank has work). Its β RAM is
      // quiet only while the β loader and the engine are stopped or no
      // cell-free job with work holds it. A bank without such work keeps its
      // RAMs quiet.
      for (int bank = 0; bank < NBANKS; bank++) begin
        if (sy_ram_quiet[bank]) begin
          assert ((!engine_enable && !source_enable && !builder_enable) || !sy_bank_work[bank]);
        end
        if (beta_ram_quiet[bank]) begin
          assert ((!engine_enable && !beta_enable) || !beta_bank_work[bank]);
        end
        if (!test_mode && !sy_bank_work[bank]) begin
          assert (sy_ram_quiet[bank]);
        end
        if (!test_mode && !beta_bank_work[bank]) begin
          assert (beta_ram_quiet[bank]);
        end
      end
    end
  end

endmodule
