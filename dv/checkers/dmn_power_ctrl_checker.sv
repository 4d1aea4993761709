// Power controller rules at its own ports: events open gates, idle closes them, quiet RAMs
module dmn_power_ctrl_checker
  import dmn_pkg::*;
#(
  parameter bit          BUILDER_GATE = 1'b0,
  parameter int unsigned CONTEXTS     = dmn_pkg::CONTEXTS
) (
  input logic         clk,
  input logic         rst_n,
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
  input bank_mask_t [CONTEXTS-1:0] banks_held,
  input logic [CONTEXTS-1:0] ctx_cell_free,
  input logic         beta_busy,
  input logic         beta_event,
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
  input logic         builder_clk,
  input logic         ctrl_enable,
  input logic         dma_enable,
  input logic         sig_enable,
  input logic         beta_enable,
  input logic         source_enable,
  input logic         builder_enable,
  input logic         engine_enable,
  input logic         writer_enable,
  input logic         sig_ram_quiet,
  input logic [CONTEXTS-1:0] gamma_ram_quiet,
  input logic         si_ram_quiet,
  input logic [NBANKS-1:0]   sy_ram_quiet,
  input logic [NBANKS-1:0]   beta_ram_quiet
);

  logic unused_fields;

  assign unused_fields = ^{host_cfg, host_status, banks_held};

  // First cycle after reset, in which every gate is open
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // Activity of each unit, a register write counting in the cycle after
  logic host_write_q;
  logic work_queued;
  logic ctrl_active;
  logic dma_active;
  logic sig_active;
  logic beta_active;
  logic source_active;
  logic builder_active;
  logic engine_active;
  logic writer_active;
  logic block_idle;
  logic load_start;
  logic [CONTEXTS-1:0] ctx_active;
  logic [NBANKS-1:0]   sy_bank_work;
  logic [NBANKS-1:0]   beta_bank_work;

  assign load_start = sig_load_start || (fill_start != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_write_q <= 1'b0;
    end else begin
      host_write_q <= host_write;
    end
  end

  assign work_queued = host_cfg.enable && !host_status.halted && (host_cfg.ring_size != '0)
                    && (host_status.ring_head != host_cfg.ring_tail);
  assign ctrl_active = !started_q || host_write_q || ring_reset || cq_reset || abort_valid
                    || halt_clear || ctrl_pulse || host_status.busy || work_queued;
  assign dma_active = !started_q || dma_request || axi_response || (job_flush != '0)
                   || (dma_error_clear != '0) || (dma_idle != '1) || dma_read_pending;
  assign sig_active = !started_q || load_start || (job_flush != '0) || sig_engine_read || sig_busy;
  assign beta_active = !started_q || (fill_start != '0) || (job_flush != '0) || beta_event
                    || beta_busy;
  assign source_active = !started_q || load_start || (job_flush != '0) || source_event
                      || source_busy;
  assign builder_active = BUILDER_GATE && (!started_q || load_start || (job_flush != '0)
                       || builder_event || builder_busy);
  assign engine_active = !started_q || (engine_start != '0) || (job_flush != '0) || engine_event
                      || (engine_done != '0) || (engine_busy != '0) || engine_inflight;
  assign writer_active = !started_q || (results_start != '0) || (job_flush != '0)
                      || (writer_engine_access != '0) || writer_busy;

  // Work of each context: its job, its pulses, its sweeps and its γ̂ accesses
  assign ctx_active = ctx_busy | fill_start | engine_start | results_start | job_flush
                    | engine_busy | engine_done | writer_engine_access;
  assign block_idle = !(ctrl_active || dma_active || sig_active || beta_active || source_active
                     || builder_active || engine_active || writer_active || test_mode);

  // Banks with work: a held bank of a context with work, and a context's
  // first bank whenever it has work. Only a cell-free job uses its β RAMs.
  always_comb begin
    sy_bank_work   = '0;
    beta_bank_work = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      for (int bank = 0; bank < NBANKS; bank++) begin
        if ((ctx_active[ctx] || (CONTEXTS == 1)) && (banks_held[ctx][bank] || (bank == ((ctx == 0) ? 0 : NBANKS - 1)))) begin
          sy_bank_work[bank] = 1'b1;
        end
        if ((ctx_active[ctx] || (CONTEXTS == 1)) && banks_held[ctx][bank] && ctx_cell_free[ctx]) begin
          beta_bank_work[bank] = 1'b1;
        end
      end
    end
  end

  // Proved on this module in dv/formal
  power_events_open_gates :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!ctrl_active || ctrl_enable) && (!dma_active || dma_enable) && (!sig_active || sig_enable)
    && (!beta_active || beta_enable) && (!source_active || source_enable) && (!builder_active || builder_enable)
    && (!engine_active || engine_enable) && (!writer_active || writer_enable))
  else $error("dmn_power_ctrl_checker: unit gated in a cycle with an event or work for it");

  power_no_builder_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
    BUILDER_GATE || (!builder_enable && !builder_clk))
  else $error("dmn_power_ctrl_checker: builder clock running in a top without a builder gate");

  power_idle_closes_gates :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_idle |-> !ctrl_enable && !dma_enable && !sig_enable && !beta_enable && !source_enable
    && !builder_enable && !engine_enable && !writer_enable)
  else $error("dmn_power_ctrl_checker: gate open in an idle cycle");

  power_idle_closes_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
    !engine_active && !test_mode |-> !engine_enable)
  else $error("dmn_power_ctrl_checker: engine gate open with no engine event, work or token");

  power_quiet_units_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!sig_ram_quiet || (!sig_enable && !sig_engine_read))
    && (!si_ram_quiet || !engine_enable)
    && (!test_mode || (!sig_ram_quiet && !si_ram_quiet && (gamma_ram_quiet == '0)
                       && (sy_ram_quiet == '0) && (beta_ram_quiet == '0))))
  else $error("dmn_power_ctrl_checker: RAM quiet while a unit driving it is clocked");

  // A context's γ̂ store is quiet only while its units are stopped or the
  // context has no work at all. With one context only the first holds.
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
    power_quiet_context_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      !gamma_ram_quiet[ctx] || (!writer_enable && !writer_engine_access[ctx])
      || ((CONTEXTS > 1) && !ctx_active[ctx]))
    else $error("dmn_power_ctrl_checker: RAM of context %0d quiet while it has work", ctx);

    power_quiet_context_without_work :
    assert property (@(posedge clk) disable iff (!rst_n)
      (CONTEXTS > 1) && !ctx_active[ctx] && !test_mode |-> gamma_ram_quiet[ctx])
    else $error("dmn_power_ctrl_checker: RAM of context %0d awake with no work", ctx);
  end : g_ctx

  // A bank's Σ_y and β RAMs are quiet only while their units are stopped or
  // no context with work uses the bank, and a bank without work is quiet.
  // With one context every held bank has work.
  for (genvar bank = 0; bank < NBANKS; bank++) begin : g_bank
    power_quiet_bank_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      (!sy_ram_quiet[bank] || (!engine_enable && !source_enable && !builder_enable)
       || !sy_bank_work[bank])
      && (!beta_ram_quiet[bank] || (!engine_enable && !beta_enable) || !beta_bank_work[bank]))
    else $error("dmn_power_ctrl_checker: RAM of bank %0d quiet while it has work", bank);

    power_quiet_bank_without_work :
    assert property (@(posedge clk) disable iff (!rst_n)
      !test_mode
      |-> (sy_bank_work[bank] || sy_ram_quiet[bank]) && (beta_bank_work[bank] || beta_ram_quiet[bank]))
    else $error("dmn_power_ctrl_checker: RAM of bank %0d awake with no work", bank);
  end : g_bank

endmodule
